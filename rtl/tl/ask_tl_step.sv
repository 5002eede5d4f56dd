// One step of a burst walker along its burst table.
module ask_tl_step
  import ask_pkg::*;
(
    input  tl_burst_t                                        cursor_next,
    input  tl_pointer_t                                      cursor_after,
    input  logic        [TERMS_PER_PORT-1:0]                 burst_valid,
    input  logic        [TERMS_PER_PORT-1:0][WORD_POS_W-1:0] burst_start,
    output tl_cursor_t                                       step
);

  logic              after_found;
  logic [TERM_W-1:0] after_terminal;

  ask_tl_next u_after (
      .burst_valid  (burst_valid),
      .from_valid   (1'b1),
      .from_terminal(cursor_after.terminal),
      .next_valid   (after_found),
      .next_terminal(after_terminal)
  );

  assign step = '{
          current: cursor_next,
          next: tl_read_burst(cursor_after, burst_start),
          after: '{valid: cursor_after.valid && after_found, terminal: after_terminal}
      };

endmodule
