// Terminal rows of one port against a model of fault counting, suppression and row access.
module tb_tl_terminal
  import ask_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output logic failed
);

  localparam int unsigned PORT = 1;
  localparam int unsigned PHASES = 8;
  localparam int unsigned PHASE_CYCLES = 4000;
  localparam int unsigned ROW_BITS_USED = 11;
  localparam int unsigned NO_ACK_CYCLES = 3;

  // Row as the terminal table shows it: fault count, last outcome, suppressed.
  typedef struct packed {
    logic suppressed;
    logic [1:0] last;
    logic [7:0] count;
  } model_row_t;

  typedef struct packed {
    logic [7:0] limit;
    logic [6:0] terminal_mask;
    logic [7:0] fault_share;    // out of 256
    logic [7:0] older_share;
    logic [7:0] newer_share;
    logic [7:0] write_share;
    logic [7:0] read_share;
  } phase_t;

  function automatic phase_t phase_of(input int unsigned number);
    case (number)
      0: return '{8'd3, 7'd7, 8'd180, 8'd64, 8'd64, 8'd4, 8'd8};
      1: return '{8'd1, 7'd3, 8'd160, 8'd128, 8'd32, 8'd8, 8'd8};
      2: return '{8'd0, 7'd1, 8'd255, 8'd128, 8'd128, 8'd0, 8'd4};
      3: return '{8'd2, 7'd1, 8'd200, 8'd128, 8'd128, 8'd16, 8'd16};
      4: return '{8'd5, 7'd7, 8'd150, 8'd96, 8'd96, 8'd4, 8'd8};
      5: return '{8'd1, 7'd15, 8'd128, 8'd160, 8'd0, 8'd16, 8'd8};
      6: return '{8'd3, 7'd3, 8'd200, 8'd200, 8'd200, 8'd32, 8'd16};
      default: return '{8'd255, 7'd1, 8'd250, 8'd200, 8'd200, 8'd0, 8'd8};
    endcase
  endfunction

  function automatic model_row_t apply(input model_row_t row, input outcome_e outcome,
                                       input logic [7:0] limit);
    model_row_t next;
    next = row;
    next.last = outcome;
    if (outcome == OUTCOME_ON_TIME) begin
      next.count = '0;
    end else begin
      if (row.count != 8'hFF) begin
        next.count = row.count + 8'd1;
      end
      if ((limit != 0) && (next.count >= limit)) begin
        next.suppressed = 1'b1;
      end
    end
    return next;
  endfunction

  // DEVICE UNDER TEST
  logic [7:0] fault_limit;
  logic due_older_valid;
  logic [TERM_W-1:0] due_older_terminal;
  outcome_e due_older_outcome;
  logic due_newer_valid;
  logic [TERM_W-1:0] due_newer_terminal;
  outcome_e due_newer_outcome;
  logic older_valid;
  logic [TERM_W-1:0] older_terminal;
  outcome_e older_outcome;
  logic newer_valid;
  logic [TERM_W-1:0] newer_terminal;
  outcome_e newer_outcome;
  logic [TERMS_PER_PORT-1:0] suppressed;
  logic delim_fault;
  cfg_req_t cfg_req;
  cfg_rsp_t cfg_rsp;

  ask_tl_terminal #(
      .PORT(PORT)
  ) u_terminal (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .csr_tl_fault_limit    (fault_limit),
      .due_older_terminal    (due_older_terminal),
      .due_newer_terminal    (due_newer_terminal),
      .outcome_older_valid   (older_valid),
      .outcome_older_terminal(older_terminal),
      .outcome_older         (older_outcome),
      .outcome_newer_valid   (newer_valid),
      .outcome_newer_terminal(newer_terminal),
      .outcome_newer         (newer_outcome),
      .tl_map_suppressed     (suppressed),
      .tl_csr_delim_fault    (delim_fault),
      .csr_tl_cfg_req        (cfg_req),
      .tl_csr_cfg_rsp        (cfg_rsp)
  );

  // STIMULUS, MODEL AND CHECKS
  model_row_t [TERMS_PER_PORT-1:0] model_q;
  logic [TERMS_PER_PORT-1:0] expect_suppressed_q;
  logic expect_fault_q;
  logic expect_valid_q;
  logic [31:0] random_q;
  longint unsigned cycle_q;
  int unsigned checks;
  int unsigned failures;
  int unsigned faults_seen_q;
  int unsigned older_suppressions_q;

  typedef enum logic [1:0] {
    REQ_IDLE,
    REQ_OURS,
    REQ_OTHER
  } request_e;

  request_e request_q;
  logic request_new_q;  // first cycle of the request
  int unsigned request_age_q;
  logic [CFG_DATA_W-1:0] expect_rdata_q;

  task automatic check(input logic ok, input string what, input longint unsigned expected,
                       input longint unsigned seen);
    checks = checks + 1;
    if (!ok) begin
      failures = failures + 1;
      $display("FAIL cycle %0d: %0s expected %0h seen %0h", cycle_q, what, expected, seen);
    end
  endtask

  function automatic logic [31:0] step(input logic [31:0] value);
    logic [31:0] next;
    next = value ^ (value << 13);
    next = next ^ (next >> 17);
    next = next ^ (next << 5);
    return next;
  endfunction

  // Model of this cycle
  model_row_t [TERMS_PER_PORT-1:0] rows_next;
  model_row_t older_before;
  model_row_t newer_before;
  logic became_older;
  logic became_newer;
  logic ours_hit;
  logic [TERM_W-1:0] request_terminal;

  assign ours_hit = (request_q == REQ_OURS) && request_new_q;
  assign request_terminal = cfg_req.index[TERM_W-1:0];

  always_comb begin
    rows_next = model_q;
    if (ours_hit && cfg_req.write) begin
      rows_next[request_terminal] = '0;
    end

    older_before = rows_next[older_terminal];
    became_older = 1'b0;
    if (older_valid) begin
      rows_next[older_terminal] = apply(older_before, older_outcome, fault_limit);
      became_older = !older_before.suppressed && rows_next[older_terminal].suppressed;
    end

    newer_before = rows_next[newer_terminal];
    became_newer = 1'b0;
    if (newer_valid) begin
      rows_next[newer_terminal] = apply(newer_before, newer_outcome, fault_limit);
      became_newer = !newer_before.suppressed && rows_next[newer_terminal].suppressed;
    end
  end

  // Draws for the next cycle
  logic [31:0] draw_older;
  logic [31:0] draw_newer;
  logic [31:0] draw_request;
  int unsigned phase_number;
  phase_t phase;
  logic running;

  assign draw_older = step(random_q);
  assign draw_newer = step(draw_older);
  assign draw_request = step(draw_newer);
  assign phase_number = int'(cycle_q / PHASE_CYCLES);
  assign phase = phase_of(phase_number);
  assign running = phase_number < PHASES;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_q <= '0;
      expect_suppressed_q <= '0;
      expect_fault_q <= 1'b0;
      expect_valid_q <= 1'b0;
      random_q <= 32'h1234_5679;
      cycle_q <= 0;
      checks   = 0;
      failures = 0;
      faults_seen_q <= 0;
      older_suppressions_q <= 0;
      request_q <= REQ_IDLE;
      request_new_q <= 1'b0;
      request_age_q <= 0;
      expect_rdata_q <= '0;
      fault_limit <= '0;
      due_older_valid <= 1'b0;
      due_older_terminal <= '0;
      due_older_outcome <= OUTCOME_ON_TIME;
      due_newer_valid <= 1'b0;
      due_newer_terminal <= '0;
      due_newer_outcome <= OUTCOME_ON_TIME;
      older_valid <= 1'b0;
      older_terminal <= '0;
      older_outcome <= OUTCOME_ON_TIME;
      newer_valid <= 1'b0;
      newer_terminal <= '0;
      newer_outcome <= OUTCOME_ON_TIME;
      cfg_req <= '0;
      done <= 1'b0;
      failed <= 1'b0;
    end else begin
      cycle_q <= cycle_q + 1;

      // Outputs of the previous cycle
      if (expect_valid_q) begin
        check(suppressed == expect_suppressed_q, "suppressed bits", 0, 0);
        for (int t = 0; t < TERMS_PER_PORT; t++) begin
          if (suppressed[t] != expect_suppressed_q[t]) begin
            $display("  terminal %0d suppressed expected %0d", t, expect_suppressed_q[t]);
          end
        end
        check(delim_fault == expect_fault_q, "delim_fault pulse", expect_fault_q, delim_fault);
        if (delim_fault) begin
          faults_seen_q <= faults_seen_q + 1;
        end
      end

      // Row access
      case (request_q)
        REQ_OURS: begin
          if (request_new_q) begin
            expect_rdata_q <= CFG_DATA_W'(model_q[request_terminal]);
            check(!cfg_rsp.ack, "ack in the request cycle", 0, cfg_rsp.ack);
          end else begin
            check(cfg_rsp.ack, "ack one cycle after the request", 1, cfg_rsp.ack);
            if (!cfg_req.write) begin
              check(cfg_rsp.rdata == expect_rdata_q, "row read", expect_rdata_q, cfg_rsp.rdata);
            end
            cfg_req.valid <= 1'b0;
            request_q <= REQ_IDLE;
          end
        end
        REQ_OTHER: begin
          check(!cfg_rsp.ack, "ack for another port's row", 0, cfg_rsp.ack);
          if (request_age_q == NO_ACK_CYCLES) begin
            cfg_req.valid <= 1'b0;
            request_q <= REQ_IDLE;
          end
        end
        default: begin
        end
      endcase
      request_new_q <= 1'b0;
      request_age_q <= request_age_q + 1;

      // Outcomes of this cycle, the older one first
      model_q <= rows_next;
      for (int t = 0; t < TERMS_PER_PORT; t++) begin
        expect_suppressed_q[t] <= rows_next[t].suppressed;
      end
      expect_fault_q <= became_older || became_newer;
      expect_valid_q <= 1'b1;
      if (became_older) begin
        older_suppressions_q <= older_suppressions_q + 1;
      end

      // Next cycle's stimulus
      // The unit takes each outcome's terminal a cycle ahead, so outcomes are
      // drawn a cycle before they are applied.
      fault_limit <= phase.limit;
      due_older_valid <= (draw_older[7:0] < phase.older_share) && running;
      due_older_terminal <= TERM_W'(draw_older[14:8]) & TERM_W'(phase.terminal_mask);
      due_older_outcome <= (draw_older[23:16] < phase.fault_share) ?
          (draw_older[24] ? OUTCOME_MISSING : OUTCOME_OUT_OF_WINDOW) : OUTCOME_ON_TIME;
      due_newer_valid <= (draw_newer[7:0] < phase.newer_share) && running;
      due_newer_terminal <= TERM_W'(draw_newer[14:8]) & TERM_W'(phase.terminal_mask);
      due_newer_outcome <= (draw_newer[23:16] < phase.fault_share) ?
          (draw_newer[24] ? OUTCOME_MISSING : OUTCOME_OUT_OF_WINDOW) : OUTCOME_ON_TIME;
      older_valid <= due_older_valid;
      older_terminal <= due_older_terminal;
      older_outcome <= due_older_outcome;
      newer_valid <= due_newer_valid;
      newer_terminal <= due_newer_terminal;
      newer_outcome <= due_newer_outcome;
      if ((request_q == REQ_IDLE) && !cfg_req.valid && running) begin
        if (draw_request[7:0] < phase.write_share) begin
          cfg_req <= '{
              valid: 1'b1,
              write: 1'b1,
              table_id: TBL_TERMINAL,
              index: {9'(PORT), TERM_W'(draw_request[14:8]) & TERM_W'(phase.terminal_mask)},
              data: {4{draw_request}}
          };
          request_q <= REQ_OURS;
          request_new_q <= 1'b1;
        end else if (draw_request[15:8] < phase.read_share) begin
          cfg_req <= '{
              valid: 1'b1,
              write: 1'b0,
              table_id: TBL_TERMINAL,
              index: {9'(PORT), TERM_W'(draw_request[22:16]) & TERM_W'(phase.terminal_mask)},
              data: '0
          };
          request_q <= REQ_OURS;
          request_new_q <= 1'b1;
        end else if (draw_request[31:26] == '0) begin
          cfg_req <= '{
              valid: 1'b1,
              write: draw_request[25],
              table_id: TBL_TERMINAL,
              index: {9'(PORT + 1 + 32'(draw_request[24])), TERM_W'(draw_request[22:16])},
              data: '0
          };
          request_q <= REQ_OTHER;
          request_age_q <= 0;
        end
      end
      random_q <= draw_request;

      if (!running && !done) begin
        check(older_suppressions_q != 0, "suppressions by the older outcome", 1, 0);
        $display(
            "unit-tl-terminal-rows: %0d checks, %0d failures, %0d delim_fault pulses, %0d by the older outcome",
            checks, failures, faults_seen_q, older_suppressions_q);
        failed <= (failures != 0) || (checks == 0);
        done   <= 1'b1;
      end
    end
  end

endmodule
