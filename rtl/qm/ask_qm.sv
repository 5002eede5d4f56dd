// Queue manager and color-aware admission.
module ask_qm
  import ask_pkg::*;
#(
    parameter int unsigned NUM_CELLS = 8192
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic           [              CELL_W-1:0]  csr_qm_reserve_cells,
    input  logic                                       cls_qm_desc_valid,
    input  cls_desc_t                                  cls_qm_desc,
    input  logic                                       pol_qm_result_valid,
    input  pol_result_t                                pol_qm_result,
    output logic                                       qm_buf_reclaim_valid,
    output reclaim_req_t                               qm_buf_reclaim,
    output logic                                       qm_sch_admit_valid,
    output admit_event_t                               qm_sch_admit,
    input  logic                                       sch_qm_pop_valid,
    input  logic           [             QUEUE_W-1:0]  sch_qm_pop_queue,
    output logic                                       qm_sch_pop_valid,
    output egress_desc_t                               qm_sch_pop_desc,
    input  logic                                       sch_qm_release_valid,
    input  release_event_t                             sch_qm_release,
    output logic           [NUM_GROUPS-1:0][BYTES_W-1:0] qm_map_group_yellow,
    output logic                                       qm_csr_admit_drop,
    output logic                                       qm_csr_red_drop,
    input  cfg_req_t                                   csr_qm_cfg_req,
    output cfg_rsp_t                                   qm_csr_cfg_rsp
);
  // UNIT BODY NOT BUILT
  assign qm_buf_reclaim_valid = 1'b0;
  assign qm_buf_reclaim = '0;
  assign qm_sch_admit_valid = 1'b0;
  assign qm_sch_admit = '0;
  assign qm_sch_pop_valid = 1'b0;
  assign qm_sch_pop_desc = '0;
  assign qm_map_group_yellow = '0;
  assign qm_csr_admit_drop = 1'b0;
  assign qm_csr_red_drop = 1'b0;
  assign qm_csr_cfg_rsp = '0;
endmodule
