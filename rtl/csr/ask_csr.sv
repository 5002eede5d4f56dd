// AXI4-Lite registers, table access and status.
module ask_csr
  import ask_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned ALLOCS_PER_PORT = 512,
    parameter int unsigned NUM_POLICERS = 4096,
    parameter int unsigned NUM_CELLS = 8192
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic           [               15:0] s_axil_awaddr,
    input  logic           [                2:0] s_axil_awprot,
    input  logic                                 s_axil_awvalid,
    output logic                                 s_axil_awready,
    input  logic           [               31:0] s_axil_wdata,
    input  logic           [                3:0] s_axil_wstrb,
    input  logic                                 s_axil_wvalid,
    output logic                                 s_axil_wready,
    output logic           [                1:0] s_axil_bresp,
    output logic                                 s_axil_bvalid,
    input  logic                                 s_axil_bready,
    input  logic           [               15:0] s_axil_araddr,
    input  logic           [                2:0] s_axil_arprot,
    input  logic                                 s_axil_arvalid,
    output logic                                 s_axil_arready,
    output logic           [               31:0] s_axil_rdata,
    output logic           [                1:0] s_axil_rresp,
    output logic                                 s_axil_rvalid,
    input  logic                                 s_axil_rready,
    output logic                                 csr_irq,
    output cfg_req_t                             csr_all_cfg_req,
    input  cfg_rsp_t       [     NUM_OWNERS-1:0] unit_csr_cfg_rsp,
    output cfg_regs_t                            csr_all_regs,
    input  logic           [     FRAME_NO_W-1:0] timer_csr_frame_number,
    input  status_events_t                       unit_csr_status,
    input  ing_event_t     [      NUM_PORTS-1:0] ing_csr_event,
    input  logic           [      NUM_PORTS-1:0] dem_csr_report_ignored,
    input  logic           [           CELL_W:0] buf_csr_free_cells,
    input  logic           [  FRAME_CYCLE_W-1:0] dba_csr_pass_cycles
);
  // UNIT BODY NOT BUILT
  assign s_axil_awready = 1'b0;
  assign s_axil_wready = 1'b0;
  assign s_axil_bresp = '0;
  assign s_axil_bvalid = 1'b0;
  assign s_axil_arready = 1'b0;
  assign s_axil_rdata = '0;
  assign s_axil_rresp = '0;
  assign s_axil_rvalid = 1'b0;
  assign csr_irq = 1'b0;
  assign csr_all_cfg_req = '0;
  assign csr_all_regs = '0;
endmodule
