// Guaranteed sums by frames left, burst reservations and the cut level of one port.
module ask_dba_cut
  import ask_pkg::*;
#(
    localparam int unsigned FL_IDX_W = 6,
    localparam int unsigned SUM_W = 17,
    localparam int unsigned CAP_W = 19,
    localparam int unsigned OH_W = OVERHEAD_W + 2
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  dba_cut_clear,
    input  logic                  dba_cut_add_valid_s2,
    input  logic [    TERM_W-1:0] dba_cut_add_terminal_s2,
    input  logic [  FL_IDX_W-1:0] dba_cut_add_bin_s2,
    input  logic [     SUM_W-1:0] dba_cut_add_words_s2,
    input  logic [      OH_W-1:0] dba_cut_overhead,
    input  logic                  dba_cut_start,
    input  logic [WORD_POS_W-1:0] dba_cut_frame_words,
    input  logic [WORD_POS_W-1:0] dba_cut_quiet_words,
    output logic                  cut_dba_busy,
    output logic                  cut_dba_fits,
    output logic [  FL_IDX_W-1:0] cut_dba_level,
    output logic [     SUM_W-1:0] cut_dba_left
);

  localparam int unsigned NUM_BINS = 2 ** FL_IDX_W;
  localparam logic [SUM_W-1:0] SUM_MAX = '1;

  // SUMS PER FRAMES LEFT
  logic [SUM_W-1:0] bin_sum_q[NUM_BINS];
  logic [  SUM_W:0] bin_add;
  logic [SUM_W-1:0] bin_next;

  assign bin_add  = {1'b0, bin_sum_q[dba_cut_add_bin_s2]} + {1'b0, dba_cut_add_words_s2};
  assign bin_next = bin_add[SUM_W] ? SUM_MAX : bin_add[SUM_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < NUM_BINS; b++) begin
        bin_sum_q[b] <= '0;
      end
    end else if (dba_cut_clear) begin
      for (int b = 0; b < NUM_BINS; b++) begin
        bin_sum_q[b] <= '0;
      end
    end else if (dba_cut_add_valid_s2) begin
      bin_sum_q[dba_cut_add_bin_s2] <= bin_next;
    end
  end

  // TERMINAL RESERVATIONS
  // One burst overhead is reserved for every terminal holding a guaranteed
  // request, so the count of such terminals is never multiplied out.
  logic [TERMS_PER_PORT-1:0] terminal_seen_q;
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

  // CUT LEVEL SCAN
  logic scan_active_q;
  logic [FL_IDX_W-1:0] scan_bin_q;
  logic [SUM_W-1:0] running_q;
  logic [SUM_W:0] running_add;
  logic [SUM_W-1:0] running_next;
  logic [CAP_W-1:0] left_raw;
  logic over_room;
  logic scan_last;

  assign running_add = {1'b0, running_q} + {1'b0, bin_sum_q[scan_bin_q]};
  assign running_next = running_add[SUM_W] ? SUM_MAX : running_add[SUM_W-1:0];
  assign over_room = $signed({{(CAP_W - SUM_W) {1'b0}}, running_next}) > capacity_q;
  assign left_raw = capacity_q - $signed({{(CAP_W - SUM_W) {1'b0}}, running_q});
  assign scan_last = scan_bin_q == FL_IDX_W'(NUM_BINS - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_active_q <= 1'b0;
      scan_bin_q <= '0;
      running_q <= '0;
      cut_dba_fits <= 1'b1;
      cut_dba_level <= '0;
      cut_dba_left <= '0;
    end else if (dba_cut_start) begin
      scan_active_q <= 1'b1;
      scan_bin_q <= '0;
      running_q <= '0;
      cut_dba_fits <= 1'b1;
      cut_dba_level <= '0;
      cut_dba_left <= '0;
    end else if (scan_active_q) begin
      scan_bin_q <= scan_bin_q + 1'b1;
      running_q  <= running_next;
      if (scan_last) begin
        scan_active_q <= 1'b0;
      end
      // The first bin whose running sum passes the room is the cut level.
      // A negative room is cut at the first bin with nothing left to give.
      if (cut_dba_fits && over_room) begin
        cut_dba_fits  <= 1'b0;
        cut_dba_level <= scan_bin_q;
        cut_dba_left  <= left_raw[CAP_W-1] ? '0 : left_raw[SUM_W-1:0];
      end
    end
  end

  assign cut_dba_busy = scan_active_q;

endmodule
