// Three-stage multiply of a 3.32 rate by elapsed cycles, saturated at the bucket range.
module ask_pol_mul
  import ask_pkg::*;
(
    input  logic              clk,
    input  logic              mul_in_valid_s0,
    input  logic [RATE_W-1:0] mul_in_rate_s0,
    input  logic [ NOW_W-1:0] mul_in_elapsed_s0,
    input  logic              mul_in_valid_s1,
    input  logic              mul_in_valid_s2,
    output logic [BUCKET_W:0] mul_out_tokens_s3   // product, or 2^BUCKET_W when it is larger
);

  localparam int unsigned RATE_LO_W = RATE_W / 2;
  localparam int unsigned RATE_HI_W = RATE_W - RATE_LO_W;
  localparam int unsigned ELAPSED_LO_W = NOW_W / 2;
  localparam int unsigned ELAPSED_HI_W = NOW_W - ELAPSED_LO_W;
  localparam int unsigned PART_W = RATE_HI_W + ELAPSED_HI_W;
  localparam int unsigned SUM_W = PART_W + RATE_LO_W + 1;
  localparam int unsigned PRODUCT_W = RATE_W + NOW_W + 1;

  // PARTIAL PRODUCTS
  logic [RATE_LO_W-1:0] rate_lo_s0;
  logic [RATE_HI_W-1:0] rate_hi_s0;
  logic [ELAPSED_LO_W-1:0] elapsed_lo_s0;
  logic [ELAPSED_HI_W-1:0] elapsed_hi_s0;
  logic [PART_W-1:0] part_ll_s1;
  logic [PART_W-1:0] part_lh_s1;
  logic [PART_W-1:0] part_hl_s1;
  logic [PART_W-1:0] part_hh_s1;

  assign rate_lo_s0 = mul_in_rate_s0[RATE_LO_W-1:0];
  assign rate_hi_s0 = mul_in_rate_s0[RATE_W-1:RATE_LO_W];
  assign elapsed_lo_s0 = mul_in_elapsed_s0[ELAPSED_LO_W-1:0];
  assign elapsed_hi_s0 = mul_in_elapsed_s0[NOW_W-1:ELAPSED_LO_W];

  always_ff @(posedge clk) begin
    if (mul_in_valid_s0) begin
      part_ll_s1 <= PART_W'(rate_lo_s0) * PART_W'(elapsed_lo_s0);
      part_lh_s1 <= PART_W'(rate_lo_s0) * PART_W'(elapsed_hi_s0);
      part_hl_s1 <= PART_W'(rate_hi_s0) * PART_W'(elapsed_lo_s0);
      part_hh_s1 <= PART_W'(rate_hi_s0) * PART_W'(elapsed_hi_s0);
    end
  end

  // TWO PARTIAL SUMS
  // sum_low carries weight 1 and sum_high weight 2^ELAPSED_LO_W.
  logic [SUM_W-1:0] sum_low_s2;
  logic [SUM_W-1:0] sum_high_s2;

  always_ff @(posedge clk) begin
    if (mul_in_valid_s1) begin
      sum_low_s2  <= SUM_W'(part_ll_s1) + (SUM_W'(part_hl_s1) << RATE_LO_W);
      sum_high_s2 <= SUM_W'(part_lh_s1) + (SUM_W'(part_hh_s1) << RATE_LO_W);
    end
  end

  // FINAL SUM AND SATURATION
  logic [PRODUCT_W-1:0] product_s2;
  logic                 product_large_s2;

  assign product_s2 = PRODUCT_W'(sum_low_s2) + (PRODUCT_W'(sum_high_s2) << ELAPSED_LO_W);
  assign product_large_s2 = |product_s2[PRODUCT_W-1:BUCKET_W];

  always_ff @(posedge clk) begin
    if (mul_in_valid_s2) begin
      mul_out_tokens_s3 <= product_large_s2 ? {1'b1, {BUCKET_W{1'b0}}} : {1'b0, product_s2[BUCKET_W-1:0]};
    end
  end

endmodule
