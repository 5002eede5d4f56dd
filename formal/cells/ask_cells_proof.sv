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
    input  logic                  env_row_first,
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
    output logic                  proof_pop_pick,
    output logic                  proof_row_held_back
);

  localparam int unsigned COUNT_W = $clog2(MAX_FRAME_CELLS + 1);
  localparam int unsigned FRAMES_W = $clog2(NUM_CELLS + 1);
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
  // One frame is built at a time, its cells linked in request order, and a frame closes only with
  // no request or row write in flight. Rows go to any cell of the frame, back to back as staged
  // rows can after a wait, so the reader may lose its bank in every cycle that the buffer allows.
  logic build_active_q;
  logic build_holds_pick_q;
  logic [CELL_IDX_W-1:0] build_first_q;
  logic [CELL_IDX_W-1:0] build_last_q;
  logic [COUNT_W-1:0] build_count_q;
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
  assign row_start = env_row && build_active_q && (!ing_buf_row_valid || buf_ing_row_ready);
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
    end else if (row_start) begin
      ing_buf_row_valid <= 1'b1;
      ing_buf_row <= '{
          cell_index: CELL_W'(env_row_first ? build_first_q : build_last_q),
          row: env_row_index,
          data: '0
      };
    end else if (buf_ing_row_ready) begin
      ing_buf_row_valid <= 1'b0;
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
  // One frame at a time: pop a non-empty queue and send the descriptor's first cell and length to
  // the reader in the cycle it returns, held until taken. Pops keep four cycles apart. Rows are
  // taken or held back at will, for as long as the uplink likes.
  logic [1:0] pop_wait_q;
  logic read_hold_q;
  read_cmd_t read_held_q;
  logic read_hold_pick_q;
  logic read_holds_pick;
  logic pop_holds_pick_q;

  assign sch_qm_pop_queue = env_pop_queue;
  assign sch_qm_pop_valid = env_pop && (pop_wait_q == '0) && !sch_buf_read_valid &&
      u_list.nonempty_q[env_pop_queue];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_wait_q <= '0;
    end else if (sch_qm_pop_valid) begin
      pop_wait_q <= 2'd3;
    end else if (pop_wait_q != '0) begin
      pop_wait_q <= pop_wait_q - 1'b1;
    end
  end

  assign sch_buf_read_valid = qm_sch_pop_valid || read_hold_q;
  assign sch_buf_read = read_hold_q ? read_held_q :
      '{first_cell: qm_sch_pop_desc.first_cell, length: qm_sch_pop_desc.length};
  assign read_holds_pick = sch_buf_read_valid &&
      (read_hold_q ? read_hold_pick_q : pop_holds_pick_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_hold_q <= 1'b0;
      read_held_q <= '0;
      read_hold_pick_q <= 1'b0;
    end else begin
      read_hold_q <= sch_buf_read_valid && !buf_sch_read_ready;
      read_held_q <= sch_buf_read;
      read_hold_pick_q <= read_holds_pick;
    end
  end

  assign sch_buf_row_ready = env_row_ready;

  // QUEUED FRAMES OF THE PICKED CELL
  // Frames are counted per queue, and the frame holding the picked cell knows how many frames are
  // ahead of it, so the pop that must hand it back is known.
  logic [NUM_QUEUES-1:0][FRAMES_W-1:0] queue_frames_q;
  logic pick_listed_q;
  logic [QUEUE_W-1:0] pick_queue_q;
  logic [FRAMES_W-1:0] pick_ahead_q;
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

  // SYMBOLIC CELL
  // The picked cell is in use from its handout until its frame is given up, then it must reach a
  // free list within the bound, and only then. The bound counts open cycles only, those in which
  // the scheduler does not hold back a row that the reader offers, because the reader waits on the
  // uplink for as long as the uplink likes.
  sym_state_e pick_state_q;
  logic [CELL_IDX_W-1:0] pick_first_q;
  logic [AGE_W-1:0] pick_age_q;  // every cycle since the release
  logic [AGE_W-1:0] pick_open_age_q;  // open cycles since the release
  logic row_held_back;
  logic pick_release;
  logic pick_return;
  logic [CELL_IDX_W-2:0] pick_bank_cell;

  assign pick_bank_cell = pick_cell[CELL_IDX_W-1:1];
  assign pick_return = u_buf.ret_free_push_valid[pick_cell[0]] &&
      (u_buf.ret_free_push_cell[pick_cell[0]] == pick_bank_cell);
  assign pick_release = (close_bad && build_holds_pick_q) ||
      (decide_drop && decision_frame_q.holds_pick) ||
      (sch_buf_read_valid && buf_sch_read_ready && read_holds_pick);
  assign row_held_back = buf_sch_row_valid && !sch_buf_row_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_state_q <= SYM_FREE;
      pick_age_q <= '0;
      pick_open_age_q <= '0;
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
      if (pick_state_q != SYM_RELEASED) begin
        pick_open_age_q <= '0;
      end else if (!row_held_back && (pick_open_age_q != AGE_W'(RETURN_BOUND))) begin
        pick_open_age_q <= pick_open_age_q + 1'b1;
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
  assign return_late = (pick_state_q == SYM_RELEASED) &&
      (pick_open_age_q == AGE_W'(RETURN_BOUND));
  assign list_lost = pick_listed_q && !u_list.nonempty_q[pick_queue_q];
  assign list_wrong_frame = qm_sch_pop_valid && pop_holds_pick_q &&
      (qm_sch_pop_desc.first_cell != CELL_W'(pick_first_q));

  assign proof_handout = handout_pick;
  assign proof_return = pick_return;
  assign proof_release = pick_release;
  assign proof_pop_pick = qm_sch_pop_valid && pop_holds_pick_q;
  assign proof_row_held_back = row_held_back;

  // RTL STATE FOR THE INVARIANTS
  // Every place that can hold a cell is read here by hierarchical reference, so that a change of
  // storage inside the buffer or the frame lists touches only this section.
  localparam int unsigned BANK_CELLS = NUM_CELLS / 2;
  localparam int unsigned BANK_CELL_W = CELL_IDX_W - 1;
  localparam int unsigned FREE_W = BANK_CELL_W + 1;
  localparam int unsigned PREFETCH_DEPTH = 4;
  localparam int unsigned SOURCE_DEPTH = 4;
  localparam int unsigned COMMAND_DEPTH = 2;
  localparam int unsigned NUM_SOURCES = 2;
  localparam int unsigned FRAME_ROW_W = LEN_W - 4;
  localparam int unsigned PLACE_W = 6;
  localparam int unsigned SIZE_W = 8;  // cell counts worked out from lengths and rows

  typedef struct packed {
    logic [CELL_IDX_W-1:0]   first_cell;
    logic [CELL_COUNT_W-1:0] cell_count;
  } chain_t;

  typedef struct packed {
    logic [CELL_IDX_W-1:0]  first_cell;
    logic [FRAME_ROW_W-1:0] rows;
  } command_t;

  logic [NUM_CELLS-1:0][CELL_IDX_W-1:0] buf_link;
  logic [NUM_CELLS-1:0][CELL_IDX_W-1:0] list_link;
  logic [NUM_CELLS-1:0][CELL_COUNT_W-1:0] list_desc_count;
  logic [NUM_CELLS-1:0][LEN_W-1:0] list_desc_length;
  chain_t [NUM_CELLS-1:0] chain_row;

  for (genvar c = 0; c < NUM_CELLS; c++) begin : g_rows
    assign buf_link[c] = u_buf.u_link.g_flops.mem[c];
    assign list_link[c] = CELL_IDX_W'(u_list.u_link_ram.g_flops.mem[c]);
    assign list_desc_count[c] = u_list.u_desc_ram.g_flops.mem[c][CELL_COUNT_W-1:0];
    assign list_desc_length[c] = u_list.u_desc_ram.g_flops.mem[c][CELL_COUNT_W+:LEN_W];
    assign chain_row[c] = u_buf.u_reclaim.u_list_ram.g_flops.mem[c];
  end

  // Free lists
  logic [1:0][FREE_W-1:0] never_used;
  logic [1:0][FREE_W-1:0] ram_count;
  logic [1:0][BANK_CELL_W-1:0] ram_read_ptr;
  logic [1:0][BANK_CELL_W-1:0] ram_write_ptr;
  logic [1:0][BANK_CELLS-1:0][BANK_CELL_W-1:0] ram_row;
  logic [1:0] fill_valid;
  logic [1:0][BANK_CELL_W-1:0] fill_cell;
  logic [1:0][2:0] prefetch_count;
  logic [1:0][1:0] prefetch_read_ptr;
  logic [1:0][1:0] prefetch_write_ptr;
  logic [1:0][PREFETCH_DEPTH-1:0][BANK_CELL_W-1:0] prefetch_entry;
  logic [1:0][FREE_W-1:0] free_count;

  for (genvar b = 0; b < 2; b++) begin : g_bank_state
    assign never_used[b] = u_buf.g_free[b].u_free.never_used;
    assign ram_count[b] = u_buf.g_free[b].u_free.free_ram_count;
    assign ram_read_ptr[b] = u_buf.g_free[b].u_free.ram_read_ptr;
    assign ram_write_ptr[b] = u_buf.g_free[b].u_free.ram_write_ptr;
    assign fill_valid[b] = u_buf.g_free[b].u_free.fill_valid_s1;
    assign fill_cell[b] = u_buf.g_free[b].u_free.fill_from_ram_s1 ?
        u_buf.g_free[b].u_free.ram_rdata : u_buf.g_free[b].u_free.fill_cell_s1;
    assign prefetch_count[b] = u_buf.g_free[b].u_free.free_prefetch_count;
    assign prefetch_read_ptr[b] = u_buf.g_free[b].u_free.u_prefetch.read_ptr;
    assign prefetch_write_ptr[b] = u_buf.g_free[b].u_free.u_prefetch.write_ptr;
    assign free_count[b] = u_buf.g_free[b].u_free.free_count;
    for (genvar r = 0; r < BANK_CELLS; r++) begin : g_ram
      assign ram_row[b][r] = u_buf.g_free[b].u_free.u_returned.g_flops.mem[r];
    end
    for (genvar e = 0; e < PREFETCH_DEPTH; e++) begin : g_prefetch
      assign prefetch_entry[b][e] = u_buf.g_free[b].u_free.u_prefetch.entry[e];
    end
  end

  // Allocation
  logic answer_valid;
  logic [CELL_IDX_W-1:0] answer_cell;
  logic link_write_valid;
  logic [CELL_IDX_W-1:0] link_write_cell;
  logic [CELL_IDX_W-1:0] link_write_next;

  assign answer_valid = cell_taken;
  assign answer_cell = buf_ing_cell_rsp.cell_index[CELL_IDX_W-1:0];
  assign link_write_valid = u_buf.alloc_link_write_valid;
  assign link_write_cell = u_buf.alloc_link_write_cell;
  assign link_write_next = u_buf.alloc_link_write_next;

  // Reclaim
  logic [NUM_SOURCES-1:0][2:0] source_count;
  logic [NUM_SOURCES-1:0][1:0] source_read_ptr;
  logic [NUM_SOURCES-1:0][1:0] source_write_ptr;
  reclaim_req_t [NUM_SOURCES-1:0][SOURCE_DEPTH-1:0] source_entry;
  logic [CELL_IDX_W:0] chain_count;
  logic chain_head_valid;
  logic chain_head_read;
  chain_t chain_head;
  logic [CELL_IDX_W-1:0] chain_tail;
  logic walk_active;
  logic walk_link_wait;
  logic [CELL_IDX_W-1:0] walk_cell;
  logic [CELL_COUNT_W-1:0] walk_remaining;
  logic [CELL_IDX_W-1:0] buf_link_read;

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_source_state
    assign source_count[s] = u_buf.u_reclaim.g_source[s].u_queue.count;
    assign source_read_ptr[s] = u_buf.u_reclaim.g_source[s].u_queue.read_ptr;
    assign source_write_ptr[s] = u_buf.u_reclaim.g_source[s].u_queue.write_ptr;
    for (genvar e = 0; e < SOURCE_DEPTH; e++) begin : g_entry
      assign source_entry[s][e] = u_buf.u_reclaim.g_source[s].u_queue.entry[e];
    end
  end

  assign chain_count = u_buf.u_reclaim.list_count;
  assign chain_head_valid = u_buf.u_reclaim.head_valid;
  assign chain_head_read = u_buf.u_reclaim.head_read_s1;
  assign chain_head = u_buf.u_reclaim.head;
  assign chain_tail = u_buf.u_reclaim.tail_cell;
  assign walk_active = u_buf.u_reclaim.walk_active;
  assign walk_link_wait = u_buf.u_reclaim.walk_link_wait;
  assign walk_cell = u_buf.u_reclaim.walk_cell;
  assign walk_remaining = u_buf.u_reclaim.walk_remaining;
  assign buf_link_read = u_buf.link_next;

  // The source arbiter grants the second source when both wait only after it granted the first.
  logic source_second_turn;
  logic walk_held;

  assign source_second_turn = (u_buf.u_reclaim.u_arb.above_mask == 2'b10);
  assign walk_held = u_buf.reclaim_free_return_valid && !u_buf.free_reclaim_return_ready;

  // Reader
  logic [1:0] command_count;
  logic command_read_ptr;
  logic command_write_ptr;
  command_t [COMMAND_DEPTH-1:0] command_entry;
  logic frame_active;
  logic [CELL_IDX_W-1:0] frame_cell;
  logic [ROW_IN_CELL_W-1:0] frame_row;
  logic [FRAME_ROW_W-1:0] frame_rows_left;
  logic frame_next_valid;
  logic [CELL_IDX_W-1:0] frame_next_cell;
  logic frame_link_wait;

  assign command_count = u_buf.u_reader.u_cmd.count;
  assign command_read_ptr = u_buf.u_reader.u_cmd.read_ptr;
  assign command_write_ptr = u_buf.u_reader.u_cmd.write_ptr;
  for (genvar e = 0; e < COMMAND_DEPTH; e++) begin : g_command
    assign command_entry[e] = u_buf.u_reader.u_cmd.entry[e];
  end
  assign frame_active = u_buf.u_reader.frame_active;
  assign frame_cell = u_buf.u_reader.cur_cell;
  assign frame_row = u_buf.u_reader.cur_row;
  assign frame_rows_left = u_buf.u_reader.rows_left;
  assign frame_next_valid = u_buf.u_reader.next_valid;
  assign frame_next_cell = u_buf.u_reader.next_cell;
  assign frame_link_wait = u_buf.u_reader.link_wait;

  // A cell whose last row has been read waits one cycle in the reader's return register.
  logic return_valid;
  logic [CELL_IDX_W-1:0] return_cell;

  assign return_valid = u_buf.reader_free_return_valid;
  assign return_cell = u_buf.reader_free_return_cell;

  // Output queue and bank turns that pace the reader
  logic [2:0] out_load;  // rows queued or in flight
  logic [1:0] reader_turn;
  logic reader_want;
  logic reader_bank;

  assign out_load = 3'(u_buf.u_reader.reader_out_count) + 3'(u_buf.u_reader.in_flight_s1);
  assign reader_turn = u_buf.reader_turn;
  assign reader_want = u_buf.reader_bank_want;
  assign reader_bank = u_buf.reader_bank_read_bank;

  // Frame lists
  logic [NUM_QUEUES-1:0][CELL_IDX_W-1:0] list_head;
  logic [NUM_QUEUES-1:0][CELL_IDX_W-1:0] list_tail;
  logic [NUM_QUEUES-1:0] list_nonempty;
  logic pop_valid;
  logic [QUEUE_W-1:0] pop_queue;
  logic [CELL_IDX_W-1:0] pop_cell;
  logic pop_last;
  logic [CELL_IDX_W-1:0] pop_next;
  logic [CELL_COUNT_W-1:0] pop_count;
  logic [LEN_W-1:0] pop_length;
  logic held_write;
  logic held_link;
  logic [CELL_IDX_W-1:0] held_cell;
  logic [CELL_IDX_W-1:0] held_link_cell;
  logic [CELL_COUNT_W-1:0] held_count;
  logic [LEN_W-1:0] held_length;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue_state
    assign list_head[q] = CELL_IDX_W'(u_list.head_cell_q[q]);
    assign list_tail[q] = CELL_IDX_W'(u_list.tail_cell_q[q]);
  end
  assign list_nonempty = u_list.nonempty_q;
  assign pop_valid = u_list.pop_valid_p1;
  assign pop_queue = u_list.pop_queue_p1;
  assign pop_cell = CELL_IDX_W'(u_list.pop_cell_p1);
  assign pop_last = u_list.pop_last_p1;
  assign pop_next = CELL_IDX_W'(u_list.link_rdata);
  assign pop_count = u_list.desc_rdata.cell_count;
  assign pop_length = u_list.desc_rdata.length;
  assign held_write = u_list.write_hold_q;
  assign held_link = u_list.write_link_hold_q;
  assign held_cell = CELL_IDX_W'(u_list.write_cell_hold_q);
  assign held_link_cell = CELL_IDX_W'(u_list.write_link_cell_hold_q);
  assign held_count = u_list.write_desc_hold_q.cell_count;
  assign held_length = u_list.write_desc_hold_q.length;

  // PLACES OF EVERY CELL
  function automatic logic [SIZE_W-1:0] cells_of_length(input logic [LEN_W-1:0] length);
    return SIZE_W'(((LEN_W + 1)'(length) + (LEN_W + 1)'(CELL_BYTES - 1)) >> CELL_SHIFT);
  endfunction

  function automatic logic [SIZE_W-1:0] cells_of_rows(input logic [FRAME_ROW_W-1:0] rows);
    return SIZE_W'(((FRAME_ROW_W + 1)'(rows) + (FRAME_ROW_W + 1)'(ROWS_PER_CELL - 1)) >>
                         ROW_IN_CELL_W);
  endfunction

  // Hits of one cell in a chain whose second cell is given
  function automatic logic [PLACE_W-1:0] chain_hits(
      input logic [CELL_IDX_W-1:0] first, input logic [CELL_IDX_W-1:0] second,
      input logic [SIZE_W-1:0] count, input logic [CELL_IDX_W-1:0] target);
    logic [CELL_IDX_W-1:0] at;
    chain_hits = '0;
    at = first;
    for (int k = 0; k < MAX_FRAME_CELLS; k++) begin
      if ((SIZE_W'(k) < count) && (at == target)) begin
        chain_hits = chain_hits + 1'b1;
      end
      at = (k == 0) ? second : buf_link[at];
    end
  endfunction

  function automatic logic [PLACE_W-1:0] frame_hits(input logic [CELL_IDX_W-1:0] first,
                                                    input logic [SIZE_W-1:0] count,
                                                    input logic [CELL_IDX_W-1:0] target);
    return chain_hits(first, buf_link[first], count, target);
  endfunction

  function automatic logic [CELL_IDX_W-1:0] list_next(input logic [CELL_IDX_W-1:0] frame);
    return (held_write && held_link && (held_link_cell == frame)) ? held_cell : list_link[frame];
  endfunction

  function automatic logic [CELL_COUNT_W-1:0] list_count(input logic [CELL_IDX_W-1:0] frame);
    return (held_write && (held_cell == frame)) ? held_count : list_desc_count[frame];
  endfunction

  function automatic logic [LEN_W-1:0] list_length(input logic [CELL_IDX_W-1:0] frame);
    return (held_write && (held_cell == frame)) ? held_length : list_desc_length[frame];
  endfunction

  // Frames of each queue, head first. In the cycle after a pop the head register still names the
  // popped frame, and the new head is the link just read.
  logic [NUM_QUEUES-1:0][NUM_CELLS-1:0][CELL_IDX_W-1:0] queue_frame;
  logic [NUM_QUEUES-1:0][CELL_IDX_W-1:0] queue_head;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queue_head[q] = (pop_valid && (pop_queue == QUEUE_W'(q)) && !pop_last) ? pop_next :
          list_head[q];
      queue_frame[q][0] = queue_head[q];
      for (int j = 1; j < NUM_CELLS; j++) begin
        queue_frame[q][j] = list_next(queue_frame[q][j-1]);
      end
    end
  end

  // Chains waiting for the walker, head first
  chain_t [NUM_CELLS-1:0] waiting_chain;

  always_comb begin
    waiting_chain[0] = chain_head;
    for (int j = 1; j < NUM_CELLS; j++) begin
      waiting_chain[j] = chain_row[waiting_chain[j-1].first_cell];
    end
  end

  // Cells left to the reader's current frame, the current one included
  logic [FRAME_ROW_W-1:0] frame_rows_beyond;
  logic [SIZE_W-1:0] frame_cells;
  logic [CELL_IDX_W-1:0] frame_second;

  assign frame_rows_beyond = (frame_rows_left > FRAME_ROW_W'(ROWS_PER_CELL - 32'(frame_row))) ?
      frame_rows_left - FRAME_ROW_W'(ROWS_PER_CELL - 32'(frame_row)) : '0;
  assign frame_cells = SIZE_W'(1) + cells_of_rows(frame_rows_beyond);
  assign frame_second = frame_next_valid ? frame_next_cell :
      (frame_link_wait ? buf_link_read : buf_link[frame_cell]);

  logic [NUM_CELLS-1:0][PLACE_W-1:0] held_free;
  logic [NUM_CELLS-1:0][PLACE_W-1:0] held_answer;
  logic [NUM_CELLS-1:0][PLACE_W-1:0] held_building;
  logic [NUM_CELLS-1:0][PLACE_W-1:0] held_decision;
  logic [NUM_CELLS-1:0][PLACE_W-1:0] held_push;
  logic [NUM_CELLS-1:0][PLACE_W-1:0] held_lists;
  logic [NUM_CELLS-1:0][PLACE_W-1:0] held_read;
  logic [NUM_CELLS-1:0][PLACE_W-1:0] held_reclaim;
  logic [NUM_CELLS-1:0][PLACE_W-1:0] held_reader;
  logic [NUM_CELLS-1:0][PLACE_W-1:0] held_total;

  always_comb begin
    for (int c = 0; c < NUM_CELLS; c++) begin
      logic [CELL_IDX_W-1:0] target;
      logic [BANK_CELL_W-1:0] bank_cell;
      int bank;
      target = CELL_IDX_W'(c);
      bank = c % 2;
      bank_cell = BANK_CELL_W'(c / 2);

      // Free list of its bank
      held_free[c] = PLACE_W'(FREE_W'(bank_cell) >= never_used[bank]);
      for (int k = 0; k < BANK_CELLS; k++) begin
        if ((FREE_W'(k) < ram_count[bank]) &&
            (ram_row[bank][BANK_CELL_W'(ram_read_ptr[bank] + BANK_CELL_W'(k))] == bank_cell)) begin
          held_free[c] = held_free[c] + 1'b1;
        end
      end
      if (fill_valid[bank] && (fill_cell[bank] == bank_cell)) begin
        held_free[c] = held_free[c] + 1'b1;
      end
      for (int k = 0; k < PREFETCH_DEPTH; k++) begin
        if ((3'(k) < prefetch_count[bank]) &&
            (prefetch_entry[bank][2'(prefetch_read_ptr[bank] + 2'(k))] == bank_cell)) begin
          held_free[c] = held_free[c] + 1'b1;
        end
      end

      held_answer[c] = PLACE_W'(answer_valid && (answer_cell == target));

      held_building[c] = build_active_q ?
          frame_hits(build_first_q, CELL_COUNT_W'(build_count_q), target) : '0;

      held_decision[c] = decision_valid_q ?
          frame_hits(decision_frame_q.first, CELL_COUNT_W'(decision_frame_q.count), target) : '0;

      held_push[c] = adm_list_push_valid ?
          frame_hits(CELL_IDX_W'(adm_list_push.first_cell), adm_list_push.cell_count, target) : '0;

      held_lists[c] = '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        for (int j = 0; j < NUM_CELLS; j++) begin
          if (FRAMES_W'(j) < queue_frames_q[q]) begin
            held_lists[c] = held_lists[c] +
                frame_hits(queue_frame[q][j], list_count(queue_frame[q][j]), target);
          end
        end
      end

      // The read command carries the popped frame from the cycle its descriptor returns
      held_read[c] = sch_buf_read_valid ? frame_hits(
          CELL_IDX_W'(sch_buf_read.first_cell), cells_of_length(sch_buf_read.length), target) : '0;

      // Reclaim path
      held_reclaim[c] = '0;
      if (ing_buf_reclaim_valid) begin
        held_reclaim[c] = held_reclaim[c] +
            frame_hits(CELL_IDX_W'(ing_buf_reclaim.first_cell), ing_buf_reclaim.cell_count, target);
      end
      if (qm_buf_reclaim_valid) begin
        held_reclaim[c] = held_reclaim[c] +
            frame_hits(CELL_IDX_W'(qm_buf_reclaim.first_cell), qm_buf_reclaim.cell_count, target);
      end
      for (int s = 0; s < NUM_SOURCES; s++) begin
        for (int k = 0; k < SOURCE_DEPTH; k++) begin
          if (3'(k) < source_count[s]) begin
            held_reclaim[c] = held_reclaim[c] + frame_hits(
              CELL_IDX_W'(source_entry[s][2'(source_read_ptr[s]+2'(k))].first_cell),
              source_entry[s][2'(source_read_ptr[s]+2'(k))].cell_count,
              target
            );
          end
        end
      end
      for (int j = 0; j < NUM_CELLS; j++) begin
        if ((CELL_IDX_W + 1)'(j) < chain_count) begin
          held_reclaim[c] = held_reclaim[c] +
              frame_hits(waiting_chain[j].first_cell, waiting_chain[j].cell_count, target);
        end
      end
      if (walk_active) begin
        held_reclaim[c] = held_reclaim[c] +
            frame_hits(walk_link_wait ? buf_link_read : walk_cell, walk_remaining, target);
      end

      // Reader
      held_reader[c] = '0;
      for (int k = 0; k < COMMAND_DEPTH; k++) begin
        if (2'(k) < command_count) begin
          held_reader[c] = held_reader[c] + frame_hits(
            command_entry[1'(command_read_ptr+1'(k))].first_cell,
            cells_of_rows(
              command_entry[1'(command_read_ptr+1'(k))].rows
            ),
            target
          );
        end
      end
      if (frame_active) begin
        held_reader[c] = held_reader[c] + chain_hits(frame_cell, frame_second, frame_cells, target);
      end
      if (return_valid && (return_cell == target)) begin
        held_reader[c] = held_reader[c] + 1'b1;
      end

      held_total[c] = held_free[c] + held_answer[c] + held_building[c] + held_decision[c] +
          held_push[c] + held_lists[c] + held_read[c] + held_reclaim[c] +
          held_reader[c];
    end
  end

  // Cell at position k of a chain
  function automatic logic [CELL_IDX_W-1:0] chain_cell(input logic [CELL_IDX_W-1:0] first,
                                                       input logic [CELL_COUNT_W-1:0] k);
    logic [CELL_IDX_W-1:0] at;
    at = first;
    for (int i = 1; i < MAX_FRAME_CELLS; i++) begin
      if (CELL_COUNT_W'(i) <= k) begin
        at = buf_link[at];
      end
    end
    return at;
  endfunction

  function automatic logic frame_size_ok(input logic [SIZE_W-1:0] count);
    return (count != '0) && (count <= SIZE_W'(MAX_FRAME_CELLS));
  endfunction

  // INVARIANTS
  logic [NUM_CELLS-1:0] cell_once;
  logic [1:0] free_tally;
  logic [1:0] free_pointers;
  logic [NUM_SOURCES-1:0] source_pointers;
  logic [NUM_SOURCES-1:0] source_sizes;
  logic command_pointers;
  logic command_sizes;
  logic build_chain;
  logic request_state;
  logic answer_state;
  logic decision_size;
  logic push_size;
  logic pop_size;
  logic read_size;
  logic reclaim_sizes;
  logic [NUM_QUEUES-1:0] queue_state;
  logic [NUM_QUEUES-1:0] queue_sizes;
  logic ingress_order;
  logic decision_order;
  logic scheduler_order;
  logic chain_list_state;
  logic chain_list_sizes;
  logic walker_state;
  logic reader_state;
  logic pick_state_valid;
  logic pick_free_place;
  logic pick_released_place;
  logic pick_building;
  logic pick_decision;
  logic pick_push;
  logic pick_listed;
  logic pick_position;
  logic pick_pop;
  logic pick_read;
  logic pick_first_building;
  logic pick_first_queued;

  always_comb begin
    for (int c = 0; c < NUM_CELLS; c++) begin
      cell_once[c] = (held_total[c] == PLACE_W'(1));
    end
    for (int b = 0; b < 2; b++) begin
      free_tally[b] = (never_used[b] <= FREE_W'(BANK_CELLS)) && (ram_count[b] <= FREE_W'(BANK_CELLS)) &&
          (prefetch_count[b] <= 3'(PREFETCH_DEPTH)) && ((FREE_W + 2)'(free_count[b]) ==
          (FREE_W + 2)'(BANK_CELLS) - (FREE_W + 2)'(never_used[b]) + (FREE_W + 2)'(ram_count[b]) +
          (FREE_W + 2)'(fill_valid[b]) + (FREE_W + 2)'(prefetch_count[b]));
      free_pointers[b] = (ram_write_ptr[b] == BANK_CELL_W'(ram_read_ptr[b] + ram_count[b])) &&
          (prefetch_write_ptr[b] == 2'(prefetch_read_ptr[b] + prefetch_count[b]));
    end
    for (int s = 0; s < NUM_SOURCES; s++) begin
      source_pointers[s] = (source_count[s] <= 3'(SOURCE_DEPTH)) &&
          (source_write_ptr[s] == 2'(source_read_ptr[s] + source_count[s]));
      source_sizes[s] = 1'b1;
      for (int k = 0; k < SOURCE_DEPTH; k++) begin
        if (3'(k) < source_count[s]) begin
          source_sizes[s] = source_sizes[s] &&
              frame_size_ok(source_entry[s][2'(source_read_ptr[s]+2'(k))].cell_count);
        end
      end
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queue_state[q] = (list_nonempty[q] == (queue_frames_q[q] != '0)) &&
          (queue_frames_q[q] <= FRAMES_W'(NUM_CELLS)) && ((queue_frames_q[q] == '0) ||
          (queue_frame[q][queue_frames_q[q] - 1'b1] == list_tail[q]));
      queue_sizes[q] = 1'b1;
      for (int j = 0; j < NUM_CELLS; j++) begin
        if (FRAMES_W'(j) < queue_frames_q[q]) begin
          queue_sizes[q] = queue_sizes[q] && frame_size_ok(list_count(queue_frame[q][j])) &&
              (list_length(queue_frame[q][j]) != '0) &&
              (cells_of_length(list_length(queue_frame[q][j])) == list_count(queue_frame[q][j]));
        end
      end
    end
  end

  assign command_pointers = (command_count <= 2'(COMMAND_DEPTH)) &&
      (command_write_ptr == 1'(command_read_ptr + command_count));
  always_comb begin
    command_sizes = 1'b1;
    for (int k = 0; k < COMMAND_DEPTH; k++) begin
      if (2'(k) < command_count) begin
        command_sizes = command_sizes &&
            (command_entry[1'(command_read_ptr + 1'(k))].rows != '0) &&
            frame_size_ok(cells_of_rows(command_entry[1'(command_read_ptr+1'(k))].rows));
      end
    end
  end

  always_comb begin
    chain_list_sizes = 1'b1;
    for (int j = 0; j < NUM_CELLS; j++) begin
      if ((CELL_IDX_W + 1)'(j) < chain_count) begin
        chain_list_sizes = chain_list_sizes && frame_size_ok(waiting_chain[j].cell_count);
      end
    end
  end

  assign ingress_order = !ing_buf_reclaim_valid || (ing_reclaim_wait_q == 2'd3);
  assign decision_order = (!(adm_list_push_valid || qm_buf_reclaim_valid) ||
      (decision_wait_q == 2'd3)) && (!held_write || (decision_wait_q == 2'd2));
  assign scheduler_order = (!pop_valid || (!read_hold_q && (pop_wait_q == 2'd3))) &&
      (!held_write || (pop_wait_q == 2'd3));

  assign build_chain = (build_active_q == (build_count_q != '0)) &&
      (build_count_q <= COUNT_W'(MAX_FRAME_CELLS)) && (!build_active_q ||
      (chain_cell(
      build_first_q, CELL_COUNT_W'(build_count_q - 1'b1)
  ) == build_last_q));
  assign request_state = !ing_buf_cell_req_valid || ((ing_buf_cell_req.first == !build_active_q) &&
      (!build_active_q || (CELL_IDX_W'(ing_buf_cell_req.prev_cell) == build_last_q)) &&
      (build_count_q < COUNT_W'(MAX_FRAME_CELLS)));
  assign answer_state = (!buf_ing_cell_rsp_valid || ing_buf_cell_req_valid) &&
      (link_write_valid == (answer_valid && build_active_q)) && (!link_write_valid ||
      ((link_write_cell == build_last_q) && (link_write_next == answer_cell)));
  assign decision_size = !decision_valid_q || (frame_size_ok(
      CELL_COUNT_W'(decision_frame_q.count)
  ) && (decision_frame_q.length != '0) && (cells_of_length(
      decision_frame_q.length
  ) == CELL_COUNT_W'(decision_frame_q.count)));
  assign push_size = !adm_list_push_valid || (frame_size_ok(
      adm_list_push.cell_count
  ) && (adm_list_push.length != '0) && (cells_of_length(
      adm_list_push.length
  ) == adm_list_push.cell_count));
  assign pop_size = !pop_valid || (frame_size_ok(
      pop_count
  ) && (pop_length != '0) && (cells_of_length(
      pop_length
  ) == pop_count));
  assign read_size = !sch_buf_read_valid || ((sch_buf_read.length != '0) && frame_size_ok(
      cells_of_length(sch_buf_read.length)
  ));
  assign reclaim_sizes = (!ing_buf_reclaim_valid || frame_size_ok(
      ing_buf_reclaim.cell_count
  )) && (!qm_buf_reclaim_valid || frame_size_ok(
      qm_buf_reclaim.cell_count
  ));
  assign chain_list_state = (chain_count <= (CELL_IDX_W + 1)'(NUM_CELLS)) &&
      ((chain_count != '0) == (chain_head_valid || chain_head_read)) &&
      !(chain_head_valid && chain_head_read) && ((chain_count == '0) ||
      (waiting_chain[chain_count - 1'b1].first_cell == chain_tail));
  assign walker_state = (!walk_link_wait || walk_active) && (!walk_active || frame_size_ok(
      walk_remaining
  ));
  assign reader_state = (!frame_active || ((frame_rows_left != '0) && frame_size_ok(
      frame_cells
  ))) && (!(frame_next_valid || frame_link_wait) || (frame_active && (frame_rows_beyond != '0))) &&
      !(frame_next_valid && frame_link_wait);

  // Tracking state of the picked cell
  logic [CELL_IDX_W-1:0] pick_frame;

  assign pick_frame = queue_frame[pick_queue_q][pick_ahead_q[CELL_IDX_W-1:0]];
  assign pick_state_valid = pick_state_q != sym_state_e'(2'd3);
  assign pick_free_place = (pick_state_q == SYM_FREE) ==
      ((held_free[pick_cell] + held_answer[pick_cell]) != '0);
  assign pick_released_place = (pick_state_q == SYM_RELEASED) ==
      ((held_reclaim[pick_cell] + held_reader[pick_cell]) != '0);
  assign pick_building = build_holds_pick_q == (held_building[pick_cell] != '0);
  assign pick_decision = !decision_valid_q ||
      (decision_frame_q.holds_pick == (held_decision[pick_cell] != '0));
  assign pick_push = push_holds_pick_q == (held_push[pick_cell] != '0);
  assign pick_listed = pick_listed_q == (held_lists[pick_cell] != '0);
  assign pick_position = !pick_listed_q || ((pick_ahead_q < queue_frames_q[pick_queue_q]) &&
      (frame_hits(
      pick_frame, list_count(pick_frame), pick_cell
  ) != '0));
  assign pick_pop = !pop_holds_pick_q || pop_valid;
  assign pick_read = read_holds_pick == (held_read[pick_cell] != '0);
  assign pick_first_building = (!build_holds_pick_q || (pick_first_q == build_first_q)) &&
      (!(decision_valid_q && decision_frame_q.holds_pick) ||
      (pick_first_q == decision_frame_q.first)) && (!push_holds_pick_q ||
      (pick_first_q == CELL_IDX_W'(adm_list_push.first_cell)));
  assign pick_first_queued = (!pick_listed_q || (pick_first_q == pick_frame)) &&
      (!pop_holds_pick_q || (pick_first_q == pop_cell)) && (!read_holds_pick ||
      (pick_first_q == CELL_IDX_W'(sch_buf_read.first_cell)));

  // RETURN TIME OF THE PICKED CELL
  // While the picked cell is released, its age plus the cycles of work still ahead of it is bounded
  // per place, plus the walker holds counted since the release. The walker is held only by a reader
  // return to the same bank, so every such hold takes a cell out of the reader, which gains at most
  // two cells a pop. The reclaim path does not wait on the uplink and is bounded in every cycle.
  localparam int unsigned TIME_W = 8;
  localparam int unsigned SOURCE_LIMIT = 8;
  localparam int unsigned WALK_LIMIT = 15;
  localparam int unsigned HOLD_LIMIT = NUM_CELLS - 1;

  logic [TIME_W-1:0] walk_holds_q;  // walker holds since the release
  logic [TIME_W-1:0] pick_pops_q;  // pops since the release

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_holds_q <= '0;
      pick_pops_q  <= '0;
    end else if (pick_state_q != SYM_RELEASED) begin
      walk_holds_q <= '0;
      pick_pops_q  <= '0;
    end else begin
      if (walk_held) begin
        walk_holds_q <= walk_holds_q + 1'b1;
      end
      if (sch_qm_pop_valid) begin
        pick_pops_q <= pick_pops_q + 1'b1;
      end
    end
  end

  logic pick_reclaimed;
  logic pick_in_pulse;
  logic pick_in_source;
  logic [TIME_W-1:0] source_wait;
  logic pick_in_walk;
  logic [TIME_W-1:0] walk_time;
  logic [TIME_W-1:0] reader_load;

  assign pick_reclaimed = (pick_state_q == SYM_RELEASED) && (held_reclaim[pick_cell] != '0);
  assign pick_in_pulse = (ing_buf_reclaim_valid && (frame_hits(
      CELL_IDX_W'(ing_buf_reclaim.first_cell), ing_buf_reclaim.cell_count, pick_cell
  ) != '0)) || (qm_buf_reclaim_valid && (frame_hits(
      CELL_IDX_W'(qm_buf_reclaim.first_cell), qm_buf_reclaim.cell_count, pick_cell
  ) != '0));

  // Two cycles for each chain ahead in its source queue, and one more when the other source has
  // the next turn
  always_comb begin
    pick_in_source = 1'b0;
    source_wait = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      for (int k = 0; k < SOURCE_DEPTH; k++) begin
        if ((3'(k) < source_count[s]) && (frame_hits(
                CELL_IDX_W'(source_entry[s][2'(source_read_ptr[s]+2'(k))].first_cell),
                source_entry[s][2'(source_read_ptr[s]+2'(k))].cell_count,
                pick_cell
            ) != '0)) begin
          pick_in_source = 1'b1;
          source_wait = TIME_W'(2 * k) + TIME_W'((s == 0) ? source_second_turn : !source_second_turn);
        end
      end
    end
  end

  // Cycles until the walker returns the picked cell if it is never held. A step returns one cell,
  // the link of the next arrives a cycle later, and the next chain loads in the last step.
  always_comb begin
    logic [CELL_IDX_W-1:0] current;
    current = walk_link_wait ? buf_link_read : walk_cell;
    pick_in_walk = 1'b0;
    walk_time = '0;
    if (walk_active) begin
      if (frame_hits(current, walk_remaining, pick_cell) != '0) begin
        pick_in_walk = 1'b1;
        walk_time = TIME_W'(walk_link_wait) + ((current == pick_cell) ? TIME_W'(0) : TIME_W'(2));
      end else begin
        walk_time = TIME_W'(2) * TIME_W'(walk_remaining) - TIME_W'(2) + TIME_W'(walk_link_wait);
      end
    end
    for (int j = 0; j < NUM_CELLS; j++) begin
      if (((CELL_IDX_W + 1)'(j) < chain_count) && !pick_in_walk) begin
        if (frame_hits(
                waiting_chain[j].first_cell, waiting_chain[j].cell_count, pick_cell
            ) != '0) begin
          pick_in_walk = 1'b1;
          walk_time = walk_time +
              ((waiting_chain[j].first_cell == pick_cell) ? TIME_W'(1) : TIME_W'(3));
        end else begin
          walk_time = walk_time + TIME_W'(2) * TIME_W'(waiting_chain[j].cell_count) - TIME_W'(1);
        end
      end
    end
  end

  // Cells that the reader holds or will be handed without another pop
  always_comb begin
    reader_load = '0;
    for (int c = 0; c < NUM_CELLS; c++) begin
      reader_load = reader_load + TIME_W'(held_reader[c]) + TIME_W'(held_read[c]);
    end
  end

  // Rows the reader issues up to the picked cell's last needed row, and the frames ahead of it
  // whose second cell can still hold a row for its link
  localparam int unsigned READ_LIMIT = 58;

  logic pick_in_reader;
  logic pick_found;  // in the current frame or the command queue
  logic [TIME_W-1:0] reader_rows;
  logic [TIME_W-1:0] link_debt;
  logic [TIME_W-1:0] out_cost;
  logic turn_pending;
  logic [FRAME_ROW_W-1:0] rows_in_cell;

  assign rows_in_cell = (frame_rows_beyond != '0) ?
      FRAME_ROW_W'(ROWS_PER_CELL - 32'(frame_row)) : frame_rows_left;

  // A cell that the reader holds past its last read row owes no rows, so a place added to the
  // reader's places behind the row reads needs no other change here.
  assign pick_in_reader = held_reader[pick_cell] != '0;

  always_comb begin
    command_t entry;
    pick_found = 1'b0;
    reader_rows = '0;
    link_debt = '0;
    if (frame_active) begin
      if (chain_hits(frame_cell, frame_second, frame_cells, pick_cell) != '0) begin
        pick_found  = 1'b1;
        reader_rows = (frame_cell == pick_cell) ? TIME_W'(rows_in_cell) : TIME_W'(frame_rows_left);
      end else begin
        reader_rows = TIME_W'(frame_rows_left);
      end
      link_debt = TIME_W'((frame_rows_beyond != '0) && !frame_next_valid);
    end
    for (int k = 0; k < COMMAND_DEPTH; k++) begin
      entry = command_entry[1'(command_read_ptr+1'(k))];
      if ((2'(k) < command_count) && !pick_found) begin
        link_debt = link_debt + TIME_W'(entry.rows > FRAME_ROW_W'(ROWS_PER_CELL));
        if (frame_hits(entry.first_cell, cells_of_rows(entry.rows), pick_cell) != '0) begin
          pick_found  = 1'b1;
          reader_rows = reader_rows + (((entry.first_cell == pick_cell) &&
              (entry.rows > FRAME_ROW_W'(ROWS_PER_CELL))) ? TIME_W'(ROWS_PER_CELL) :
              TIME_W'(entry.rows));
        end else begin
          reader_rows = reader_rows + TIME_W'(entry.rows);
        end
      end
    end
    if (!pick_found) begin
      reader_rows = '0;
      link_debt = '0;
    end
  end

  // Open cycles still owed to the output queue and the bank. A row costs three open cycles at
  // most: its read, one bank hold before it and one cycle of a full queue. Every open cycle moves
  // a row on, because the scheduler then takes one if any is offered, and a full queue can only
  // have filled in held-back cycles, in which rows were read at no cost.
  always_comb begin
    case (out_load)
      3'd0: out_cost = TIME_W'(0);
      3'd1: out_cost = TIME_W'(1);
      3'd2: out_cost = TIME_W'(3);
      default: out_cost = TIME_W'(5);
    endcase
  end

  assign turn_pending = !reader_turn[reader_bank];

  logic pick_pulse_age;
  logic pick_source_age;
  logic pick_walk_age;
  logic walk_hold_budget;
  logic pop_pace;
  logic out_state;
  logic link_fetch;
  logic turn_state;
  logic open_age_order;
  logic pick_read_age;

  assign pick_pulse_age = !pick_in_pulse || (pick_age_q == '0);
  assign pick_source_age = !pick_in_source ||
      ((TIME_W'(pick_age_q) + source_wait) <= TIME_W'(SOURCE_LIMIT));
  assign pick_walk_age = !pick_in_walk ||
      ((TIME_W'(pick_age_q) + walk_time) <= (TIME_W'(WALK_LIMIT) + walk_holds_q));
  assign walk_hold_budget = !pick_reclaimed || (((TIME_W + 1)'(walk_holds_q) +
      (TIME_W + 1)'(reader_load)) <= ((TIME_W + 1)'(HOLD_LIMIT) + ((TIME_W + 1)'(pick_pops_q) << 1)));
  assign pop_pace = !pick_reclaimed || (((TIME_W + 2)'(pick_pops_q) << 2) <=
      ((TIME_W + 2)'(pick_age_q) + (TIME_W + 2)'(pop_wait_q)));
  assign out_state = out_load <= 3'd3;
  assign link_fetch = !(frame_active && (frame_rows_beyond != '0) && !frame_next_valid &&
      !frame_link_wait) || (frame_row <= ROW_IN_CELL_W'(1)) ||
      ((frame_row == ROW_IN_CELL_W'(2)) && walk_link_wait);
  assign turn_state = (!reader_turn[0] || (reader_want && !reader_bank)) &&
      (!reader_turn[1] || (reader_want && reader_bank));
  assign open_age_order = (pick_open_age_q <= pick_age_q) &&
      (pick_age_q <= AGE_W'(RETURN_BOUND));
  assign pick_read_age = !(pick_in_reader && (pick_state_q == SYM_RELEASED)) ||
      (((TIME_W + 2)'(pick_open_age_q) + (TIME_W + 2)'(reader_rows) * (TIME_W + 2)'(3) +
      (TIME_W + 2)'(out_cost) + (TIME_W + 2)'(turn_pending) + ((TIME_W + 2)'(link_debt) << 1)) <=
      (TIME_W + 2)'(READ_LIMIT));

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
      assert (!list_lost);
      assert (!list_wrong_frame);
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (!return_late);
    end
  end

  // INDUCTION INVARIANTS
  // Asserted only in the unbounded proof, which holds them in every reachable state. The bounded
  // check ran more than three times as long with them.
`ifdef INDUCTION
  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < NUM_CELLS; c++) begin
        assert (cell_once[c]);
      end
      for (int b = 0; b < 2; b++) begin
        assert (free_tally[b]);
        assert (free_pointers[b]);
      end
      for (int s = 0; s < NUM_SOURCES; s++) begin
        assert (source_pointers[s]);
        assert (source_sizes[s]);
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        assert (queue_state[q]);
        assert (queue_sizes[q]);
      end
      assert (command_pointers);
      assert (command_sizes);
      assert (build_chain);
      assert (request_state);
      assert (answer_state);
      assert (decision_size);
      assert (push_size);
      assert (pop_size);
      assert (read_size);
      assert (reclaim_sizes);
      assert (ingress_order);
      assert (decision_order);
      assert (scheduler_order);
      assert (chain_list_state);
      assert (chain_list_sizes);
      assert (walker_state);
      assert (reader_state);
      assert (pick_state_valid);
      assert (pick_free_place);
      assert (pick_released_place);
      assert (pick_building);
      assert (pick_decision);
      assert (pick_push);
      assert (pick_listed);
      assert (pick_position);
      assert (pick_pop);
      assert (pick_read);
      assert (pick_first_building);
      assert (pick_first_queued);
      assert (pick_pulse_age);
      assert (pick_source_age);
      assert (pick_walk_age);
      assert (walk_hold_budget);
      assert (pop_pace);
      assert (out_state);
      assert (link_fetch);
      assert (turn_state);
      assert (open_age_order);
      assert (pick_read_age);
    end
  end
`endif

  // REACHABILITY
  always_comb begin
    cover (rst_n && pick_return && (pick_state_q == SYM_RELEASED) && u_buf.reader_free_return_valid);
    cover (rst_n && pick_return && (pick_state_q == SYM_RELEASED) && !u_buf.reader_free_return_valid);
    cover (rst_n && handout_pick && (pick_state_q == SYM_FREE) && (buf_csr_free_cells == '0));
    cover (rst_n && pop_of_pick_queue && (pick_ahead_q != '0));
    cover (rst_n && handout_pick && pick_returned_once_q);
    cover (rst_n && pick_return && (pick_state_q == SYM_RELEASED) &&
           ((pick_age_q - pick_open_age_q) > AGE_W'(2)));
  end
`endif

endmodule
