// Burst-receiver strobes and expected-burst windows from the active map.
module ask_tl_timeline
  import ask_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [FRAME_CYCLE_W-1:0] tl_line_ahead_cycle,  // cycle of the next clock
    input logic tl_line_rotate,
    input logic [TERMS_PER_PORT-1:0] active_valid,
    input logic [TERMS_PER_PORT-1:0][WORD_POS_W-1:0] active_start,
    input logic active_rate_low,
    input logic [OVERHEAD_W+1:0] active_overhead,
    input logic [OVERHEAD_W-1:0] active_delimiter_words,
    input logic [OVERHEAD_W-1:0] active_tolerance,
    input logic [OVERHEAD_W-1:0] active_strobe_offset,
    input logic [TERMS_PER_PORT-1:0] handed_valid,
    input logic [TERMS_PER_PORT-1:0][WORD_POS_W-1:0] handed_start,
    input logic [OVERHEAD_W-1:0] handed_delimiter_words,
    input logic [OVERHEAD_W-1:0] handed_tolerance,
    output logic handed_first_valid,
    output logic [TERM_W-1:0] handed_first_terminal,
    output logic [WORD_POS_W-1:0] handed_first_start,
    output logic handed_second_valid,
    output logic [TERM_W-1:0] handed_second_terminal,
    output logic [WORD_POS_W-1:0] handed_second_start,
    output logic handed_third_valid,
    output logic [TERM_W-1:0] handed_third_terminal,
    output logic tl_framer_burst_reset,
    output logic tl_framer_burst_window,
    output logic [TERM_W-1:0] tl_framer_burst_terminal,
    output logic tl_framer_rate_low
);

  localparam int unsigned KEY_W = WORD_POS_W + 2;
  // Late enough for the head of a map handed over at the rotation to settle.
  localparam logic [FRAME_CYCLE_W-1:0] PRIME_LOAD_CYCLE = FRAME_CYCLE_W'(8);

  // WORD OF THE NEXT CYCLE
  logic [WORD_POS_W-1:0] word;
  logic                  word_first_cycle;

  assign word = active_rate_low ? {2'b00, tl_line_ahead_cycle[FRAME_CYCLE_W-1:2]} :
      tl_line_ahead_cycle;
  assign word_first_cycle = !active_rate_low || (tl_line_ahead_cycle[1:0] == 2'b00);

  // HEAD OF THE HANDED-OVER MAP
  // The handed-over table changes only at the rotation, so these settle a few
  // cycles later and hold until the next one.
  tl_pointer_t                  head_first_q;
  tl_pointer_t                  head_second_q;
  tl_pointer_t                  head_third_q;
  logic        [WORD_POS_W-1:0] head_first_start_q;
  logic        [WORD_POS_W-1:0] head_second_start_q;
  logic                         head_first_valid;
  logic        [    TERM_W-1:0] head_first_terminal;
  logic                         head_second_found;
  logic        [    TERM_W-1:0] head_second_terminal;
  logic                         head_third_found;
  logic        [    TERM_W-1:0] head_third_terminal;

  ask_tl_next u_head_first (
      .burst_valid  (handed_valid),
      .from_valid   (1'b0),
      .from_terminal('0),
      .next_valid   (head_first_valid),
      .next_terminal(head_first_terminal)
  );

  ask_tl_next u_head_second (
      .burst_valid  (handed_valid),
      .from_valid   (1'b1),
      .from_terminal(head_first_q.terminal),
      .next_valid   (head_second_found),
      .next_terminal(head_second_terminal)
  );

  ask_tl_next u_head_third (
      .burst_valid  (handed_valid),
      .from_valid   (1'b1),
      .from_terminal(head_second_q.terminal),
      .next_valid   (head_third_found),
      .next_terminal(head_third_terminal)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_first_q <= '0;
      head_second_q <= '0;
      head_third_q <= '0;
      head_first_start_q <= '0;
      head_second_start_q <= '0;
    end else begin
      head_first_q <= '{valid: head_first_valid, terminal: head_first_terminal};
      head_second_q <= '{
          valid: head_first_q.valid && head_second_found,
          terminal: head_second_terminal
      };
      head_third_q <= '{
          valid: head_second_q.valid && head_third_found,
          terminal: head_third_terminal
      };
      head_first_start_q <= handed_start[head_first_q.terminal];
      head_second_start_q <= handed_start[head_second_q.terminal];
    end
  end

  tl_cursor_t head;

  assign head = '{
          current: '{
              valid: head_first_q.valid,
              terminal: head_first_q.terminal,
              start: head_first_start_q
          },
          next: '{
              valid: head_second_q.valid,
              terminal: head_second_q.terminal,
              start: head_second_start_q
          },
          after: head_third_q
      };

  assign handed_first_valid = head.current.valid;
  assign handed_first_terminal = head.current.terminal;
  assign handed_first_start = head.current.start;
  assign handed_second_valid = head.next.valid;
  assign handed_second_terminal = head.next.terminal;
  assign handed_second_start = head.next.start;
  assign handed_third_valid = head.after.valid;
  assign handed_third_terminal = head.after.terminal;

  // STROBE WALKER
  tl_cursor_t             strobe_q;
  tl_cursor_t             strobe_step;
  logic       [KEY_W-1:0] strobe_word;
  logic       [KEY_W-1:0] strobe_now;
  logic                   strobe_fire;
  logic                   strobe_passed;


  ask_tl_step u_strobe_step (
      .cursor_next (strobe_q.next),
      .cursor_after(strobe_q.after),
      .burst_valid (active_valid),
      .burst_start (active_start),
      .step        (strobe_step)
  );

  // Both sides carry the overhead so that B + offset never goes negative.
  assign strobe_word = KEY_W'(strobe_q.current.start) + KEY_W'(active_strobe_offset);
  assign strobe_now = KEY_W'(word) + KEY_W'(active_overhead);
  assign strobe_fire = strobe_q.current.valid && word_first_cycle && (strobe_word == strobe_now);
  assign strobe_passed = strobe_q.current.valid && (strobe_word <= strobe_now);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strobe_q <= '0;
    end else if (tl_line_rotate) begin
      strobe_q <= head;
    end else if (strobe_passed) begin
      strobe_q <= strobe_step;
    end
  end

  // WINDOWS OPEN AT WORD 0
  // Several windows can already be open at word 0, so the next map is walked
  // ahead of time and the window walker starts from that burst. The walk
  // restarts from the head once it has settled after the rotation.
  tl_cursor_t prime_q;
  tl_cursor_t prime_step;
  logic       prime_load;
  logic       prime_opens;


  assign prime_load = (tl_line_ahead_cycle == PRIME_LOAD_CYCLE);
  ask_tl_step u_prime_step (
      .cursor_next (prime_q.next),
      .cursor_after(prime_q.after),
      .burst_valid (handed_valid),
      .burst_start (handed_start),
      .step        (prime_step)
  );
  assign prime_opens = prime_q.next.valid &&
      (KEY_W'(prime_q.next.start) <= (KEY_W'(handed_delimiter_words) + KEY_W'(handed_tolerance)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prime_q <= '0;
    end else if (tl_line_rotate) begin
      prime_q <= '0;
    end else if (prime_load) begin
      prime_q.current <= '0;
      prime_q.next <= head.current;
      prime_q.after <= '{valid: head.next.valid, terminal: head.next.terminal};
    end else if (prime_opens) begin
      prime_q <= prime_step;
    end
  end

  // WINDOW WALKER
  // The window shows the latest burst whose window has opened, until it
  // closes. Before the first burst opens, next holds the map's first burst.
  tl_cursor_t              window_q;
  tl_cursor_t              window_step;
  logic       [ KEY_W-1:0] window_edge;
  logic       [ KEY_W-1:0] window_reach;
  logic                    window_opens;
  logic                    window_open_next;
  logic                    window_open_current;
  logic                    window_open;
  logic       [TERM_W-1:0] window_terminal;


  ask_tl_step u_window_step (
      .cursor_next (window_q.next),
      .cursor_after(window_q.after),
      .burst_valid (active_valid),
      .burst_start (active_start),
      .step        (window_step)
  );

  assign window_edge = KEY_W'(word) + KEY_W'(active_delimiter_words);
  assign window_reach = window_edge + KEY_W'(active_tolerance);
  assign window_opens = window_q.next.valid && (KEY_W'(window_q.next.start) <= window_reach);
  assign window_open_next = window_edge <= (KEY_W'(window_q.next.start) + KEY_W'(active_tolerance));
  assign window_open_current = window_q.current.valid &&
      (window_edge <= (KEY_W'(window_q.current.start) + KEY_W'(active_tolerance)));
  assign window_open = window_opens ? window_open_next : window_open_current;
  assign window_terminal = window_opens ? window_q.next.terminal : window_q.current.terminal;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q <= '0;
    end else if (tl_line_rotate) begin
      window_q <= prime_q;
    end else if (window_opens) begin
      window_q <= window_step;
    end
  end

  // OUTPUTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tl_framer_burst_reset <= 1'b0;
      tl_framer_burst_window <= 1'b0;
      tl_framer_burst_terminal <= '0;
      tl_framer_rate_low <= 1'b0;
    end else begin
      tl_framer_burst_reset <= strobe_fire;
      tl_framer_burst_window <= window_open;
      tl_framer_burst_terminal <= window_open ? window_terminal : '0;
      tl_framer_rate_low <= active_rate_low;
    end
  end

  // UNUSED FIELDS
  logic unused_fields;
  assign unused_fields = ^strobe_q.current.terminal;

endmodule
