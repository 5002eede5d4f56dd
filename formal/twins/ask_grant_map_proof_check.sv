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
    input logic clear_out_of_step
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
    .clear_out_of_step(clear_out_of_step)
);
