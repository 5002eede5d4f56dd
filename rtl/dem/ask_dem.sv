// Demand tracker per allocation ID.
module ask_dem
  import ask_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned ALLOCS_PER_PORT = 512
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                timer_dem_frame_start,
    input  logic          [FRAME_NO_W-1:0]      timer_dem_frame_number,
    input  logic          [NUM_PORTS-1:0]       ing_dem_report_valid,
    input  report_event_t [NUM_PORTS-1:0]       ing_dem_report,
    input  logic          [NUM_PORTS-1:0]       ing_dem_used_valid,
    input  used_event_t   [NUM_PORTS-1:0]       ing_dem_used,
    input  logic          [NUM_PORTS-1:0]       tl_dem_charge_valid,
    input  charge_event_t [NUM_PORTS-1:0]       tl_dem_charge,
    input  logic                                map_dem_read_valid,
    input  sweep_req_t                          map_dem_read,
    output logic                                dem_map_demand_valid,
    output logic          [DEMAND_W-1:0]        dem_map_demand,
    output logic          [NUM_PORTS-1:0]       dem_csr_report_ignored,
    input  cfg_req_t                            csr_dem_cfg_req,
    output cfg_rsp_t                            dem_csr_cfg_rsp
);
  // UNIT BODY NOT BUILT
  assign dem_map_demand_valid = 1'b0;
  assign dem_map_demand = '0;
  assign dem_csr_report_ignored = '0;
  assign dem_csr_cfg_rsp = '0;
endmodule
