// Queue manager and color-aware admission.
module ask_qm
  import ask_pkg::*;
#(
    parameter int unsigned NUM_CELLS = 8192
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic           [    CELL_W-1:0]              csr_qm_reserve_cells,
    input  logic                                         cls_qm_desc_valid,
    input  cls_desc_t                                    cls_qm_desc,
    input  logic                                         pol_qm_result_valid,
    input  pol_result_t                                  pol_qm_result,
    output logic                                         qm_buf_reclaim_valid,
    output reclaim_req_t                                 qm_buf_reclaim,
    output logic                                         qm_sch_admit_valid,
    output admit_event_t                                 qm_sch_admit,
    input  logic                                         sch_qm_pop_valid,
    input  logic           [   QUEUE_W-1:0]              sch_qm_pop_queue,
    output logic                                         qm_sch_pop_valid,
    output egress_desc_t                                 qm_sch_pop_desc,
    input  logic                                         sch_qm_release_valid,
    input  release_event_t                               sch_qm_release,
    output logic           [NUM_GROUPS-1:0][BYTES_W-1:0] qm_map_group_yellow,
    output logic                                         qm_csr_admit_drop,
    output logic                                         qm_csr_red_drop,
    input  cfg_req_t                                     csr_qm_cfg_req,
    output cfg_rsp_t                                     qm_csr_cfg_rsp
);
  logic         adm_list_push_valid;
  egress_desc_t adm_list_push;

  // ADMISSION
  ask_qm_adm #(
      .NUM_CELLS(NUM_CELLS)
  ) u_adm (
      .clk                 (clk),
      .rst_n               (rst_n),
      .csr_qm_reserve_cells(csr_qm_reserve_cells),
      .cls_qm_desc_valid   (cls_qm_desc_valid),
      .cls_qm_desc         (cls_qm_desc),
      .pol_qm_result_valid (pol_qm_result_valid),
      .pol_qm_result       (pol_qm_result),
      .sch_qm_release_valid(sch_qm_release_valid),
      .sch_qm_release      (sch_qm_release),
      .adm_list_push_valid (adm_list_push_valid),
      .adm_list_push       (adm_list_push),
      .qm_sch_admit_valid  (qm_sch_admit_valid),
      .qm_sch_admit        (qm_sch_admit),
      .qm_buf_reclaim_valid(qm_buf_reclaim_valid),
      .qm_buf_reclaim      (qm_buf_reclaim),
      .qm_csr_admit_drop   (qm_csr_admit_drop),
      .qm_csr_red_drop     (qm_csr_red_drop),
      .qm_map_group_yellow (qm_map_group_yellow),
      .csr_qm_cfg_req      (csr_qm_cfg_req),
      .qm_csr_cfg_rsp      (qm_csr_cfg_rsp)
  );

  // FRAME LISTS
  ask_qm_list #(
      .NUM_CELLS(NUM_CELLS)
  ) u_list (
      .clk                (clk),
      .rst_n              (rst_n),
      .adm_list_push_valid(adm_list_push_valid),
      .adm_list_push      (adm_list_push),
      .sch_qm_pop_valid   (sch_qm_pop_valid),
      .sch_qm_pop_queue   (sch_qm_pop_queue),
      .qm_sch_pop_valid   (qm_sch_pop_valid),
      .qm_sch_pop_desc    (qm_sch_pop_desc)
  );

endmodule
