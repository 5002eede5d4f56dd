// Proof harness for cell conservation in the buffer at one port and a few cells.
module ask_cells_proof
  import ask_pkg::*;
#(
    parameter int unsigned NUM_CELLS = 8,
    parameter int unsigned MAX_FRAME_CELLS = 3,
    parameter int unsigned RETURN_BOUND = 96,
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
    input  logic                  env_drop,
    input  logic                  env_send,
    input  logic [           6:0] env_tail_bytes,
    input  logic                  env_row_ready,
    input  logic [CELL_IDX_W-1:0] pick_cell,
    output logic                  proof_handout,
    output logic                  proof_return,
    output logic                  proof_release
);

  localparam int unsigned COUNT_W = $clog2(MAX_FRAME_CELLS + 1);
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
  logic [1:0] qm_reclaim_wait_q;
  logic cell_taken;
  logic handout_pick;
  logic row_start;
  logic build_idle;
  logic close_bad;
  logic close_good;
  logic queue_full;

  assign cell_taken = buf_ing_cell_rsp_valid && !buf_ing_cell_rsp.none;
  assign handout_pick = cell_taken && (buf_ing_cell_rsp.cell_index == CELL_W'(pick_cell));
  assign row_start = env_row && !ing_buf_row_valid && build_active_q && (row_gap_q == '0);
  assign build_idle = build_active_q && !ing_buf_cell_req_valid && !ing_buf_row_valid;
  assign close_bad = build_idle && env_close_bad && (ing_reclaim_wait_q == '0) &&
      !u_buf.reclaim_queue_full[0];
  assign close_good = build_idle && !env_close_bad && env_close_good && !queue_full;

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

  // QUEUE MANAGER AND SCHEDULER STAND-IN
  // Good frames wait in a two-entry queue, then are dropped through a reclaim or read out.
  frame_t [1:0] queue_q;
  logic [1:0] queue_valid_q;
  logic head_drop;
  logic head_send;
  logic queue_pop;
  logic [1:0] row_stall_q;

  assign queue_full = queue_valid_q[1];
  assign head_drop = queue_valid_q[0] && !sch_buf_read_valid && env_drop &&
      (qm_reclaim_wait_q == '0) && !u_buf.reclaim_queue_full[1];
  assign head_send = queue_valid_q[0] && !sch_buf_read_valid && !env_drop && env_send;
  assign queue_pop = head_drop || (sch_buf_read_valid && buf_sch_read_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid_q <= '0;
      queue_q <= '0;
    end else begin
      if (queue_pop) begin
        queue_q[0] <= queue_q[1];
        queue_valid_q <= {1'b0, queue_valid_q[1]};
      end
      if (close_good) begin
        if (queue_valid_q[1] || (queue_valid_q[0] && !queue_pop)) begin
          queue_q[1] <= '{
              first: build_first_q,
              count: build_count_q,
              holds_pick: build_holds_pick_q
          };
          queue_valid_q[1] <= 1'b1;
        end else begin
          queue_q[0] <= '{
              first: build_first_q,
              count: build_count_q,
              holds_pick: build_holds_pick_q
          };
          queue_valid_q[0] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qm_buf_reclaim_valid <= 1'b0;
      qm_buf_reclaim <= '0;
    end else begin
      qm_buf_reclaim_valid <= head_drop;
      qm_buf_reclaim <= '{
          first_cell: CELL_W'(queue_q[0].first),
          cell_count: CELL_COUNT_W'(queue_q[0].count)
      };
    end
  end

  // Reclaim pulses keep four cycles apart per source
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_reclaim_wait_q <= '0;
      qm_reclaim_wait_q  <= '0;
    end else begin
      if (close_bad) begin
        ing_reclaim_wait_q <= 2'd3;
      end else if (ing_reclaim_wait_q != '0) begin
        ing_reclaim_wait_q <= ing_reclaim_wait_q - 1'b1;
      end
      if (head_drop) begin
        qm_reclaim_wait_q <= 2'd3;
      end else if (qm_reclaim_wait_q != '0) begin
        qm_reclaim_wait_q <= qm_reclaim_wait_q - 1'b1;
      end
    end
  end

  // The length ends anywhere in the last cell, so the reader needs exactly the frame's cells.
  logic [LEN_W-1:0] send_length;

  assign send_length = ((LEN_W'(queue_q[0].count) - LEN_W'(1)) << CELL_SHIFT) +
      LEN_W'(env_tail_bytes) + LEN_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_buf_read_valid <= 1'b0;
      sch_buf_read <= '0;
    end else if (sch_buf_read_valid) begin
      if (buf_sch_read_ready) begin
        sch_buf_read_valid <= 1'b0;
      end
    end else if (head_send) begin
      sch_buf_read_valid <= 1'b1;
      sch_buf_read <= '{first_cell: CELL_W'(queue_q[0].first), length: send_length};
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

  // SYMBOLIC CELL
  // The picked cell is in use from its handout until the stand-ins give up its frame, then it must
  // reach a free list within the bound, and only then. A one-row frame that finds the reader idle
  // is read and returned in the cycle its command is taken, so a return may share that cycle.
  sym_state_e pick_state_q;
  logic [AGE_W-1:0] pick_age_q;
  logic pick_release;
  logic pick_return;
  logic [CELL_IDX_W-2:0] pick_bank_cell;

  assign pick_bank_cell = pick_cell[CELL_IDX_W-1:1];
  assign pick_return = u_buf.ret_free_push_valid[pick_cell[0]] &&
      (u_buf.ret_free_push_cell[pick_cell[0]] == pick_bank_cell);
  assign pick_release = (close_bad && build_holds_pick_q) ||
      (head_drop && queue_q[0].holds_pick) ||
      (sch_buf_read_valid && buf_sch_read_ready && queue_q[0].holds_pick);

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

  logic handout_twice;
  logic return_early;
  logic return_late;

  assign handout_twice = handout_pick && (pick_state_q != SYM_FREE);
  assign return_early  = pick_return && (pick_state_q != SYM_RELEASED) && !pick_release;
  assign return_late   = (pick_state_q == SYM_RELEASED) && (pick_age_q == AGE_W'(RETURN_BOUND));

  assign proof_handout = handout_pick;
  assign proof_return  = pick_return;
  assign proof_release = pick_release;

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
    end
  end

  // REACHABILITY
  always_comb begin
    cover (rst_n && pick_return && (pick_state_q == SYM_RELEASED) && u_buf.reader_free_return_valid);
    cover (rst_n && pick_return && (pick_state_q == SYM_RELEASED) && !u_buf.reader_free_return_valid);
    cover (rst_n && handout_pick && (pick_state_q == SYM_FREE) && (buf_csr_free_cells == '0));
  end
`endif

endmodule
