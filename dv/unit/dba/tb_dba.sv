// Test wrapper for ask_dba with the frame timer and flat ports for the harness.
module tb_dba
  import ask_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned ALLOCS_PER_PORT = 512
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic [    NUM_PORTS-1:0]                 regs_rate_low,
    input  logic [    NUM_PORTS-1:0][OVERHEAD_W-1:0] regs_guard,
    input  logic [    NUM_PORTS-1:0][OVERHEAD_W-1:0] regs_preamble,
    input  logic [    NUM_PORTS-1:0][OVERHEAD_W-1:0] regs_delimiter,
    input  logic [    NUM_PORTS-1:0][           2:0] regs_quiet_period_log,
    input  logic [    NUM_PORTS-1:0][           6:0] regs_quiet_phase,
    input  logic [    NUM_PORTS-1:0][WORD_POS_W-1:0] regs_quiet_length,
    input  logic                                     answer_valid,
    input  logic                                     answer_active,
    input  logic [       TERM_W-1:0]                 answer_terminal,
    input  logic                                     answer_report_req,
    input  logic [              6:0]                 answer_frames_left,
    input  logic [GRANT_WORDS_W-1:0]                 answer_poll,
    input  logic [     BUDGET_W-1:0]                 answer_budget,
    input  logic [     BUDGET_W-1:0]                 answer_assured_budget,
    input  logic [     BUDGET_W+1:0]                 answer_guaranteed,
    input  logic [GRANT_WORDS_W-1:0]                 answer_non_assured,
    input  logic [GRANT_WORDS_W-1:0]                 answer_best_effort,
    input  logic [     WEIGHT_W-1:0]                 answer_weight,
    input  logic [GRANT_WORDS_W-1:0]                 answer_maximum,
    output logic [FRAME_CYCLE_W-1:0]                 frame_cycle,
    output logic [   FRAME_NO_W-1:0]                 frame_number,
    output logic                                     sweep_valid,
    output logic [      ALLOC_W-1:0]                 sweep_alloc,
    output logic [       PORT_W-1:0]                 sweep_port,
    output logic [   FRAME_NO_W-1:0]                 map_frame,
    output logic                                     budget_valid,
    output logic [      ALLOC_W-1:0]                 budget_alloc,
    output logic [       PORT_W-1:0]                 budget_port,
    output logic [     BUDGET_W-1:0]                 budget_remaining,
    output logic [     BUDGET_W-1:0]                 budget_assured_remaining,
    output logic                                     budget_poll_missed,
    output logic                                     write_valid,
    output logic [       PORT_W-1:0]                 write_port,
    output logic                                     write_fallback,
    output logic [   MAP_SLOT_W-1:0]                 write_slot,
    output logic                                     write_burst_first,
    output logic [       TERM_W-1:0]                 write_terminal,
    output logic [      ALLOC_W-1:0]                 write_alloc,
    output logic [   WORD_POS_W-1:0]                 write_start,
    output logic [GRANT_WORDS_W-1:0]                 write_size,
    output logic                                     write_report_req,
    output logic                                     done_valid,
    output logic [       PORT_W-1:0]                 done_port,
    output logic                                     done_fallback,
    output logic [     MAP_SLOT_W:0]                 done_count,
    output logic                                     done_rate_low,
    output logic [   WORD_POS_W-1:0]                 done_quiet_length,
    output logic [   OVERHEAD_W+1:0]                 done_overhead,
    output logic [   OVERHEAD_W-1:0]                 done_delimiter_words,
    output logic [    NUM_PORTS-1:0]                 clipped,
    output logic [FRAME_CYCLE_W-1:0]                 pass_cycles
);

  // TIMER
  logic [NOW_W-1:0] timer_now;
  logic timer_frame_start;

  ask_tl_timer u_timer (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .timer_all_now         (timer_now),
      .timer_all_frame_start (timer_frame_start),
      .timer_all_frame_cycle (frame_cycle),
      .timer_all_frame_number(frame_number)
  );

  // REGISTERS
  cfg_regs_t regs;

  always_comb begin
    regs = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      regs.port[p].enable = 1'b1;
      regs.port[p].rate_low = regs_rate_low[p];
      regs.port[p].max_length = LEN_W'(1522);
      regs.port[p].guard_words = regs_guard[p];
      regs.port[p].preamble_words = regs_preamble[p];
      regs.port[p].delimiter_words = regs_delimiter[p];
      regs.port[p].window_tolerance = 8'd4;
      regs.port[p].strobe_offset = 8'd1;
      regs.port[p].quiet_period_log = regs_quiet_period_log[p];
      regs.port[p].quiet_phase = regs_quiet_phase[p];
      regs.port[p].quiet_length = regs_quiet_length[p];
      regs.port[p].deadline = FRAME_CYCLE_W'(34000);
      regs.port[p].fault_limit = 8'd3;
      regs.port[p].report_lag = WORD_POS_W'(64);
    end
    regs.handover_cycle = FRAME_CYCLE_W'(36000);
    regs.uplink_25g = 1'b1;
    regs.reserve_cells = CELL_W'(768);
  end

  // MAPPER ANSWER
  request_t answer;

  always_comb begin
    answer = '0;
    answer.active = answer_active;
    answer.terminal = answer_terminal;
    answer.report_req = answer_report_req;
    answer.frames_left = answer_frames_left;
    answer.poll = answer_poll;
    answer.budget = answer_budget;
    answer.assured_budget = answer_assured_budget;
    answer.guaranteed = answer_guaranteed;
    answer.non_assured = answer_non_assured;
    answer.best_effort = answer_best_effort;
    answer.weight = answer_weight;
    answer.maximum = answer_maximum;
  end

  // UNIT
  sweep_req_t sweep;
  budget_write_t budget;
  map_write_t write;
  map_done_t done;

  ask_dba #(
      .NUM_PORTS      (NUM_PORTS),
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT)
  ) u_dba (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .csr_dba_pass_start    (timer_frame_start),
      .timer_dba_frame_cycle (frame_cycle),
      .timer_dba_frame_number(frame_number),
      .csr_dba_regs          (regs),
      .dba_map_sweep_valid   (sweep_valid),
      .dba_map_sweep         (sweep),
      .dba_map_frame         (map_frame),
      .map_dba_request_valid (answer_valid),
      .map_dba_request       (answer),
      .dba_map_budget_valid  (budget_valid),
      .dba_map_budget        (budget),
      .dba_tl_write_valid    (write_valid),
      .dba_tl_write          (write),
      .dba_tl_done_valid     (done_valid),
      .dba_tl_done           (done),
      .dba_csr_clipped       (clipped),
      .dba_csr_pass_cycles   (pass_cycles)
  );

  assign sweep_alloc = sweep.alloc;
  assign sweep_port = sweep.port;
  assign budget_alloc = budget.alloc;
  assign budget_port = budget.port;
  assign budget_remaining = budget.remaining;
  assign budget_assured_remaining = budget.assured_remaining;
  assign budget_poll_missed = budget.poll_missed;
  assign write_port = write.port;
  assign write_fallback = write.kind == MAP_FALLBACK;
  assign write_slot = write.slot;
  assign write_burst_first = write.rec.burst_first;
  assign write_terminal = write.rec.terminal;
  assign write_alloc = write.rec.alloc;
  assign write_start = write.rec.start;
  assign write_size = write.rec.size;
  assign write_report_req = write.rec.report_req;
  assign done_port = done.port;
  assign done_fallback = done.kind == MAP_FALLBACK;
  assign done_count = done.count;
  assign done_rate_low = done.rate_low;
  assign done_quiet_length = done.quiet_length;
  assign done_overhead = done.overhead;
  assign done_delimiter_words = done.delimiter_words;

  logic timer_unused;
  assign timer_unused = ^timer_now;

endmodule
