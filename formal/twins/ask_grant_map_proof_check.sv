// Concurrent twins of the room and step properties, bound to the map proof harness.
module ask_grant_map_proof_check (
    input logic clk,
    input logic rst_n,
    input logic over_room,
    input logic grant_out_of_step,
    input logic grant_twice,
    input logic extension_wrong,
    input logic scan_early,
    input logic scan_busy,
    input logic record_out_of_step,
    input logic clear_out_of_step,
    input logic cut_wrong,
    input logic row_read_wrong,
    input logic cut_over_room,
    input logic sweep_books_wrong,
    input logic sweep_over_room,
    input logic sweep_grant_twice,
    input logic sweep_over_request,
    input logic sweep_row_wrong,
    input logic fill_books_differ,
    input logic fill_reserve_wrong,
    input logic fill_room_broken,
    input logic fill_over_unmet,
    input logic fill_extension_over_room,
    input logic fill_extension_wrong,
    input logic fill_last_wrong,
    input logic fill_map_over_room,
    input logic share_held_closed,
    input logic share_granted_wide,
    input logic share_over_room,
    input logic full_tally_wrong,
    input logic share_tally_wrong,
    input logic share_row_read_wrong,
    input logic share_divide_wrong,
    input logic share_order_wrong,
    input logic cut_sums_wrong,
    input logic cut_counts_wrong,
    input logic cut_terminals_wrong,
    input logic cut_scan_wrong,
    input logic cut_loads_wrong,
    input logic cut_fetch_wrong,
    input logic cut_fits_wrong,
    input logic cut_level_wrong,
    input logic cut_left_wrong,
    input logic cut_open_wrong,
    input logic cut_room_wrong,
    input logic cut_books_over_room
);

  // ROOM
  assert property (@(posedge clk) disable iff (!rst_n) !over_room);

  // STEPS SEEN BY PLACEMENT
  assert property (@(posedge clk) disable iff (!rst_n) !grant_out_of_step);
  assert property (@(posedge clk) disable iff (!rst_n) !grant_twice);
  assert property (@(posedge clk) disable iff (!rst_n) !extension_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !scan_early);
  assert property (@(posedge clk) disable iff (!rst_n) !scan_busy);
  assert property (@(posedge clk) disable iff (!rst_n) !record_out_of_step);
  assert property (@(posedge clk) disable iff (!rst_n) !clear_out_of_step);

  // CUT
  assert property (@(posedge clk) disable iff (!rst_n) !cut_sums_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !cut_counts_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !cut_terminals_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !cut_scan_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !cut_loads_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !cut_fetch_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !cut_fits_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !cut_level_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !cut_left_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !cut_open_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !cut_room_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !cut_books_over_room);
  assert property (@(posedge clk) disable iff (!rst_n) !cut_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !row_read_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !cut_over_room);

  // GUARANTEED SWEEP
  assert property (@(posedge clk) disable iff (!rst_n) !sweep_books_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !sweep_over_room);
  assert property (@(posedge clk) disable iff (!rst_n) !sweep_grant_twice);
  assert property (@(posedge clk) disable iff (!rst_n) !sweep_over_request);
  assert property (@(posedge clk) disable iff (!rst_n) !sweep_row_wrong);

  // FILL AND EXTENSION
  assert property (@(posedge clk) disable iff (!rst_n) !fill_books_differ);
  assert property (@(posedge clk) disable iff (!rst_n) !fill_reserve_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !fill_room_broken);
  assert property (@(posedge clk) disable iff (!rst_n) !fill_over_unmet);
  assert property (@(posedge clk) disable iff (!rst_n) !fill_extension_over_room);
  assert property (@(posedge clk) disable iff (!rst_n) !fill_extension_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !fill_last_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !fill_map_over_room);

  // CLASS STEPS AS THE FILL PROOF ASSUMES THEM
  assert property (@(posedge clk) disable iff (!rst_n) !share_held_closed);
  assert property (@(posedge clk) disable iff (!rst_n) !share_granted_wide);
  assert property (@(posedge clk) disable iff (!rst_n) !share_over_room);
  assert property (@(posedge clk) disable iff (!rst_n) !full_tally_wrong);

  // ENGINE AS THE SHARE PROOF ASSUMES IT
  assert property (@(posedge clk) disable iff (!rst_n) !share_tally_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !share_row_read_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !share_divide_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !share_order_wrong);

endmodule

bind ask_grant_map_proof ask_grant_map_proof_check u_ask_grant_map_proof_check (
    .clk(clk),
    .rst_n(rst_n),
    .over_room(over_room),
    .grant_out_of_step(grant_out_of_step),
    .grant_twice(grant_twice),
    .extension_wrong(extension_wrong),
    .scan_early(scan_early),
    .scan_busy(scan_busy),
    .record_out_of_step(record_out_of_step),
    .clear_out_of_step(clear_out_of_step),
    .cut_wrong(cut_wrong),
    .row_read_wrong(row_read_wrong),
    .cut_over_room(cut_over_room),
    .sweep_books_wrong(sweep_books_wrong),
    .sweep_over_room(sweep_over_room),
    .sweep_grant_twice(sweep_grant_twice),
    .sweep_over_request(sweep_over_request),
    .sweep_row_wrong(sweep_row_wrong),
    .fill_books_differ(fill_books_differ),
    .fill_reserve_wrong(fill_reserve_wrong),
    .fill_room_broken(fill_room_broken),
    .fill_over_unmet(fill_over_unmet),
    .fill_extension_over_room(fill_extension_over_room),
    .fill_extension_wrong(fill_extension_wrong),
    .fill_last_wrong(fill_last_wrong),
    .fill_map_over_room(fill_map_over_room),
    .share_held_closed(share_held_closed),
    .share_granted_wide(share_granted_wide),
    .share_over_room(share_over_room),
    .full_tally_wrong(full_tally_wrong),
    .share_tally_wrong(share_tally_wrong),
    .share_row_read_wrong(share_row_read_wrong),
    .share_divide_wrong(share_divide_wrong),
    .share_order_wrong(share_order_wrong),
    .cut_sums_wrong(cut_sums_wrong),
    .cut_counts_wrong(cut_counts_wrong),
    .cut_terminals_wrong(cut_terminals_wrong),
    .cut_scan_wrong(cut_scan_wrong),
    .cut_loads_wrong(cut_loads_wrong),
    .cut_fetch_wrong(cut_fetch_wrong),
    .cut_fits_wrong(cut_fits_wrong),
    .cut_level_wrong(cut_level_wrong),
    .cut_left_wrong(cut_left_wrong),
    .cut_open_wrong(cut_open_wrong),
    .cut_room_wrong(cut_room_wrong),
    .cut_books_over_room(cut_books_over_room)
);
