// Terminal rows of one port: fault counts, last outcomes and suppression.
module ask_tl_terminal
  import ask_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic     [               7:0] csr_tl_fault_limit,
    input  logic                          outcome_older_valid,
    input  logic     [        TERM_W-1:0] outcome_older_terminal,
    input  outcome_e                      outcome_older,
    input  logic                          outcome_newer_valid,
    input  logic     [        TERM_W-1:0] outcome_newer_terminal,
    input  outcome_e                      outcome_newer,
    output logic     [TERMS_PER_PORT-1:0] tl_map_suppressed,
    output logic                          tl_csr_delim_fault,
    input  cfg_req_t                      csr_tl_cfg_req,
    output cfg_rsp_t                      tl_csr_cfg_rsp
);

  localparam int unsigned PORT_FIELD_W = CFG_INDEX_W - TERM_W;
  localparam logic [PORT_FIELD_W-1:0] PORT_FIELD = PORT_FIELD_W'(PORT);

  terminal_row_t [TERMS_PER_PORT-1:0] row_q;

  // CONFIGURATION ACCESS
  // A write clears the row, and an outcome in the same cycle lands on the cleared row.
  logic                               cfg_hit;
  logic                               cfg_clear;
  logic          [        TERM_W-1:0] cfg_terminal;
  logic                               ack_q;
  logic          [    CFG_DATA_W-1:0] rdata_q;

  assign cfg_hit = csr_tl_cfg_req.valid && (csr_tl_cfg_req.table_id == TBL_TERMINAL) &&
      (csr_tl_cfg_req.index[CFG_INDEX_W-1:TERM_W] == PORT_FIELD) && !ack_q;
  assign cfg_clear = cfg_hit && csr_tl_cfg_req.write;
  assign cfg_terminal = csr_tl_cfg_req.index[TERM_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_q   <= 1'b0;
      rdata_q <= '0;
    end else begin
      ack_q <= cfg_hit;
      if (cfg_hit) begin
        rdata_q <= CFG_DATA_W'(row_q[cfg_terminal]);
      end
    end
  end

  assign tl_csr_cfg_rsp.init_done = 1'b1;
  assign tl_csr_cfg_rsp.ack = ack_q;
  assign tl_csr_cfg_rsp.error = 1'b0;
  assign tl_csr_cfg_rsp.rdata = rdata_q;

  // OUTCOME UPDATE
  function automatic terminal_row_t apply(input terminal_row_t row, input outcome_e outcome,
                                          input logic [7:0] limit);
    terminal_row_t next;
    next = row;
    next.last_outcome = outcome;
    if (outcome == OUTCOME_ON_TIME) begin
      next.fault_count = '0;
    end else begin
      if (row.fault_count != 8'hFF) begin
        next.fault_count = row.fault_count + 1'b1;
      end
      if ((limit != '0) && (next.fault_count >= limit)) begin
        next.suppressed = 1'b1;
      end
    end
    return next;
  endfunction

  terminal_row_t older_base;
  terminal_row_t older_row;
  terminal_row_t newer_base;
  terminal_row_t newer_row;
  logic          older_suppresses;
  logic          newer_suppresses;
  logic          delim_fault_q;

  // The older frame's outcome goes first when both name one terminal.
  always_comb begin
    older_base = row_q[outcome_older_terminal];
    if (cfg_clear && (cfg_terminal == outcome_older_terminal)) begin
      older_base = '0;
    end
    older_row  = apply(older_base, outcome_older, csr_tl_fault_limit);

    newer_base = row_q[outcome_newer_terminal];
    if (cfg_clear && (cfg_terminal == outcome_newer_terminal)) begin
      newer_base = '0;
    end
    if (outcome_older_valid && (outcome_older_terminal == outcome_newer_terminal)) begin
      newer_base = older_row;
    end
    newer_row = apply(newer_base, outcome_newer, csr_tl_fault_limit);
  end

  assign older_suppresses = outcome_older_valid && older_row.suppressed && !older_base.suppressed;
  assign newer_suppresses = outcome_newer_valid && newer_row.suppressed && !newer_base.suppressed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_q <= '0;
    end else begin
      for (int t = 0; t < TERMS_PER_PORT; t++) begin
        if (outcome_newer_valid && (outcome_newer_terminal == TERM_W'(t))) begin
          row_q[t] <= newer_row;
        end else if (outcome_older_valid && (outcome_older_terminal == TERM_W'(t))) begin
          row_q[t] <= older_row;
        end else if (cfg_clear && (cfg_terminal == TERM_W'(t))) begin
          row_q[t] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delim_fault_q <= 1'b0;
    end else begin
      delim_fault_q <= older_suppresses || newer_suppresses;
    end
  end

  assign tl_csr_delim_fault = delim_fault_q;

  always_comb begin
    for (int t = 0; t < TERMS_PER_PORT; t++) begin
      tl_map_suppressed[t] = row_q[t].suppressed;
    end
  end

  logic unused_cfg;
  assign unused_cfg = ^{csr_tl_cfg_req.data};

endmodule
