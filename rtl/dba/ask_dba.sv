// Allocation engine: one time-shared pass per frame for every port.
module ask_dba
  import ask_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned ALLOCS_PER_PORT = 512
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           timer_dba_frame_start,
    input  logic           [FRAME_CYCLE_W-1:0] timer_dba_frame_cycle,
    input  logic           [FRAME_NO_W-1:0] timer_dba_frame_number,
    input  cfg_regs_t                      csr_dba_regs,
    output logic                           dba_map_sweep_valid,
    output sweep_req_t                     dba_map_sweep,
    output logic           [FRAME_NO_W-1:0] dba_map_frame,
    input  logic                           map_dba_request_valid,
    input  request_t                       map_dba_request,
    output logic                           dba_map_budget_valid,
    output budget_write_t                  dba_map_budget,
    output logic                           dba_tl_write_valid,
    output map_write_t                     dba_tl_write,
    output logic                           dba_tl_done_valid,
    output map_done_t                      dba_tl_done,
    output logic           [NUM_PORTS-1:0] dba_csr_clipped,
    output logic           [FRAME_CYCLE_W-1:0] dba_csr_pass_cycles
);
  // UNIT BODY NOT BUILT
  assign dba_map_sweep_valid = 1'b0;
  assign dba_map_sweep = '0;
  assign dba_map_frame = '0;
  assign dba_map_budget_valid = 1'b0;
  assign dba_map_budget = '0;
  assign dba_tl_write_valid = 1'b0;
  assign dba_tl_write = '0;
  assign dba_tl_done_valid = 1'b0;
  assign dba_tl_done = '0;
  assign dba_csr_clipped = '0;
  assign dba_csr_pass_cycles = '0;
endmodule
