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
  // starts at least a cycle after the last add.
  typedef enum logic [1:0] {
    CS_IDLE,
    CS_ADD,
    CS_SCAN,
    CS_DONE
  } cut_step_e;

  cut_step_e step_q;
  logic [ALLOC_COUNT_W-1:0] added_q;
  logic added_last_q;
  logic cut_busy;
  logic clear;
  logic add;
  logic start;
  logic scan_over_q;

  assign clear = env_clear && !cut_busy && (step_q != CS_SCAN);
  assign add = env_add && !clear && (step_q == CS_ADD) && (added_q != ALLOC_COUNT_W'(ALLOCS_PER_PORT));
  assign start = env_start && !clear && !add && (step_q == CS_ADD) && !added_last_q && !cut_busy &&
      (added_q == ALLOC_COUNT_W'(ALLOCS_PER_PORT));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= CS_IDLE;
      added_q <= '0;
      added_last_q <= 1'b0;
      scan_over_q <= 1'b0;
    end else begin
      added_last_q <= add;
      scan_over_q  <= (step_q == CS_SCAN) && !cut_busy;
      if (clear) begin
        step_q  <= CS_ADD;
        added_q <= '0;
      end else if (add) begin
        added_q <= added_q + 1'b1;
      end else if (start) begin
        step_q <= CS_SCAN;
      end else if (scan_over_q && (step_q == CS_SCAN)) begin
        step_q <= CS_DONE;
      end
    end
  end

  // CUT UNDER PROOF
  logic [ALLOC_COUNT_W-2:0] add_index;
  logic cut_fits;
  logic cut_assured;
  logic [FL_IDX_W-1:0] cut_level;
  logic [SUM_W-1:0] cut_left;
  logic signed [CAP_W-1:0] cut_room;
  logic [NUM_TERMS-1:0] cut_open;

  assign add_index = added_q[ALLOC_COUNT_W-2:0];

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

  // CUT OF THE ROWS
  logic spec_fits;
  logic [FL_IDX_W-1:0] spec_level;
  logic spec_assured;
  logic [SUM_W-1:0] spec_left;
  logic [NUM_TERMS-1:0] spec_open;
  logic [NUM_TERMS-1:0] spec_seen;
  logic [ALLOCS_PER_PORT-1:0][SUM_W-1:0] spec_expected;
  logic [NUM_TERMS-1:0] spec_funded;
  logic signed [ACC_W-1:0] spec_total;
  logic signed [2*MAX_FRAMES_LEFT:0][ACC_W-1:0] spec_ahead;

  ask_grant_cut_spec #(
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT),
      .NUM_TERMS      (NUM_TERMS),
      .MAX_FRAMES_LEFT(MAX_FRAMES_LEFT)
  ) u_spec (
      .row_terminal  (row_terminal),
      .row_bin       (row_bin),
      .row_guaranteed(row_guaranteed),
      .row_first     (row_first),
      .overhead      (overhead),
      .room          (room),
      .spec_fits     (spec_fits),
      .spec_level    (spec_level),
      .spec_assured  (spec_assured),
      .spec_left     (spec_left),
      .spec_open     (spec_open),
      .spec_seen     (spec_seen),
      .spec_expected (spec_expected),
      .spec_funded   (spec_funded),
      .spec_total    (spec_total),
      .spec_ahead    (spec_ahead)
  );

  // SUMS AND COUNTS OF THE ROWS ADDED SO FAR
  logic [SUM_W-1:0] sum_so_far[NUM_PARTS];
  logic [NUM_TERMS-1:0] seen_so_far;
  logic [PART_W-1:0] part_so_far[NUM_TERMS];
  logic [COUNT_W-1:0] count_so_far[NUM_PARTS];
  logic [PART_W-1:0] row_part;

  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      sum_so_far[p]   = '0;
      count_so_far[p] = '0;
    end
    for (int t = 0; t < NUM_TERMS; t++) begin
      seen_so_far[t] = 1'b0;
      part_so_far[t] = '0;
    end
    for (int i = 0; i < ALLOCS_PER_PORT; i++) begin
      row_part = (row_first[i] != '0) ? {row_bin[i], 1'b0} : {row_bin[i], 1'b1};
      if (ALLOC_COUNT_W'(i) < added_q) begin
        sum_so_far[2*row_bin[i]] = sum_so_far[2*row_bin[i]] + row_first[i];
        sum_so_far[2*row_bin[i]+1] = sum_so_far[2*row_bin[i]+1] + (row_guaranteed[i] - row_first[i]);
        if (row_guaranteed[i] != '0) begin
          if (!seen_so_far[row_terminal[i]] || (row_part < part_so_far[row_terminal[i]])) begin
            part_so_far[row_terminal[i]] = row_part;
          end
          seen_so_far[row_terminal[i]] = 1'b1;
        end
      end
    end
    for (int t = 0; t < NUM_TERMS; t++) begin
      if (seen_so_far[t]) begin
        count_so_far[part_so_far[t]] = count_so_far[part_so_far[t]] + 1'b1;
      end
    end
  end

  // A terminal's move to an earlier part reaches the counts a cycle later.
  logic counts_wrong;
  logic sums_wrong;
  logic terminals_wrong;
  logic [COUNT_W-1:0] count_now[NUM_PARTS];

  always_comb begin
    counts_wrong = 1'b0;
    sums_wrong   = 1'b0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      count_now[p] = u_cut.part_count_q[p];
      if (u_cut.move_s3 && (u_cut.new_part_s3 == PART_W'(p))) begin
        count_now[p] = count_now[p] + 1'b1;
      end
      if (u_cut.leave_s3 && (u_cut.old_part_s3 == PART_W'(p))) begin
        count_now[p] = count_now[p] - 1'b1;
      end
      if (count_now[p] != count_so_far[p]) begin
        counts_wrong = 1'b1;
      end
      if (u_cut.part_sum_q[p] != sum_so_far[p]) begin
        sums_wrong = 1'b1;
      end
    end
    terminals_wrong = u_cut.term_seen_q != seen_so_far;
    for (int t = 0; t < NUM_TERMS; t++) begin
      if (seen_so_far[t] && (u_cut.term_part_q[t] != part_so_far[t])) begin
        terminals_wrong = 1'b1;
      end
    end
  end

  // SCAN IN FLIGHT
  // The scan fetches part a at age a, loads it a cycle later and adds it to
  // the running sum the cycle after, so the running sum, the cut taken so far
  // and each stage follow from the age. The part-ordered loads of the sums
  // equal the row-centric loads of the cut of the rows.
  localparam int unsigned AGE_W = $clog2(NUM_PARTS + 4) + 1;
  localparam int unsigned RUN_W = 24;
  logic [AGE_W-1:0] age_q;
  logic [RUN_W-1:0] part_load[NUM_PARTS];
  logic [RUN_W-1:0] prefix[NUM_PARTS+1];
  logic run_fits[NUM_PARTS+1];
  logic [PART_W-1:0] run_part[NUM_PARTS+1];
  logic [SUM_W-1:0] run_left[NUM_PARTS+1];
  logic signed [RUN_W+1:0] left_raw;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= '0;
    end else if (start) begin
      age_q <= '0;
    end else if ((step_q == CS_SCAN) && (int'(age_q) < NUM_PARTS + 3)) begin
      age_q <= age_q + 1'b1;
    end
  end

  always_comb begin
    prefix[0] = '0;
    run_fits[0] = 1'b1;
    run_part[0] = '0;
    run_left[0] = '0;
    left_raw = '0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      part_load[p] = RUN_W'(u_cut.part_sum_q[p]);
      for (int t = 0; t < NUM_TERMS; t++) begin
        if (COUNT_W'(t) < u_cut.part_count_q[p]) begin
          part_load[p] = part_load[p] + RUN_W'(overhead);
        end
      end
      prefix[p+1]   = prefix[p] + part_load[p];
      run_fits[p+1] = run_fits[p];
      run_part[p+1] = run_part[p];
      run_left[p+1] = run_left[p];
      if (run_fits[p] && ($signed({2'b00, prefix[p+1]}) > (RUN_W + 2)'(room))) begin
        run_fits[p+1] = 1'b0;
        run_part[p+1] = PART_W'(p);
        left_raw = (RUN_W + 2)'(room) - $signed({2'b00, prefix[p]});
        run_left[p+1] = (left_raw < 0) ? '0 : SUM_W'(left_raw);
      end
    end
  end

  logic scan_wrong;
  logic loads_wrong;
  int   age;
  int   scanned;

  assign age = int'(age_q);
  assign scanned = ((age < 2) && (step_q != CS_DONE)) ? 0 :
      (((age - 2 > NUM_PARTS) || (step_q == CS_DONE)) ? NUM_PARTS : age - 2);

  always_comb begin
    scan_wrong = 1'b0;
    if (step_q == CS_SCAN) begin
      if (u_cut.move_s3 || (u_cut.fetch_active_q != (age < NUM_PARTS)) ||
          (u_cut.load_valid_q != ((age >= 1) && (age <= NUM_PARTS))) ||
          (u_cut.scan_valid_q != ((age >= 2) && (age <= NUM_PARTS + 1)))) begin
        scan_wrong = 1'b1;
      end
      if (u_cut.fetch_active_q && (int'(u_cut.fetch_part_q) != age)) begin
        scan_wrong = 1'b1;
      end
      if (u_cut.load_valid_q && ((int'(u_cut.load_part_q) != age - 1) ||
          (u_cut.load_sum_q != u_cut.part_sum_q[age-1]) ||
          (u_cut.load_count_q != u_cut.part_count_q[age-1]))) begin
        scan_wrong = 1'b1;
      end
      if (u_cut.scan_valid_q && ((int'(u_cut.scan_part_q) != age - 2) ||
          (RUN_W'(u_cut.scan_sum_q) != part_load[age-2]))) begin
        scan_wrong = 1'b1;
      end
    end
    if (step_q == CS_DONE) begin
      if (u_cut.fetch_active_q || u_cut.load_valid_q || u_cut.scan_valid_q) begin
        scan_wrong = 1'b1;
      end
    end
    if ((step_q == CS_SCAN) || (step_q == CS_DONE)) begin
      if ((RUN_W'(u_cut.running_q) != prefix[scanned]) || (u_cut.cut_dba_fits != run_fits[scanned]) ||
          ({u_cut.cut_dba_level, u_cut.cut_dba_assured} != run_part[scanned]) ||
          (u_cut.cut_dba_left != run_left[scanned]) ||
          (added_q != ALLOC_COUNT_W'(ALLOCS_PER_PORT))) begin
        scan_wrong = 1'b1;
      end
    end
    loads_wrong = 1'b0;
    if ((step_q == CS_SCAN) || (step_q == CS_DONE) || ((step_q == CS_ADD) &&
        (added_q == ALLOC_COUNT_W'(ALLOCS_PER_PORT)) && !added_last_q)) begin
      for (int p = 0; p <= NUM_PARTS; p++) begin
        if ($signed({2'b00, prefix[p]}) != (RUN_W + 2)'(spec_ahead[p])) begin
          loads_wrong = 1'b1;
        end
      end
    end
  end

  // WHAT THE CUT LEAVES TO HAND OUT
  // The guaranteed sweep proof assumes that every row with words ahead of
  // the cut has its terminal's overhead counted, and that those words and
  // overheads with the words left fit the room.
  logic [ALLOCS_PER_PORT-1:0][SUM_W-1:0] cut_expected;
  logic [NUM_TERMS-1:0] cut_funded;
  logic cut_unfunded;
  logic signed [ACC_W-1:0] cut_total;

  ask_grant_cut_total #(
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT),
      .NUM_TERMS      (NUM_TERMS)
  ) u_cut_total (
      .row_terminal  (row_terminal),
      .row_bin       (row_bin),
      .row_guaranteed(row_guaranteed),
      .row_first     (row_first),
      .overhead      (overhead),
      .cut_fits      (cut_fits),
      .cut_level     (cut_level),
      .cut_assured   (cut_assured),
      .cut_left      (cut_left),
      .cut_open      (cut_open),
      .cut_expected  (cut_expected),
      .cut_funded    (cut_funded),
      .cut_unfunded  (cut_unfunded),
      .cut_total     (cut_total)
  );

  // PROPERTIES
  // Once the scan is over, the cut is the cut of the rows.
  logic check;
  logic fits_wrong;
  logic level_wrong;
  logic left_wrong;
  logic open_wrong;
  logic room_wrong;

  assign check = step_q == CS_DONE;
  assign fits_wrong = check && (cut_fits != spec_fits);
  assign level_wrong = check && !spec_fits && ((cut_level != spec_level) ||
      (cut_assured != spec_assured));
  assign left_wrong = check && (cut_left != spec_left);
  assign open_wrong = check && (cut_open != spec_open);
  assign room_wrong = (step_q != CS_IDLE) && (step_q != CS_ADD) && (cut_room != room);

  logic cut_over_room;

  assign cut_over_room = check && (cut_unfunded || ((cut_total != '0) && (cut_total > ACC_W'(room))));

  // The scan fetches every part once.
  logic fetch_wrong;

  assign fetch_wrong = (u_cut.fetch_active_q && (int'(u_cut.fetch_part_q) >= NUM_PARTS)) ||
      (added_q > ALLOC_COUNT_W'(ALLOCS_PER_PORT));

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
    assert (!(rst_n && (step_q != CS_IDLE) && sums_wrong));
    assert (!(rst_n && (step_q != CS_IDLE) && counts_wrong));
    assert (!(rst_n && (step_q != CS_IDLE) && terminals_wrong));
    assert (!(rst_n && fits_wrong));
    assert (!(rst_n && level_wrong));
    assert (!(rst_n && left_wrong));
    assert (!(rst_n && open_wrong));
    assert (!(rst_n && room_wrong));
    assert (!(rst_n && cut_over_room));
    assert (!(rst_n && fetch_wrong));
    assert (!(rst_n && scan_wrong));
    assert (!(rst_n && loads_wrong));
  end

  // REACHABILITY
  always_comb begin
    cover (rst_n && check && !cut_fits && cut_assured && (cut_left != '0) && (cut_open != '0));
    cover (rst_n && check && cut_fits && (spec_total != '0));
  end
`endif

endmodule
