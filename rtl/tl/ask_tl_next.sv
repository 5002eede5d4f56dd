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

  logic [TERMS_PER_PORT-1:0] candidate;
  logic [TERMS_PER_PORT-1:0] lowest;

  // CANDIDATES ABOVE THE START POINT
  always_comb begin
    for (int t = 0; t < TERMS_PER_PORT; t++) begin
      candidate[t] = burst_valid[t] && (!from_valid || (TERM_W'(t) > from_terminal));
    end
  end

  // LOWEST CANDIDATE, ONE-HOT THEN ENCODED
  assign lowest = candidate & (~candidate + 1'b1);

  always_comb begin
    next_terminal = '0;
    for (int t = 0; t < TERMS_PER_PORT; t++) begin
      if (lowest[t]) begin
        next_terminal = next_terminal | TERM_W'(t);
      end
    end
  end

  assign next_valid = |candidate;

endmodule
