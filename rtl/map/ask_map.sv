// Grant-request mapper: service profiles, intervals and congestion scaling.
module ask_map
  import ask_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned ALLOCS_PER_PORT = 512
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             timer_map_frame_start,
    input  logic                                             dba_map_sweep_valid,
    input  sweep_req_t                                       dba_map_sweep,
    input  logic           [FRAME_NO_W-1:0]                  dba_map_frame,
    output logic                                             map_dba_request_valid,
    output request_t                                         map_dba_request,
    input  logic                                             dba_map_budget_valid,
    input  budget_write_t                                    dba_map_budget,
    output logic                                             map_dem_read_valid,
    output sweep_req_t                                       map_dem_read,
    input  logic                                             dem_map_demand_valid,
    input  logic           [DEMAND_W-1:0]                    dem_map_demand,
    input  logic           [NUM_GROUPS-1:0][BYTES_W-1:0]     qm_map_group_yellow,
    input  logic           [NUM_PORTS-1:0][TERMS_PER_PORT-1:0] tl_map_suppressed,
    input  cfg_req_t                                         csr_map_cfg_req,
    output cfg_rsp_t                                         map_csr_cfg_rsp
);
  // UNIT BODY NOT BUILT
  assign map_dba_request_valid = 1'b0;
  assign map_dba_request = '0;
  assign map_dem_read_valid = 1'b0;
  assign map_dem_read = '0;
  assign map_csr_cfg_rsp = '0;
endmodule
