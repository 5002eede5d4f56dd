// Next burst after a given terminal in a burst table, bursts being in terminal order.
module ask_tl_next
  import ask_pkg::*;
(
    input  logic [TERMS_PER_PORT-1:0] burst_valid,
    input  logic                      from_valid,     // low: search from terminal 0
    input  logic [        TERM_W-1:0] from_terminal,
    output logic                      next_valid,
    output logic [        TERM_W-1:0] next_terminal
);

  logic [TERMS_PER_PORT-1:0]             candidate;
  logic [TERMS_PER_PORT-1:0]             found;
  logic [TERMS_PER_PORT-1:0][TERM_W-1:0] index;

  // CANDIDATES ABOVE THE START POINT
  always_comb begin
    for (int t = 0; t < TERMS_PER_PORT; t++) begin
      candidate[t] = burst_valid[t] && (!from_valid || (TERM_W'(t) > from_terminal));
    end
  end

  // LOWEST CANDIDATE, PAIRWISE TREE
  // Each level halves the nodes in place, so the depth is TERM_W muxes. A
  // carry-based lowest-bit isolation here became a 128-cell ripple chain.
  always_comb begin
    found = candidate;
    index = '0;
    for (int level = 0; level < TERM_W; level++) begin
      for (int n = 0; n < (TERMS_PER_PORT >> (level + 1)); n++) begin
        index[n] = found[2*n] ? index[2*n] : (index[2*n+1] | (TERM_W'(1) << level));
        found[n] = found[2*n] || found[2*n+1];
      end
    end
  end

  assign next_valid = found[0];
  assign next_terminal = found[0] ? index[0] : '0;

endmodule
