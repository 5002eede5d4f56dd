// Proof harness for the placement of one map: any grants whose tally fits give a legal map.
module ask_grant_place_proof
  import ask_pkg::*;
#(
    parameter int unsigned ALLOCS_PER_PORT = 4,
    parameter int unsigned NUM_TERMS = 4,
    parameter int unsigned SIZE_BITS = GRANT_WORDS_W,  // width of the grant and extra words offered
    parameter int unsigned OVERHEAD_BITS = OVERHEAD_W + 2,
    parameter int unsigned FRAME_BITS = WORD_POS_W,  // width of the quiet window and frame offered
    localparam int unsigned ALLOC_IDX_W = $clog2(ALLOCS_PER_PORT),
    localparam int unsigned TERM_IDX_W = $clog2(NUM_TERMS),
    localparam int unsigned END_W = WORD_POS_W + 2,
    localparam int unsigned OH_W = OVERHEAD_W + 2
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     env_map_start,
    input  logic                     env_kind_full,
    input  logic [         OH_W-1:0] env_overhead,
    input  logic [   WORD_POS_W-1:0] env_quiet_words,
    input  logic [   WORD_POS_W-1:0] env_frame_words,
    input  logic                     env_grant_valid,
    input  logic [  ALLOC_IDX_W-1:0] env_grant_alloc,
    input  logic [   TERM_IDX_W-1:0] env_grant_terminal,
    input  logic                     env_grant_report_req,
    input  logic [GRANT_WORDS_W-1:0] env_grant_size,
    input  logic                     env_grant_extend,
    input  logic [GRANT_WORDS_W-1:0] env_grant_extra,
    input  logic                     env_scan,
    input  logic [  ALLOC_IDX_W-1:0] pick_a,
    input  logic [  ALLOC_IDX_W-1:0] pick_b,
    output logic                     proof_map_done,
    output logic                     proof_pair_seen
);

  // MAP STEPS
  // The order the engine keeps: the clear walk, every ID's grant once with
  // any extensions after it, the terminal scan and the record sweep.
  typedef enum logic [2:0] {
    MS_IDLE,
    MS_CLEAR,
    MS_GRANTS,
    MS_SCAN,
    MS_RECORD,
    MS_DONE
  } map_step_e;

  map_step_e step_q;
  logic map_kind_full_q;
  logic [OH_W-1:0] overhead_q;
  logic [WORD_POS_W-1:0] quiet_words_q;
  logic [WORD_POS_W-1:0] frame_words_q;
  logic place_busy;
  logic clear_start;
  logic scan_start;
  logic record_start;
  logic grant_valid;
  logic [ALLOCS_PER_PORT-1:0] written_q;

  logic grant_offered;

  assign clear_start = (step_q == MS_IDLE) && env_map_start;
  assign grant_offered = (step_q == MS_GRANTS) && env_grant_valid;
  assign scan_start = (step_q == MS_GRANTS) && !env_grant_valid && env_scan && (&written_q) &&
      !place_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= MS_IDLE;
      map_kind_full_q <= 1'b0;
      overhead_q <= '0;
      quiet_words_q <= '0;
      frame_words_q <= '0;
    end else begin
      unique case (step_q)
        MS_IDLE: begin
          if (env_map_start) begin
            step_q <= MS_CLEAR;
            map_kind_full_q <= env_kind_full;
            overhead_q <= OH_W'(env_overhead[OVERHEAD_BITS-1:0]);
            quiet_words_q <= WORD_POS_W'(env_quiet_words[FRAME_BITS-1:0]);
            frame_words_q <= WORD_POS_W'(env_frame_words[FRAME_BITS-1:0]);
          end
        end
        MS_CLEAR: begin
          if (!place_busy) begin
            step_q <= MS_GRANTS;
          end
        end
        MS_GRANTS: begin
          if (scan_start) begin
            step_q <= MS_SCAN;
          end
        end
        MS_SCAN: begin
          if (!place_busy) begin
            step_q <= MS_RECORD;
          end
        end
        MS_RECORD: begin
          if (!place_busy) begin
            step_q <= MS_DONE;
          end
        end
        default: begin
          step_q <= MS_IDLE;
        end
      endcase
    end
  end

  assign record_start = (step_q == MS_SCAN) && !place_busy;

  // GRANTS OFFERED AND THEIR TALLY
  logic [NUM_TERMS-1:0] opened_q;
  logic [GRANT_WORDS_W-1:0] row_size_q[ALLOCS_PER_PORT];
  logic [TERM_IDX_W-1:0] row_terminal_q[ALLOCS_PER_PORT];
  logic [END_W-1:0] tally_q;
  logic [END_W-1:0] tally_next;
  logic [TERM_IDX_W-1:0] grant_terminal;
  logic [GRANT_WORDS_W-1:0] grant_size;
  logic grant_opens;
  logic grant_legal;
  logic grant_fits;

  logic [GRANT_WORDS_W-1:0] offered_size;
  logic [GRANT_WORDS_W-1:0] offered_extra;

  assign offered_size = GRANT_WORDS_W'(env_grant_size[SIZE_BITS-1:0]);
  assign offered_extra = GRANT_WORDS_W'(env_grant_extra[SIZE_BITS-1:0]);

  // An extension keeps the row's terminal and adds its extra words to the row.
  assign grant_terminal = env_grant_extend ? row_terminal_q[env_grant_alloc] : env_grant_terminal;
  assign grant_size = env_grant_extend ? row_size_q[env_grant_alloc] + offered_extra : offered_size;
  assign grant_opens = (grant_size != '0) && !opened_q[grant_terminal];
  assign tally_next = tally_q + (env_grant_extend ? END_W'(offered_extra) : END_W'(grant_size)) +
      (grant_opens ? END_W'(overhead_q) : '0);
  assign grant_legal = env_grant_extend ?
      (written_q[env_grant_alloc] && (row_size_q[env_grant_alloc] != '0) &&
       ((GRANT_WORDS_W + 1)'(row_size_q[env_grant_alloc]) + (GRANT_WORDS_W + 1)'(offered_extra) <=
        (GRANT_WORDS_W + 1)'({GRANT_WORDS_W{1'b1}}))) :
      !written_q[env_grant_alloc];

  // The stand-in drops an offer that breaks the order or whose tally would not
  // fit the frame less its quiet window, the room that the engine's map proof
  // asserts.
  assign grant_fits = (tally_next == '0) ||
      (END_W'(quiet_words_q) + tally_next <= END_W'(frame_words_q));
  assign grant_valid = grant_offered && grant_legal && grant_fits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
      opened_q  <= '0;
      tally_q   <= '0;
    end else if (clear_start) begin
      written_q <= '0;
      opened_q  <= '0;
      tally_q   <= '0;
    end else if (grant_valid) begin
      written_q[env_grant_alloc] <= 1'b1;
      tally_q <= tally_next;
      if (grant_opens) begin
        opened_q[grant_terminal] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (grant_valid) begin
      row_size_q[env_grant_alloc] <= grant_size;
      row_terminal_q[env_grant_alloc] <= grant_terminal;
    end
  end

  // PLACEMENT UNDER PROOF
  logic [MAP_SLOT_W:0] place_records;
  logic dba_tl_write_valid;
  map_write_t dba_tl_write;

  ask_dba_place #(
      .NUM_PORTS      (1),
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT),
      .NUM_TERMS      (NUM_TERMS)
  ) u_place (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .dba_place_port               ('0),
      .dba_place_kind               (map_kind_full_q ? MAP_FULL : MAP_FALLBACK),
      .dba_place_overhead           (overhead_q),
      .dba_place_quiet_words        (quiet_words_q),
      .dba_place_clear_start        (clear_start),
      .dba_place_grant_valid_g3     (grant_valid),
      .dba_place_grant_alloc_g3     (env_grant_alloc),
      .dba_place_grant_terminal_g3  (TERM_W'(grant_terminal)),
      .dba_place_grant_report_req_g3(env_grant_report_req),
      .dba_place_grant_size_g3      (grant_size),
      .dba_place_grant_extend_g3    (env_grant_extend),
      .dba_place_grant_extra_g3     (offered_extra),
      .dba_place_scan_start         (scan_start),
      .dba_place_record_start       (record_start),
      .place_dba_busy               (place_busy),
      .place_dba_records            (place_records),
      .dba_tl_write_valid           (dba_tl_write_valid),
      .dba_tl_write                 (dba_tl_write)
  );

  // TWO RECORDS OF THE MAP IN HAND
  map_rec_t record_a_q;
  map_rec_t record_b_q;
  logic record_a_seen_q;
  logic record_b_seen_q;
  logic take_a;
  logic take_b;

  assign take_a = dba_tl_write_valid && (dba_tl_write.rec.alloc == ALLOC_W'(pick_a));
  assign take_b = dba_tl_write_valid && (dba_tl_write.rec.alloc == ALLOC_W'(pick_b));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_a_seen_q <= 1'b0;
      record_b_seen_q <= 1'b0;
    end else if (clear_start) begin
      record_a_seen_q <= 1'b0;
      record_b_seen_q <= 1'b0;
    end else begin
      if (take_a) begin
        record_a_seen_q <= 1'b1;
      end
      if (take_b) begin
        record_b_seen_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_a) begin
      record_a_q <= dba_tl_write.rec;
    end
    if (take_b) begin
      record_b_q <= dba_tl_write.rec;
    end
  end

  // MAP SHAPE
  logic [END_W-1:0] frame_words;
  logic [END_W-1:0] first_word;
  logic [END_W-1:0] a_start;
  logic [END_W-1:0] b_start;
  logic [END_W-1:0] a_end;
  logic [END_W-1:0] b_end;
  logic [END_W-1:0] overhead;

  assign frame_words = END_W'(frame_words_q);
  assign overhead = END_W'(overhead_q);
  assign first_word = END_W'(quiet_words_q) + overhead;
  assign a_start = END_W'(record_a_q.start);
  assign b_start = END_W'(record_b_q.start);
  assign a_end = a_start + END_W'(record_a_q.size);
  assign b_end = b_start + END_W'(record_b_q.size);

  // PROPERTIES AT THE END OF THE MAP
  logic check_a;
  logic check_pair;
  logic pair_overlap;
  logic gap_short_ab;
  logic gap_short_ba;
  logic before_quiet_end;
  logic past_frame_end;
  logic record_wrong;
  logic count_wrong;

  assign check_a = (step_q == MS_DONE) && record_a_seen_q;
  assign check_pair = check_a && record_b_seen_q && (pick_a != pick_b);
  assign pair_overlap = (a_start < b_end) && (b_start < a_end);
  assign gap_short_ab = record_b_q.burst_first && (record_a_q.terminal != record_b_q.terminal) &&
      (a_start < b_start) && (b_start < a_end + overhead);
  assign gap_short_ba = record_a_q.burst_first && (record_a_q.terminal != record_b_q.terminal) &&
      (b_start < a_start) && (a_start < b_end + overhead);
  assign before_quiet_end = a_start < first_word;
  assign past_frame_end = a_end > frame_words;

  // The picked record is the ID's grant, and an ID with words has its record.
  assign record_wrong = check_a && ((record_a_q.size != row_size_q[pick_a]) ||
      (record_a_q.terminal != TERM_W'(row_terminal_q[pick_a])));
  assign count_wrong = (step_q == MS_DONE) && !record_a_seen_q && (row_size_q[pick_a] != '0);


  // BOOKS FOR INDUCTION ACROSS MAPS
  // The state of placement against the grants of the map in hand: the grant
  // store, the terminal totals with the sum in flight, the scan's running
  // start and slot, the cursors, and every record written against the layout
  // that the grants give.
  localparam int unsigned RECORDS_W = MAP_SLOT_W + 1;
  localparam int unsigned COUNT_W = ALLOC_IDX_W + 2;

  logic row_report_req_q[ALLOCS_PER_PORT];

  always_ff @(posedge clk) begin
    if (grant_valid) begin
      row_report_req_q[env_grant_alloc] <= env_grant_report_req;
    end
  end

  logic [NUM_TERMS-1:0][GRANT_WORDS_W-1:0] term_words;
  logic [NUM_TERMS-1:0][RECORDS_W-1:0] term_records;
  logic [NUM_TERMS-1:0][END_W-1:0] term_base_word;
  logic [NUM_TERMS-1:0][RECORDS_W-1:0] term_base_slot;
  logic [NUM_TERMS-1:0] term_used;
  logic [END_W-1:0] books_tally;
  logic [ALLOCS_PER_PORT-1:0][END_W-1:0] expect_start;
  logic [ALLOCS_PER_PORT-1:0][RECORDS_W-1:0] expect_slot;
  logic [ALLOCS_PER_PORT-1:0] expect_first;

  always_comb begin
    term_words   = '0;
    term_records = '0;
    for (int a = 0; a < ALLOCS_PER_PORT; a++) begin
      if (written_q[a]) begin
        term_words[row_terminal_q[a]] = term_words[row_terminal_q[a]] + row_size_q[a];
        if (row_size_q[a] != '0) begin
          term_records[row_terminal_q[a]] = term_records[row_terminal_q[a]] + 1'b1;
        end
      end
    end
    books_tally = '0;
    for (int t = 0; t < NUM_TERMS; t++) begin
      term_used[t] = term_words[t] != '0;
      term_base_word[t] = (t == 0) ? END_W'(quiet_words_q) :
          term_base_word[t-1] + (term_used[t-1] ? END_W'(overhead_q) + END_W'(term_words[t-1]) : '0);
      term_base_slot[t] = (t == 0) ? '0 : term_base_slot[t-1] + term_records[t-1];
      books_tally = books_tally + END_W'(term_words[t]) + (term_used[t] ? END_W'(overhead_q) : '0);
    end
    for (int a = 0; a < ALLOCS_PER_PORT; a++) begin
      expect_start[a] = term_base_word[row_terminal_q[a]] + END_W'(overhead_q);
      expect_slot[a]  = term_base_slot[row_terminal_q[a]];
      expect_first[a] = 1'b1;
      for (int b = 0; b < a; b++) begin
        if (written_q[b] && (row_size_q[b] != '0) && (row_terminal_q[b] == row_terminal_q[a])) begin
          expect_start[a] = expect_start[a] + END_W'(row_size_q[b]);
          expect_slot[a]  = expect_slot[a] + 1'b1;
          expect_first[a] = 1'b0;
        end
      end
    end
  end

  // Progress of the scan and the record sweep, counted in terminals and IDs
  // whose result has left the pipeline.
  // IDs that leave the record sweep with no words overtake those still in
  // it, so the IDs placed are a mask.
  logic [TERM_IDX_W+1:0] scanned;
  logic [ALLOCS_PER_PORT-1:0] placed;
  logic [ALLOCS_PER_PORT-1:0] emitted;

  assign scanned = (TERM_IDX_W + 2)'(u_place.scan_count_q) - (TERM_IDX_W + 2)'(u_place.scan_valid_c1) -
      (TERM_IDX_W + 2)'(u_place.scan_valid_c2);

  always_comb begin
    for (int a = 0; a < ALLOCS_PER_PORT; a++) begin
      placed[a] = (COUNT_W'(a) < COUNT_W'(u_place.record_count_q)) &&
          !(u_place.record_valid_r1 && (u_place.record_alloc_r1 == ALLOC_IDX_W'(a))) &&
          !(u_place.record_valid_r2 && (u_place.record_alloc_r2 == ALLOC_IDX_W'(a))) &&
          !(u_place.record_place_r3 && (u_place.record_alloc_r3 == ALLOC_IDX_W'(a)));
      emitted[a] = placed[a] && !(dba_tl_write_valid && (dba_tl_write.rec.alloc == ALLOC_W'(a)));
    end
  end

  logic books_step_wrong;
  logic books_store_wrong;
  logic books_totals_wrong;
  logic books_scan_wrong;
  logic books_cursor_wrong;
  logic books_record_wrong;
  logic books_tally_wrong;

  always_comb begin
    books_step_wrong = (u_place.clear_active_q && (step_q != MS_CLEAR)) ||
        (u_place.accumulate_valid_a1 && (step_q != MS_GRANTS)) ||
        ((u_place.scan_active_q || u_place.scan_valid_c1 || u_place.scan_valid_c2) && (step_q != MS_SCAN)) ||
        ((u_place.record_active_q || u_place.record_valid_r1 || u_place.record_valid_r2 ||
          u_place.record_place_r3) && (step_q != MS_RECORD)) ||
        (dba_tl_write_valid && (step_q != MS_RECORD) && (step_q != MS_DONE)) ||
        ((step_q == MS_CLEAR) && (written_q != '0)) ||
        ((step_q == MS_SCAN) && ((scanned > (TERM_IDX_W + 2)'(NUM_TERMS)) ||
         (!u_place.scan_active_q && (scanned != (TERM_IDX_W + 2)'(NUM_TERMS))))) ||
        (COUNT_W'(u_place.record_count_q) > COUNT_W'(ALLOCS_PER_PORT)) ||
        (u_place.record_valid_r1 && u_place.record_valid_r2 && (u_place.record_alloc_r1 == u_place.record_alloc_r2)) ||
        ((step_q == MS_DONE) && (COUNT_W'(u_place.record_count_q) != COUNT_W'(ALLOCS_PER_PORT))) ||
        (((step_q == MS_SCAN) || (step_q == MS_RECORD) || (step_q == MS_DONE)) && !(&written_q));

    books_store_wrong = 1'b0;
    for (int a = 0; a < ALLOCS_PER_PORT; a++) begin
      if (written_q[a] && (u_place.u_grant_ram.g_flops.mem[a] !=
          {TERM_W'(row_terminal_q[a]), row_report_req_q[a], row_size_q[a]})) begin
        books_store_wrong = 1'b1;
      end
    end

    books_totals_wrong = 1'b0;
    for (int t = 0; t < NUM_TERMS; t++) begin
      if ((step_q == MS_CLEAR) && (!u_place.clear_active_q || (TERM_IDX_W'(t) < u_place.clear_terminal_q)) &&
          (u_place.u_total_ram.g_flops.mem[t] != '0)) begin
        books_totals_wrong = 1'b1;
      end
      if ((step_q != MS_IDLE) && (step_q != MS_CLEAR) &&
          (u_place.u_total_ram.g_flops.mem[t] + ((u_place.accumulate_valid_a1 &&
           (u_place.accumulate_addr_a1 == TERM_IDX_W'(t))) ?
           {u_place.accumulate_size_a1, RECORDS_W'(u_place.accumulate_record_a1)} : '0) !=
           {term_words[t], term_records[t]})) begin
        books_totals_wrong = 1'b1;
      end
    end
    if (u_place.accumulate_valid_a1 &&
        (u_place.accumulate_base_a1 != u_place.u_total_ram.g_flops.mem[u_place.accumulate_addr_a1])) begin
      books_totals_wrong = 1'b1;
    end

    books_scan_wrong   = 1'b0;
    books_cursor_wrong = 1'b0;
    if (step_q == MS_SCAN) begin
      if ((u_place.burst_start_q != (END_W - 1)'(term_base_word_at(
              scanned
          ))) || (u_place.slot_base_q != slot_base_at(
              scanned
          ))) begin
        books_scan_wrong = 1'b1;
      end
    end
    if ((step_q == MS_RECORD) || (step_q == MS_DONE)) begin
      if ((u_place.burst_start_q != (END_W - 1)'(term_base_word_at(
              (TERM_IDX_W + 2)'(NUM_TERMS)
          ))) || (u_place.slot_base_q != slot_base_at(
              (TERM_IDX_W + 2)'(NUM_TERMS)
          ))) begin
        books_scan_wrong = 1'b1;
      end
    end
    for (int t = 0; t < NUM_TERMS; t++) begin
      if ((step_q == MS_SCAN) && term_used[t] && ((TERM_IDX_W + 2)'(t) < scanned) &&
          (u_place.u_cursor_ram.g_flops.mem[t] != {1'b1, WORD_POS_W'(term_base_word[t] + END_W'(overhead_q)),
                                                     MAP_SLOT_W'(term_base_slot[t])})) begin
        books_cursor_wrong = 1'b1;
      end
      if ((step_q == MS_RECORD) && term_used[t] &&
          (u_place.u_cursor_ram.g_flops.mem[t] != cursor_at(
              TERM_IDX_W'(t), placed
          ))) begin
        books_cursor_wrong = 1'b1;
      end
    end
    if (u_place.record_place_r3 &&
        (u_place.cursor_now_r3 != u_place.u_cursor_ram.g_flops.mem[u_place.record_terminal_r3[TERM_IDX_W-1:0]])) begin
      books_cursor_wrong = 1'b1;
    end

    books_record_wrong = (dba_tl_write_valid && (
        (dba_tl_write.rec.alloc >= ALLOC_W'(ALLOCS_PER_PORT)) ||
        !placed[ALLOC_IDX_W'(dba_tl_write.rec.alloc)] ||
        (dba_tl_write.rec.size != row_size_q[ALLOC_IDX_W'(dba_tl_write.rec.alloc)]) ||
        (dba_tl_write.rec.size == '0) ||
        (dba_tl_write.rec.terminal != TERM_W'(row_terminal_q[ALLOC_IDX_W'(dba_tl_write.rec.alloc)])) ||
        (dba_tl_write.rec.report_req != row_report_req_q[ALLOC_IDX_W'(dba_tl_write.rec.alloc)]) ||
        (END_W'(dba_tl_write.rec.start) != expect_start[ALLOC_IDX_W'(dba_tl_write.rec.alloc)]) ||
        (RECORDS_W'(dba_tl_write.slot) != expect_slot[ALLOC_IDX_W'(dba_tl_write.rec.alloc)]) ||
        (dba_tl_write.rec.burst_first != expect_first[ALLOC_IDX_W'(dba_tl_write.rec.alloc)]))) ||
        (record_a_seen_q && ((record_a_q.start != WORD_POS_W'(expect_start[pick_a])) ||
        (record_a_q.size != row_size_q[pick_a]) || (record_a_q.terminal != TERM_W'(row_terminal_q[pick_a])) ||
        (record_a_q.burst_first != expect_first[pick_a]))) ||
        (record_b_seen_q && ((record_b_q.start != WORD_POS_W'(expect_start[pick_b])) ||
        (record_b_q.size != row_size_q[pick_b]) || (record_b_q.terminal != TERM_W'(row_terminal_q[pick_b])) ||
        (record_b_q.burst_first != expect_first[pick_b]))) ||
        (((step_q == MS_RECORD) || (step_q == MS_DONE) || (step_q == MS_IDLE)) && (
        (record_a_seen_q != (emitted[pick_a] && (row_size_q[pick_a] != '0))) ||
        (record_b_seen_q != (emitted[pick_b] && (row_size_q[pick_b] != '0))))) ||
        (((step_q == MS_CLEAR) || (step_q == MS_GRANTS) || (step_q == MS_SCAN)) &&
         (record_a_seen_q || record_b_seen_q)) ||
        ((step_q == MS_DONE) && (emitted != '1));

    books_tally_wrong = (END_W'(quiet_words_q) >= (END_W'(1) << FRAME_BITS)) ||
        (END_W'(frame_words_q) >= (END_W'(1) << FRAME_BITS)) || (END_W'(overhead_q) >= (END_W'(1) << OVERHEAD_BITS));
    for (int a = 0; a < ALLOCS_PER_PORT; a++) begin
      if (written_q[a] && (END_W'(row_size_q[a]) > END_W'(frame_words_q))) begin
        books_tally_wrong = 1'b1;
      end
    end
    books_tally_wrong = books_tally_wrong || (tally_q != books_tally) || (opened_q != term_used) ||
        ((tally_q != '0) && (END_W'(quiet_words_q) + tally_q > END_W'(frame_words_q)));
  end

  function automatic logic [END_W-1:0] term_base_word_at(input logic [TERM_IDX_W+1:0] count);
    logic [END_W-1:0] word;
    word = END_W'(quiet_words_q);
    for (int t = 0; t < NUM_TERMS; t++) begin
      if (((TERM_IDX_W + 2)'(t) < count) && term_used[t]) begin
        word = word + END_W'(overhead_q) + END_W'(term_words[t]);
      end
    end
    return word;
  endfunction

  function automatic logic [RECORDS_W-1:0] slot_base_at(input logic [TERM_IDX_W+1:0] count);
    logic [RECORDS_W-1:0] slot;
    slot = '0;
    for (int t = 0; t < NUM_TERMS; t++) begin
      if ((TERM_IDX_W + 2)'(t) < count) begin
        slot = slot + term_records[t];
      end
    end
    return slot;
  endfunction

  // The cursor of a terminal once the IDs of a mask have been placed
  function automatic logic [WORD_POS_W+MAP_SLOT_W:0] cursor_at(
      input logic [TERM_IDX_W-1:0] terminal, input logic [ALLOCS_PER_PORT-1:0] done);
    logic first;
    logic [END_W-1:0] word;
    logic [RECORDS_W-1:0] slot;
    first = 1'b1;
    word  = term_base_word[terminal] + END_W'(overhead_q);
    slot  = term_base_slot[terminal];
    for (int a = 0; a < ALLOCS_PER_PORT; a++) begin
      if (done[a] && (row_size_q[a] != '0) && (row_terminal_q[a] == terminal)) begin
        first = 1'b0;
        word  = word + END_W'(row_size_q[a]);
        slot  = slot + 1'b1;
      end
    end
    return {first, WORD_POS_W'(word), MAP_SLOT_W'(slot)};
  endfunction

  assign proof_map_done  = step_q == MS_DONE;
  assign proof_pair_seen = check_pair;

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
  end

  always_ff @(posedge clk) begin
    if (formal_started) begin
      assume (pick_a == $past(pick_a));
      assume (pick_b == $past(pick_b));
    end
  end

  // MAP INVARIANTS
  always_comb begin
    assert (!(check_pair && pair_overlap));
    assert (!(check_pair && gap_short_ab));
    assert (!(check_pair && gap_short_ba));
    assert (!(check_a && before_quiet_end));
    assert (!(check_a && past_frame_end));
    assert (!(rst_n && record_wrong));
    assert (!(rst_n && count_wrong));
  end

  // BOOKS
  always_comb begin
    assert (!(rst_n && books_step_wrong));
    assert (!(rst_n && books_store_wrong));
    assert (!(rst_n && books_totals_wrong));
    assert (!(rst_n && books_scan_wrong));
    assert (!(rst_n && books_cursor_wrong));
    assert (!(rst_n && books_record_wrong));
    assert (!(rst_n && books_tally_wrong));
  end

  // REACHABILITY
  always_comb begin
    cover (check_pair);
    cover (check_pair && (record_a_q.terminal != record_b_q.terminal) && (a_end == frame_words));
    cover (check_pair && (record_a_q.terminal == record_b_q.terminal));
  end
`endif

endmodule
