// Delimiter report attribution and one outcome per burst, for the active and the previous frame.
module ask_tl_delim
  import ask_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [FRAME_TAG_W-1:0] tl_delim_frame_tag,  // current frame mod 4
    input logic [RANGING_FRAME_W-1:0] tl_delim_frame_number,  // current frame, low bits
    input logic tl_delim_frame_last,
    input logic [FRAME_CYCLE_W-1:0] tl_delim_ahead_cycle,
    input logic tl_delim_ahead_parity,
    input logic tl_delim_rotate,
    input logic [TERMS_PER_PORT-1:0] active_valid,
    input logic [TERMS_PER_PORT-1:0][WORD_POS_W-1:0] active_start,
    input logic active_rate_low,
    input logic [WORD_POS_W-1:0] active_quiet_length,
    input logic [OVERHEAD_W-1:0] active_delimiter_words,
    input logic [OVERHEAD_W-1:0] active_tolerance,
    input logic [10:0] active_report_lag,
    input logic [TERMS_PER_PORT-1:0] prev_valid,
    input logic [TERMS_PER_PORT-1:0][WORD_POS_W-1:0] prev_start,
    input logic prev_rate_low,
    input logic [WORD_POS_W-1:0] prev_quiet_length,
    input logic [OVERHEAD_W-1:0] prev_delimiter_words,
    input logic [OVERHEAD_W-1:0] prev_tolerance,
    input logic [10:0] prev_report_lag,
    input logic [WORD_POS_W-1:0] older_quiet_length,
    input logic handed_first_valid,
    input logic [TERM_W-1:0] handed_first_terminal,
    input logic [WORD_POS_W-1:0] handed_first_start,
    input logic handed_second_valid,
    input logic [TERM_W-1:0] handed_second_terminal,
    input logic [WORD_POS_W-1:0] handed_second_start,
    input logic handed_third_valid,
    input logic [TERM_W-1:0] handed_third_terminal,
    input logic ing_tl_delim_valid,
    input delim_event_t ing_tl_delim,
    output logic tl_csr_ranging,
    input logic csr_tl_ranging_pop,
    output ranging_event_t tl_csr_ranging_event,
    output tl_queue_status_t tl_csr_ranging_status,
    output logic [TERM_W-1:0] due_older_terminal,  // outcome_older_terminal a cycle early
    output logic [TERM_W-1:0] due_newer_terminal,  // outcome_newer_terminal a cycle early
    output logic outcome_older_valid,
    output logic [TERM_W-1:0] outcome_older_terminal,
    output outcome_e outcome_older,
    output logic [DRIFT_OFFSET_W-1:0] outcome_older_offset,
    output logic [DRIFT_FRAME_W-1:0] outcome_older_frame,
    output logic outcome_newer_valid,
    output logic [TERM_W-1:0] outcome_newer_terminal,
    output outcome_e outcome_newer,
    output logic [DRIFT_OFFSET_W-1:0] outcome_newer_offset,
    output logic [DRIFT_FRAME_W-1:0] outcome_newer_frame
);

  localparam int unsigned KEY_W = WORD_POS_W + 2;
  localparam int unsigned CLOCK_W = WORD_POS_W + 1;
  localparam logic [CLOCK_W-1:0] WORDS_HIGH = CLOCK_W'(FRAME_CYCLES);
  localparam logic [CLOCK_W-1:0] WORDS_LOW = CLOCK_W'(FRAME_CYCLES / 4);
  // Outcomes are taken this many cycles after their due cycle, once every
  // report that arrived by then has passed the attribution pipeline.
  localparam int unsigned OUTCOME_DELAY = 5;
  localparam int unsigned QUEUE_PTR_W = $clog2(TL_QUEUE_DEPTH);
  localparam logic [TL_QUEUE_COUNT_W-1:0] QUEUE_FULL = TL_QUEUE_COUNT_W'(TL_QUEUE_DEPTH);

  function automatic logic [CLOCK_W-1:0] frame_words(input logic rate_low);
    return rate_low ? WORDS_LOW : WORDS_HIGH;
  endfunction

  // ARRIVAL
  // In the last cycle of a frame the tables have already rotated, so the
  // report's frame sits one table further back.
  logic                            arrive_now;
  logic                            arrive_before;
  logic                            hit_active;
  logic                            hit_prev;
  logic                            hit_older;
  logic           [WORD_POS_W-1:0] hit_quiet_length;
  logic                            hit_rate_low;
  logic                            hit_quiet;
  logic                            hit_frame;
  logic                            ranging_q;
  ranging_event_t                  ranging_entry_q;

  assign arrive_now = ing_tl_delim_valid && (ing_tl_delim.frame_tag == tl_delim_frame_tag);
  assign arrive_before = ing_tl_delim_valid &&
      (ing_tl_delim.frame_tag == (tl_delim_frame_tag - 1'b1));
  assign hit_active = arrive_now && !tl_delim_frame_last;
  assign hit_prev = tl_delim_frame_last ? arrive_now : arrive_before;
  assign hit_older = arrive_before && tl_delim_frame_last;

  always_comb begin
    if (hit_active) begin
      hit_quiet_length = active_quiet_length;
      hit_rate_low = active_rate_low;
    end else if (hit_prev) begin
      hit_quiet_length = prev_quiet_length;
      hit_rate_low = prev_rate_low;
    end else begin
      hit_quiet_length = older_quiet_length;
      hit_rate_low = 1'b0;
    end
  end

  assign hit_quiet = (ing_tl_delim.word < hit_quiet_length);
  assign hit_frame = (CLOCK_W'(ing_tl_delim.word) < frame_words(hit_rate_low));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ranging_q <= 1'b0;
    end else begin
      ranging_q <= (hit_active || hit_prev || hit_older) && hit_quiet;
    end
  end

  always_ff @(posedge clk) begin
    if (ing_tl_delim_valid) begin
      ranging_entry_q.valid <= 1'b1;
      ranging_entry_q.frame <= arrive_now ? tl_delim_frame_number : tl_delim_frame_number - 1'b1;
      ranging_entry_q.word  <= ing_tl_delim.word;
    end
  end

  assign tl_csr_ranging = ranging_q;

  // RANGING QUEUE
  // A pop takes the head as it stood in the read cycle. A push in the same
  // cycle lands behind it and uses the room the pop frees.
  ranging_event_t                        ranging_store_q   [TL_QUEUE_DEPTH];
  logic           [     QUEUE_PTR_W-1:0] ranging_read_q;
  logic           [     QUEUE_PTR_W-1:0] ranging_write_q;
  logic           [TL_QUEUE_COUNT_W-1:0] ranging_count_q;
  logic           [    TL_DROPPED_W-1:0] ranging_dropped_q;
  logic                                  ranging_pop;
  logic                                  ranging_take;
  logic                                  ranging_drop;

  assign ranging_pop  = csr_tl_ranging_pop && (ranging_count_q != '0);
  assign ranging_take = ranging_q && ((ranging_count_q != QUEUE_FULL) || ranging_pop);
  assign ranging_drop = ranging_q && !ranging_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ranging_read_q <= '0;
      ranging_write_q <= '0;
      ranging_count_q <= '0;
      ranging_dropped_q <= '0;
    end else begin
      if (ranging_pop) begin
        ranging_read_q <= ranging_read_q + 1'b1;
      end
      if (ranging_take) begin
        ranging_write_q <= ranging_write_q + 1'b1;
      end
      if (ranging_take && !ranging_pop) begin
        ranging_count_q <= ranging_count_q + 1'b1;
      end else if (ranging_pop && !ranging_take) begin
        ranging_count_q <= ranging_count_q - 1'b1;
      end
      if (ranging_drop) begin
        ranging_dropped_q <= ranging_dropped_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ranging_take) begin
      ranging_store_q[ranging_write_q] <= ranging_entry_q;
    end
  end

  always_comb begin
    tl_csr_ranging_event = '0;
    if (ranging_count_q != '0) begin
      tl_csr_ranging_event = ranging_store_q[ranging_read_q];
    end
  end

  assign tl_csr_ranging_status = '{dropped: ranging_dropped_q, entries: ranging_count_q};

  // STAGE 1, SPLIT THE TABLE AT THE REPORT WORD
  // Every stage moves a report from the active to the previous table at the
  // rotation and drops one that was already on the previous table. The key,
  // report word plus delimiter words, is formed on arrival. After a rotation
  // in the arrival cycle the report's table is the previous one, whose
  // delimiter words are those of the active table at arrival.
  logic                                      s1_valid_q;
  logic                                      s1_prev_q;
  logic                                      s1_set_q;
  logic [         KEY_W-1:0]                 s1_key_q;
  logic [TERMS_PER_PORT-1:0]                 s1_table_valid;
  logic [TERMS_PER_PORT-1:0][WORD_POS_W-1:0] s1_table_start;
  logic [TERMS_PER_PORT-1:0]                 s1_below;
  logic [TERMS_PER_PORT-1:0]                 s1_after;
  logic [TERMS_PER_PORT-1:0]                 s1_below_reversed;
  logic                                      s1_later_valid;
  logic [        TERM_W-1:0]                 s1_later_terminal;
  logic                                      s1_earlier_valid;
  logic [        TERM_W-1:0]                 s1_earlier_reversed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_prev_q  <= 1'b0;
      s1_set_q   <= 1'b0;
      s1_key_q   <= '0;
    end else begin
      s1_valid_q <= (hit_active || hit_prev) && !hit_quiet && hit_frame &&
          !(tl_delim_rotate && hit_prev);
      s1_prev_q <= hit_prev || tl_delim_rotate;
      s1_set_q <= ing_tl_delim.frame_tag[0];
      s1_key_q <= KEY_W'(ing_tl_delim.word) +
          KEY_W'((hit_prev && !tl_delim_rotate) ? prev_delimiter_words : active_delimiter_words);
    end
  end

  assign s1_table_valid = s1_prev_q ? prev_valid : active_valid;
  assign s1_table_start = s1_prev_q ? prev_start : active_start;

  always_comb begin
    for (int t = 0; t < TERMS_PER_PORT; t++) begin
      s1_below[t] = s1_table_valid[t] && (KEY_W'(s1_table_start[t]) <= s1_key_q);
      s1_below_reversed[TERM_W'(TERMS_PER_PORT-1-t)] = s1_below[t];
    end
  end

  assign s1_after = s1_table_valid & ~s1_below;

  ask_tl_next u_later (
      .burst_valid  (s1_after),
      .from_valid   (1'b0),
      .from_terminal('0),
      .next_valid   (s1_later_valid),
      .next_terminal(s1_later_terminal)
  );

  ask_tl_next u_earlier (
      .burst_valid  (s1_below_reversed),
      .from_valid   (1'b0),
      .from_terminal('0),
      .next_valid   (s1_earlier_valid),
      .next_terminal(s1_earlier_reversed)
  );

  // STAGE 2, NEAREST EXPECTED DELIMITER
  logic                                      s2_valid_q;
  logic                                      s2_prev_q;
  logic                                      s2_set_q;
  logic [         KEY_W-1:0]                 s2_key_q;
  logic                                      s2_earlier_valid_q;
  logic [        TERM_W-1:0]                 s2_earlier_q;
  logic                                      s2_later_valid_q;
  logic [        TERM_W-1:0]                 s2_later_q;
  logic [TERMS_PER_PORT-1:0][WORD_POS_W-1:0] s2_table_start;
  logic [         KEY_W-1:0]                 s2_tolerance;
  logic [         KEY_W-1:0]                 s2_earlier_start;
  logic [         KEY_W-1:0]                 s2_later_start;
  logic                                      s2_pick_earlier;
  logic [         KEY_W-1:0]                 s2_low;
  logic [         KEY_W-1:0]                 s2_high;
  logic                                      s2_earlier_on_time;
  logic                                      s2_later_on_time;
  logic                                      s2_on_time;
  logic [         KEY_W-1:0]                 s2_earlier_offset;
  logic [         KEY_W-1:0]                 s2_later_offset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_prev_q <= 1'b0;
      s2_set_q <= 1'b0;
      s2_key_q <= '0;
      s2_earlier_valid_q <= 1'b0;
      s2_earlier_q <= '0;
      s2_later_valid_q <= 1'b0;
      s2_later_q <= '0;
    end else begin
      s2_valid_q <= s1_valid_q && (s1_earlier_valid || s1_later_valid) &&
          !(tl_delim_rotate && s1_prev_q);
      s2_prev_q <= s1_prev_q || tl_delim_rotate;
      s2_set_q <= s1_set_q;
      s2_key_q <= s1_key_q;
      s2_earlier_valid_q <= s1_earlier_valid;
      s2_earlier_q <= TERM_W'(TERMS_PER_PORT - 1) - s1_earlier_reversed;
      s2_later_valid_q <= s1_later_valid;
      s2_later_q <= s1_later_terminal;
    end
  end

  assign s2_table_start = s2_prev_q ? prev_start : active_start;
  assign s2_tolerance = KEY_W'(s2_prev_q ? prev_tolerance : active_tolerance);
  assign s2_earlier_start = KEY_W'(s2_table_start[s2_earlier_q]);
  assign s2_later_start = KEY_W'(s2_table_start[s2_later_q]);

  // A report exactly between two expected delimiters belongs to the earlier burst.
  assign s2_pick_earlier = !s2_later_valid_q ||
      (s2_earlier_valid_q && ({s2_key_q[KEY_W-2:0], 1'b0} <= (s2_earlier_start + s2_later_start)));

  // Both candidates are judged against window bounds taken from registers,
  // so no adder follows the table reads.
  assign s2_high = s2_key_q + s2_tolerance;
  assign s2_low = (s2_key_q > s2_tolerance) ? (s2_key_q - s2_tolerance) : '0;
  assign s2_earlier_on_time = (s2_low <= s2_earlier_start) && (s2_earlier_start <= s2_high);
  assign s2_later_on_time = (s2_low <= s2_later_start) && (s2_later_start <= s2_high);
  assign s2_on_time = s2_pick_earlier ? s2_earlier_on_time : s2_later_on_time;

  // Key minus start equals report word minus D. Only on-time offsets are
  // kept, and those fit the narrow field.
  assign s2_earlier_offset = s2_key_q - s2_earlier_start;
  assign s2_later_offset = s2_key_q - s2_later_start;

  // STAGE 3, RECORD THE REPORT
  logic                                          s3_valid_q;
  logic                                          s3_prev_q;
  logic                                          s3_set_q;
  logic [        TERM_W-1:0]                     s3_owner_q;
  logic                                          s3_on_time_q;
  logic [DRIFT_OFFSET_W-1:0]                     s3_offset_q;
  logic [TERMS_PER_PORT-1:0]                     seen_q       [2];
  logic [TERMS_PER_PORT-1:0]                     on_time_q    [2];
  logic [TERMS_PER_PORT-1:0][DRIFT_OFFSET_W-1:0] offset_q     [2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
      s3_prev_q <= 1'b0;
      s3_set_q <= 1'b0;
      s3_owner_q <= '0;
      s3_on_time_q <= 1'b0;
      s3_offset_q <= '0;
    end else begin
      s3_valid_q <= s2_valid_q && !(tl_delim_rotate && s2_prev_q);
      s3_prev_q <= s2_prev_q || tl_delim_rotate;
      s3_set_q <= s2_set_q;
      s3_owner_q <= s2_pick_earlier ? s2_earlier_q : s2_later_q;
      s3_on_time_q <= s2_on_time;
      s3_offset_q <= DRIFT_OFFSET_W'(s2_pick_earlier ? s2_earlier_offset : s2_later_offset);
    end
  end

  // The set of the frame that becomes active is cleared at the rotation.
  for (genvar s = 0; s < 2; s++) begin : g_set
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        seen_q[s] <= '0;
        on_time_q[s] <= '0;
      end else if (tl_delim_rotate && (tl_delim_ahead_parity != 1'(s))) begin
        seen_q[s] <= '0;
        on_time_q[s] <= '0;
      end else if (s3_valid_q && (s3_set_q == 1'(s)) && !(tl_delim_rotate && s3_prev_q)) begin
        seen_q[s][s3_owner_q] <= 1'b1;
        if (s3_on_time_q) begin
          on_time_q[s][s3_owner_q] <= 1'b1;
        end
      end
    end

    // The latest on-time report of a burst gives its offset.
    always_ff @(posedge clk) begin
      if (s3_valid_q && s3_on_time_q && (s3_set_q == 1'(s)) && !(tl_delim_rotate && s3_prev_q)) begin
        offset_q[s][s3_owner_q] <= s3_offset_q;
      end
    end
  end

  // OUTCOME WALKERS
  // Each walker closes its bursts in time order at the last cycle of word
  // span end + REPORT_LAG. The newer one follows the active map and is handed
  // to the older one at the rotation.
  logic [CLOCK_W-1:0] newer_clock;
  logic               newer_last_cycle;
  logic [CLOCK_W-1:0] older_clock;
  logic               older_last_cycle;

  assign newer_clock = active_rate_low ? CLOCK_W'(tl_delim_ahead_cycle[FRAME_CYCLE_W-1:2]) :
      CLOCK_W'(tl_delim_ahead_cycle);
  assign newer_last_cycle = !active_rate_low || (tl_delim_ahead_cycle[1:0] == 2'b11);
  assign older_clock = frame_words(
      prev_rate_low
  ) + (prev_rate_low ? CLOCK_W'(tl_delim_ahead_cycle[FRAME_CYCLE_W-1:2]) :
       CLOCK_W'(tl_delim_ahead_cycle));
  assign older_last_cycle = !prev_rate_low || (tl_delim_ahead_cycle[1:0] == 2'b11);

  tl_cursor_t             head;
  tl_cursor_t             newer_q;
  tl_cursor_t             newer_step;
  logic       [KEY_W-1:0] newer_close;
  logic       [KEY_W-1:0] newer_now;
  logic                   newer_due;
  tl_cursor_t             older_q;
  tl_cursor_t             older_step;
  logic       [KEY_W-1:0] older_close;
  logic       [KEY_W-1:0] older_now;
  logic                   older_due;

  assign head = '{
          current: '{
              valid: handed_first_valid,
              terminal: handed_first_terminal,
              start: handed_first_start
          },
          next: '{
              valid: handed_second_valid,
              terminal: handed_second_terminal,
              start: handed_second_start
          },
          after: '{valid: handed_third_valid, terminal: handed_third_terminal}
      };



  ask_tl_step u_newer_step (
      .cursor_next (newer_q.next),
      .cursor_after(newer_q.after),
      .burst_valid (active_valid),
      .burst_start (active_start),
      .step        (newer_step)
  );
  ask_tl_step u_older_step (
      .cursor_next (older_q.next),
      .cursor_after(older_q.after),
      .burst_valid (prev_valid),
      .burst_start (prev_start),
      .step        (older_step)
  );

  // Both sides carry the delimiter words. The last burst owns the words to
  // the end of its frame.
  always_comb begin
    if (newer_q.next.valid) begin
      newer_close = ((KEY_W'(newer_q.current.start) + KEY_W'(newer_q.next.start)) >> 1) +
          KEY_W'(active_report_lag);
    end else begin
      newer_close = KEY_W'(frame_words(active_rate_low)) - 1'b1 + KEY_W'(active_delimiter_words) +
          KEY_W'(active_report_lag);
    end
    if (older_q.next.valid) begin
      older_close = ((KEY_W'(older_q.current.start) + KEY_W'(older_q.next.start)) >> 1) +
          KEY_W'(prev_report_lag);
    end else begin
      older_close = KEY_W'(frame_words(prev_rate_low)) - 1'b1 + KEY_W'(prev_delimiter_words) +
          KEY_W'(prev_report_lag);
    end
  end

  assign newer_now = KEY_W'(newer_clock) + KEY_W'(active_delimiter_words);
  assign older_now = KEY_W'(older_clock) + KEY_W'(prev_delimiter_words);
  assign newer_due = newer_q.current.valid && newer_last_cycle && (newer_now >= newer_close);
  assign older_due = older_q.current.valid && older_last_cycle && (older_now >= older_close);

  // At the rotation the newer walker's position passes to the older one and
  // the newer one starts on the handed-over map.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      newer_q <= '0;
      older_q <= '0;
    end else if (tl_delim_rotate) begin
      newer_q <= head;
      older_q <= newer_due ? newer_step : newer_q;
    end else begin
      if (newer_due) begin
        newer_q <= newer_step;
      end
      if (older_due) begin
        older_q <= older_step;
      end
    end
  end

  // OUTCOME DELAY LINE
  typedef struct packed {
    logic older_due;
    logic [TERM_W-1:0] older_terminal;
    logic [DRIFT_FRAME_W-1:0] older_frame;
    logic newer_due;
    logic [TERM_W-1:0] newer_terminal;
    logic [DRIFT_FRAME_W-1:0] newer_frame;
  } due_t;

  // The newer walker follows the frame after the rotation, which already
  // counts in the last cycle of a frame.
  logic [DRIFT_FRAME_W-1:0] ahead_frame;

  assign ahead_frame = DRIFT_FRAME_W'(tl_delim_frame_number) + DRIFT_FRAME_W'(tl_delim_frame_last);

  due_t due_q[OUTCOME_DELAY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int d = 0; d < OUTCOME_DELAY; d++) begin
        due_q[d] <= '0;
      end
    end else begin
      due_q[0].older_due <= older_due;
      due_q[0].older_terminal <= older_q.current.terminal;
      due_q[0].older_frame <= ahead_frame - 1'b1;
      due_q[0].newer_due <= newer_due;
      due_q[0].newer_terminal <= newer_q.current.terminal;
      due_q[0].newer_frame <= ahead_frame;
      for (int d = 1; d < OUTCOME_DELAY; d++) begin
        due_q[d] <= due_q[d-1];
      end
    end
  end

  // OUTCOMES
  function automatic outcome_e judge(input logic seen, input logic on_time);
    if (on_time) begin
      return OUTCOME_ON_TIME;
    end else if (seen) begin
      return OUTCOME_OUT_OF_WINDOW;
    end
    return OUTCOME_MISSING;
  endfunction

  due_t due_last;
  logic older_set;
  logic newer_set;
  logic older_on_time;
  logic newer_on_time;

  assign due_last = due_q[OUTCOME_DELAY-1];
  assign older_set = due_last.older_frame[0];
  assign newer_set = due_last.newer_frame[0];
  assign older_on_time = on_time_q[older_set][due_last.older_terminal];
  assign newer_on_time = on_time_q[newer_set][due_last.newer_terminal];
  assign due_older_terminal = due_last.older_terminal;
  assign due_newer_terminal = due_last.newer_terminal;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outcome_older_valid <= 1'b0;
      outcome_older_terminal <= '0;
      outcome_older <= OUTCOME_NONE;
      outcome_older_offset <= '0;
      outcome_older_frame <= '0;
      outcome_newer_valid <= 1'b0;
      outcome_newer_terminal <= '0;
      outcome_newer <= OUTCOME_NONE;
      outcome_newer_offset <= '0;
      outcome_newer_frame <= '0;
    end else begin
      outcome_older_valid <= due_last.older_due;
      outcome_older_terminal <= due_last.older_terminal;
      outcome_older <= judge(seen_q[older_set][due_last.older_terminal], older_on_time);
      outcome_older_offset <= older_on_time ? offset_q[older_set][due_last.older_terminal] : '0;
      outcome_older_frame <= due_last.older_frame;
      outcome_newer_valid <= due_last.newer_due;
      outcome_newer_terminal <= due_last.newer_terminal;
      outcome_newer <= judge(seen_q[newer_set][due_last.newer_terminal], newer_on_time);
      outcome_newer_offset <= newer_on_time ? offset_q[newer_set][due_last.newer_terminal] : '0;
      outcome_newer_frame <= due_last.newer_frame;
    end
  end

endmodule
