// Stand-in for the guaranteed sweep in the engine proof: every ID read once in any order, any grant up to G.
module ask_dba_grant
  import ask_pkg::*;
#(
    parameter int unsigned ALLOCS_PER_PORT = 512,
    parameter int unsigned NUM_TERMS = TERMS_PER_PORT,
    localparam int unsigned ALLOC_IDX_W = $clog2(ALLOCS_PER_PORT),
    localparam int unsigned FL_IDX_W = 6,
    localparam int unsigned SUM_W = 17,
    localparam int unsigned OH_W = OVERHEAD_W + 2
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              dba_grant_start,
    input  logic                              dba_grant_active,
    input  logic          [  ALLOC_IDX_W-1:0] dba_grant_rotate,
    input  logic          [       PORT_W-1:0] dba_grant_port,
    input  logic                              dba_grant_fits,
    input  logic          [     FL_IDX_W-1:0] dba_grant_level,
    input  logic                              dba_grant_assured,
    input  logic          [        SUM_W-1:0] dba_grant_left,
    input  logic          [         OH_W-1:0] dba_grant_overhead,
    input  logic          [    NUM_TERMS-1:0] dba_grant_open,
    output logic                              grant_dba_read_valid,
    output logic          [  ALLOC_IDX_W-1:0] grant_dba_read_alloc,
    input  logic          [       TERM_W-1:0] dba_grant_terminal_g1,
    input  logic                              dba_grant_report_req_g1,
    input  logic          [     FL_IDX_W-1:0] dba_grant_bin_g1,
    input  logic          [        SUM_W-1:0] dba_grant_guaranteed_g1,
    input  logic          [        SUM_W-1:0] dba_grant_first_g1,
    input  logic          [GRANT_WORDS_W-1:0] dba_grant_poll_g1,
    input  logic          [     BUDGET_W-1:0] dba_grant_budget_g1,
    input  logic          [     BUDGET_W-1:0] dba_grant_assured_budget_g1,
    output logic                              grant_dba_complete,
    output logic                              grant_dba_valid_g3,
    output logic          [  ALLOC_IDX_W-1:0] grant_dba_alloc_g3,
    output logic          [       TERM_W-1:0] grant_dba_terminal_g3,
    output logic                              grant_dba_report_req_g3,
    output logic          [GRANT_WORDS_W-1:0] grant_dba_size_g3,
    output logic                              dba_map_budget_valid,
    output budget_write_t                     dba_map_budget
);

  // READS
  // Any ID not yet read in this sweep, in any cycle of the active phase.
  logic [ALLOCS_PER_PORT-1:0] read_q;
  logic [ALLOC_IDX_W-1:0] read_alloc;

  assign read_alloc = ALLOC_IDX_W'(ask_grant_engine_proof.env_grant_read_alloc);
  assign grant_dba_read_valid = dba_grant_active && ask_grant_engine_proof.env_grant_read && !read_q[read_alloc];
  assign grant_dba_read_alloc = read_alloc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= '0;
    end else if (dba_grant_start) begin
      read_q <= '0;
    end else if (grant_dba_read_valid) begin
      read_q[read_alloc] <= 1'b1;
    end
  end

  // GRANT PIPELINE
  // The grant of a read leaves three cycles later on the row's terminal and
  // is at most the row's G.
  logic valid_g1;
  logic valid_g2;
  logic [ALLOC_IDX_W-1:0] alloc_g1;
  logic [ALLOC_IDX_W-1:0] alloc_g2;
  logic [TERM_W-1:0] terminal_g2;
  logic report_req_g2;
  logic [GRANT_WORDS_W-1:0] size_g2;
  logic [SUM_W-1:0] offered_g1;

  assign offered_g1 = SUM_W'(ask_grant_engine_proof.env_grant_size);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_g1 <= 1'b0;
      valid_g2 <= 1'b0;
      grant_dba_valid_g3 <= 1'b0;
    end else begin
      valid_g1 <= grant_dba_read_valid;
      valid_g2 <= valid_g1;
      grant_dba_valid_g3 <= valid_g2;
    end
  end

  always_ff @(posedge clk) begin
    alloc_g1 <= read_alloc;
    alloc_g2 <= alloc_g1;
    terminal_g2 <= dba_grant_terminal_g1;
    report_req_g2 <= dba_grant_report_req_g1;
    size_g2 <= GRANT_WORDS_W'((offered_g1 < dba_grant_guaranteed_g1) ? offered_g1 : dba_grant_guaranteed_g1);
    grant_dba_alloc_g3 <= alloc_g2;
    grant_dba_terminal_g3 <= terminal_g2;
    grant_dba_report_req_g3 <= report_req_g2;
    grant_dba_size_g3 <= size_g2;
  end

  // Complete in any cycle once every ID is read and no grant is in flight,
  // and from then on until the next start.
  logic drained;
  logic complete_q;

  assign drained = (&read_q) && !valid_g1 && !valid_g2 && !grant_dba_valid_g3;
  assign grant_dba_complete = drained && (complete_q || ask_grant_engine_proof.env_grant_complete);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      complete_q <= 1'b0;
    end else if (dba_grant_start) begin
      complete_q <= 1'b0;
    end else if (grant_dba_complete) begin
      complete_q <= 1'b1;
    end
  end

  // No budgets are written back.
  assign dba_map_budget_valid = 1'b0;
  assign dba_map_budget = '0;

  logic inputs_unused;
  assign inputs_unused = ^{dba_grant_rotate, dba_grant_port, dba_grant_fits, dba_grant_level, dba_grant_assured,
                           dba_grant_left, dba_grant_overhead, dba_grant_open, dba_grant_bin_g1,
                           dba_grant_first_g1, dba_grant_poll_g1, dba_grant_budget_g1,
                           dba_grant_assured_budget_g1};

endmodule
