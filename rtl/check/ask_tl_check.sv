// Assertions for the burst timeline of one port.
module ask_tl_check
  import ask_pkg::*;
#(
    parameter int unsigned PORT = 0,
    parameter int unsigned ALLOCS_PER_PORT = 512,
    parameter int unsigned CURSORS = 6,
    localparam int unsigned KEY_W = WORD_POS_W + 2,
    localparam int unsigned ROW_W = 1 + DRIFT_OFFSET_W + $bits(terminal_row_t)
) (
    input logic clk,
    input logic rst_n,
    input logic frame_last,
    input logic [FRAME_CYCLE_W-1:0] frame_cycle,
    input logic [FRAME_CYCLE_W-1:0] ahead_cycle_q,
    input logic rotate,
    input logic dba_tl_write_valid,
    input logic [PORT_W-1:0] write_port,
    input logic [MAP_SLOT_W-1:0] write_slot,
    input logic dba_tl_done_valid,
    input logic [PORT_W-1:0] done_port,
    input logic [MAP_SLOT_W:0] done_count,
    input logic selected_q,
    input logic charge_busy_q,
    input logic tl_dem_charge_valid,
    input logic [3:0] bank_write,
    input logic [3:0] bank_charge,
    input logic [3:0] bank_stream,
    input logic [1:0] role_active_q,
    input logic [1:0] role_handed_q,
    input logic [1:0] role_full_q,
    input logic [1:0] role_fallback_q,
    input logic [2:0] stream_fill_q,
    input logic stream_push,
    input logic stream_pop,
    input logic tl_framer_grant_valid,
    input logic tl_framer_grant_ready,
    input logic [ALLOC_W-1:0] tl_framer_grant_alloc,
    input logic [WORD_POS_W-1:0] tl_framer_grant_start,
    input logic [GRANT_WORDS_W-1:0] tl_framer_grant_size,
    input logic tl_framer_grant_report_req,
    input logic tl_framer_grant_quiet,
    input logic tl_framer_grant_last,
    input logic tl_framer_grant_fallback,
    input logic tl_framer_burst_window,
    input logic [TERM_W-1:0] tl_framer_burst_terminal,
    input logic tl_csr_pass_late,
    input logic cfg_req_valid,
    input logic cfg_ack,
    input logic cfg_error,
    input logic [CURSORS-1:0] cursor_enable,
    input logic [CURSORS-1:0][TERMS_PER_PORT-1:0] cursor_table_valid,
    input logic [CURSORS-1:0][TERMS_PER_PORT-1:0][WORD_POS_W-1:0] cursor_table_start,
    input logic [CURSORS-1:0] cursor_current_valid,
    input logic [CURSORS-1:0][TERM_W-1:0] cursor_current_terminal,
    input logic [CURSORS-1:0][WORD_POS_W-1:0] cursor_current_start,
    input logic [CURSORS-1:0] cursor_next_valid,
    input logic [CURSORS-1:0][TERM_W-1:0] cursor_next_terminal,
    input logic [CURSORS-1:0][WORD_POS_W-1:0] cursor_next_start,
    input logic [CURSORS-1:0] cursor_after_valid,
    input logic [CURSORS-1:0][TERM_W-1:0] cursor_after_terminal,
    input logic fallback_handed,
    input logic outcome_older_valid,
    input logic [1:0] outcome_older,
    input logic outcome_newer_valid,
    input logic [1:0] outcome_newer,
    input logic [ROW_W-1:0] older_read_row,
    input logic [ROW_W-1:0] older_stored_row,
    input logic [ROW_W-1:0] newer_read_row,
    input logic [ROW_W-1:0] newer_stored_row,
    input logic delim_valid_s2,
    input logic [KEY_W-1:0] delim_word_s2,
    input logic [KEY_W-1:0] delim_start_s2,
    input logic [KEY_W-1:0] delim_tolerance_s2,
    input logic old_rate_due,
    input logic handover_start,
    input logic stream_issue,
    input logic stream_cut,
    input logic inflight_quiet,
    input logic drift_older,
    input logic drift_newer,
    input logic [1:0] drift_taken,
    input logic [1:0] drift_lost,
    input logic [TL_QUEUE_COUNT_W-1:0] drift_count,
    input logic [TL_DROPPED_W-1:0] drift_dropped,
    input logic drift_pop,
    input logic drift_head_valid,
    input logic ranging_push,
    input logic ranging_take,
    input logic ranging_drop,
    input logic [TL_QUEUE_COUNT_W-1:0] ranging_count,
    input logic [TL_DROPPED_W-1:0] ranging_dropped,
    input logic ranging_pop,
    input logic ranging_head_valid
);

  localparam int unsigned STREAM_DEPTH = 4;
  localparam logic [PORT_W-1:0] PORT_ID = PORT_W'(PORT);
  localparam int unsigned GRANT_BITS = ALLOC_W + WORD_POS_W + GRANT_WORDS_W + 4;

  // PAST VALUES
  // The previous cycle's values are kept in local registers in place of $past and $stable, which
  // cost the simulator far more. They only sample, so they have no reset.
  logic [  GRANT_BITS-1:0] grant;
  logic [  GRANT_BITS-1:0] grant_q;
  logic [TL_DROPPED_W-1:0] drift_dropped_q;
  logic [             1:0] drift_lost_q;
  logic [TL_DROPPED_W-1:0] ranging_dropped_q;
  logic                    ranging_drop_q;
  logic                    cfg_req_valid_q;

  assign grant = {
    tl_framer_grant_alloc,
    tl_framer_grant_start,
    tl_framer_grant_size,
    tl_framer_grant_report_req,
    tl_framer_grant_quiet,
    tl_framer_grant_last,
    tl_framer_grant_fallback
  };

  always_ff @(posedge clk) begin
    grant_q <= grant;
    drift_dropped_q <= drift_dropped;
    drift_lost_q <= drift_lost;
    ranging_dropped_q <= ranging_dropped;
    ranging_drop_q <= ranging_drop;
    cfg_req_valid_q <= cfg_req_valid;
  end

  // GRANT HANDSHAKE
  assert property (@(posedge clk) disable iff (!rst_n)
      tl_framer_grant_valid && !tl_framer_grant_ready |=> tl_framer_grant_valid)
  else $error("grant valid dropped before ready");

  assert property (@(posedge clk) disable iff (!rst_n)
      tl_framer_grant_valid && !tl_framer_grant_ready |=> grant == grant_q)
  else $error("grant record changed while stalled");

  assert property (@(posedge clk) !rst_n |-> !tl_framer_grant_valid)
  else $error("grant valid during reset");

  // HANDOVER FIFO
  assert property (@(posedge clk) disable iff (!rst_n) stream_fill_q <= 3'(STREAM_DEPTH))
  else $error("handover fifo overflow");

  assert property (@(posedge clk) disable iff (!rst_n)
      stream_push && !stream_pop |-> stream_fill_q < 3'(STREAM_DEPTH))
  else $error("push into a full handover fifo");

  assert property (@(posedge clk) disable iff (!rst_n) stream_pop |-> stream_fill_q != '0)
  else $error("pop from an empty handover fifo");

  // MAPS NEVER INTERLEAVE
  // Every record pushed after a map's quiet record must belong to that map.
  // A handover start numbers a new map only after a record was issued under the current number,
  // because a map cut before any of its records was read is never offered. Records issued in turn
  // then differ by at most one, however long the framer stalls, so the number cannot wrap.
  logic [1:0] map_issue_q;  // map of the records issued now
  logic [1:0] map_inflight_q;  // map of the last issued record
  logic [1:0] map_pushed_q;  // map of the last pushed record
  logic       map_used;

  assign map_used = stream_issue || (map_inflight_q == map_issue_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_issue_q <= '0;
      map_inflight_q <= '0;
      map_pushed_q <= '0;
    end else begin
      if (handover_start && map_used) begin
        map_issue_q <= map_issue_q + 1'b1;
      end
      if (stream_issue) begin
        map_inflight_q <= map_issue_q;
      end
      if (stream_push) begin
        map_pushed_q <= map_inflight_q;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      stream_push && !inflight_quiet |-> map_inflight_q == map_pushed_q)
  else $error("handover record of one map after the start of the next");

  assert property (@(posedge clk) disable iff (!rst_n)
      stream_push && inflight_quiet |-> map_inflight_q == map_pushed_q + 1'b1)
  else $error("quiet record inside a map");

  cover_handover_cut :
  cover property (@(posedge clk) disable iff (!rst_n) stream_cut);

  // EVENT QUEUES
  localparam logic [TL_QUEUE_COUNT_W-1:0] QUEUE_FULL = TL_QUEUE_COUNT_W'(TL_QUEUE_DEPTH);

  assert property (@(posedge clk) disable iff (!rst_n)
      drift_count <= QUEUE_FULL && ranging_count <= QUEUE_FULL)
  else $error("event queue over its depth");

  assert property (@(posedge clk) disable iff (!rst_n)
      2'(drift_older) + 2'(drift_newer) == drift_taken + drift_lost)
  else $error("drift event neither queued nor counted");

  assert property (@(posedge clk) disable iff (!rst_n)
      drift_lost != '0 |=> drift_count == QUEUE_FULL)
  else $error("drift event dropped with room in the queue");

  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> drift_dropped == drift_dropped_q + TL_DROPPED_W'(drift_lost_q))
  else $error("dropped drift events not counted");

  assert property (@(posedge clk) disable iff (!rst_n) ranging_push == (ranging_take || ranging_drop))
  else $error("ranging report neither queued nor counted");

  assert property (@(posedge clk) disable iff (!rst_n) ranging_drop |=> ranging_count == QUEUE_FULL)
  else $error("ranging report dropped with room in the queue");

  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> ranging_dropped == ranging_dropped_q + TL_DROPPED_W'(ranging_drop_q))
  else $error("dropped ranging reports not counted");

  assert property (@(posedge clk) disable iff (!rst_n) drift_pop |-> drift_head_valid)
  else $error("drift queue popped while empty");

  assert property (@(posedge clk) disable iff (!rst_n) ranging_pop |-> ranging_head_valid)
  else $error("ranging queue popped while empty");

  cover_drift_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) drift_lost != '0);

  cover_drift_two_events :
  cover property (@(posedge clk) disable iff (!rst_n) drift_older && drift_newer);

  cover_drift_pop_meets_push_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      drift_pop && (drift_taken != '0) && (drift_count == QUEUE_FULL));

  cover_ranging_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) ranging_drop);

  cover_ranging_pop_meets_push_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      ranging_pop && ranging_take && (ranging_count == QUEUE_FULL));

  // MAP BANKS
  for (genvar b = 0; b < 4; b++) begin : g_bank
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {bank_write[b], bank_charge[b], bank_stream[b]}
    ))
    else $error("two accesses to map bank %0d in one cycle", b);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      (role_active_q != role_handed_q) && (role_active_q != role_full_q) &&
      (role_active_q != role_fallback_q) && (role_handed_q != role_full_q) &&
      (role_handed_q != role_fallback_q) && (role_full_q != role_fallback_q))
  else $error("bank roles overlap");

  // TIMEBASE
  assert property (@(posedge clk) disable iff (!rst_n)
      ahead_cycle_q == (frame_last ? '0 : frame_cycle + 1'b1))
  else $error("registered next cycle out of step with the timer");

  // DEADLINE AND CHARGES
  assert property (@(posedge clk) disable iff (!rst_n) rotate |-> selected_q)
  else $error("frame ended without a map selection");

  assert property (@(posedge clk) disable iff (!rst_n) rotate |-> !charge_busy_q)
  else $error("charge stream still running at the rotation");

  assert property (@(posedge clk) disable iff (!rst_n) frame_last |-> !tl_dem_charge_valid)
  else $error("charge in the last cycle of a frame");

  assert property (@(posedge clk) disable iff (!rst_n) tl_csr_pass_late |=> !tl_csr_pass_late)
  else $error("pass_late longer than one cycle");

  // ALLOCATION ENGINE RECORDS
  assert property (@(posedge clk) disable iff (!rst_n)
      dba_tl_write_valid && (write_port == PORT_ID) |->
      32'(write_slot) < ALLOCS_PER_PORT)
  else $error("map record slot beyond the bank");

  assert property (@(posedge clk) disable iff (!rst_n)
      dba_tl_done_valid && (done_port == PORT_ID) |->
      32'(done_count) <= ALLOCS_PER_PORT)
  else $error("map count beyond the bank");

  // WINDOW
  assert property (@(posedge clk) disable iff (!rst_n)
      !tl_framer_burst_window |-> tl_framer_burst_terminal == '0)
  else $error("window terminal driven while closed");

  // BURST WALKERS
  // Every walker holds its burst, the next burst and the one after, and they
  // must be the neighbouring bursts of its table, with their start words.
  // The head of the handed-over map is checked where it is loaded. The terminals strictly between
  // the bounds are masked in place of a loop over the table.
  function automatic logic none_between(input logic [TERMS_PER_PORT-1:0] valid,
                                        input logic low_valid, input logic [TERM_W-1:0] low,
                                        input logic high_valid, input logic [TERM_W-1:0] high);
    logic [TERMS_PER_PORT-1:0] above;
    logic [TERMS_PER_PORT-1:0] below;

    above = low_valid ? {{(TERMS_PER_PORT - 1) {1'b1}}, 1'b0} << low : '1;
    below = high_valid ? ~({TERMS_PER_PORT{1'b1}} << high) : '1;
    return (valid & above & below) == '0;
  endfunction

  for (genvar c = 0; c < CURSORS; c++) begin : g_cursor
    logic [TERMS_PER_PORT-1:0] table_valid;
    logic [TERMS_PER_PORT-1:0][WORD_POS_W-1:0] table_start;

    assign table_valid = cursor_table_valid[c];
    assign table_start = cursor_table_start[c];

    assert property (@(posedge clk) disable iff (!rst_n)
        cursor_enable[c] && cursor_current_valid[c] |->
        table_valid[cursor_current_terminal[c]] &&
        (table_start[cursor_current_terminal[c]] == cursor_current_start[c]))
    else $error("walker %0d holds a burst that is not in its table", c);

    assert property (@(posedge clk) disable iff (!rst_n)
        cursor_enable[c] && cursor_next_valid[c] |->
        table_valid[cursor_next_terminal[c]] &&
        (table_start[cursor_next_terminal[c]] == cursor_next_start[c]))
    else $error("walker %0d next burst is not in its table", c);

    assert property (@(posedge clk) disable iff (!rst_n)
        cursor_enable[c] && cursor_next_valid[c] |->
        none_between(
        table_valid,
        cursor_current_valid[c],
        cursor_current_terminal[c],
        1'b1,
        cursor_next_terminal[c]
    ) && (!cursor_current_valid[c] || (cursor_next_terminal[c] > cursor_current_terminal[c])))
    else $error("walker %0d next burst skips a burst", c);

    assert property (@(posedge clk) disable iff (!rst_n)
        cursor_enable[c] && cursor_after_valid[c] |->
        cursor_next_valid[c] && table_valid[cursor_after_terminal[c]] &&
        (cursor_after_terminal[c] > cursor_next_terminal[c]) &&
        none_between(
        table_valid, 1'b1, cursor_next_terminal[c], 1'b1, cursor_after_terminal[c]
    ))
    else $error("walker %0d burst after next skips a burst", c);

    assert property (@(posedge clk) disable iff (!rst_n)
        cursor_enable[c] && cursor_next_valid[c] && !cursor_after_valid[c] |->
        none_between(
        table_valid, 1'b1, cursor_next_terminal[c], 1'b0, '0
    ))
    else $error("walker %0d lost the burst after next", c);

    assert property (@(posedge clk) disable iff (!rst_n)
        cursor_enable[c] && cursor_current_valid[c] && !cursor_next_valid[c] |->
        none_between(
        table_valid, 1'b1, cursor_current_terminal[c], 1'b0, '0
    ))
    else $error("walker %0d lost its next burst", c);
  end

  assert property (@(posedge clk) disable iff (!rst_n) rotate |-> none_between(
      cursor_table_valid[CURSORS-1],
      1'b0,
      '0,
      cursor_current_valid[CURSORS-1],
      cursor_current_terminal[CURSORS-1]
  ))
  else $error("head of the handed-over map is not its first burst");

  // TERMINAL ROWS READ AHEAD
  assert property (@(posedge clk) disable iff (!rst_n) older_read_row == older_stored_row)
  else $error("row read ahead for the older outcome differs from its terminal row");

  assert property (@(posedge clk) disable iff (!rst_n) newer_read_row == newer_stored_row)
  else $error("row read ahead for the newer outcome differs from its terminal row");

  // CONFIGURATION BUS
  assert property (@(posedge clk) disable iff (!rst_n) cfg_ack |=> !cfg_ack)
  else $error("terminal table ack longer than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) cfg_ack |-> cfg_req_valid_q && !cfg_error)
  else $error("terminal table ack without a request");

  // COVER POINTS
  function automatic logic outcome_seen(input logic [1:0] outcome);
    return (outcome_older_valid && (outcome_older == outcome)) ||
        (outcome_newer_valid && (outcome_newer == outcome));
  endfunction

  cover_fallback_handed :
  cover property (@(posedge clk) disable iff (!rst_n) fallback_handed);

  cover_delim_on_time :
  cover property (@(posedge clk) disable iff (!rst_n) outcome_seen(OUTCOME_ON_TIME));

  cover_delim_out_of_window :
  cover property (@(posedge clk) disable iff (!rst_n) outcome_seen(OUTCOME_OUT_OF_WINDOW));

  cover_delim_missing :
  cover property (@(posedge clk) disable iff (!rst_n) outcome_seen(OUTCOME_MISSING));

  // A report at its burst's start plus or minus the tolerance, away from word 0
  logic delim_on_edge;
  assign delim_on_edge = delim_valid_s2 && (delim_word_s2 >= delim_tolerance_s2) &&
      ((delim_word_s2 + delim_tolerance_s2 == delim_start_s2) ||
       (delim_word_s2 - delim_tolerance_s2 == delim_start_s2));

  cover_delim_on_edge :
  cover property (@(posedge clk) disable iff (!rst_n) delim_on_edge);

  cover_rate_switch_due :
  cover property (@(posedge clk) disable iff (!rst_n) old_rate_due);

endmodule

bind ask_tl ask_tl_check #(
    .PORT           (PORT),
    .ALLOCS_PER_PORT(ALLOCS_PER_PORT)
) u_tl_check (
    .clk(clk),
    .rst_n(rst_n),
    .frame_last(frame_last),
    .frame_cycle(timer_tl_frame_cycle),
    .ahead_cycle_q(ahead_cycle_q),
    .rotate(rotate),
    .dba_tl_write_valid(dba_tl_write_valid),
    .write_port(dba_tl_write.port),
    .write_slot(dba_tl_write.slot),
    .dba_tl_done_valid(dba_tl_done_valid),
    .done_port(dba_tl_done.port),
    .done_count(dba_tl_done.count),
    .selected_q(selected_q),
    .charge_busy_q(charge_busy_q),
    .tl_dem_charge_valid(tl_dem_charge_valid),
    .bank_write(bank_write),
    .bank_charge(bank_charge),
    .bank_stream(bank_stream),
    .role_active_q(role_active_q),
    .role_handed_q(role_handed_q),
    .role_full_q(role_full_q),
    .role_fallback_q(role_fallback_q),
    .stream_fill_q(stream_fill_q),
    .stream_push(stream_push),
    .stream_pop(stream_pop),
    .tl_framer_grant_valid(tl_framer_grant_valid),
    .tl_framer_grant_ready(tl_framer_grant_ready),
    .tl_framer_grant_alloc(tl_framer_grant_alloc),
    .tl_framer_grant_start(tl_framer_grant_start),
    .tl_framer_grant_size(tl_framer_grant_size),
    .tl_framer_grant_report_req(tl_framer_grant_report_req),
    .tl_framer_grant_quiet(tl_framer_grant_quiet),
    .tl_framer_grant_last(tl_framer_grant_last),
    .tl_framer_grant_fallback(tl_framer_grant_fallback),
    .tl_framer_burst_window(tl_framer_burst_window),
    .tl_framer_burst_terminal(tl_framer_burst_terminal),
    .tl_csr_pass_late(tl_csr_pass_late),
    .cfg_req_valid(csr_tl_cfg_req.valid),
    .cfg_ack(tl_csr_cfg_rsp.ack),
    .cfg_error(tl_csr_cfg_rsp.error),
    .cursor_enable({rotate, 5'b11111}),
    .cursor_table_valid({
      handed_valid_q, prev_valid_q, active_valid_q, active_valid_q, handed_valid_q, active_valid_q
    }),
    .cursor_table_start({
      handed_start_q, prev_start_q, active_start_q, active_start_q, handed_start_q, active_start_q
    }),
    .cursor_current_valid({
      handed_first_valid,
      u_delim.older_q.current.valid,
      u_delim.newer_q.current.valid,
      u_timeline.window_q.current.valid,
      u_timeline.prime_q.current.valid,
      u_timeline.strobe_q.current.valid
    }),
    .cursor_current_terminal({
      handed_first_terminal,
      u_delim.older_q.current.terminal,
      u_delim.newer_q.current.terminal,
      u_timeline.window_q.current.terminal,
      u_timeline.prime_q.current.terminal,
      u_timeline.strobe_q.current.terminal
    }),
    .cursor_current_start({
      handed_first_start,
      u_delim.older_q.current.start,
      u_delim.newer_q.current.start,
      u_timeline.window_q.current.start,
      u_timeline.prime_q.current.start,
      u_timeline.strobe_q.current.start
    }),
    .cursor_next_valid({
      handed_second_valid,
      u_delim.older_q.next.valid,
      u_delim.newer_q.next.valid,
      u_timeline.window_q.next.valid,
      u_timeline.prime_q.next.valid,
      u_timeline.strobe_q.next.valid
    }),
    .cursor_next_terminal({
      handed_second_terminal,
      u_delim.older_q.next.terminal,
      u_delim.newer_q.next.terminal,
      u_timeline.window_q.next.terminal,
      u_timeline.prime_q.next.terminal,
      u_timeline.strobe_q.next.terminal
    }),
    .cursor_next_start({
      handed_second_start,
      u_delim.older_q.next.start,
      u_delim.newer_q.next.start,
      u_timeline.window_q.next.start,
      u_timeline.prime_q.next.start,
      u_timeline.strobe_q.next.start
    }),
    .cursor_after_valid({
      handed_third_valid,
      u_delim.older_q.after.valid,
      u_delim.newer_q.after.valid,
      u_timeline.window_q.after.valid,
      u_timeline.prime_q.after.valid,
      u_timeline.strobe_q.after.valid
    }),
    .cursor_after_terminal({
      handed_third_terminal,
      u_delim.older_q.after.terminal,
      u_delim.newer_q.after.terminal,
      u_timeline.window_q.after.terminal,
      u_timeline.prime_q.after.terminal,
      u_timeline.strobe_q.after.terminal
    }),
    .fallback_handed(rotate && (selected_kind_q == SEL_FALLBACK)),
    .outcome_older_valid(outcome_older_valid),
    .outcome_older(outcome_older),
    .outcome_newer_valid(outcome_newer_valid),
    .outcome_newer(outcome_newer),
    .older_read_row(u_terminal.older_read_q),
    .older_stored_row(u_terminal.row_q[outcome_older_terminal]),
    .newer_read_row(u_terminal.newer_read_q),
    .newer_stored_row(u_terminal.row_q[outcome_newer_terminal]),
    .delim_valid_s2(u_delim.s2_valid_q),
    .delim_word_s2(u_delim.s2_key_q),
    .delim_start_s2(u_delim.s2_pick_earlier ? u_delim.s2_earlier_start : u_delim.s2_later_start),
    .delim_tolerance_s2(u_delim.s2_tolerance),
    .old_rate_due(u_delim.older_due && (active_shape_q.rate_low != prev_shape_q.rate_low)),
    .handover_start(handover_start),
    .stream_issue(stream_issue),
    .stream_cut(stream_cut),
    .inflight_quiet(inflight_quiet_q),
    .drift_older(u_terminal.older_drift),
    .drift_newer(u_terminal.newer_drift),
    .drift_taken(u_terminal.drift_taken),
    .drift_lost(u_terminal.drift_lost),
    .drift_count(u_terminal.drift_count_q),
    .drift_dropped(u_terminal.drift_dropped_q),
    .drift_pop(csr_tl_pops.drift),
    .drift_head_valid(tl_csr_queues.drift.valid),
    .ranging_push(u_delim.ranging_q),
    .ranging_take(u_delim.ranging_take),
    .ranging_drop(u_delim.ranging_drop),
    .ranging_count(u_delim.ranging_count_q),
    .ranging_dropped(u_delim.ranging_dropped_q),
    .ranging_pop(csr_tl_pops.ranging),
    .ranging_head_valid(tl_csr_queues.ranging.valid)
);
