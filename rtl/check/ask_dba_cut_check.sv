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

  function automatic logic [TOTAL_W-1:0] count_total(
      input logic [COUNT_W-1:0] part_counts[NUM_PARTS]);
    logic [TOTAL_W-1:0] total = '0;
    for (int b = 0; b < NUM_PARTS; b++) begin
      total += TOTAL_W'(part_counts[b]);
    end
    return total;
  endfunction

  // PART COUNTS
  // A terminal leaves only a part that counts it, and once no move is in
  // flight every terminal with words is counted in exactly one part.
  assert property (@(posedge clk) disable iff (!rst_n) leave |-> old_count != '1);
  assert property (@(posedge clk) disable iff (!rst_n) !move |-> TOTAL_W'($countones(
      seen
  )) == count_total(
      counts
  ));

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
