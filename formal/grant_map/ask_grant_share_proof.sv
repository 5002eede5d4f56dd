// Proof harness for the class steps of one port: class words within their shares, requests and weights.
module ask_grant_share_proof
  import ask_pkg::*;
#(
    parameter int unsigned ALLOCS_PER_PORT = 2,
    parameter int unsigned NUM_TERMS = 2,
    parameter int unsigned WORDS_BITS = 3,  // width of G, N, B and the guaranteed grant offered
    parameter int unsigned WEIGHT_BITS = 2,
    parameter int unsigned OVERHEAD_BITS = 2,
    parameter int unsigned FRAME_BITS = 6,  // width of the frame and quiet window offered
    localparam int unsigned ALLOC_IDX_W = $clog2(ALLOCS_PER_PORT),
    localparam int unsigned TERM_IDX_W = $clog2(NUM_TERMS),
    localparam int unsigned TALLY_W = 17,
    localparam int unsigned ROOM_W = 19,
    localparam int unsigned SHARE_W = ROOM_W + 2,
    localparam int unsigned OH_W = OVERHEAD_W + 2,
    localparam int unsigned FACTOR_W = GRANT_WORDS_W + 16,
    localparam int unsigned ACC_W = 22
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        env_clear,
    input logic                                        env_grant,
    input logic                                        env_done,
    input logic                                        env_start,
    input logic                                        env_place_idle,
    input logic [    ALLOC_IDX_W-1:0]                  env_rotate,
    input logic [  OVERHEAD_BITS-1:0]                  env_overhead,
    input logic [     FRAME_BITS-1:0]                  env_frame_words,
    input logic [     FRAME_BITS-1:0]                  env_quiet_words,
    input logic [ALLOCS_PER_PORT-1:0][ TERM_IDX_W-1:0] env_row_terminal,
    input logic [ALLOCS_PER_PORT-1:0]                  env_row_report_req,
    input logic [ALLOCS_PER_PORT-1:0][ WORDS_BITS-1:0] env_row_guaranteed,
    input logic [ALLOCS_PER_PORT-1:0][ WORDS_BITS-1:0] env_row_non_assured,
    input logic [ALLOCS_PER_PORT-1:0][ WORDS_BITS-1:0] env_row_best_effort,
    input logic [ALLOCS_PER_PORT-1:0][WEIGHT_BITS-1:0] env_row_weight,
    input logic [ALLOCS_PER_PORT-1:0][   WORDS_BITS:0] env_row_maximum,
    input logic [ALLOCS_PER_PORT-1:0][ WORDS_BITS-1:0] env_row_granted,
    output logic                                       proof_map_done,
    output logic                                       proof_round_seen,
    output logic                                       proof_extension_seen
);

  localparam int unsigned ALLOCS = ALLOCS_PER_PORT;
  localparam logic [ALLOC_IDX_W:0] LAST_ALLOC = (ALLOC_IDX_W + 1)'(ALLOCS - 1);

  // ENGINE STAND-IN
  // A pass clears the port, hands out one guaranteed grant for every ID in
  // index order with any gaps, ends the guaranteed step and starts the share.
  // Rows and port registers are taken at the clear and held for the pass.
  typedef enum logic [2:0] {
    ES_IDLE,
    ES_GRANTS,
    ES_GRANTED,
    ES_READY,
    ES_SHARE
  } engine_step_e;

  engine_step_e step_q;
  logic [ALLOC_IDX_W:0] grant_index_q;
  logic clear;
  logic grant_valid;
  logic guaranteed_done;
  logic share_start;
  logic share_busy;

  assign clear = env_clear && (step_q == ES_IDLE);
  assign grant_valid = env_grant && (step_q == ES_GRANTS);
  assign guaranteed_done = env_done && (step_q == ES_GRANTED);
  assign share_start = env_start && (step_q == ES_READY);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= ES_IDLE;
      grant_index_q <= '0;
    end else begin
      unique case (step_q)
        ES_IDLE: begin
          if (clear) begin
            step_q <= ES_GRANTS;
            grant_index_q <= '0;
          end
        end
        ES_GRANTS: begin
          if (grant_valid) begin
            grant_index_q <= grant_index_q + 1'b1;
            if (grant_index_q == LAST_ALLOC) begin
              step_q <= ES_GRANTED;
            end
          end
        end
        ES_GRANTED: begin
          if (guaranteed_done) begin
            step_q <= ES_READY;
          end
        end
        ES_READY: begin
          if (share_start) begin
            step_q <= ES_SHARE;
          end
        end
        ES_SHARE: begin
          if (!share_busy) begin
            step_q <= ES_IDLE;
          end
        end
        default: begin
          step_q <= ES_IDLE;
        end
      endcase
    end
  end

  // ROWS AND PORT REGISTERS OF THE PASS
  logic [ALLOC_IDX_W-1:0] rotate_q;
  logic [OVERHEAD_BITS-1:0] overhead_q;
  logic [FRAME_BITS-1:0] frame_q;
  logic [FRAME_BITS-1:0] quiet_q;
  logic [ALLOCS-1:0][TERM_IDX_W-1:0] terminal_q;
  logic [ALLOCS-1:0] report_req_q;
  logic [ALLOCS-1:0][WORDS_BITS-1:0] guaranteed_q;
  logic [ALLOCS-1:0][WORDS_BITS-1:0] non_assured_q;
  logic [ALLOCS-1:0][WORDS_BITS-1:0] best_effort_q;
  logic [ALLOCS-1:0][WEIGHT_BITS-1:0] weight_q;
  logic [ALLOCS-1:0][WORDS_BITS:0] maximum_q;
  logic [ALLOCS-1:0][WORDS_BITS-1:0] offered_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rotate_q <= '0;
      overhead_q <= '0;
      frame_q <= '0;
      quiet_q <= '0;
      terminal_q <= '0;
      report_req_q <= '0;
      guaranteed_q <= '0;
      non_assured_q <= '0;
      best_effort_q <= '0;
      weight_q <= '0;
      maximum_q <= '0;
      offered_q <= '0;
    end else if (clear) begin
      rotate_q <= env_rotate;
      overhead_q <= env_overhead;
      frame_q <= env_frame_words;
      quiet_q <= env_quiet_words;
      terminal_q <= env_row_terminal;
      report_req_q <= env_row_report_req;
      guaranteed_q <= env_row_guaranteed;
      non_assured_q <= env_row_non_assured;
      best_effort_q <= env_row_best_effort;
      weight_q <= env_row_weight;
      maximum_q <= env_row_maximum;
      offered_q <= env_row_granted;
    end
  end

  logic [OH_W-1:0] overhead;
  logic [WORD_POS_W-1:0] frame_words;
  logic [WORD_POS_W-1:0] quiet_words;
  logic signed [ROOM_W-1:0] room;
  logic [ALLOCS-1:0][GRANT_WORDS_W-1:0] row_guaranteed;
  logic [ALLOCS-1:0][GRANT_WORDS_W-1:0] row_non_assured;
  logic [ALLOCS-1:0][GRANT_WORDS_W-1:0] row_best_effort;
  logic [ALLOCS-1:0][WEIGHT_W-1:0] row_weight;
  logic [ALLOCS-1:0][GRANT_WORDS_W-1:0] row_maximum;

  assign overhead = OH_W'(overhead_q);
  assign frame_words = WORD_POS_W'(frame_q);
  assign quiet_words = WORD_POS_W'(quiet_q);
  assign room = $signed(ROOM_W'(frame_words)) - $signed(ROOM_W'(quiet_words));

  for (genvar i = 0; i < ALLOCS; i++) begin : g_row
    assign row_guaranteed[i] = GRANT_WORDS_W'(guaranteed_q[i]);
    assign row_non_assured[i] = GRANT_WORDS_W'(non_assured_q[i]);
    assign row_best_effort[i] = GRANT_WORDS_W'(best_effort_q[i]);
    assign row_weight[i] = WEIGHT_W'(weight_q[i]);
    assign row_maximum[i] = GRANT_WORDS_W'(maximum_q[i]);
  end

  // GUARANTEED GRANTS
  // Each ID gets at most its G on its own terminal. The grants with one
  // overhead for every terminal that gets words fit the room, or every grant
  // is zero, which is what the cut and sweep proofs show.
  logic [ALLOCS-1:0][GRANT_WORDS_W-1:0] offered;
  logic [ALLOCS-1:0][GRANT_WORDS_W-1:0] row_granted;
  logic [NUM_TERMS-1:0] offered_terms;
  logic signed [ACC_W-1:0] offered_load;
  logic offered_fits;

  always_comb begin
    offered_terms = '0;
    offered_load = '0;
    for (int i = 0; i < ALLOCS; i++) begin
      offered[i] = (offered_q[i] < guaranteed_q[i]) ? GRANT_WORDS_W'(offered_q[i]) :
          GRANT_WORDS_W'(guaranteed_q[i]);
      offered_load = offered_load + ACC_W'(offered[i]);
      if (offered[i] != '0) begin
        offered_terms[terminal_q[i]] = 1'b1;
      end
    end
    for (int t = 0; t < NUM_TERMS; t++) begin
      if (offered_terms[t]) begin
        offered_load = offered_load + ACC_W'(overhead);
      end
    end
  end

  assign offered_fits = offered_load <= ACC_W'(room);

  for (genvar i = 0; i < ALLOCS; i++) begin : g_granted
    assign row_granted[i] = offered_fits ? offered[i] : '0;
  end

  logic [ALLOC_IDX_W-1:0] grant_alloc;

  assign grant_alloc = grant_index_q[ALLOC_IDX_W-1:0];

  // CLASS TALLIES OF THE ROWS
  logic [NUM_TERMS-1:0] granted_terms;
  logic [NUM_TERMS-1:0] non_assured_terms;
  logic [NUM_TERMS-1:0] best_effort_terms;
  logic [TALLY_W-1:0] reserve_na;
  logic [TALLY_W-1:0] reserve_be;
  logic [TALLY_W-1:0] sum_na;
  logic [TALLY_W-1:0] sum_be;
  logic [TALLY_W-1:0] weight_na;
  logic [TALLY_W-1:0] weight_be;
  logic [ALLOCS-1:0][TERM_IDX_W-1:0] row_terminal;

  assign row_terminal = terminal_q;

  ask_grant_share_tally #(
      .ALLOCS_PER_PORT(ALLOCS),
      .NUM_TERMS      (NUM_TERMS)
  ) u_tally (
      .row_terminal     (row_terminal),
      .row_granted      (row_granted),
      .row_non_assured  (row_non_assured),
      .row_best_effort  (row_best_effort),
      .row_weight       (row_weight),
      .overhead         (overhead),
      .granted_terms    (granted_terms),
      .non_assured_terms(non_assured_terms),
      .best_effort_terms(best_effort_terms),
      .reserve_na       (reserve_na),
      .reserve_be       (reserve_be),
      .sum_na           (sum_na),
      .sum_be           (sum_be),
      .weight_na        (weight_na),
      .weight_be        (weight_be)
  );

  // SHARE UNDER PROOF
  // The read data is the held row of the ID read a cycle before.
  logic read_valid;
  logic [ALLOC_IDX_W-1:0] read_alloc;
  logic [ALLOC_IDX_W-1:0] read_alloc_q;
  logic out_valid;
  logic [ALLOC_IDX_W-1:0] out_alloc;
  logic [TERM_W-1:0] out_terminal;
  logic out_report_req;
  logic [GRANT_WORDS_W-1:0] out_size;
  logic out_extend;
  logic [GRANT_WORDS_W-1:0] out_extra;

  always_ff @(posedge clk) begin
    if (read_valid) begin
      read_alloc_q <= read_alloc;
    end
  end

  ask_dba_share #(
      .NUM_PORTS      (1),
      .ALLOCS_PER_PORT(ALLOCS),
      .NUM_TERMS      (NUM_TERMS)
  ) u_share (
      .clk                             (clk),
      .rst_n                           (rst_n),
      .dba_share_port                  ('0),
      .dba_share_rotate                (rotate_q),
      .dba_share_overhead              (overhead),
      .dba_share_frame_words           (frame_words),
      .dba_share_quiet_words           (quiet_words),
      .dba_share_clear                 (clear),
      .dba_share_room                  (room),
      .dba_share_clipped               (!offered_fits),
      .dba_share_guaranteed_valid_g3   (grant_valid),
      .dba_share_guaranteed_alloc_g3   (grant_alloc),
      .dba_share_guaranteed_terminal_g3(TERM_W'(row_terminal[grant_alloc])),
      .dba_share_guaranteed_words_g3   (row_granted[grant_alloc]),
      .dba_share_guaranteed_done       (guaranteed_done),
      .dba_share_reserve_na            (reserve_na),
      .dba_share_reserve_be            (reserve_be),
      .dba_share_sum_na                (sum_na),
      .dba_share_sum_be                (sum_be),
      .dba_share_weight_na             (weight_na),
      .dba_share_weight_be             (weight_be),
      .dba_share_start                 (share_start),
      .dba_share_place_idle            (env_place_idle),
      .share_dba_busy                  (share_busy),
      .share_dba_read_valid            (read_valid),
      .share_dba_read_alloc            (read_alloc),
      .dba_share_terminal_p1           (TERM_W'(row_terminal[read_alloc_q])),
      .dba_share_report_req_p1         (report_req_q[read_alloc_q]),
      .dba_share_guaranteed_p1         (TALLY_W'(row_guaranteed[read_alloc_q])),
      .dba_share_non_assured_p1        (row_non_assured[read_alloc_q]),
      .dba_share_best_effort_p1        (row_best_effort[read_alloc_q]),
      .dba_share_weight_p1             (row_weight[read_alloc_q]),
      .dba_share_maximum_p1            (row_maximum[read_alloc_q]),
      .share_dba_grant_valid           (out_valid),
      .share_dba_grant_alloc           (out_alloc),
      .share_dba_grant_terminal        (out_terminal),
      .share_dba_grant_report_req      (out_report_req),
      .share_dba_grant_size            (out_size),
      .share_dba_grant_extend          (out_extend),
      .share_dba_grant_extra           (out_extra)
  );

  // BOOKS OF THE DIVIDER
  logic [GRANT_WORDS_W-1:0] divide_words;
  logic [TALLY_W-1:0] divide_weight;
  logic quotient_wrong;

  ask_grant_divide_books #(
      .WORDS_W       (GRANT_WORDS_W),
      .WEIGHT_W      (TALLY_W),
      .CHECK_WEIGHT_W(WEIGHT_BITS + ALLOC_IDX_W)
  ) u_divide_books (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (u_share.divide_start),
      .words         (u_share.divide_words),
      .weight        (u_share.divide_weight),
      .done          (u_share.divide_done),
      .quotient      (u_share.divide_quotient),
      .started_words (divide_words),
      .started_weight(divide_weight),
      .quotient_wrong(quotient_wrong)
  );

  // BOOKS OF THE FILL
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
      .fill_clear         (clear),
      .overhead           (overhead),
      .frame_words        (frame_words),
      .quiet_words        (quiet_words),
      .grant_valid        (u_share.u_fill.share_fill_grant_valid),
      .grant_terminal     (u_share.u_fill.share_fill_grant_terminal[TERM_IDX_W-1:0]),
      .grant_words        (u_share.u_fill.share_fill_grant_words),
      .fill_start         (u_share.u_fill.share_fill_start),
      .item_valid_p3      (u_share.u_fill.share_fill_item_valid_p3),
      .item_terminal_p3   (u_share.u_fill.share_fill_item_terminal_p3[TERM_IDX_W-1:0]),
      .item_unmet_p3      (u_share.u_fill.share_fill_item_unmet_p3),
      .fill_words_p3      (u_share.u_fill.fill_share_words_p3),
      .extend             (u_share.in_extend),
      .extend_words       (u_share.u_fill.fill_share_extend_words),
      .extend_size        (u_share.u_fill.fill_share_extend_size),
      .extend_terminal    (u_share.u_fill.fill_share_extend_terminal[TERM_IDX_W-1:0]),
      .fill_open          (u_share.u_fill.open_q[0]),
      .fill_granted       (u_share.u_fill.granted_q[0]),
      .fill_reserve       (u_share.u_fill.fill_share_reserve),
      .fill_room          (u_share.u_fill.room_q),
      .fill_last_valid    (u_share.u_fill.last_valid_q),
      .fill_last_words    (u_share.u_fill.last_words_q),
      .fill_last_maximum  (u_share.u_fill.last_maximum_q),
      .fill_last_terminal (u_share.u_fill.last_terminal_q[TERM_IDX_W-1:0]),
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

  // WORDS OF EACH ID IN THIS PASS
  // Class words, fill words of both sweeps and the full grant, as the share
  // hands them out.
  logic class_write;
  logic class_be;
  logic [ALLOCS-1:0][GRANT_WORDS_W-1:0] na_words_q;
  logic [ALLOCS-1:0][GRANT_WORDS_W-1:0] be_words_q;
  logic [ALLOCS-1:0][GRANT_WORDS_W-1:0] first_fill_q;
  logic [ALLOCS-1:0][GRANT_WORDS_W-1:0] final_fill_q;
  logic [ALLOCS-1:0] placed_q;
  logic [ALLOCS-1:0][GRANT_WORDS_W-1:0] placed_size_q;
  logic [NUM_TERMS-1:0] placed_terms_q;
  logic [ACC_W-1:0] placed_tally_q;
  logic first_fill_seen_q;
  logic out_opens;

  assign class_be = u_share.class_q == 1'b1;
  assign class_write = u_share.valid_p4 && !u_share.mode_fill;
  assign out_opens = out_valid && (out_size != '0) && !placed_terms_q[out_terminal[TERM_IDX_W-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      na_words_q <= '0;
      be_words_q <= '0;
      first_fill_q <= '0;
      final_fill_q <= '0;
      placed_q <= '0;
      placed_size_q <= '0;
      placed_terms_q <= '0;
      placed_tally_q <= '0;
      first_fill_seen_q <= 1'b0;
    end else if (clear || share_start) begin
      na_words_q <= '0;
      be_words_q <= '0;
      first_fill_q <= '0;
      final_fill_q <= '0;
      placed_q <= '0;
      placed_size_q <= '0;
      placed_terms_q <= '0;
      placed_tally_q <= '0;
      first_fill_seen_q <= 1'b0;
    end else begin
      if (class_write) begin
        if (class_be) begin
          be_words_q[u_share.alloc_p4] <= be_words_q[u_share.alloc_p4] + u_share.add_p4;
        end else begin
          na_words_q[u_share.alloc_p4] <= na_words_q[u_share.alloc_p4] + u_share.add_p4;
        end
      end
      if (u_share.valid_p3 && u_share.mode_fill) begin
        if (class_be) begin
          final_fill_q[u_share.alloc_p3] <= u_share.fill_words_p3;
        end else begin
          first_fill_q[u_share.alloc_p3] <= u_share.fill_words_p3;
        end
      end
      if (u_share.in_fill_next) begin
        first_fill_seen_q <= 1'b1;
      end
      if (out_valid) begin
        placed_q[out_alloc] <= 1'b1;
        placed_size_q[out_alloc] <= out_size;
        placed_tally_q <= placed_tally_q + (out_extend ? ACC_W'(out_extra) : ACC_W'(out_size)) +
            (out_opens ? ACC_W'(overhead) : '0);
        if (out_opens) begin
          placed_terms_q[out_terminal[TERM_IDX_W-1:0]] <= 1'b1;
        end
      end
    end
  end

  // What the share holds for each ID: guaranteed words once written, class
  // words of the classes run so far, and the words it still asks for.
  logic [ALLOCS-1:0] guaranteed_written;
  logic [ALLOCS-1:0][GRANT_WORDS_W-1:0] guaranteed_ram;
  logic [ALLOCS-1:0][GRANT_WORDS_W-1:0] na_ram;
  logic [ALLOCS-1:0][GRANT_WORDS_W-1:0] be_ram;
  logic [ALLOCS-1:0][GRANT_WORDS_W-1:0] class_request;
  logic [ALLOCS-1:0][GRANT_WORDS_W-1:0] class_words;
  logic [ALLOCS-1:0][ACC_W-1:0] held_words;
  logic [NUM_TERMS-1:0] held_terms;
  logic [ACC_W-1:0] guaranteed_sum;
  logic [ACC_W-1:0] written_sum;
  logic [ACC_W-1:0] na_sum;
  logic [ACC_W-1:0] be_sum;
  logic [ACC_W-1:0] held_sum;
  logic [ACC_W-1:0] filled_sum;
  logic [TALLY_W-1:0] unmet_weight;
  logic [ACC_W-1:0] granted_overheads;

  for (genvar i = 0; i < ALLOCS; i++) begin : g_held
    assign guaranteed_written[i] = (step_q == ES_GRANTED) || (step_q == ES_READY) ||
        (step_q == ES_SHARE) || ((step_q == ES_GRANTS) && (i < int'(grant_index_q)));
    assign guaranteed_ram[i] = u_share.u_guaranteed_ram.g_flops.mem[i];
    assign na_ram[i] = u_share.u_class_words_ram.g_flops.mem[i][2*GRANT_WORDS_W-1:GRANT_WORDS_W];
    assign be_ram[i] = u_share.u_class_words_ram.g_flops.mem[i][GRANT_WORDS_W-1:0];
    assign class_request[i] = class_be ? row_best_effort[i] : row_non_assured[i];
    assign class_words[i] = class_be ? be_words_q[i] : na_words_q[i];
    assign held_words[i] = (guaranteed_written[i] ? ACC_W'(row_granted[i]) : '0) +
        ACC_W'(na_words_q[i]) + ACC_W'(be_words_q[i]) + ACC_W'(first_fill_q[i]) +
        ACC_W'(final_fill_q[i]);
  end

  always_comb begin
    held_terms = '0;
    guaranteed_sum = '0;
    written_sum = '0;
    na_sum = '0;
    be_sum = '0;
    held_sum = '0;
    filled_sum = '0;
    unmet_weight = '0;
    granted_overheads = '0;
    for (int i = 0; i < ALLOCS; i++) begin
      if (held_words[i] != '0) begin
        held_terms[row_terminal[i]] = 1'b1;
      end
      guaranteed_sum = guaranteed_sum + ACC_W'(row_granted[i]);
      if (guaranteed_written[i]) begin
        written_sum = written_sum + ACC_W'(row_granted[i]);
      end
      na_sum = na_sum + ACC_W'(na_words_q[i]);
      be_sum = be_sum + ACC_W'(be_words_q[i]);
      filled_sum = filled_sum + ACC_W'(first_fill_q[i]) + ACC_W'(final_fill_q[i]);
      if (class_words[i] < class_request[i]) begin
        unmet_weight = unmet_weight + TALLY_W'(row_weight[i]);
      end
    end
    held_sum = written_sum + na_sum + be_sum;
    for (int t = 0; t < NUM_TERMS; t++) begin
      if (granted_terms[t]) begin
        granted_overheads = granted_overheads + ACC_W'(overhead);
      end
    end
  end

  // SHARES OF THE CLASSES
  // L is the room less the guaranteed grants and their overheads. The
  // non-assured step shares L less its reservation, and the best-effort step
  // what the non-assured step left less its own.
  logic signed [ACC_W-1:0] left_words;
  logic signed [ACC_W-1:0] share_na;
  logic signed [ACC_W-1:0] share_be;
  logic signed [ACC_W-1:0] left_after;
  logic signed [ACC_W-1:0] class_share;
  logic signed [ACC_W-1:0] class_sum;

  assign left_words = ACC_W'(room) - $signed(guaranteed_sum) - $signed(granted_overheads);
  assign share_na = left_words - $signed(ACC_W'(reserve_na));
  assign share_be = share_na - $signed(na_sum) - $signed(ACC_W'(reserve_be));
  assign left_after = share_be - $signed(be_sum);
  assign class_share = class_be ? share_be : share_na;
  assign class_sum = class_be ? $signed(be_sum) : $signed(na_sum);

  // STEPS OF THE SHARE
  logic in_share;
  logic quiet;
  logic in_fill;
  logic class_step;
  logic pipe_busy;

  assign in_share = step_q == ES_SHARE;
  assign pipe_busy = u_share.sweep_active_q || u_share.valid_p1 || u_share.valid_p2 ||
      u_share.valid_p3 || u_share.valid_p4;
  assign quiet = in_share && share_busy && !u_share.in_sweep;
  assign in_fill = u_share.in_fill_wait || u_share.in_fill_next || u_share.in_extend ||
      (u_share.in_sweep && u_share.mode_fill);
  assign class_step = in_share && share_busy && !in_fill;

  // A sweep issues one read a cycle and each item takes a cycle a stage, so
  // its age since the start gives every valid flag and the count.
  localparam int unsigned AGE_W = $clog2(ALLOCS + 7);
  logic [AGE_W-1:0] sweep_age_q;
  logic sweep_wrong;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_age_q <= '0;
    end else if (u_share.sweep_start) begin
      sweep_age_q <= AGE_W'(1);
    end else if (u_share.in_sweep && (int'(sweep_age_q) < ALLOCS + 6)) begin
      sweep_age_q <= sweep_age_q + 1'b1;
    end
  end

  assign sweep_wrong = u_share.in_sweep && ((sweep_age_q == '0) || (int'(sweep_age_q) > ALLOCS + 5) ||
      (u_share.sweep_active_q != (int'(sweep_age_q) <= ALLOCS + 1)) ||
      (int'(u_share.sweep_count_q) != ((int'(sweep_age_q) > ALLOCS) ? ALLOCS : int'(sweep_age_q) - 1)) ||
      (u_share.valid_p1 != ((int'(sweep_age_q) >= 2) && (int'(sweep_age_q) <= ALLOCS + 1))) ||
      (u_share.valid_p2 != ((int'(sweep_age_q) >= 3) && (int'(sweep_age_q) <= ALLOCS + 2))) ||
      (u_share.valid_p3 != ((int'(sweep_age_q) >= 4) && (int'(sweep_age_q) <= ALLOCS + 3))) ||
      (u_share.valid_p4 != ((int'(sweep_age_q) >= 5) && (int'(sweep_age_q) <= ALLOCS + 4))));

  // IDs whose item has left the third stage or been written in this sweep
  logic [ALLOCS-1:0] passed_p3;
  logic [ALLOCS-1:0] served;
  logic [ALLOCS-1:0][GRANT_WORDS_W-1:0] start_words_q;
  logic [ALLOC_IDX_W-1:0] position_alloc;
  logic [ALLOC_IDX_W-1:0] position_order;

  always_comb begin
    passed_p3 = '0;
    served = '0;
    position_alloc = '0;
    position_order = '0;
    for (int position = 0; position < ALLOCS; position++) begin
      position_order = rotate_q + ALLOC_IDX_W'(position);
      for (int b = 0; b < ALLOC_IDX_W; b++) begin
        position_alloc[b] = position_order[ALLOC_IDX_W-1-b];
      end
      if (u_share.in_sweep && (int'(sweep_age_q) >= position + 5)) begin
        passed_p3[position_alloc] = 1'b1;
      end
      if (u_share.in_sweep && (int'(sweep_age_q) >= position + 6)) begin
        served[position_alloc] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (u_share.sweep_start) begin
      for (int i = 0; i < ALLOCS; i++) begin
        start_words_q[i] <= class_words[i];
      end
    end
  end

  // Each stage holds the ID of its place in the serving order, and the read
  // data in the first stage is the ID's row.
  function automatic logic [ALLOC_IDX_W-1:0] order_alloc(input int position);
    logic [ALLOC_IDX_W-1:0] order;
    logic [ALLOC_IDX_W-1:0] alloc;
    order = rotate_q + ALLOC_IDX_W'(position);
    for (int b = 0; b < ALLOC_IDX_W; b++) begin
      alloc[b] = order[ALLOC_IDX_W-1-b];
    end
    return alloc;
  endfunction

  logic stage_wrong;

  assign stage_wrong = u_share.in_sweep && (
      (u_share.valid_p1 && ((u_share.alloc_p1 != order_alloc(int'(sweep_age_q) - 2)) ||
       (read_alloc_q != u_share.alloc_p1) ||
       (u_share.class_ram_rdata != u_share.u_class_words_ram.g_flops.mem[u_share.alloc_p1]) ||
       (u_share.guaranteed_ram_rdata != guaranteed_ram[u_share.alloc_p1]))) ||
      (u_share.valid_p2 && (u_share.alloc_p2 != order_alloc(int'(sweep_age_q) - 3))) ||
      (u_share.valid_p3 && (u_share.alloc_p3 != order_alloc(int'(sweep_age_q) - 4))) ||
      (u_share.valid_p4 && (u_share.alloc_p4 != order_alloc(int'(sweep_age_q) - 5))));

  // PROPERTIES
  logic idle_wrong;
  logic guaranteed_wrong;
  logic left_wrong;
  logic base_wrong;
  logic ram_wrong;
  logic held_wrong;
  logic tally_over_room;
  logic class_over_room;
  logic class_over_request;
  logic round_weight_wrong;
  logic factor_wrong;
  logic round_share_wrong;
  logic weight_next_wrong;
  logic last_left_wrong;
  logic placed_before_fill;
  logic share_over_room;
  logic share_held_closed;
  logic share_granted_wide;
  logic full_tally_wrong;
  logic grant_twice;
  logic grant_over_request;
  logic grant_words_wrong;
  logic extension_wrong;

  // Outside the pass's share step the share is idle and its sweep drained.
  assign idle_wrong = (!in_share && (share_busy || pipe_busy || u_share.divide_busy ||
      u_share.divide_done)) || (!share_busy && pipe_busy) ||
      (quiet && pipe_busy) || ((u_share.divide_busy || u_share.divide_done) && !u_share.in_divide) || ((step_q == ES_GRANTS) && (grant_index_q > LAST_ALLOC)) ||
      ((step_q != ES_IDLE) && !in_share && ((na_sum != '0) || (be_sum != '0) ||
      (filled_sum != '0) || (placed_q != '0) || (placed_tally_q != '0) || (placed_terms_q != '0) ||
      first_fill_seen_q)) ||
      ((step_q != ES_IDLE) && !in_share && fill_filling);

  assign guaranteed_wrong = (step_q != ES_IDLE) && (
      (ACC_W'(u_share.guaranteed_sum_q) != written_sum) ||
      (ACC_W'(u_share.u_fill.granted_q[0]) != held_sum) || (fill_open != held_terms) ||
      (((guaranteed_written[0] && (guaranteed_ram[0] != row_granted[0])) ||
        (guaranteed_written[ALLOCS-1] && (guaranteed_ram[ALLOCS-1] != row_granted[ALLOCS-1])))));

  assign left_wrong = ((step_q == ES_READY) || in_share) &&
      ($signed(ACC_W'(u_share.left_q[0])) != left_words);

  // base_q holds L in the non-assured step, what that step left in the
  // best-effort step, and what both left in the fill.
  assign base_wrong = in_share && share_busy && ($signed(ACC_W'(u_share.base_q)) != (in_fill ?
      left_after : (class_be ? share_na - $signed(na_sum) : left_words)));

  // Class words in the RAM: a class reads as zero until its first sweep has
  // written every row, and the first fill sweep adds its words to the
  // non-assured ones.
  logic [ALLOCS-1:0] ram_row_wrong;

  logic after_first_fill;

  assign after_first_fill = first_fill_seen_q || u_share.in_fill_next;

  logic [ALLOCS-1:0] written_now;
  logic [ALLOCS-1:0] first_written;
  logic na_visible;
  logic be_visible;

  assign na_visible = u_share.na_live_q || (u_share.in_after && !class_be);
  assign be_visible = u_share.be_live_q || (u_share.in_after && class_be);

  for (genvar i = 0; i < ALLOCS; i++) begin : g_ram
    assign written_now[i] = u_share.in_sweep && !u_share.mode_fill && served[i];
    assign first_written[i] = after_first_fill ||
        (u_share.in_sweep && u_share.mode_fill && !class_be && served[i]);
    assign ram_row_wrong[i] = (guaranteed_ram[i] != row_granted[i]) ||
        (first_written[i] && ((na_ram[i] != na_words_q[i] + first_fill_q[i]) ||
                              (be_ram[i] != be_words_q[i]))) ||
        (!first_written[i] && (na_visible || written_now[i]) && (na_ram[i] != na_words_q[i])) ||
        (!na_visible && !(written_now[i] && !class_be) && (na_words_q[i] != '0)) ||
        (!first_written[i] && (be_visible || written_now[i]) && (be_ram[i] != be_words_q[i])) ||
        (!be_visible && !(written_now[i] && class_be) && !after_first_fill && (be_words_q[i] != '0)) ||
        (!after_first_fill && !(u_share.in_sweep && u_share.mode_fill && !class_be && passed_p3[i]) &&
         (first_fill_q[i] != '0)) ||
        (!u_share.in_extend && !(u_share.in_sweep && u_share.fill_final && passed_p3[i]) &&
         (final_fill_q[i] != '0));
  end

  assign ram_wrong = in_share && share_busy && ((ram_row_wrong != '0) ||
      (first_fill_seen_q && !(u_share.na_live_q && u_share.be_live_q)));

  // The fill's sums hold every word handed out, with one overhead for every
  // terminal that holds words.
  assign held_wrong = in_share && share_busy && ((ACC_W'(u_share.u_fill.granted_q[0]) != held_sum) ||
      (u_fill_books.filled_q != filled_sum) || (fill_open != held_terms));

  // Running tally of a class sweep against the words the sweep was given
  assign tally_over_room = in_share && !u_share.mode_fill &&
      (u_share.in_sweep || u_share.in_after) && (u_share.given_q > TALLY_W'(u_share.round_words_q));

  // Words of the class in hand against its share, given only when the share
  // is above zero
  assign class_over_room = class_step &&
      (((class_sum != '0) && (class_sum > class_share)) ||
      (u_share.in_divide && (class_share - class_sum != ACC_W'(u_share.round_words_q))) ||
      (u_share.in_after && (class_share - class_sum !=
          $signed(ACC_W'(u_share.round_words_q)) - $signed(ACC_W'(u_share.given_q)))) ||
      (u_share.in_after && ($signed(ACC_W'(u_share.given_q)) > class_sum)) ||
      (!class_be && (u_share.be_live_q || (be_sum != '0))) || (u_share.in_class && (class_sum != '0)) ||
      (u_share.in_class && (class_be ? u_share.be_live_q : u_share.na_live_q)) ||
      (!u_share.in_class && ((class_be ? u_share.be_live_q : u_share.na_live_q) !=
          ((u_share.mode_round && u_share.second_round_q) || u_share.mode_last))));

  // Both classes together stay within L less the reservations of the
  // classes that gave words.
  logic steps_over_room;

  assign steps_over_room = in_share && share_busy && (
      ((na_sum != '0) && (share_na - $signed(na_sum) < 0)) ||
      ((be_sum != '0) && (left_after < 0)));

  logic [ALLOCS-1:0] over_request;

  for (genvar i = 0; i < ALLOCS; i++) begin : g_request
    assign over_request[i] = (na_words_q[i] > row_non_assured[i]) ||
        (be_words_q[i] > row_best_effort[i]) ||
        ((first_fill_q[i] != '0) && (ACC_W'(row_granted[i]) + ACC_W'(na_words_q[i]) +
         ACC_W'(first_fill_q[i]) > ACC_W'(row_guaranteed[i]) + ACC_W'(row_non_assured[i]))) ||
        (held_words[i] > ACC_W'(row_guaranteed[i]) + ACC_W'(row_non_assured[i]) +
         ACC_W'(row_best_effort[i]));
  end

  assign class_over_request = in_share && (over_request != '0);

  // Weighted rounds: the weight sum is that of the IDs whose request is not
  // yet met, the words are those the round shares, and each ID gets the
  // smaller of its unmet words and floor(weight * k / 65,536).
  logic [FACTOR_W+WEIGHT_W-1:0] weighted_product;
  logic [GRANT_WORDS_W-1:0] item_need;
  logic [FACTOR_W+WEIGHT_W-1:0] item_weighted;
  logic [GRANT_WORDS_W-1:0] item_share;

  assign weighted_product = (FACTOR_W + WEIGHT_W)'(row_weight[u_share.alloc_p3]) *
      (FACTOR_W + WEIGHT_W)'(u_share.factor_q);
  assign item_weighted = weighted_product >> 16;
  assign item_need = class_request[u_share.alloc_p3] - class_words[u_share.alloc_p3];
  assign item_share = ((FACTOR_W + WEIGHT_W)'(item_need) < item_weighted) ? item_need :
      GRANT_WORDS_W'(item_weighted);

  // Each round grant is at most its weighted share, and the weighted shares
  // of the IDs whose request is not met fit the round's words, because
  // k * Wt <= R' * 65,536.
  logic [FACTOR_W+WEIGHT_W-1:0] written_product;
  logic [ALLOCS-1:0][FACTOR_W+WEIGHT_W-1:0] start_product;
  logic [ACC_W+8-1:0] start_shares;
  logic round_item_over;
  logic round_start_over;
  logic divide_range_wrong;

  assign written_product = (FACTOR_W + WEIGHT_W)'(row_weight[u_share.alloc_p4]) *
      (FACTOR_W + WEIGHT_W)'(u_share.factor_q);
  assign round_item_over = in_share && u_share.valid_p4 && u_share.mode_round &&
      ((FACTOR_W + WEIGHT_W)'(u_share.add_p4) > (written_product >> 16));

  always_comb begin
    start_shares = '0;
    for (int i = 0; i < ALLOCS; i++) begin
      start_product[i] = (FACTOR_W + WEIGHT_W)'(row_weight[i]) *
          (FACTOR_W + WEIGHT_W)'(u_share.divide_quotient);
      if (class_words[i] < class_request[i]) begin
        start_shares = start_shares + (ACC_W + 8)'(start_product[i] >> 16);
      end
    end
  end

  assign round_start_over = in_share && u_share.in_divide && u_share.divide_done &&
      (start_shares > (ACC_W + 8)'(u_share.round_words_q));
  assign divide_range_wrong = ((divide_words >> FRAME_BITS) != '0) ||
      ((divide_weight >> (WEIGHT_BITS + ALLOC_IDX_W)) != '0);

  assign round_weight_wrong = in_share && u_share.in_divide &&
      ((divide_weight != unmet_weight) || (divide_words != u_share.round_words_q) ||
       !u_share.mode_round || (divide_weight != (u_share.second_round_q ? u_share.weight_next_q :
       (class_be ? weight_be : weight_na))));
  assign factor_wrong = in_share && u_share.in_sweep && u_share.mode_round &&
      ((u_share.factor_q != u_share.divide_quotient) || (divide_words != u_share.round_words_q));
  assign round_share_wrong = in_share && u_share.valid_p3 && u_share.mode_round &&
      (u_share.add_p3 != item_share);
  // In a class sweep the tally is what the written IDs gained, and the words
  // of the round are the share less what the class had at the start. The
  // weights of the written IDs still unmet are summed for the next round, and
  // the last sweep's words left fall by every item past the third stage.
  logic [ACC_W-1:0] start_sum;
  logic [ACC_W-1:0] sweep_gain;
  logic [TALLY_W-1:0] served_unmet_weight;
  logic [ACC_W-1:0] unserved_need;
  logic [ALLOCS-1:0][FACTOR_W+WEIGHT_W-1:0] round_product;
  logic [ACC_W+8-1:0] unserved_shares;
  logic sweep_books_wrong;

  always_comb begin
    start_sum = '0;
    sweep_gain = '0;
    served_unmet_weight = '0;
    unserved_need = '0;
    unserved_shares = '0;
    for (int i = 0; i < ALLOCS; i++) begin
      start_sum = start_sum + ACC_W'(start_words_q[i]);
      sweep_gain = sweep_gain + ACC_W'(class_words[i]) - ACC_W'(start_words_q[i]);
      round_product[i] = (FACTOR_W + WEIGHT_W)'(row_weight[i]) * (FACTOR_W + WEIGHT_W)'(u_share.factor_q);
      if (served[i] && (class_words[i] < class_request[i])) begin
        served_unmet_weight = served_unmet_weight + TALLY_W'(row_weight[i]);
      end
      if (!served[i]) begin
        unserved_need = unserved_need + ACC_W'(class_request[i] - class_words[i]);
        if (class_words[i] < class_request[i]) begin
          unserved_shares = unserved_shares + (ACC_W + 8)'(round_product[i] >> 16);
        end
      end
    end
  end

  assign sweep_books_wrong = in_share && u_share.in_sweep && !u_share.mode_fill && (
      (ACC_W'(u_share.given_q) != sweep_gain) ||
      (class_share - $signed(start_sum) != $signed(ACC_W'(u_share.round_words_q))) ||
      (u_share.weight_next_q != served_unmet_weight) ||
      ((u_share.mode_q == 2'd0) && (ACC_W'(u_share.given_q) + unserved_need >
          ACC_W'(u_share.round_words_q))) ||
      (u_share.mode_round && ((ACC_W + 8)'(u_share.given_q) + unserved_shares >
          (ACC_W + 8)'(u_share.round_words_q))) ||
      (u_share.mode_last && (TALLY_W'(u_share.last_left_q) != TALLY_W'(u_share.round_words_q) -
          u_share.given_q - (u_share.valid_p4 ? TALLY_W'(u_share.add_p4) : '0))));

  assign weight_next_wrong = quiet && u_share.in_after && (u_share.weight_next_q != unmet_weight);
  assign last_left_wrong = quiet && u_share.in_after && u_share.mode_last &&
      (TALLY_W'(u_share.last_left_q) != TALLY_W'(u_share.round_words_q) - u_share.given_q);

  // The full map needs the grants and overheads to fit the room at the fill
  // start, an item holding words to sit on an open terminal, the granted
  // words to stay narrow, and what is placed to be exactly the fill's books.
  assign placed_before_fill = (in_share && share_busy && (fill_filling != (in_fill && !u_share.in_fill_wait))) ||
      (in_share && share_busy && first_fill_seen_q && !u_share.in_extend &&
       !(u_share.in_sweep && u_share.fill_final)) ||
      (in_share && share_busy && !u_share.in_extend && !(u_share.in_sweep && u_share.fill_final) &&
       ((placed_tally_q != '0) || (placed_q != '0) || (placed_terms_q != '0)));
  assign share_over_room = u_share.u_fill.share_fill_start && ($signed(
      u_share.u_fill.start_room
  ) < 0) && ((u_share.u_fill.port_granted != '0) || (fill_open != '0));
  assign share_held_closed = u_share.valid_p3 && u_share.mode_fill && (u_share.got_p3 != '0) &&
      !fill_open[u_share.terminal_p3[TERM_IDX_W-1:0]];
  assign share_granted_wide = u_share.u_fill.granted_q[0][16];
  assign full_tally_wrong = in_share && u_share.in_extend &&
      ((placed_tally_q != u_fill_books.handed_out) || (placed_q != '1));

  // The last fill sweep places one grant for every ID, of exactly its words
  // and within its requests. The extension grows a placed grant to at most
  // its maximum.
  assign grant_twice = out_valid && !out_extend && placed_q[out_alloc];
  assign grant_over_request = out_valid && !out_extend && ((GRANT_WORDS_W + 2)'(out_size) >
      (GRANT_WORDS_W + 2)'(row_guaranteed[out_alloc]) + (GRANT_WORDS_W + 2)'(row_non_assured[out_alloc]) +
      (GRANT_WORDS_W + 2)'(row_best_effort[out_alloc]));
  assign grant_words_wrong = out_valid && !out_extend && ((ACC_W'(out_size) != held_words[out_alloc]) ||
      (out_terminal[TERM_IDX_W-1:0] != row_terminal[out_alloc]));
  assign extension_wrong = out_valid && out_extend && (!placed_q[out_alloc] ||
      (placed_size_q[out_alloc] == '0) || (out_terminal[TERM_IDX_W-1:0] != row_terminal[out_alloc]) ||
      ((GRANT_WORDS_W + 1)'(out_size) != (GRANT_WORDS_W + 1)'(placed_size_q[out_alloc]) +
       (GRANT_WORDS_W + 1)'(out_extra)) || (out_size > row_maximum[out_alloc]));

  // Grants placed so far are those of the written IDs of the last sweep, and
  // the last open grant kept for the extension is one of them.
  logic in_final;
  logic [ALLOCS-1:0] final_written;
  logic [NUM_TERMS-1:0] final_terms;
  logic [ACC_W-1:0] final_tally;
  logic [ALLOC_IDX_W-1:0] last_alloc;
  logic placed_wrong;

  assign in_final = in_share && ((u_share.in_sweep && u_share.fill_final) || u_share.in_extend);
  assign final_written = u_share.in_extend ? '1 : served;
  assign last_alloc = u_share.u_fill.last_alloc_q;

  always_comb begin
    final_terms = '0;
    final_tally = '0;
    for (int i = 0; i < ALLOCS; i++) begin
      if (final_written[i]) begin
        final_tally = final_tally + ACC_W'(placed_size_q[i]);
        if (placed_size_q[i] != '0) begin
          final_terms[row_terminal[i]] = 1'b1;
        end
      end
    end
    for (int t = 0; t < NUM_TERMS; t++) begin
      if (final_terms[t]) begin
        final_tally = final_tally + ACC_W'(overhead);
      end
    end
  end

  logic [ALLOCS-1:0] placed_row_wrong;

  for (genvar i = 0; i < ALLOCS; i++) begin : g_placed
    assign placed_row_wrong[i] = final_written[i] && (ACC_W'(placed_size_q[i]) != held_words[i]);
  end

  assign placed_wrong = (in_final && ((placed_q != final_written) || (placed_row_wrong != '0) ||
      (placed_terms_q != final_terms) || (placed_tally_q != final_tally) ||
      (u_share.u_fill.last_valid_q && (!placed_q[last_alloc] ||
       (u_share.u_fill.last_words_q != placed_size_q[last_alloc]) ||
       (u_share.u_fill.last_terminal_q[TERM_IDX_W-1:0] != row_terminal[last_alloc]) ||
       (u_share.u_fill.last_maximum_q != row_maximum[last_alloc]))))) ||
      (in_share && share_busy && in_fill && !in_final && !u_share.in_fill_wait &&
       u_share.u_fill.last_valid_q);

  assign proof_map_done = in_share && u_share.in_extend;
  assign proof_round_seen = u_share.valid_p4 && u_share.mode_round && (u_share.add_p4 != '0);
  assign proof_extension_seen = out_valid && out_extend;

`ifdef FORMAL
  // PROOF SETUP
  logic formal_started = 1'b0;

  always_ff @(posedge clk) begin
    formal_started <= 1'b1;
  end

  // The divider's quotient is proved against its inputs on its own.
  always_comb begin
    if (!formal_started) begin
      assume (!rst_n);
    end
    assume (!(rst_n && quotient_wrong));
  end

  // STAND-IN AND BOOKS
  always_comb begin
    assert (!(rst_n && idle_wrong));
    assert (!(rst_n && sweep_wrong));
    assert (!(rst_n && stage_wrong));
    assert (!(rst_n && guaranteed_wrong));
    assert (!(rst_n && left_wrong));
    assert (!(rst_n && base_wrong));
    assert (!(rst_n && ram_wrong));
    assert (!(rst_n && held_wrong));
    assert (!(rst_n && weight_next_wrong));
    assert (!(rst_n && sweep_books_wrong));
    assert (!(rst_n && last_left_wrong));
    assert (!(rst_n && placed_before_fill));
    assert (!(rst_n && placed_wrong));
  end

  // CLASS STEPS
  always_comb begin
    assert (!(rst_n && tally_over_room));
    assert (!(rst_n && class_over_room));
    assert (!(rst_n && steps_over_room));
    assert (!(rst_n && class_over_request));
    assert (!(rst_n && round_weight_wrong));
    assert (!(rst_n && factor_wrong));
    assert (!(rst_n && round_share_wrong));
    assert (!(rst_n && round_item_over));
    assert (!(rst_n && round_start_over));
    assert (!(rst_n && divide_range_wrong));
  end

  // FACTS OF THE FULL MAP
  always_comb begin
    assert (!(rst_n && share_over_room));
    assert (!(rst_n && share_held_closed));
    assert (!(rst_n && share_granted_wide));
    assert (!(rst_n && full_tally_wrong));
    assert (!(rst_n && grant_twice));
    assert (!(rst_n && grant_over_request));
    assert (!(rst_n && grant_words_wrong));
    assert (!(rst_n && extension_wrong));
  end

  // FILL INSIDE THE SHARE
  always_comb begin
    assert (!(rst_n && fill_books_differ));
    assert (!(rst_n && fill_reserve_wrong));
    assert (!(rst_n && fill_room_broken));
    assert (!(rst_n && fill_over_unmet));
    assert (!(rst_n && fill_extension_over_room));
    assert (!(rst_n && fill_extension_wrong));
    assert (!(rst_n && fill_last_wrong));
    assert (!(rst_n && fill_map_over_room));
  end

  // REACHABILITY
  // A weighted round needs the divider's 33 cycles and is reached in the twin
  // runs, which count its grants.
  always_comb begin
    cover (rst_n && u_share.valid_p4 && u_share.mode_last && (u_share.add_p4 != '0) && class_be);
    cover (rst_n && proof_extension_seen && (na_sum != '0) && (be_sum != '0));
  end
`endif

endmodule
