// Proof harness for the room of the allocation engine's maps at one port.
module ask_grant_map_proof
  import ask_pkg::*;
#(
    parameter int unsigned ALLOCS_PER_PORT = 4,
    parameter int unsigned NUM_TERMS = 4,
    parameter int unsigned MAX_FRAMES_LEFT = 2,
    parameter int unsigned FRAME_WORDS_FULL = 400,
    parameter int unsigned FRAME_WORDS_LOW = 100,
    parameter int unsigned WORDS_BITS = 9,  // width of every word field offered
    parameter int unsigned WEIGHT_BITS = WEIGHT_W,
    parameter int unsigned OVERHEAD_BITS = 5,  // width of guard, preamble and delimiter offered
    localparam int unsigned ALLOC_IDX_W = $clog2(ALLOCS_PER_PORT),
    localparam int unsigned TERM_IDX_W = $clog2(NUM_TERMS),
    localparam int unsigned BIN_W = (MAX_FRAMES_LEFT > 1) ? $clog2(MAX_FRAMES_LEFT) : 1,
    localparam int unsigned END_W = WORD_POS_W + 2,
    localparam int unsigned OH_W = OVERHEAD_W + 2
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  env_frame_start,
    input  logic [FRAME_NO_W-1:0] env_frame_number,
    input  logic                  env_rate_low,
    input  logic [OVERHEAD_W-1:0] env_guard_words,
    input  logic [OVERHEAD_W-1:0] env_preamble_words,
    input  logic [OVERHEAD_W-1:0] env_delimiter_words,
    input  logic [           2:0] env_quiet_period_log,
    input  logic [           6:0] env_quiet_phase,
    input  logic [WORD_POS_W-1:0] env_quiet_length,
    input  logic                  env_request_active,
    input  logic [TERM_IDX_W-1:0] env_request_terminal,
    input  logic                  env_request_report_req,
    input  logic [     BIN_W-1:0] env_request_bin,
    input  logic [  BUDGET_W-1:0] env_request_poll,
    input  logic [  BUDGET_W-1:0] env_request_budget,
    input  logic [  BUDGET_W-1:0] env_request_assured_budget,
    input  logic [    BUDGET_W:0] env_request_guaranteed,
    input  logic [  BUDGET_W-1:0] env_request_non_assured,
    input  logic [  BUDGET_W-1:0] env_request_best_effort,
    input  logic [  WEIGHT_W-1:0] env_request_weight,
    input  logic [  BUDGET_W-1:0] env_request_maximum,
    output logic                  proof_pass_start,
    output logic                  proof_map_done,
    output logic                  proof_grant_seen,
    output logic                  proof_extension_seen
);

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
  logic engine_idle;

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
  assign engine_idle = u_dba.pass_idle;
  assign frame_start = env_frame_start && engine_idle;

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
  // Any answer is legal, but it comes exactly four cycles after its sweep.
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
    map_dba_request.maximum = GRANT_WORDS_W'(env_request_maximum[WORDS_BITS-1:0]);
  end

  // FRAME OF THE PASS
  logic rate_low_q;
  logic [END_W-1:0] frame_words;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_low_q <= 1'b0;
    end else if (frame_start) begin
      rate_low_q <= env_rate_low;
    end
  end

  assign frame_words = rate_low_q ? END_W'(FRAME_WORDS_LOW) : END_W'(FRAME_WORDS_FULL);

  // GRANTS HANDED TO PLACEMENT
  // The placement unit's inputs, as the engine drives them.
  logic place_clear;
  logic place_busy;
  logic place_scan;
  logic place_record;
  logic grant_valid;
  logic [ALLOC_IDX_W-1:0] grant_alloc;
  logic [TERM_IDX_W-1:0] grant_terminal;
  logic [GRANT_WORDS_W-1:0] grant_size;
  logic grant_extend;
  logic [GRANT_WORDS_W-1:0] grant_extra;
  logic [OH_W-1:0] overhead;
  logic [WORD_POS_W-1:0] quiet_words;

  assign place_clear = u_dba.u_place.dba_place_clear_start;
  assign place_busy = u_dba.u_place.place_dba_busy;
  assign place_scan = u_dba.u_place.dba_place_scan_start;
  assign place_record = u_dba.u_place.dba_place_record_start;
  assign grant_valid = u_dba.u_place.dba_place_grant_valid_g3;
  assign grant_alloc = u_dba.u_place.dba_place_grant_alloc_g3;
  assign grant_terminal = u_dba.u_place.dba_place_grant_terminal_g3[TERM_IDX_W-1:0];
  assign grant_size = u_dba.u_place.dba_place_grant_size_g3;
  assign grant_extend = u_dba.u_place.dba_place_grant_extend_g3;
  assign grant_extra = u_dba.u_place.dba_place_grant_extra_g3;
  assign overhead = u_dba.u_place.dba_place_overhead;
  assign quiet_words = u_dba.u_place.dba_place_quiet_words;

  // MAP STEPS AS PLACEMENT SEES THEM
  typedef enum logic [2:0] {
    MS_IDLE,
    MS_CLEAR,
    MS_GRANTS,
    MS_SCAN,
    MS_RECORD
  } map_step_e;

  map_step_e step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= MS_IDLE;
    end else if (place_clear) begin
      step_q <= MS_CLEAR;
    end else begin
      unique case (step_q)
        MS_CLEAR: begin
          if (!place_busy) begin
            step_q <= MS_GRANTS;
          end
        end
        MS_GRANTS: begin
          if (place_scan) begin
            step_q <= MS_SCAN;
          end
        end
        MS_SCAN: begin
          if (place_record) begin
            step_q <= MS_RECORD;
          end
        end
        MS_RECORD: begin
          if (!place_busy) begin
            step_q <= MS_IDLE;
          end
        end
        default: begin
          step_q <= step_q;
        end
      endcase
    end
  end

  // TALLY OF THE MAP
  // Words handed to placement plus one overhead for every terminal with
  // words. The quiet window is added at the compare, because the port's plan
  // is still the last pass's in the cycle that starts the clear walk. A
  // window longer than the frame leaves the map empty.
  logic [ALLOCS_PER_PORT-1:0] written_q;
  logic [NUM_TERMS-1:0] opened_q;
  logic [GRANT_WORDS_W-1:0] row_size_q[ALLOCS_PER_PORT];
  logic [TERM_IDX_W-1:0] row_terminal_q[ALLOCS_PER_PORT];
  logic [END_W-1:0] tally_q;
  logic [END_W-1:0] tally_add;
  logic grant_opens;

  assign grant_opens = grant_valid && (grant_size != '0) && !opened_q[grant_terminal];
  assign tally_add = (grant_extend ? END_W'(grant_extra) : END_W'(grant_size)) +
      (grant_opens ? END_W'(overhead) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
      opened_q  <= '0;
      tally_q   <= '0;
    end else if (place_clear) begin
      written_q <= '0;
      opened_q  <= '0;
      tally_q   <= '0;
    end else if (grant_valid) begin
      written_q[grant_alloc] <= 1'b1;
      tally_q <= tally_q + tally_add;
      if (grant_opens) begin
        opened_q[grant_terminal] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (grant_valid) begin
      row_size_q[grant_alloc] <= grant_size;
      row_terminal_q[grant_alloc] <= grant_terminal;
    end
  end

  // LEMMAS ON THE ENGINE
  // The books of the cut, the guaranteed sweep and the fill, each proved on
  // its unit alone, are kept here on the whole engine, with the facts that
  // those proofs assume of the units that drive them.
  localparam int unsigned FL_IDX_W = 6;
  localparam int unsigned SUM_W = 17;
  localparam int unsigned ACC_W = 26;
  localparam int unsigned FILL_ACC_W = 22;

  logic [ALLOCS_PER_PORT-1:0][TERM_IDX_W-1:0] captured_terminal_q;
  logic [ALLOCS_PER_PORT-1:0][FL_IDX_W-1:0] captured_bin_q;
  logic [ALLOCS_PER_PORT-1:0][SUM_W-1:0] captured_guaranteed_q;
  logic [ALLOCS_PER_PORT-1:0][SUM_W-1:0] captured_first_q;

  // Rows as the request sweep writes them
  always_ff @(posedge clk) begin
    if (u_dba.answer_valid_s2) begin
      captured_terminal_q[u_dba.answer_alloc_s2] <= u_dba.answer_row_s2.terminal[TERM_IDX_W-1:0];
      captured_bin_q[u_dba.answer_alloc_s2] <= u_dba.answer_row_s2.bin;
      captured_guaranteed_q[u_dba.answer_alloc_s2] <= u_dba.answer_row_s2.guaranteed;
      captured_first_q[u_dba.answer_alloc_s2] <= u_dba.answer_row_s2.first;
    end
  end

  // Books of the cut, on the rows as they are added
  localparam int unsigned CUT_PARTS = 2 * MAX_FRAMES_LEFT;
  localparam int unsigned CUT_PART_W = FL_IDX_W + 1;
  localparam int unsigned CUT_COUNT_W = TERM_W + 1;
  logic [CUT_PARTS-1:0][SUM_W-1:0] cut_part_sum;
  logic [CUT_PARTS-1:0][CUT_COUNT_W-1:0] cut_part_count;
  logic [NUM_TERMS-1:0][CUT_PART_W-1:0] cut_term_part;
  logic signed [18:0] cut_plan_room;
  logic cut_adding;
  logic cut_scanning;
  logic [ALLOC_IDX_W:0] cut_added;
  logic cut_added_last;
  logic cut_check;
  logic cut_sums_wrong;
  logic cut_counts_wrong;
  logic cut_terminals_wrong;
  logic cut_scan_wrong;
  logic cut_loads_wrong;
  logic cut_fetch_wrong;
  logic cut_fits_wrong;
  logic cut_level_wrong;
  logic cut_left_wrong;
  logic cut_open_wrong;
  logic cut_room_wrong;
  logic cut_books_over_room;

  always_comb begin
    for (int p = 0; p < CUT_PARTS; p++) begin
      cut_part_sum[p]   = u_dba.u_cut.part_sum_q[p];
      cut_part_count[p] = u_dba.u_cut.part_count_q[p];
    end
    for (int t = 0; t < NUM_TERMS; t++) begin
      cut_term_part[t] = u_dba.u_cut.term_part_q[t];
    end
  end

  assign cut_plan_room = $signed(
      19'(u_dba.port_plan.frame_words)
  ) - $signed(
      19'(u_dba.port_plan.quiet_words)
  );

  ask_grant_cut_books #(
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT),
      .NUM_TERMS      (NUM_TERMS),
      .MAX_FRAMES_LEFT(MAX_FRAMES_LEFT)
  ) u_cut_books (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (u_dba.enter_request),
      .add            (u_dba.answer_valid_s2),
      .start          (u_dba.enter_cut),
      .row_terminal   (captured_terminal_q),
      .row_bin        (captured_bin_q),
      .row_guaranteed (captured_guaranteed_q),
      .row_first      (captured_first_q),
      .overhead       (overhead),
      .room           (cut_plan_room),
      .part_sum       (cut_part_sum),
      .part_count     (cut_part_count),
      .term_seen      (u_dba.u_cut.term_seen_q),
      .term_part      (cut_term_part),
      .move_s3        (u_dba.u_cut.move_s3),
      .leave_s3       (u_dba.u_cut.leave_s3),
      .new_part_s3    (u_dba.u_cut.new_part_s3),
      .old_part_s3    (u_dba.u_cut.old_part_s3),
      .fetch_active   (u_dba.u_cut.fetch_active_q),
      .fetch_part     (u_dba.u_cut.fetch_part_q),
      .load_valid     (u_dba.u_cut.load_valid_q),
      .load_part      (u_dba.u_cut.load_part_q),
      .load_sum       (u_dba.u_cut.load_sum_q),
      .load_count     (u_dba.u_cut.load_count_q),
      .scan_valid     (u_dba.u_cut.scan_valid_q),
      .scan_part      (u_dba.u_cut.scan_part_q),
      .scan_sum       (u_dba.u_cut.scan_sum_q),
      .running        (u_dba.u_cut.running_q),
      .cut_busy       (u_dba.cut_busy),
      .cut_fits       (u_dba.cut_fits),
      .cut_level      (u_dba.cut_level),
      .cut_assured    (u_dba.cut_assured),
      .cut_left       (u_dba.cut_left),
      .cut_room       (u_dba.cut_room),
      .cut_open       (u_dba.cut_open),
      .adding         (cut_adding),
      .scanning       (cut_scanning),
      .added          (cut_added),
      .added_last     (cut_added_last),
      .check          (cut_check),
      .sums_wrong     (cut_sums_wrong),
      .counts_wrong   (cut_counts_wrong),
      .terminals_wrong(cut_terminals_wrong),
      .scan_wrong     (cut_scan_wrong),
      .loads_wrong    (cut_loads_wrong),
      .fetch_wrong    (cut_fetch_wrong),
      .fits_wrong     (cut_fits_wrong),
      .level_wrong    (cut_level_wrong),
      .left_wrong     (cut_left_wrong),
      .open_wrong     (cut_open_wrong),
      .room_wrong     (cut_room_wrong),
      .cut_over_room  (cut_books_over_room)
  );

  // Cut of the rows, against the cut unit's results at the sweep start
  logic spec_fits;
  logic [FL_IDX_W-1:0] spec_level;
  logic spec_assured;
  logic [SUM_W-1:0] spec_left;
  logic [NUM_TERMS-1:0] spec_open;
  logic [NUM_TERMS-1:0] spec_seen;
  logic [ALLOCS_PER_PORT-1:0][SUM_W-1:0] spec_expected;
  logic [NUM_TERMS-1:0] spec_funded;
  logic signed [ACC_W-1:0] spec_total;
  logic signed [2*MAX_FRAMES_LEFT:0][ACC_W-1:0] spec_ahead;

  ask_grant_cut_spec #(
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT),
      .NUM_TERMS      (NUM_TERMS),
      .MAX_FRAMES_LEFT(MAX_FRAMES_LEFT)
  ) u_spec (
      .row_terminal  (captured_terminal_q),
      .row_bin       (captured_bin_q),
      .row_guaranteed(captured_guaranteed_q),
      .row_first     (captured_first_q),
      .overhead      (overhead),
      .room          (u_dba.cut_room),
      .spec_fits     (spec_fits),
      .spec_level    (spec_level),
      .spec_assured  (spec_assured),
      .spec_left     (spec_left),
      .spec_open     (spec_open),
      .spec_seen     (spec_seen),
      .spec_expected (spec_expected),
      .spec_funded   (spec_funded),
      .spec_total    (spec_total),
      .spec_ahead    (spec_ahead)
  );

  // The open flags are registered in the cycle that starts the sweep, so the
  // cut is compared a cycle later, before the first grant is formed.
  logic sweep_start;
  logic cut_wrong;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_start <= 1'b0;
    end else begin
      sweep_start <= u_dba.enter_grant;
    end
  end

  assign cut_wrong = u_dba.pass_grant && ((u_dba.cut_fits != spec_fits) || (u_dba.cut_left != spec_left) ||
      (u_dba.cut_open != spec_open) ||
      (!spec_fits && ((u_dba.cut_level != spec_level) || (u_dba.cut_assured != spec_assured))));

  // The sweep reads back the rows the cut was given, and the cut holds
  // while the sweep runs.
  logic row_read_wrong;

  assign row_read_wrong = u_dba.u_grant.grant_valid_g1 && (
      (u_dba.request_ram_rdata.terminal[TERM_IDX_W-1:0] != captured_terminal_q[u_dba.u_grant.grant_alloc_g1]) ||
      (u_dba.request_ram_rdata.bin != captured_bin_q[u_dba.u_grant.grant_alloc_g1]) ||
      (u_dba.request_ram_rdata.guaranteed != captured_guaranteed_q[u_dba.u_grant.grant_alloc_g1]) ||
      (u_dba.request_ram_rdata.first != captured_first_q[u_dba.u_grant.grant_alloc_g1]));

  // What the cut left to hand out
  logic [ALLOCS_PER_PORT-1:0][SUM_W-1:0] cut_expected;
  logic [NUM_TERMS-1:0] cut_funded;
  logic cut_unfunded;
  logic signed [ACC_W-1:0] cut_total;
  logic cut_over_room;

  ask_grant_cut_total #(
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT),
      .NUM_TERMS      (NUM_TERMS)
  ) u_cut_total (
      .row_terminal  (captured_terminal_q),
      .row_bin       (captured_bin_q),
      .row_guaranteed(captured_guaranteed_q),
      .row_first     (captured_first_q),
      .overhead      (overhead),
      .cut_fits      (u_dba.cut_fits),
      .cut_level     (u_dba.cut_level),
      .cut_assured   (u_dba.cut_assured),
      .cut_left      (u_dba.cut_left),
      .cut_open      (u_dba.cut_open),
      .cut_expected  (cut_expected),
      .cut_funded    (cut_funded),
      .cut_unfunded  (cut_unfunded),
      .cut_total     (cut_total)
  );

  assign cut_over_room = u_dba.pass_grant && (cut_unfunded ||
      ((cut_total != '0) && (cut_total > ACC_W'(u_dba.cut_room))));

  // Books of the guaranteed sweep
  logic signed [ACC_W-1:0] sweep_tally;
  logic sweep_books_wrong;
  logic sweep_books_broken;
  logic sweep_over_room;
  logic sweep_grant_twice;
  logic sweep_over_request;
  logic sweep_row_wrong;

  ask_grant_sweep_books #(
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT),
      .NUM_TERMS      (NUM_TERMS)
  ) u_sweep_books (
      .clk               (clk),
      .rst_n             (rst_n),
      .sweep_start       (sweep_start),
      .row_terminal      (captured_terminal_q),
      .row_guaranteed    (captured_guaranteed_q),
      .overhead          (overhead),
      .cut_expected      (cut_expected),
      .cut_funded        (cut_funded),
      .cut_total         (cut_total),
      .grant_valid       (u_dba.grant_valid_g3),
      .grant_alloc       (u_dba.grant_alloc_g3),
      .grant_terminal    (u_dba.grant_terminal_g3[TERM_IDX_W-1:0]),
      .grant_size        (u_dba.grant_size_g3),
      .sweep_left        (u_dba.u_grant.grant_left_q),
      .sweep_opened_last (u_dba.u_grant.grant_opened_last_q),
      .tally             (sweep_tally),
      .books_wrong       (sweep_books_broken),
      .over_room         (sweep_over_room),
      .grant_twice       (sweep_grant_twice),
      .grant_over_request(sweep_over_request),
      .grant_row_wrong   (sweep_row_wrong)
  );

  // The books hold while the sweep runs, and the cut may change once it has
  // ended.
  assign sweep_books_wrong = u_dba.pass_grant && !sweep_start && sweep_books_broken;

  // Books of the fill
  logic [NUM_TERMS-1:0] fill_open;
  logic fill_filling;
  logic fill_books_differ;
  logic fill_reserve_wrong;
  logic fill_room_broken;
  logic fill_over_unmet;
  logic fill_extension_over_room;
  logic fill_extension_wrong;
  logic fill_last_wrong;
  logic fill_map_over_room;

  ask_grant_fill_books #(
      .NUM_TERMS(NUM_TERMS)
  ) u_fill_books (
      .clk                (clk),
      .rst_n              (rst_n),
      .fill_clear         (u_dba.u_share.u_fill.share_fill_clear),
      .overhead           (overhead),
      .frame_words        (u_dba.port_plan.frame_words),
      .quiet_words        (u_dba.port_plan.quiet_words),
      .grant_valid        (u_dba.u_share.u_fill.share_fill_grant_valid),
      .grant_terminal     (u_dba.u_share.u_fill.share_fill_grant_terminal[TERM_IDX_W-1:0]),
      .grant_words        (u_dba.u_share.u_fill.share_fill_grant_words),
      .fill_start         (u_dba.u_share.u_fill.share_fill_start),
      .item_valid_p3      (u_dba.u_share.u_fill.share_fill_item_valid_p3),
      .item_terminal_p3   (u_dba.u_share.u_fill.share_fill_item_terminal_p3[TERM_IDX_W-1:0]),
      .item_unmet_p3      (u_dba.u_share.u_fill.share_fill_item_unmet_p3),
      .fill_words_p3      (u_dba.u_share.u_fill.fill_share_words_p3),
      .extend             (u_dba.u_share.in_extend),
      .extend_words       (u_dba.u_share.u_fill.fill_share_extend_words),
      .extend_size        (u_dba.u_share.u_fill.fill_share_extend_size),
      .extend_terminal    (u_dba.u_share.u_fill.fill_share_extend_terminal[TERM_IDX_W-1:0]),
      .fill_open          (u_dba.u_share.u_fill.open_q[0]),
      .fill_granted       (u_dba.u_share.u_fill.granted_q[0]),
      .fill_reserve       (u_dba.u_share.u_fill.fill_share_reserve),
      .fill_room          (u_dba.u_share.u_fill.room_q),
      .fill_last_valid    (u_dba.u_share.u_fill.last_valid_q),
      .fill_last_words    (u_dba.u_share.u_fill.last_words_q),
      .fill_last_maximum  (u_dba.u_share.u_fill.last_maximum_q),
      .fill_last_terminal (u_dba.u_share.u_fill.last_terminal_q[TERM_IDX_W-1:0]),
      .open               (fill_open),
      .filling            (fill_filling),
      .books_differ       (fill_books_differ),
      .reserve_wrong      (fill_reserve_wrong),
      .room_broken        (fill_room_broken),
      .fill_over_unmet    (fill_over_unmet),
      .extension_over_room(fill_extension_over_room),
      .extension_wrong    (fill_extension_wrong),
      .last_wrong         (fill_last_wrong),
      .map_over_room      (fill_map_over_room)
  );

  // What the fill proof assumes of the share: an item holding words before
  // the fill sits on an open terminal and the granted words stay below
  // 65,536. What the full map rests on: the class steps leave the granted
  // words and overheads within the room, and the full map placed is exactly
  // the granted and filled words with one overhead per open terminal and the
  // extension.
  logic [FILL_ACC_W-1:0] fill_open_overheads;
  logic [FILL_ACC_W-1:0] full_handed_q;
  logic share_held_closed;
  logic share_granted_wide;
  logic share_over_room;
  logic full_tally_wrong;

  always_comb begin
    fill_open_overheads = '0;
    for (int t = 0; t < NUM_TERMS; t++) begin
      if (fill_open[t]) begin
        fill_open_overheads = fill_open_overheads + FILL_ACC_W'(overhead);
      end
    end
  end

  assign share_held_closed = u_dba.u_share.valid_p3 && u_dba.u_share.mode_fill &&
      (u_dba.u_share.got_p3 != '0) && !fill_open[u_dba.u_share.terminal_p3[TERM_IDX_W-1:0]];
  assign share_granted_wide = u_dba.u_share.u_fill.granted_q[0][16];
  assign share_over_room = u_dba.u_share.u_fill.share_fill_start && ($signed(
      u_dba.u_share.u_fill.start_room
  ) < 0) && ((u_dba.u_share.u_fill.port_granted != '0) || (fill_open != '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_handed_q <= '0;
    end else if (u_dba.u_share.u_fill.share_fill_clear) begin
      full_handed_q <= '0;
    end else if (u_dba.u_share.in_extend) begin
      full_handed_q <= FILL_ACC_W'(u_dba.u_share.u_fill.granted_q[0]) +
          FILL_ACC_W'(u_fill_books.filled_q) + fill_open_overheads +
          FILL_ACC_W'(u_dba.u_share.u_fill.fill_share_extend_words);
    end
  end

  assign full_tally_wrong = place_scan && (u_dba.kind_q == MAP_FULL) &&
      (FILL_ACC_W'(tally_q) != full_handed_q);

  // What the share proof assumes of the engine: the rows the share reads
  // are the rows of the request sweep, the tally holds the reservations and
  // sums of those rows and of the guaranteed grants, the divider's quotient
  // is floor(words * 65,536 / weight), and the share starts only after the
  // guaranteed step and runs alone.
  logic [ALLOCS_PER_PORT-1:0][GRANT_WORDS_W-1:0] captured_non_assured_q;
  logic [ALLOCS_PER_PORT-1:0][GRANT_WORDS_W-1:0] captured_best_effort_q;
  logic [ALLOCS_PER_PORT-1:0][WEIGHT_W-1:0] captured_weight_q;
  logic [ALLOCS_PER_PORT-1:0][GRANT_WORDS_W-1:0] captured_maximum_q;
  logic [ALLOCS_PER_PORT-1:0][GRANT_WORDS_W-1:0] captured_granted_q;

  always_ff @(posedge clk) begin
    if (u_dba.answer_valid_s2) begin
      captured_non_assured_q[u_dba.answer_alloc_s2] <= u_dba.answer_class_s2.non_assured;
      captured_best_effort_q[u_dba.answer_alloc_s2] <= u_dba.answer_class_s2.best_effort;
      captured_weight_q[u_dba.answer_alloc_s2] <= u_dba.answer_class_s2.weight;
      captured_maximum_q[u_dba.answer_alloc_s2] <= u_dba.answer_class_s2.maximum;
    end
    if (u_dba.grant_valid_g3) begin
      captured_granted_q[u_dba.grant_alloc_g3] <= u_dba.grant_size_g3;
    end
  end

  logic [NUM_TERMS-1:0] share_granted_terms;
  logic [NUM_TERMS-1:0] share_non_assured_terms;
  logic [NUM_TERMS-1:0] share_best_effort_terms;
  logic [SUM_W-1:0] share_reserve_na;
  logic [SUM_W-1:0] share_reserve_be;
  logic [SUM_W-1:0] share_sum_na;
  logic [SUM_W-1:0] share_sum_be;
  logic [SUM_W-1:0] share_weight_na;
  logic [SUM_W-1:0] share_weight_be;

  ask_grant_share_tally #(
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT),
      .NUM_TERMS      (NUM_TERMS)
  ) u_share_tally (
      .row_terminal     (captured_terminal_q),
      .row_granted      (captured_granted_q),
      .row_non_assured  (captured_non_assured_q),
      .row_best_effort  (captured_best_effort_q),
      .row_weight       (captured_weight_q),
      .overhead         (overhead),
      .granted_terms    (share_granted_terms),
      .non_assured_terms(share_non_assured_terms),
      .best_effort_terms(share_best_effort_terms),
      .reserve_na       (share_reserve_na),
      .reserve_be       (share_reserve_be),
      .sum_na           (share_sum_na),
      .sum_be           (share_sum_be),
      .weight_na        (share_weight_na),
      .weight_be        (share_weight_be)
  );

  logic share_tally_wrong;
  logic share_row_read_wrong;
  logic share_divide_wrong;
  logic share_order_wrong;
  logic [ALLOC_IDX_W-1:0] share_alloc_p1;
  logic guaranteed_ended_q;
  logic [GRANT_WORDS_W-1:0] share_divide_words;
  logic [SUM_W-1:0] share_divide_weight;

  assign share_tally_wrong = u_dba.u_share.in_class && (
      (u_dba.tally_reserve_na != share_reserve_na) || (u_dba.tally_reserve_be != share_reserve_be) ||
      (u_dba.tally_sum_na != share_sum_na) || (u_dba.tally_sum_be != share_sum_be) ||
      (u_dba.tally_weight_na != share_weight_na) || (u_dba.tally_weight_be != share_weight_be) ||
      (u_dba.u_share.dba_share_room != cut_plan_room));

  assign share_alloc_p1 = u_dba.u_share.alloc_p1;
  assign share_row_read_wrong = u_dba.u_share.valid_p1 && (
      (u_dba.request_ram_rdata.terminal[TERM_IDX_W-1:0] != captured_terminal_q[share_alloc_p1]) ||
      (u_dba.request_ram_rdata.guaranteed != captured_guaranteed_q[share_alloc_p1]) ||
      (u_dba.class_ram_rdata.non_assured != captured_non_assured_q[share_alloc_p1]) ||
      (u_dba.class_ram_rdata.best_effort != captured_best_effort_q[share_alloc_p1]) ||
      (u_dba.class_ram_rdata.weight != captured_weight_q[share_alloc_p1]) ||
      (u_dba.class_ram_rdata.maximum != captured_maximum_q[share_alloc_p1]) ||
      (u_dba.u_share.guaranteed_ram_rdata != captured_granted_q[share_alloc_p1]));

  ask_grant_divide_books #(
      .WORDS_W (GRANT_WORDS_W),
      .WEIGHT_W(SUM_W)
  ) u_divide_books (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (u_dba.u_share.divide_start),
      .words         (u_dba.u_share.divide_words),
      .weight        (u_dba.u_share.divide_weight),
      .done          (u_dba.u_share.divide_done),
      .quotient      (u_dba.u_share.divide_quotient),
      .started_words (share_divide_words),
      .started_weight(share_divide_weight),
      .quotient_wrong(share_divide_wrong)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guaranteed_ended_q <= 1'b0;
    end else if (u_dba.enter_request) begin
      guaranteed_ended_q <= 1'b0;
    end else if (u_dba.guaranteed_done) begin
      guaranteed_ended_q <= 1'b1;
    end
  end

  assign share_order_wrong = (u_dba.enter_share && (!guaranteed_ended_q || u_dba.share_busy)) ||
      (u_dba.share_busy && (u_dba.enter_request || u_dba.grant_valid_g3 || u_dba.guaranteed_done));

  // PROPERTIES
  logic over_room;
  logic grant_out_of_step;
  logic grant_twice;
  logic extension_wrong;
  logic scan_early;
  logic scan_busy;
  logic record_out_of_step;
  logic clear_out_of_step;

  assign over_room = (step_q != MS_IDLE) && (step_q != MS_CLEAR) && (tally_q != '0) &&
      (END_W'(quiet_words) + tally_q > frame_words);
  assign grant_out_of_step = grant_valid && (step_q != MS_GRANTS);
  assign grant_twice = grant_valid && !grant_extend && written_q[grant_alloc];
  assign extension_wrong = grant_valid && grant_extend && !(written_q[grant_alloc] &&
      (row_size_q[grant_alloc] != '0) && (row_terminal_q[grant_alloc] == grant_terminal) &&
      ((GRANT_WORDS_W + 1)'(grant_size) ==
       (GRANT_WORDS_W + 1)'(row_size_q[grant_alloc]) + (GRANT_WORDS_W + 1)'(grant_extra)));
  assign scan_early = place_scan && (step_q == MS_GRANTS) && !(&written_q);
  assign scan_busy = place_scan && place_busy;
  assign record_out_of_step = place_record && ((step_q != MS_SCAN) || place_busy);
  assign clear_out_of_step = place_clear && (step_q != MS_IDLE);

  assign proof_pass_start = frame_start;
  assign proof_map_done = dba_tl_done_valid;
  assign proof_grant_seen = grant_valid && (grant_size != '0);
  assign proof_extension_seen = grant_valid && grant_extend;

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

  // ROOM AND STEPS OF EVERY MAP
  always_comb begin
    assert (!(rst_n && over_room));
    assert (!(rst_n && grant_out_of_step));
    assert (!(rst_n && grant_twice));
    assert (!(rst_n && extension_wrong));
    assert (!(rst_n && scan_early));
    assert (!(rst_n && scan_busy));
    assert (!(rst_n && record_out_of_step));
    assert (!(rst_n && clear_out_of_step));
  end

  // REACHABILITY
  always_comb begin
    cover (rst_n && dba_tl_done_valid && (dba_tl_done.kind == MAP_FULL));
    cover (rst_n && grant_valid && grant_extend);
  end
`endif

endmodule
