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
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned BYTES = NOW_W / BYTE_W;
  localparam int unsigned PART_W = RATE_HI_W + BYTE_W;
  localparam int unsigned SUM_W = RATE_W + ELAPSED_LO_W + 1;
  localparam int unsigned PRODUCT_W = RATE_W + NOW_W + 1;
  localparam int unsigned LOW_SPLIT = 24;  // bits of the final sum below the carry select
  localparam int unsigned HIGH_W = PRODUCT_W - ELAPSED_LO_W - LOW_SPLIT;
  localparam int unsigned HIGH_KEPT_W = BUCKET_W - ELAPSED_LO_W - LOW_SPLIT;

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
  // One product per rate half and elapsed byte. Products of 16 elapsed bits
  // left as little as 180 ps of the cycle in the layout build.
  logic [BYTES-1:0][PART_W-1:0] part_lo_s2;
  logic [BYTES-1:0][PART_W-1:0] part_hi_s2;

  for (genvar k = 0; k < BYTES; k++) begin : g_part
    always_ff @(posedge clk) begin
      if (mul_in_valid_s1) begin
        part_lo_s2[k] <= PART_W'(rate_lo_s1) * PART_W'(elapsed_for_lo_s1[BYTE_W*k+:BYTE_W]);
        part_hi_s2[k] <= PART_W'(rate_hi_s1) * PART_W'(elapsed_for_hi_s1[BYTE_W*k+:BYTE_W]);
      end
    end
  end

  // TWO PARTIAL SUMS
  // sum_low carries weight 1 and sum_high weight 2^ELAPSED_LO_W.
  logic [SUM_W-1:0] sum_low_s3;
  logic [SUM_W-1:0] sum_high_s3;

  always_ff @(posedge clk) begin
    if (mul_in_valid_s2) begin
      sum_low_s3 <= SUM_W'(part_lo_s2[0]) + (SUM_W'(part_lo_s2[1]) << BYTE_W) +
          (SUM_W'(part_hi_s2[0]) << RATE_LO_W) + (SUM_W'(part_hi_s2[1]) << (RATE_LO_W + BYTE_W));
      sum_high_s3 <= SUM_W'(part_lo_s2[2]) + (SUM_W'(part_lo_s2[3]) << BYTE_W) +
          (SUM_W'(part_hi_s2[2]) << RATE_LO_W) + (SUM_W'(part_hi_s2[3]) << (RATE_LO_W + BYTE_W));
    end
  end

  // FINAL SUM AND SATURATION
  // The low ELAPSED_LO_W bits of the product are those of sum_low. Above them
  // the sum is a carry-select pair split LOW_SPLIT bits up. The keep attribute
  // holds the two high sums apart, as in the refill sum.
  logic [LOW_SPLIT:0] final_low_s3;
  (* keep *) logic [HIGH_W-1:0] final_high_s3;
  (* keep *) logic [HIGH_W-1:0] final_high_carry_s3;
  logic [HIGH_W-1:0] final_high_sel_s3;
  logic product_large_s3;
  logic [BUCKET_W-1:0] product_s3;

  assign final_low_s3 = (LOW_SPLIT + 1)'(sum_low_s3[ELAPSED_LO_W+:LOW_SPLIT]) +
      (LOW_SPLIT + 1)'(sum_high_s3[LOW_SPLIT-1:0]);
  assign final_high_s3 = HIGH_W'(sum_low_s3[SUM_W-1:ELAPSED_LO_W+LOW_SPLIT]) +
      sum_high_s3[LOW_SPLIT+:HIGH_W];
  assign final_high_carry_s3 = HIGH_W'(sum_low_s3[SUM_W-1:ELAPSED_LO_W+LOW_SPLIT]) +
      sum_high_s3[LOW_SPLIT+:HIGH_W] + 1'b1;
  assign final_high_sel_s3 = final_low_s3[LOW_SPLIT] ? final_high_carry_s3 : final_high_s3;

  assign product_large_s3 = |final_high_sel_s3[HIGH_W-1:HIGH_KEPT_W];
  assign product_s3 = {
    final_high_sel_s3[HIGH_KEPT_W-1:0], final_low_s3[LOW_SPLIT-1:0], sum_low_s3[ELAPSED_LO_W-1:0]
  };

  always_ff @(posedge clk) begin
    if (mul_in_valid_s3) begin
      mul_out_tokens_s4 <= product_large_s3 ? {1'b1, {BUCKET_W{1'b0}}} : {1'b0, product_s3};
    end
  end

endmodule
