// Uplink scheduler, pacer and AXI4-Stream formatter.
module ask_sch
  import ask_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            csr_sch_uplink_25g,
    input  logic                            qm_sch_admit_valid,
    input  admit_event_t                    qm_sch_admit,
    output logic                            sch_qm_pop_valid,
    output logic           [   QUEUE_W-1:0] sch_qm_pop_queue,
    input  logic                            qm_sch_pop_valid,
    input  egress_desc_t                    qm_sch_pop_desc,
    output logic                            sch_qm_release_valid,
    output release_event_t                  sch_qm_release,
    output logic                            sch_buf_read_valid,
    input  logic                            buf_sch_read_ready,
    output read_cmd_t                       sch_buf_read,
    input  logic                            buf_sch_row_valid,
    output logic                            sch_buf_row_ready,
    input  read_row_t                       buf_sch_row,
    output logic           [ BEAT_BITS-1:0] sch_mac_tdata,
    output logic           [BEAT_BYTES-1:0] sch_mac_tkeep,
    output logic                            sch_mac_tlast,
    output logic                            sch_mac_tvalid,
    input  logic                            mac_sch_tready,
    input  cfg_req_t                        csr_sch_cfg_req,
    output cfg_rsp_t                        sch_csr_cfg_rsp
);
  logic tx_drr_start;
  logic admit_length_unused;

  // Selection needs only the queue of an admission.
  assign admit_length_unused = ^qm_sch_admit.length;

  // QUEUE SELECTION
  ask_sch_drr u_drr (
      .clk               (clk),
      .rst_n             (rst_n),
      .qm_sch_admit_valid(qm_sch_admit_valid),
      .qm_sch_admit_queue(qm_sch_admit.queue_id),
      .tx_drr_start      (tx_drr_start),
      .sch_qm_pop_valid  (sch_qm_pop_valid),
      .sch_qm_pop_queue  (sch_qm_pop_queue),
      .qm_sch_pop_length (qm_sch_pop_desc.length),
      .csr_sch_cfg_req   (csr_sch_cfg_req),
      .sch_csr_cfg_rsp   (sch_csr_cfg_rsp)
  );

  // UPLINK
  ask_sch_tx u_tx (
      .clk                 (clk),
      .rst_n               (rst_n),
      .csr_sch_uplink_25g  (csr_sch_uplink_25g),
      .qm_sch_pop_valid    (qm_sch_pop_valid),
      .qm_sch_pop_desc     (qm_sch_pop_desc),
      .tx_drr_start        (tx_drr_start),
      .sch_qm_release_valid(sch_qm_release_valid),
      .sch_qm_release      (sch_qm_release),
      .sch_buf_read_valid  (sch_buf_read_valid),
      .buf_sch_read_ready  (buf_sch_read_ready),
      .sch_buf_read        (sch_buf_read),
      .buf_sch_row_valid   (buf_sch_row_valid),
      .sch_buf_row_ready   (sch_buf_row_ready),
      .buf_sch_row         (buf_sch_row),
      .sch_mac_tdata       (sch_mac_tdata),
      .sch_mac_tkeep       (sch_mac_tkeep),
      .sch_mac_tlast       (sch_mac_tlast),
      .sch_mac_tvalid      (sch_mac_tvalid),
      .mac_sch_tready      (mac_sch_tready)
  );

endmodule
