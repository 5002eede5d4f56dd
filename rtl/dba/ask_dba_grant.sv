// Guaranteed grant sweep of one port in serving order, with the budget write-back.
module ask_dba_grant
  import ask_pkg::*;
#(
    parameter int unsigned ALLOCS_PER_PORT = 512,
    parameter int unsigned NUM_TERMS = TERMS_PER_PORT,
    localparam int unsigned ALLOC_IDX_W = $clog2(ALLOCS_PER_PORT),
    localparam int unsigned FL_IDX_W = 6,
    localparam int unsigned SUM_W = 17,
    localparam int unsigned OH_W = OVERHEAD_W + 2
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              dba_grant_start,
    input  logic                              dba_grant_active,
    input  logic          [  ALLOC_IDX_W-1:0] dba_grant_rotate,
    input  logic          [       PORT_W-1:0] dba_grant_port,
    input  logic                              dba_grant_fits,
    input  logic          [     FL_IDX_W-1:0] dba_grant_level,
    input  logic                              dba_grant_assured,
    input  logic          [        SUM_W-1:0] dba_grant_left,
    input  logic          [         OH_W-1:0] dba_grant_overhead,
    input  logic          [    NUM_TERMS-1:0] dba_grant_open,
    output logic                              grant_dba_read_valid,
    output logic          [  ALLOC_IDX_W-1:0] grant_dba_read_alloc,
    input  logic          [       TERM_W-1:0] dba_grant_terminal_g1,
    input  logic                              dba_grant_report_req_g1,
    input  logic          [     FL_IDX_W-1:0] dba_grant_bin_g1,
    input  logic          [        SUM_W-1:0] dba_grant_guaranteed_g1,
    input  logic          [        SUM_W-1:0] dba_grant_first_g1,
    input  logic          [GRANT_WORDS_W-1:0] dba_grant_poll_g1,
    input  logic          [     BUDGET_W-1:0] dba_grant_budget_g1,
    input  logic          [     BUDGET_W-1:0] dba_grant_assured_budget_g1,
    output logic                              grant_dba_complete,
    output logic                              grant_dba_valid_g3,
    output logic          [  ALLOC_IDX_W-1:0] grant_dba_alloc_g3,
    output logic          [       TERM_W-1:0] grant_dba_terminal_g3,
    output logic                              grant_dba_report_req_g3,
    output logic          [GRANT_WORDS_W-1:0] grant_dba_size_g3,
    output logic                              dba_map_budget_valid,
    output budget_write_t                     dba_map_budget
);

  localparam int unsigned ALLOC_COUNT_W = ALLOC_IDX_W + 1;

  typedef struct packed {
    logic [TERM_W-1:0] terminal;
    logic report_req;
    logic [FL_IDX_W-1:0] bin;
    logic [SUM_W-1:0] guaranteed;
    logic [SUM_W-1:0] first;
    logic [GRANT_WORDS_W-1:0] poll;
    logic [BUDGET_W-1:0] budget;
    logic [BUDGET_W-1:0] assured_budget;
  } grant_row_t;

  // SWEEP IN SERVING ORDER
  // The k-th ID read is the bit reversal of r + k, with r the reversed index
  // of the map frame.
  logic [ALLOC_COUNT_W-1:0] grant_count_q;
  logic grant_issue;
  logic grant_valid_g1;
  logic grant_valid_g2;
  logic grant_valid_g3;
  logic grant_valid_g4;
  logic [ALLOC_IDX_W-1:0] grant_alloc_g1;
  logic [ALLOC_IDX_W-1:0] grant_alloc_g2;

  assign grant_issue = dba_grant_active && !grant_count_q[ALLOC_IDX_W];
  assign grant_dba_read_valid = grant_issue;
  logic [ALLOC_IDX_W-1:0] grant_order;

  assign grant_order = dba_grant_rotate + grant_count_q[ALLOC_IDX_W-1:0];

  for (genvar b = 0; b < ALLOC_IDX_W; b++) begin : g_reverse
    assign grant_dba_read_alloc[b] = grant_order[ALLOC_IDX_W-1-b];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_count_q  <= '0;
      grant_valid_g1 <= 1'b0;
      grant_valid_g2 <= 1'b0;
      grant_valid_g3 <= 1'b0;
    end else begin
      if (dba_grant_start) begin
        grant_count_q <= '0;
      end else if (grant_issue) begin
        grant_count_q <= grant_count_q + 1'b1;
      end
      grant_valid_g1 <= grant_issue;
      grant_valid_g2 <= grant_valid_g1;
      grant_valid_g3 <= grant_valid_g2;
    end
  end

  assign grant_dba_complete = grant_count_q[ALLOC_IDX_W] && !grant_valid_g1 && !grant_valid_g2 &&
      !grant_valid_g3 && !grant_valid_g4;

  grant_row_t grant_row_g2;

  always_ff @(posedge clk) begin
    if (grant_issue) begin
      grant_alloc_g1 <= grant_dba_read_alloc;
    end
    if (grant_valid_g1) begin
      grant_alloc_g2 <= grant_alloc_g1;
      grant_row_g2 <= '{
          terminal: dba_grant_terminal_g1,
          report_req: dba_grant_report_req_g1,
          bin: dba_grant_bin_g1,
          guaranteed: dba_grant_guaranteed_g1,
          first: dba_grant_first_g1,
          poll: dba_grant_poll_g1,
          budget: dba_grant_budget_g1,
          assured_budget: dba_grant_assured_budget_g1
      };
    end
  end

  // GRANT OF ONE ID
  // IDs below the cut level get G and above it nothing. At the level each ID
  // takes its words in the cut part from what is left, after one overhead
  // when its terminal is not open yet, which needs more than an overhead
  // left. A cut in the assured parts adds the first part whole.
  localparam int unsigned DIFF_W = SUM_W + 2;
  logic [SUM_W-1:0] grant_left_q;
  logic [NUM_TERMS-1:0] grant_opened_q;
  logic [SUM_W-1:0] grant_part_g2;
  logic grant_open_read_g2;
  logic grant_opened_last_q;
  logic [TERM_W-1:0] grant_opened_terminal_q;
  logic [SUM_W-1:0] grant_overhead;
  logic grant_at_level_g2;
  logic grant_open_g2;
  logic grant_can_open_g2;
  logic grant_take_g2;
  logic grant_opens_g2;
  logic grant_short_g2;
  logic [SUM_W-1:0] grant_room_g2;
  logic [SUM_W-1:0] grant_left_less_g2;
  logic [SUM_W-1:0] grant_first_left_g2;
  logic [SUM_W-1:0] grant_first_left_less_g2;
  logic signed [DIFF_W-1:0] grant_open_diff_g2;
  logic signed [DIFF_W-1:0] grant_opened_diff_g2;
  logic signed [DIFF_W-1:0] grant_diff_g2;
  logic [SUM_W-1:0] grant_share_g2;
  logic [SUM_W-1:0] grant_words_g2;

  // The part and the open flag are taken a cycle ahead, so neither the
  // subtraction nor the 128-way select meets the room arithmetic. An opening
  // by the item just before is not in that read yet and comes from a bypass.
  always_ff @(posedge clk) begin
    if (grant_valid_g1) begin
      grant_part_g2 <= dba_grant_assured ? (dba_grant_guaranteed_g1 - dba_grant_first_g1) :
          dba_grant_first_g1;
      grant_open_read_g2 <= dba_grant_open[dba_grant_terminal_g1] ||
          grant_opened_q[dba_grant_terminal_g1];
    end
    grant_opened_terminal_q <= grant_row_g2.terminal;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_opened_last_q <= 1'b0;
    end else begin
      grant_opened_last_q <= grant_valid_g2 && grant_opens_g2;
    end
  end

  assign grant_overhead = SUM_W'(dba_grant_overhead);
  assign grant_at_level_g2 = !dba_grant_fits && (grant_row_g2.bin == dba_grant_level);
  assign grant_open_g2 = grant_open_read_g2 ||
      (grant_opened_last_q && (grant_opened_terminal_q == grant_row_g2.terminal));
  assign grant_can_open_g2 = grant_left_q > grant_overhead;
  assign grant_take_g2 = grant_at_level_g2 && (grant_part_g2 != '0) &&
      (grant_open_g2 || grant_can_open_g2);
  assign grant_opens_g2 = grant_take_g2 && !grant_open_g2;

  // Both outcomes, open and opened now, and the words with the first part
  // added, are formed in parallel, so only selects follow the sign.
  assign grant_open_diff_g2 = $signed(DIFF_W'(grant_left_q)) - $signed(DIFF_W'(grant_part_g2));
  assign grant_opened_diff_g2 = $signed(
      DIFF_W'(grant_left_q)
  ) - $signed(
      DIFF_W'(grant_overhead)
  ) - $signed(
      DIFF_W'(grant_part_g2)
  );
  assign grant_left_less_g2 = grant_left_q - grant_overhead;
  assign grant_first_left_g2 = grant_row_g2.first + grant_left_q;
  assign grant_first_left_less_g2 = grant_row_g2.first + grant_left_q - grant_overhead;
  assign grant_diff_g2 = grant_open_g2 ? grant_open_diff_g2 : grant_opened_diff_g2;
  assign grant_short_g2 = grant_diff_g2[DIFF_W-1];
  assign grant_room_g2 = grant_open_g2 ? grant_left_q : grant_left_less_g2;
  assign grant_share_g2 = !grant_take_g2 ? '0 : (grant_short_g2 ? grant_room_g2 : grant_part_g2);

  always_comb begin
    if (dba_grant_fits || (grant_row_g2.bin < dba_grant_level)) begin
      grant_words_g2 = grant_row_g2.guaranteed;
    end else if (!grant_at_level_g2) begin
      grant_words_g2 = '0;
    end else if (!dba_grant_assured) begin
      grant_words_g2 = grant_share_g2;
    end else if (!grant_take_g2) begin
      grant_words_g2 = grant_row_g2.first;
    end else if (!grant_short_g2) begin
      grant_words_g2 = grant_row_g2.guaranteed;
    end else begin
      grant_words_g2 = grant_open_g2 ? grant_first_left_g2 : grant_first_left_less_g2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_left_q   <= '0;
      grant_opened_q <= '0;
    end else if (dba_grant_start) begin
      grant_left_q   <= dba_grant_left;
      grant_opened_q <= '0;
    end else if (grant_valid_g2 && grant_take_g2) begin
      grant_left_q <= grant_short_g2 ? '0 : SUM_W'(grant_diff_g2);
      if (grant_opens_g2) begin
        grant_opened_q[grant_row_g2.terminal] <= 1'b1;
      end
    end
  end

  logic [GRANT_WORDS_W-1:0] grant_poll_g3;
  logic [BUDGET_W-1:0] grant_budget_g3;
  logic [BUDGET_W-1:0] grant_assured_budget_g3;

  always_ff @(posedge clk) begin
    if (grant_valid_g2) begin
      grant_dba_alloc_g3 <= grant_alloc_g2;
      grant_dba_terminal_g3 <= grant_row_g2.terminal;
      grant_dba_report_req_g3 <= grant_row_g2.report_req;
      grant_dba_size_g3 <= GRANT_WORDS_W'(grant_words_g2);
      grant_poll_g3 <= grant_row_g2.poll;
      grant_budget_g3 <= grant_row_g2.budget;
      grant_assured_budget_g3 <= grant_row_g2.assured_budget;
    end
  end

  assign grant_dba_valid_g3 = grant_valid_g3;

  // BUDGET WRITE-BACK
  // The grant is split in the order poll, fixed, assured, over two stages so
  // that no stage holds more than one subtraction. With rest = max(0, g - q),
  // the fixed budget keeps bf - rest and the assured budget ba, or, when the
  // rest goes past bf, nothing and (bf + ba) - rest.
  localparam int unsigned SPLIT_W = BUDGET_W + 2;
  logic [ALLOC_IDX_W-1:0] grant_alloc_g4;
  logic [GRANT_WORDS_W-1:0] split_rest_g4;
  logic [BUDGET_W-1:0] split_budget_g4;
  logic [BUDGET_W-1:0] split_assured_budget_g4;
  logic [BUDGET_W:0] split_both_g4;
  logic split_poll_missed_g4;
  logic signed [SPLIT_W-1:0] split_fixed_left_g4;
  logic [BUDGET_W-1:0] split_both_left_g4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_valid_g4 <= 1'b0;
      dba_map_budget_valid <= 1'b0;
    end else begin
      grant_valid_g4 <= grant_valid_g3;
      dba_map_budget_valid <= grant_valid_g4;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_valid_g3) begin
      grant_alloc_g4 <= grant_dba_alloc_g3;
      split_rest_g4 <= (grant_dba_size_g3 > grant_poll_g3) ? grant_dba_size_g3 - grant_poll_g3 : '0;
      split_poll_missed_g4 <= grant_dba_size_g3 < grant_poll_g3;
      split_budget_g4 <= grant_budget_g3;
      split_assured_budget_g4 <= grant_assured_budget_g3;
      split_both_g4 <= (BUDGET_W + 1)'(grant_budget_g3) + (BUDGET_W + 1)'(grant_assured_budget_g3);
    end
  end

  assign split_fixed_left_g4 = $signed(
      SPLIT_W'(split_budget_g4)
  ) - $signed(
      SPLIT_W'(split_rest_g4)
  );
  assign split_both_left_g4 = BUDGET_W'(split_both_g4 - (BUDGET_W + 1)'(split_rest_g4));

  always_ff @(posedge clk) begin
    if (grant_valid_g4) begin
      dba_map_budget <= '{
          poll_missed: split_poll_missed_g4,
          alloc: ALLOC_W'(grant_alloc_g4),
          port: dba_grant_port,
          remaining: split_fixed_left_g4[SPLIT_W-1] ? '0 : BUDGET_W'(split_fixed_left_g4),
          assured_remaining:
          split_fixed_left_g4[SPLIT_W-1]
          ?
          split_both_left_g4
          :
          split_assured_budget_g4
      };
    end
  end

endmodule
