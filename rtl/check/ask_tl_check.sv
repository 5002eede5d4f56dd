// Assertions for the burst timeline of one port.
module ask_tl_check
  import ask_pkg::*;
#(
    parameter int unsigned PORT = 0,
    parameter int unsigned ALLOCS_PER_PORT = 512
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     frame_last,
    input logic                     rotate,
    input logic                     dba_tl_write_valid,
    input logic [       PORT_W-1:0] write_port,
    input logic [   MAP_SLOT_W-1:0] write_slot,
    input logic                     dba_tl_done_valid,
    input logic [       PORT_W-1:0] done_port,
    input logic [     MAP_SLOT_W:0] done_count,
    input logic                     selected_q,
    input logic                     charge_busy_q,
    input logic                     tl_dem_charge_valid,
    input logic [              3:0] bank_write,
    input logic [              3:0] bank_charge,
    input logic [              3:0] bank_stream,
    input logic [              1:0] role_active_q,
    input logic [              1:0] role_handed_q,
    input logic [              1:0] role_full_q,
    input logic [              1:0] role_fallback_q,
    input logic [              2:0] stream_fill_q,
    input logic                     stream_push,
    input logic                     stream_pop,
    input logic                     tl_framer_grant_valid,
    input logic                     tl_framer_grant_ready,
    input logic [      ALLOC_W-1:0] tl_framer_grant_alloc,
    input logic [   WORD_POS_W-1:0] tl_framer_grant_start,
    input logic [GRANT_WORDS_W-1:0] tl_framer_grant_size,
    input logic                     tl_framer_grant_report_req,
    input logic                     tl_framer_grant_quiet,
    input logic                     tl_framer_grant_last,
    input logic                     tl_framer_grant_fallback,
    input logic                     tl_framer_burst_window,
    input logic [       TERM_W-1:0] tl_framer_burst_terminal,
    input logic                     tl_csr_pass_late,
    input logic                     cfg_req_valid,
    input logic                     cfg_ack,
    input logic                     cfg_error
);

  localparam int unsigned STREAM_DEPTH = 4;
  localparam logic [PORT_W-1:0] PORT_ID = PORT_W'(PORT);

  // GRANT HANDSHAKE
  assert property (@(posedge clk) disable iff (!rst_n)
      tl_framer_grant_valid && !tl_framer_grant_ready |=> tl_framer_grant_valid)
  else $error("grant valid dropped before ready");

  assert property (@(posedge clk) disable iff (!rst_n)
      tl_framer_grant_valid && !tl_framer_grant_ready |=>
      $stable(
      {
        tl_framer_grant_alloc,
        tl_framer_grant_start,
        tl_framer_grant_size,
        tl_framer_grant_report_req,
        tl_framer_grant_quiet,
        tl_framer_grant_last,
        tl_framer_grant_fallback
      }
  ))
  else $error("grant record changed while stalled");

  assert property (@(posedge clk) !rst_n |-> !tl_framer_grant_valid)
  else $error("grant valid during reset");

  // HANDOVER FIFO
  assert property (@(posedge clk) disable iff (!rst_n) stream_fill_q <= 3'(STREAM_DEPTH))
  else $error("handover fifo overflow");

  assert property (@(posedge clk) disable iff (!rst_n)
      stream_push && !stream_pop |-> stream_fill_q < 3'(STREAM_DEPTH))
  else $error("push into a full handover fifo");

  assert property (@(posedge clk) disable iff (!rst_n) stream_pop |-> stream_fill_q != '0)
  else $error("pop from an empty handover fifo");

  // MAP BANKS
  for (genvar b = 0; b < 4; b++) begin : g_bank
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {bank_write[b], bank_charge[b], bank_stream[b]}
    ))
    else $error("two accesses to map bank %0d in one cycle", b);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      (role_active_q != role_handed_q) && (role_active_q != role_full_q) &&
      (role_active_q != role_fallback_q) && (role_handed_q != role_full_q) &&
      (role_handed_q != role_fallback_q) && (role_full_q != role_fallback_q))
  else $error("bank roles overlap");

  // DEADLINE AND CHARGES
  assert property (@(posedge clk) disable iff (!rst_n) rotate |-> selected_q)
  else $error("frame ended without a map selection");

  assert property (@(posedge clk) disable iff (!rst_n) rotate |-> !charge_busy_q)
  else $error("charge stream still running at the rotation");

  assert property (@(posedge clk) disable iff (!rst_n) frame_last |-> !tl_dem_charge_valid)
  else $error("charge in the last cycle of a frame");

  assert property (@(posedge clk) disable iff (!rst_n) tl_csr_pass_late |=> !tl_csr_pass_late)
  else $error("pass_late longer than one cycle");

  // ALLOCATION ENGINE RECORDS
  assert property (@(posedge clk) disable iff (!rst_n)
      dba_tl_write_valid && (write_port == PORT_ID) |->
      32'(write_slot) < ALLOCS_PER_PORT)
  else $error("map record slot beyond the bank");

  assert property (@(posedge clk) disable iff (!rst_n)
      dba_tl_done_valid && (done_port == PORT_ID) |->
      32'(done_count) <= ALLOCS_PER_PORT)
  else $error("map count beyond the bank");

  // WINDOW
  assert property (@(posedge clk) disable iff (!rst_n)
      !tl_framer_burst_window |-> tl_framer_burst_terminal == '0)
  else $error("window terminal driven while closed");

  // CONFIGURATION BUS
  assert property (@(posedge clk) disable iff (!rst_n) cfg_ack |=> !cfg_ack)
  else $error("terminal table ack longer than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) cfg_ack |-> $past(
      cfg_req_valid
  ) && !cfg_error)
  else $error("terminal table ack without a request");

endmodule

bind ask_tl ask_tl_check #(
    .PORT           (PORT),
    .ALLOCS_PER_PORT(ALLOCS_PER_PORT)
) u_tl_check (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .frame_last                (frame_last),
    .rotate                    (rotate),
    .dba_tl_write_valid        (dba_tl_write_valid),
    .write_port                (dba_tl_write.port),
    .write_slot                (dba_tl_write.slot),
    .dba_tl_done_valid         (dba_tl_done_valid),
    .done_port                 (dba_tl_done.port),
    .done_count                (dba_tl_done.count),
    .selected_q                (selected_q),
    .charge_busy_q             (charge_busy_q),
    .tl_dem_charge_valid       (tl_dem_charge_valid),
    .bank_write                (bank_write),
    .bank_charge               (bank_charge),
    .bank_stream               (bank_stream),
    .role_active_q             (role_active_q),
    .role_handed_q             (role_handed_q),
    .role_full_q               (role_full_q),
    .role_fallback_q           (role_fallback_q),
    .stream_fill_q             (stream_fill_q),
    .stream_push               (stream_push),
    .stream_pop                (stream_pop),
    .tl_framer_grant_valid     (tl_framer_grant_valid),
    .tl_framer_grant_ready     (tl_framer_grant_ready),
    .tl_framer_grant_alloc     (tl_framer_grant_alloc),
    .tl_framer_grant_start     (tl_framer_grant_start),
    .tl_framer_grant_size      (tl_framer_grant_size),
    .tl_framer_grant_report_req(tl_framer_grant_report_req),
    .tl_framer_grant_quiet     (tl_framer_grant_quiet),
    .tl_framer_grant_last      (tl_framer_grant_last),
    .tl_framer_grant_fallback  (tl_framer_grant_fallback),
    .tl_framer_burst_window    (tl_framer_burst_window),
    .tl_framer_burst_terminal  (tl_framer_burst_terminal),
    .tl_csr_pass_late          (tl_csr_pass_late),
    .cfg_req_valid             (csr_tl_cfg_req.valid),
    .cfg_ack                   (tl_csr_cfg_rsp.ack),
    .cfg_error                 (tl_csr_cfg_rsp.error)
);
