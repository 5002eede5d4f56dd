// Burst timeline for one port: map banks, handover, strobes, windows and delimiter checks.
module ask_tl
  import ask_pkg::*;
#(
    parameter int unsigned PORT = 0,
    parameter int unsigned ALLOCS_PER_PORT = 512
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              timer_tl_frame_start,
    input  logic          [FRAME_CYCLE_W-1:0] timer_tl_frame_cycle,
    input  logic          [   FRAME_NO_W-1:0] timer_tl_frame_number,
    input  port_regs_t                        csr_tl_regs,
    input  logic          [FRAME_CYCLE_W-1:0] csr_tl_handover_cycle,
    input  logic                              dba_tl_write_valid,
    input  map_write_t                        dba_tl_write,
    input  logic                              dba_tl_done_valid,
    input  map_done_t                         dba_tl_done,
    output logic                              tl_framer_grant_valid,
    input  logic                              tl_framer_grant_ready,
    output logic          [      ALLOC_W-1:0] tl_framer_grant_alloc,
    output logic          [   WORD_POS_W-1:0] tl_framer_grant_start,
    output logic          [GRANT_WORDS_W-1:0] tl_framer_grant_size,
    output logic                              tl_framer_grant_report_req,
    output logic                              tl_framer_grant_quiet,
    output logic                              tl_framer_grant_last,
    output logic                              tl_framer_grant_fallback,
    output logic                              tl_framer_burst_reset,
    output logic                              tl_framer_burst_window,
    output logic          [       TERM_W-1:0] tl_framer_burst_terminal,
    output logic                              tl_framer_rate_low,
    input  logic                              ing_tl_delim_valid,
    input  delim_event_t                      ing_tl_delim,
    output logic                              tl_dem_charge_valid,
    output charge_event_t                     tl_dem_charge,
    output logic          [TERMS_PER_PORT-1:0] tl_map_suppressed,
    output logic                              tl_csr_pass_late,
    output logic                              tl_csr_delim_fault,
    output logic                              tl_csr_ranging,
    input  cfg_req_t                          csr_tl_cfg_req,
    output cfg_rsp_t                          tl_csr_cfg_rsp
);
  // UNIT BODY NOT BUILT
  assign tl_framer_grant_valid = 1'b0;
  assign tl_framer_grant_alloc = '0;
  assign tl_framer_grant_start = '0;
  assign tl_framer_grant_size = '0;
  assign tl_framer_grant_report_req = 1'b0;
  assign tl_framer_grant_quiet = 1'b0;
  assign tl_framer_grant_last = 1'b0;
  assign tl_framer_grant_fallback = 1'b0;
  assign tl_framer_burst_reset = 1'b0;
  assign tl_framer_burst_window = 1'b0;
  assign tl_framer_burst_terminal = '0;
  assign tl_framer_rate_low = 1'b0;
  assign tl_dem_charge_valid = 1'b0;
  assign tl_dem_charge = '0;
  assign tl_map_suppressed = '0;
  assign tl_csr_pass_late = 1'b0;
  assign tl_csr_delim_fault = 1'b0;
  assign tl_csr_ranging = 1'b0;
  assign tl_csr_cfg_rsp = '0;
endmodule
