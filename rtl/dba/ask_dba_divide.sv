// Serial divider for the round factor k = floor(words * 65536 / weight).
module ask_dba_divide #(
    parameter int unsigned WORDS_W = 16,
    parameter int unsigned WEIGHT_W = 17,
    localparam int unsigned QUOTIENT_W = WORDS_W + 16,
    localparam int unsigned STEP_W = $clog2(QUOTIENT_W + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  share_divide_start,
    input  logic [   WORDS_W-1:0] share_divide_words,
    input  logic [  WEIGHT_W-1:0] share_divide_weight,
    output logic                  divide_share_busy,
    output logic                  divide_share_done,
    output logic [QUOTIENT_W-1:0] divide_share_quotient
);

  // RESTORING DIVISION, ONE BIT PER CYCLE
  logic [QUOTIENT_W-1:0] dividend_q;
  logic [WEIGHT_W-1:0] divisor_q;
  logic [WEIGHT_W-1:0] remainder_q;
  logic [STEP_W-1:0] steps_q;
  logic active_q;
  logic [WEIGHT_W:0] partial;
  logic [WEIGHT_W-1:0] reduced;
  logic take;

  assign partial = {remainder_q, dividend_q[QUOTIENT_W-1]};
  assign take = partial >= {1'b0, divisor_q};
  assign reduced = partial[WEIGHT_W-1:0] - divisor_q;

  // CONTROL
  // A start is taken only while the divider is idle. It clears the quotient and sets these
  // two flops, but loads no operand. The share starts a division straight from its class
  // compare, and a load on start put that compare in front of every operand enable.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      divide_share_done <= 1'b0;
    end else begin
      divide_share_done <= 1'b0;
      if (active_q) begin
        if (steps_q == STEP_W'(QUOTIENT_W - 1)) begin
          active_q <= 1'b0;
          divide_share_done <= 1'b1;
        end
      end else if (share_divide_start) begin
        // A zero weight sum gives k = 0 at once, so the round adds nothing.
        active_q <= share_divide_weight != '0;
        divide_share_done <= share_divide_weight == '0;
      end
    end
  end

  // STEPS AND QUOTIENT
  // The quotient is held after a division, because the share reads it through the whole
  // round sweep.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      steps_q <= '0;
      divide_share_quotient <= '0;
    end else if (active_q) begin
      steps_q <= steps_q + 1'b1;
      divide_share_quotient <= {divide_share_quotient[QUOTIENT_W-2:0], take};
    end else begin
      steps_q <= '0;
      if (share_divide_start) begin
        divide_share_quotient <= '0;
      end
    end
  end

  // OPERANDS
  // While idle the operands follow the inputs, so a start finds them loaded.
  always_ff @(posedge clk) begin
    if (active_q) begin
      dividend_q  <= {dividend_q[QUOTIENT_W-2:0], 1'b0};
      remainder_q <= take ? reduced : partial[WEIGHT_W-1:0];
    end else begin
      dividend_q  <= {share_divide_words, 16'd0};
      divisor_q   <= share_divide_weight;
      remainder_q <= '0;
    end
  end

  assign divide_share_busy = active_q;

endmodule
