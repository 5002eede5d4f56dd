// Class reservations, request sums and weight sums of one port, worked out from its rows and guaranteed grants.
module ask_grant_share_tally
  import ask_pkg::*;
#(
    parameter int unsigned ALLOCS_PER_PORT = 4,
    parameter int unsigned NUM_TERMS = 4,
    localparam int unsigned TERM_IDX_W = $clog2(NUM_TERMS),
    localparam int unsigned TALLY_W = 17,
    localparam int unsigned OH_W = OVERHEAD_W + 2
) (
    input  logic [ALLOCS_PER_PORT-1:0][   TERM_IDX_W-1:0] row_terminal,
    input  logic [ALLOCS_PER_PORT-1:0][GRANT_WORDS_W-1:0] row_granted,      // guaranteed grant g
    input  logic [ALLOCS_PER_PORT-1:0][GRANT_WORDS_W-1:0] row_non_assured,
    input  logic [ALLOCS_PER_PORT-1:0][GRANT_WORDS_W-1:0] row_best_effort,
    input  logic [ALLOCS_PER_PORT-1:0][     WEIGHT_W-1:0] row_weight,
    input  logic [                             OH_W-1:0] overhead,
    output logic [                        NUM_TERMS-1:0] granted_terms,    // a g above zero
    output logic [                        NUM_TERMS-1:0] non_assured_terms,
    output logic [                        NUM_TERMS-1:0] best_effort_terms,
    output logic [                          TALLY_W-1:0] reserve_na,
    output logic [                          TALLY_W-1:0] reserve_be,
    output logic [                          TALLY_W-1:0] sum_na,
    output logic [                          TALLY_W-1:0] sum_be,
    output logic [                          TALLY_W-1:0] weight_na,
    output logic [                          TALLY_W-1:0] weight_be
);

  // TERMINALS OF EACH CLASS
  // A terminal first appears in the non-assured class when none of its IDs
  // has g above zero and one has N above zero, and in the best-effort class
  // when none has g or N and one has B.
  logic [NUM_TERMS-1:0] gn_terms;
  logic [NUM_TERMS-1:0] gnb_terms;

  always_comb begin
    granted_terms = '0;
    gn_terms = '0;
    gnb_terms = '0;
    for (int i = 0; i < ALLOCS_PER_PORT; i++) begin
      if (row_granted[i] != '0) begin
        granted_terms[row_terminal[i]] = 1'b1;
      end
      if ((row_granted[i] != '0) || (row_non_assured[i] != '0)) begin
        gn_terms[row_terminal[i]] = 1'b1;
      end
      if ((row_granted[i] != '0) || (row_non_assured[i] != '0) || (row_best_effort[i] != '0)) begin
        gnb_terms[row_terminal[i]] = 1'b1;
      end
    end
  end

  assign non_assured_terms = gn_terms & ~granted_terms;
  assign best_effort_terms = gnb_terms & ~gn_terms;

  // SUMS
  // The request sums saturate, as in the tally unit.
  logic [TALLY_W+1:0] sum_na_wide;
  logic [TALLY_W+1:0] sum_be_wide;

  always_comb begin
    reserve_na = '0;
    reserve_be = '0;
    sum_na_wide = '0;
    sum_be_wide = '0;
    weight_na = '0;
    weight_be = '0;
    for (int t = 0; t < NUM_TERMS; t++) begin
      if (non_assured_terms[t]) begin
        reserve_na = reserve_na + TALLY_W'(overhead);
      end
      if (best_effort_terms[t]) begin
        reserve_be = reserve_be + TALLY_W'(overhead);
      end
    end
    for (int i = 0; i < ALLOCS_PER_PORT; i++) begin
      sum_na_wide = sum_na_wide + (TALLY_W + 2)'(row_non_assured[i]);
      sum_be_wide = sum_be_wide + (TALLY_W + 2)'(row_best_effort[i]);
      if (row_non_assured[i] != '0) begin
        weight_na = weight_na + TALLY_W'(row_weight[i]);
      end
      if (row_best_effort[i] != '0) begin
        weight_be = weight_be + TALLY_W'(row_weight[i]);
      end
    end
  end

  assign sum_na = (sum_na_wide > (TALLY_W + 2)'({TALLY_W{1'b1}})) ? '1 : TALLY_W'(sum_na_wide);
  assign sum_be = (sum_be_wide > (TALLY_W + 2)'({TALLY_W{1'b1}})) ? '1 : TALLY_W'(sum_be_wide);

endmodule
