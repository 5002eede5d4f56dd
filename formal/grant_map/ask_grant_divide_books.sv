// Books of the round divider: the quotient against the words and weight it was started with.
module ask_grant_divide_books #(
    parameter int unsigned WORDS_W = 16,
    parameter int unsigned WEIGHT_W = 17,
    parameter int unsigned CHECK_WEIGHT_W = WEIGHT_W,  // weights checked, the rest are left alone
    localparam int unsigned QUOTIENT_W = WORDS_W + 16,
    localparam int unsigned PRODUCT_W = QUOTIENT_W + CHECK_WEIGHT_W + 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  start,
    input  logic [   WORDS_W-1:0] words,
    input  logic [  WEIGHT_W-1:0] weight,
    input  logic                  done,
    input  logic [QUOTIENT_W-1:0] quotient,
    output logic [   WORDS_W-1:0] started_words,
    output logic [  WEIGHT_W-1:0] started_weight,
    output logic                  quotient_wrong
);

  // INPUTS OF THE LAST START
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_words  <= '0;
      started_weight <= '0;
    end else if (start) begin
      started_words  <= words;
      started_weight <= weight;
    end
  end

  // The quotient is floor(words * 65,536 / weight), and zero for a zero weight.
  // A proof at a small size checks only the weights it offers, so that the
  // product stays narrow.
  logic [CHECK_WEIGHT_W-1:0] weight_checked;
  logic weight_in_range;
  logic [PRODUCT_W-1:0] dividend;
  logic [PRODUCT_W-1:0] below;
  logic [PRODUCT_W-1:0] above;

  assign weight_checked = CHECK_WEIGHT_W'(started_weight);
  assign weight_in_range = WEIGHT_W'(weight_checked) == started_weight;
  assign dividend = PRODUCT_W'(started_words) << 16;
  assign below = PRODUCT_W'(quotient) * PRODUCT_W'(weight_checked);
  assign above = below + PRODUCT_W'(weight_checked);
  assign quotient_wrong = done && weight_in_range && ((started_weight == '0) ? (quotient != '0) :
      ((below > dividend) || (above <= dividend)));

endmodule
