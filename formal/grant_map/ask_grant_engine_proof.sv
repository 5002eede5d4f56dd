// Proof harness for the allocation engine's own logic at one port, with its step units as stand-ins.
module ask_grant_engine_proof
  import ask_pkg::*;
#(
    parameter int unsigned ALLOCS_PER_PORT = 2,
    parameter int unsigned NUM_TERMS = 2,
    parameter int unsigned MAX_FRAMES_LEFT = 2,
    parameter int unsigned FRAME_WORDS_FULL = 40,
    parameter int unsigned FRAME_WORDS_LOW = 10,
    parameter int unsigned WORDS_BITS = 3,  // width of every word field offered
    parameter int unsigned WEIGHT_BITS = 2,
    parameter int unsigned OVERHEAD_BITS = 2,  // width of guard, preamble and delimiter offered
    localparam int unsigned ALLOC_IDX_W = $clog2(ALLOCS_PER_PORT),
    localparam int unsigned ALLOC_COUNT_W = ALLOC_IDX_W + 1,
    localparam int unsigned TERM_IDX_W = $clog2(NUM_TERMS),
    localparam int unsigned BIN_W = (MAX_FRAMES_LEFT > 1) ? $clog2(MAX_FRAMES_LEFT) : 1,
    localparam int unsigned OH_W = OVERHEAD_W + 2
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   env_frame_start,
    input  logic [ FRAME_NO_W-1:0] env_frame_number,
    input  logic                   env_rate_low,
    input  logic [ OVERHEAD_W-1:0] env_guard_words,
    input  logic [ OVERHEAD_W-1:0] env_preamble_words,
    input  logic [ OVERHEAD_W-1:0] env_delimiter_words,
    input  logic [            2:0] env_quiet_period_log,
    input  logic [            6:0] env_quiet_phase,
    input  logic [ WORD_POS_W-1:0] env_quiet_length,
    input  logic                   env_request_active,
    input  logic [ TERM_IDX_W-1:0] env_request_terminal,
    input  logic                   env_request_report_req,
    input  logic [      BIN_W-1:0] env_request_bin,
    input  logic [   BUDGET_W-1:0] env_request_poll,
    input  logic [   BUDGET_W-1:0] env_request_budget,
    input  logic [   BUDGET_W-1:0] env_request_assured_budget,
    input  logic [     BUDGET_W:0] env_request_guaranteed,
    input  logic [   BUDGET_W-1:0] env_request_non_assured,
    input  logic [   BUDGET_W-1:0] env_request_best_effort,
    input  logic [   WEIGHT_W-1:0] env_request_weight,
    input  logic [   BUDGET_W-1:0] env_request_maximum,
    // stand-in of the cut
    input  logic                   env_cut_done,
    input  logic                   env_cut_fits,
    input  logic [      BIN_W-1:0] env_cut_level,
    input  logic                   env_cut_assured,
    input  logic [ WORDS_BITS+1:0] env_cut_left,
    input  logic [  NUM_TERMS-1:0] env_cut_open,
    // stand-in of the guaranteed sweep
    input  logic                   env_grant_read,
    input  logic [ALLOC_IDX_W-1:0] env_grant_read_alloc,
    input  logic [ WORDS_BITS-1:0] env_grant_size,
    input  logic                   env_grant_complete,
    // stand-in of the class and fill steps
    input  logic                   env_share_done,
    input  logic                   env_share_read,
    input  logic [ALLOC_IDX_W-1:0] env_share_read_alloc,
    input  logic                   env_share_grant,
    input  logic [ALLOC_IDX_W-1:0] env_share_grant_alloc,
    input  logic [ TERM_IDX_W-1:0] env_share_grant_terminal,
    input  logic                   env_share_grant_report_req,
    input  logic [ WORDS_BITS+1:0] env_share_grant_size,
    input  logic                   env_share_grant_extend,
    input  logic [ WORDS_BITS+1:0] env_share_grant_extra,
    // stand-in of placement
    input  logic                   env_place_busy,
    output logic                   proof_map_done,
    output logic                   proof_share_read,
    output logic                   proof_full_grant
);

  localparam int unsigned FL_IDX_W = 6;
  localparam int unsigned SUM_W = 17;
  localparam int unsigned TALLY_W = 17;
  localparam int unsigned ROOM_W = 19;
  localparam logic [ALLOC_COUNT_W-1:0] ALL_ALLOCS = ALLOC_COUNT_W'(ALLOCS_PER_PORT);

  // Phases of the pass sequencer, in the order of its type
  localparam logic [3:0] PHASE_IDLE = 4'd0;
  localparam logic [3:0] PHASE_SETUP = 4'd1;
  localparam logic [3:0] PHASE_REQUEST = 4'd2;
  localparam logic [3:0] PHASE_CUT = 4'd3;
  localparam logic [3:0] PHASE_GRANT = 4'd4;
  localparam logic [3:0] PHASE_SHARE = 4'd5;
  localparam logic [3:0] PHASE_SCAN = 4'd6;
  localparam logic [3:0] PHASE_RECORD = 4'd7;
  localparam logic [3:0] PHASE_DONE = 4'd8;

  // ENGINE UNDER PROOF
  cfg_regs_t regs;
  logic dba_map_sweep_valid;
  sweep_req_t dba_map_sweep;
  logic [FRAME_NO_W-1:0] dba_map_frame;
  logic map_dba_request_valid;
  request_t map_dba_request;
  logic dba_map_budget_valid;
  budget_write_t dba_map_budget;
  logic dba_tl_write_valid;
  map_write_t dba_tl_write;
  logic dba_tl_done_valid;
  map_done_t dba_tl_done;
  logic [0:0] dba_csr_clipped;
  logic [FRAME_CYCLE_W-1:0] dba_csr_pass_cycles;
  logic frame_start;

  always_comb begin
    regs = '0;
    regs.port[0].enable = 1'b1;
    regs.port[0].rate_low = env_rate_low;
    regs.port[0].guard_words = OVERHEAD_W'(env_guard_words[OVERHEAD_BITS-1:0]);
    regs.port[0].preamble_words = OVERHEAD_W'(env_preamble_words[OVERHEAD_BITS-1:0]);
    regs.port[0].delimiter_words = OVERHEAD_W'(env_delimiter_words[OVERHEAD_BITS-1:0]);
    regs.port[0].quiet_period_log = env_quiet_period_log;
    regs.port[0].quiet_phase = env_quiet_phase;
    regs.port[0].quiet_length = env_quiet_length;
  end

  // A frame starts only while the engine is idle, as the frame timer guarantees.
  assign frame_start = env_frame_start && u_dba.pass_idle;

  ask_dba #(
      .NUM_PORTS       (1),
      .ALLOCS_PER_PORT (ALLOCS_PER_PORT),
      .NUM_TERMS       (NUM_TERMS),
      .MAX_FRAMES_LEFT (MAX_FRAMES_LEFT),
      .FRAME_WORDS_FULL(FRAME_WORDS_FULL),
      .FRAME_WORDS_LOW (FRAME_WORDS_LOW)
  ) u_dba (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .csr_dba_pass_start    (frame_start),
      .timer_dba_frame_cycle ('0),
      .timer_dba_frame_number(env_frame_number),
      .csr_dba_regs          (regs),
      .dba_map_sweep_valid   (dba_map_sweep_valid),
      .dba_map_sweep         (dba_map_sweep),
      .dba_map_frame         (dba_map_frame),
      .map_dba_request_valid (map_dba_request_valid),
      .map_dba_request       (map_dba_request),
      .dba_map_budget_valid  (dba_map_budget_valid),
      .dba_map_budget        (dba_map_budget),
      .dba_tl_write_valid    (dba_tl_write_valid),
      .dba_tl_write          (dba_tl_write),
      .dba_tl_done_valid     (dba_tl_done_valid),
      .dba_tl_done           (dba_tl_done),
      .dba_csr_clipped       (dba_csr_clipped),
      .dba_csr_pass_cycles   (dba_csr_pass_cycles)
  );

  // MAPPER STAND-IN
  // Any answer, exactly four cycles after its sweep.
  logic [3:0] sweep_delay_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_delay_q <= '0;
    end else begin
      sweep_delay_q <= {sweep_delay_q[2:0], dba_map_sweep_valid};
    end
  end

  assign map_dba_request_valid = sweep_delay_q[3];

  always_comb begin
    map_dba_request = '0;
    map_dba_request.active = env_request_active;
    map_dba_request.terminal = TERM_W'(env_request_terminal);
    map_dba_request.report_req = env_request_report_req;
    map_dba_request.frames_left = 7'(env_request_bin) + 7'd1;
    map_dba_request.poll = GRANT_WORDS_W'(env_request_poll[WORDS_BITS-1:0]);
    map_dba_request.budget = BUDGET_W'(env_request_budget[WORDS_BITS-1:0]);
    map_dba_request.assured_budget = BUDGET_W'(env_request_assured_budget[WORDS_BITS-1:0]);
    map_dba_request.guaranteed = (BUDGET_W + 2)'(env_request_guaranteed[WORDS_BITS-1:0]);
    map_dba_request.non_assured = GRANT_WORDS_W'(env_request_non_assured[WORDS_BITS-1:0]);
    map_dba_request.best_effort = GRANT_WORDS_W'(env_request_best_effort[WORDS_BITS-1:0]);
    map_dba_request.weight = WEIGHT_W'(env_request_weight[WEIGHT_BITS-1:0]);
    map_dba_request.maximum = GRANT_WORDS_W'(env_request_maximum[WORDS_BITS:0]);
  end

  // ENGINE SIGNALS
  logic clear;
  logic add;
  logic cut_start;
  logic cut_busy;
  logic grant_start;
  logic grant_valid;
  logic [ALLOC_IDX_W-1:0] grant_alloc;
  logic guaranteed_done;
  logic share_start;
  logic share_busy;
  logic place_busy;
  logic fallback_half;
  logic [ALLOC_IDX_W-1:0] add_alloc;
  logic [OH_W-1:0] overhead;
  logic [WORD_POS_W-1:0] frame_words;
  logic [WORD_POS_W-1:0] quiet_words;

  assign clear = u_dba.enter_request;
  assign add = u_dba.answer_valid_s2;
  assign add_alloc = u_dba.answer_alloc_s2;
  assign cut_start = u_dba.enter_cut;
  assign cut_busy = u_dba.cut_busy;
  assign grant_start = u_dba.enter_grant;
  assign grant_valid = u_dba.grant_valid_g3;
  assign grant_alloc = u_dba.grant_alloc_g3;
  assign guaranteed_done = u_dba.guaranteed_done;
  assign share_start = u_dba.enter_share;
  assign share_busy = u_dba.share_busy;
  assign place_busy = u_dba.place_busy;
  assign fallback_half = u_dba.kind_q == MAP_FALLBACK;
  assign overhead = u_dba.port_plan.overhead;
  assign frame_words = u_dba.port_plan.frame_words;
  assign quiet_words = u_dba.port_plan.quiet_words;

  // ROWS AS THE CUT AND THE TALLY TAKE THEM
  // The k-th add after a clear is row k.
  logic [ALLOC_COUNT_W-1:0] added_q;
  logic [ALLOC_IDX_W-1:0] add_index;
  logic [ALLOCS_PER_PORT-1:0][TERM_IDX_W-1:0] row_terminal_q;
  logic [ALLOCS_PER_PORT-1:0] row_report_req_q;
  logic [ALLOCS_PER_PORT-1:0][FL_IDX_W-1:0] row_bin_q;
  logic [ALLOCS_PER_PORT-1:0][SUM_W-1:0] row_guaranteed_q;
  logic [ALLOCS_PER_PORT-1:0][SUM_W-1:0] row_first_q;
  logic [ALLOCS_PER_PORT-1:0][GRANT_WORDS_W-1:0] row_non_assured_q;
  logic [ALLOCS_PER_PORT-1:0][GRANT_WORDS_W-1:0] row_best_effort_q;
  logic [ALLOCS_PER_PORT-1:0][WEIGHT_W-1:0] row_weight_q;
  logic [ALLOCS_PER_PORT-1:0][GRANT_WORDS_W-1:0] row_maximum_q;

  assign add_index = added_q[ALLOC_IDX_W-1:0];

  always_ff @(posedge clk) begin
    if (add) begin
      row_terminal_q[add_index] <= u_dba.u_cut.dba_cut_add_terminal_s2[TERM_IDX_W-1:0];
      row_report_req_q[add_index] <= u_dba.answer_row_s2.report_req;
      row_bin_q[add_index] <= u_dba.u_cut.dba_cut_add_bin_s2;
      row_guaranteed_q[add_index] <= u_dba.u_cut.dba_cut_add_words_s2;
      row_first_q[add_index] <= u_dba.u_cut.dba_cut_add_first_s2;
      row_non_assured_q[add_index] <= u_dba.u_tally.dba_tally_add_non_assured_s2;
      row_best_effort_q[add_index] <= u_dba.u_tally.dba_tally_add_best_effort_s2;
      row_weight_q[add_index] <= u_dba.u_tally.dba_tally_add_weight_s2;
      row_maximum_q[add_index] <= u_dba.answer_class_s2.maximum;
    end
  end

  // CUT ENVIRONMENT
  // Steps of the cut proof's stand-in: a clear while the cut is neither busy
  // nor scanning, rows added once in index order, and the scan started
  // after the last add.
  typedef enum logic [1:0] {
    CS_IDLE,
    CS_ADD,
    CS_SCAN,
    CS_DONE
  } cut_step_e;

  cut_step_e cut_step_q;
  logic scan_over_q;
  logic cut_clear_wrong;
  logic cut_add_wrong;
  logic cut_start_wrong;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_step_q <= CS_IDLE;
      added_q <= '0;
      scan_over_q <= 1'b0;
    end else begin
      scan_over_q <= (cut_step_q == CS_SCAN) && !cut_busy;
      if (clear) begin
        cut_step_q <= CS_ADD;
        added_q <= '0;
      end else if (add) begin
        added_q <= added_q + 1'b1;
      end else if (cut_start) begin
        cut_step_q <= CS_SCAN;
      end else if (scan_over_q && (cut_step_q == CS_SCAN)) begin
        cut_step_q <= CS_DONE;
      end
    end
  end

  assign cut_clear_wrong = clear && (cut_busy || (cut_step_q == CS_SCAN));
  assign cut_add_wrong = add && (clear || (cut_step_q != CS_ADD) || (added_q == ALL_ALLOCS) ||
      (add_alloc != add_index));
  assign cut_start_wrong = cut_start && (clear || add || (cut_step_q != CS_ADD) || cut_busy ||
      (added_q != ALL_ALLOCS));

  // PORT REGISTERS OF THE PASS
  // Overhead, frame and quiet window hold from the cycle after a clear, and
  // the serving order from the clear, until the next clear.
  logic plan_armed_q;
  logic plan_valid_q;
  logic rotate_valid_q;
  logic [OH_W-1:0] overhead_held_q;
  logic [WORD_POS_W-1:0] frame_held_q;
  logic [WORD_POS_W-1:0] quiet_held_q;
  logic [ALLOC_IDX_W-1:0] rotate_held_q;
  logic plan_held_wrong;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_armed_q <= 1'b0;
      plan_valid_q <= 1'b0;
      rotate_valid_q <= 1'b0;
      overhead_held_q <= '0;
      frame_held_q <= '0;
      quiet_held_q <= '0;
      rotate_held_q <= '0;
    end else begin
      plan_armed_q <= clear;
      if (clear) begin
        plan_valid_q   <= 1'b0;
        rotate_valid_q <= 1'b1;
        rotate_held_q  <= u_dba.rotate_start;
      end else if (plan_armed_q) begin
        plan_valid_q <= 1'b1;
        overhead_held_q <= overhead;
        frame_held_q <= frame_words;
        quiet_held_q <= quiet_words;
      end
    end
  end

  assign plan_held_wrong = (plan_valid_q && ((overhead != overhead_held_q) || (frame_words != frame_held_q) ||
      (quiet_words != quiet_held_q))) || (rotate_valid_q && !clear && (u_dba.rotate_start != rotate_held_q));

  // GUARANTEED SWEEP ENVIRONMENT
  // The sweep proof's stand-in: a start only while the sweep is idle, active
  // until the sweep completes with placement idle, and the rows and the cut
  // held meanwhile.
  logic sweep_active_q;
  logic sweep_items;
  logic [ALLOCS_PER_PORT-1:0] grant_in_flight;
  logic sweep_env_wrong;

  assign sweep_items = u_dba.u_grant.valid_g1 || u_dba.u_grant.valid_g2 || u_dba.u_grant.grant_dba_valid_g3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active_q <= 1'b0;
    end else if (grant_start) begin
      sweep_active_q <= 1'b1;
    end else if (u_dba.grant_done && !place_busy) begin
      sweep_active_q <= 1'b0;
    end
  end

  assign sweep_env_wrong = (grant_start && (sweep_active_q || sweep_items)) ||
      (u_dba.pass_grant != sweep_active_q) || (sweep_active_q && (add || clear || cut_start || cut_busy));

  // ROWS READ BACK
  // The read data of both sweeps is the row added under the ID read a cycle
  // before.
  logic grant_read_q;
  logic [ALLOC_IDX_W-1:0] grant_read_alloc_q;
  logic share_read_q;
  logic [ALLOC_IDX_W-1:0] share_read_alloc_q;
  logic sweep_read_wrong;
  logic share_read_wrong;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_read_q <= 1'b0;
      share_read_q <= 1'b0;
    end else begin
      grant_read_q <= u_dba.grant_issue;
      share_read_q <= u_dba.share_read_valid;
    end
  end

  always_ff @(posedge clk) begin
    grant_read_alloc_q <= u_dba.grant_alloc_g0;
    share_read_alloc_q <= u_dba.share_read_alloc;
  end

  assign sweep_read_wrong = grant_read_q && (
      (u_dba.request_ram_rdata.terminal != TERM_W'(row_terminal_q[grant_read_alloc_q])) ||
      (u_dba.request_ram_rdata.report_req != row_report_req_q[grant_read_alloc_q]) ||
      (u_dba.request_ram_rdata.bin != row_bin_q[grant_read_alloc_q]) ||
      (u_dba.request_ram_rdata.guaranteed != row_guaranteed_q[grant_read_alloc_q]) ||
      (u_dba.request_ram_rdata.first != row_first_q[grant_read_alloc_q]) ||
      (u_dba.class_ram_rdata.non_assured != row_non_assured_q[grant_read_alloc_q]) ||
      (u_dba.class_ram_rdata.best_effort != row_best_effort_q[grant_read_alloc_q]));

  assign share_read_wrong = share_read_q && (
      (u_dba.request_ram_rdata.terminal != TERM_W'(row_terminal_q[share_read_alloc_q])) ||
      (u_dba.request_ram_rdata.report_req != row_report_req_q[share_read_alloc_q]) ||
      (u_dba.request_ram_rdata.guaranteed != row_guaranteed_q[share_read_alloc_q]) ||
      (u_dba.class_ram_rdata.non_assured != row_non_assured_q[share_read_alloc_q]) ||
      (u_dba.class_ram_rdata.best_effort != row_best_effort_q[share_read_alloc_q]) ||
      (u_dba.class_ram_rdata.weight != row_weight_q[share_read_alloc_q]) ||
      (u_dba.class_ram_rdata.maximum != row_maximum_q[share_read_alloc_q]));

  // SHARE ENVIRONMENT
  // The share proof's stand-in: a clear, one guaranteed grant for every ID,
  // the end of the guaranteed step, the share start, and the next clear only
  // once the share is idle. Grants may come in any order here.
  typedef enum logic [2:0] {
    SS_IDLE,
    SS_GRANTS,
    SS_GRANTED,
    SS_READY,
    SS_SHARE
  } share_step_e;

  share_step_e share_step_q;
  logic [ALLOCS_PER_PORT-1:0] granted_q;
  logic [ALLOCS_PER_PORT-1:0][GRANT_WORDS_W-1:0] row_granted_q;
  logic share_order_wrong;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share_step_q <= SS_IDLE;
      granted_q <= '0;
    end else begin
      unique case (share_step_q)
        SS_IDLE: begin
          if (clear) begin
            share_step_q <= SS_GRANTS;
            granted_q <= '0;
          end
        end
        SS_GRANTS: begin
          if (grant_valid) begin
            granted_q[grant_alloc] <= 1'b1;
            if ((granted_q | (ALLOCS_PER_PORT'(1) << grant_alloc)) == '1) begin
              share_step_q <= SS_GRANTED;
            end
          end
        end
        SS_GRANTED: begin
          if (guaranteed_done) begin
            share_step_q <= SS_READY;
          end
        end
        SS_READY: begin
          if (share_start) begin
            share_step_q <= SS_SHARE;
          end
        end
        SS_SHARE: begin
          if (!share_busy) begin
            share_step_q <= SS_IDLE;
          end
        end
        default: begin
          share_step_q <= SS_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (grant_valid) begin
      row_granted_q[grant_alloc] <= u_dba.grant_size_g3;
    end
  end

  assign share_order_wrong = (clear && (share_step_q != SS_IDLE)) ||
      (grant_valid && ((share_step_q != SS_GRANTS) || granted_q[grant_alloc])) ||
      (guaranteed_done && (share_step_q != SS_GRANTED)) || (share_start && (share_step_q != SS_READY)) ||
      ((share_step_q == SS_SHARE) && share_busy && (clear || grant_valid || guaranteed_done));

  // CLASS TALLIES
  // The tallies the share reads, against those of the rows and the
  // guaranteed grants, and the room it takes at the end of the guaranteed
  // step against the frame less the quiet window.
  logic [NUM_TERMS-1:0] expect_granted_terms;
  logic [NUM_TERMS-1:0] expect_non_assured_terms;
  logic [NUM_TERMS-1:0] expect_best_effort_terms;
  logic [TALLY_W-1:0] expect_reserve_na;
  logic [TALLY_W-1:0] expect_reserve_be;
  logic [TALLY_W-1:0] expect_sum_na;
  logic [TALLY_W-1:0] expect_sum_be;
  logic [TALLY_W-1:0] expect_weight_na;
  logic [TALLY_W-1:0] expect_weight_be;
  logic share_tally_wrong;
  logic share_room_wrong;

  ask_grant_share_tally #(
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT),
      .NUM_TERMS      (NUM_TERMS)
  ) u_expect (
      .row_terminal     (row_terminal_q),
      .row_granted      (row_granted_q),
      .row_non_assured  (row_non_assured_q),
      .row_best_effort  (row_best_effort_q),
      .row_weight       (row_weight_q),
      .overhead         (overhead),
      .granted_terms    (expect_granted_terms),
      .non_assured_terms(expect_non_assured_terms),
      .best_effort_terms(expect_best_effort_terms),
      .reserve_na       (expect_reserve_na),
      .reserve_be       (expect_reserve_be),
      .sum_na           (expect_sum_na),
      .sum_be           (expect_sum_be),
      .weight_na        (expect_weight_na),
      .weight_be        (expect_weight_be)
  );

  assign share_tally_wrong = share_busy && ((u_dba.tally_reserve_na != expect_reserve_na) ||
      (u_dba.tally_reserve_be != expect_reserve_be) || (u_dba.tally_sum_na != expect_sum_na) ||
      (u_dba.tally_sum_be != expect_sum_be) || (u_dba.tally_weight_na != expect_weight_na) ||
      (u_dba.tally_weight_be != expect_weight_be));

  assign share_room_wrong = guaranteed_done && (u_dba.u_share.dba_share_room != ($signed(
      ROOM_W'(frame_words)
  ) - $signed(
      ROOM_W'(quiet_words)
  )));

  // FULL MAP
  // Placement gets exactly the share's grants in the full half, from a clear
  // at the share start, and its scan starts only once the share is idle.
  logic full_map_wrong;

  assign full_map_wrong = (!fallback_half && (
      (u_dba.u_place.dba_place_grant_valid_g3 != u_dba.share_grant_valid) ||
      (u_dba.share_grant_valid && (
      (u_dba.u_place.dba_place_grant_alloc_g3 != u_dba.share_grant_alloc) ||
      (u_dba.u_place.dba_place_grant_terminal_g3 != u_dba.share_grant_terminal) ||
      (u_dba.u_place.dba_place_grant_report_req_g3 != u_dba.share_grant_report_req) ||
      (u_dba.u_place.dba_place_grant_size_g3 != u_dba.share_grant_size) ||
      (u_dba.u_place.dba_place_grant_extend_g3 != u_dba.share_grant_extend) ||
      (u_dba.u_place.dba_place_grant_extra_g3 != u_dba.share_grant_extra))) ||
      (u_dba.u_place.dba_place_clear_start != share_start) || (u_dba.enter_scan && share_busy))) ||
      (fallback_half && u_dba.share_grant_valid);

  // MAP STEPS AS PLACEMENT SEES THEM
  // The placement proof's stand-in: a clear walk, grants once it has ended,
  // the scan with placement idle and no grant, and the record sweep. In the
  // fallback map every ID gets one grant and no extension before the scan.
  typedef enum logic [2:0] {
    MS_IDLE,
    MS_CLEAR,
    MS_GRANTS,
    MS_SCAN,
    MS_RECORD
  } map_step_e;

  map_step_e map_step_q;
  logic [ALLOCS_PER_PORT-1:0] placed_q;
  logic place_clear;
  logic place_grant;
  logic place_scan;
  logic place_record;
  logic place_order_wrong;

  assign place_clear  = u_dba.u_place.dba_place_clear_start;
  assign place_grant  = u_dba.u_place.dba_place_grant_valid_g3;
  assign place_scan   = u_dba.u_place.dba_place_scan_start;
  assign place_record = u_dba.u_place.dba_place_record_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_step_q <= MS_IDLE;
      placed_q   <= '0;
    end else if (place_clear) begin
      map_step_q <= MS_CLEAR;
      placed_q   <= '0;
    end else begin
      if (place_grant) begin
        placed_q[u_dba.u_place.dba_place_grant_alloc_g3] <= 1'b1;
      end
      unique case (map_step_q)
        MS_CLEAR: begin
          if (!place_busy) begin
            map_step_q <= MS_GRANTS;
          end
        end
        MS_GRANTS: begin
          if (place_scan) begin
            map_step_q <= MS_SCAN;
          end
        end
        MS_SCAN: begin
          if (place_record) begin
            map_step_q <= MS_RECORD;
          end
        end
        MS_RECORD: begin
          if (!place_busy) begin
            map_step_q <= MS_IDLE;
          end
        end
        default: begin
          map_step_q <= map_step_q;
        end
      endcase
    end
  end

  assign place_order_wrong = (place_clear && (map_step_q != MS_IDLE)) ||
      (place_grant && (map_step_q != MS_GRANTS)) ||
      (place_scan && ((map_step_q != MS_GRANTS) || place_busy || place_grant)) ||
      (place_record && ((map_step_q != MS_SCAN) || place_busy)) ||
      (fallback_half && place_grant && (placed_q[u_dba.u_place.dba_place_grant_alloc_g3] ||
      u_dba.u_place.dba_place_grant_extend_g3)) ||
      (fallback_half && place_scan && (placed_q != '1));

  // INVARIANTS
  // The state of the request sweep, the stores, the tally unit and the
  // stand-ins against the books above, which k-induction needs as well.
  logic [2:0] sweep_in_flight;
  logic [ALLOCS_PER_PORT-1:0] reads_expected;
  logic [ALLOCS_PER_PORT-1:0] added_mask;
  logic [ALLOCS_PER_PORT-1:0][GRANT_WORDS_W-1:0] added_non_assured;
  logic [ALLOCS_PER_PORT-1:0][GRANT_WORDS_W-1:0] added_best_effort;
  logic [ALLOCS_PER_PORT-1:0][GRANT_WORDS_W-1:0] granted_words;
  logic [ALLOCS_PER_PORT-1:0][GRANT_WORDS_W-1:0] granted_non_assured;
  logic [ALLOCS_PER_PORT-1:0][GRANT_WORDS_W-1:0] granted_best_effort;
  logic [NUM_TERMS-1:0] live_granted_terms;
  logic [NUM_TERMS-1:0] live_non_assured_terms;
  logic [NUM_TERMS-1:0] live_best_effort_terms;
  logic [TALLY_W-1:0] live_sum_na;
  logic [TALLY_W-1:0] live_sum_be;
  logic [TALLY_W-1:0] live_weight_na;
  logic [TALLY_W-1:0] live_weight_be;
  logic [TALLY_W-1:0] unused_reserve_na;
  logic [TALLY_W-1:0] unused_reserve_be;
  logic [TALLY_W-1:0] unused_sum_na;
  logic [TALLY_W-1:0] unused_sum_be;
  logic [TALLY_W-1:0] unused_weight_na;
  logic [TALLY_W-1:0] unused_weight_be;
  logic [NUM_TERMS-1:0] unused_terms_granted;
  logic [NUM_TERMS-1:0] unused_terms_non_assured;
  logic [NUM_TERMS-1:0] unused_terms_best_effort;
  logic [TALLY_W-1:0] unused_reserve_na_sums;
  logic [TALLY_W-1:0] unused_reserve_be_sums;
  logic stored_q;
  logic stored_read_q;

  assign sweep_in_flight = 3'(u_dba.dba_map_sweep_valid) + 3'(sweep_delay_q[0]) + 3'(sweep_delay_q[1]) +
      3'(sweep_delay_q[2]) + 3'(sweep_delay_q[3]);

  always_comb begin
    grant_in_flight = '0;
    if (u_dba.u_grant.valid_g1) begin
      grant_in_flight[u_dba.u_grant.alloc_g1] = 1'b1;
    end
    if (u_dba.u_grant.valid_g2) begin
      grant_in_flight[u_dba.u_grant.alloc_g2] = 1'b1;
    end
    if (u_dba.u_grant.grant_dba_valid_g3) begin
      grant_in_flight[u_dba.u_grant.grant_dba_alloc_g3] = 1'b1;
    end
    for (int a = 0; a < ALLOCS_PER_PORT; a++) begin
      added_mask[a] = ALLOC_COUNT_W'(a) < added_q;
      added_non_assured[a] = added_mask[a] ? row_non_assured_q[a] : '0;
      added_best_effort[a] = added_mask[a] ? row_best_effort_q[a] : '0;
      granted_words[a] = granted_q[a] ? row_granted_q[a] : '0;
      granted_non_assured[a] = granted_q[a] ? row_non_assured_q[a] : '0;
      granted_best_effort[a] = granted_q[a] ? row_best_effort_q[a] : '0;
    end
    reads_expected = granted_q | grant_in_flight;
  end

  // Sums of the rows added so far
  ask_grant_share_tally #(
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT),
      .NUM_TERMS      (NUM_TERMS)
  ) u_live_sums (
      .row_terminal     (row_terminal_q),
      .row_granted      ('0),
      .row_non_assured  (added_non_assured),
      .row_best_effort  (added_best_effort),
      .row_weight       (row_weight_q),
      .overhead         (overhead),
      .granted_terms    (unused_terms_granted),
      .non_assured_terms(unused_terms_non_assured),
      .best_effort_terms(unused_terms_best_effort),
      .reserve_na       (unused_reserve_na_sums),
      .reserve_be       (unused_reserve_be_sums),
      .sum_na           (live_sum_na),
      .sum_be           (live_sum_be),
      .weight_na        (live_weight_na),
      .weight_be        (live_weight_be)
  );

  // Terminals of the IDs granted so far
  ask_grant_share_tally #(
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT),
      .NUM_TERMS      (NUM_TERMS)
  ) u_live_terms (
      .row_terminal     (row_terminal_q),
      .row_granted      (granted_words),
      .row_non_assured  (granted_non_assured),
      .row_best_effort  (granted_best_effort),
      .row_weight       (row_weight_q),
      .overhead         (overhead),
      .granted_terms    (live_granted_terms),
      .non_assured_terms(live_non_assured_terms),
      .best_effort_terms(live_best_effort_terms),
      .reserve_na       (unused_reserve_na),
      .reserve_be       (unused_reserve_be),
      .sum_na           (unused_sum_na),
      .sum_be           (unused_sum_be),
      .weight_na        (unused_weight_na),
      .weight_be        (unused_weight_be)
  );

  function automatic logic [TALLY_W-1:0] reserve_of(input logic [NUM_TERMS-1:0] terms,
                                                    input logic [OH_W-1:0] words);
    logic [TALLY_W-1:0] total;
    total = '0;
    for (int t = 0; t < NUM_TERMS; t++) begin
      if (terms[t]) begin
        total = total + TALLY_W'(words);
      end
    end
    return total;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_q <= 1'b0;
      stored_read_q <= 1'b0;
    end else begin
      stored_q <= clear ? 1'b0 : (stored_q || guaranteed_done);
      stored_read_q <= stored_q && !clear;
    end
  end

  logic sequencer_wrong;
  logic request_wrong;
  logic store_wrong;
  logic tally_live_wrong;
  logic tally_sums_wrong;
  logic tally_sets_wrong;
  logic tally_flags_wrong;
  logic tally_stored_wrong;
  logic stand_in_wrong;
  logic steps_wrong;
  logic [ALLOC_COUNT_W:0] answers_held;
  logic [3:0] phase;

  assign phase = u_dba.phase_q;

  assign answers_held = (ALLOC_COUNT_W + 1)'(u_dba.answer_count_q) - (ALLOC_COUNT_W + 1)'(u_dba.answer_valid_s1) -
      (ALLOC_COUNT_W + 1)'(u_dba.answer_valid_s2);

  always_comb begin
    sequencer_wrong = (u_dba.port_q != '0) || (phase > PHASE_DONE) ||
        (!fallback_half && ((phase == PHASE_REQUEST) || (phase == PHASE_CUT) ||
        (phase == PHASE_GRANT))) ||
        (fallback_half && (phase == PHASE_SHARE));

    request_wrong = 1'b0;
    if (u_dba.pass_request) begin
      if (((ALLOC_COUNT_W + 3)'(u_dba.sweep_count_q) != (ALLOC_COUNT_W + 3)'(u_dba.answer_count_q) +
           (ALLOC_COUNT_W + 3)'(sweep_in_flight)) || (u_dba.sweep_count_q > ALL_ALLOCS) ||
          (answers_held != (ALLOC_COUNT_W + 1)'(added_q)) ||
          (u_dba.answer_valid_s1 && (u_dba.answer_alloc_s1 != ALLOC_IDX_W'(u_dba.answer_count_q - 1'b1))) ||
          (u_dba.answer_valid_s2 && u_dba.answer_valid_s1 &&
           (u_dba.answer_alloc_s2 != ALLOC_IDX_W'(u_dba.answer_count_q - 2'd2))) ||
          (u_dba.answer_valid_s2 && !u_dba.answer_valid_s1 &&
           (u_dba.answer_alloc_s2 != ALLOC_IDX_W'(u_dba.answer_count_q - 1'b1)))) begin
        request_wrong = 1'b1;
      end
    end else begin
      if ((sweep_in_flight != '0) || u_dba.answer_valid_s1 || u_dba.answer_valid_s2 ||
          (u_dba.sweep_count_q != added_q) || (u_dba.answer_count_q != added_q)) begin
        request_wrong = 1'b1;
      end
      if (!u_dba.pass_idle && !((phase == PHASE_SETUP) && fallback_half) &&
          (added_q != ALL_ALLOCS)) begin
        request_wrong = 1'b1;
      end
    end

    store_wrong = 1'b0;
    for (int a = 0; a < ALLOCS_PER_PORT; a++) begin
      if (added_mask[a] && (
          (u_dba.u_request_ram.g_flops.mem[a] != {TERM_W'(row_terminal_q[a]), row_report_req_q[a], row_bin_q[a],
                                                   row_guaranteed_q[a], row_first_q[a]}) ||
          (u_dba.u_class_ram.g_flops.mem[a] != {row_non_assured_q[a], row_best_effort_q[a], row_weight_q[a],
                                                 row_maximum_q[a]}))) begin
        store_wrong = 1'b1;
      end
    end

    tally_sums_wrong = (u_dba.u_tally.sum_na_q != live_sum_na) ||
        (u_dba.u_tally.sum_be_q != live_sum_be) || (u_dba.u_tally.weight_na_q != live_weight_na) ||
        (u_dba.u_tally.weight_be_q != live_weight_be);
    tally_sets_wrong = (u_dba.u_tally.seen_g_q != live_granted_terms) ||
        (u_dba.u_tally.seen_gn_q != (live_granted_terms | live_non_assured_terms)) ||
        (u_dba.u_tally.seen_gnb_q != (live_granted_terms | live_non_assured_terms | live_best_effort_terms)) ||
        (u_dba.u_tally.reserve_g_q != reserve_of(u_dba.u_tally.seen_g_q, overhead)) ||
        (u_dba.u_tally.reserve_gn_q != reserve_of(u_dba.u_tally.seen_gn_q, overhead)) ||
        (u_dba.u_tally.reserve_gnb_q != reserve_of(u_dba.u_tally.seen_gnb_q, overhead));
    tally_flags_wrong = (u_dba.grant_read_g1 != u_dba.u_grant.valid_g1) ||
        (u_dba.grant_read_g2 != u_dba.u_grant.valid_g2);
    if (u_dba.u_grant.valid_g2 && (
        (u_dba.grant_non_assured_g2 != (row_non_assured_q[u_dba.u_grant.alloc_g2] != '0)) ||
        (u_dba.grant_best_effort_g2 != (row_best_effort_q[u_dba.u_grant.alloc_g2] != '0)) ||
        (u_dba.u_grant.terminal_g2 != TERM_W'(row_terminal_q[u_dba.u_grant.alloc_g2])))) begin
      tally_flags_wrong = 1'b1;
    end
    if (grant_valid && ((u_dba.grant_non_assured_g3 != (row_non_assured_q[grant_alloc] != '0)) ||
                        (u_dba.grant_best_effort_g3 != (row_best_effort_q[grant_alloc] != '0)) ||
                        (u_dba.grant_terminal_g3 != TERM_W'(row_terminal_q[grant_alloc])))) begin
      tally_flags_wrong = 1'b1;
    end
    tally_live_wrong = tally_sums_wrong || tally_sets_wrong || tally_flags_wrong;

    tally_stored_wrong = (stored_q && (
        (u_dba.u_tally.port_tally_q[0].reserve_na != expect_reserve_na) ||
        (u_dba.u_tally.port_tally_q[0].reserve_be != expect_reserve_be) ||
        (u_dba.u_tally.port_tally_q[0].sum_na != expect_sum_na) ||
        (u_dba.u_tally.port_tally_q[0].sum_be != expect_sum_be) ||
        (u_dba.u_tally.port_tally_q[0].weight_na != expect_weight_na) ||
        (u_dba.u_tally.port_tally_q[0].weight_be != expect_weight_be))) ||
        (stored_read_q && (
        (u_dba.tally_reserve_na != expect_reserve_na) || (u_dba.tally_reserve_be != expect_reserve_be) ||
        (u_dba.tally_sum_na != expect_sum_na) || (u_dba.tally_sum_be != expect_sum_be) ||
        (u_dba.tally_weight_na != expect_weight_na) || (u_dba.tally_weight_be != expect_weight_be)));

    stand_in_wrong = (cut_busy && (phase != PHASE_CUT)) ||
        (share_busy && (phase != PHASE_SHARE)) ||
        (sweep_items && !u_dba.pass_grant) ||
        (u_dba.pass_grant && (u_dba.u_grant.read_q != reads_expected)) ||
        (u_dba.u_grant.valid_g1 && u_dba.u_grant.valid_g2 && (u_dba.u_grant.alloc_g1 == u_dba.u_grant.alloc_g2)) ||
        (u_dba.u_grant.valid_g1 && grant_valid && (u_dba.u_grant.alloc_g1 == grant_alloc)) ||
        (u_dba.u_grant.valid_g2 && grant_valid && (u_dba.u_grant.alloc_g2 == grant_alloc)) ||
        ((grant_in_flight & granted_q) != '0) ||
        (((phase == PHASE_CUT) || (phase == PHASE_GRANT)) &&
         (u_dba.cut_room != ($signed(ROOM_W'(frame_words)) - $signed(ROOM_W'(quiet_words)))));

    steps_wrong = 1'b0;
    unique case (phase)
      PHASE_IDLE: begin
        steps_wrong = (map_step_q != MS_IDLE) || (share_step_q != SS_IDLE) || ((cut_step_q != CS_IDLE) && (cut_step_q != CS_DONE)) ||
            sweep_active_q;
      end
      PHASE_SETUP: begin
        steps_wrong = (map_step_q != MS_IDLE) || (fallback_half ?
            ((share_step_q != SS_IDLE) || ((cut_step_q != CS_IDLE) && (cut_step_q != CS_DONE))) :
            ((share_step_q != SS_READY) || (cut_step_q != CS_DONE) || !stored_read_q));
      end
      PHASE_REQUEST: begin
        steps_wrong = ((map_step_q != MS_CLEAR) && (map_step_q != MS_GRANTS)) || (placed_q != '0) ||
            (share_step_q != SS_GRANTS) || (granted_q != '0) || (cut_step_q != CS_ADD) ||
            stored_q;
      end
      PHASE_CUT: begin
        steps_wrong = (map_step_q != MS_GRANTS) || (placed_q != '0) || (share_step_q != SS_GRANTS) || (granted_q != '0) || (cut_step_q != CS_SCAN) ||
            stored_q || sweep_active_q;
      end
      PHASE_GRANT: begin
        steps_wrong = (map_step_q != MS_GRANTS) || (placed_q != granted_q) || ((share_step_q != SS_GRANTS) && (share_step_q != SS_GRANTED)) ||
            ((share_step_q == SS_GRANTED) != (granted_q == '1)) ||
            ((cut_step_q != CS_DONE) && !((cut_step_q == CS_SCAN) && scan_over_q)) || stored_q;
      end
      PHASE_SHARE: begin
        steps_wrong = ((map_step_q != MS_CLEAR) && (map_step_q != MS_GRANTS)) ||
            (u_dba.u_share.place_ready_q && (map_step_q != MS_GRANTS)) ||
            (!share_busy && !u_dba.u_share.place_ready_q) || ((share_step_q != SS_SHARE) && (share_step_q != SS_IDLE)) ||
            (share_busy && (share_step_q != SS_SHARE)) || (cut_step_q != CS_DONE) || (granted_q != '1) ||
            !stored_read_q;
      end
      default: begin
        steps_wrong = ((phase == PHASE_SCAN) && (map_step_q != MS_SCAN)) ||
            ((phase == PHASE_RECORD) && (map_step_q != MS_RECORD)) ||
            ((phase == PHASE_DONE) && (map_step_q != MS_IDLE)) || (cut_step_q != CS_DONE) || (granted_q != '1) || !stored_q ||
            (fallback_half ? (share_step_q != SS_READY) : (share_step_q != SS_IDLE)) ||
            (!fallback_half && !stored_read_q);
      end
    endcase
  end

  assign proof_map_done   = dba_tl_done_valid;
  assign proof_share_read = share_read_q;
  assign proof_full_grant = !fallback_half && u_dba.share_grant_valid;

`ifdef FORMAL
  // PROOF SETUP
  logic formal_started = 1'b0;

  always_ff @(posedge clk) begin
    formal_started <= 1'b1;
  end

  always_comb begin
    if (!formal_started) begin
      assume (!rst_n);
    end
    assume (int'(env_request_bin) < MAX_FRAMES_LEFT);
  end

  // WHAT THE UNIT PROOFS ASSUME OF THE ENGINE
  always_comb begin
    assert (!(rst_n && cut_clear_wrong));
    assert (!(rst_n && cut_add_wrong));
    assert (!(rst_n && cut_start_wrong));
    assert (!(rst_n && plan_held_wrong));
    assert (!(rst_n && sweep_env_wrong));
    assert (!(rst_n && sweep_read_wrong));
    assert (!(rst_n && share_read_wrong));
    assert (!(rst_n && share_order_wrong));
    assert (!(rst_n && share_tally_wrong));
    assert (!(rst_n && share_room_wrong));
    assert (!(rst_n && full_map_wrong));
    assert (!(rst_n && place_order_wrong));
  end

  // INVARIANTS
  always_comb begin
    assert (!(rst_n && sequencer_wrong));
    assert (!(rst_n && request_wrong));
    assert (!(rst_n && store_wrong));
    assert (!(rst_n && tally_live_wrong));
    assert (!(rst_n && tally_stored_wrong));
    assert (!(rst_n && stand_in_wrong));
    assert (!(rst_n && steps_wrong));
  end

  // REACHABILITY
  always_comb begin
    cover (rst_n && share_read_q && (share_read_alloc_q == '1) && (row_weight_q[1] != '0));
    cover (rst_n && share_busy && (expect_reserve_na != '0) && (expect_reserve_be != '0));
    cover (rst_n && dba_tl_done_valid && (dba_tl_done.kind == MAP_FULL) && (granted_q == '1));
  end
`endif

endmodule
