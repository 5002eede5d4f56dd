// Assertions on the frame timer.
module ask_tl_timer_check
  import ask_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic [        NOW_W-1:0] timer_all_now,
    input logic                     timer_all_frame_start,
    input logic [FRAME_CYCLE_W-1:0] timer_all_frame_cycle,
    input logic [   FRAME_NO_W-1:0] timer_all_frame_number
);

  assert property (@(posedge clk) disable iff (!rst_n)
      timer_all_frame_cycle < FRAME_CYCLE_W'(FRAME_CYCLES));

  assert property (@(posedge clk) disable iff (!rst_n)
      timer_all_frame_start == (timer_all_frame_cycle == '0));

  assert property (@(posedge clk) disable iff (!rst_n) timer_all_now == $past(
      timer_all_now
  ) + 1'b1 || $past(
      !rst_n
  ));

  assert property (@(posedge clk) disable iff (!rst_n) timer_all_frame_start && !$past(
      !rst_n
  ) |-> timer_all_frame_number == $past(
      timer_all_frame_number
  ) + 1'b1);

endmodule

bind ask_tl_timer ask_tl_timer_check u_ask_tl_timer_check (.*);
