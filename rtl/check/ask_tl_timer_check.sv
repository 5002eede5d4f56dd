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

  // PAST VALUES
  // The previous cycle's values are kept in local registers in place of $past, which costs the
  // simulator far more. They only sample, so they have no reset.
  logic [     NOW_W-1:0] now_q;
  logic                  in_reset_q;
  logic [FRAME_NO_W-1:0] frame_number_q;

  always_ff @(posedge clk) begin
    now_q <= timer_all_now;
    in_reset_q <= !rst_n;
    frame_number_q <= timer_all_frame_number;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      timer_all_frame_cycle < FRAME_CYCLE_W'(FRAME_CYCLES));

  assert property (@(posedge clk) disable iff (!rst_n)
      timer_all_frame_start == (timer_all_frame_cycle == '0));

  assert property (@(posedge clk) disable iff (!rst_n) timer_all_now == now_q + 1'b1 || in_reset_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      timer_all_frame_start && !in_reset_q |-> timer_all_frame_number == frame_number_q + 1'b1);

endmodule

bind ask_tl_timer ask_tl_timer_check u_ask_tl_timer_check (.*);
