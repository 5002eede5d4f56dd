// Assertions on the sweeps, grant pipeline and map writes of ask_dba.
module ask_dba_check
  import ask_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned ALLOCS_PER_PORT = 512,
    parameter int unsigned MAX_FRAMES_LEFT = 64
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   csr_dba_pass_start,
    input logic       [        FRAME_CYCLE_W-1:0] timer_dba_frame_cycle,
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
    input logic                                   cut_assured,
    input logic       [                     16:0] grant_share_g2,
    input logic       [                     16:0] grant_left,
    input logic                                   grant_open_g2,
    input logic                                   grant_can_open_g2,
    input logic                                   grant_opens_g2,
    input logic       [                     16:0] grant_part_g2,
    input logic                                   grant_ram_write,
    input logic                                   grant_ram_sweep,
    input logic                                   scan_place_c2,
    input logic       [             WORD_POS_W:0] burst_start,
    input logic       [        GRANT_WORDS_W-1:0] scan_words_c2,
    input logic                                   share_divide_start,
    input logic                                   share_divide_busy,
    input logic                                   share_divide_done,
    input logic       [                     16:0] share_divide_weight,
    input logic                                   share_dividing,
    input logic                                   share_sweeping,
    input logic                                   share_mode_round,
    input logic                                   share_mode_last,
    input logic                                   share_mode_fill,
    input logic                                   share_second_round,
    input logic                                   share_after,
    input logic                                   share_valid_p3,
    input logic       [        GRANT_WORDS_W-1:0] share_need_p3,
    input logic       [        GRANT_WORDS_W-1:0] share_add_p3,
    input logic       [                     16:0] share_unmet_p3,
    input logic       [        GRANT_WORDS_W-1:0] share_fill_words_p3,
    input logic       [        GRANT_WORDS_W-1:0] share_round_words,
    input logic       [                     16:0] share_given,
    input logic       [        GRANT_WORDS_W-1:0] share_last_left,
    input logic                                   share_extend,
    input logic                                   share_grant_valid,
    input logic                                   share_fill_final,
    input logic                                   share_fill_start,
    input logic                                   share_fill_first,
    input logic                                   share_fill_skips,
    input logic                                   share_guaranteed_done,
    input logic       [                     18:0] share_room,
    input logic       [                     16:0] share_guaranteed_sum,
    input logic       [                     16:0] share_guaranteed_reserve,
    input logic       [                     16:0] fill_room,
    input logic       [        GRANT_WORDS_W-1:0] share_extend_words,
    input logic                                   fill_item_take_p3,
    input logic       [                     16:0] fill_item_room_p3,
    input logic       [                     16:0] fill_item_words_p3,
    input logic       [                     16:0] tally_reserve_g,
    input logic       [                     16:0] tally_reserve_gn,
    input logic       [                     16:0] tally_reserve_gnb
);

  // PAST VALUES
  // The previous cycles' values are kept in local registers in place of $past and $stable, which
  // cost the simulator far more. They only sample, so they have no reset.
  logic       [           3:0] sweep_valid_history_q;
  sweep_req_t                  sweep_q;
  logic                        pass_idle_q;
  logic       [FRAME_NO_W-1:0] map_frame_q;
  logic                        divide_busy_q;
  logic                        divide_start_q;
  logic       [          16:0] fill_room_q;

  always_ff @(posedge clk) begin
    sweep_valid_history_q <= {sweep_valid_history_q[2:0], dba_map_sweep_valid};
    sweep_q <= dba_map_sweep;
    pass_idle_q <= pass_idle;
    map_frame_q <= dba_map_frame;
    divide_busy_q <= share_divide_busy;
    divide_start_q <= share_divide_start;
    fill_room_q <= fill_room;
  end

  // SWEEP AND ANSWERS
  // The mapper answers every sweep exactly four cycles later.
  assert property (@(posedge clk) disable iff (!rst_n)
      dba_map_sweep_valid |-> ##4 map_dba_request_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
      map_dba_request_valid |-> sweep_valid_history_q[3]);
  assert property (@(posedge clk) disable iff (!rst_n)
      dba_map_sweep_valid && sweep_valid_history_q[0] && (dba_map_sweep.port == sweep_q.port) |->
      dba_map_sweep.alloc == sweep_q.alloc + 1'b1);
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
      (map_dba_request_frames_left <= 7'(MAX_FRAMES_LEFT)));

  // PASS
  // A pass ends well inside its frame, and its map frame holds throughout.
  assert property (@(posedge clk) disable iff (!rst_n) csr_dba_pass_start |-> pass_idle);
  assert property (@(posedge clk) disable iff (!rst_n)
      !pass_idle && !pass_idle_q |-> dba_map_frame == map_frame_q);

  // The pass of every port and both maps ends by cycle 30,000 of its frame.
  localparam int unsigned PASS_TARGET = 30000;

  assert property (@(posedge clk) disable iff (!rst_n)
      timer_dba_frame_cycle >= FRAME_CYCLE_W'(PASS_TARGET) |-> pass_idle);

  // GRANTS
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid_g2 |-> (grant_words_g2 <= grant_guaranteed_g2) && !grant_words_g2[16]);
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid_g2 && grant_at_level_g2 |-> grant_share_g2 <= grant_left);
  assert property (@(posedge clk) disable iff (!rst_n) dba_map_budget_valid |-> pass_grant);
  assert property (@(posedge clk) disable iff (!rst_n)
      dba_map_budget_valid |-> int'(dba_map_budget_port) < NUM_PORTS);
  assert property (@(posedge clk) disable iff (!rst_n) !(grant_ram_write && grant_ram_sweep));

  // A terminal opens at the cut only with more than an overhead left, and the
  // guaranteed words with the overheads of the terminals they open never
  // pass a room of zero or more.
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid_g2 && grant_opens_g2 |-> grant_left > 17'(port_overhead));

  logic signed [19:0] share_left_after;

  assign share_left_after = $signed(
      {share_room[18], share_room}
  ) - $signed(
      {3'b000, share_guaranteed_sum}
  ) - $signed(
      {3'b000, share_guaranteed_reserve}
  );

  assert property (@(posedge clk) disable iff (!rst_n)
      share_guaranteed_done && !share_room[18] |-> share_left_after >= 0);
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

  // CLASS STEPS
  // The divider is started only when idle, and a divide state always has it
  // running or answering.
  assert property (@(posedge clk) disable iff (!rst_n) share_divide_start |-> !share_divide_busy);
  assert property (@(posedge clk) disable iff (!rst_n)
      share_divide_done |-> divide_busy_q || divide_start_q);
  assert property (@(posedge clk) disable iff (!rst_n)
      share_dividing |-> share_divide_busy || share_divide_done);
  assert property (@(posedge clk) disable iff (!rst_n) share_sweeping |-> !share_divide_busy);

  // No class step gives an ID more than it asks, and no sum runs below zero.
  assert property (@(posedge clk) disable iff (!rst_n)
      share_valid_p3 && !share_mode_fill |-> share_add_p3 <= share_need_p3);
  assert property (@(posedge clk) disable iff (!rst_n)
      share_valid_p3 && share_mode_last |-> share_add_p3 <= share_last_left);
  assert property (@(posedge clk) disable iff (!rst_n)
      share_after && !share_mode_last |-> share_given <= 17'(share_round_words));
  assert property (@(posedge clk) disable iff (!rst_n)
      share_valid_p3 && share_mode_fill |-> 17'(share_fill_words_p3) <= share_unmet_p3);
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_item_take_p3 |-> fill_item_words_p3 <= fill_item_room_p3);

  // The fill room only falls between its load and the next, and only the
  // second fill sweep and the extension send full grants to placement.
  assert property (@(posedge clk) disable iff (!rst_n)
      share_mode_fill && !share_fill_start |=> fill_room <= fill_room_q);
  assert property (@(posedge clk) disable iff (!rst_n)
      share_grant_valid && !share_extend |-> share_fill_final);
  assert property (@(posedge clk) disable iff (!rst_n)
      (tally_reserve_g <= tally_reserve_gn) && (tally_reserve_gn <= tally_reserve_gnb));

  // COVER POINTS
  cover_clipped_map :
  cover property (@(posedge clk) disable iff (!rst_n) dba_csr_clipped != '0);
  cover_cut_opens_terminal :
  cover property (@(posedge clk) disable iff (!rst_n) grant_valid_g2 && grant_opens_g2);
  cover_cut_terminal_left_closed :
  cover property (@(posedge clk) disable iff (!rst_n)
      grant_valid_g2 && grant_at_level_g2 && (grant_part_g2 != '0) && !grant_open_g2 &&
      !grant_can_open_g2 && (grant_left != '0));
  cover_cut_in_assured_parts :
  cover property (@(posedge clk) disable iff (!rst_n)
      grant_valid_g2 && grant_at_level_g2 && cut_assured);
  cover_both_rounds :
  cover property (@(posedge clk) disable iff (!rst_n)
      share_after && share_mode_round && share_second_round);
  cover_round_without_weight :
  cover property (@(posedge clk) disable iff (!rst_n)
      share_divide_start && (share_divide_weight == '0));
  cover_last_sweep_gives :
  cover property (@(posedge clk) disable iff (!rst_n)
      share_valid_p3 && share_mode_last && (share_add_p3 != '0));
  cover_fill_first_gives :
  cover property (@(posedge clk) disable iff (!rst_n)
      share_valid_p3 && share_mode_fill && share_fill_first && (share_fill_words_p3 != '0));
  cover_fill_second_gives :
  cover property (@(posedge clk) disable iff (!rst_n)
      share_valid_p3 && share_fill_final && (share_fill_words_p3 != '0));
  cover_fill_first_left_out :
  cover property (@(posedge clk) disable iff (!rst_n) share_fill_start && share_fill_skips);
  cover_extension :
  cover property (@(posedge clk) disable iff (!rst_n) share_extend && (share_extend_words != '0));

  // POWER-OF-TWO ID COUNT
  initial begin
    assert ((ALLOCS_PER_PORT & (ALLOCS_PER_PORT - 1)) == 0);
  end

endmodule

bind ask_dba ask_dba_check #(
    .NUM_PORTS      (NUM_PORTS),
    .ALLOCS_PER_PORT(ALLOCS_PER_PORT),
    .MAX_FRAMES_LEFT(MAX_FRAMES_LEFT)
) u_ask_dba_check (
    .clk(clk),
    .rst_n(rst_n),
    .csr_dba_pass_start(csr_dba_pass_start),
    .timer_dba_frame_cycle(timer_dba_frame_cycle),
    .dba_map_sweep_valid(dba_map_sweep_valid),
    .dba_map_sweep(dba_map_sweep),
    .dba_map_frame(dba_map_frame),
    .map_dba_request_valid(map_dba_request_valid),
    .map_dba_request_active(map_dba_request.active),
    .map_dba_request_frames_left(map_dba_request.frames_left),
    .dba_map_budget_valid(dba_map_budget_valid),
    .dba_map_budget_port(dba_map_budget.port),
    .dba_tl_write_valid(dba_tl_write_valid),
    .dba_tl_write_slot(dba_tl_write.slot),
    .dba_tl_write_start(dba_tl_write.rec.start),
    .dba_tl_write_size(dba_tl_write.rec.size),
    .dba_tl_done_valid(dba_tl_done_valid),
    .dba_tl_done_count(dba_tl_done.count),
    .dba_csr_clipped(dba_csr_clipped),
    .pass_idle(pass_idle),
    .pass_request(pass_request),
    .pass_grant(pass_grant),
    .port_words(port_plan.frame_words),
    .port_quiet(port_plan.quiet_words),
    .port_overhead(port_plan.overhead),
    .answer_count(answer_count_q),
    .grant_valid_g2(u_grant.grant_valid_g2),
    .grant_words_g2(u_grant.grant_words_g2),
    .grant_guaranteed_g2(u_grant.grant_row_g2.guaranteed),
    .grant_at_level_g2(u_grant.grant_at_level_g2),
    .cut_assured(cut_assured),
    .grant_share_g2(u_grant.grant_share_g2),
    .grant_left(u_grant.grant_left_q),
    .grant_open_g2(u_grant.grant_open_g2),
    .grant_can_open_g2(u_grant.grant_can_open_g2),
    .grant_opens_g2(u_grant.grant_opens_g2),
    .grant_part_g2(u_grant.grant_part_g2),
    .grant_ram_write(u_place.dba_place_grant_valid_g3),
    .grant_ram_sweep(u_place.record_read_valid_r0),
    .scan_place_c2(u_place.scan_place_c2),
    .burst_start(u_place.burst_start_q),
    .scan_words_c2(u_place.scan_total_c2.words),
    .share_divide_start(u_share.divide_start),
    .share_divide_busy(u_share.divide_busy),
    .share_divide_done(u_share.divide_done),
    .share_divide_weight(u_share.divide_weight),
    .share_dividing(u_share.in_divide),
    .share_sweeping(u_share.in_sweep),
    .share_mode_round(u_share.mode_round),
    .share_mode_last(u_share.mode_last),
    .share_mode_fill(u_share.mode_fill),
    .share_second_round(u_share.second_round_q),
    .share_after(u_share.in_after),
    .share_valid_p3(u_share.valid_p3),
    .share_need_p3(u_share.need_p3),
    .share_add_p3(u_share.add_p3),
    .share_unmet_p3(u_share.unmet_p3),
    .share_fill_words_p3(u_share.fill_words_p3),
    .share_round_words(u_share.round_words_q),
    .share_given(u_share.given_q),
    .share_last_left(u_share.last_left_q),
    .share_extend(u_share.share_dba_grant_extend),
    .share_grant_valid(u_share.share_dba_grant_valid),
    .share_fill_final(u_share.fill_final),
    .share_fill_start(u_share.fill_start),
    .share_fill_first(!u_share.fill_final),
    .share_fill_skips((u_share.port_clipped || !u_share.na_met_q) && !u_share.fill_has_room),
    .share_guaranteed_done(u_share.dba_share_guaranteed_done),
    .share_room(u_share.dba_share_room),
    .share_guaranteed_sum(u_share.guaranteed_sum_q),
    .share_guaranteed_reserve(u_share.guaranteed_reserve),
    .fill_room(u_share.u_fill.room_q),
    .share_extend_words(u_share.share_dba_grant_extra),
    .fill_item_take_p3(u_share.u_fill.item_take_p3),
    .fill_item_room_p3(u_share.u_fill.item_room_p3),
    .fill_item_words_p3(u_share.u_fill.item_words_p3),
    .tally_reserve_g(u_tally.reserve_g_q),
    .tally_reserve_gn(u_tally.reserve_gn_q),
    .tally_reserve_gnb(u_tally.reserve_gnb_q)
);
