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
    input logic handed_first_valid,
    input logic [TERM_W-1:0] handed_first_terminal,
    output logic tl_framer_burst_reset,
    output logic tl_framer_burst_window,
    output logic [TERM_W-1:0] tl_framer_burst_terminal,
    output logic tl_framer_rate_low
);

  localparam int unsigned KEY_W = WORD_POS_W + 2;

  // WORD OF THE NEXT CYCLE
  logic [WORD_POS_W-1:0] word;
  logic                  word_first_cycle;

  assign word = active_rate_low ? {2'b00, tl_line_ahead_cycle[FRAME_CYCLE_W-1:2]} :
      tl_line_ahead_cycle;
  assign word_first_cycle = !active_rate_low || (tl_line_ahead_cycle[1:0] == 2'b00);

  // STROBE WALKER
  logic              strobe_valid_q;
  logic [TERM_W-1:0] strobe_terminal_q;
  logic              strobe_next_valid;
  logic [TERM_W-1:0] strobe_next_terminal;
  logic [ KEY_W-1:0] strobe_word;
  logic [ KEY_W-1:0] strobe_now;
  logic              strobe_fire;
  logic              strobe_passed;

  ask_tl_next u_strobe_next (
      .burst_valid  (active_valid),
      .from_valid   (strobe_valid_q),
      .from_terminal(strobe_terminal_q),
      .next_valid   (strobe_next_valid),
      .next_terminal(strobe_next_terminal)
  );

  // Both sides carry the overhead so that B + offset never goes negative.
  assign strobe_word = KEY_W'(active_start[strobe_terminal_q]) + KEY_W'(active_strobe_offset);
  assign strobe_now = KEY_W'(word) + KEY_W'(active_overhead);
  assign strobe_fire = strobe_valid_q && word_first_cycle && (strobe_word == strobe_now);
  assign strobe_passed = strobe_valid_q && (strobe_word <= strobe_now);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strobe_valid_q <= 1'b0;
      strobe_terminal_q <= '0;
    end else if (tl_line_rotate) begin
      strobe_valid_q <= handed_first_valid;
      strobe_terminal_q <= handed_first_terminal;
    end else if (strobe_passed) begin
      strobe_valid_q <= strobe_next_valid;
      strobe_terminal_q <= strobe_next_terminal;
    end
  end

  // WINDOW WALKER
  // The window shows the latest burst whose window has opened, until it closes.
  logic              window_valid_q;
  logic [TERM_W-1:0] window_terminal_q;
  logic              window_next_valid;
  logic [TERM_W-1:0] window_next_terminal;
  logic [ KEY_W-1:0] window_reach;
  logic              window_opens;
  logic              window_valid;
  logic [TERM_W-1:0] window_terminal;
  logic [ KEY_W-1:0] window_close;
  logic              window_open;

  ask_tl_next u_window_next (
      .burst_valid  (active_valid),
      .from_valid   (window_valid_q),
      .from_terminal(window_terminal_q),
      .next_valid   (window_next_valid),
      .next_terminal(window_next_terminal)
  );

  assign window_reach = KEY_W'(word) + KEY_W'(active_delimiter_words) + KEY_W'(active_tolerance);
  assign window_opens = window_next_valid &&
      (KEY_W'(active_start[window_next_terminal]) <= window_reach);
  assign window_valid = window_opens || window_valid_q;
  assign window_terminal = window_opens ? window_next_terminal : window_terminal_q;
  assign window_close = KEY_W'(active_start[window_terminal]) + KEY_W'(active_tolerance);
  assign window_open = window_valid &&
      ((KEY_W'(word) + KEY_W'(active_delimiter_words)) <= window_close);

  // WINDOWS OPEN AT WORD 0
  // Several windows can already be open at word 0, so the next map is walked
  // ahead of time and the walker starts from that burst.
  logic              prime_valid_q;
  logic [TERM_W-1:0] prime_terminal_q;
  logic              prime_next_valid;
  logic [TERM_W-1:0] prime_next_terminal;
  logic              prime_opens;

  ask_tl_next u_prime_next (
      .burst_valid  (handed_valid),
      .from_valid   (prime_valid_q),
      .from_terminal(prime_terminal_q),
      .next_valid   (prime_next_valid),
      .next_terminal(prime_next_terminal)
  );

  assign prime_opens = prime_next_valid &&
      (KEY_W'(handed_start[prime_next_terminal]) <=
       (KEY_W'(handed_delimiter_words) + KEY_W'(handed_tolerance)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prime_valid_q <= 1'b0;
      prime_terminal_q <= '0;
    end else if (tl_line_rotate) begin
      prime_valid_q <= 1'b0;
      prime_terminal_q <= '0;
    end else if (prime_opens) begin
      prime_valid_q <= 1'b1;
      prime_terminal_q <= prime_next_terminal;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_valid_q <= 1'b0;
      window_terminal_q <= '0;
    end else if (tl_line_rotate) begin
      window_valid_q <= prime_valid_q;
      window_terminal_q <= prime_terminal_q;
    end else begin
      window_valid_q <= window_valid;
      window_terminal_q <= window_terminal;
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

endmodule
