// Stand-in for placement in the engine proof: busy in any cycle, and no records.
module ask_dba_place
  import ask_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned ALLOCS_PER_PORT = 512,
    parameter int unsigned NUM_TERMS = TERMS_PER_PORT,
    localparam int unsigned ALLOC_IDX_W = $clog2(ALLOCS_PER_PORT),
    localparam int unsigned OH_W = OVERHEAD_W + 2,
    localparam int unsigned RECORDS_W = MAP_SLOT_W + 1
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic       [       PORT_W-1:0] dba_place_port,
    input  map_kind_e                      dba_place_kind,
    input  logic       [         OH_W-1:0] dba_place_overhead,
    input  logic       [   WORD_POS_W-1:0] dba_place_quiet_words,
    input  logic                           dba_place_clear_start,
    input  logic                           dba_place_grant_valid_g3,
    input  logic       [  ALLOC_IDX_W-1:0] dba_place_grant_alloc_g3,
    input  logic       [       TERM_W-1:0] dba_place_grant_terminal_g3,
    input  logic                           dba_place_grant_report_req_g3,
    input  logic       [GRANT_WORDS_W-1:0] dba_place_grant_size_g3,
    input  logic                           dba_place_grant_extend_g3,
    input  logic       [GRANT_WORDS_W-1:0] dba_place_grant_extra_g3,
    input  logic                           dba_place_scan_start,
    input  logic                           dba_place_record_start,
    output logic                           place_dba_busy,
    output logic       [    RECORDS_W-1:0] place_dba_records,
    output logic                           dba_tl_write_valid,
    output map_write_t                     dba_tl_write
);

  assign place_dba_busy = ask_grant_engine_proof.env_place_busy;
  assign place_dba_records = '0;
  assign dba_tl_write_valid = 1'b0;
  assign dba_tl_write = '0;

  logic inputs_unused;
  assign inputs_unused = ^{clk, rst_n, dba_place_port, dba_place_kind, dba_place_overhead, dba_place_quiet_words,
                           dba_place_clear_start, dba_place_grant_valid_g3, dba_place_grant_alloc_g3,
                           dba_place_grant_terminal_g3, dba_place_grant_report_req_g3, dba_place_grant_size_g3,
                           dba_place_grant_extend_g3, dba_place_grant_extra_g3, dba_place_scan_start,
                           dba_place_record_start};

endmodule
