// Frame timer: cycle count, frame start and frame number from reset.
module ask_tl_timer
  import ask_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    output logic [        NOW_W-1:0] timer_all_now,
    output logic                     timer_all_frame_start,
    output logic [FRAME_CYCLE_W-1:0] timer_all_frame_cycle,
    output logic [   FRAME_NO_W-1:0] timer_all_frame_number
);

  localparam logic [FRAME_CYCLE_W-1:0] LAST_CYCLE = FRAME_CYCLE_W'(FRAME_CYCLES - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_all_now <= '0;
      timer_all_frame_cycle <= '0;
      timer_all_frame_number <= '0;
    end else begin
      timer_all_now <= timer_all_now + 1'b1;
      if (timer_all_frame_cycle == LAST_CYCLE) begin
        timer_all_frame_cycle  <= '0;
        timer_all_frame_number <= timer_all_frame_number + 1'b1;
      end else begin
        timer_all_frame_cycle <= timer_all_frame_cycle + 1'b1;
      end
    end
  end

  assign timer_all_frame_start = (timer_all_frame_cycle == '0);

endmodule
