// Proof harness for the map invariants of the allocation engine at one port.
module ask_grant_map_proof
  import ask_pkg::*;
#(
    parameter int unsigned ALLOCS_PER_PORT = 4,
    parameter int unsigned WORDS_BITS = BUDGET_W + 1,  // width of the guaranteed words offered
    parameter int unsigned BIN_BITS = 6,  // frames-left values offered, 2^n of 64
    parameter int unsigned OVERHEAD_BITS = OVERHEAD_W,  // width of guard, preamble and delimiter offered
    localparam int unsigned ALLOC_IDX_W = $clog2(ALLOCS_PER_PORT),
    localparam int unsigned END_W = WORD_POS_W + 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   env_frame_start,
    input  logic [ FRAME_NO_W-1:0] env_frame_number,
    input  logic                   env_rate_low,
    input  logic [ OVERHEAD_W-1:0] env_guard_words,
    input  logic [ OVERHEAD_W-1:0] env_preamble_words,
    input  logic [ OVERHEAD_W-1:0] env_delimiter_words,
    input  logic [            2:0] env_quiet_period_log,
    input  logic [            6:0] env_quiet_phase,
    input  logic [ WORD_POS_W-1:0] env_quiet_length,
    input  logic                   env_request_active,
    input  logic [     TERM_W-1:0] env_request_terminal,
    input  logic                   env_request_report_req,
    input  logic [            5:0] env_request_bin,
    input  logic [   BUDGET_W-1:0] env_request_budget,
    input  logic [     BUDGET_W:0] env_request_guaranteed,
    input  logic [ALLOC_IDX_W-1:0] pick_a,
    input  logic [ALLOC_IDX_W-1:0] pick_b,
    output logic                   proof_map_done,
    output logic                   proof_pair_seen
);

  localparam logic [END_W-1:0] FRAME_WORDS_FULL = END_W'(38880);
  localparam logic [END_W-1:0] FRAME_WORDS_LOW = END_W'(9720);

  // ENGINE UNDER PROOF
  cfg_regs_t regs;
  logic dba_map_sweep_valid;
  sweep_req_t dba_map_sweep;
  logic [FRAME_NO_W-1:0] dba_map_frame;
  logic map_dba_request_valid;
  request_t map_dba_request;
  logic dba_map_budget_valid;
  budget_write_t dba_map_budget;
  logic dba_tl_write_valid;
  map_write_t dba_tl_write;
  logic dba_tl_done_valid;
  map_done_t dba_tl_done;
  logic [0:0] dba_csr_clipped;
  logic [FRAME_CYCLE_W-1:0] dba_csr_pass_cycles;
  logic frame_start;

  always_comb begin
    regs = '0;
    regs.port[0].enable = 1'b1;
    regs.port[0].rate_low = env_rate_low;
    regs.port[0].guard_words = OVERHEAD_W'(env_guard_words[OVERHEAD_BITS-1:0]);
    regs.port[0].preamble_words = OVERHEAD_W'(env_preamble_words[OVERHEAD_BITS-1:0]);
    regs.port[0].delimiter_words = OVERHEAD_W'(env_delimiter_words[OVERHEAD_BITS-1:0]);
    regs.port[0].quiet_period_log = env_quiet_period_log;
    regs.port[0].quiet_phase = env_quiet_phase;
    regs.port[0].quiet_length = env_quiet_length;
  end

  // A frame starts only while the engine is idle, as the frame timer guarantees.
  assign frame_start = env_frame_start && u_dba.pass_idle;

  ask_dba #(
      .NUM_PORTS      (1),
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT)
  ) u_dba (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .csr_dba_pass_start    (frame_start),
      .timer_dba_frame_cycle ('0),
      .timer_dba_frame_number(env_frame_number),
      .csr_dba_regs          (regs),
      .dba_map_sweep_valid   (dba_map_sweep_valid),
      .dba_map_sweep         (dba_map_sweep),
      .dba_map_frame         (dba_map_frame),
      .map_dba_request_valid (map_dba_request_valid),
      .map_dba_request       (map_dba_request),
      .dba_map_budget_valid  (dba_map_budget_valid),
      .dba_map_budget        (dba_map_budget),
      .dba_tl_write_valid    (dba_tl_write_valid),
      .dba_tl_write          (dba_tl_write),
      .dba_tl_done_valid     (dba_tl_done_valid),
      .dba_tl_done           (dba_tl_done),
      .dba_csr_clipped       (dba_csr_clipped),
      .dba_csr_pass_cycles   (dba_csr_pass_cycles)
  );

  // MAPPER STAND-IN
  // Any answer is legal, but it comes exactly four cycles after its sweep.
  logic [3:0] sweep_delay_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_delay_q <= '0;
    end else begin
      sweep_delay_q <= {sweep_delay_q[2:0], dba_map_sweep_valid};
    end
  end

  assign map_dba_request_valid = sweep_delay_q[3];

  always_comb begin
    map_dba_request = '0;
    map_dba_request.active = env_request_active;
    map_dba_request.terminal = env_request_terminal;
    map_dba_request.report_req = env_request_report_req;
    map_dba_request.frames_left = 7'(env_request_bin[BIN_BITS-1:0]) + 7'd1;
    map_dba_request.budget = env_request_budget;
    map_dba_request.guaranteed = (BUDGET_W + 1)'(env_request_guaranteed[WORDS_BITS-1:0]);
  end

  // TWO RECORDS OF THE MAP IN HAND
  map_rec_t record_a_q;
  map_rec_t record_b_q;
  logic record_a_seen_q;
  logic record_b_seen_q;
  logic take_a;
  logic take_b;

  assign take_a = dba_tl_write_valid && (dba_tl_write.rec.alloc == ALLOC_W'(pick_a));
  assign take_b = dba_tl_write_valid && (dba_tl_write.rec.alloc == ALLOC_W'(pick_b));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_a_seen_q <= 1'b0;
      record_b_seen_q <= 1'b0;
    end else if (dba_tl_done_valid) begin
      record_a_seen_q <= 1'b0;
      record_b_seen_q <= 1'b0;
    end else begin
      if (take_a) begin
        record_a_seen_q <= 1'b1;
      end
      if (take_b) begin
        record_b_seen_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_a) begin
      record_a_q <= dba_tl_write.rec;
    end
    if (take_b) begin
      record_b_q <= dba_tl_write.rec;
    end
  end

  // MAP SHAPE FROM THE DONE
  logic [END_W-1:0] frame_words;
  logic [END_W-1:0] first_word;
  logic [END_W-1:0] a_start;
  logic [END_W-1:0] b_start;
  logic [END_W-1:0] a_end;
  logic [END_W-1:0] b_end;
  logic [END_W-1:0] overhead;

  assign frame_words = dba_tl_done.rate_low ? FRAME_WORDS_LOW : FRAME_WORDS_FULL;
  assign overhead = END_W'(dba_tl_done.overhead);
  assign first_word = END_W'(dba_tl_done.quiet_length) + overhead;
  assign a_start = END_W'(record_a_q.start);
  assign b_start = END_W'(record_b_q.start);
  assign a_end = a_start + END_W'(record_a_q.size);
  assign b_end = b_start + END_W'(record_b_q.size);

  // PROPERTIES AT THE DONE
  logic check_a;
  logic check_pair;
  logic pair_overlap;
  logic gap_short_ab;
  logic gap_short_ba;
  logic before_quiet_end;
  logic past_frame_end;

  assign check_a = rst_n && dba_tl_done_valid && record_a_seen_q;
  assign check_pair = check_a && record_b_seen_q && (pick_a != pick_b);
  assign pair_overlap = (a_start < b_end) && (b_start < a_end);
  assign gap_short_ab = record_b_q.burst_first && (record_a_q.terminal != record_b_q.terminal) &&
      (a_start < b_start) && (b_start < a_end + overhead);
  assign gap_short_ba = record_a_q.burst_first && (record_a_q.terminal != record_b_q.terminal) &&
      (b_start < a_start) && (a_start < b_end + overhead);
  assign before_quiet_end = a_start < first_word;
  assign past_frame_end = a_end > frame_words;

  assign proof_map_done = dba_tl_done_valid;
  assign proof_pair_seen = check_pair;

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
  end

  always_ff @(posedge clk) begin
    if (formal_started) begin
      assume (pick_a == $past(pick_a));
      assume (pick_b == $past(pick_b));
    end
  end

  // MAP INVARIANTS
  always_comb begin
    assert (!(check_pair && pair_overlap));
    assert (!(check_pair && gap_short_ab));
    assert (!(check_pair && gap_short_ba));
    assert (!(check_a && before_quiet_end));
    assert (!(check_a && past_frame_end));
  end

  // REACHABILITY
  always_comb begin
    cover (check_pair && (dba_tl_done.kind == MAP_FULL) && (record_a_q.terminal != record_b_q.terminal));
    cover (check_a && (dba_tl_done.quiet_length != '0) && dba_tl_done.rate_low);
  end
`endif

endmodule
