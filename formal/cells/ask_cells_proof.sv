// Proof harness for cell conservation through the buffer and the queue manager's frame lists.
module ask_cells_proof
  import ask_pkg::*;
#(
    parameter int unsigned NUM_CELLS = 4,
    parameter int unsigned MAX_FRAME_CELLS = 2,
    parameter int unsigned RETURN_BOUND = 64,
    localparam int unsigned CELL_IDX_W = $clog2(NUM_CELLS),
    localparam int unsigned AGE_W = $clog2(RETURN_BOUND + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  env_cell_req,
    input  logic                  env_bank,
    input  logic                  env_row,
    input  logic [           1:0] env_row_index,
    input  logic                  env_close_good,
    input  logic                  env_close_bad,
    input  logic                  env_decide,
    input  logic                  env_admit,
    input  logic [   QUEUE_W-1:0] env_queue,
    input  logic                  env_pop,
    input  logic [   QUEUE_W-1:0] env_pop_queue,
    input  logic [           6:0] env_tail_bytes,
    input  logic                  env_row_ready,
    input  logic [CELL_IDX_W-1:0] pick_cell,
    output logic                  proof_handout,
    output logic                  proof_return,
    output logic                  proof_release,
    output logic                  proof_pop_pick
);

  localparam int unsigned COUNT_W = $clog2(MAX_FRAME_CELLS + 1);
  localparam int unsigned FRAMES_W = $clog2(NUM_CELLS + 1);
  localparam int unsigned ROW_GAP = 8;  // a 32-bit port fills a row in eight words
  localparam int unsigned CELL_SHIFT = $clog2(CELL_BYTES);

  typedef enum logic [1:0] {
    SYM_FREE,
    SYM_IN_USE,
    SYM_RELEASED
  } sym_state_e;

  typedef struct packed {
    logic [CELL_IDX_W-1:0] first;
    logic [COUNT_W-1:0] count;
    logic [LEN_W-1:0] length;
    logic holds_pick;
  } frame_t;

  // BUFFER UNDER PROOF
  logic ing_buf_cell_req_valid;
  cell_req_t ing_buf_cell_req;
  logic buf_ing_cell_rsp_valid;
  cell_rsp_t buf_ing_cell_rsp;
  logic ing_buf_row_valid;
  logic buf_ing_row_ready;
  row_write_t ing_buf_row;
  logic ing_buf_reclaim_valid;
  reclaim_req_t ing_buf_reclaim;
  logic qm_buf_reclaim_valid;
  reclaim_req_t qm_buf_reclaim;
  logic sch_buf_read_valid;
  logic buf_sch_read_ready;
  read_cmd_t sch_buf_read;
  logic buf_sch_row_valid;
  logic sch_buf_row_ready;
  read_row_t buf_sch_row;
  logic [CELL_W:0] buf_csr_free_cells;

  ask_buf #(
      .NUM_PORTS(1),
      .NUM_CELLS(NUM_CELLS)
  ) u_buf (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ing_buf_cell_req_valid(ing_buf_cell_req_valid),
      .ing_buf_cell_req      (ing_buf_cell_req),
      .buf_ing_cell_rsp_valid(buf_ing_cell_rsp_valid),
      .buf_ing_cell_rsp      (buf_ing_cell_rsp),
      .ing_buf_row_valid     (ing_buf_row_valid),
      .buf_ing_row_ready     (buf_ing_row_ready),
      .ing_buf_row           (ing_buf_row),
      .ing_buf_reclaim_valid (ing_buf_reclaim_valid),
      .ing_buf_reclaim       (ing_buf_reclaim),
      .qm_buf_reclaim_valid  (qm_buf_reclaim_valid),
      .qm_buf_reclaim        (qm_buf_reclaim),
      .sch_buf_read_valid    (sch_buf_read_valid),
      .buf_sch_read_ready    (buf_sch_read_ready),
      .sch_buf_read          (sch_buf_read),
      .buf_sch_row_valid     (buf_sch_row_valid),
      .sch_buf_row_ready     (sch_buf_row_ready),
      .buf_sch_row           (buf_sch_row),
      .buf_csr_free_cells    (buf_csr_free_cells)
  );

  // FRAME LISTS UNDER PROOF
  logic adm_list_push_valid;
  egress_desc_t adm_list_push;
  logic sch_qm_pop_valid;
  logic [QUEUE_W-1:0] sch_qm_pop_queue;
  logic qm_sch_pop_valid;
  egress_desc_t qm_sch_pop_desc;

  ask_qm_list #(
      .NUM_CELLS(NUM_CELLS)
  ) u_list (
      .clk                (clk),
      .rst_n              (rst_n),
      .adm_list_push_valid(adm_list_push_valid),
      .adm_list_push      (adm_list_push),
      .sch_qm_pop_valid   (sch_qm_pop_valid),
      .sch_qm_pop_queue   (sch_qm_pop_queue),
      .qm_sch_pop_valid   (qm_sch_pop_valid),
      .qm_sch_pop_desc    (qm_sch_pop_desc)
  );

  // INGRESS STAND-IN
  // One frame is built at a time. Cells are linked in request order, rows go only into the newest
  // cell, and a frame closes only with no request or row write in flight.
  logic build_active_q;
  logic build_holds_pick_q;
  logic [CELL_IDX_W-1:0] build_first_q;
  logic [CELL_IDX_W-1:0] build_last_q;
  logic [COUNT_W-1:0] build_count_q;
  logic [2:0] row_gap_q;
  logic [1:0] ing_reclaim_wait_q;
  logic cell_taken;
  logic handout_pick;
  logic row_start;
  logic build_idle;
  logic close_bad;
  logic close_good;
  logic decision_busy;

  assign cell_taken = buf_ing_cell_rsp_valid && !buf_ing_cell_rsp.none;
  assign handout_pick = cell_taken && (buf_ing_cell_rsp.cell_index == CELL_W'(pick_cell));
  assign row_start = env_row && !ing_buf_row_valid && build_active_q && (row_gap_q == '0);
  assign build_idle = build_active_q && !ing_buf_cell_req_valid && !ing_buf_row_valid;
  assign close_bad = build_idle && env_close_bad && (ing_reclaim_wait_q == '0) &&
      !u_buf.reclaim_queue_full[0];
  assign close_good = build_idle && !env_close_bad && env_close_good && !decision_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_buf_cell_req_valid <= 1'b0;
      ing_buf_cell_req <= '0;
    end else if (ing_buf_cell_req_valid) begin
      if (buf_ing_cell_rsp_valid) begin
        ing_buf_cell_req_valid <= 1'b0;
      end
    end else if (env_cell_req && (build_count_q != COUNT_W'(MAX_FRAME_CELLS)) && !close_bad &&
                 !close_good) begin
      ing_buf_cell_req_valid <= 1'b1;
      ing_buf_cell_req <= '{
          first: !build_active_q,
          prev_cell: CELL_W'(build_last_q),
          bank: env_bank
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_active_q <= 1'b0;
      build_holds_pick_q <= 1'b0;
      build_first_q <= '0;
      build_last_q <= '0;
      build_count_q <= '0;
    end else if (close_bad || close_good) begin
      build_active_q <= 1'b0;
      build_holds_pick_q <= 1'b0;
      build_count_q <= '0;
    end else if (cell_taken) begin
      build_active_q <= 1'b1;
      build_holds_pick_q <= build_holds_pick_q || handout_pick;
      build_last_q <= buf_ing_cell_rsp.cell_index[CELL_IDX_W-1:0];
      build_count_q <= build_count_q + 1'b1;
      if (!build_active_q) begin
        build_first_q <= buf_ing_cell_rsp.cell_index[CELL_IDX_W-1:0];
      end
    end
  end

  // Row writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_buf_row_valid <= 1'b0;
      ing_buf_row <= '0;
      row_gap_q <= '0;
    end else begin
      if (row_start) begin
        ing_buf_row_valid <= 1'b1;
        ing_buf_row <= '{cell_index: CELL_W'(build_last_q), row: env_row_index, data: '0};
        row_gap_q <= 3'(ROW_GAP - 1);
      end else begin
        if (buf_ing_row_ready) begin
          ing_buf_row_valid <= 1'b0;
        end
        if (row_gap_q != '0) begin
          row_gap_q <= row_gap_q - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_buf_reclaim_valid <= 1'b0;
      ing_buf_reclaim <= '0;
    end else begin
      ing_buf_reclaim_valid <= close_bad;
      ing_buf_reclaim <= '{
          first_cell: CELL_W'(build_first_q),
          cell_count: CELL_COUNT_W'(build_count_q)
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_reclaim_wait_q <= '0;
    end else if (close_bad) begin
      ing_reclaim_wait_q <= 2'd3;
    end else if (ing_reclaim_wait_q != '0) begin
      ing_reclaim_wait_q <= ing_reclaim_wait_q - 1'b1;
    end
  end

  // DECISION STAND-IN
  // A good frame waits for its decision, which either pushes it onto a queue's list or returns it
  // with one reclaim pulse. Decisions keep four cycles apart, as the descriptors do.
  logic [LEN_W-1:0] closed_length;
  frame_t frame_closed;
  frame_t decision_frame_q;
  logic decision_valid_q;
  logic [1:0] decision_wait_q;
  logic decide;
  logic decide_admit;
  logic decide_drop;
  logic push_holds_pick_q;

  assign closed_length = ((LEN_W'(build_count_q) - LEN_W'(1)) << CELL_SHIFT) +
      LEN_W'(env_tail_bytes) + LEN_W'(1);
  assign frame_closed = '{
          first: build_first_q,
          count: build_count_q,
          length: closed_length,
          holds_pick: build_holds_pick_q
      };
  assign decision_busy = decision_valid_q;
  assign decide = decision_valid_q && env_decide && (decision_wait_q == '0) &&
      (env_admit || !u_buf.reclaim_queue_full[1]);
  assign decide_admit = decide && env_admit;
  assign decide_drop = decide && !env_admit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decision_valid_q <= 1'b0;
      decision_frame_q <= '0;
    end else if (close_good) begin
      decision_valid_q <= 1'b1;
      decision_frame_q <= frame_closed;
    end else if (decide) begin
      decision_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decision_wait_q <= '0;
    end else if (decide) begin
      decision_wait_q <= 2'd3;
    end else if (decision_wait_q != '0) begin
      decision_wait_q <= decision_wait_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_list_push_valid <= 1'b0;
      adm_list_push <= '0;
      push_holds_pick_q <= 1'b0;
      qm_buf_reclaim_valid <= 1'b0;
      qm_buf_reclaim <= '0;
    end else begin
      adm_list_push_valid <= decide_admit;
      push_holds_pick_q <= decide_admit && decision_frame_q.holds_pick;
      adm_list_push <= '{
          queue_id: env_queue,
          group: '0,
          color: COLOR_GREEN,
          traffic_class: '0,
          remark_pcp: 1'b0,
          remark_dei: 1'b0,
          tag_fmt: tag_fmt_e'('0),
          length: decision_frame_q.length,
          first_cell: CELL_W'(decision_frame_q.first),
          cell_count: CELL_COUNT_W'(decision_frame_q.count)
      };
      qm_buf_reclaim_valid <= decide_drop;
      qm_buf_reclaim <= '{
          first_cell: CELL_W'(decision_frame_q.first),
          cell_count: CELL_COUNT_W'(decision_frame_q.count)
      };
    end
  end

  // SCHEDULER STAND-IN
  // One frame at a time: pop a non-empty queue, then send the descriptor's first cell and length to
  // the reader. Pops keep four cycles apart.
  logic [1:0] pop_wait_q;
  logic [1:0] row_stall_q;
  logic read_holds_pick_q;

  assign sch_qm_pop_queue = env_pop_queue;
  assign sch_qm_pop_valid = env_pop && (pop_wait_q == '0) && !qm_sch_pop_valid &&
      !sch_buf_read_valid && u_list.nonempty_q[env_pop_queue];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_wait_q <= '0;
    end else if (sch_qm_pop_valid) begin
      pop_wait_q <= 2'd3;
    end else if (pop_wait_q != '0) begin
      pop_wait_q <= pop_wait_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_buf_read_valid <= 1'b0;
      sch_buf_read <= '0;
    end else if (qm_sch_pop_valid) begin
      sch_buf_read_valid <= 1'b1;
      sch_buf_read <= '{first_cell: qm_sch_pop_desc.first_cell, length: qm_sch_pop_desc.length};
    end else if (buf_sch_read_ready) begin
      sch_buf_read_valid <= 1'b0;
    end
  end

  // The scheduler holds a row back for at most one cycle in two
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_stall_q <= '0;
    end else if (buf_sch_row_valid && !sch_buf_row_ready) begin
      row_stall_q <= row_stall_q + 1'b1;
    end else begin
      row_stall_q <= '0;
    end
  end

  assign sch_buf_row_ready = env_row_ready || (row_stall_q != '0);

  // QUEUED FRAMES OF THE PICKED CELL
  // Frames are counted per queue, and the frame holding the picked cell knows how many frames are
  // ahead of it, so the pop that must hand it back is known.
  logic [NUM_QUEUES-1:0][FRAMES_W-1:0] queue_frames_q;
  logic pick_listed_q;
  logic [QUEUE_W-1:0] pick_queue_q;
  logic [FRAMES_W-1:0] pick_ahead_q;
  logic pop_holds_pick_q;
  logic pop_of_pick_queue;
  logic [FRAMES_W-1:0] push_queue_frames;

  assign pop_of_pick_queue = sch_qm_pop_valid && pick_listed_q &&
      (sch_qm_pop_queue == pick_queue_q);
  assign push_queue_frames = queue_frames_q[adm_list_push.queue_id] -
      FRAMES_W'(sch_qm_pop_valid && (sch_qm_pop_queue == adm_list_push.queue_id));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_frames_q <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        queue_frames_q[q] <= queue_frames_q[q] +
            FRAMES_W'(adm_list_push_valid && (adm_list_push.queue_id == QUEUE_W'(q))) -
            FRAMES_W'(sch_qm_pop_valid && (sch_qm_pop_queue == QUEUE_W'(q)));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_listed_q <= 1'b0;
      pick_queue_q <= '0;
      pick_ahead_q <= '0;
      pop_holds_pick_q <= 1'b0;
    end else begin
      pop_holds_pick_q <= pop_of_pick_queue && (pick_ahead_q == '0);
      if (adm_list_push_valid && push_holds_pick_q) begin
        pick_listed_q <= 1'b1;
        pick_queue_q  <= adm_list_push.queue_id;
        pick_ahead_q  <= push_queue_frames;
      end else if (pop_of_pick_queue) begin
        if (pick_ahead_q == '0) begin
          pick_listed_q <= 1'b0;
        end else begin
          pick_ahead_q <= pick_ahead_q - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_holds_pick_q <= 1'b0;
    end else if (qm_sch_pop_valid) begin
      read_holds_pick_q <= pop_holds_pick_q;
    end else if (sch_buf_read_valid && buf_sch_read_ready) begin
      read_holds_pick_q <= 1'b0;
    end
  end

  // SYMBOLIC CELL
  // The picked cell is in use from its handout until its frame is given up, then it must reach a
  // free list within the bound, and only then. A one-row frame that finds the reader idle is read
  // and returned in the cycle its command is taken, so a return may share that cycle.
  sym_state_e pick_state_q;
  logic [CELL_IDX_W-1:0] pick_first_q;
  logic [AGE_W-1:0] pick_age_q;
  logic pick_release;
  logic pick_return;
  logic [CELL_IDX_W-2:0] pick_bank_cell;

  assign pick_bank_cell = pick_cell[CELL_IDX_W-1:1];
  assign pick_return = u_buf.ret_free_push_valid[pick_cell[0]] &&
      (u_buf.ret_free_push_cell[pick_cell[0]] == pick_bank_cell);
  assign pick_release = (close_bad && build_holds_pick_q) ||
      (decide_drop && decision_frame_q.holds_pick) ||
      (sch_buf_read_valid && buf_sch_read_ready && read_holds_pick_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_state_q <= SYM_FREE;
      pick_age_q   <= '0;
    end else begin
      if (pick_return) begin
        pick_state_q <= SYM_FREE;
      end else if (pick_release) begin
        pick_state_q <= SYM_RELEASED;
      end else if (handout_pick) begin
        pick_state_q <= SYM_IN_USE;
      end
      if (pick_state_q != SYM_RELEASED) begin
        pick_age_q <= '0;
      end else if (pick_age_q != AGE_W'(RETURN_BOUND)) begin
        pick_age_q <= pick_age_q + 1'b1;
      end
    end
  end

  logic pick_returned_once_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_returned_once_q <= 1'b0;
    end else if (pick_return) begin
      pick_returned_once_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_first_q <= '0;
    end else if (handout_pick) begin
      pick_first_q <= build_active_q ? build_first_q : pick_cell;
    end
  end

  // PROPERTIES
  logic handout_twice;
  logic return_early;
  logic return_late;
  logic list_lost;
  logic list_wrong_frame;

  assign handout_twice = handout_pick && (pick_state_q != SYM_FREE);
  assign return_early = pick_return && (pick_state_q != SYM_RELEASED) && !pick_release;
  assign return_late = (pick_state_q == SYM_RELEASED) && (pick_age_q == AGE_W'(RETURN_BOUND));
  assign list_lost = pick_listed_q && !u_list.nonempty_q[pick_queue_q];
  assign list_wrong_frame = qm_sch_pop_valid && pop_holds_pick_q &&
      (qm_sch_pop_desc.first_cell != CELL_W'(pick_first_q));

  assign proof_handout = handout_pick;
  assign proof_return = pick_return;
  assign proof_release = pick_release;
  assign proof_pop_pick = qm_sch_pop_valid && pop_holds_pick_q;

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
      assume (pick_cell == $past(pick_cell));
    end
  end

  // CELL CONSERVATION
  always_comb begin
    if (rst_n) begin
      assert (!handout_twice);
      assert (!return_early);
      assert (!return_late);
      assert (!list_lost);
      assert (!list_wrong_frame);
    end
  end

  // REACHABILITY
  always_comb begin
    cover (rst_n && pick_return && (pick_state_q == SYM_RELEASED) && u_buf.reader_free_return_valid);
    cover (rst_n && pick_return && (pick_state_q == SYM_RELEASED) && !u_buf.reader_free_return_valid);
    cover (rst_n && handout_pick && (pick_state_q == SYM_FREE) && (buf_csr_free_cells == '0));
    cover (rst_n && pop_of_pick_queue && (pick_ahead_q != '0));
    cover (rst_n && handout_pick && pick_returned_once_q);
  end
`endif

endmodule
