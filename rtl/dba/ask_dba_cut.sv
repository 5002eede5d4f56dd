// Guaranteed sums by frames left and part, burst reservations and the cut of one port.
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
    output logic signed [CAP_W-1:0] cut_dba_room
);

  localparam int unsigned NUM_BINS = MAX_FRAMES_LEFT;
  localparam int unsigned PART_W = FL_IDX_W + 1;
  localparam int unsigned NUM_PARTS = 2 * NUM_BINS;
  localparam logic [SUM_W-1:0] SUM_MAX = '1;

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

  // TERMINAL RESERVATIONS
  // One burst overhead is reserved for every terminal holding a guaranteed
  // request, so the count of such terminals is never multiplied out.
  logic [NUM_TERMS-1:0] terminal_seen_q;
  logic [SUM_W-1:0] reserve_q;
  logic reserve_new;

  assign reserve_new = dba_cut_add_valid_s2 && (dba_cut_add_words_s2 != '0) &&
      !terminal_seen_q[dba_cut_add_terminal_s2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      terminal_seen_q <= '0;
      reserve_q <= '0;
    end else if (dba_cut_clear) begin
      terminal_seen_q <= '0;
      reserve_q <= '0;
    end else if (reserve_new) begin
      terminal_seen_q[dba_cut_add_terminal_s2] <= 1'b1;
      reserve_q <= reserve_q + SUM_W'(dba_cut_overhead);
    end
  end

  // ROOM
  logic signed [CAP_W-1:0] capacity_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capacity_q <= '0;
    end else if (dba_cut_start) begin
      capacity_q <= $signed(CAP_W'(dba_cut_frame_words)) - $signed(CAP_W'(dba_cut_quiet_words)) -
          $signed(CAP_W'(reserve_q));
    end
  end

  assign cut_dba_room = capacity_q;

  // CUT SCAN
  // The part sum is fetched a cycle ahead, so the 128-way select stays out
  // of the add and room compare.
  logic fetch_active_q;
  logic [PART_W-1:0] fetch_part_q;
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_active_q <= 1'b0;
      fetch_part_q   <= '0;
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
      scan_valid_q <= fetch_active_q;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_active_q) begin
      scan_part_q <= fetch_part_q;
      scan_sum_q  <= part_sum_q[fetch_part_q];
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

  assign cut_dba_busy = fetch_active_q || scan_valid_q;

endmodule
