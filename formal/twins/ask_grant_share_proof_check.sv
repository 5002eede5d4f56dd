// Concurrent twins of the class step properties, bound to the share proof harness.
module ask_grant_share_proof_check (
    input logic clk,
    input logic rst_n,
    input logic idle_wrong,
    input logic sweep_wrong,
    input logic stage_wrong,
    input logic guaranteed_wrong,
    input logic left_wrong,
    input logic base_wrong,
    input logic ram_wrong,
    input logic held_wrong,
    input logic weight_next_wrong,
    input logic sweep_books_wrong,
    input logic last_left_wrong,
    input logic placed_before_fill,
    input logic placed_wrong,
    input logic tally_over_room,
    input logic class_over_room,
    input logic steps_over_room,
    input logic class_over_request,
    input logic round_weight_wrong,
    input logic factor_wrong,
    input logic round_share_wrong,
    input logic round_item_over,
    input logic round_start_over,
    input logic divide_range_wrong,
    input logic quotient_wrong,
    input logic share_over_room,
    input logic share_held_closed,
    input logic share_granted_wide,
    input logic full_tally_wrong,
    input logic grant_twice,
    input logic grant_over_request,
    input logic grant_words_wrong,
    input logic extension_wrong,
    input logic fill_books_differ,
    input logic fill_reserve_wrong,
    input logic fill_room_broken,
    input logic fill_over_unmet,
    input logic fill_extension_over_room,
    input logic fill_extension_wrong,
    input logic fill_last_wrong,
    input logic fill_map_over_room
);

  // STAND-IN AND BOOKS
  assert property (@(posedge clk) disable iff (!rst_n) !idle_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !sweep_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !stage_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !guaranteed_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !left_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !base_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !ram_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !held_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !weight_next_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !sweep_books_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !last_left_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !placed_before_fill);
  assert property (@(posedge clk) disable iff (!rst_n) !placed_wrong);

  // CLASS STEPS AND THE DIVIDER
  assert property (@(posedge clk) disable iff (!rst_n) !tally_over_room);
  assert property (@(posedge clk) disable iff (!rst_n) !class_over_room);
  assert property (@(posedge clk) disable iff (!rst_n) !steps_over_room);
  assert property (@(posedge clk) disable iff (!rst_n) !class_over_request);
  assert property (@(posedge clk) disable iff (!rst_n) !round_weight_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !factor_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !round_share_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !round_item_over);
  assert property (@(posedge clk) disable iff (!rst_n) !round_start_over);
  assert property (@(posedge clk) disable iff (!rst_n) !divide_range_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !quotient_wrong);

  // FACTS OF THE FULL MAP
  assert property (@(posedge clk) disable iff (!rst_n) !share_over_room);
  assert property (@(posedge clk) disable iff (!rst_n) !share_held_closed);
  assert property (@(posedge clk) disable iff (!rst_n) !share_granted_wide);
  assert property (@(posedge clk) disable iff (!rst_n) !full_tally_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !grant_twice);
  assert property (@(posedge clk) disable iff (!rst_n) !grant_over_request);
  assert property (@(posedge clk) disable iff (!rst_n) !grant_words_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !extension_wrong);

  // FILL INSIDE THE SHARE
  assert property (@(posedge clk) disable iff (!rst_n) !fill_books_differ);
  assert property (@(posedge clk) disable iff (!rst_n) !fill_reserve_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !fill_room_broken);
  assert property (@(posedge clk) disable iff (!rst_n) !fill_over_unmet);
  assert property (@(posedge clk) disable iff (!rst_n) !fill_extension_over_room);
  assert property (@(posedge clk) disable iff (!rst_n) !fill_extension_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !fill_last_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !fill_map_over_room);
endmodule

bind ask_grant_share_proof ask_grant_share_proof_check u_ask_grant_share_proof_check (
    .clk(clk),
    .rst_n(rst_n),
    .idle_wrong(idle_wrong),
    .sweep_wrong(sweep_wrong),
    .stage_wrong(stage_wrong),
    .guaranteed_wrong(guaranteed_wrong),
    .left_wrong(left_wrong),
    .base_wrong(base_wrong),
    .ram_wrong(ram_wrong),
    .held_wrong(held_wrong),
    .weight_next_wrong(weight_next_wrong),
    .sweep_books_wrong(sweep_books_wrong),
    .last_left_wrong(last_left_wrong),
    .placed_before_fill(placed_before_fill),
    .placed_wrong(placed_wrong),
    .tally_over_room(tally_over_room),
    .class_over_room(class_over_room),
    .steps_over_room(steps_over_room),
    .class_over_request(class_over_request),
    .round_weight_wrong(round_weight_wrong),
    .factor_wrong(factor_wrong),
    .round_share_wrong(round_share_wrong),
    .round_item_over(round_item_over),
    .round_start_over(round_start_over),
    .divide_range_wrong(divide_range_wrong),
    .quotient_wrong(quotient_wrong),
    .share_over_room(share_over_room),
    .share_held_closed(share_held_closed),
    .share_granted_wide(share_granted_wide),
    .full_tally_wrong(full_tally_wrong),
    .grant_twice(grant_twice),
    .grant_over_request(grant_over_request),
    .grant_words_wrong(grant_words_wrong),
    .extension_wrong(extension_wrong),
    .fill_books_differ(fill_books_differ),
    .fill_reserve_wrong(fill_reserve_wrong),
    .fill_room_broken(fill_room_broken),
    .fill_over_unmet(fill_over_unmet),
    .fill_extension_over_room(fill_extension_over_room),
    .fill_extension_wrong(fill_extension_wrong),
    .fill_last_wrong(fill_last_wrong),
    .fill_map_over_room(fill_map_over_room)
);
