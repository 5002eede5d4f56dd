// Four-stage multiply of a 3.32 rate by elapsed cycles, saturated at the bucket range.
module ask_pol_mul
  import ask_pkg::*;
(
    input  logic              clk,
    input  logic              mul_in_valid_s0,
    input  logic [RATE_W-1:0] mul_in_rate_s0,
    input  logic [ NOW_W-1:0] mul_in_elapsed_s0,
    input  logic              mul_in_valid_s1,
    input  logic              mul_in_valid_s2,
    input  logic              mul_in_valid_s3,
    output logic [BUCKET_W:0] mul_out_tokens_s4   // product, or 2^BUCKET_W when it is larger
);

  localparam int unsigned RATE_LO_W = RATE_W / 2;
  localparam int unsigned RATE_HI_W = RATE_W - RATE_LO_W;
  localparam int unsigned ELAPSED_LO_W = NOW_W / 2;
  localparam int unsigned ELAPSED_HI_W = NOW_W - ELAPSED_LO_W;
  localparam int unsigned PART_W = RATE_HI_W + ELAPSED_HI_W;
  localparam int unsigned SUM_W = PART_W + RATE_LO_W + 1;
  localparam int unsigned PRODUCT_W = RATE_W + NOW_W + 1;

  // INPUT REGISTERS
  // The elapsed time is held once for each rate half, so that every copy
  // feeds one partial-product array only. Synthesis would join equal
  // registers, which the keep attribute prevents.
  logic [RATE_LO_W-1:0] rate_lo_s1;
  logic [RATE_HI_W-1:0] rate_hi_s1;
  (* keep *) logic [NOW_W-1:0] elapsed_for_lo_s1;
  (* keep *) logic [NOW_W-1:0] elapsed_for_hi_s1;

  always_ff @(posedge clk) begin
    if (mul_in_valid_s0) begin
      rate_lo_s1 <= mul_in_rate_s0[RATE_LO_W-1:0];
      rate_hi_s1 <= mul_in_rate_s0[RATE_W-1:RATE_LO_W];
    end
  end

  always_ff @(posedge clk) begin
    if (mul_in_valid_s0) begin
      elapsed_for_lo_s1 <= mul_in_elapsed_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (mul_in_valid_s0) begin
      elapsed_for_hi_s1 <= mul_in_elapsed_s0;
    end
  end

  // PARTIAL PRODUCTS
  logic [PART_W-1:0] part_ll_s2;
  logic [PART_W-1:0] part_lh_s2;
  logic [PART_W-1:0] part_hl_s2;
  logic [PART_W-1:0] part_hh_s2;

  always_ff @(posedge clk) begin
    if (mul_in_valid_s1) begin
      part_ll_s2 <= PART_W'(rate_lo_s1) * PART_W'(elapsed_for_lo_s1[ELAPSED_LO_W-1:0]);
      part_lh_s2 <= PART_W'(rate_lo_s1) * PART_W'(elapsed_for_lo_s1[NOW_W-1:ELAPSED_LO_W]);
      part_hl_s2 <= PART_W'(rate_hi_s1) * PART_W'(elapsed_for_hi_s1[ELAPSED_LO_W-1:0]);
      part_hh_s2 <= PART_W'(rate_hi_s1) * PART_W'(elapsed_for_hi_s1[NOW_W-1:ELAPSED_LO_W]);
    end
  end

  // TWO PARTIAL SUMS
  // sum_low carries weight 1 and sum_high weight 2^ELAPSED_LO_W.
  logic [SUM_W-1:0] sum_low_s3;
  logic [SUM_W-1:0] sum_high_s3;

  always_ff @(posedge clk) begin
    if (mul_in_valid_s2) begin
      sum_low_s3  <= SUM_W'(part_ll_s2) + (SUM_W'(part_hl_s2) << RATE_LO_W);
      sum_high_s3 <= SUM_W'(part_lh_s2) + (SUM_W'(part_hh_s2) << RATE_LO_W);
    end
  end

  // FINAL SUM AND SATURATION
  logic [PRODUCT_W-1:0] product_s3;
  logic                 product_large_s3;

  assign product_s3 = PRODUCT_W'(sum_low_s3) + (PRODUCT_W'(sum_high_s3) << ELAPSED_LO_W);
  assign product_large_s3 = |product_s3[PRODUCT_W-1:BUCKET_W];

  always_ff @(posedge clk) begin
    if (mul_in_valid_s3) begin
      mul_out_tokens_s4 <= product_large_s3 ? {1'b1, {BUCKET_W{1'b0}}} : {1'b0, product_s3[BUCKET_W-1:0]};
    end
  end

endmodule
