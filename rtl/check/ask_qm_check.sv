// Assertions on the admission timing, frame lists and depth accounting of ask_qm.
module ask_qm_check
  import ask_pkg::*;
#(
    parameter int unsigned NUM_CELLS = 8192
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   cls_qm_desc_valid,
    input logic                                   cls_qm_desc_drop,
    input logic   [       LEN_W-1:0]              cls_qm_desc_length,
    input logic   [CELL_COUNT_W-1:0]              cls_qm_desc_cells,
    input logic                                   pol_qm_result_valid,
    input logic                                   qm_buf_reclaim_valid,
    input logic                                   qm_sch_admit_valid,
    input logic   [     QUEUE_W-1:0]              qm_sch_admit_queue,
    input logic                                   sch_qm_pop_valid,
    input logic   [     QUEUE_W-1:0]              sch_qm_pop_queue,
    input logic                                   qm_sch_pop_valid,
    input logic                                   sch_qm_release_valid,
    input logic   [     GROUP_W-1:0]              release_group,
    input color_e                                 release_color,
    input logic   [       LEN_W-1:0]              release_length,
    input logic   [CELL_COUNT_W-1:0]              release_cells,
    input logic                                   cfg_req_valid,
    input logic                                   cfg_ack,
    input logic   [             2:0]              fifo_count,
    input logic                                   fifo_push,
    input logic                                   fifo_pop,
    input logic                                   release_hold,
    input logic                                   decide_am1,
    input logic                                   admit_a0,
    input logic                                   release_rmw_r1,
    input logic                                   depth_ram_wen,
    input logic   [  NUM_GROUPS-1:0][BYTES_W-1:0] group_green,
    input logic   [  NUM_GROUPS-1:0][BYTES_W-1:0] group_yellow,
    input logic   [        CELL_W:0]              cells,
    input logic   [  NUM_QUEUES-1:0]              list_nonempty,
    input logic                                   list_write_hold,
    input logic                                   list_push_valid,
    input logic                                   list_pop_last
);

  localparam int unsigned AGE_DECIDE = ADMIT_LATENCY - CLS_OP_LATENCY;

  logic                  in_reset;
  logic                  release_yellow;
  logic [AGE_DECIDE+1:1] desc_age_q;
  logic [AGE_DECIDE+1:1] desc_kept_q;
  logic [           3:1] desc_valid_past;
  logic [           3:1] pop_valid_past;
  logic [           3:1] release_valid_past;
  logic                  admit_valid_past;

  // Assertions are disabled through a copy of the reset, so that lint does not
  // see the reset used both asynchronously and synchronously.
  assign in_reset = !rst_n;
  assign release_yellow = release_color != COLOR_GREEN;

  // DESCRIPTOR AGES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_age_q  <= '0;
      desc_kept_q <= '0;
    end else begin
      desc_age_q  <= {desc_age_q[AGE_DECIDE:1], cls_qm_desc_valid};
      desc_kept_q <= {desc_kept_q[AGE_DECIDE:1], cls_qm_desc_valid && !cls_qm_desc_drop};
    end
  end

  // SAMPLED HISTORY
  // Registered here rather than taken with $past, which costs the simulator far more.
  always_ff @(posedge clk) begin
    desc_valid_past    <= {desc_valid_past[2:1], cls_qm_desc_valid};
    pop_valid_past     <= {pop_valid_past[2:1], sch_qm_pop_valid};
    release_valid_past <= {release_valid_past[2:1], sch_qm_release_valid};
    admit_valid_past   <= qm_sch_admit_valid;
  end

  // DECISION PATH TIMING
  assert property (@(posedge clk) disable iff (in_reset)
      cls_qm_desc_valid |-> !desc_valid_past[1] && !desc_valid_past[2] && !desc_valid_past[3]);
  assert property (@(posedge clk) disable iff (in_reset)
      pol_qm_result_valid |-> desc_kept_q[POL_COLOR_LATENCY]);
  assert property (@(posedge clk) disable iff (in_reset)
      desc_kept_q[POL_COLOR_LATENCY] |-> pol_qm_result_valid);
  assert property (@(posedge clk) disable iff (in_reset)
      cls_qm_desc_valid && !cls_qm_desc_drop |->
      cls_qm_desc_cells == CELL_COUNT_W'((32'(cls_qm_desc_length) + 32'd127) >> 7));

  // ADMIT OR RECLAIM, EXACTLY ONCE
  assert property (@(posedge clk) disable iff (in_reset)
      qm_sch_admit_valid |-> desc_kept_q[AGE_DECIDE]);
  assert property (@(posedge clk) disable iff (in_reset)
      qm_buf_reclaim_valid |-> desc_age_q[AGE_DECIDE+1] && !admit_valid_past);
  assert property (@(posedge clk) disable iff (in_reset)
      desc_age_q[AGE_DECIDE] && !qm_sch_admit_valid |=> qm_buf_reclaim_valid);

  // POP HANDSHAKE
  assert property (@(posedge clk) disable iff (in_reset)
      sch_qm_pop_valid |-> !pop_valid_past[1] && !pop_valid_past[2] && !pop_valid_past[3]);
  assert property (@(posedge clk) disable iff (in_reset)
      sch_qm_pop_valid |-> list_nonempty[sch_qm_pop_queue]);
  assert property (@(posedge clk) disable iff (in_reset) sch_qm_pop_valid |=> qm_sch_pop_valid);
  assert property (@(posedge clk) disable iff (in_reset) qm_sch_pop_valid |-> pop_valid_past[1]);

  // RELEASES
  assert property (@(posedge clk) disable iff (in_reset)
      sch_qm_release_valid |->
      !release_valid_past[1] && !release_valid_past[2] && !release_valid_past[3]);
  assert property (@(posedge clk) disable iff (in_reset) release_hold |-> !sch_qm_release_valid);
  assert property (@(posedge clk) disable iff (in_reset)
      sch_qm_release_valid && !release_yellow |->
      group_green[release_group] >= BYTES_W'(release_length));
  assert property (@(posedge clk) disable iff (in_reset)
      sch_qm_release_valid && release_yellow |->
      group_yellow[release_group] >= BYTES_W'(release_length));
  assert property (@(posedge clk) disable iff (in_reset)
      sch_qm_release_valid |-> cells >= (CELL_W + 1)'(release_cells));
  assert property (@(posedge clk) disable iff (in_reset) cells <= (CELL_W + 1)'(NUM_CELLS));

  // FRAME FIFO
  assert property (@(posedge clk) disable iff (in_reset) fifo_push |-> fifo_count < 3'd4 || fifo_pop);
  assert property (@(posedge clk) disable iff (in_reset) fifo_pop |-> fifo_count != '0);

  // DEPTH RAM PORT
  // The row read at A - 2 is only current at A when nothing is written in A - 1.
  assert property (@(posedge clk) disable iff (in_reset) decide_am1 |-> !depth_ram_wen);
  assert property (@(posedge clk) disable iff (in_reset) admit_a0 |-> !release_rmw_r1);

  // LIST RAM WRITES
  assert property (@(posedge clk) disable iff (in_reset) list_write_hold |-> !list_push_valid);

  // TABLE RESPONSES
  assert property (@(posedge clk) disable iff (in_reset) cfg_ack |-> cfg_req_valid);
  assert property (@(posedge clk) disable iff (in_reset) cfg_ack |=> !cfg_ack);

  // COVER POINTS
  logic admit_meets_pop;
  assign admit_meets_pop = qm_sch_admit_valid && sch_qm_pop_valid &&
      (qm_sch_admit_queue == sch_qm_pop_queue);

  cover_admit_meets_pop :
  cover property (@(posedge clk) disable iff (in_reset) admit_meets_pop);

  // The push must start a new list because the pop empties the old one.
  cover_admit_meets_last_pop :
  cover property (@(posedge clk) disable iff (in_reset) admit_meets_pop && list_pop_last);

endmodule

bind ask_qm ask_qm_check #(
    .NUM_CELLS(NUM_CELLS)
) u_qm_check (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cls_qm_desc_valid   (cls_qm_desc_valid),
    .cls_qm_desc_drop    (cls_qm_desc.drop),
    .cls_qm_desc_length  (cls_qm_desc.length),
    .cls_qm_desc_cells   (cls_qm_desc.cell_count),
    .pol_qm_result_valid (pol_qm_result_valid),
    .qm_buf_reclaim_valid(qm_buf_reclaim_valid),
    .qm_sch_admit_valid  (qm_sch_admit_valid),
    .qm_sch_admit_queue  (qm_sch_admit.queue_id),
    .sch_qm_pop_valid    (sch_qm_pop_valid),
    .sch_qm_pop_queue    (sch_qm_pop_queue),
    .qm_sch_pop_valid    (qm_sch_pop_valid),
    .sch_qm_release_valid(sch_qm_release_valid),
    .release_group       (sch_qm_release.group),
    .release_color       (sch_qm_release.color),
    .release_length      (sch_qm_release.length),
    .release_cells       (sch_qm_release.cell_count),
    .cfg_req_valid       (csr_qm_cfg_req.valid),
    .cfg_ack             (qm_csr_cfg_rsp.ack),
    .fifo_count          (u_adm.fifo_count_q),
    .fifo_push           (u_adm.fifo_push),
    .fifo_pop            (u_adm.fifo_pop),
    .release_hold        (u_adm.release_hold_q),
    .decide_am1          (u_adm.decide_am1),
    .admit_a0            (u_adm.admit_a0),
    .release_rmw_r1      (u_adm.release_rmw_r1),
    .depth_ram_wen       (u_adm.depth_ram_wen),
    .group_green         (u_adm.group_green_q),
    .group_yellow        (u_adm.group_yellow_q),
    .cells               (u_adm.cells_q),
    .list_nonempty       (u_list.nonempty_q),
    .list_write_hold     (u_list.write_hold_q),
    .list_push_valid     (u_list.adm_list_push_valid),
    .list_pop_last       (u_list.pop_last)
);
