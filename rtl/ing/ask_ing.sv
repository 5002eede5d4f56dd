// Ingress parser for one PON port.
module ask_ing
  import ask_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic          [NOW_W-1:0] timer_ing_now,
    input  port_regs_t                csr_ing_regs,
    input  logic                      framer_ing_valid,
    input  framer_word_t              framer_ing_word,
    output logic                      ing_cls_desc_valid,
    output frame_desc_t               ing_cls_desc,
    output logic                      ing_buf_cell_req_valid,
    output cell_req_t                 ing_buf_cell_req,
    input  logic                      buf_ing_cell_rsp_valid,
    input  cell_rsp_t                 buf_ing_cell_rsp,
    output logic                      ing_buf_row_valid,
    input  logic                      buf_ing_row_ready,
    output row_write_t                ing_buf_row,
    output logic                      ing_buf_reclaim_valid,
    output reclaim_req_t              ing_buf_reclaim,
    output logic                      ing_dem_report_valid,
    output report_event_t             ing_dem_report,
    output logic                      ing_dem_used_valid,
    output used_event_t               ing_dem_used,
    output logic                      ing_tl_delim_valid,
    output delim_event_t              ing_tl_delim,
    output ing_event_t                ing_csr_event,
    input  cfg_req_t                  csr_ing_cfg_req,
    output cfg_rsp_t                  ing_csr_cfg_rsp
);

  localparam int unsigned WORD_COUNT_W = GRANT_WORDS_W;
  localparam int unsigned BYTE_COUNT_W = LEN_W + 1;
  localparam int unsigned SLOTS = ROW_BITS / 32;  // words in a row
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned CELL_WORDS_W = $clog2(CELL_BYTES / 4);
  localparam int unsigned IDLE_W = 6;
  localparam logic [BYTE_COUNT_W-1:0] MIN_BYTES = BYTE_COUNT_W'(MIN_FRAME_BYTES);
  localparam logic [IDLE_W-1:0] IDLE_LIMIT = '1;  // idle cycles before the spare cell goes back
  localparam logic [15:0] TPID_C = 16'h8100;
  localparam logic [15:0] TPID_S = 16'h88A8;

  typedef struct packed {
    logic [TERM_W-1:0]      terminal;
    logic [ALLOC_W-1:0]     alloc;
    logic [FRAME_TAG_W-1:0] frame_tag;
  } frame_id_t;

  typedef struct packed {
    logic [CELL_W-1:0]       first_cell;
    logic [CELL_W-1:0]       last_cell;
    logic [CELL_COUNT_W-1:0] cell_count;
  } chain_t;

  typedef struct packed {
    logic             seq;
    frame_id_t        id;
    logic [LEN_W-1:0] length;
    logic             runt;
    logic             oversize;
    logic             fcs;
    logic             truncated;
    chain_t           chain;
  } close_t;

  // FRAME STATE
  logic                                  frame_open_q;
  logic                                  frame_seq_q;
  frame_id_t                             frame_id_q;
  logic         [WORD_COUNT_W-1:0]       word_count_q;
  logic         [BYTE_COUNT_W-1:0]       byte_count_q;
  logic                                  big_q;  // at least 64 bytes
  logic                                  oversize_q;
  logic                                  truncated_q;
  logic                                  stop_q;  // no more storage for this frame
  chain_t                                chain_q;
  logic         [            31:0]       outer_tag_q;  // bytes 12 to 15
  logic         [            15:0]       inner_tpid_q;  // bytes 16 and 17
  logic         [       SLOTS-2:0][31:0] row_words_q;

  // SPARE CELL
  logic                                  spare_held_q;
  logic         [      CELL_W-1:0]       spare_cell_q;
  logic                                  first_bank_q;
  logic         [      IDLE_W-1:0]       idle_count_q;

  // RECLAIM WAITING FOR ITS ROWS AND LINK
  logic                                  reclaim_wait_q;
  logic                                  reclaim_wait_seq_q;
  reclaim_req_t                          reclaim_wait_req_q;

  // WORD DECODE
  logic                                  word_valid_s0;
  logic                                  frame_word_s0;
  logic                                  start_s0;
  logic                                  active_s0;
  logic                                  stray_s0;
  logic                                  end_s0;
  logic                                  close_open_s0;
  frame_id_t                             word_id_s0;

  assign word_valid_s0 = framer_ing_valid && csr_ing_regs.enable;
  assign frame_word_s0 = word_valid_s0 && (framer_ing_word.kind == FK_FRAME);
  assign start_s0 = frame_word_s0 && framer_ing_word.sof;
  assign active_s0 = frame_word_s0 && (framer_ing_word.sof || frame_open_q);
  assign stray_s0 = frame_word_s0 && !framer_ing_word.sof && !frame_open_q;
  assign end_s0 = active_s0 && framer_ing_word.eof;
  assign close_open_s0 = start_s0 && frame_open_q;
  assign word_id_s0 = '{
          terminal: framer_ing_word.terminal,
          alloc: framer_ing_word.alloc,
          frame_tag: framer_ing_word.frame_tag
      };

  // FRAME CONTEXT BEFORE THIS WORD
  logic      [WORD_COUNT_W-1:0] word_index_s0;
  logic      [BYTE_COUNT_W-1:0] bytes_before_s0;
  logic                         big_before_s0;
  logic                         oversize_before_s0;
  logic                         truncated_before_s0;
  logic                         stop_before_s0;
  chain_t                       chain_before_s0;
  frame_id_t                    id_s0;
  logic                         seq_s0;

  always_comb begin
    if (framer_ing_word.sof) begin
      word_index_s0       = '0;
      bytes_before_s0     = '0;
      big_before_s0       = 1'b0;
      oversize_before_s0  = 1'b0;
      truncated_before_s0 = 1'b0;
      stop_before_s0      = 1'b0;
      chain_before_s0     = '0;
      id_s0               = word_id_s0;
      seq_s0              = !frame_seq_q;
    end else begin
      word_index_s0       = word_count_q;
      bytes_before_s0     = byte_count_q;
      big_before_s0       = big_q;
      oversize_before_s0  = oversize_q;
      truncated_before_s0 = truncated_q;
      stop_before_s0      = stop_q;
      chain_before_s0     = chain_q;
      id_s0               = frame_id_q;
      seq_s0              = frame_seq_q;
    end
  end

  // LENGTH CHECKS
  logic [BYTE_COUNT_W-1:0] bytes_after_s0;
  logic                    oversize_now_s0;
  logic                    big_after_s0;
  logic [WORD_COUNT_W-1:0] words_after_s0;

  assign bytes_after_s0 = bytes_before_s0 +
      (framer_ing_word.eof ? BYTE_COUNT_W'(framer_ing_word.last_bytes) + 1'b1 : BYTE_COUNT_W'(4));
  assign oversize_now_s0 = bytes_after_s0 > BYTE_COUNT_W'(csr_ing_regs.max_length);
  assign big_after_s0 = big_before_s0 || (bytes_after_s0 >= MIN_BYTES);
  assign words_after_s0 = (&word_index_s0) ? word_index_s0 : word_index_s0 + 1'b1;

  // CELLS
  logic   store_s0;
  logic   need_first_s0;
  logic   need_next_s0;
  logic   take_cell_s0;
  logic   cell_fail_s0;
  chain_t chain_after_s0;

  assign store_s0 = active_s0 && !stop_before_s0 && !oversize_now_s0;
  assign need_first_s0 = store_s0 && !big_before_s0 && big_after_s0;
  assign need_next_s0 = store_s0 && (word_index_s0[CELL_WORDS_W-1:0] == '0) &&
      (word_index_s0[WORD_COUNT_W-1:CELL_WORDS_W] != '0);
  assign take_cell_s0 = (need_first_s0 || need_next_s0) && spare_held_q;
  assign cell_fail_s0 = (need_first_s0 || need_next_s0) && !spare_held_q;

  always_comb begin
    chain_after_s0 = chain_before_s0;
    if (take_cell_s0) begin
      if (chain_before_s0.cell_count == '0) begin
        chain_after_s0.first_cell = spare_cell_q;
      end
      chain_after_s0.last_cell  = spare_cell_q;
      chain_after_s0.cell_count = chain_before_s0.cell_count + 1'b1;
    end
  end

  // ROW ASSEMBLY
  logic       [  SLOT_W-1:0] slot_s0;
  logic       [        31:0] word_lanes_s0;  // byte j of the word in lane j
  logic       [ROW_BITS-1:0] row_data_s0;
  logic                      row_end_s0;
  logic                      push_s0;
  logic                      push_pending_s0;
  row_write_t                push_row_s0;

  assign slot_s0 = word_index_s0[SLOT_W-1:0];

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      word_lanes_s0[8*b+:8] = framer_ing_word.data[31-8*b-:8];
      if (framer_ing_word.eof && (2'(b) > framer_ing_word.last_bytes)) begin
        word_lanes_s0[8*b+:8] = '0;
      end
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    if (s < SLOTS - 1) begin : g_held
      always_comb begin
        if (SLOT_W'(s) < slot_s0) begin
          row_data_s0[32*s+:32] = row_words_q[s];
        end else if (SLOT_W'(s) == slot_s0) begin
          row_data_s0[32*s+:32] = word_lanes_s0;
        end else begin
          row_data_s0[32*s+:32] = '0;
        end
      end
    end else begin : g_last
      assign row_data_s0[32*s+:32] = word_lanes_s0;
    end
  end

  // Rows of cell 0 wait in staging until the frame reaches 64 bytes. Only row 0 can be pushed
  // before then, and it is pushed pending and patched when cell 0 is taken.
  assign row_end_s0 = (&slot_s0) || framer_ing_word.eof;
  assign push_s0 = store_s0 && !cell_fail_s0 && row_end_s0 &&
      (big_after_s0 || !framer_ing_word.eof);
  assign push_pending_s0 = !big_after_s0;
  assign push_row_s0 = '{
          cell_index: take_cell_s0 ? spare_cell_q : chain_before_s0.last_cell,
          row: word_index_s0[CELL_WORDS_W-1:SLOT_W],
          data: row_data_s0
      };

  // STAGING
  logic       patch_s0;
  logic       drop_pending_s0;
  logic       stage_ing_full;
  logic [1:0] stage_ing_seq_busy;

  assign patch_s0 = need_first_s0 && take_cell_s0;
  assign drop_pending_s0 = (end_s0 && !big_after_s0) || (close_open_s0 && !big_q) ||
      (need_first_s0 && cell_fail_s0);

  ask_ing_stage u_stage (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ing_stage_push_valid  (push_s0),
      .ing_stage_push_pending(push_pending_s0),
      .ing_stage_push_seq    (seq_s0),
      .ing_stage_push_row    (push_row_s0),
      .ing_stage_patch_valid (patch_s0),
      .ing_stage_patch_cell  (spare_cell_q),
      .ing_stage_drop_pending(drop_pending_s0),
      .stage_ing_full        (stage_ing_full),
      .stage_ing_seq_busy    (stage_ing_seq_busy),
      .ing_buf_row_valid     (ing_buf_row_valid),
      .buf_ing_row_ready     (buf_ing_row_ready),
      .ing_buf_row           (ing_buf_row)
  );

  // FRAME STATE UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open_q <= 1'b0;
      frame_seq_q  <= 1'b0;
      frame_id_q   <= '0;
      word_count_q <= '0;
      byte_count_q <= '0;
      big_q        <= 1'b0;
      oversize_q   <= 1'b0;
      truncated_q  <= 1'b0;
      stop_q       <= 1'b0;
      chain_q      <= '0;
    end else begin
      if (frame_word_s0) begin
        frame_open_q <= active_s0 && !framer_ing_word.eof;
      end
      if (start_s0) begin
        frame_seq_q <= !frame_seq_q;
        frame_id_q  <= word_id_s0;
      end
      if (active_s0) begin
        word_count_q <= words_after_s0;
        if (!oversize_now_s0) begin
          byte_count_q <= bytes_after_s0;
        end
        big_q       <= big_after_s0;
        oversize_q  <= oversize_before_s0 || oversize_now_s0;
        truncated_q <= truncated_before_s0 || cell_fail_s0;
        stop_q      <= stop_before_s0 || cell_fail_s0 || oversize_now_s0;
        chain_q     <= chain_after_s0;
      end
    end
  end

  // TAG CAPTURE AND ROW WORDS
  always_ff @(posedge clk) begin
    if (active_s0 && (word_index_s0 == WORD_COUNT_W'(3))) begin
      outer_tag_q <= framer_ing_word.data;
    end
    if (active_s0 && (word_index_s0 == WORD_COUNT_W'(4))) begin
      inner_tpid_q <= framer_ing_word.data[31:16];
    end
    for (int s = 0; s < SLOTS - 1; s++) begin
      if (active_s0 && (slot_s0 == SLOT_W'(s))) begin
        row_words_q[s] <= word_lanes_s0;
      end
    end
  end

  // SPARE CELL REQUEST
  // The port takes its next cell ahead of need, so cell 0 of a 64-byte frame is in hand when its
  // last word arrives and the descriptor can leave at E + 3.
  logic launch_s0;
  logic launch_first_s0;
  logic idle_return_s0;

  assign launch_s0 = frame_open_q && !spare_held_q && !ing_buf_cell_req_valid && !reclaim_wait_q;
  assign launch_first_s0 = (chain_q.cell_count == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_buf_cell_req_valid <= 1'b0;
      ing_buf_cell_req       <= '0;
      first_bank_q           <= 1'b0;
    end else begin
      if (launch_s0) begin
        ing_buf_cell_req_valid     <= 1'b1;
        ing_buf_cell_req.first     <= launch_first_s0;
        ing_buf_cell_req.prev_cell <= chain_q.last_cell;
        ing_buf_cell_req.bank      <= launch_first_s0 ? first_bank_q : !chain_q.last_cell[0];
      end else if (buf_ing_cell_rsp_valid) begin
        ing_buf_cell_req_valid <= 1'b0;
      end
      if (launch_s0 && launch_first_s0) begin
        first_bank_q <= !first_bank_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_held_q <= 1'b0;
      spare_cell_q <= '0;
      idle_count_q <= '0;
    end else begin
      if (buf_ing_cell_rsp_valid && !buf_ing_cell_rsp.none) begin
        spare_held_q <= 1'b1;
        spare_cell_q <= buf_ing_cell_rsp.cell_index;
      end else if (take_cell_s0 || idle_return_s0) begin
        spare_held_q <= 1'b0;
      end
      if (frame_word_s0 || frame_open_q) begin
        idle_count_q <= '0;
      end else if (idle_count_q != IDLE_LIMIT) begin
        idle_count_q <= idle_count_q + 1'b1;
      end
    end
  end

  // CLOSE RECORD
  logic   close_valid_s0;
  logic   close_valid_s1;
  logic   close_end_s1;
  logic   close_malformed_s1;
  logic   close_stray_s1;
  close_t close_s0;
  close_t close_s1;
  logic   extra_runt_s1;  // one-word frame that closed a malformed one

  assign close_valid_s0 = close_open_s0 || end_s0 || stray_s0;

  always_comb begin
    close_s0 = '0;
    if (close_open_s0) begin
      close_s0.seq   = frame_seq_q;
      close_s0.id    = frame_id_q;
      close_s0.chain = chain_q;
    end else begin
      close_s0.seq       = seq_s0;
      close_s0.id        = id_s0;
      close_s0.length    = bytes_after_s0[LEN_W-1:0];
      close_s0.runt      = !big_after_s0;
      close_s0.oversize  = oversize_before_s0 || oversize_now_s0;
      close_s0.fcs       = framer_ing_word.fcs_error;
      close_s0.truncated = truncated_before_s0 || cell_fail_s0;
      close_s0.chain     = chain_after_s0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_valid_s1     <= 1'b0;
      close_end_s1       <= 1'b0;
      close_malformed_s1 <= 1'b0;
      close_stray_s1     <= 1'b0;
      extra_runt_s1      <= 1'b0;
    end else begin
      close_valid_s1     <= close_valid_s0;
      close_end_s1       <= end_s0 && !close_open_s0;
      close_malformed_s1 <= close_open_s0;
      close_stray_s1     <= stray_s0;
      extra_runt_s1      <= close_open_s0 && end_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (close_valid_s0) begin
      close_s1 <= close_s0;
    end
  end

  // PARSING AND MEMBERSHIP
  member_row_t             member_ing_row;
  logic                    member_ing_ready;
  tag_fmt_e                tag_fmt_s1;
  logic        [VID_W-1:0] vid_s1;
  logic        [      2:0] pcp_s1;
  logic                    dei_s1;
  logic        [      3:0] range_hit_s1;
  logic                    member_s1;

  ask_ing_member #(
      .PORT(PORT)
  ) u_member (
      .clk                (clk),
      .rst_n              (rst_n),
      .ing_member_start   (start_s0),
      .ing_member_terminal(framer_ing_word.terminal),
      .member_ing_row     (member_ing_row),
      .member_ing_ready   (member_ing_ready),
      .csr_ing_cfg_req    (csr_ing_cfg_req),
      .ing_csr_cfg_rsp    (ing_csr_cfg_rsp)
  );

  always_comb begin
    if (outer_tag_q[31:16] == TPID_C) begin
      tag_fmt_s1 = TAG_C;
    end else if (outer_tag_q[31:16] == TPID_S) begin
      tag_fmt_s1 = (inner_tpid_q == TPID_C) ? TAG_S_C : TAG_S;
    end else begin
      tag_fmt_s1 = TAG_NONE;
    end
  end

  assign vid_s1 = (tag_fmt_s1 == TAG_NONE) ? member_ing_row.default_vid : outer_tag_q[11:0];
  assign pcp_s1 = (tag_fmt_s1 == TAG_NONE) ? member_ing_row.default_pcp : outer_tag_q[15:13];
  assign dei_s1 = (tag_fmt_s1 != TAG_NONE) && outer_tag_q[12];

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      range_hit_s1[k] = (member_ing_row.range_lo[k] <= vid_s1) &&
          (vid_s1 <= member_ing_row.range_hi[k]);
    end
  end
  assign member_s1 = |range_hit_s1;

  // STATUS
  // Each dropped frame counts under the first status that applies.
  ing_event_t event_s1;
  logic       good_s1;
  logic       reclaim_s1;
  logic       end_checked_s1;

  assign end_checked_s1 = close_end_s1 && !close_s1.runt && !close_s1.oversize && !close_s1.fcs &&
      !close_s1.truncated;
  assign good_s1 = end_checked_s1 && member_s1;
  assign reclaim_s1 = (close_malformed_s1 || (close_end_s1 && !good_s1)) &&
      (close_s1.chain.cell_count != '0);

  always_comb begin
    event_s1 = '0;
    event_s1.malformed = close_malformed_s1 || close_stray_s1;
    event_s1.runt = (close_end_s1 && close_s1.runt) || extra_runt_s1;
    event_s1.oversize = close_end_s1 && !close_s1.runt && close_s1.oversize;
    event_s1.fcs = close_end_s1 && !close_s1.runt && !close_s1.oversize && close_s1.fcs;
    event_s1.truncated = close_end_s1 && !close_s1.runt && !close_s1.oversize && !close_s1.fcs &&
        close_s1.truncated;
    event_s1.not_member = end_checked_s1 && !member_s1;
  end

  // STAGE 2
  logic        good_s2;
  ing_event_t  event_s2;
  logic        reclaim_s2;
  logic        reclaim_seq_s2;
  frame_desc_t desc_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      good_s2    <= 1'b0;
      event_s2   <= '0;
      reclaim_s2 <= 1'b0;
    end else begin
      good_s2    <= good_s1;
      event_s2   <= event_s1;
      reclaim_s2 <= reclaim_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (close_valid_s1) begin
      reclaim_seq_s2 <= close_s1.seq;
      desc_s2 <= '{
          port: PORT_W'(PORT),
          terminal: close_s1.id.terminal,
          alloc: close_s1.id.alloc,
          vid: vid_s1,
          pcp: pcp_s1,
          dei: dei_s1,
          tag_fmt: tag_fmt_s1,
          length: close_s1.length,
          first_cell: close_s1.chain.first_cell,
          last_cell: close_s1.chain.last_cell,
          cell_count: close_s1.chain.cell_count
      };
    end
  end

  // DESCRIPTOR AND EVENTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_cls_desc_valid <= 1'b0;
      ing_csr_event      <= '0;
    end else begin
      ing_cls_desc_valid <= good_s2;
      ing_csr_event      <= event_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (good_s2) begin
      ing_cls_desc <= desc_s2;
    end
  end

  // USED WORDS
  // Every frame word counts for the grant that carried it, under its own index and tag, so a
  // frame spread over several grants is credited to each. Encapsulation words go with sof.
  logic [GRANT_WORDS_W-1:0] used_words_s0;

  assign used_words_s0 = framer_ing_word.sof ? GRANT_WORDS_W'(csr_ing_regs.encap_words) + 1'b1 :
      GRANT_WORDS_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_dem_used_valid <= 1'b0;
    end else begin
      ing_dem_used_valid <= frame_word_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (frame_word_s0) begin
      ing_dem_used <= '{
          alloc: framer_ing_word.alloc,
          frame_tag: framer_ing_word.frame_tag,
          words: used_words_s0
      };
    end
  end

  // RECLAIM
  // A bad frame's chain goes back only after its rows have left staging and no cell request can
  // still link from its last cell.
  logic reclaim_fire_s0;

  assign reclaim_fire_s0 = reclaim_wait_q && !ing_buf_cell_req_valid &&
      !stage_ing_seq_busy[reclaim_wait_seq_q];
  assign idle_return_s0 = !reclaim_wait_q && spare_held_q && !frame_open_q && !frame_word_s0 &&
      (idle_count_q == IDLE_LIMIT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reclaim_wait_q        <= 1'b0;
      reclaim_wait_seq_q    <= 1'b0;
      reclaim_wait_req_q    <= '0;
      ing_buf_reclaim_valid <= 1'b0;
      ing_buf_reclaim       <= '0;
    end else begin
      if (reclaim_s2) begin
        reclaim_wait_q     <= 1'b1;
        reclaim_wait_seq_q <= reclaim_seq_s2;
        reclaim_wait_req_q <= '{first_cell: desc_s2.first_cell, cell_count: desc_s2.cell_count};
      end else if (reclaim_fire_s0) begin
        reclaim_wait_q <= 1'b0;
      end
      ing_buf_reclaim_valid <= reclaim_fire_s0 || idle_return_s0;
      if (reclaim_fire_s0) begin
        ing_buf_reclaim <= reclaim_wait_req_q;
      end else if (idle_return_s0) begin
        ing_buf_reclaim <= '{first_cell: spare_cell_q, cell_count: CELL_COUNT_W'(1)};
      end
    end
  end

  // GRANT-PATH EVENTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_dem_report_valid <= 1'b0;
      ing_dem_report       <= '0;
      ing_tl_delim_valid   <= 1'b0;
      ing_tl_delim         <= '0;
    end else begin
      ing_dem_report_valid <= word_valid_s0 && (framer_ing_word.kind == FK_REPORT);
      ing_tl_delim_valid   <= word_valid_s0 && (framer_ing_word.kind == FK_DELIM);
      if (word_valid_s0 && (framer_ing_word.kind == FK_REPORT)) begin
        ing_dem_report <= '{
            alloc: framer_ing_word.alloc,
            frame_tag: framer_ing_word.frame_tag,
            words: framer_ing_word.data
        };
      end
      if (word_valid_s0 && (framer_ing_word.kind == FK_DELIM)) begin
        ing_tl_delim <= '{frame_tag: framer_ing_word.frame_tag, word: framer_ing_word.data[15:0]};
      end
    end
  end

  // UNUSED HERE
  // The ready flag and the full flag are read only by the bound checker.
  logic unused_signals;
  assign unused_signals = ^{
      member_ing_ready,
      timer_ing_now,
      csr_ing_regs.rate_low,
      csr_ing_regs.guard_words,
      csr_ing_regs.preamble_words,
      csr_ing_regs.delimiter_words,
      csr_ing_regs.window_tolerance,
      csr_ing_regs.strobe_offset,
      csr_ing_regs.quiet_period_log,
      csr_ing_regs.quiet_phase,
      csr_ing_regs.quiet_length,
      csr_ing_regs.deadline,
      csr_ing_regs.fault_limit,
      csr_ing_regs.report_lag,
      stage_ing_full
  };

endmodule
