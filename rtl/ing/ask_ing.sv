// Ingress parser for one PON port.
module ask_ing
  import ask_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic           [     NOW_W-1:0] timer_ing_now,
    input  port_regs_t                      csr_ing_regs,
    input  logic                            framer_ing_valid,
    input  framer_word_t                    framer_ing_word,
    output logic                            ing_cls_desc_valid,
    output frame_desc_t                     ing_cls_desc,
    output logic                            ing_buf_cell_req_valid,
    output cell_req_t                       ing_buf_cell_req,
    input  logic                            buf_ing_cell_rsp_valid,
    input  cell_rsp_t                       buf_ing_cell_rsp,
    output logic                            ing_buf_row_valid,
    input  logic                            buf_ing_row_ready,
    output row_write_t                      ing_buf_row,
    output logic                            ing_buf_reclaim_valid,
    output reclaim_req_t                    ing_buf_reclaim,
    output logic                            ing_dem_report_valid,
    output report_event_t                   ing_dem_report,
    output logic                            ing_dem_used_valid,
    output used_event_t                     ing_dem_used,
    output logic                            ing_tl_delim_valid,
    output delim_event_t                    ing_tl_delim,
    output ing_event_t                      ing_csr_event,
    input  cfg_req_t                        csr_ing_cfg_req,
    output cfg_rsp_t                        ing_csr_cfg_rsp
);
  // UNIT BODY NOT BUILT
  assign ing_cls_desc_valid = 1'b0;
  assign ing_cls_desc = '0;
  assign ing_buf_cell_req_valid = 1'b0;
  assign ing_buf_cell_req = '0;
  assign ing_buf_row_valid = 1'b0;
  assign ing_buf_row = '0;
  assign ing_buf_reclaim_valid = 1'b0;
  assign ing_buf_reclaim = '0;
  assign ing_dem_report_valid = 1'b0;
  assign ing_dem_report = '0;
  assign ing_dem_used_valid = 1'b0;
  assign ing_dem_used = '0;
  assign ing_tl_delim_valid = 1'b0;
  assign ing_tl_delim = '0;
  assign ing_csr_event = '0;
  assign ing_csr_cfg_rsp = '0;
endmodule
