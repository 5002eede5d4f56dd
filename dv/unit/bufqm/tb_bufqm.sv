// Buffer, queue manager and uplink scheduler joined as in the top level, for the unit testbench.
module tb_bufqm
  import ask_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned NUM_CELLS = 8192
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic         [    CELL_W-1:0] csr_qm_reserve_cells,
    input  logic                          csr_sch_uplink_25g,
    input  logic         [ NUM_PORTS-1:0] ing_buf_cell_req_valid,
    input  cell_req_t    [ NUM_PORTS-1:0] ing_buf_cell_req,
    output logic         [ NUM_PORTS-1:0] buf_ing_cell_rsp_valid,
    output cell_rsp_t    [ NUM_PORTS-1:0] buf_ing_cell_rsp,
    input  logic         [ NUM_PORTS-1:0] ing_buf_row_valid,
    output logic         [ NUM_PORTS-1:0] buf_ing_row_ready,
    input  row_write_t   [ NUM_PORTS-1:0] ing_buf_row,
    input  logic         [ NUM_PORTS-1:0] ing_buf_reclaim_valid,
    input  reclaim_req_t [ NUM_PORTS-1:0] ing_buf_reclaim,
    input  logic                          cls_qm_desc_valid,
    input  cls_desc_t                     cls_qm_desc,
    input  logic                          pol_qm_result_valid,
    input  pol_result_t                   pol_qm_result,
    output logic         [      CELL_W:0] buf_csr_free_cells,
    output logic                          qm_buf_reclaim_valid,
    output reclaim_req_t                  qm_buf_reclaim,
    output logic                          qm_sch_admit_valid,
    output admit_event_t                  qm_sch_admit,
    output logic                          qm_sch_pop_valid,
    output egress_desc_t                  qm_sch_pop_desc,
    output logic                          qm_csr_admit_drop,
    output logic                          qm_csr_red_drop,
    output logic                          sch_buf_read_valid,
    output logic                          buf_sch_read_ready,
    output read_cmd_t                     sch_buf_read,
    output logic                          buf_sch_row_valid,
    output logic                          sch_buf_row_ready,
    output read_row_t                     buf_sch_row,
    output logic         [ BEAT_BITS-1:0] m_axis_tdata,
    output logic         [BEAT_BYTES-1:0] m_axis_tkeep,
    output logic                          m_axis_tlast,
    output logic                          m_axis_tvalid,
    input  logic                          m_axis_tready,
    input  cfg_req_t                      csr_all_cfg_req,
    output cfg_rsp_t                      qm_csr_cfg_rsp,
    output cfg_rsp_t                      sch_csr_cfg_rsp
);

  logic                                         sch_qm_pop_valid;
  logic           [   QUEUE_W-1:0]              sch_qm_pop_queue;
  logic                                         sch_qm_release_valid;
  release_event_t                               sch_qm_release;
  logic           [NUM_GROUPS-1:0][BYTES_W-1:0] qm_map_group_yellow;

  // QUEUE MANAGER
  ask_qm #(
      .NUM_CELLS(NUM_CELLS)
  ) u_qm (
      .clk                 (clk),
      .rst_n               (rst_n),
      .csr_qm_reserve_cells(csr_qm_reserve_cells),
      .cls_qm_desc_valid   (cls_qm_desc_valid),
      .cls_qm_desc         (cls_qm_desc),
      .pol_qm_result_valid (pol_qm_result_valid),
      .pol_qm_result       (pol_qm_result),
      .qm_buf_reclaim_valid(qm_buf_reclaim_valid),
      .qm_buf_reclaim      (qm_buf_reclaim),
      .qm_sch_admit_valid  (qm_sch_admit_valid),
      .qm_sch_admit        (qm_sch_admit),
      .sch_qm_pop_valid    (sch_qm_pop_valid),
      .sch_qm_pop_queue    (sch_qm_pop_queue),
      .qm_sch_pop_valid    (qm_sch_pop_valid),
      .qm_sch_pop_desc     (qm_sch_pop_desc),
      .sch_qm_release_valid(sch_qm_release_valid),
      .sch_qm_release      (sch_qm_release),
      .qm_map_group_yellow (qm_map_group_yellow),
      .qm_csr_admit_drop   (qm_csr_admit_drop),
      .qm_csr_red_drop     (qm_csr_red_drop),
      .csr_qm_cfg_req      (csr_all_cfg_req),
      .qm_csr_cfg_rsp      (qm_csr_cfg_rsp)
  );

  // CELL BUFFER
  ask_buf #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CELLS(NUM_CELLS)
  ) u_buf (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ing_buf_cell_req_valid(ing_buf_cell_req_valid),
      .ing_buf_cell_req      (ing_buf_cell_req),
      .buf_ing_cell_rsp_valid(buf_ing_cell_rsp_valid),
      .buf_ing_cell_rsp      (buf_ing_cell_rsp),
      .ing_buf_row_valid     (ing_buf_row_valid),
      .buf_ing_row_ready     (buf_ing_row_ready),
      .ing_buf_row           (ing_buf_row),
      .ing_buf_reclaim_valid (ing_buf_reclaim_valid),
      .ing_buf_reclaim       (ing_buf_reclaim),
      .qm_buf_reclaim_valid  (qm_buf_reclaim_valid),
      .qm_buf_reclaim        (qm_buf_reclaim),
      .sch_buf_read_valid    (sch_buf_read_valid),
      .buf_sch_read_ready    (buf_sch_read_ready),
      .sch_buf_read          (sch_buf_read),
      .buf_sch_row_valid     (buf_sch_row_valid),
      .sch_buf_row_ready     (sch_buf_row_ready),
      .buf_sch_row           (buf_sch_row),
      .buf_csr_free_cells    (buf_csr_free_cells)
  );

  // UPLINK SCHEDULER
  ask_sch u_sch (
      .clk                 (clk),
      .rst_n               (rst_n),
      .csr_sch_uplink_25g  (csr_sch_uplink_25g),
      .qm_sch_admit_valid  (qm_sch_admit_valid),
      .qm_sch_admit        (qm_sch_admit),
      .sch_qm_pop_valid    (sch_qm_pop_valid),
      .sch_qm_pop_queue    (sch_qm_pop_queue),
      .qm_sch_pop_valid    (qm_sch_pop_valid),
      .qm_sch_pop_desc     (qm_sch_pop_desc),
      .sch_qm_release_valid(sch_qm_release_valid),
      .sch_qm_release      (sch_qm_release),
      .sch_buf_read_valid  (sch_buf_read_valid),
      .buf_sch_read_ready  (buf_sch_read_ready),
      .sch_buf_read        (sch_buf_read),
      .buf_sch_row_valid   (buf_sch_row_valid),
      .sch_buf_row_ready   (sch_buf_row_ready),
      .buf_sch_row         (buf_sch_row),
      .sch_mac_tdata       (m_axis_tdata),
      .sch_mac_tkeep       (m_axis_tkeep),
      .sch_mac_tlast       (m_axis_tlast),
      .sch_mac_tvalid      (m_axis_tvalid),
      .mac_sch_tready      (m_axis_tready),
      .csr_sch_cfg_req     (csr_all_cfg_req),
      .sch_csr_cfg_rsp     (sch_csr_cfg_rsp)
  );

endmodule
