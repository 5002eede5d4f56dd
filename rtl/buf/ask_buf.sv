// Shared cell buffer: data banks, free lists, cell chains, reclaim and egress reader.
module ask_buf
  import ask_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned NUM_CELLS = 8192
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic         [NUM_PORTS-1:0]      ing_buf_cell_req_valid,
    input  cell_req_t    [NUM_PORTS-1:0]      ing_buf_cell_req,
    output logic         [NUM_PORTS-1:0]      buf_ing_cell_rsp_valid,
    output cell_rsp_t    [NUM_PORTS-1:0]      buf_ing_cell_rsp,
    input  logic         [NUM_PORTS-1:0]      ing_buf_row_valid,
    output logic         [NUM_PORTS-1:0]      buf_ing_row_ready,
    input  row_write_t   [NUM_PORTS-1:0]      ing_buf_row,
    input  logic         [NUM_PORTS-1:0]      ing_buf_reclaim_valid,
    input  reclaim_req_t [NUM_PORTS-1:0]      ing_buf_reclaim,
    input  logic                              qm_buf_reclaim_valid,
    input  reclaim_req_t                      qm_buf_reclaim,
    input  logic                              sch_buf_read_valid,
    output logic                              buf_sch_read_ready,
    input  read_cmd_t                         sch_buf_read,
    output logic                              buf_sch_row_valid,
    input  logic                              sch_buf_row_ready,
    output read_row_t                         buf_sch_row,
    output logic         [CELL_W:0]           buf_csr_free_cells
);
  // UNIT BODY NOT BUILT
  assign buf_ing_cell_rsp_valid = '0;
  assign buf_ing_cell_rsp = '0;
  assign buf_ing_row_ready = '1;
  assign buf_sch_read_ready = 1'b0;
  assign buf_sch_row_valid = 1'b0;
  assign buf_sch_row = '0;
  assign buf_csr_free_cells = (CELL_W + 1)'(NUM_CELLS);
endmodule
