// Concurrent twins of the engine proof's properties and invariants, bound to its harness.
module ask_grant_engine_proof_check (
    input logic clk,
    input logic rst_n,
    input logic cut_clear_wrong,
    input logic cut_add_wrong,
    input logic cut_start_wrong,
    input logic plan_held_wrong,
    input logic sweep_env_wrong,
    input logic sweep_read_wrong,
    input logic share_read_wrong,
    input logic share_order_wrong,
    input logic share_tally_wrong,
    input logic share_room_wrong,
    input logic full_map_wrong,
    input logic place_order_wrong,
    input logic sequencer_wrong,
    input logic request_wrong,
    input logic store_wrong,
    input logic tally_live_wrong,
    input logic tally_stored_wrong,
    input logic stand_in_wrong,
    input logic steps_wrong
);

  // ROWS ADDED TO THE CUT
  assert property (@(posedge clk) disable iff (!rst_n) !cut_clear_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !cut_add_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !cut_start_wrong);

  // PORT REGISTERS AND THE GUARANTEED SWEEP
  assert property (@(posedge clk) disable iff (!rst_n) !plan_held_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !sweep_env_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !sweep_read_wrong);

  // SHARE
  assert property (@(posedge clk) disable iff (!rst_n) !share_read_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !share_order_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !share_tally_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !share_room_wrong);

  // FULL MAP AND MAP STEPS
  assert property (@(posedge clk) disable iff (!rst_n) !full_map_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !place_order_wrong);

  // INVARIANTS
  assert property (@(posedge clk) disable iff (!rst_n) !sequencer_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !request_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !store_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !tally_live_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !tally_stored_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !stand_in_wrong);
  assert property (@(posedge clk) disable iff (!rst_n) !steps_wrong);

endmodule

bind ask_grant_engine_proof ask_grant_engine_proof_check u_ask_grant_engine_proof_check (
    .clk(clk),
    .rst_n(rst_n),
    .cut_clear_wrong(cut_clear_wrong),
    .cut_add_wrong(cut_add_wrong),
    .cut_start_wrong(cut_start_wrong),
    .plan_held_wrong(plan_held_wrong),
    .sweep_env_wrong(sweep_env_wrong),
    .sweep_read_wrong(sweep_read_wrong),
    .share_read_wrong(share_read_wrong),
    .share_order_wrong(share_order_wrong),
    .share_tally_wrong(share_tally_wrong),
    .share_room_wrong(share_room_wrong),
    .full_map_wrong(full_map_wrong),
    .place_order_wrong(place_order_wrong),
    .sequencer_wrong(sequencer_wrong),
    .request_wrong(request_wrong),
    .store_wrong(store_wrong),
    .tally_live_wrong(tally_live_wrong),
    .tally_stored_wrong(tally_stored_wrong),
    .stand_in_wrong(stand_in_wrong),
    .steps_wrong(steps_wrong)
);
