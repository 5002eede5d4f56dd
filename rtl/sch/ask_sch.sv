// Uplink scheduler, pacer and AXI4-Stream formatter.
module ask_sch
  import ask_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           csr_sch_uplink_25g,
    input  logic                           qm_sch_admit_valid,
    input  admit_event_t                   qm_sch_admit,
    output logic                           sch_qm_pop_valid,
    output logic           [QUEUE_W-1:0]   sch_qm_pop_queue,
    input  logic                           qm_sch_pop_valid,
    input  egress_desc_t                   qm_sch_pop_desc,
    output logic                           sch_qm_release_valid,
    output release_event_t                 sch_qm_release,
    output logic                           sch_buf_read_valid,
    input  logic                           buf_sch_read_ready,
    output read_cmd_t                      sch_buf_read,
    input  logic                           buf_sch_row_valid,
    output logic                           sch_buf_row_ready,
    input  read_row_t                      buf_sch_row,
    output logic           [BEAT_BITS-1:0] sch_mac_tdata,
    output logic           [BEAT_BYTES-1:0] sch_mac_tkeep,
    output logic                           sch_mac_tlast,
    output logic                           sch_mac_tvalid,
    input  logic                           mac_sch_tready,
    input  cfg_req_t                       csr_sch_cfg_req,
    output cfg_rsp_t                       sch_csr_cfg_rsp
);
  // UNIT BODY NOT BUILT
  assign sch_qm_pop_valid = 1'b0;
  assign sch_qm_pop_queue = '0;
  assign sch_qm_release_valid = 1'b0;
  assign sch_qm_release = '0;
  assign sch_buf_read_valid = 1'b0;
  assign sch_buf_read = '0;
  assign sch_buf_row_ready = 1'b0;
  assign sch_mac_tdata = '0;
  assign sch_mac_tkeep = '0;
  assign sch_mac_tlast = 1'b0;
  assign sch_mac_tvalid = 1'b0;
  assign sch_csr_cfg_rsp = '0;
endmodule
