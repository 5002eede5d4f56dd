// Guaranteed sums and terminal counts by part, and the cut of one port.
module ask_dba_cut
  import ask_pkg::*;
#(
    parameter int unsigned NUM_TERMS = TERMS_PER_PORT,
    parameter int unsigned MAX_FRAMES_LEFT = 64,
    localparam int unsigned FL_IDX_W = 6,
    localparam int unsigned SUM_W = 17,
    localparam int unsigned CAP_W = 19,
    localparam int unsigned OH_W = OVERHEAD_W + 2
) (
    input logic clk,
    input logic rst_n,
    input logic dba_cut_clear,
    input logic dba_cut_add_valid_s2,
    input logic [TERM_W-1:0] dba_cut_add_terminal_s2,
    input logic [FL_IDX_W-1:0] dba_cut_add_bin_s2,
    input logic [SUM_W-1:0] dba_cut_add_words_s2,
    input logic [SUM_W-1:0] dba_cut_add_first_s2,  // poll and fixed part of the words
    input logic [OH_W-1:0] dba_cut_overhead,
    input logic dba_cut_start,
    input logic [WORD_POS_W-1:0] dba_cut_frame_words,
    input logic [WORD_POS_W-1:0] dba_cut_quiet_words,
    output logic cut_dba_busy,
    output logic cut_dba_fits,
    output logic [FL_IDX_W-1:0] cut_dba_level,
    output logic cut_dba_assured,  // cut falls in the assured parts
    output logic [SUM_W-1:0] cut_dba_left,
    output logic signed [CAP_W-1:0] cut_dba_room,
    output logic [NUM_TERMS-1:0] cut_dba_open  // first part before the cut
);

  localparam int unsigned NUM_BINS = MAX_FRAMES_LEFT;
  localparam int unsigned PART_W = FL_IDX_W + 1;
  localparam int unsigned NUM_PARTS = 2 * NUM_BINS;
  localparam logic [SUM_W-1:0] SUM_MAX = '1;
  localparam int unsigned COUNT_W = TERM_W + 1;
  localparam int unsigned LOAD_W = COUNT_W + OH_W;

  // SUMS PER FRAMES LEFT AND PART
  // Part 2b holds the first parts (poll and fixed) of bin b and part 2b + 1
  // its assured parts, which is the order of service when the map is cut.
  logic [SUM_W-1:0] part_sum_q[NUM_PARTS];
  logic [PART_W-1:0] first_part;
  logic [PART_W-1:0] assured_part;
  logic [SUM_W-1:0] assured_words;
  logic [SUM_W:0] first_add;
  logic [SUM_W:0] assured_add;
  logic [SUM_W-1:0] first_next;
  logic [SUM_W-1:0] assured_next;

  assign first_part = {dba_cut_add_bin_s2, 1'b0};
  assign assured_part = {dba_cut_add_bin_s2, 1'b1};
  assign assured_words = dba_cut_add_words_s2 - dba_cut_add_first_s2;
  assign first_add = {1'b0, part_sum_q[first_part]} + {1'b0, dba_cut_add_first_s2};
  assign assured_add = {1'b0, part_sum_q[assured_part]} + {1'b0, assured_words};
  assign first_next = first_add[SUM_W] ? SUM_MAX : first_add[SUM_W-1:0];
  assign assured_next = assured_add[SUM_W] ? SUM_MAX : assured_add[SUM_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < NUM_PARTS; b++) begin
        part_sum_q[b] <= '0;
      end
    end else if (dba_cut_clear) begin
      for (int b = 0; b < NUM_PARTS; b++) begin
        part_sum_q[b] <= '0;
      end
    end else if (dba_cut_add_valid_s2) begin
      part_sum_q[first_part]   <= first_next;
      part_sum_q[assured_part] <= assured_next;
    end
  end

  // FIRST PART PER TERMINAL
  // Each terminal keeps the earliest part in which it has words, lowered by
  // a compare of its own, and each part counts the terminals whose first
  // part it is. A terminal moving to an earlier part leaves the count of its
  // old one a cycle later.
  logic [NUM_TERMS-1:0] term_seen_q;
  logic [PART_W-1:0] term_part_q[NUM_TERMS];
  logic [COUNT_W-1:0] part_count_q[NUM_PARTS];
  logic add_words;
  logic [PART_W-1:0] add_part;
  logic old_seen;
  logic [PART_W-1:0] old_part;
  logic move_s2;
  logic move_s3;
  logic leave_s3;
  logic [PART_W-1:0] new_part_s3;
  logic [PART_W-1:0] old_part_s3;

  assign add_words = dba_cut_add_valid_s2 && (dba_cut_add_words_s2 != '0);
  assign add_part  = (dba_cut_add_first_s2 != '0) ? first_part : assured_part;
  assign old_seen  = term_seen_q[dba_cut_add_terminal_s2];
  assign old_part  = term_part_q[dba_cut_add_terminal_s2];
  assign move_s2   = add_words && (!old_seen || (add_part < old_part));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_seen_q <= '0;
    end else if (dba_cut_clear) begin
      term_seen_q <= '0;
    end else if (add_words) begin
      term_seen_q[dba_cut_add_terminal_s2] <= 1'b1;
    end
  end

  for (genvar t = 0; t < NUM_TERMS; t++) begin : g_term
    logic lower;

    assign lower = add_words && (dba_cut_add_terminal_s2 == TERM_W'(t)) &&
        (!term_seen_q[t] || (add_part < term_part_q[t]));

    always_ff @(posedge clk) begin
      if (lower) begin
        term_part_q[t] <= add_part;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_s3  <= 1'b0;
      leave_s3 <= 1'b0;
    end else begin
      move_s3  <= move_s2 && !dba_cut_clear;
      leave_s3 <= move_s2 && old_seen && !dba_cut_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (move_s2) begin
      new_part_s3 <= add_part;
      old_part_s3 <= old_part;
    end
  end

  // The two parts differ, since a move always lowers the part.
  logic [COUNT_W-1:0] new_count;
  logic [COUNT_W-1:0] old_count;

  assign new_count = part_count_q[new_part_s3] + 1'b1;
  assign old_count = part_count_q[old_part_s3] - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < NUM_PARTS; b++) begin
        part_count_q[b] <= '0;
      end
    end else if (dba_cut_clear) begin
      for (int b = 0; b < NUM_PARTS; b++) begin
        part_count_q[b] <= '0;
      end
    end else if (move_s3) begin
      part_count_q[new_part_s3] <= new_count;
      if (leave_s3) begin
        part_count_q[old_part_s3] <= old_count;
      end
    end
  end

  // ROOM
  logic signed [CAP_W-1:0] capacity_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capacity_q <= '0;
    end else if (dba_cut_start) begin
      capacity_q <= $signed(CAP_W'(dba_cut_frame_words)) - $signed(CAP_W'(dba_cut_quiet_words));
    end
  end

  assign cut_dba_room = capacity_q;

  // CUT SCAN
  // The part sum and count are fetched a cycle ahead, and the load is formed
  // in the next, so neither the 128-way select nor the product meets the add
  // and room compare.
  logic fetch_active_q;
  logic [PART_W-1:0] fetch_part_q;
  logic load_valid_q;
  logic [PART_W-1:0] load_part_q;
  logic [SUM_W-1:0] load_sum_q;
  logic [COUNT_W-1:0] load_count_q;
  logic [LOAD_W-1:0] load_overhead;
  logic [SUM_W:0] load_add;
  logic scan_valid_q;
  logic [PART_W-1:0] scan_part_q;
  logic [SUM_W-1:0] scan_sum_q;
  logic [SUM_W-1:0] running_q;
  logic [SUM_W:0] running_add;
  logic [SUM_W-1:0] running_next;
  logic [CAP_W-1:0] left_raw;
  logic over_room;

  assign running_add = {1'b0, running_q} + {1'b0, scan_sum_q};
  assign running_next = running_add[SUM_W] ? SUM_MAX : running_add[SUM_W-1:0];
  assign over_room = $signed({{(CAP_W - SUM_W) {1'b0}}, running_next}) > capacity_q;
  assign left_raw = capacity_q - $signed({{(CAP_W - SUM_W) {1'b0}}, running_q});

  assign load_overhead = LOAD_W'(load_count_q) * LOAD_W'(dba_cut_overhead);
  assign load_add = {1'b0, load_sum_q} + (SUM_W + 1)'(load_overhead);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_active_q <= 1'b0;
      fetch_part_q   <= '0;
      load_valid_q   <= 1'b0;
      scan_valid_q   <= 1'b0;
    end else begin
      if (dba_cut_start) begin
        fetch_active_q <= 1'b1;
        fetch_part_q   <= '0;
      end else if (fetch_active_q) begin
        fetch_part_q <= fetch_part_q + 1'b1;
        if (fetch_part_q == PART_W'(NUM_PARTS - 1)) begin
          fetch_active_q <= 1'b0;
        end
      end
      load_valid_q <= fetch_active_q;
      scan_valid_q <= load_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_active_q) begin
      load_part_q  <= fetch_part_q;
      load_sum_q   <= part_sum_q[fetch_part_q];
      load_count_q <= part_count_q[fetch_part_q];
    end
    if (load_valid_q) begin
      scan_part_q <= load_part_q;
      scan_sum_q  <= load_add[SUM_W] ? SUM_MAX : load_add[SUM_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= '0;
      cut_dba_fits <= 1'b1;
      cut_dba_level <= '0;
      cut_dba_assured <= 1'b0;
      cut_dba_left <= '0;
    end else if (dba_cut_start) begin
      running_q <= '0;
      cut_dba_fits <= 1'b1;
      cut_dba_level <= '0;
      cut_dba_assured <= 1'b0;
      cut_dba_left <= '0;
    end else if (scan_valid_q) begin
      running_q <= running_next;
      // The first part whose running sum passes the room is the cut.
      // A negative room is cut at the first part with nothing left to give.
      if (cut_dba_fits && over_room) begin
        cut_dba_fits <= 1'b0;
        cut_dba_level <= scan_part_q[PART_W-1:1];
        cut_dba_assured <= scan_part_q[0];
        cut_dba_left <= left_raw[CAP_W-1] ? '0 : left_raw[SUM_W-1:0];
      end
    end
  end

  assign cut_dba_busy = fetch_active_q || load_valid_q || scan_valid_q;

  // OPEN BEFORE THE CUT
  // Registered once the scan has ended. The guaranteed sweep reads it from
  // its third cycle on, which is at least two cycles later.
  logic [PART_W-1:0] cut_part;

  assign cut_part = {cut_dba_level, cut_dba_assured};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_dba_open <= '0;
    end else if (!cut_dba_busy) begin
      for (int t = 0; t < NUM_TERMS; t++) begin
        cut_dba_open[t] <= term_seen_q[t] && (term_part_q[t] < cut_part);
      end
    end
  end

endmodule
