// One policer lane: trTCM contexts, table port, refill and debit by a color given at stage 7.
module ask_pol_lane
  import ask_pkg::*;
#(
    parameter int unsigned NUM_CONTEXTS = 4096,
    parameter cfg_table_e CFG_TABLE = TBL_POL_CFG,
    parameter cfg_table_e STATE_TABLE = TBL_POL_STATE,
    parameter int unsigned NOTE_W = 1,
    localparam int unsigned CTX_W = (NUM_CONTEXTS > 1) ? $clog2(NUM_CONTEXTS) : 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic     [ NOW_W-1:0] timer_lane_now,
    input  logic                  pol_lane_frame_valid,
    input  logic     [ CTX_W-1:0] pol_lane_frame_context,
    input  logic     [ LEN_W-1:0] pol_lane_frame_length,
    input  logic     [NOTE_W-1:0] pol_lane_frame_note,     // carried to stage 7 for the decision
    input  color_e                pol_lane_debit_s7,
    output logic                  lane_pol_frame_s7,
    output logic     [NOTE_W-1:0] lane_pol_note_s7,
    output logic                  lane_pol_short_c_s7,
    output logic                  lane_pol_short_p_s7,
    output logic                  lane_pol_flag_s7,        // color_aware, or enable of an aggregate
    output logic                  lane_pol_red_drop_s7,
    input  cfg_req_t              csr_lane_cfg_req,
    output cfg_rsp_t              lane_pol_cfg_rsp
);

  localparam int unsigned CFG_ROW_W = $bits(pol_cfg_row_t) - 1;  // fill is not stored
  localparam int unsigned STATE_ROW_W = $bits(pol_state_row_t);
  localparam int unsigned LAST_STAGE = 8;
  localparam int unsigned LAST_REPORT_W = 16;
  localparam int unsigned WHOLE_W = BUCKET_W + 1 - RATE_FRAC_W;  // whole bytes of a refill sum
  localparam int unsigned FRAC_LOW_W = RATE_FRAC_W / 2;
  localparam int unsigned FRAC_HIGH_W = RATE_FRAC_W - FRAC_LOW_W;
  localparam logic [CTX_W-1:0] LAST_CONTEXT = CTX_W'(NUM_CONTEXTS - 1);
  localparam logic [NOW_W-1:0] ELAPSED_MAX = NOW_W'(1) << (NOW_W - 1);

  // Maintenance slots are planned in the cycle before phase 0
  localparam logic [1:0] PHASE_PLAN = 2'd3;

  typedef enum logic [2:0] {
    OP_FRAME = 3'd0,
    OP_REFRESH = 3'd1,
    OP_CFG_WRITE = 3'd2,
    OP_CFG_READ = 3'd3,
    OP_STATE_READ = 3'd4
  } op_kind_e;

  // Newest older op on the same context, by its distance in cycles
  typedef enum logic [2:0] {
    FWD_NONE = 3'd0,
    FWD_AGE2 = 3'd1,
    FWD_AGE4 = 3'd2,
    FWD_AGE6 = 3'd3,
    FWD_AGE8 = 3'd4
  } fwd_e;

  typedef struct packed {
    op_kind_e kind;
    logic [CTX_W-1:0] ctx;
    logic [NOW_W-1:0] stamp;  // the op's cycle t
    logic [LEN_W-1:0] length;
    logic [NOTE_W-1:0] note;
    fwd_e fwd;
  } op_tag_t;

  typedef struct packed {
    logic color_aware;
    logic red_drop;
    logic [BURST_W-1:0] pbs;
    logic [BURST_W-1:0] cbs;
    logic [RATE_W-1:0] pir;
    logic [RATE_W-1:0] cir;
  } cfg_stored_t;

  typedef struct packed {
    logic color_aware;
    logic red_drop;
    logic [BURST_W-1:0] pbs;
    logic [BURST_W-1:0] cbs;
  } cfg_limits_t;

  typedef struct packed {
    logic [BUCKET_W-1:0] tp;
    logic [BUCKET_W-1:0] tc;
  } buckets_t;

  // PHASES
  logic [1:0] phase_now;
  logic       phase_odd;

  assign phase_now = timer_lane_now[1:0];
  assign phase_odd = timer_lane_now[0];

  logic now_high_unused;
  assign now_high_unused = ^timer_lane_now[NOW_W-1:2];

  // CLEAR AFTER RESET
  logic             init_done;
  logic [CTX_W-1:0] clear_context;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done <= 1'b0;
      clear_context <= '0;
    end else if (!init_done) begin
      clear_context <= clear_context + 1'b1;
      if (clear_context == LAST_CONTEXT) begin
        init_done <= 1'b1;
      end
    end
  end

  // TABLE REQUESTS
  pol_cfg_row_t req_row;
  logic         req_ours;
  logic         req_bad;
  logic         req_open;  // seen and not yet acknowledged
  logic         req_taken;  // given a maintenance slot
  logic         req_plan;
  logic         bad_ack;
  logic         rsp_ack;

  assign req_row = pol_cfg_row_t'(csr_lane_cfg_req.data[$bits(pol_cfg_row_t)-1:0]);
  assign req_ours = csr_lane_cfg_req.valid &&
      ((csr_lane_cfg_req.table_id == CFG_TABLE) || (csr_lane_cfg_req.table_id == STATE_TABLE));
  assign req_bad = (csr_lane_cfg_req.index >= CFG_INDEX_W'(NUM_CONTEXTS)) ||
      ((csr_lane_cfg_req.table_id == STATE_TABLE) && csr_lane_cfg_req.write);
  assign req_plan = req_ours && !req_bad && !req_taken && init_done && (phase_now == PHASE_PLAN);
  assign bad_ack = req_ours && req_bad && !req_open && init_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_open  <= 1'b0;
      req_taken <= 1'b0;
    end else if (rsp_ack) begin
      req_open  <= 1'b0;
      req_taken <= 1'b0;
    end else begin
      if (req_ours) begin
        req_open <= 1'b1;
      end
      if (req_plan) begin
        req_taken <= 1'b1;
      end
    end
  end

  // MAINTENANCE PLAN
  // The plan is made one cycle ahead so that the configuration read of the
  // old row can use the idle RAM cycle before the slot.
  logic                 plan_valid;
  op_kind_e             plan_kind;
  logic     [CTX_W-1:0] plan_context;
  op_kind_e             plan_kind_next;
  logic     [CTX_W-1:0] plan_context_next;
  logic     [CTX_W-1:0] walk_context;

  always_comb begin
    plan_kind_next = OP_REFRESH;
    plan_context_next = walk_context;
    if (req_plan) begin
      plan_context_next = csr_lane_cfg_req.index[CTX_W-1:0];
      if (csr_lane_cfg_req.table_id == STATE_TABLE) begin
        plan_kind_next = OP_STATE_READ;
      end else if (csr_lane_cfg_req.write) begin
        plan_kind_next = OP_CFG_WRITE;
      end else begin
        plan_kind_next = OP_CFG_READ;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_valid   <= 1'b0;
      walk_context <= '0;
    end else begin
      plan_valid <= init_done && (phase_now == PHASE_PLAN);
      if (init_done && (phase_now == PHASE_PLAN) && !req_plan) begin
        walk_context <= (walk_context == LAST_CONTEXT) ? '0 : walk_context + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (init_done && (phase_now == PHASE_PLAN)) begin
      plan_kind <= plan_kind_next;
      plan_context <= plan_context_next;
    end
  end

  // ISSUE
  logic    [LAST_STAGE:1] op_valid_s;
  op_tag_t [LAST_STAGE:1] op_tag_s;
  logic                   frame_issue;
  logic                   maint_issue;
  logic                   issue_valid_s0;
  op_tag_t                issue_tag_s0;

  assign frame_issue = pol_lane_frame_valid;
  assign maint_issue = plan_valid;
  assign issue_valid_s0 = frame_issue || maint_issue;

  // FORWARDING MATCH
  logic [CTX_W-1:0] issue_context_s0;
  logic             match_age2;
  logic             match_age4;
  logic             match_age6;
  logic             match_age8;
  fwd_e             issue_fwd_s0;
  logic [NOW_W-1:0] issue_last_s0;

  assign issue_context_s0 = frame_issue ? pol_lane_frame_context : plan_context;
  assign match_age2 = op_valid_s[2] && (op_tag_s[2].ctx == issue_context_s0);
  assign match_age4 = op_valid_s[4] && (op_tag_s[4].ctx == issue_context_s0);
  assign match_age6 = op_valid_s[6] && (op_tag_s[6].ctx == issue_context_s0);
  assign match_age8 = op_valid_s[8] && (op_tag_s[8].ctx == issue_context_s0);

  always_comb begin
    issue_fwd_s0  = FWD_NONE;
    issue_last_s0 = op_tag_s[8].stamp;
    if (match_age2) begin
      issue_fwd_s0  = FWD_AGE2;
      issue_last_s0 = op_tag_s[2].stamp;
    end else if (match_age4) begin
      issue_fwd_s0  = FWD_AGE4;
      issue_last_s0 = op_tag_s[4].stamp;
    end else if (match_age6) begin
      issue_fwd_s0  = FWD_AGE6;
      issue_last_s0 = op_tag_s[6].stamp;
    end else if (match_age8) begin
      issue_fwd_s0 = FWD_AGE8;
    end
  end

  always_comb begin
    issue_tag_s0.kind = frame_issue ? OP_FRAME : plan_kind;
    issue_tag_s0.ctx = issue_context_s0;
    issue_tag_s0.stamp = timer_lane_now;
    issue_tag_s0.length = pol_lane_frame_length;
    issue_tag_s0.note = pol_lane_frame_note;
    issue_tag_s0.fwd = issue_fwd_s0;
  end

  // OP TAGS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_s <= '0;
    end else begin
      op_valid_s <= {op_valid_s[LAST_STAGE-1:1], issue_valid_s0};
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid_s0) begin
      op_tag_s[1] <= issue_tag_s0;
    end
  end

  for (genvar k = 2; k <= LAST_STAGE; k++) begin : g_tag
    always_ff @(posedge clk) begin
      if (op_valid_s[k-1]) begin
        op_tag_s[k] <= op_tag_s[k-1];
      end
    end
  end

  // FINISHED OPS
  // The history shifts on even cycles only, because ops issue on even
  // cycles. The result of the op issued at t is in stage 8 at t + 8 and in
  // history entry j from t + 9 + 2j to t + 10 + 2j.
  logic                 hist_valid;
  logic     [CTX_W-1:0] hist_context;
  logic     [NOW_W-1:0] hist_stamp;
  buckets_t [      2:0] hist_buckets;
  buckets_t             result_buckets_s8;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_valid <= 1'b0;
    end else if (!phase_odd) begin
      hist_valid <= op_valid_s[LAST_STAGE];
    end
  end

  always_ff @(posedge clk) begin
    if (!phase_odd) begin
      hist_context <= op_tag_s[LAST_STAGE].ctx;
      hist_stamp   <= op_tag_s[LAST_STAGE].stamp;
      hist_buckets <= {hist_buckets[1:0], result_buckets_s8};
    end
  end

  // CONFIGURATION RAM
  logic                        cfg_ram_en;
  logic                        cfg_ram_we;
  logic        [    CTX_W-1:0] cfg_ram_addr;
  logic        [CFG_ROW_W-1:0] cfg_ram_wdata;
  cfg_stored_t                 cfg_ram_rdata;

  always_comb begin
    cfg_ram_en = 1'b0;
    cfg_ram_we = 1'b0;
    cfg_ram_addr = issue_context_s0;
    cfg_ram_wdata = '0;
    if (!init_done) begin
      cfg_ram_en   = 1'b1;
      cfg_ram_we   = 1'b1;
      cfg_ram_addr = clear_context;
    end else if (frame_issue) begin
      cfg_ram_en = 1'b1;
    end else if (phase_now == PHASE_PLAN) begin
      cfg_ram_en   = 1'b1;
      cfg_ram_addr = plan_context_next;
    end else if (maint_issue && (plan_kind == OP_CFG_WRITE)) begin
      cfg_ram_en = 1'b1;
      cfg_ram_we = 1'b1;
      cfg_ram_wdata = req_row[CFG_ROW_W-1:0];
    end
  end

  ask_ram_1p #(
      .WIDTH(CFG_ROW_W),
      .DEPTH(NUM_CONTEXTS)
  ) u_cfg_ram (
      .clk  (clk),
      .en   (cfg_ram_en),
      .we   (cfg_ram_we),
      .addr (cfg_ram_addr),
      .wdata(cfg_ram_wdata),
      .rdata(cfg_ram_rdata)
  );

  // STATE RAM
  logic                       state_ram_en;
  logic                       state_ram_we;
  logic           [CTX_W-1:0] state_ram_addr;
  pol_state_row_t             state_ram_wdata;
  pol_state_row_t             state_ram_rdata;
  logic                       writeback_valid;

  // Frame ops write back on phase 3 and maintenance ops on phase 1, so the
  // writes never meet the reads of phases 0 and 2.
  assign writeback_valid = hist_valid && phase_odd;

  always_comb begin
    state_ram_en = 1'b0;
    state_ram_we = 1'b0;
    state_ram_addr = issue_context_s0;
    state_ram_wdata = '0;
    if (!init_done) begin
      state_ram_en   = 1'b1;
      state_ram_we   = 1'b1;
      state_ram_addr = clear_context;
    end else if (issue_valid_s0) begin
      state_ram_en = 1'b1;
    end else if (writeback_valid) begin
      state_ram_en = 1'b1;
      state_ram_we = 1'b1;
      state_ram_addr = hist_context;
      state_ram_wdata.last = hist_stamp;
      state_ram_wdata.tp = hist_buckets[0].tp;
      state_ram_wdata.tc = hist_buckets[0].tc;
    end
  end

  ask_ram_1p #(
      .WIDTH(STATE_ROW_W),
      .DEPTH(NUM_CONTEXTS)
  ) u_state_ram (
      .clk  (clk),
      .en   (state_ram_en),
      .we   (state_ram_we),
      .addr (state_ram_addr),
      .wdata(state_ram_wdata),
      .rdata(state_ram_rdata)
  );

  // STAGE 1
  // A maintenance op read its configuration in the cycle before issue.
  cfg_stored_t             cfg_maint_s1;
  logic        [NOW_W-1:0] fwd_last_s1;
  logic        [NOW_W-1:0] fwd_elapsed_s1;

  always_ff @(posedge clk) begin
    if (issue_valid_s0) begin
      cfg_maint_s1 <= cfg_ram_rdata;
      fwd_last_s1  <= issue_last_s0;
    end
  end

  assign fwd_elapsed_s1 = op_tag_s[1].stamp - fwd_last_s1;

  // STAGE 2 ELAPSED TIME
  // The time since a forwarded op is taken a stage early, so the select of
  // the source follows the difference instead of leading it. With the select
  // ahead of the RAM difference, synthesis put the 32-bit ripple behind a
  // fan-out of 32 and left 232 ps in make pnr-synth-pol.
  cfg_stored_t                cfg_s2;
  pol_state_row_t             state_s2;
  logic           [NOW_W-1:0] fwd_elapsed_s2;
  logic           [NOW_W-1:0] ram_elapsed_s2;
  logic           [NOW_W-1:0] elapsed_raw_s2;
  logic           [NOW_W-1:0] elapsed_s2;

  always_ff @(posedge clk) begin
    if (op_valid_s[1]) begin
      cfg_s2 <= (op_tag_s[1].kind == OP_FRAME) ? cfg_ram_rdata : cfg_maint_s1;
      state_s2 <= state_ram_rdata;
      fwd_elapsed_s2 <= fwd_elapsed_s1;
    end
  end

  assign ram_elapsed_s2 = op_tag_s[2].stamp - state_s2.last;
  assign elapsed_raw_s2 = (op_tag_s[2].fwd == FWD_NONE) ? ram_elapsed_s2 : fwd_elapsed_s2;
  assign elapsed_s2 = (elapsed_raw_s2 > ELAPSED_MAX) ? ELAPSED_MAX : elapsed_raw_s2;

  // STAGES 3 TO 5 MULTIPLY
  cfg_limits_t [       7:3] limits_s;
  buckets_t    [       5:3] stored_s;
  logic        [BUCKET_W:0] tokens_c_s6;
  logic        [BUCKET_W:0] tokens_p_s6;

  always_ff @(posedge clk) begin
    if (op_valid_s[2]) begin
      limits_s[3] <= {cfg_s2.color_aware, cfg_s2.red_drop, cfg_s2.pbs, cfg_s2.cbs};
      stored_s[3] <= {state_s2.tp, state_s2.tc};
    end
  end

  for (genvar k = 4; k <= 7; k++) begin : g_limits
    always_ff @(posedge clk) begin
      if (op_valid_s[k-1]) begin
        limits_s[k] <= limits_s[k-1];
      end
    end
  end

  for (genvar k = 4; k <= 5; k++) begin : g_stored
    always_ff @(posedge clk) begin
      if (op_valid_s[k-1]) begin
        stored_s[k] <= stored_s[k-1];
      end
    end
  end

  ask_pol_mul u_mul_c (
      .clk              (clk),
      .mul_in_valid_s0  (op_valid_s[2]),
      .mul_in_rate_s0   (cfg_s2.cir),
      .mul_in_elapsed_s0(elapsed_s2),
      .mul_in_valid_s1  (op_valid_s[3]),
      .mul_in_valid_s2  (op_valid_s[4]),
      .mul_in_valid_s3  (op_valid_s[5]),
      .mul_out_tokens_s4(tokens_c_s6)
  );

  ask_pol_mul u_mul_p (
      .clk              (clk),
      .mul_in_valid_s0  (op_valid_s[2]),
      .mul_in_rate_s0   (cfg_s2.pir),
      .mul_in_elapsed_s0(elapsed_s2),
      .mul_in_valid_s1  (op_valid_s[3]),
      .mul_in_valid_s2  (op_valid_s[4]),
      .mul_in_valid_s3  (op_valid_s[5]),
      .mul_out_tokens_s4(tokens_p_s6)
  );

  // STAGE 5 FORWARDING SELECT
  // Every forwarding source is known by stage 5, so the select is done here
  // and stage 6 holds only the add. The op two cycles ahead is in stage 7 at
  // that moment and is taken from its unregistered result.
  buckets_t result_s7;
  buckets_t start_far_s5;
  buckets_t start_s5;
  buckets_t start_s6;

  always_comb begin
    unique case (op_tag_s[5].fwd)
      FWD_AGE4: start_far_s5 = hist_buckets[0];
      FWD_AGE6: start_far_s5 = hist_buckets[1];
      FWD_AGE8: start_far_s5 = hist_buckets[2];
      default:  start_far_s5 = stored_s[5];
    endcase
  end

  assign start_s5 = (op_tag_s[5].fwd == FWD_AGE2) ? result_s7 : start_far_s5;

  always_ff @(posedge clk) begin
    if (op_valid_s[5]) begin
      start_s6 <= start_s5;
    end
  end

  // STAGE 6 REFILL SUM
  // The add is a carry select over three blocks: the low and high halves of
  // the fraction and the whole bytes. Written as one 57-bit sum, synthesis
  // built a single ripple chain that missed the clock in the full build, and
  // with two blocks the carry of the fraction still ran on through a chain of
  // gates across the whole bytes. The keep attribute holds each pair of block
  // sums apart so that the carries only select.
  logic [1:0][BUCKET_W-1:0] start_bucket_s6;  // tc, tp
  logic [1:0][  BUCKET_W:0] tokens_s6;
  logic [1:0][  BUCKET_W:0] sum_s6;

  assign start_bucket_s6 = {start_s6.tp, start_s6.tc};
  assign tokens_s6 = {tokens_p_s6, tokens_c_s6};

  for (genvar b = 0; b < 2; b++) begin : g_refill
    logic [ FRAC_LOW_W:0] low;
    (* keep *)logic [FRAC_HIGH_W:0] middle;
    (* keep *)logic [FRAC_HIGH_W:0] middle_carry;
    (* keep *)logic [  WHOLE_W-1:0] whole;
    (* keep *)logic [  WHOLE_W-1:0] whole_carry;
    logic [FRAC_HIGH_W:0] middle_sel;

    // Low fraction
    assign low = {1'b0, start_bucket_s6[b][FRAC_LOW_W-1:0]} + {1'b0, tokens_s6[b][FRAC_LOW_W-1:0]};

    // High fraction, with and without the carry
    assign middle = {1'b0, start_bucket_s6[b][RATE_FRAC_W-1:FRAC_LOW_W]} +
        {1'b0, tokens_s6[b][RATE_FRAC_W-1:FRAC_LOW_W]};
    assign middle_carry = {1'b0, start_bucket_s6[b][RATE_FRAC_W-1:FRAC_LOW_W]} +
        {1'b0, tokens_s6[b][RATE_FRAC_W-1:FRAC_LOW_W]} + 1'b1;
    assign middle_sel = low[FRAC_LOW_W] ? middle_carry : middle;

    // Whole bytes, with and without the carry
    assign whole = WHOLE_W'(start_bucket_s6[b][BUCKET_W-1:RATE_FRAC_W]) +
        tokens_s6[b][BUCKET_W:RATE_FRAC_W];
    assign whole_carry = WHOLE_W'(start_bucket_s6[b][BUCKET_W-1:RATE_FRAC_W]) +
        tokens_s6[b][BUCKET_W:RATE_FRAC_W] + 1'b1;

    assign sum_s6[b] = {
      middle_sel[FRAC_HIGH_W] ? whole_carry : whole,
      middle_sel[FRAC_HIGH_W-1:0],
      low[FRAC_LOW_W-1:0]
    };
  end

  // STAGE 7 CLAMP AND DEBIT
  // The clamp at the bucket size, the debit and the clamp at a new size are
  // computed side by side from the unclamped sum and from the size, and the
  // clamp only picks among them, so no compare waits for another.
  logic     [  BUCKET_W:0] sum_c_s7;
  logic     [  BUCKET_W:0] sum_p_s7;
  logic     [BUCKET_W-1:0] cap_c_s7;
  logic     [BUCKET_W-1:0] cap_p_s7;
  logic                    over_c_s7;
  logic                    over_p_s7;
  buckets_t                refill_s7;
  logic     [BUCKET_W-1:0] frame_bytes_s7;
  logic     [BUCKET_W+1:0] debit_sum_c_s7;
  logic     [BUCKET_W+1:0] debit_sum_p_s7;
  logic     [  BUCKET_W:0] debit_cap_c_s7;
  logic     [  BUCKET_W:0] debit_cap_p_s7;
  logic     [BUCKET_W-1:0] debit_c_s7;
  logic     [BUCKET_W-1:0] debit_p_s7;
  logic                    short_c_s7;
  logic                    short_p_s7;
  buckets_t                debit_full_s7;
  buckets_t                debit_peak_s7;
  logic     [BUCKET_W-1:0] new_cap_c_s7;
  logic     [BUCKET_W-1:0] new_cap_p_s7;
  logic                    above_new_c_s7;
  logic                    above_new_p_s7;
  logic                    frame_s7;

  always_ff @(posedge clk) begin
    if (op_valid_s[6]) begin
      sum_c_s7 <= sum_s6[0];
      sum_p_s7 <= sum_s6[1];
    end
  end

  // Refill
  assign cap_c_s7 = {limits_s[7].cbs, RATE_FRAC_W'(0)};
  assign cap_p_s7 = {limits_s[7].pbs, RATE_FRAC_W'(0)};
  assign over_c_s7 = sum_c_s7 > (BUCKET_W + 1)'(cap_c_s7);
  assign over_p_s7 = sum_p_s7 > (BUCKET_W + 1)'(cap_p_s7);
  assign refill_s7.tc = over_c_s7 ? cap_c_s7 : sum_c_s7[BUCKET_W-1:0];
  assign refill_s7.tp = over_p_s7 ? cap_p_s7 : sum_p_s7[BUCKET_W-1:0];

  // Debit
  assign frame_bytes_s7 = {(BURST_W - LEN_W)'(0), op_tag_s[7].length, RATE_FRAC_W'(0)};
  assign debit_sum_c_s7 = {1'b0, sum_c_s7} - (BUCKET_W + 2)'(frame_bytes_s7);
  assign debit_sum_p_s7 = {1'b0, sum_p_s7} - (BUCKET_W + 2)'(frame_bytes_s7);
  assign debit_cap_c_s7 = {1'b0, cap_c_s7} - {1'b0, frame_bytes_s7};
  assign debit_cap_p_s7 = {1'b0, cap_p_s7} - {1'b0, frame_bytes_s7};
  assign short_c_s7 = over_c_s7 ? debit_cap_c_s7[BUCKET_W] : debit_sum_c_s7[BUCKET_W+1];
  assign short_p_s7 = over_p_s7 ? debit_cap_p_s7[BUCKET_W] : debit_sum_p_s7[BUCKET_W+1];
  assign debit_c_s7 = over_c_s7 ? debit_cap_c_s7[BUCKET_W-1:0] : debit_sum_c_s7[BUCKET_W-1:0];
  assign debit_p_s7 = over_p_s7 ? debit_cap_p_s7[BUCKET_W-1:0] : debit_sum_p_s7[BUCKET_W-1:0];

  // Both debits are ready before the color arrives, which then only selects
  assign debit_full_s7 = {debit_p_s7, debit_c_s7};
  assign debit_peak_s7 = {debit_p_s7, refill_s7.tc};

  // Clamp at new sizes
  assign new_cap_c_s7 = {req_row.cbs, RATE_FRAC_W'(0)};
  assign new_cap_p_s7 = {req_row.pbs, RATE_FRAC_W'(0)};
  assign above_new_c_s7 = over_c_s7 ? (cap_c_s7 > new_cap_c_s7) :
      (sum_c_s7 > (BUCKET_W + 1)'(new_cap_c_s7));
  assign above_new_p_s7 = over_p_s7 ? (cap_p_s7 > new_cap_p_s7) :
      (sum_p_s7 > (BUCKET_W + 1)'(new_cap_p_s7));

  always_comb begin
    result_s7 = refill_s7;
    unique case (op_tag_s[7].kind)
      OP_FRAME: begin
        if (pol_lane_debit_s7 == COLOR_GREEN) begin
          result_s7 = debit_full_s7;
        end else if (pol_lane_debit_s7 == COLOR_YELLOW) begin
          result_s7 = debit_peak_s7;
        end
      end
      OP_CFG_WRITE: begin
        // The request stays on the bus until this op acknowledges it
        if (req_row.fill || above_new_c_s7) begin
          result_s7.tc = new_cap_c_s7;
        end
        if (req_row.fill || above_new_p_s7) begin
          result_s7.tp = new_cap_p_s7;
        end
      end
      default: begin
      end
    endcase
  end

  // To the decision
  assign frame_s7 = op_valid_s[7] && (op_tag_s[7].kind == OP_FRAME);
  assign lane_pol_frame_s7 = frame_s7;
  assign lane_pol_note_s7 = op_tag_s[7].note;
  assign lane_pol_short_c_s7 = short_c_s7;
  assign lane_pol_short_p_s7 = short_p_s7;
  assign lane_pol_flag_s7 = limits_s[7].color_aware;
  assign lane_pol_red_drop_s7 = limits_s[7].red_drop;

  // STAGE 8 RESULT
  always_ff @(posedge clk) begin
    if (op_valid_s[7]) begin
      result_buckets_s8 <= result_s7;
    end
  end

  // TABLE RESPONSE
  logic                  table_op_s7;
  logic [CFG_DATA_W-1:0] rsp_rdata;
  logic                  rsp_error;

  assign table_op_s7 = op_valid_s[7] && (op_tag_s[7].kind != OP_FRAME) &&
      (op_tag_s[7].kind != OP_REFRESH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_ack   <= 1'b0;
      rsp_error <= 1'b0;
    end else begin
      rsp_ack   <= table_op_s7 || bad_ack;
      rsp_error <= bad_ack;
    end
  end

  // Only one table op is in flight, so the read data can be taken early
  always_ff @(posedge clk) begin
    if (op_valid_s[1] && (op_tag_s[1].kind == OP_CFG_READ)) begin
      rsp_rdata <= CFG_DATA_W'(cfg_maint_s1);
    end else if (op_valid_s[7] && (op_tag_s[7].kind == OP_STATE_READ)) begin
      rsp_rdata <= {op_tag_s[7].stamp[LAST_REPORT_W-1:0], result_s7.tp, result_s7.tc};
    end else if (bad_ack) begin
      rsp_rdata <= '0;
    end
  end

  assign lane_pol_cfg_rsp.init_done = init_done;
  assign lane_pol_cfg_rsp.ack = rsp_ack;
  assign lane_pol_cfg_rsp.error = rsp_error;
  assign lane_pol_cfg_rsp.rdata = rsp_rdata;

endmodule
