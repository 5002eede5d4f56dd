// Concurrent twins of the map invariants, bound to the placement proof harness.
module ask_grant_place_proof_check (
    input logic clk,
    input logic rst_n,
    input logic check_a,
    input logic check_pair,
    input logic pair_overlap,
    input logic gap_short_ab,
    input logic gap_short_ba,
    input logic before_quiet_end,
    input logic past_frame_end,
    input logic record_wrong,
    input logic count_wrong,
    input logic books_step_wrong,
    input logic books_store_wrong,
    input logic books_totals_wrong,
    input logic books_scan_wrong,
    input logic books_cursor_wrong,
    input logic books_record_wrong,
    input logic books_tally_wrong
);

  // NO OVERLAP
  assert property (@(posedge clk) disable iff (!rst_n) check_pair |-> !pair_overlap);

  // OVERHEAD AHEAD OF EVERY BURST
  assert property (@(posedge clk) disable iff (!rst_n) check_pair |-> !gap_short_ab);
  assert property (@(posedge clk) disable iff (!rst_n) check_pair |-> !gap_short_ba);
  assert property (@(posedge clk) disable iff (!rst_n) check_a |-> !before_quiet_end);

  // INSIDE THE FRAME
  assert property (@(posedge clk) disable iff (!rst_n) check_a |-> !past_frame_end);

  // EVERY GRANT ITS RECORD
  assert property (@(posedge clk) disable iff (!rst_n) !record_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !count_wrong);

  // BOOKS OF THE INDUCTION
  assert property (@(posedge clk) disable iff (!rst_n) !books_step_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !books_store_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !books_totals_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !books_scan_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !books_cursor_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !books_record_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !books_tally_wrong);

endmodule

bind ask_grant_place_proof ask_grant_place_proof_check u_ask_grant_place_proof_check (
    .clk(clk),
    .rst_n(rst_n),
    .check_a(check_a),
    .check_pair(check_pair),
    .pair_overlap(pair_overlap),
    .gap_short_ab(gap_short_ab),
    .gap_short_ba(gap_short_ba),
    .before_quiet_end(before_quiet_end),
    .past_frame_end(past_frame_end),
    .record_wrong(record_wrong),
    .count_wrong(count_wrong),
    .books_step_wrong(books_step_wrong),
    .books_store_wrong(books_store_wrong),
    .books_totals_wrong(books_totals_wrong),
    .books_scan_wrong(books_scan_wrong),
    .books_cursor_wrong(books_cursor_wrong),
    .books_record_wrong(books_record_wrong),
    .books_tally_wrong(books_tally_wrong)
);
