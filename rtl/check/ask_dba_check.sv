// Assertions on the sweeps, grant pipeline and map writes of ask_dba.
module ask_dba_check
  import ask_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned ALLOCS_PER_PORT = 512
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   timer_dba_frame_start,
    input logic                                   dba_map_sweep_valid,
    input sweep_req_t                             dba_map_sweep,
    input logic       [           FRAME_NO_W-1:0] dba_map_frame,
    input logic                                   map_dba_request_valid,
    input logic                                   map_dba_request_active,
    input logic       [                      6:0] map_dba_request_frames_left,
    input logic                                   dba_map_budget_valid,
    input logic       [               PORT_W-1:0] dba_map_budget_port,
    input logic                                   dba_tl_write_valid,
    input logic       [           MAP_SLOT_W-1:0] dba_tl_write_slot,
    input logic       [           WORD_POS_W-1:0] dba_tl_write_start,
    input logic       [        GRANT_WORDS_W-1:0] dba_tl_write_size,
    input logic                                   dba_tl_done_valid,
    input logic       [             MAP_SLOT_W:0] dba_tl_done_count,
    input logic       [            NUM_PORTS-1:0] dba_csr_clipped,
    input logic                                   pass_idle,
    input logic                                   pass_request,
    input logic                                   pass_grant,
    input logic       [           WORD_POS_W-1:0] port_words,
    input logic       [           WORD_POS_W-1:0] port_quiet,
    input logic       [           OVERHEAD_W+1:0] port_overhead,
    input logic       [$clog2(ALLOCS_PER_PORT):0] answer_count,
    input logic                                   grant_valid_g2,
    input logic       [                     16:0] grant_words_g2,
    input logic       [                     16:0] grant_guaranteed_g2,
    input logic                                   grant_at_level_g2,
    input logic       [                     16:0] grant_share_g2,
    input logic       [                     16:0] grant_left,
    input logic                                   grant_ram_write,
    input logic                                   grant_ram_sweep,
    input logic                                   scan_place_c2,
    input logic       [             WORD_POS_W:0] burst_start,
    input logic       [        GRANT_WORDS_W-1:0] scan_words_c2
);

  localparam int unsigned FRAMES_LEFT_MAX = 64;

  // SWEEP AND ANSWERS
  // The mapper answers every sweep exactly four cycles later.
  assert property (@(posedge clk) disable iff (!rst_n)
      dba_map_sweep_valid |-> ##4 map_dba_request_valid);
  assert property (@(posedge clk) disable iff (!rst_n) map_dba_request_valid |-> $past(
      dba_map_sweep_valid, 4
  ));
  assert property (@(posedge clk) disable iff (!rst_n) dba_map_sweep_valid && $past(
      dba_map_sweep_valid
  ) && (dba_map_sweep.port == $past(
      dba_map_sweep.port
  )) |-> dba_map_sweep.alloc == $past(
      dba_map_sweep.alloc
  ) + 1'b1);
  assert property (@(posedge clk) disable iff (!rst_n)
      dba_map_sweep_valid |-> int'(dba_map_sweep.alloc) < ALLOCS_PER_PORT);
  assert property (@(posedge clk) disable iff (!rst_n)
      dba_map_sweep_valid |-> int'(dba_map_sweep.port) < NUM_PORTS);
  assert property (@(posedge clk) disable iff (!rst_n) map_dba_request_valid |-> pass_request);
  assert property (@(posedge clk) disable iff (!rst_n) answer_count <= ($clog2(
      ALLOCS_PER_PORT
  ) + 1)'(ALLOCS_PER_PORT));
  assert property (@(posedge clk) disable iff (!rst_n)
      map_dba_request_valid && map_dba_request_active |->
      (map_dba_request_frames_left != '0) &&
      (map_dba_request_frames_left <= 7'(FRAMES_LEFT_MAX)));

  // PASS
  // A pass ends well inside its frame, and its map frame holds throughout.
  assert property (@(posedge clk) disable iff (!rst_n) timer_dba_frame_start |-> pass_idle);
  assert property (@(posedge clk) disable iff (!rst_n) !pass_idle && !$past(
      pass_idle
  ) |-> $stable(
      dba_map_frame
  ));

  // GRANTS
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid_g2 |-> (grant_words_g2 <= grant_guaranteed_g2) && !grant_words_g2[16]);
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid_g2 && grant_at_level_g2 |-> grant_share_g2 <= grant_left);
  assert property (@(posedge clk) disable iff (!rst_n) dba_map_budget_valid |-> pass_grant);
  assert property (@(posedge clk) disable iff (!rst_n)
      dba_map_budget_valid |-> int'(dba_map_budget_port) < NUM_PORTS);
  assert property (@(posedge clk) disable iff (!rst_n) !(grant_ram_write && grant_ram_sweep));
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(dba_csr_clipped));

  // PLACEMENT
  // Bursts with their overhead never run past the frame.
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_place_c2 |-> (burst_start + (WORD_POS_W + 1)'(port_overhead) +
      (WORD_POS_W + 1)'(scan_words_c2)) <= (WORD_POS_W + 1)'(port_words));

  // MAP WRITES
  assert property (@(posedge clk) disable iff (!rst_n) !(dba_tl_write_valid && dba_tl_done_valid));
  assert property (@(posedge clk) disable iff (!rst_n)
      dba_tl_write_valid |-> dba_tl_write_size != '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      dba_tl_write_valid |-> int'(dba_tl_write_slot) < ALLOCS_PER_PORT);
  assert property (@(posedge clk) disable iff (!rst_n)
      dba_tl_write_valid |-> (WORD_POS_W + 1)'(dba_tl_write_start) >= (WORD_POS_W + 1)'(port_quiet) + (WORD_POS_W + 1)'(port_overhead));
  assert property (@(posedge clk) disable iff (!rst_n)
      dba_tl_write_valid |-> (WORD_POS_W + 1)'(dba_tl_write_start) + (WORD_POS_W + 1)'(dba_tl_write_size) <=
      (WORD_POS_W + 1)'(port_words));
  assert property (@(posedge clk) disable iff (!rst_n)
      dba_tl_done_valid |-> dba_tl_done_count <= (MAP_SLOT_W + 1)'(ALLOCS_PER_PORT));
  assert property (@(posedge clk) disable iff (!rst_n) dba_tl_done_valid |=> !dba_tl_done_valid);

  // COVER POINTS
  cover_clipped_map :
  cover property (@(posedge clk) disable iff (!rst_n) dba_csr_clipped != '0);

  // POWER-OF-TWO ID COUNT
  initial begin
    assert ((ALLOCS_PER_PORT & (ALLOCS_PER_PORT - 1)) == 0);
  end

endmodule

bind ask_dba ask_dba_check #(
    .NUM_PORTS      (NUM_PORTS),
    .ALLOCS_PER_PORT(ALLOCS_PER_PORT)
) u_ask_dba_check (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .timer_dba_frame_start      (timer_dba_frame_start),
    .dba_map_sweep_valid        (dba_map_sweep_valid),
    .dba_map_sweep              (dba_map_sweep),
    .dba_map_frame              (dba_map_frame),
    .map_dba_request_valid      (map_dba_request_valid),
    .map_dba_request_active     (map_dba_request.active),
    .map_dba_request_frames_left(map_dba_request.frames_left),
    .dba_map_budget_valid       (dba_map_budget_valid),
    .dba_map_budget_port        (dba_map_budget.port),
    .dba_tl_write_valid         (dba_tl_write_valid),
    .dba_tl_write_slot          (dba_tl_write.slot),
    .dba_tl_write_start         (dba_tl_write.rec.start),
    .dba_tl_write_size          (dba_tl_write.rec.size),
    .dba_tl_done_valid          (dba_tl_done_valid),
    .dba_tl_done_count          (dba_tl_done.count),
    .dba_csr_clipped            (dba_csr_clipped),
    .pass_idle                  (pass_idle),
    .pass_request               (pass_request),
    .pass_grant                 (pass_grant),
    .port_words                 (port_plan.frame_words),
    .port_quiet                 (port_plan.quiet_words),
    .port_overhead              (port_plan.overhead),
    .answer_count               (answer_count_q),
    .grant_valid_g2             (grant_valid_g2),
    .grant_words_g2             (grant_words_g2),
    .grant_guaranteed_g2        (grant_row_g2.guaranteed),
    .grant_at_level_g2          (grant_at_level_g2),
    .grant_share_g2             (grant_share_g2),
    .grant_left                 (grant_left_q),
    .grant_ram_write            (u_place.dba_place_grant_valid_g3),
    .grant_ram_sweep            (u_place.record_read_valid_r0),
    .scan_place_c2              (u_place.scan_place_c2),
    .burst_start                (u_place.burst_start_q),
    .scan_words_c2              (u_place.scan_total_c2.words)
);
