// Assertions for the ingress parser, bound to every ask_ing instance.
module ask_ing_check
  import ask_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic          clk,
    input logic          rst_n,
    input port_regs_t    csr_ing_regs,
    input framer_word_t  framer_ing_word,
    input logic          word_valid_s0,
    input logic          end_s0,
    input logic          ing_cls_desc_valid,
    input frame_desc_t   ing_cls_desc,
    input logic          ing_buf_cell_req_valid,
    input cell_req_t     ing_buf_cell_req,
    input logic          buf_ing_cell_rsp_valid,
    input cell_rsp_t     buf_ing_cell_rsp,
    input logic          ing_buf_row_valid,
    input logic          buf_ing_row_ready,
    input row_write_t    ing_buf_row,
    input logic          ing_buf_reclaim_valid,
    input reclaim_req_t  ing_buf_reclaim,
    input logic          ing_dem_report_valid,
    input report_event_t ing_dem_report,
    input logic          ing_dem_used_valid,
    input used_event_t   ing_dem_used,
    input logic          ing_tl_delim_valid,
    input delim_event_t  ing_tl_delim,
    input ing_event_t    ing_csr_event,
    input cfg_req_t      csr_ing_cfg_req,
    input cfg_rsp_t      ing_csr_cfg_rsp,
    input logic          push_s0,
    input logic          stage_ing_full,
    input logic          take_cell_s0,
    input logic          spare_held_q,
    input logic          reclaim_s2,
    input logic          reclaim_wait_q,
    input logic          end_checked_s1,
    input logic          member_ing_ready
);

  localparam int unsigned CELL_RSP_LIMIT = 6;
  localparam logic [CFG_INDEX_W-TERM_W-1:0] PORT_INDEX = (CFG_INDEX_W - TERM_W)'(PORT);

  // Assertions are disabled through a copy of the reset, which lint would otherwise flag as a
  // reset used both asynchronously and synchronously.
  logic in_reset;

  assign in_reset = !rst_n;

  // PAST VALUES
  // The previous cycles' values are kept in local registers in place of $past and $stable, which
  // cost the simulator far more. They only sample, so they have no reset.
  cell_req_t                      cell_req_q;
  row_write_t                     row_q;
  logic         [            2:0] end_history_q;
  logic                           word_valid_q;
  framer_kind_e                   word_kind_q;
  logic                           word_sof_q;
  logic         [    ALLOC_W-1:0] word_alloc_q;
  logic         [FRAME_TAG_W-1:0] word_frame_tag_q;
  logic         [           31:0] word_data_q;
  logic         [ OVERHEAD_W-1:0] encap_words_q;

  always_ff @(posedge clk) begin
    cell_req_q <= ing_buf_cell_req;
    row_q <= ing_buf_row;
    end_history_q <= {end_history_q[1:0], end_s0};
    word_valid_q <= word_valid_s0;
    word_kind_q <= framer_ing_word.kind;
    word_sof_q <= framer_ing_word.sof;
    word_alloc_q <= framer_ing_word.alloc;
    word_frame_tag_q <= framer_ing_word.frame_tag;
    word_data_q <= framer_ing_word.data;
    encap_words_q <= csr_ing_regs.encap_words;
  end

  // CELL REQUEST HANDSHAKE
  logic [3:0] cell_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_wait_q <= '0;
    end else if (ing_buf_cell_req_valid && !buf_ing_cell_rsp_valid) begin
      cell_wait_q <= cell_wait_q + 1'b1;
    end else begin
      cell_wait_q <= '0;
    end
  end

  cell_req_held :
  assert property (@(posedge clk) disable iff (in_reset)
      ing_buf_cell_req_valid && !buf_ing_cell_rsp_valid |=>
      ing_buf_cell_req_valid && (ing_buf_cell_req == cell_req_q));

  cell_rsp_with_req :
  assert property (@(posedge clk) disable iff (in_reset)
      buf_ing_cell_rsp_valid |-> ing_buf_cell_req_valid);

  cell_req_drops :
  assert property (@(posedge clk) disable iff (in_reset)
      buf_ing_cell_rsp_valid |=> !ing_buf_cell_req_valid);

  cell_rsp_in_time :
  assert property (@(posedge clk) disable iff (in_reset) cell_wait_q <= 4'(CELL_RSP_LIMIT));

  // A request that is not a frame's first links from the cell answered last, which the cell
  // proof's ingress stand-in assumes. The register only samples, so it has no reset.
  logic [CELL_W-1:0] last_answer_q;

  always_ff @(posedge clk) begin
    if (buf_ing_cell_rsp_valid && !buf_ing_cell_rsp.none) begin
      last_answer_q <= buf_ing_cell_rsp.cell_index;
    end
  end

  cell_req_links_last :
  assert property (@(posedge clk) disable iff (in_reset)
      ing_buf_cell_req_valid && !ing_buf_cell_req.first |->
      ing_buf_cell_req.prev_cell == last_answer_q);

  // SPARE CELL
  spare_taken_when_held :
  assert property (@(posedge clk) disable iff (in_reset) take_cell_s0 |-> spare_held_q);

  spare_not_overwritten :
  assert property (@(posedge clk) disable iff (in_reset) buf_ing_cell_rsp_valid |-> !spare_held_q);

  // ROW HANDSHAKE AND STAGING
  row_held :
  assert property (@(posedge clk) disable iff (in_reset)
      ing_buf_row_valid && !buf_ing_row_ready |=>
      ing_buf_row_valid && (ing_buf_row == row_q));

  staging_no_overflow :
  assert property (@(posedge clk) disable iff (in_reset) push_s0 |-> !stage_ing_full);

  // DESCRIPTOR
  desc_after_end :
  assert property (@(posedge clk) disable iff (in_reset) ing_cls_desc_valid |-> end_history_q[2]);

  desc_pulse :
  assert property (@(posedge clk) disable iff (in_reset) ing_cls_desc_valid |=> !ing_cls_desc_valid);

  desc_length :
  assert property (@(posedge clk) disable iff (in_reset)
      ing_cls_desc_valid |-> (ing_cls_desc.length >= LEN_W'(MIN_FRAME_BYTES)) &&
      (ing_cls_desc.length <= csr_ing_regs.max_length));

  desc_cells_cover_length :
  assert property (@(posedge clk) disable iff (in_reset)
      ing_cls_desc_valid |-> (CELL_COUNT_W'((ing_cls_desc.length + LEN_W'(CELL_BYTES - 1)) >> 7)
      == ing_cls_desc.cell_count));

  desc_port :
  assert property (@(posedge clk) disable iff (in_reset)
      ing_cls_desc_valid |-> ing_cls_desc.port == PORT_W'(PORT));

  member_row_ready :
  assert property (@(posedge clk) disable iff (in_reset) end_checked_s1 |-> member_ing_ready);

  // RECLAIM
  reclaim_not_empty :
  assert property (@(posedge clk) disable iff (in_reset)
      ing_buf_reclaim_valid |-> ing_buf_reclaim.cell_count != '0);

  reclaim_pulse :
  assert property (@(posedge clk) disable iff (in_reset)
      ing_buf_reclaim_valid |=> !ing_buf_reclaim_valid);

  reclaim_no_overlap :
  assert property (@(posedge clk) disable iff (in_reset) reclaim_s2 |-> !reclaim_wait_q);

  // EVENTS
  used_per_word :
  assert property (@(posedge clk) disable iff (in_reset)
      word_valid_s0 && (framer_ing_word.kind == FK_FRAME) |=>
      ing_dem_used_valid && (ing_dem_used.alloc == word_alloc_q) &&
      (ing_dem_used.frame_tag == word_frame_tag_q));

  used_from_word :
  assert property (@(posedge clk) disable iff (in_reset) ing_dem_used_valid |->
      word_valid_q && (word_kind_q == FK_FRAME));

  used_encap_on_start :
  assert property (@(posedge clk) disable iff (in_reset) ing_dem_used_valid |-> (ing_dem_used.words
      == (word_sof_q ? GRANT_WORDS_W'(encap_words_q) + 1'b1 : GRANT_WORDS_W'(1))));

  report_ignored_not_ours :
  assert property (@(posedge clk) disable iff (in_reset) !ing_csr_event.report_ignored);

  report_next_cycle :
  assert property (@(posedge clk) disable iff (in_reset)
      word_valid_s0 && (framer_ing_word.kind == FK_REPORT) |=>
      ing_dem_report_valid && (ing_dem_report.words == word_data_q));

  report_from_word :
  assert property (@(posedge clk) disable iff (in_reset) ing_dem_report_valid |->
      word_valid_q && (word_kind_q == FK_REPORT));

  delim_next_cycle :
  assert property (@(posedge clk) disable iff (in_reset)
      word_valid_s0 && (framer_ing_word.kind == FK_DELIM) |=>
      ing_tl_delim_valid && (ing_tl_delim.word == word_data_q[15:0]));

  delim_from_word :
  assert property (@(posedge clk) disable iff (in_reset) ing_tl_delim_valid |->
      word_valid_q && (word_kind_q == FK_DELIM));

  // CONFIGURATION BUS
  cfg_ack_own :
  assert property (@(posedge clk) disable iff (in_reset)
      ing_csr_cfg_rsp.ack |-> csr_ing_cfg_req.valid && (csr_ing_cfg_req.table_id == TBL_MEMBER) &&
      (csr_ing_cfg_req.index[CFG_INDEX_W-1:TERM_W] == PORT_INDEX));

  cfg_ack_pulse :
  assert property (@(posedge clk) disable iff (in_reset)
      ing_csr_cfg_rsp.ack |=> !ing_csr_cfg_rsp.ack);

  cfg_no_error :
  assert property (@(posedge clk) disable iff (in_reset) !ing_csr_cfg_rsp.error);

  cfg_ack_after_init :
  assert property (@(posedge clk) disable iff (in_reset)
      ing_csr_cfg_rsp.ack |-> ing_csr_cfg_rsp.init_done);

  // COVER POINTS
  cover_truncated :
  cover property (@(posedge clk) disable iff (in_reset) ing_csr_event.truncated);

  cover_runt :
  cover property (@(posedge clk) disable iff (in_reset) ing_csr_event.runt);

  cover_reclaim :
  cover property (@(posedge clk) disable iff (in_reset) ing_buf_reclaim_valid);

  cover_reclaim_chain :
  cover property (@(posedge clk) disable iff (in_reset)
      ing_buf_reclaim_valid && (ing_buf_reclaim.cell_count > CELL_COUNT_W'(1)));

endmodule

bind ask_ing ask_ing_check #(.PORT(PORT)) u_ask_ing_check (.*);
