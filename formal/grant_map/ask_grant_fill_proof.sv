// Proof harness for the fill alone: fill words and the extension never pass the words left.
module ask_grant_fill_proof
  import ask_pkg::*;
#(
    parameter int unsigned ALLOCS_PER_PORT = 2,
    parameter int unsigned NUM_TERMS = 2,
    parameter int unsigned WORDS_BITS = 4,  // width of grant, unmet and held words offered
    parameter int unsigned OVERHEAD_BITS = 3,
    parameter int unsigned FRAME_BITS = 6,  // width of the frame and quiet window offered
    localparam int unsigned ALLOC_IDX_W = $clog2(ALLOCS_PER_PORT),
    localparam int unsigned TERM_IDX_W = $clog2(NUM_TERMS),
    localparam int unsigned TALLY_W = 17,
    localparam int unsigned OH_W = OVERHEAD_W + 2
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     env_clear,
    input logic [OVERHEAD_BITS-1:0] env_overhead,
    input logic [   FRAME_BITS-1:0] env_frame_words,
    input logic [   FRAME_BITS-1:0] env_quiet_words,
    input logic                     env_grant_valid,
    input logic [   TERM_IDX_W-1:0] env_grant_terminal,
    input logic [   WORDS_BITS-1:0] env_grant_words,
    input logic                     env_fill_start,
    input logic                     env_fill_final,      // the first sweep is left out
    input logic                     env_next_start,
    input logic                     env_item_valid,
    input logic [   TERM_IDX_W-1:0] env_item_terminal,
    input logic [  ALLOC_IDX_W-1:0] env_item_alloc,
    input logic [   WORDS_BITS-1:0] env_item_unmet,
    input logic [   WORDS_BITS-1:0] env_item_held,       // words the item holds before the fill
    input logic [   WORDS_BITS-1:0] env_item_maximum,
    input logic                     env_extend
);

  // SHARE STAND-IN
  // Items pass p2, p3 and p4 one cycle apart, as the share's sweep moves them.
  typedef enum logic [2:0] {
    FS_GRANTS,
    FS_FIRST,
    FS_FINAL,
    FS_EXTEND
  } fill_step_e;

  fill_step_e step_q;
  logic [OH_W-1:0] overhead;
  logic [WORD_POS_W-1:0] frame_words;
  logic [WORD_POS_W-1:0] quiet_words;
  logic item_valid_p2;
  logic item_valid_p3;
  logic item_valid_p4;
  logic item_valid_p5;
  logic [1:0] final_age_q;  // cycles since the final sweep started, up to 3
  logic clear;
  logic [TERM_IDX_W-1:0] item_terminal_p3;
  logic [TERM_IDX_W-1:0] item_terminal_p4;
  logic [ALLOC_IDX_W-1:0] item_alloc_p3;
  logic [ALLOC_IDX_W-1:0] item_alloc_p4;
  logic [TALLY_W-1:0] item_unmet_p3;
  logic [GRANT_WORDS_W-1:0] item_held_p3;
  logic [GRANT_WORDS_W-1:0] item_maximum_p3;
  logic [GRANT_WORDS_W-1:0] item_maximum_p4;
  logic [GRANT_WORDS_W-1:0] item_words_p4;
  logic item_short_p4;
  logic [GRANT_WORDS_W-1:0] fill_words_p3;
  logic in_flight;
  logic grant_valid;
  logic fill_start;
  logic next_start;
  logic extend;

  assign overhead = OH_W'(env_overhead);
  assign frame_words = WORD_POS_W'(env_frame_words);
  assign quiet_words = WORD_POS_W'(env_quiet_words);
  assign in_flight = item_valid_p3 || item_valid_p4;
  assign clear = env_clear && !in_flight && !item_valid_p5;
  assign grant_valid = env_grant_valid && (step_q == FS_GRANTS) && !clear;
  assign fill_start = env_fill_start && (step_q == FS_GRANTS) && !clear && !env_grant_valid;
  assign next_start = env_next_start && (step_q == FS_FIRST) && !in_flight && !env_item_valid &&
      !clear;
  assign item_valid_p2 = env_item_valid && ((step_q == FS_FIRST) || (step_q == FS_FINAL)) &&
      !clear && !fill_start && !next_start;
  // The extension is read a cycle after the sweep has drained.
  assign extend = env_extend && (step_q == FS_FINAL) && !in_flight && !item_valid_p5 &&
      !env_item_valid && !clear && (final_age_q == 2'd3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= FS_GRANTS;
      item_valid_p3 <= 1'b0;
      item_valid_p4 <= 1'b0;
      item_valid_p5 <= 1'b0;
      final_age_q <= '0;
    end else begin
      if ((fill_start && env_fill_final) || next_start) begin
        final_age_q <= '0;
      end else if (final_age_q != 2'd3) begin
        final_age_q <= final_age_q + 1'b1;
      end
      if (clear) begin
        step_q <= FS_GRANTS;
      end else if (fill_start) begin
        step_q <= env_fill_final ? FS_FINAL : FS_FIRST;
      end else if (next_start) begin
        step_q <= FS_FINAL;
      end else if (extend) begin
        step_q <= FS_EXTEND;
      end
      item_valid_p3 <= item_valid_p2;
      item_valid_p4 <= item_valid_p3 && (step_q == FS_FINAL);
      item_valid_p5 <= item_valid_p4;
    end
  end

  always_ff @(posedge clk) begin
    item_terminal_p3 <= env_item_terminal;
    item_alloc_p3 <= env_item_alloc;
    item_unmet_p3 <= TALLY_W'(env_item_unmet);
    item_held_p3 <= GRANT_WORDS_W'(env_item_held);
    item_maximum_p3 <= GRANT_WORDS_W'(env_item_maximum);
    item_terminal_p4 <= item_terminal_p3;
    item_alloc_p4 <= item_alloc_p3;
    item_maximum_p4 <= item_maximum_p3;
    item_words_p4 <= item_held_p3 + fill_words_p3;
    item_short_p4 <= TALLY_W'(fill_words_p3) != item_unmet_p3;
  end

  // FILL UNDER PROOF
  logic [GRANT_WORDS_W-1:0] extend_words;
  logic [ALLOC_IDX_W-1:0] extend_alloc;
  logic [TERM_W-1:0] extend_terminal;
  logic extend_report_req;
  logic [GRANT_WORDS_W-1:0] extend_size;
  logic [TALLY_W-1:0] reserve;
  logic has_room;

  ask_dba_fill #(
      .NUM_PORTS      (1),
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT),
      .NUM_TERMS      (NUM_TERMS)
  ) u_fill (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .share_fill_port              ('0),
      .share_fill_overhead          (overhead),
      .share_fill_clear             (clear),
      .share_fill_grant_valid       (grant_valid),
      .share_fill_grant_terminal    (TERM_W'(env_grant_terminal)),
      .share_fill_grant_words       (GRANT_WORDS_W'(env_grant_words)),
      .share_fill_start             (fill_start),
      .share_fill_sweep_start       (fill_start || next_start),
      .share_fill_frame_words       (frame_words),
      .share_fill_quiet_words       (quiet_words),
      .share_fill_item_terminal_p2  (TERM_W'(env_item_terminal)),
      .share_fill_item_valid_p3     (item_valid_p3),
      .share_fill_item_terminal_p3  (TERM_W'(item_terminal_p3)),
      .share_fill_item_unmet_p3     (item_unmet_p3),
      .fill_share_words_p3          (fill_words_p3),
      .share_fill_item_valid_p4     (item_valid_p4),
      .share_fill_item_alloc_p4     (item_alloc_p4),
      .share_fill_item_terminal_p4  (TERM_W'(item_terminal_p4)),
      .share_fill_item_report_req_p4(1'b0),
      .share_fill_item_words_p4     (item_words_p4),
      .share_fill_item_maximum_p4   (item_maximum_p4),
      .share_fill_item_short_p4     (item_short_p4),
      .fill_share_extend_words      (extend_words),
      .fill_share_extend_alloc      (extend_alloc),
      .fill_share_extend_terminal   (extend_terminal),
      .fill_share_extend_report_req (extend_report_req),
      .fill_share_extend_size       (extend_size),
      .fill_share_reserve           (reserve),
      .fill_share_has_room          (has_room)
  );

  // BOOKS OF THE FILL
  logic [NUM_TERMS-1:0] open;
  logic filling;
  logic books_differ;
  logic reserve_wrong;
  logic room_broken;
  logic fill_over_unmet;
  logic extension_over_room;
  logic extension_wrong;
  logic last_wrong;
  logic map_over_room;

  ask_grant_fill_books #(
      .NUM_TERMS(NUM_TERMS)
  ) u_books (
      .clk                (clk),
      .rst_n              (rst_n),
      .fill_clear         (clear),
      .overhead           (overhead),
      .frame_words        (frame_words),
      .quiet_words        (quiet_words),
      .grant_valid        (grant_valid),
      .grant_terminal     (env_grant_terminal),
      .grant_words        (GRANT_WORDS_W'(env_grant_words)),
      .fill_start         (fill_start),
      .item_valid_p3      (item_valid_p3),
      .item_terminal_p3   (item_terminal_p3),
      .item_unmet_p3      (item_unmet_p3),
      .fill_words_p3      (fill_words_p3),
      .extend             (extend),
      .extend_words       (extend_words),
      .extend_size        (extend_size),
      .extend_terminal    (extend_terminal[TERM_IDX_W-1:0]),
      .fill_open          (u_fill.open_q[0]),
      .fill_granted       (u_fill.granted_q[0]),
      .fill_reserve       (reserve),
      .fill_room          (u_fill.room_q),
      .fill_last_valid    (u_fill.last_valid_q),
      .fill_last_words    (u_fill.last_words_q),
      .fill_last_maximum  (u_fill.last_maximum_q),
      .fill_last_terminal (u_fill.last_terminal_q[TERM_IDX_W-1:0]),
      .open               (open),
      .filling            (filling),
      .books_differ       (books_differ),
      .reserve_wrong      (reserve_wrong),
      .room_broken        (room_broken),
      .fill_over_unmet    (fill_over_unmet),
      .extension_over_room(extension_over_room),
      .extension_wrong    (extension_wrong),
      .last_wrong         (last_wrong),
      .map_over_room      (map_over_room)
  );

  // An item that holds words before the fill has them from a grant, so its
  // terminal is open.
  logic held_closed;

  assign held_closed = item_valid_p3 && (item_held_p3 != '0) && !open[item_terminal_p3];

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
    assume (!held_closed);
    assume (u_fill.granted_q[0] < TALLY_W'(1 << (TALLY_W - 1)));
  end

  // Port registers change only in the cycle after a clear, as the engine's
  // port plan does, and are held to the extension.
  always_ff @(posedge clk) begin
    if (formal_started && !$past(clear)) begin
      assume (env_overhead == $past(env_overhead));
      assume (env_frame_words == $past(env_frame_words));
      assume (env_quiet_words == $past(env_quiet_words));
    end
  end

  // FILL WITHIN THE WORDS LEFT
  always_comb begin
    assert (!(rst_n && (filling != (step_q != FS_GRANTS))));
    assert (!(rst_n && books_differ));
    assert (!(rst_n && reserve_wrong));
    assert (!(rst_n && room_broken));
    assert (!(rst_n && fill_over_unmet));
    assert (!(rst_n && extension_over_room));
    assert (!(rst_n && extension_wrong));
    assert (!(rst_n && last_wrong));
    assert (!(rst_n && map_over_room));
  end

  // REACHABILITY
  always_comb begin
    cover (rst_n && extend && (extend_words != '0) && (step_q == FS_FINAL));
    cover (rst_n && item_valid_p3 && (fill_words_p3 != '0) && u_fill.opened_last_q);
  end
`endif

endmodule
