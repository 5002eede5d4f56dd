// Non-assured, best-effort and fill steps of one port, sweeping the stored requests.
module ask_dba_share
  import ask_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned ALLOCS_PER_PORT = 512,
    parameter int unsigned NUM_TERMS = TERMS_PER_PORT,
    localparam int unsigned ALLOC_IDX_W = $clog2(ALLOCS_PER_PORT),
    localparam int unsigned TALLY_W = 17,
    localparam int unsigned ROOM_W = 19,
    localparam int unsigned OH_W = OVERHEAD_W + 2
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic        [       PORT_W-1:0] dba_share_port,
    input  logic        [  ALLOC_IDX_W-1:0] dba_share_rotate,
    input  logic        [         OH_W-1:0] dba_share_overhead,
    input  logic        [   WORD_POS_W-1:0] dba_share_frame_words,
    input  logic        [   WORD_POS_W-1:0] dba_share_quiet_words,
    input  logic                            dba_share_clear,
    input  logic signed [       ROOM_W-1:0] dba_share_room,
    input  logic                            dba_share_clipped,
    input  logic                            dba_share_guaranteed_valid_g3,
    input  logic        [  ALLOC_IDX_W-1:0] dba_share_guaranteed_alloc_g3,
    input  logic        [       TERM_W-1:0] dba_share_guaranteed_terminal_g3,
    input  logic        [GRANT_WORDS_W-1:0] dba_share_guaranteed_words_g3,
    input  logic                            dba_share_guaranteed_done,
    input  logic        [      TALLY_W-1:0] dba_share_reserve_na,
    input  logic        [      TALLY_W-1:0] dba_share_reserve_be,
    input  logic        [      TALLY_W-1:0] dba_share_sum_na,
    input  logic        [      TALLY_W-1:0] dba_share_sum_be,
    input  logic        [      TALLY_W-1:0] dba_share_weight_na,
    input  logic        [      TALLY_W-1:0] dba_share_weight_be,
    input  logic                            dba_share_start,
    input  logic                            dba_share_place_idle,
    output logic                            share_dba_busy,
    output logic                            share_dba_read_valid,
    output logic        [  ALLOC_IDX_W-1:0] share_dba_read_alloc,
    input  logic        [       TERM_W-1:0] dba_share_terminal_p1,
    input  logic                            dba_share_report_req_p1,
    input  logic        [      TALLY_W-1:0] dba_share_guaranteed_p1,
    input  logic        [GRANT_WORDS_W-1:0] dba_share_non_assured_p1,
    input  logic        [GRANT_WORDS_W-1:0] dba_share_best_effort_p1,
    input  logic        [     WEIGHT_W-1:0] dba_share_weight_p1,
    input  logic        [GRANT_WORDS_W-1:0] dba_share_maximum_p1,
    output logic                            share_dba_grant_valid,
    output logic        [  ALLOC_IDX_W-1:0] share_dba_grant_alloc,
    output logic        [       TERM_W-1:0] share_dba_grant_terminal,
    output logic                            share_dba_grant_report_req,
    output logic        [GRANT_WORDS_W-1:0] share_dba_grant_size,
    output logic                            share_dba_grant_extend,
    output logic        [GRANT_WORDS_W-1:0] share_dba_grant_extra
);

  localparam int unsigned ROWS = NUM_PORTS * ALLOCS_PER_PORT;  // guaranteed grants of every port
  localparam int unsigned ROW_ADDR_W = $clog2(ROWS);
  localparam int unsigned ALLOC_COUNT_W = ALLOC_IDX_W + 1;
  localparam int unsigned SHARE_W = ROOM_W + 2;  // signed, below zero after reservations
  localparam int unsigned FACTOR_W = GRANT_WORDS_W + 16;
  localparam int unsigned PRODUCT_W = WEIGHT_W + FACTOR_W;
  localparam int unsigned NEED_W = TALLY_W + 2;

  typedef enum logic [2:0] {
    SH_IDLE,
    SH_CLASS,
    SH_DIVIDE,
    SH_SWEEP,
    SH_AFTER,
    SH_FILL_WAIT,
    SH_FILL_NEXT,
    SH_EXTEND
  } share_state_e;

  typedef enum logic [1:0] {
    MODE_ALL,
    MODE_ROUND,
    MODE_LAST,
    MODE_FILL
  } sweep_mode_e;

  typedef enum logic {
    CLASS_NA = 1'b0,
    CLASS_BE = 1'b1
  } share_class_e;

  typedef struct packed {
    logic [GRANT_WORDS_W-1:0] guaranteed;
    logic [GRANT_WORDS_W-1:0] non_assured;
    logic [GRANT_WORDS_W-1:0] best_effort;
  } share_row_t;

  typedef struct packed {
    logic [GRANT_WORDS_W-1:0] non_assured;
    logic [GRANT_WORDS_W-1:0] best_effort;
  } class_words_t;

  // WORDS LEFT AFTER THE GUARANTEED STEP
  // The room less the guaranteed words and the overheads of the terminals
  // that the guaranteed sweep opened, kept with the clip of each port.
  logic [TALLY_W-1:0] guaranteed_sum_q;
  logic [TALLY_W-1:0] guaranteed_reserve;
  logic signed [SHARE_W-1:0] left_q[NUM_PORTS];
  logic [NUM_PORTS-1:0] clipped_q;
  logic signed [SHARE_W-1:0] port_left;
  logic port_clipped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guaranteed_sum_q <= '0;
      clipped_q <= '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        left_q[p] <= '0;
      end
    end else begin
      if (dba_share_clear) begin
        guaranteed_sum_q <= '0;
      end else if (dba_share_guaranteed_valid_g3) begin
        guaranteed_sum_q <= guaranteed_sum_q + TALLY_W'(dba_share_guaranteed_words_g3);
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (dba_share_guaranteed_done && (dba_share_port == PORT_W'(p))) begin
          left_q[p] <= SHARE_W'(dba_share_room) - $signed(
              SHARE_W'(guaranteed_sum_q)
          ) - $signed(
              SHARE_W'(guaranteed_reserve)
          );
          clipped_q[p] <= dba_share_clipped;
        end
      end
    end
  end

  always_comb begin
    port_left = left_q[0];
    port_clipped = clipped_q[0];
    for (int p = 1; p < NUM_PORTS; p++) begin
      if (dba_share_port == PORT_W'(p)) begin
        port_left = left_q[p];
        port_clipped = clipped_q[p];
      end
    end
  end

  // STEP SEQUENCER
  share_state_e state_q;
  sweep_mode_e mode_q;
  share_class_e class_q;
  logic second_round_q;
  logic signed [SHARE_W-1:0] base_q;  // words before the class reservation, then left by the class
  logic [GRANT_WORDS_W-1:0] round_words_q;  // R' of the round or left for the last sweep
  logic [TALLY_W-1:0] given_q;
  logic [TALLY_W-1:0] weight_next_q;
  logic [FACTOR_W-1:0] factor_q;
  logic signed [SHARE_W-1:0] class_share;
  logic [TALLY_W-1:0] class_sum;
  logic [TALLY_W-1:0] class_weight;
  logic class_none;
  logic class_fits;
  logic sweep_start;
  logic sweep_drained;
  logic divide_start;
  logic [GRANT_WORDS_W-1:0] divide_words;
  logic [TALLY_W-1:0] divide_weight;
  logic divide_busy;
  logic divide_done;
  logic [FACTOR_W-1:0] divide_quotient;
  logic [GRANT_WORDS_W-1:0] round_left;
  logic fill_start;
  logic fill_next_start;
  logic fill_has_room;
  logic na_met_q;  // every non-assured request met, or none
  logic [GRANT_WORDS_W-1:0] extend_words;
  logic [GRANT_WORDS_W-1:0] last_left_q;

  logic in_class;
  logic in_divide;
  logic in_sweep;
  logic in_after;
  logic in_fill_wait;
  logic in_fill_next;
  logic in_extend;
  logic fill_final;
  logic mode_round;
  logic mode_last;
  logic mode_fill;

  assign in_class = state_q == SH_CLASS;
  assign in_divide = state_q == SH_DIVIDE;
  assign in_sweep = state_q == SH_SWEEP;
  assign in_after = state_q == SH_AFTER;
  assign in_fill_wait = state_q == SH_FILL_WAIT;
  assign in_fill_next = state_q == SH_FILL_NEXT;
  assign in_extend = state_q == SH_EXTEND;
  assign mode_round = mode_q == MODE_ROUND;
  assign mode_last = mode_q == MODE_LAST;
  assign mode_fill = mode_q == MODE_FILL;
  assign fill_final = mode_fill && (class_q == CLASS_BE);

  assign class_sum = (class_q == CLASS_BE) ? dba_share_sum_be : dba_share_sum_na;
  assign class_weight = (class_q == CLASS_BE) ? dba_share_weight_be : dba_share_weight_na;
  assign class_share = base_q - $signed(
      SHARE_W'((class_q == CLASS_BE) ? dba_share_reserve_be : dba_share_reserve_na)
  );
  assign class_none = (class_share <= 0) || (class_sum == '0);
  assign class_fits = $signed(SHARE_W'(class_sum)) <= class_share;
  assign round_left = round_words_q - GRANT_WORDS_W'(given_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SH_IDLE;
      mode_q <= MODE_ALL;
      class_q <= CLASS_NA;
      second_round_q <= 1'b0;
      na_met_q <= 1'b0;
      base_q <= '0;
      round_words_q <= '0;
      factor_q <= '0;
    end else begin
      unique case (state_q)
        SH_IDLE: begin
          if (dba_share_start) begin
            state_q <= SH_CLASS;
            class_q <= CLASS_NA;
            base_q  <= port_left;
          end
        end
        SH_CLASS: begin
          second_round_q <= 1'b0;
          if (class_q == CLASS_NA) begin
            na_met_q <= class_none ? (class_sum == '0) : class_fits;
          end
          if (class_none) begin
            // Nothing is given, and a share below zero carries on to the next class.
            base_q <= class_share;
            if (class_q == CLASS_NA) begin
              class_q <= CLASS_BE;
            end else begin
              state_q <= SH_FILL_WAIT;
            end
          end else if (class_fits) begin
            mode_q <= MODE_ALL;
            round_words_q <= GRANT_WORDS_W'(class_share);
            state_q <= SH_SWEEP;
          end else begin
            mode_q <= MODE_ROUND;
            round_words_q <= GRANT_WORDS_W'(class_share);
            state_q <= SH_DIVIDE;
          end
        end
        SH_DIVIDE: begin
          if (divide_done) begin
            factor_q <= divide_quotient;
            state_q  <= SH_SWEEP;
          end
        end
        SH_SWEEP: begin
          if (sweep_drained) begin
            if (!mode_fill) begin
              state_q <= SH_AFTER;
            end else if (class_q == CLASS_NA) begin
              class_q <= CLASS_BE;
              state_q <= SH_FILL_NEXT;
            end else begin
              state_q <= SH_EXTEND;
            end
          end
        end
        SH_AFTER: begin
          if (mode_round && !second_round_q) begin
            second_round_q <= 1'b1;
            round_words_q <= round_left;
            state_q <= SH_DIVIDE;
          end else if (mode_round) begin
            mode_q <= MODE_LAST;
            round_words_q <= round_left;
            state_q <= SH_SWEEP;
          end else begin
            base_q <= mode_last ? $signed(SHARE_W'(last_left_q)) : $signed(SHARE_W'(round_left));
            if (class_q == CLASS_NA) begin
              class_q <= CLASS_BE;
              state_q <= SH_CLASS;
            end else begin
              state_q <= SH_FILL_WAIT;
            end
          end
        end
        SH_FILL_WAIT: begin
          // The port's totals are cleared by the placement walk before the fill adds to them.
          // The first fill sweep is left out when no guaranteed or non-assured word can be
          // missing, or when there is no room to give.
          if (dba_share_place_idle) begin
            mode_q  <= MODE_FILL;
            class_q <= ((port_clipped || !na_met_q) && fill_has_room) ? CLASS_NA : CLASS_BE;
            state_q <= SH_SWEEP;
          end
        end
        SH_FILL_NEXT: begin
          state_q <= SH_SWEEP;
        end
        SH_EXTEND: begin
          state_q <= SH_IDLE;
        end
        default: begin
          state_q <= SH_IDLE;
        end
      endcase
    end
  end

  assign sweep_start = (in_class && !class_none && class_fits) || (in_divide && divide_done) ||
      (in_after && mode_round && second_round_q) || fill_start || fill_next_start;
  assign fill_start = in_fill_wait && dba_share_place_idle;
  assign fill_next_start = in_fill_next;
  assign divide_start = (in_class && !class_none && !class_fits) ||
      (in_after && mode_round && !second_round_q);
  assign divide_words = in_class ? GRANT_WORDS_W'(class_share) : round_left;
  assign divide_weight = in_class ? class_weight : weight_next_q;
  assign share_dba_busy = state_q != SH_IDLE;

  ask_dba_divide #(
      .WORDS_W (GRANT_WORDS_W),
      .WEIGHT_W(TALLY_W)
  ) u_divide (
      .clk                  (clk),
      .rst_n                (rst_n),
      .share_divide_start   (divide_start),
      .share_divide_words   (divide_words),
      .share_divide_weight  (divide_weight),
      .divide_share_busy    (divide_busy),
      .divide_share_done    (divide_done),
      .divide_share_quotient(divide_quotient)
  );

  // SWEEP IN SERVING ORDER
  logic sweep_active_q;
  logic [ALLOC_COUNT_W-1:0] sweep_count_q;
  logic issue_p0;
  logic valid_p1;
  logic valid_p2;
  logic valid_p3;
  logic valid_p4;
  logic [ALLOC_IDX_W-1:0] alloc_p0;
  logic [ALLOC_IDX_W-1:0] alloc_p1;

  logic [ALLOC_IDX_W-1:0] order_p0;

  assign issue_p0 = sweep_active_q && !sweep_count_q[ALLOC_IDX_W];
  assign order_p0 = dba_share_rotate + sweep_count_q[ALLOC_IDX_W-1:0];

  for (genvar b = 0; b < ALLOC_IDX_W; b++) begin : g_reverse
    assign alloc_p0[b] = order_p0[ALLOC_IDX_W-1-b];
  end

  assign sweep_drained = !sweep_active_q && !valid_p1 && !valid_p2 && !valid_p3 && !valid_p4 &&
      !sweep_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active_q <= 1'b0;
      sweep_count_q <= '0;
      valid_p1 <= 1'b0;
      valid_p2 <= 1'b0;
      valid_p3 <= 1'b0;
      valid_p4 <= 1'b0;
    end else begin
      if (sweep_start) begin
        sweep_active_q <= 1'b1;
        sweep_count_q  <= '0;
      end else if (issue_p0) begin
        sweep_count_q <= sweep_count_q + 1'b1;
      end else begin
        sweep_active_q <= 1'b0;
      end
      valid_p1 <= issue_p0;
      valid_p2 <= valid_p1;
      valid_p3 <= valid_p2;
      valid_p4 <= valid_p3;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_p0) begin
      alloc_p1 <= alloc_p0;
    end
  end

  assign share_dba_read_valid = issue_p0;
  assign share_dba_read_alloc = alloc_p0;

  // GRANTS SO FAR
  // Guaranteed grants are kept for every port, since all fallback maps are
  // built first. Class words are kept for the port in hand only, and a class
  // reads as zero until its first sweep has written every row of the port.
  logic [GRANT_WORDS_W-1:0] guaranteed_ram_rdata;
  class_words_t class_ram_rdata;
  logic [ALLOC_IDX_W-1:0] alloc_p4;
  logic na_live_q;
  logic be_live_q;
  class_words_t class_words_p4;


  ask_ram_1p #(
      .WIDTH(GRANT_WORDS_W),
      .DEPTH(ROWS)
  ) u_guaranteed_ram (
      .clk(clk),
      .en(dba_share_guaranteed_valid_g3 || issue_p0),
      .we(dba_share_guaranteed_valid_g3),
      .addr (dba_share_guaranteed_valid_g3 ?
          ROW_ADDR_W'({dba_share_port, dba_share_guaranteed_alloc_g3}) :
          ROW_ADDR_W'({dba_share_port, alloc_p0})),
      .wdata(dba_share_guaranteed_words_g3),
      .rdata(guaranteed_ram_rdata)
  );

  ask_ram_2p #(
      .WIDTH($bits(class_words_t)),
      .DEPTH(ALLOCS_PER_PORT)
  ) u_class_words_ram (
      .clk  (clk),
      .ren  (issue_p0),
      .raddr(alloc_p0),
      .rdata(class_ram_rdata),
      .wen  (valid_p4 && (!mode_fill || (class_q == CLASS_NA))),
      .waddr(alloc_p4),
      .wdata(class_words_p4)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      na_live_q <= 1'b0;
      be_live_q <= 1'b0;
    end else if (dba_share_start) begin
      na_live_q <= 1'b0;
      be_live_q <= 1'b0;
    end else if (in_after) begin
      if (class_q == CLASS_NA) begin
        na_live_q <= 1'b1;
      end else begin
        be_live_q <= 1'b1;
      end
    end else if (in_fill_next) begin
      na_live_q <= 1'b1;
      be_live_q <= 1'b1;
    end
  end

  // ITEM REGISTERS
  // The weighted share floor(weight * k / 65536) is taken in two halves of k:
  // both 8 x 16 products are formed from the RAM data, and their sum in the
  // next stage, so the multiply is split over two cycles without a stage of
  // its own.
  logic [WEIGHT_W+15:0] weighted_high_p1;
  logic [WEIGHT_W+15:0] weighted_low_p1;
  logic [WEIGHT_W+15:0] weighted_high_p2;
  logic [WEIGHT_W+15:0] weighted_low_p2;

  assign weighted_high_p1 = (WEIGHT_W + 16)'(dba_share_weight_p1) *
      (WEIGHT_W + 16)'(factor_q[FACTOR_W-1:16]);
  assign weighted_low_p1 = (WEIGHT_W + 16)'(dba_share_weight_p1) * (WEIGHT_W + 16)'(factor_q[15:0]);

  logic [ALLOC_IDX_W-1:0] alloc_p2;
  logic [TERM_W-1:0] terminal_p2;
  logic report_req_p2;
  logic [TALLY_W-1:0] guaranteed_p2;
  logic [GRANT_WORDS_W-1:0] non_assured_p2;
  logic [GRANT_WORDS_W-1:0] best_effort_p2;
  logic [WEIGHT_W-1:0] weight_p2;
  logic [GRANT_WORDS_W-1:0] maximum_p2;
  share_row_t row_p2;

  always_ff @(posedge clk) begin
    if (valid_p1) begin
      alloc_p2 <= alloc_p1;
      terminal_p2 <= dba_share_terminal_p1;
      report_req_p2 <= dba_share_report_req_p1;
      guaranteed_p2 <= dba_share_guaranteed_p1;
      non_assured_p2 <= dba_share_non_assured_p1;
      best_effort_p2 <= dba_share_best_effort_p1;
      weight_p2 <= dba_share_weight_p1;
      maximum_p2 <= dba_share_maximum_p1;
      weighted_high_p2 <= weighted_high_p1;
      weighted_low_p2 <= weighted_low_p1;
      row_p2 <= '{
          guaranteed: guaranteed_ram_rdata,
          non_assured: na_live_q ? class_ram_rdata.non_assured : '0,
          best_effort: be_live_q ? class_ram_rdata.best_effort : '0
      };
    end
  end

  // Need of the class, weighted share and the unmet words for the fill
  logic [GRANT_WORDS_W-1:0] request_p2;
  logic [GRANT_WORDS_W-1:0] need_p2;
  logic signed [NEED_W-1:0] unmet_raw_p2;
  logic [GRANT_WORDS_W-1:0] got_p2;
  logic [TALLY_W-1:0] unmet_p2;
  logic [PRODUCT_W-17:0] weighted_p2;

  assign request_p2 = (class_q == CLASS_BE) ? best_effort_p2 : non_assured_p2;
  assign need_p2 = request_p2 - ((class_q == CLASS_BE) ? row_p2.best_effort : row_p2.non_assured);
  assign got_p2 = row_p2.guaranteed + row_p2.non_assured + row_p2.best_effort;

  // One six-operand sum, then a clamp to zero and to the saturated width.
  // The first fill sweep leaves best effort out.
  logic [GRANT_WORDS_W-1:0] unmet_best_effort_p2;
  logic [GRANT_WORDS_W-1:0] unmet_best_effort_got_p2;

  assign unmet_best_effort_p2 = (class_q == CLASS_BE) ? best_effort_p2 : '0;
  assign unmet_best_effort_got_p2 = (class_q == CLASS_BE) ? row_p2.best_effort : '0;
  assign unmet_raw_p2 = $signed(
      NEED_W'(guaranteed_p2) + NEED_W'(non_assured_p2) +
      NEED_W'(unmet_best_effort_p2) - NEED_W'(row_p2.guaranteed) - NEED_W'(row_p2.non_assured) -
      NEED_W'(unmet_best_effort_got_p2)
  );
  assign unmet_p2 = unmet_raw_p2[NEED_W-1] ? '0 :
      ((unmet_raw_p2[NEED_W-2:TALLY_W] != '0) ? '1 : TALLY_W'(unmet_raw_p2));

  assign weighted_p2 = weighted_high_p2 + (PRODUCT_W - 16)'(weighted_low_p2[WEIGHT_W+15:16]);

  logic [ALLOC_IDX_W-1:0] alloc_p3;
  logic [TERM_W-1:0] terminal_p3;
  logic report_req_p3;
  logic [WEIGHT_W-1:0] weight_p3;
  logic [GRANT_WORDS_W-1:0] maximum_p3;
  logic [GRANT_WORDS_W-1:0] need_p3;
  logic [TALLY_W-1:0] unmet_p3;
  logic [PRODUCT_W-17:0] weighted_p3;
  share_row_t row_p3;
  logic [GRANT_WORDS_W-1:0] got_p3;

  always_ff @(posedge clk) begin
    if (valid_p2) begin
      alloc_p3 <= alloc_p2;
      terminal_p3 <= terminal_p2;
      report_req_p3 <= report_req_p2;
      weight_p3 <= weight_p2;
      maximum_p3 <= maximum_p2;
      need_p3 <= need_p2;
      unmet_p3 <= unmet_p2;
      weighted_p3 <= weighted_p2;
      row_p3 <= row_p2;
      got_p3 <= got_p2;
    end
  end

  // WORDS GIVEN TO THE ITEM
  logic [GRANT_WORDS_W-1:0] add_p3;
  logic [GRANT_WORDS_W-1:0] fill_words_p3;


  always_comb begin
    unique case (mode_q)
      MODE_ALL: add_p3 = need_p3;
      MODE_ROUND:
      add_p3 = ((PRODUCT_W - 16)'(need_p3) < weighted_p3) ? need_p3 : GRANT_WORDS_W'(weighted_p3);
      MODE_LAST: add_p3 = (need_p3 < last_left_q) ? need_p3 : last_left_q;
      default: add_p3 = '0;
    endcase
  end

  // Loaded in every cycle outside a sweep, which holds the value of the start cycle, so the
  // class compare that starts a sweep does not reach this register.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_left_q <= '0;
    end else if (!in_sweep) begin
      last_left_q <= round_left;
    end else if (valid_p3 && mode_last) begin
      last_left_q <= last_left_q - add_p3;
    end
  end

  logic [TERM_W-1:0] terminal_p4;
  logic report_req_p4;
  logic [GRANT_WORDS_W-1:0] maximum_p4;
  logic [GRANT_WORDS_W-1:0] add_p4;
  logic [GRANT_WORDS_W-1:0] total_p4;
  logic met_p4;
  logic short_p4;
  logic [WEIGHT_W-1:0] weight_p4;

  // WORDS WITH THE FILL
  // The class words and the total are summed with each word count the fill can give, and the
  // fill's flags only select. Summed with the fill's result, they had a second carry chain
  // behind the fill's room subtraction.
  typedef enum logic [1:0] {
    FILL_NONE,
    FILL_OPEN_ROOM,
    FILL_OPENED_ROOM,
    FILL_UNMET
  } fill_choice_e;

  logic [GRANT_WORDS_W-1:0] fill_room_p3;
  logic [GRANT_WORDS_W-1:0] fill_opened_room_p3;
  logic fill_take_p3;
  logic fill_open_p3;
  logic fill_cut_p3;
  logic [3:0] fill_pick_p3;  // one-hot by fill_choice_e
  logic [3:0][GRANT_WORDS_W-1:0] fill_words_choice_p3;
  logic [3:0][GRANT_WORDS_W-1:0] na_with_fill_p3;
  logic [3:0][GRANT_WORDS_W-1:0] total_with_fill_p3;
  logic [GRANT_WORDS_W-1:0] na_filled_p3;
  logic [GRANT_WORDS_W-1:0] total_filled_p3;

  assign fill_opened_room_p3 = fill_room_p3 - GRANT_WORDS_W'(dba_share_overhead);
  assign fill_words_choice_p3[FILL_NONE] = '0;
  assign fill_words_choice_p3[FILL_OPEN_ROOM] = fill_room_p3;
  assign fill_words_choice_p3[FILL_OPENED_ROOM] = fill_opened_room_p3;
  assign fill_words_choice_p3[FILL_UNMET] = GRANT_WORDS_W'(unmet_p3);

  assign fill_pick_p3[FILL_NONE] = !fill_take_p3;
  assign fill_pick_p3[FILL_OPEN_ROOM] = fill_take_p3 && fill_cut_p3 && fill_open_p3;
  assign fill_pick_p3[FILL_OPENED_ROOM] = fill_take_p3 && fill_cut_p3 && !fill_open_p3;
  assign fill_pick_p3[FILL_UNMET] = fill_take_p3 && !fill_cut_p3;

  always_comb begin
    na_filled_p3 = '0;
    total_filled_p3 = '0;
    for (int c = 0; c < 4; c++) begin
      na_with_fill_p3[c] = row_p3.non_assured + fill_words_choice_p3[c];
      total_with_fill_p3[c] = got_p3 + fill_words_choice_p3[c];
      na_filled_p3 |= na_with_fill_p3[c] & {GRANT_WORDS_W{fill_pick_p3[c]}};
      total_filled_p3 |= total_with_fill_p3[c] & {GRANT_WORDS_W{fill_pick_p3[c]}};
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p3) begin
      alloc_p4 <= alloc_p3;
      terminal_p4 <= terminal_p3;
      report_req_p4 <= report_req_p3 && (row_p3.guaranteed != '0);
      maximum_p4 <= maximum_p3;
      weight_p4 <= weight_p3;
      add_p4 <= add_p3;
      total_p4 <= total_filled_p3;
      met_p4 <= add_p3 == need_p3;
      short_p4 <= TALLY_W'(fill_words_p3) != unmet_p3;
      // The first fill sweep adds its words to the non-assured class words.
      class_words_p4 <= '{
          non_assured:
          (
          class_q != CLASS_NA
          ) ?
          row_p3.non_assured
          : (
          mode_fill ? na_filled_p3 : row_p3.non_assured + add_p3
          ),
          best_effort: row_p3.best_effort + ((class_q == CLASS_BE) ? add_p3 : '0)
      };
    end
  end

  // CLASS TOTALS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      given_q <= '0;
      weight_next_q <= '0;
    end else if (sweep_start) begin
      given_q <= '0;
      weight_next_q <= '0;
    end else if (valid_p4 && !mode_fill) begin
      given_q <= given_q + TALLY_W'(add_p4);
      if (!met_p4) begin
        weight_next_q <= weight_next_q + TALLY_W'(weight_p4);
      end
    end
  end

  // FILL
  logic [GRANT_WORDS_W-1:0] extend_size;
  logic [ALLOC_IDX_W-1:0] extend_alloc;
  logic [TERM_W-1:0] extend_terminal;
  logic extend_report_req;
  logic class_grant_valid;

  assign class_grant_valid = valid_p4 && !mode_fill;

  ask_dba_fill #(
      .NUM_PORTS      (NUM_PORTS),
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT),
      .NUM_TERMS      (NUM_TERMS)
  ) u_fill (
      .clk(clk),
      .rst_n(rst_n),
      .share_fill_port(dba_share_port),
      .share_fill_overhead(dba_share_overhead),
      .share_fill_clear(dba_share_clear),
      .share_fill_grant_valid(dba_share_guaranteed_valid_g3 || class_grant_valid),
      .share_fill_grant_terminal    (dba_share_guaranteed_valid_g3 ?
          dba_share_guaranteed_terminal_g3 : terminal_p4),
      .share_fill_grant_words       (dba_share_guaranteed_valid_g3 ?
          dba_share_guaranteed_words_g3 : add_p4),
      .share_fill_start(fill_start),
      .share_fill_sweep_start(fill_start || fill_next_start),
      .share_fill_frame_words(dba_share_frame_words),
      .share_fill_quiet_words(dba_share_quiet_words),
      .share_fill_item_terminal_p2(terminal_p2),
      .share_fill_item_valid_p3(valid_p3 && mode_fill),
      .share_fill_item_terminal_p3(terminal_p3),
      .share_fill_item_unmet_p3(unmet_p3),
      .fill_share_words_p3(fill_words_p3),
      .fill_share_room(fill_room_p3),
      .fill_share_take_p3(fill_take_p3),
      .fill_share_open_p3(fill_open_p3),
      .fill_share_cut_p3(fill_cut_p3),
      .share_fill_item_valid_p4(valid_p4 && fill_final),
      .share_fill_item_alloc_p4(alloc_p4),
      .share_fill_item_terminal_p4(terminal_p4),
      .share_fill_item_report_req_p4(report_req_p4),
      .share_fill_item_words_p4(total_p4),
      .share_fill_item_maximum_p4(maximum_p4),
      .share_fill_item_short_p4(short_p4),
      .fill_share_extend_words(extend_words),
      .fill_share_extend_alloc(extend_alloc),
      .fill_share_extend_terminal(extend_terminal),
      .fill_share_extend_report_req(extend_report_req),
      .fill_share_extend_size(extend_size),
      .fill_share_reserve(guaranteed_reserve),
      .fill_share_has_room(fill_has_room)
  );

  // FULL GRANTS TO PLACEMENT
  // Every row of the port is written by the second fill sweep, and the
  // extension rewrites one of them and adds its words to the terminal's total.
  logic extend_now;

  assign extend_now = in_extend && (extend_words != '0);
  assign share_dba_grant_valid = (valid_p4 && fill_final) || extend_now;
  assign share_dba_grant_alloc = extend_now ? extend_alloc : alloc_p4;
  assign share_dba_grant_terminal = extend_now ? extend_terminal : terminal_p4;
  assign share_dba_grant_report_req = extend_now ? extend_report_req : report_req_p4;
  assign share_dba_grant_size = extend_now ? extend_size : total_p4;
  assign share_dba_grant_extend = extend_now;
  assign share_dba_grant_extra = extend_words;

  // The fraction of the weighted share is dropped by the rounding
  logic share_unused;
  assign share_unused = ^{divide_busy, weighted_low_p2[15:0]};

endmodule
