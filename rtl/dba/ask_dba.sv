// Allocation engine: one time-shared pass per frame for every port.
module ask_dba
  import ask_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned ALLOCS_PER_PORT = 512,
    parameter int unsigned NUM_TERMS = TERMS_PER_PORT,  // terminals per port
    parameter int unsigned MAX_FRAMES_LEFT = 64,
    parameter int unsigned FRAME_WORDS_FULL = 38880,  // at 9.95328 Gb/s
    parameter int unsigned FRAME_WORDS_LOW = 9720  // at 2.48832 Gb/s
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              csr_dba_pass_start,
    input  logic          [FRAME_CYCLE_W-1:0] timer_dba_frame_cycle,
    input  logic          [   FRAME_NO_W-1:0] timer_dba_frame_number,
    input  cfg_regs_t                         csr_dba_regs,
    output logic                              dba_map_sweep_valid,
    output sweep_req_t                        dba_map_sweep,
    output logic          [   FRAME_NO_W-1:0] dba_map_frame,
    input  logic                              map_dba_request_valid,
    input  request_t                          map_dba_request,
    output logic                              dba_map_budget_valid,
    output budget_write_t                     dba_map_budget,
    output logic                              dba_tl_write_valid,
    output map_write_t                        dba_tl_write,
    output logic                              dba_tl_done_valid,
    output map_done_t                         dba_tl_done,
    output logic          [    NUM_PORTS-1:0] dba_csr_clipped,
    output logic          [FRAME_CYCLE_W-1:0] dba_csr_pass_cycles
);

  localparam int unsigned ALLOC_IDX_W = $clog2(ALLOCS_PER_PORT);
  localparam int unsigned ALLOC_COUNT_W = ALLOC_IDX_W + 1;
  localparam int unsigned FL_IDX_W = 6;  // frames left 1 to 64, stored less one
  localparam int unsigned SUM_W = 17;  // saturating, above any room
  localparam int unsigned TALLY_W = 17;
  localparam int unsigned ROOM_W = 19;
  localparam int unsigned OH_W = OVERHEAD_W + 2;
  localparam int unsigned RECORDS_W = MAP_SLOT_W + 1;
  localparam logic [WORD_POS_W-1:0] FULL_WORDS = WORD_POS_W'(FRAME_WORDS_FULL);
  localparam logic [WORD_POS_W-1:0] LOW_WORDS = WORD_POS_W'(FRAME_WORDS_LOW);
  localparam logic [PORT_W-1:0] LAST_PORT = PORT_W'(NUM_PORTS - 1);

  typedef enum logic [3:0] {
    PH_IDLE,
    PH_SETUP,
    PH_REQUEST,
    PH_CUT,
    PH_GRANT,
    PH_SHARE,
    PH_SCAN,
    PH_RECORD,
    PH_DONE
  } phase_e;

  typedef struct packed {
    logic rate_low;
    logic [OH_W-1:0] overhead;
    logic [OVERHEAD_W-1:0] delimiter_words;
    logic [WORD_POS_W-1:0] quiet_words;
    logic [WORD_POS_W-1:0] frame_words;
  } port_plan_t;

  typedef struct packed {
    logic [TERM_W-1:0] terminal;
    logic report_req;
    logic [FL_IDX_W-1:0] bin;  // frames left less one
    logic [SUM_W-1:0] guaranteed;
    logic [SUM_W-1:0] first;  // poll and fixed words of the guaranteed request
  } request_row_t;

  typedef struct packed {
    logic [GRANT_WORDS_W-1:0] non_assured;
    logic [GRANT_WORDS_W-1:0] best_effort;
    logic [WEIGHT_W-1:0] weight;
    logic [GRANT_WORDS_W-1:0] maximum;
  } class_row_t;

  typedef struct packed {
    logic [GRANT_WORDS_W-1:0] poll;
    logic [BUDGET_W-1:0] budget;
    logic [BUDGET_W-1:0] assured_budget;
  } budget_row_t;

  // PASS SEQUENCER
  phase_e phase_q;
  phase_e phase_d;
  map_kind_e kind_q;
  logic [PORT_W-1:0] port_q;
  logic [FRAME_NO_W-1:0] map_frame_q;
  port_plan_t [NUM_PORTS-1:0] plan_q;
  logic request_complete;
  logic grant_complete;
  logic cut_busy;
  logic place_busy;
  logic share_busy;
  logic port_last;
  logic enter_request;
  logic enter_cut;
  logic enter_grant;
  logic enter_share;
  logic enter_scan;
  logic enter_record;
  logic pass_idle;
  logic pass_request;
  logic pass_grant;

  assign pass_idle = phase_q == PH_IDLE;
  assign pass_request = phase_q == PH_REQUEST;
  assign pass_grant = phase_q == PH_GRANT;
  assign port_last = port_q == LAST_PORT;

  always_comb begin
    phase_d = phase_q;
    unique case (phase_q)
      PH_IDLE: begin
        if (csr_dba_pass_start) begin
          phase_d = PH_SETUP;
        end
      end
      PH_SETUP: begin
        phase_d = (kind_q == MAP_FALLBACK) ? PH_REQUEST : PH_SHARE;
      end
      PH_REQUEST: begin
        if (request_complete) begin
          phase_d = PH_CUT;
        end
      end
      PH_CUT: begin
        if (!cut_busy) begin
          phase_d = PH_GRANT;
        end
      end
      PH_GRANT: begin
        if (grant_complete) begin
          phase_d = PH_SCAN;
        end
      end
      PH_SHARE: begin
        if (!share_busy && !place_busy) begin
          phase_d = PH_SCAN;
        end
      end
      PH_SCAN: begin
        if (!place_busy) begin
          phase_d = PH_RECORD;
        end
      end
      PH_RECORD: begin
        if (!place_busy) begin
          phase_d = PH_DONE;
        end
      end
      PH_DONE: begin
        phase_d = (port_last && (kind_q == MAP_FULL)) ? PH_IDLE : PH_SETUP;
      end
      default: begin
        phase_d = PH_IDLE;
      end
    endcase
  end

  // Engines start on the edge that enters their phase
  assign enter_request = (phase_q == PH_SETUP) && (phase_d == PH_REQUEST);
  assign enter_cut = (phase_q == PH_REQUEST) && (phase_d == PH_CUT);
  assign enter_grant = (phase_q == PH_CUT) && (phase_d == PH_GRANT);
  assign enter_share = (phase_q == PH_SETUP) && (phase_d == PH_SHARE);
  assign enter_scan = (phase_q != PH_SCAN) && (phase_d == PH_SCAN);
  assign enter_record = (phase_q == PH_SCAN) && (phase_d == PH_RECORD);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PH_IDLE;
      kind_q  <= MAP_FALLBACK;
      port_q  <= '0;
    end else begin
      phase_q <= phase_d;
      if (pass_idle) begin
        kind_q <= MAP_FALLBACK;
        port_q <= '0;
      end else if (phase_q == PH_DONE) begin
        if (port_last) begin
          kind_q <= MAP_FULL;
          port_q <= '0;
        end else begin
          port_q <= port_q + 1'b1;
        end
      end
    end
  end

  // Registers and map frame are taken when the pass starts
  logic [FRAME_NO_W-1:0] map_frame_d;
  port_plan_t [NUM_PORTS-1:0] plan_d;

  assign map_frame_d = timer_dba_frame_number + FRAME_NO_W'(2);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_plan
    logic [6:0] quiet_offset;
    logic [6:0] quiet_mask;
    logic quiet_due;
    logic [OH_W-1:0] overhead;

    assign quiet_offset = map_frame_d[6:0] - csr_dba_regs.port[p].quiet_phase;
    assign quiet_mask = ~(7'h7f << csr_dba_regs.port[p].quiet_period_log);
    assign quiet_due = (csr_dba_regs.port[p].quiet_length != '0) && ((quiet_offset & quiet_mask) == '0);
    assign overhead = OH_W'(csr_dba_regs.port[p].guard_words) + OH_W'(csr_dba_regs.port[p].preamble_words) +
        OH_W'(csr_dba_regs.port[p].delimiter_words);
    assign plan_d[p] = '{
            rate_low: csr_dba_regs.port[p].rate_low,
            overhead: overhead,
            delimiter_words: csr_dba_regs.port[p].delimiter_words,
            quiet_words: quiet_due ? csr_dba_regs.port[p].quiet_length : '0,
            frame_words: csr_dba_regs.port[p].rate_low ? LOW_WORDS : FULL_WORDS
        };
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_frame_q <= '0;
      plan_q <= '0;
    end else if (pass_idle && csr_dba_pass_start) begin
      map_frame_q <= map_frame_d;
      plan_q <= plan_d;
    end
  end

  assign dba_map_frame = map_frame_q;

  // SERVING ORDER
  // Sweeps that serve IDs in turn start from the map frame's low bits
  // reversed, and reverse the sum again for each read.
  logic [ALLOC_IDX_W-1:0] rotate_start;

  for (genvar b = 0; b < ALLOC_IDX_W; b++) begin : g_rotate
    assign rotate_start[b] = map_frame_q[ALLOC_IDX_W-1-b];
  end

  // PORT IN HAND
  // The plan of the port in hand is registered. It is stale during the setup
  // cycle, which reads none of it, and valid from the first step on.
  port_plan_t port_plan;
  port_plan_t port_select;

  always_comb begin
    port_select = plan_q[0];
    for (int p = 1; p < NUM_PORTS; p++) begin
      if (port_q == PORT_W'(p)) begin
        port_select = plan_q[p];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_plan <= '0;
    end else begin
      port_plan <= port_select;
    end
  end

  // REQUEST SWEEP
  logic [ALLOC_COUNT_W-1:0] sweep_count_q;
  logic sweep_issue;

  assign sweep_issue = pass_request && !sweep_count_q[ALLOC_IDX_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_count_q <= '0;
      dba_map_sweep_valid <= 1'b0;
    end else begin
      if (enter_request) begin
        sweep_count_q <= '0;
      end else if (sweep_issue) begin
        sweep_count_q <= sweep_count_q + 1'b1;
      end
      dba_map_sweep_valid <= sweep_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (sweep_issue) begin
      dba_map_sweep <= '{alloc: ALLOC_W'(sweep_count_q[ALLOC_IDX_W-1:0]), port: port_q};
    end
  end

  // Answers come back in sweep order
  logic [ALLOC_COUNT_W-1:0] answer_count_q;
  logic answer_valid_s1;
  logic answer_valid_s2;
  request_t answer_s1;
  logic [ALLOC_IDX_W-1:0] answer_alloc_s1;
  logic [ALLOC_IDX_W-1:0] answer_alloc_s2;
  logic [BUDGET_W+1:0] answer_guaranteed_s1;
  logic [BUDGET_W+1:0] answer_first_s1;
  logic [BUDGET_W+1:0] answer_first_sum_s1;
  request_row_t answer_row_s2;
  class_row_t answer_class_s2;
  budget_row_t answer_budget_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_count_q  <= '0;
      answer_valid_s1 <= 1'b0;
      answer_valid_s2 <= 1'b0;
    end else begin
      if (enter_request) begin
        answer_count_q <= '0;
      end else if (map_dba_request_valid) begin
        answer_count_q <= answer_count_q + 1'b1;
      end
      answer_valid_s1 <= map_dba_request_valid;
      answer_valid_s2 <= answer_valid_s1;
    end
  end

  assign answer_guaranteed_s1 = answer_s1.active ? answer_s1.guaranteed : '0;
  assign answer_first_sum_s1 = (BUDGET_W + 2)'(answer_s1.poll) + (BUDGET_W + 2)'(answer_s1.budget);
  assign answer_first_s1 = (answer_first_sum_s1 < answer_guaranteed_s1) ? answer_first_sum_s1 :
      answer_guaranteed_s1;

  // An inactive ID asks for nothing in any class.
  always_ff @(posedge clk) begin
    if (map_dba_request_valid) begin
      answer_s1 <= map_dba_request;
      answer_alloc_s1 <= answer_count_q[ALLOC_IDX_W-1:0];
    end
    if (answer_valid_s1) begin
      answer_alloc_s2 <= answer_alloc_s1;
      answer_row_s2 <= '{
          terminal: answer_s1.terminal,
          report_req: answer_s1.report_req,
          bin: FL_IDX_W'(answer_s1.frames_left - 1'b1),
          guaranteed:
          (
          answer_guaranteed_s1 > (BUDGET_W + 2)'({SUM_W{1'b1}})
          ) ?
          '1
          :
          SUM_W
          '(
          answer_guaranteed_s1
          ),
          first: (answer_first_s1 > (BUDGET_W + 2)'({SUM_W{1'b1}})) ? '1 : SUM_W'(answer_first_s1)
      };
      answer_class_s2 <= '{
          non_assured: answer_s1.active ? answer_s1.non_assured : '0,
          best_effort: answer_s1.active ? answer_s1.best_effort : '0,
          weight: answer_s1.weight,
          maximum: answer_s1.maximum
      };
      answer_budget_s2 <= '{
          poll: answer_s1.poll,
          budget: answer_s1.budget,
          assured_budget: answer_s1.assured_budget
      };
    end
  end

  assign request_complete = sweep_count_q[ALLOC_IDX_W] &&
      (answer_count_q == ALLOC_COUNT_W'(ALLOCS_PER_PORT)) && !answer_valid_s1 && !answer_valid_s2 &&
      !place_busy;

  // Frames left reach 64, which the bin keeps as 63
  logic request_unused;
  assign request_unused = answer_s1.frames_left[6];

  // REQUEST STORE
  // Requests and class fields hold every port for the full half of the pass.
  // Budgets are used only by the guaranteed sweep, so they hold the port in
  // hand.
  localparam int unsigned ROWS = NUM_PORTS * ALLOCS_PER_PORT;
  localparam int unsigned ROW_ADDR_W = $clog2(ROWS);

  logic request_ram_en;
  logic [ROW_ADDR_W-1:0] request_ram_addr;
  logic [ALLOC_IDX_W-1:0] request_ram_alloc;
  request_row_t request_ram_rdata;
  class_row_t class_ram_rdata;
  budget_row_t budget_ram_rdata;
  logic [ALLOC_IDX_W-1:0] grant_alloc_g0;
  logic grant_issue;
  logic share_read_valid;
  logic [ALLOC_IDX_W-1:0] share_read_alloc;

  assign request_ram_en = answer_valid_s2 || grant_issue || share_read_valid;
  assign request_ram_alloc = answer_valid_s2 ? answer_alloc_s2 :
      (grant_issue ? grant_alloc_g0 : share_read_alloc);
  assign request_ram_addr = ROW_ADDR_W'({port_q, request_ram_alloc});

  ask_ram_1p #(
      .WIDTH($bits(request_row_t)),
      .DEPTH(ROWS)
  ) u_request_ram (
      .clk  (clk),
      .en   (request_ram_en),
      .we   (answer_valid_s2),
      .addr (request_ram_addr),
      .wdata(answer_row_s2),
      .rdata(request_ram_rdata)
  );

  ask_ram_1p #(
      .WIDTH($bits(class_row_t)),
      .DEPTH(ROWS)
  ) u_class_ram (
      .clk  (clk),
      .en   (request_ram_en),
      .we   (answer_valid_s2),
      .addr (request_ram_addr),
      .wdata(answer_class_s2),
      .rdata(class_ram_rdata)
  );

  ask_ram_1p #(
      .WIDTH($bits(budget_row_t)),
      .DEPTH(ALLOCS_PER_PORT)
  ) u_budget_ram (
      .clk  (clk),
      .en   (answer_valid_s2 || grant_issue),
      .we   (answer_valid_s2),
      .addr (request_ram_alloc),
      .wdata(answer_budget_s2),
      .rdata(budget_ram_rdata)
  );

  // GUARANTEED CHECK
  logic cut_fits;
  logic cut_assured;
  logic [FL_IDX_W-1:0] cut_level;
  logic [SUM_W-1:0] cut_left;
  logic signed [ROOM_W-1:0] cut_room;
  logic [NUM_TERMS-1:0] cut_open;

  ask_dba_cut #(
      .NUM_TERMS      (NUM_TERMS),
      .MAX_FRAMES_LEFT(MAX_FRAMES_LEFT)
  ) u_cut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .dba_cut_clear          (enter_request),
      .dba_cut_add_valid_s2   (answer_valid_s2),
      .dba_cut_add_terminal_s2(answer_row_s2.terminal),
      .dba_cut_add_bin_s2     (answer_row_s2.bin),
      .dba_cut_add_words_s2   (answer_row_s2.guaranteed),
      .dba_cut_add_first_s2   (answer_row_s2.first),
      .dba_cut_overhead       (port_plan.overhead),
      .dba_cut_start          (enter_cut),
      .dba_cut_frame_words    (port_plan.frame_words),
      .dba_cut_quiet_words    (port_plan.quiet_words),
      .cut_dba_busy           (cut_busy),
      .cut_dba_fits           (cut_fits),
      .cut_dba_level          (cut_level),
      .cut_dba_assured        (cut_assured),
      .cut_dba_left           (cut_left),
      .cut_dba_room           (cut_room),
      .cut_dba_open           (cut_open)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dba_csr_clipped <= '0;
    end else begin
      dba_csr_clipped <= '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if ((phase_q == PH_CUT) && !cut_busy && !cut_fits && (port_q == PORT_W'(p))) begin
          dba_csr_clipped[p] <= 1'b1;
        end
      end
    end
  end

  // GUARANTEED SWEEP
  logic grant_done;
  logic grant_valid_g3;
  logic [ALLOC_IDX_W-1:0] grant_alloc_g3;
  logic [TERM_W-1:0] grant_terminal_g3;
  logic grant_report_req_g3;
  logic [GRANT_WORDS_W-1:0] grant_size_g3;

  ask_dba_grant #(
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT),
      .NUM_TERMS      (NUM_TERMS)
  ) u_grant (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .dba_grant_start            (enter_grant),
      .dba_grant_active           (pass_grant),
      .dba_grant_rotate           (rotate_start),
      .dba_grant_port             (port_q),
      .dba_grant_fits             (cut_fits),
      .dba_grant_level            (cut_level),
      .dba_grant_assured          (cut_assured),
      .dba_grant_left             (cut_left),
      .dba_grant_overhead         (port_plan.overhead),
      .dba_grant_open             (cut_open),
      .grant_dba_read_valid       (grant_issue),
      .grant_dba_read_alloc       (grant_alloc_g0),
      .dba_grant_terminal_g1      (request_ram_rdata.terminal),
      .dba_grant_report_req_g1    (request_ram_rdata.report_req),
      .dba_grant_bin_g1           (request_ram_rdata.bin),
      .dba_grant_guaranteed_g1    (request_ram_rdata.guaranteed),
      .dba_grant_first_g1         (request_ram_rdata.first),
      .dba_grant_poll_g1          (budget_ram_rdata.poll),
      .dba_grant_budget_g1        (budget_ram_rdata.budget),
      .dba_grant_assured_budget_g1(budget_ram_rdata.assured_budget),
      .grant_dba_complete         (grant_done),
      .grant_dba_valid_g3         (grant_valid_g3),
      .grant_dba_alloc_g3         (grant_alloc_g3),
      .grant_dba_terminal_g3      (grant_terminal_g3),
      .grant_dba_report_req_g3    (grant_report_req_g3),
      .grant_dba_size_g3          (grant_size_g3),
      .dba_map_budget_valid       (dba_map_budget_valid),
      .dba_map_budget             (dba_map_budget)
  );

  assign grant_complete = grant_done && !place_busy;

  // CLASS TALLIES
  // Sums and weights come from the request sweep, and the terminals of each
  // class from the guaranteed sweep, whose class flags follow the grant.
  logic grant_read_g1;
  logic grant_read_g2;
  logic grant_non_assured_g2;
  logic grant_best_effort_g2;
  logic grant_non_assured_g3;
  logic grant_best_effort_g3;
  logic guaranteed_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_read_g1 <= 1'b0;
      grant_read_g2 <= 1'b0;
    end else begin
      grant_read_g1 <= grant_issue;
      grant_read_g2 <= grant_read_g1;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_read_g1) begin
      grant_non_assured_g2 <= class_ram_rdata.non_assured != '0;
      grant_best_effort_g2 <= class_ram_rdata.best_effort != '0;
    end
    if (grant_read_g2) begin
      grant_non_assured_g3 <= grant_non_assured_g2;
      grant_best_effort_g3 <= grant_best_effort_g2;
    end
  end

  assign guaranteed_done = enter_scan && (kind_q == MAP_FALLBACK);

  logic [TALLY_W-1:0] tally_reserve_na;
  logic [TALLY_W-1:0] tally_reserve_be;
  logic [TALLY_W-1:0] tally_sum_na;
  logic [TALLY_W-1:0] tally_sum_be;
  logic [TALLY_W-1:0] tally_weight_na;
  logic [TALLY_W-1:0] tally_weight_be;

  ask_dba_tally #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_TERMS(NUM_TERMS)
  ) u_tally (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .dba_tally_clear              (enter_request),
      .dba_tally_open_valid_g3      (grant_valid_g3),
      .dba_tally_open_terminal_g3   (grant_terminal_g3),
      .dba_tally_open_granted_g3    (grant_size_g3 != '0),
      .dba_tally_open_non_assured_g3(grant_non_assured_g3),
      .dba_tally_open_best_effort_g3(grant_best_effort_g3),
      .dba_tally_add_valid_s2       (answer_valid_s2),
      .dba_tally_add_non_assured_s2 (answer_class_s2.non_assured),
      .dba_tally_add_best_effort_s2 (answer_class_s2.best_effort),
      .dba_tally_add_weight_s2      (answer_class_s2.weight),
      .dba_tally_overhead           (port_plan.overhead),
      .dba_tally_store              (guaranteed_done),
      .dba_tally_store_port         (port_q),
      .dba_tally_read_port          (port_q),
      .tally_dba_reserve_na         (tally_reserve_na),
      .tally_dba_reserve_be         (tally_reserve_be),
      .tally_dba_sum_na             (tally_sum_na),
      .tally_dba_sum_be             (tally_sum_be),
      .tally_dba_weight_na          (tally_weight_na),
      .tally_dba_weight_be          (tally_weight_be)
  );

  // CLASS AND FILL STEPS
  logic share_grant_valid;
  logic [ALLOC_IDX_W-1:0] share_grant_alloc;
  logic [TERM_W-1:0] share_grant_terminal;
  logic share_grant_report_req;
  logic [GRANT_WORDS_W-1:0] share_grant_size;
  logic share_grant_extend;
  logic [GRANT_WORDS_W-1:0] share_grant_extra;

  ask_dba_share #(
      .NUM_PORTS      (NUM_PORTS),
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT),
      .NUM_TERMS      (NUM_TERMS)
  ) u_share (
      .clk                             (clk),
      .rst_n                           (rst_n),
      .dba_share_port                  (port_q),
      .dba_share_rotate                (rotate_start),
      .dba_share_overhead              (port_plan.overhead),
      .dba_share_frame_words           (port_plan.frame_words),
      .dba_share_quiet_words           (port_plan.quiet_words),
      .dba_share_clear                 (enter_request),
      .dba_share_room                  (cut_room),
      .dba_share_clipped               (!cut_fits),
      .dba_share_guaranteed_valid_g3   (grant_valid_g3),
      .dba_share_guaranteed_alloc_g3   (grant_alloc_g3),
      .dba_share_guaranteed_terminal_g3(grant_terminal_g3),
      .dba_share_guaranteed_words_g3   (grant_size_g3),
      .dba_share_guaranteed_done       (guaranteed_done),
      .dba_share_reserve_na            (tally_reserve_na),
      .dba_share_reserve_be            (tally_reserve_be),
      .dba_share_sum_na                (tally_sum_na),
      .dba_share_sum_be                (tally_sum_be),
      .dba_share_weight_na             (tally_weight_na),
      .dba_share_weight_be             (tally_weight_be),
      .dba_share_start                 (enter_share),
      .dba_share_place_idle            (!place_busy),
      .share_dba_busy                  (share_busy),
      .share_dba_read_valid            (share_read_valid),
      .share_dba_read_alloc            (share_read_alloc),
      .dba_share_terminal_p1           (request_ram_rdata.terminal),
      .dba_share_report_req_p1         (request_ram_rdata.report_req),
      .dba_share_guaranteed_p1         (request_ram_rdata.guaranteed),
      .dba_share_non_assured_p1        (class_ram_rdata.non_assured),
      .dba_share_best_effort_p1        (class_ram_rdata.best_effort),
      .dba_share_weight_p1             (class_ram_rdata.weight),
      .dba_share_maximum_p1            (class_ram_rdata.maximum),
      .share_dba_grant_valid           (share_grant_valid),
      .share_dba_grant_alloc           (share_grant_alloc),
      .share_dba_grant_terminal        (share_grant_terminal),
      .share_dba_grant_report_req      (share_grant_report_req),
      .share_dba_grant_size            (share_grant_size),
      .share_dba_grant_extend          (share_grant_extend),
      .share_dba_grant_extra           (share_grant_extra)
  );

  // PLACEMENT AND RECORDS
  // The guaranteed sweep feeds the fallback map and the fill sweep the full map.
  logic [RECORDS_W-1:0] place_records;
  logic place_grant_valid;

  assign place_grant_valid = grant_valid_g3 || share_grant_valid;

  ask_dba_place #(
      .NUM_PORTS      (NUM_PORTS),
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT),
      .NUM_TERMS      (NUM_TERMS)
  ) u_place (
      .clk(clk),
      .rst_n(rst_n),
      .dba_place_port(port_q),
      .dba_place_kind(kind_q),
      .dba_place_overhead(port_plan.overhead),
      .dba_place_quiet_words(port_plan.quiet_words),
      .dba_place_clear_start(enter_request || enter_share),
      .dba_place_grant_valid_g3(place_grant_valid),
      .dba_place_grant_alloc_g3(grant_valid_g3 ? grant_alloc_g3 : share_grant_alloc),
      .dba_place_grant_terminal_g3(grant_valid_g3 ? grant_terminal_g3 : share_grant_terminal),
      .dba_place_grant_report_req_g3(grant_valid_g3 ? grant_report_req_g3 : share_grant_report_req),
      .dba_place_grant_size_g3(grant_valid_g3 ? grant_size_g3 : share_grant_size),
      .dba_place_grant_extend_g3(!grant_valid_g3 && share_grant_extend),
      .dba_place_grant_extra_g3(share_grant_extra),
      .dba_place_scan_start(enter_scan),
      .dba_place_record_start(enter_record),
      .place_dba_busy(place_busy),
      .place_dba_records(place_records),
      .dba_tl_write_valid(dba_tl_write_valid),
      .dba_tl_write(dba_tl_write)
  );

  // MAP DONE AND PASS TIME
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dba_tl_done_valid <= 1'b0;
    end else begin
      dba_tl_done_valid <= phase_q == PH_DONE;
    end
  end

  always_ff @(posedge clk) begin
    if (phase_q == PH_DONE) begin
      dba_tl_done <= '{
          port: port_q,
          kind: kind_q,
          count: place_records,
          rate_low: port_plan.rate_low,
          quiet_length: port_plan.quiet_words,
          overhead: port_plan.overhead,
          delimiter_words: port_plan.delimiter_words
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dba_csr_pass_cycles <= '0;
    end else if (dba_tl_done_valid && (dba_tl_done.kind == MAP_FULL) &&
                 (dba_tl_done.port == LAST_PORT)) begin
      dba_csr_pass_cycles <= timer_dba_frame_cycle;
    end
  end

  // Other register fields belong to the timeline and the ingress
  logic regs_unused;
  assign regs_unused = ^{csr_dba_regs};

endmodule
