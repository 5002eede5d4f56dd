// Proof harness for the guaranteed sweep alone: the fallback map fits the room that the cut left.
module ask_grant_sweep_proof
  import ask_pkg::*;
#(
    parameter int unsigned ALLOCS_PER_PORT = 4,
    parameter int unsigned NUM_TERMS = 4,
    parameter int unsigned MAX_FRAMES_LEFT = 2,
    parameter int unsigned WORDS_BITS = 5,  // width of the guaranteed words offered
    parameter int unsigned OVERHEAD_BITS = 3,
    localparam int unsigned ALLOC_IDX_W = $clog2(ALLOCS_PER_PORT),
    localparam int unsigned TERM_IDX_W = $clog2(NUM_TERMS),
    localparam int unsigned BIN_W = (MAX_FRAMES_LEFT > 1) ? $clog2(MAX_FRAMES_LEFT) : 1,
    localparam int unsigned FL_IDX_W = 6,
    localparam int unsigned SUM_W = 17,
    localparam int unsigned OH_W = OVERHEAD_W + 2,
    localparam int unsigned ACC_W = 26
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       env_start,
    input logic                                       env_place_idle,
    input logic [    ALLOC_IDX_W-1:0]                 env_rotate,
    input logic [ALLOCS_PER_PORT-1:0][TERM_IDX_W-1:0] env_row_terminal,
    input logic [ALLOCS_PER_PORT-1:0][     BIN_W-1:0] env_row_bin,
    input logic [ALLOCS_PER_PORT-1:0][WORDS_BITS-1:0] env_row_guaranteed,
    input logic [ALLOCS_PER_PORT-1:0][WORDS_BITS-1:0] env_row_first,
    input logic [  OVERHEAD_BITS-1:0]                 env_overhead,
    input logic                                       env_cut_fits,
    input logic [          BIN_W-1:0]                 env_cut_level,
    input logic                                       env_cut_assured,
    input logic [     WORDS_BITS+1:0]                 env_cut_left,
    input logic [      NUM_TERMS-1:0]                 env_cut_open,
    input logic [  GRANT_WORDS_W-1:0]                 env_poll,
    input logic [       BUDGET_W-1:0]                 env_budget,
    input logic [       BUDGET_W-1:0]                 env_assured_budget
);

  // ROWS AND THE CUT
  // The rows, overhead and cut are free and held. The cut is any cut that
  // opens every terminal with words ahead of it, which the cut proof shows.
  logic [ALLOCS_PER_PORT-1:0][TERM_IDX_W-1:0] row_terminal;
  logic [ALLOCS_PER_PORT-1:0][FL_IDX_W-1:0] row_bin;
  logic [ALLOCS_PER_PORT-1:0][SUM_W-1:0] row_guaranteed;
  logic [ALLOCS_PER_PORT-1:0][SUM_W-1:0] row_first;
  logic [OH_W-1:0] overhead;
  logic [SUM_W-1:0] cut_left;
  logic [FL_IDX_W-1:0] cut_level;
  logic [ALLOCS_PER_PORT-1:0][SUM_W-1:0] cut_expected;
  logic [NUM_TERMS-1:0] cut_funded;
  logic cut_unfunded;
  logic signed [ACC_W-1:0] cut_total;

  for (genvar i = 0; i < ALLOCS_PER_PORT; i++) begin : g_row
    assign row_terminal[i] = env_row_terminal[i];
    assign row_bin[i] = FL_IDX_W'(env_row_bin[i]);
    assign row_guaranteed[i] = SUM_W'(env_row_guaranteed[i]);
    assign row_first[i] = SUM_W'(env_row_first[i]);
  end

  assign overhead  = OH_W'(env_overhead);
  assign cut_left  = SUM_W'(env_cut_left);
  assign cut_level = FL_IDX_W'(env_cut_level);

  ask_grant_cut_total #(
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT),
      .NUM_TERMS      (NUM_TERMS)
  ) u_cut_total (
      .row_terminal  (row_terminal),
      .row_bin       (row_bin),
      .row_guaranteed(row_guaranteed),
      .row_first     (row_first),
      .overhead      (overhead),
      .cut_fits      (env_cut_fits),
      .cut_level     (cut_level),
      .cut_assured   (env_cut_assured),
      .cut_left      (cut_left),
      .cut_open      (env_cut_open),
      .cut_expected  (cut_expected),
      .cut_funded    (cut_funded),
      .cut_unfunded  (cut_unfunded),
      .cut_total     (cut_total)
  );

  // SWEEP UNDER PROOF
  logic active_q;
  logic read_valid;
  logic [ALLOC_IDX_W-1:0] read_alloc;
  logic [ALLOC_IDX_W-1:0] read_alloc_q;
  logic complete;
  logic grant_valid;
  logic [ALLOC_IDX_W-1:0] grant_alloc;
  logic [TERM_W-1:0] grant_terminal;
  logic grant_report_req;
  logic [GRANT_WORDS_W-1:0] grant_size;
  logic budget_valid;
  budget_write_t budget;
  logic sweep_idle;
  logic start;

  always_ff @(posedge clk) begin
    if (read_valid) begin
      read_alloc_q <= read_alloc;
    end
  end

  ask_dba_grant #(
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT),
      .NUM_TERMS      (NUM_TERMS)
  ) u_grant (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .dba_grant_start            (start),
      .dba_grant_active           (active_q),
      .dba_grant_rotate           (env_rotate),
      .dba_grant_port             ('0),
      .dba_grant_fits             (env_cut_fits),
      .dba_grant_level            (cut_level),
      .dba_grant_assured          (env_cut_assured),
      .dba_grant_left             (cut_left),
      .dba_grant_overhead         (overhead),
      .dba_grant_open             (env_cut_open),
      .grant_dba_read_valid       (read_valid),
      .grant_dba_read_alloc       (read_alloc),
      .dba_grant_terminal_g1      (TERM_W'(row_terminal[read_alloc_q])),
      .dba_grant_report_req_g1    (1'b0),
      .dba_grant_bin_g1           (row_bin[read_alloc_q]),
      .dba_grant_guaranteed_g1    (row_guaranteed[read_alloc_q]),
      .dba_grant_first_g1         (row_first[read_alloc_q]),
      .dba_grant_poll_g1          (env_poll),
      .dba_grant_budget_g1        (env_budget),
      .dba_grant_assured_budget_g1(env_assured_budget),
      .grant_dba_complete         (complete),
      .grant_dba_valid_g3         (grant_valid),
      .grant_dba_alloc_g3         (grant_alloc),
      .grant_dba_terminal_g3      (grant_terminal),
      .grant_dba_report_req_g3    (grant_report_req),
      .grant_dba_size_g3          (grant_size),
      .dba_map_budget_valid       (budget_valid),
      .dba_map_budget             (budget)
  );

  // The engine starts a sweep only from its cut phase, with no item in flight.
  assign sweep_idle = !active_q && !u_grant.grant_valid_g1 && !u_grant.grant_valid_g2 &&
      !u_grant.grant_valid_g3 && !u_grant.grant_valid_g4;
  assign start = env_start && sweep_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (start) begin
      active_q <= 1'b1;
    end else if (complete && env_place_idle) begin
      active_q <= 1'b0;
    end
  end

  // BOOKS OF THE SWEEP
  logic signed [ACC_W-1:0] tally;
  logic books_wrong;
  logic over_room;
  logic grant_twice;
  logic grant_over_request;
  logic grant_row_wrong;

  ask_grant_sweep_books #(
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT),
      .NUM_TERMS      (NUM_TERMS)
  ) u_books (
      .clk               (clk),
      .rst_n             (rst_n),
      .sweep_start       (start),
      .row_terminal      (row_terminal),
      .row_guaranteed    (row_guaranteed),
      .overhead          (overhead),
      .cut_expected      (cut_expected),
      .cut_funded        (cut_funded),
      .cut_total         (cut_total),
      .grant_valid       (grant_valid),
      .grant_alloc       (grant_alloc),
      .grant_terminal    (grant_terminal[TERM_IDX_W-1:0]),
      .grant_size        (grant_size),
      .sweep_left        (u_grant.grant_left_q),
      .sweep_opened_last (u_grant.grant_opened_last_q),
      .tally             (tally),
      .books_wrong       (books_wrong),
      .over_room         (over_room),
      .grant_twice       (grant_twice),
      .grant_over_request(grant_over_request),
      .grant_row_wrong   (grant_row_wrong)
  );

  // READS AND THEIR GRANTS
  // The engine proof's stand-in of the sweep reads only while active and
  // hands out each grant three cycles after its read.
  logic [2:0] read_delay_q;
  logic [2:0][ALLOC_IDX_W-1:0] read_alloc_delay_q;
  logic read_outside;
  logic grant_untimed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_delay_q <= '0;
    end else begin
      read_delay_q <= {read_delay_q[1:0], read_valid};
    end
  end

  always_ff @(posedge clk) begin
    read_alloc_delay_q <= {read_alloc_delay_q[1:0], read_alloc};
  end

  assign read_outside = read_valid && !active_q;
  assign grant_untimed = (grant_valid != read_delay_q[2]) ||
      (grant_valid && (grant_alloc != read_alloc_delay_q[2]));

`ifdef FORMAL
  // PROOF SETUP
  logic formal_started = 1'b0;

  always_ff @(posedge clk) begin
    formal_started <= 1'b1;
  end

  always_comb begin
    if (!formal_started) begin
      assume (!rst_n);
    end
    for (int i = 0; i < ALLOCS_PER_PORT; i++) begin
      assume (int'(env_row_bin[i]) < MAX_FRAMES_LEFT);
      assume (env_row_first[i] <= env_row_guaranteed[i]);
    end
    assume (!cut_unfunded);
  end

  always_ff @(posedge clk) begin
    if (formal_started) begin
      assume (env_rotate == $past(env_rotate));
      assume (env_row_terminal == $past(env_row_terminal));
      assume (env_row_bin == $past(env_row_bin));
      assume (env_row_guaranteed == $past(env_row_guaranteed));
      assume (env_row_first == $past(env_row_first));
      assume (env_overhead == $past(env_overhead));
      assume (env_cut_fits == $past(env_cut_fits));
      assume (env_cut_level == $past(env_cut_level));
      assume (env_cut_assured == $past(env_cut_assured));
      assume (env_cut_left == $past(env_cut_left));
      assume (env_cut_open == $past(env_cut_open));
    end
  end

  // FALLBACK MAP WITHIN THE ROOM
  always_comb begin
    assert (!(rst_n && books_wrong));
    assert (!(rst_n && over_room));
    assert (!(rst_n && grant_twice));
    assert (!(rst_n && grant_over_request));
    assert (!(rst_n && grant_row_wrong));
    assert (!(rst_n && read_outside));
    assert (!(rst_n && grant_untimed));
  end

  // REACHABILITY
  always_comb begin
    cover (rst_n && complete && active_q && !env_cut_fits && (tally == cut_total) && (tally != '0));
    cover (rst_n && grant_valid && u_grant.grant_opened_last_q);
  end
`endif

endmodule
