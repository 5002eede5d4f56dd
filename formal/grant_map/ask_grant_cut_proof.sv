// Proof harness for the cut alone: its sums, counts and scan give the cut of the rows added.
module ask_grant_cut_proof
  import ask_pkg::*;
#(
    parameter int unsigned ALLOCS_PER_PORT = 2,
    parameter int unsigned NUM_TERMS = 2,
    parameter int unsigned MAX_FRAMES_LEFT = 2,
    parameter int unsigned WORDS_BITS = 4,  // width of the guaranteed words offered
    parameter int unsigned OVERHEAD_BITS = 3,
    parameter int unsigned FRAME_BITS = 6,  // width of the frame and quiet window offered
    localparam int unsigned ALLOC_COUNT_W = $clog2(ALLOCS_PER_PORT) + 1,
    localparam int unsigned TERM_IDX_W = $clog2(NUM_TERMS),
    localparam int unsigned BIN_W = (MAX_FRAMES_LEFT > 1) ? $clog2(MAX_FRAMES_LEFT) : 1,
    localparam int unsigned FL_IDX_W = 6,
    localparam int unsigned SUM_W = 17,
    localparam int unsigned CAP_W = 19,
    localparam int unsigned OH_W = OVERHEAD_W + 2
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       env_clear,
    input logic                                       env_add,
    input logic                                       env_start,
    input logic [ALLOCS_PER_PORT-1:0][TERM_IDX_W-1:0] env_row_terminal,
    input logic [ALLOCS_PER_PORT-1:0][     BIN_W-1:0] env_row_bin,
    input logic [ALLOCS_PER_PORT-1:0][WORDS_BITS-1:0] env_row_guaranteed,
    input logic [ALLOCS_PER_PORT-1:0][WORDS_BITS-1:0] env_row_first,
    input logic [  OVERHEAD_BITS-1:0]                 env_overhead,
    input logic [     FRAME_BITS-1:0]                 env_frame_words,
    input logic [     FRAME_BITS-1:0]                 env_quiet_words
);

  localparam int unsigned NUM_PARTS = 2 * MAX_FRAMES_LEFT;
  localparam int unsigned PART_W = FL_IDX_W + 1;
  localparam int unsigned COUNT_W = TERM_W + 1;
  localparam int unsigned ACC_W = 26;

  // ROWS
  logic [ALLOCS_PER_PORT-1:0][TERM_IDX_W-1:0] row_terminal;
  logic [ALLOCS_PER_PORT-1:0][FL_IDX_W-1:0] row_bin;
  logic [ALLOCS_PER_PORT-1:0][SUM_W-1:0] row_guaranteed;
  logic [ALLOCS_PER_PORT-1:0][SUM_W-1:0] row_first;
  logic [OH_W-1:0] overhead;
  logic signed [CAP_W-1:0] room;

  for (genvar i = 0; i < ALLOCS_PER_PORT; i++) begin : g_row
    assign row_terminal[i] = env_row_terminal[i];
    assign row_bin[i] = FL_IDX_W'(env_row_bin[i]);
    assign row_guaranteed[i] = SUM_W'(env_row_guaranteed[i]);
    assign row_first[i] = SUM_W'(env_row_first[i]);
  end

  assign overhead = OH_W'(env_overhead);
  assign room = $signed(CAP_W'(env_frame_words)) - $signed(CAP_W'(env_quiet_words));

  // REQUEST SWEEP STAND-IN
  // Rows are added in index order after a clear, with any gaps, and the scan
  // starts in any cycle after the last add, the next one included, which is
  // when the engine starts it.
  logic adding;
  logic scanning;
  logic [ALLOC_COUNT_W-1:0] added;
  logic added_last;
  logic cut_busy;
  logic clear;
  logic add;
  logic start;

  assign clear = env_clear && !cut_busy && !scanning;
  assign add = env_add && !clear && adding && (added != ALLOC_COUNT_W'(ALLOCS_PER_PORT));
  assign start = env_start && !clear && !add && adding && !cut_busy &&
      (added == ALLOC_COUNT_W'(ALLOCS_PER_PORT));

  // CUT UNDER PROOF
  logic [ALLOC_COUNT_W-2:0] add_index;
  logic cut_fits;
  logic cut_assured;
  logic [FL_IDX_W-1:0] cut_level;
  logic [SUM_W-1:0] cut_left;
  logic signed [CAP_W-1:0] cut_room;
  logic [NUM_TERMS-1:0] cut_open;

  assign add_index = added[ALLOC_COUNT_W-2:0];

  ask_dba_cut #(
      .NUM_TERMS      (NUM_TERMS),
      .MAX_FRAMES_LEFT(MAX_FRAMES_LEFT)
  ) u_cut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .dba_cut_clear          (clear),
      .dba_cut_add_valid_s2   (add),
      .dba_cut_add_terminal_s2(TERM_W'(row_terminal[add_index])),
      .dba_cut_add_bin_s2     (row_bin[add_index]),
      .dba_cut_add_words_s2   (row_guaranteed[add_index]),
      .dba_cut_add_first_s2   (row_first[add_index]),
      .dba_cut_overhead       (overhead),
      .dba_cut_start          (start),
      .dba_cut_frame_words    (WORD_POS_W'(env_frame_words)),
      .dba_cut_quiet_words    (WORD_POS_W'(env_quiet_words)),
      .cut_dba_busy           (cut_busy),
      .cut_dba_fits           (cut_fits),
      .cut_dba_level          (cut_level),
      .cut_dba_assured        (cut_assured),
      .cut_dba_left           (cut_left),
      .cut_dba_room           (cut_room),
      .cut_dba_open           (cut_open)
  );

  // BOOKS OF THE CUT
  logic [NUM_PARTS-1:0][SUM_W-1:0] part_sum;
  logic [NUM_PARTS-1:0][COUNT_W-1:0] part_count;
  logic [NUM_TERMS-1:0][PART_W-1:0] term_part;
  logic check;
  logic sums_wrong;
  logic counts_wrong;
  logic terminals_wrong;
  logic scan_wrong;
  logic loads_wrong;
  logic fetch_wrong;
  logic fits_wrong;
  logic level_wrong;
  logic left_wrong;
  logic open_wrong;
  logic room_wrong;
  logic cut_over_room;

  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      part_sum[p]   = u_cut.part_sum_q[p];
      part_count[p] = u_cut.part_count_q[p];
    end
    for (int t = 0; t < NUM_TERMS; t++) begin
      term_part[t] = u_cut.term_part_q[t];
    end
  end

  ask_grant_cut_books #(
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT),
      .NUM_TERMS      (NUM_TERMS),
      .MAX_FRAMES_LEFT(MAX_FRAMES_LEFT)
  ) u_books (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .add            (add),
      .start          (start),
      .row_terminal   (row_terminal),
      .row_bin        (row_bin),
      .row_guaranteed (row_guaranteed),
      .row_first      (row_first),
      .overhead       (overhead),
      .room           (room),
      .part_sum       (part_sum),
      .part_count     (part_count),
      .term_seen      (u_cut.term_seen_q),
      .term_part      (term_part),
      .move_s3        (u_cut.move_s3),
      .leave_s3       (u_cut.leave_s3),
      .new_part_s3    (u_cut.new_part_s3),
      .old_part_s3    (u_cut.old_part_s3),
      .fetch_active   (u_cut.fetch_active_q),
      .fetch_part     (u_cut.fetch_part_q),
      .load_valid     (u_cut.load_valid_q),
      .load_part      (u_cut.load_part_q),
      .load_sum       (u_cut.load_sum_q),
      .load_count     (u_cut.load_count_q),
      .scan_valid     (u_cut.scan_valid_q),
      .scan_part      (u_cut.scan_part_q),
      .scan_sum       (u_cut.scan_sum_q),
      .running        (u_cut.running_q),
      .cut_busy       (cut_busy),
      .cut_fits       (cut_fits),
      .cut_level      (cut_level),
      .cut_assured    (cut_assured),
      .cut_left       (cut_left),
      .cut_room       (cut_room),
      .cut_open       (cut_open),
      .adding         (adding),
      .scanning       (scanning),
      .added          (added),
      .added_last     (added_last),
      .check          (check),
      .sums_wrong     (sums_wrong),
      .counts_wrong   (counts_wrong),
      .terminals_wrong(terminals_wrong),
      .scan_wrong     (scan_wrong),
      .loads_wrong    (loads_wrong),
      .fetch_wrong    (fetch_wrong),
      .fits_wrong     (fits_wrong),
      .level_wrong    (level_wrong),
      .left_wrong     (left_wrong),
      .open_wrong     (open_wrong),
      .room_wrong     (room_wrong),
      .cut_over_room  (cut_over_room)
  );

  // BUSY
  // The engine proof's stand-in of the cut is busy from the cycle after its
  // start and only while it scans.
  logic started_q;
  logic busy_wrong;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else begin
      started_q <= start;
    end
  end

  assign busy_wrong = (started_q && !cut_busy) || (cut_busy && !scanning);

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
  end

  always_ff @(posedge clk) begin
    if (formal_started) begin
      assume (env_row_terminal == $past(env_row_terminal));
      assume (env_row_bin == $past(env_row_bin));
      assume (env_row_guaranteed == $past(env_row_guaranteed));
      assume (env_row_first == $past(env_row_first));
      assume (env_overhead == $past(env_overhead));
      assume (env_frame_words == $past(env_frame_words));
      assume (env_quiet_words == $past(env_quiet_words));
    end
  end

  // CUT OF THE ROWS ADDED
  always_comb begin
    assert (!(rst_n && sums_wrong));
    assert (!(rst_n && counts_wrong));
    assert (!(rst_n && terminals_wrong));
    assert (!(rst_n && fits_wrong));
    assert (!(rst_n && level_wrong));
    assert (!(rst_n && left_wrong));
    assert (!(rst_n && open_wrong));
    assert (!(rst_n && room_wrong));
    assert (!(rst_n && cut_over_room));
    assert (!(rst_n && fetch_wrong));
    assert (!(rst_n && scan_wrong));
    assert (!(rst_n && loads_wrong));
    assert (!(rst_n && busy_wrong));
  end

  // REACHABILITY
  always_comb begin
    cover (rst_n && check && !cut_fits && cut_assured && (cut_left != '0) && (cut_open != '0));
    cover (rst_n && check && cut_fits && (u_books.spec_total != '0));
  end
`endif

endmodule
