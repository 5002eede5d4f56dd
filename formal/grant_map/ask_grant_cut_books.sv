// Books of one port's cut: sums, counts and the scan against the cut of the rows added.
module ask_grant_cut_books
  import ask_pkg::*;
#(
    parameter int unsigned ALLOCS_PER_PORT = 2,
    parameter int unsigned NUM_TERMS = 2,
    parameter int unsigned MAX_FRAMES_LEFT = 2,
    localparam int unsigned ALLOC_COUNT_W = $clog2(ALLOCS_PER_PORT) + 1,
    localparam int unsigned TERM_IDX_W = $clog2(NUM_TERMS),
    localparam int unsigned FL_IDX_W = 6,
    localparam int unsigned PART_W = FL_IDX_W + 1,
    localparam int unsigned NUM_PARTS = 2 * MAX_FRAMES_LEFT,
    localparam int unsigned SUM_W = 17,
    localparam int unsigned CAP_W = 19,
    localparam int unsigned COUNT_W = TERM_W + 1,
    localparam int unsigned OH_W = OVERHEAD_W + 2,
    localparam int unsigned ACC_W = 26
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic add,
    input logic start,
    input logic [ALLOCS_PER_PORT-1:0][TERM_IDX_W-1:0] row_terminal,
    input logic [ALLOCS_PER_PORT-1:0][FL_IDX_W-1:0] row_bin,
    input logic [ALLOCS_PER_PORT-1:0][SUM_W-1:0] row_guaranteed,
    input logic [ALLOCS_PER_PORT-1:0][SUM_W-1:0] row_first,
    input logic [OH_W-1:0] overhead,
    input logic signed [CAP_W-1:0] room,
    input logic [NUM_PARTS-1:0][SUM_W-1:0] part_sum,  // state of the cut unit
    input logic [NUM_PARTS-1:0][COUNT_W-1:0] part_count,
    input logic [NUM_TERMS-1:0] term_seen,
    input logic [NUM_TERMS-1:0][PART_W-1:0] term_part,
    input logic move_s3,
    input logic leave_s3,
    input logic [PART_W-1:0] new_part_s3,
    input logic [PART_W-1:0] old_part_s3,
    input logic fetch_active,
    input logic [PART_W-1:0] fetch_part,
    input logic load_valid,
    input logic [PART_W-1:0] load_part,
    input logic [SUM_W-1:0] load_sum,
    input logic [COUNT_W-1:0] load_count,
    input logic scan_valid,
    input logic [PART_W-1:0] scan_part,
    input logic [SUM_W-1:0] scan_sum,
    input logic [SUM_W-1:0] running,
    input logic cut_busy,
    input logic cut_fits,
    input logic [FL_IDX_W-1:0] cut_level,
    input logic cut_assured,
    input logic [SUM_W-1:0] cut_left,
    input logic signed [CAP_W-1:0] cut_room,
    input logic [NUM_TERMS-1:0] cut_open,
    output logic adding,
    output logic scanning,
    output logic [ALLOC_COUNT_W-1:0] added,
    output logic added_last,
    output logic check,
    output logic sums_wrong,
    output logic counts_wrong,
    output logic terminals_wrong,
    output logic scan_wrong,
    output logic loads_wrong,
    output logic fetch_wrong,
    output logic fits_wrong,
    output logic level_wrong,
    output logic left_wrong,
    output logic open_wrong,
    output logic room_wrong,
    output logic cut_over_room
);

  // STEPS OF THE CUT
  // A clear starts the adds, the scan follows its start, and the results
  // are checked once the scan is over.
  typedef enum logic [1:0] {
    CS_IDLE,
    CS_ADD,
    CS_SCAN,
    CS_DONE
  } cut_step_e;

  cut_step_e step_q;
  logic [ALLOC_COUNT_W-1:0] added_q;
  logic added_last_q;
  logic scan_over_q;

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

  assign adding = step_q == CS_ADD;
  assign scanning = step_q == CS_SCAN;
  assign added = added_q;
  assign added_last = added_last_q;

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
  logic [COUNT_W-1:0] count_now[NUM_PARTS];

  always_comb begin
    counts_wrong = 1'b0;
    sums_wrong   = 1'b0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      count_now[p] = part_count[p];
      if (move_s3 && (new_part_s3 == PART_W'(p))) begin
        count_now[p] = count_now[p] + 1'b1;
      end
      if (leave_s3 && (old_part_s3 == PART_W'(p))) begin
        count_now[p] = count_now[p] - 1'b1;
      end
      if (count_now[p] != count_so_far[p]) begin
        counts_wrong = 1'b1;
      end
      if (part_sum[p] != sum_so_far[p]) begin
        sums_wrong = 1'b1;
      end
    end
    terminals_wrong = term_seen != seen_so_far;
    for (int t = 0; t < NUM_TERMS; t++) begin
      if (seen_so_far[t] && (term_part[t] != part_so_far[t])) begin
        terminals_wrong = 1'b1;
      end
    end
    if (step_q == CS_IDLE) begin
      counts_wrong = 1'b0;
      sums_wrong = 1'b0;
      terminals_wrong = 1'b0;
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
      part_load[p] = RUN_W'(part_sum[p]);
      for (int t = 0; t < NUM_TERMS; t++) begin
        if (COUNT_W'(t) < part_count[p]) begin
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

  int age;
  int scanned;

  assign age = int'(age_q);
  assign scanned = ((age < 2) && (step_q != CS_DONE)) ? 0 :
      (((age - 2 > NUM_PARTS) || (step_q == CS_DONE)) ? NUM_PARTS : age - 2);

  always_comb begin
    scan_wrong = 1'b0;
    if (step_q == CS_SCAN) begin
      if (move_s3 || (fetch_active != (age < NUM_PARTS)) ||
          (load_valid != ((age >= 1) && (age <= NUM_PARTS))) ||
          (scan_valid != ((age >= 2) && (age <= NUM_PARTS + 1)))) begin
        scan_wrong = 1'b1;
      end
      if (fetch_active && (int'(fetch_part) != age)) begin
        scan_wrong = 1'b1;
      end
      if (load_valid && ((int'(load_part) != age - 1) ||
          (load_sum != part_sum[age-1]) ||
          (load_count != part_count[age-1]))) begin
        scan_wrong = 1'b1;
      end
      if (scan_valid && ((int'(scan_part) != age - 2) ||
          (RUN_W'(scan_sum) != part_load[age-2]))) begin
        scan_wrong = 1'b1;
      end
    end
    if (step_q == CS_DONE) begin
      if (fetch_active || load_valid || scan_valid) begin
        scan_wrong = 1'b1;
      end
    end
    if ((step_q == CS_SCAN) || (step_q == CS_DONE)) begin
      if ((RUN_W'(running) != prefix[scanned]) || (cut_fits != run_fits[scanned]) ||
          ({cut_level, cut_assured} != run_part[scanned]) ||
          (cut_left != run_left[scanned]) ||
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
  ) u_total (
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

  assign check = step_q == CS_DONE;
  assign fits_wrong = check && (cut_fits != spec_fits);
  assign level_wrong = check && !spec_fits && ((cut_level != spec_level) ||
      (cut_assured != spec_assured));
  assign left_wrong = check && (cut_left != spec_left);
  assign open_wrong = check && (cut_open != spec_open);
  assign room_wrong = (step_q != CS_IDLE) && (step_q != CS_ADD) && (cut_room != room);


  assign cut_over_room = check && (cut_unfunded || ((cut_total != '0) && (cut_total > ACC_W'(room))));

  // The scan fetches every part once.

  assign fetch_wrong = (fetch_active && (int'(fetch_part) >= NUM_PARTS)) ||
      (added_q > ALLOC_COUNT_W'(ALLOCS_PER_PORT));

endmodule
