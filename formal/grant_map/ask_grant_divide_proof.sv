// Proof harness for the round divider alone: every quotient is the floor of words * 65,536 / weight.
module ask_grant_divide_proof #(
    parameter int unsigned WORDS_W = 16,
    parameter int unsigned WEIGHT_W = 17,
    parameter int unsigned WORDS_BITS = 6,  // width of the words offered
    parameter int unsigned WEIGHT_BITS = 3,  // width of the weight sum offered
    localparam int unsigned QUOTIENT_W = WORDS_W + 16,
    localparam int unsigned STEP_W = $clog2(QUOTIENT_W + 1),
    localparam int unsigned PRODUCT_W = QUOTIENT_W + WEIGHT_W + 1
) (
    input logic                clk,
    input logic                rst_n,
    input logic                env_start,
    input logic [ WORDS_W-1:0] env_words,
    input logic [WEIGHT_W-1:0] env_weight
);

  // DIVIDER UNDER PROOF
  // A start comes only while the divider is idle, as in the share.
  logic busy;
  logic done;
  logic [QUOTIENT_W-1:0] quotient;

  ask_dba_divide #(
      .WORDS_W (WORDS_W),
      .WEIGHT_W(WEIGHT_W)
  ) u_divide (
      .clk                  (clk),
      .rst_n                (rst_n),
      .share_divide_start   (env_start),
      .share_divide_words   (env_words),
      .share_divide_weight  (env_weight),
      .divide_share_busy    (busy),
      .divide_share_done    (done),
      .divide_share_quotient(quotient)
  );

  // BOOKS OF THE DIVIDER
  logic [WORDS_W-1:0] started_words;
  logic [WEIGHT_W-1:0] started_weight;
  logic quotient_wrong;

  ask_grant_divide_books #(
      .WORDS_W (WORDS_W),
      .WEIGHT_W(WEIGHT_W)
  ) u_books (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (env_start),
      .words         (env_words),
      .weight        (env_weight),
      .done          (done),
      .quotient      (quotient),
      .started_words (started_words),
      .started_weight(started_weight),
      .quotient_wrong(quotient_wrong)
  );

  // STEPS OF THE DIVISION
  // After s steps the quotient holds the top s bits of the result, the
  // remainder is what is left of the top s bits of the dividend, and the
  // dividend register has been shifted by s.
  logic [PRODUCT_W-1:0] dividend;
  logic [PRODUCT_W-1:0] dividend_top;
  logic [PRODUCT_W-1:0] partial_product;
  logic step_wrong;
  logic result_wrong;
  logic idle_wrong;
  logic range_wrong;

  assign dividend = PRODUCT_W'(started_words) << 16;
  assign dividend_top = dividend >> (QUOTIENT_W - int'(u_divide.steps_q));
  assign partial_product = PRODUCT_W'(quotient) * PRODUCT_W'(started_weight);
  assign step_wrong = u_divide.active_q && ((started_weight == '0) ||
      (u_divide.divisor_q != started_weight) || (int'(u_divide.steps_q) >= QUOTIENT_W) ||
      (u_divide.dividend_q != QUOTIENT_W'(dividend << u_divide.steps_q)) ||
      (u_divide.remainder_q >= started_weight) ||
      ((PRODUCT_W'(quotient) >> u_divide.steps_q) != '0) ||
      (partial_product + PRODUCT_W'(u_divide.remainder_q) != dividend_top));
  assign result_wrong = done && !u_divide.active_q && (started_weight != '0) &&
      ((u_divide.remainder_q >= started_weight) ||
       (partial_product + PRODUCT_W'(u_divide.remainder_q) != dividend));
  assign idle_wrong = done && u_divide.active_q;
  assign range_wrong = ((started_words >> WORDS_BITS) != '0) || ((started_weight >> WEIGHT_BITS) != '0);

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
    assume ((env_words >> WORDS_BITS) == '0);
    assume ((env_weight >> WEIGHT_BITS) == '0);
    assume (!(env_start && busy));
  end

  // QUOTIENT OF EVERY DIVISION
  always_comb begin
    assert (!(rst_n && quotient_wrong));
    assert (!(rst_n && step_wrong));
    assert (!(rst_n && result_wrong));
    assert (!(rst_n && idle_wrong));
    assert (!(rst_n && range_wrong));
  end

  // REACHABILITY
  always_comb begin
    cover (rst_n && done && (started_weight > WEIGHT_W'(2)) && (quotient != '0) &&
           (u_divide.remainder_q != '0));
  end
`endif

endmodule
