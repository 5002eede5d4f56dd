// Assertions on the terminal first parts and part counts of ask_dba_cut.
module ask_dba_cut_check
  import ask_pkg::*;
#(
    localparam int unsigned NUM_PARTS = 128,
    localparam int unsigned COUNT_W   = TERM_W + 1
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      move,
    input logic                      leave,
    input logic [       COUNT_W-1:0] old_count,
    input logic [TERMS_PER_PORT-1:0] seen,
    input logic [       COUNT_W-1:0] counts   [NUM_PARTS]
);

  localparam int unsigned TOTAL_W = 16;

  // Totals are formed here rather than in the assertion, because the simulator samples every
  // part count named in an assertion on each clock.
  logic [TOTAL_W-1:0] seen_total;
  logic [TOTAL_W-1:0] counted_total;

  always_comb begin
    seen_total = TOTAL_W'($countones(seen));
    counted_total = '0;
    for (int b = 0; b < NUM_PARTS; b++) begin
      counted_total += TOTAL_W'(counts[b]);
    end
  end

  // PART COUNTS
  // A terminal leaves only a part that counts it, and once no move is in
  // flight every terminal with words is counted in exactly one part.
  assert property (@(posedge clk) disable iff (!rst_n) leave |-> old_count != '1);
  assert property (@(posedge clk) disable iff (!rst_n) !move |-> seen_total == counted_total);

endmodule

bind ask_dba_cut ask_dba_cut_check u_ask_dba_cut_check (
    .clk      (clk),
    .rst_n    (rst_n),
    .move     (move_s3),
    .leave    (leave_s3),
    .old_count(old_count),
    .seen     (term_seen_q),
    .counts   (part_count_q)
);
