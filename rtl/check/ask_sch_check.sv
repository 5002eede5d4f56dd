// Assertions on the selection, pacer, reader handshakes and uplink stream of ask_sch.
module ask_sch_check
  import ask_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      qm_sch_admit_valid,
    input logic                                      sch_qm_pop_valid,
    input logic                                      qm_sch_pop_valid,
    input logic        [    CELL_W-1:0]              pop_first_cell,
    input logic        [     LEN_W-1:0]              pop_length,
    input logic                                      sch_qm_release_valid,
    input logic                                      sch_buf_read_valid,
    input logic                                      buf_sch_read_ready,
    input logic                                      read_hold,
    input read_cmd_t                                 sch_buf_read,
    input logic                                      buf_sch_row_valid,
    input logic                                      sch_buf_row_ready,
    input read_row_t                                 buf_sch_row,
    input logic        [ BEAT_BITS-1:0]              sch_mac_tdata,
    input logic        [BEAT_BYTES-1:0]              sch_mac_tkeep,
    input logic                                      sch_mac_tlast,
    input logic                                      sch_mac_tvalid,
    input logic                                      mac_sch_tready,
    input logic                                      cfg_req_valid,
    input logic                                      cfg_ack,
    input logic                                      tx_drr_start,
    input logic                                      sel_pending,
    input logic                                      sel_valid_t1,
    input logic                                      sel_valid_t2,
    input logic                                      join_hold,
    input logic                                      join_valid_j3,
    input logic        [NUM_LEVELS-1:0]              level_busy,
    input logic        [NUM_LEVELS-1:0][QUEUE_W-1:0] level_head,
    input logic        [NUM_QUEUES-1:0][   CELL_W:0] frame_count,
    input logic        [   QUEUE_W-1:0]              sel_queue_t2,
    input logic signed [          31:0]              credit,
    input logic                                      beat_first,
    input logic        [           1:0]              frame_count_tx,
    input logic                                      frame_push,
    input logic                                      frame_pop,
    input logic        [           1:0]              row_count,
    input logic                                      row_pop
);

  logic in_reset;

  // Assertions are disabled through a copy of the reset, so that lint does not
  // see the reset used both asynchronously and synchronously.
  assign in_reset = !rst_n;

  // PAST VALUES
  // The previous cycles' values are kept in local registers in place of $past and $stable, which
  // cost the simulator far more. They only sample, so they have no reset.
  logic      [           2:0] admit_history_q;
  logic                       tx_drr_start_q;
  logic      [ BEAT_BITS-1:0] tdata_q;
  logic      [BEAT_BYTES-1:0] tkeep_q;
  logic                       tlast_q;
  read_cmd_t                  read_q;
  logic                       read_waiting_q;
  read_row_t                  row_q;

  always_ff @(posedge clk) begin
    admit_history_q <= {admit_history_q[1:0], qm_sch_admit_valid};
    tx_drr_start_q <= tx_drr_start;
    tdata_q <= sch_mac_tdata;
    tkeep_q <= sch_mac_tkeep;
    tlast_q <= sch_mac_tlast;
    read_q <= sch_buf_read;
    read_waiting_q <= sch_buf_read_valid && !buf_sch_read_ready;
    row_q <= buf_sch_row;
  end

  // SELECTION
  assert property (@(posedge clk) disable iff (in_reset) sch_qm_pop_valid |=> qm_sch_pop_valid);
  // The first beat comes well after the length returns, so held joins and the
  // deficit update never delay a selection.
  assert property (@(posedge clk) disable iff (in_reset)
      tx_drr_start |-> sel_pending && !sel_valid_t1 && !sel_valid_t2 && !sch_qm_pop_valid);
  assert property (@(posedge clk) disable iff (in_reset) join_hold |-> sel_pending);
  assert property (@(posedge clk) disable iff (in_reset) join_hold |-> !join_valid_j3);
  assert property (@(posedge clk) disable iff (in_reset)
      qm_sch_admit_valid |-> admit_history_q == '0);
  assert property (@(posedge clk) disable iff (in_reset) sel_valid_t2 |-> frame_count[sel_queue_t2] != '0);

  for (genvar l = 0; l < NUM_LEVELS; l++) begin : g_level
    assert property (@(posedge clk) disable iff (in_reset)
        level_busy[l] |-> frame_count[level_head[l]] != '0);
  end

  // PACER
  assert property (@(posedge clk) disable iff (in_reset) credit <= $signed(32'(PACE_RATE_25G)));
  assert property (@(posedge clk) disable iff (in_reset)
      sch_mac_tvalid && beat_first |-> credit >= 0);

  // UPLINK STREAM
  // Once a beat of a frame is valid, tvalid stays high up to the tlast handshake.
  logic frame_on_wire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_on_wire <= 1'b0;
    end else if (sch_mac_tvalid) begin
      frame_on_wire <= !(mac_sch_tready && sch_mac_tlast);
    end
  end

  assert property (@(posedge clk) disable iff (in_reset) frame_on_wire |-> sch_mac_tvalid);

  assert property (@(posedge clk) disable iff (in_reset)
      sch_mac_tvalid && !mac_sch_tready |=> sch_mac_tvalid && (sch_mac_tdata == tdata_q) &&
      (sch_mac_tkeep == tkeep_q) && (sch_mac_tlast == tlast_q));
  assert property (@(posedge clk) disable iff (in_reset)
      sch_mac_tvalid && !sch_mac_tlast |-> sch_mac_tkeep == '1);
  assert property (@(posedge clk) disable iff (in_reset) sch_qm_release_valid |-> tx_drr_start_q);

  // READER HANDSHAKES
  assert property (@(posedge clk) disable iff (in_reset)
      sch_buf_read_valid && !buf_sch_read_ready |=>
      sch_buf_read_valid && (sch_buf_read == read_q));
  assert property (@(posedge clk) disable iff (in_reset) qm_sch_pop_valid |-> !read_hold);

  // The cell proof's scheduler stand-in keeps these: one command a pop, sent in the cycle the
  // descriptor returns and held until taken, and no pop while a command waits.
  assert property (@(posedge clk) disable iff (in_reset)
      qm_sch_pop_valid |-> sch_buf_read_valid && (sch_buf_read.first_cell == pop_first_cell) &&
      (sch_buf_read.length == pop_length));
  assert property (@(posedge clk) disable iff (in_reset)
      sch_buf_read_valid |-> qm_sch_pop_valid || read_waiting_q);
  assert property (@(posedge clk) disable iff (in_reset)
      sch_qm_pop_valid |-> !sch_buf_read_valid && !qm_sch_pop_valid);

  // FRAME AND ROW QUEUES
  assert property (@(posedge clk) disable iff (in_reset)
      frame_push |-> frame_count_tx != 2'd2 || frame_pop);
  assert property (@(posedge clk) disable iff (in_reset) frame_pop |-> frame_count_tx != '0);
  assert property (@(posedge clk) disable iff (in_reset) row_count <= 2'd2);
  assert property (@(posedge clk) disable iff (in_reset) row_pop |-> row_count != '0);
  assert property (@(posedge clk) disable iff (in_reset)
      buf_sch_row_valid && sch_buf_row_ready |-> frame_count_tx != '0);
  assert property (@(posedge clk) disable iff (in_reset)
      buf_sch_row_valid && !sch_buf_row_ready |=> buf_sch_row_valid && (buf_sch_row == row_q));

  // TABLE RESPONSES
  assert property (@(posedge clk) disable iff (in_reset) cfg_ack |-> cfg_req_valid);
  assert property (@(posedge clk) disable iff (in_reset) cfg_ack |=> !cfg_ack);

endmodule

bind ask_sch ask_sch_check u_sch_check (
    .clk                 (clk),
    .rst_n               (rst_n),
    .qm_sch_admit_valid  (qm_sch_admit_valid),
    .sch_qm_pop_valid    (sch_qm_pop_valid),
    .qm_sch_pop_valid    (qm_sch_pop_valid),
    .pop_first_cell      (qm_sch_pop_desc.first_cell),
    .pop_length          (qm_sch_pop_desc.length),
    .sch_qm_release_valid(sch_qm_release_valid),
    .sch_buf_read_valid  (sch_buf_read_valid),
    .buf_sch_read_ready  (buf_sch_read_ready),
    .read_hold           (u_tx.read_hold_q),
    .sch_buf_read        (sch_buf_read),
    .buf_sch_row_valid   (buf_sch_row_valid),
    .sch_buf_row_ready   (sch_buf_row_ready),
    .buf_sch_row         (buf_sch_row),
    .sch_mac_tdata       (sch_mac_tdata),
    .sch_mac_tkeep       (sch_mac_tkeep),
    .sch_mac_tlast       (sch_mac_tlast),
    .sch_mac_tvalid      (sch_mac_tvalid),
    .mac_sch_tready      (mac_sch_tready),
    .cfg_req_valid       (csr_sch_cfg_req.valid),
    .cfg_ack             (sch_csr_cfg_rsp.ack),
    .tx_drr_start        (tx_drr_start),
    .sel_pending         (u_drr.sel_pending_q),
    .sel_valid_t1        (u_drr.sel_valid_t1),
    .sel_valid_t2        (u_drr.sel_valid_t2),
    .join_hold           (u_drr.join_hold_q),
    .join_valid_j3       (u_drr.join_valid_j3),
    .level_busy          (u_drr.level_busy_q),
    .level_head          (u_drr.level_head_q),
    .frame_count         (u_drr.frame_count_q),
    .sel_queue_t2        (u_drr.sel_queue_t2),
    .credit              (u_tx.credit_q),
    .beat_first          (u_tx.beat_first),
    .frame_count_tx      (u_tx.frame_count_q),
    .frame_push          (u_tx.frame_push),
    .frame_pop           (u_tx.frame_pop),
    .row_count           (u_tx.row_count_q),
    .row_pop             (u_tx.row_pop)
);
