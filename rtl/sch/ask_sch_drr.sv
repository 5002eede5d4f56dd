// Strict-priority levels over deficit round robin, one selection at a time.
module ask_sch_drr
  import ask_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   qm_sch_admit_valid,
    input  logic     [QUEUE_W-1:0] qm_sch_admit_queue,
    input  logic                   tx_drr_start,
    output logic                   sch_qm_pop_valid,
    output logic     [QUEUE_W-1:0] sch_qm_pop_queue,
    input  logic     [  LEN_W-1:0] qm_sch_pop_length,
    input  cfg_req_t               csr_sch_cfg_req,
    output cfg_rsp_t               sch_csr_cfg_rsp
);

  localparam int unsigned COUNT_W = CELL_W + 1;
  localparam int unsigned DEFICIT_W = LEN_W + 2;
  localparam int unsigned WALK_W = QUEUE_W + 1;

  typedef struct packed {
    logic signed [DEFICIT_W-1:0] deficit;
    logic [LEN_W-1:0] quantum;  // quantum at the last join
  } drr_state_t;

  typedef struct packed {
    logic [QUEUE_W-1:0] queue_id;
    logic [LEVEL_W-1:0] level;
    logic [LEN_W-1:0]   quantum;
  } join_t;

  typedef enum logic [1:0] {
    CFG_IDLE,
    CFG_READ,
    CFG_ACK
  } cfg_state_e;

  // QUEUE AND LEVEL STATE
  logic           [            NUM_QUEUES-1:0][COUNT_W-1:0] frame_count_q;
  logic           [            NUM_QUEUES-1:0][QUEUE_W-1:0] next_queue_q;
  logic           [            NUM_LEVELS-1:0][QUEUE_W-1:0] level_head_q;
  logic           [            NUM_LEVELS-1:0][QUEUE_W-1:0] level_tail_q;
  logic           [            NUM_LEVELS-1:0]              level_busy_q;

  // SCHEDULING ROWS
  logic                                                     walk_active_q;
  logic           [                WALK_W-1:0]              walk_index_q;
  logic                                                     walk_write;
  logic                                                     cfg_row_write;
  logic                                                     cfg_row_read;
  logic                                                     row_ram_en;
  logic                                                     row_ram_we;
  logic           [               QUEUE_W-1:0]              row_ram_addr;
  logic           [$bits(queue_sch_row_t)-1:0]              row_ram_wdata;
  queue_sch_row_t                                           row_ram_rdata;

  always_comb begin
    row_ram_en = 1'b0;
    row_ram_we = 1'b0;
    row_ram_addr = qm_sch_admit_queue;
    row_ram_wdata = csr_sch_cfg_req.data[$bits(queue_sch_row_t)-1:0];
    if (qm_sch_admit_valid) begin
      row_ram_en = 1'b1;
    end else if (walk_write) begin
      row_ram_en = 1'b1;
      row_ram_we = 1'b1;
      row_ram_addr = walk_index_q[QUEUE_W-1:0];
      row_ram_wdata = '0;
    end else if (cfg_row_write || cfg_row_read) begin
      row_ram_en   = 1'b1;
      row_ram_we   = cfg_row_write;
      row_ram_addr = csr_sch_cfg_req.index[QUEUE_W-1:0];
    end
  end

  ask_ram_1p #(
      .WIDTH($bits(queue_sch_row_t)),
      .DEPTH(NUM_QUEUES)
  ) u_row_ram (
      .clk  (clk),
      .en   (row_ram_en),
      .we   (row_ram_we),
      .addr (row_ram_addr),
      .wdata(row_ram_wdata),
      .rdata(row_ram_rdata)
  );

  // JOIN PIPELINE, A + 1 TO A + 3
  // The row is caught at A + 1, before a table read can replace it.
  logic                join_valid_j1;
  logic                join_valid_j2;
  logic                join_valid_j3;
  logic  [QUEUE_W-1:0] join_queue_j1;
  join_t               join_j3;
  join_t               join_held_q;
  logic                join_hold_q;
  logic                join_block;
  logic                join_apply;
  join_t               join_now;
  logic                join_new;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      join_valid_j1 <= 1'b0;
      join_valid_j2 <= 1'b0;
      join_valid_j3 <= 1'b0;
      join_hold_q   <= 1'b0;
    end else begin
      join_valid_j1 <= qm_sch_admit_valid;
      join_valid_j2 <= join_valid_j1;
      join_valid_j3 <= join_valid_j2;
      join_hold_q   <= (join_valid_j3 || join_hold_q) && join_block;
    end
  end

  always_ff @(posedge clk) begin
    if (qm_sch_admit_valid) begin
      join_queue_j1 <= qm_sch_admit_queue;
    end
    if (join_valid_j1) begin
      join_j3 <= '{
          queue_id: join_queue_j1,
          level: row_ram_rdata.level,
          quantum: row_ram_rdata.quantum
      };
    end
    if (join_valid_j3 && join_block) begin
      join_held_q <= join_j3;
    end
  end

  assign join_now   = join_valid_j3 ? join_j3 : join_held_q;
  assign join_apply = (join_valid_j3 || join_hold_q) && !join_block;
  assign join_new   = frame_count_q[join_now.queue_id] == '0;

  // SELECTION, CYCLE T
  // The list update waits for the state row and the frame length at T + 2.
  // Joins that would land in T to T + 2 are held so that they follow the
  // update, as they follow the selection.
  logic               sel_pending_q;
  logic               sel_valid_t1;
  logic               sel_valid_t2;
  logic               sel_allowed;
  logic               sel_fire;
  logic [LEVEL_W-1:0] sel_level;
  logic [QUEUE_W-1:0] sel_queue;
  logic [LEVEL_W-1:0] sel_level_t1;
  logic [QUEUE_W-1:0] sel_queue_t1;
  logic [LEVEL_W-1:0] sel_level_t2;
  logic [QUEUE_W-1:0] sel_queue_t2;

  always_comb begin
    sel_level = '0;
    for (int l = 0; l < NUM_LEVELS; l++) begin
      if (level_busy_q[l]) begin
        sel_level = LEVEL_W'(l);
      end
    end
  end

  assign sel_queue = level_head_q[sel_level];
  assign sel_allowed = !sel_pending_q && !sel_valid_t1 && !sel_valid_t2 && !join_hold_q;
  assign sel_fire = sel_allowed && (level_busy_q != '0);
  assign join_block = sel_fire || sel_valid_t1 || sel_valid_t2;

  assign sch_qm_pop_valid = sel_fire;
  assign sch_qm_pop_queue = sel_queue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_pending_q <= 1'b0;
      sel_valid_t1  <= 1'b0;
      sel_valid_t2  <= 1'b0;
    end else begin
      sel_valid_t1 <= sel_fire;
      sel_valid_t2 <= sel_valid_t1;
      if (sel_fire) begin
        sel_pending_q <= 1'b1;
      end else if (tx_drr_start) begin
        sel_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sel_fire) begin
      sel_level_t1 <= sel_level;
      sel_queue_t1 <= sel_queue;
    end
    if (sel_valid_t1) begin
      sel_level_t2 <= sel_level_t1;
      sel_queue_t2 <= sel_queue_t1;
    end
  end

  // DEFICIT STATE
  logic                        state_ram_en;
  logic                        state_ram_we;
  logic        [  QUEUE_W-1:0] state_ram_addr;
  drr_state_t                  state_ram_wdata;
  drr_state_t                  state_ram_rdata;

  // DEFICIT UPDATE, CYCLE T + 2
  // The length returns at T + 1 with the read command and is held a cycle for the state row.
  logic        [    LEN_W-1:0] pop_length_t2;
  logic signed [DEFICIT_W-1:0] deficit_spent;
  logic signed [DEFICIT_W-1:0] deficit_refilled;
  logic                        drr_leave;
  logic                        drr_move;
  logic                        drr_rotate;

  always_ff @(posedge clk) begin
    if (sel_valid_t1) begin
      pop_length_t2 <= qm_sch_pop_length;
    end
  end

  assign deficit_spent = state_ram_rdata.deficit - $signed({2'b0, pop_length_t2});
  assign deficit_refilled = deficit_spent + $signed({2'b0, state_ram_rdata.quantum});
  assign drr_leave = frame_count_q[sel_queue_t2] == COUNT_W'(1);
  assign drr_move = deficit_spent <= 0;
  assign drr_rotate = drr_move && (level_tail_q[sel_level_t2] != sel_queue_t2);

  always_comb begin
    state_ram_en = 1'b0;
    state_ram_we = 1'b0;
    state_ram_addr = sel_queue_t1;
    state_ram_wdata = '{deficit: deficit_spent, quantum: state_ram_rdata.quantum};
    if (sel_valid_t1) begin
      state_ram_en = 1'b1;
    end else if (sel_valid_t2) begin
      state_ram_en   = !drr_leave;
      state_ram_we   = 1'b1;
      state_ram_addr = sel_queue_t2;
      if (drr_move) begin
        state_ram_wdata.deficit = deficit_refilled;
      end
    end else if (join_apply && join_new) begin
      state_ram_en = 1'b1;
      state_ram_we = 1'b1;
      state_ram_addr = join_now.queue_id;
      state_ram_wdata = '{deficit: $signed({2'b0, join_now.quantum}), quantum: join_now.quantum};
    end
  end

  ask_ram_1p #(
      .WIDTH($bits(drr_state_t)),
      .DEPTH(NUM_QUEUES)
  ) u_state_ram (
      .clk  (clk),
      .en   (state_ram_en),
      .we   (state_ram_we),
      .addr (state_ram_addr),
      .wdata(state_ram_wdata),
      .rdata(state_ram_rdata)
  );

  // LIST UPDATES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_count_q <= '0;
      next_queue_q  <= '0;
      level_head_q  <= '0;
      level_tail_q  <= '0;
      level_busy_q  <= '0;
    end else if (sel_valid_t2) begin
      frame_count_q[sel_queue_t2] <= frame_count_q[sel_queue_t2] - 1'b1;
      if (drr_leave) begin
        level_head_q[sel_level_t2] <= next_queue_q[sel_queue_t2];
        if (level_tail_q[sel_level_t2] == sel_queue_t2) begin
          level_busy_q[sel_level_t2] <= 1'b0;
        end
      end else if (drr_rotate) begin
        level_head_q[sel_level_t2] <= next_queue_q[sel_queue_t2];
        next_queue_q[level_tail_q[sel_level_t2]] <= sel_queue_t2;
        level_tail_q[sel_level_t2] <= sel_queue_t2;
      end
    end else if (join_apply) begin
      frame_count_q[join_now.queue_id] <= frame_count_q[join_now.queue_id] + 1'b1;
      if (join_new) begin
        level_tail_q[join_now.level] <= join_now.queue_id;
        if (level_busy_q[join_now.level]) begin
          next_queue_q[level_tail_q[join_now.level]] <= join_now.queue_id;
        end else begin
          level_head_q[join_now.level] <= join_now.queue_id;
          level_busy_q[join_now.level] <= 1'b1;
        end
      end
    end
  end

  // CLEAR WALK
  assign walk_write = walk_active_q && !qm_sch_admit_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b1;
      walk_index_q  <= '0;
    end else if (walk_write) begin
      walk_index_q <= walk_index_q + 1'b1;
      if (walk_index_q == WALK_W'(NUM_QUEUES - 1)) begin
        walk_active_q <= 1'b0;
      end
    end
  end

  // TABLE ACCESS
  cfg_state_e                  cfg_state_q;
  logic                        cfg_ours;
  logic                        cfg_in_range;
  logic                        cfg_ack_q;
  logic                        cfg_error_q;
  logic       [CFG_DATA_W-1:0] cfg_rdata_q;

  assign cfg_ours = csr_sch_cfg_req.valid && !walk_active_q && (cfg_state_q == CFG_IDLE) &&
      (csr_sch_cfg_req.table_id == TBL_QUEUE_SCH);
  assign cfg_in_range = csr_sch_cfg_req.index < CFG_INDEX_W'(NUM_QUEUES);
  assign cfg_row_write = cfg_ours && cfg_in_range && csr_sch_cfg_req.write && !qm_sch_admit_valid;
  assign cfg_row_read = cfg_ours && cfg_in_range && !csr_sch_cfg_req.write && !qm_sch_admit_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_state_q <= CFG_IDLE;
      cfg_ack_q   <= 1'b0;
      cfg_error_q <= 1'b0;
      cfg_rdata_q <= '0;
    end else begin
      cfg_ack_q <= 1'b0;
      case (cfg_state_q)
        CFG_IDLE: begin
          if (cfg_ours && !cfg_in_range) begin
            cfg_state_q <= CFG_ACK;
            cfg_ack_q   <= 1'b1;
            cfg_error_q <= 1'b1;
            cfg_rdata_q <= '0;
          end else if (cfg_row_write) begin
            cfg_state_q <= CFG_ACK;
            cfg_ack_q   <= 1'b1;
            cfg_error_q <= 1'b0;
            cfg_rdata_q <= '0;
          end else if (cfg_row_read) begin
            cfg_state_q <= CFG_READ;
          end
        end
        CFG_READ: begin
          cfg_state_q <= CFG_ACK;
          cfg_ack_q   <= 1'b1;
          cfg_error_q <= 1'b0;
          cfg_rdata_q <= CFG_DATA_W'(row_ram_rdata);
        end
        default: begin
          cfg_state_q <= CFG_IDLE;
        end
      endcase
    end
  end

  assign sch_csr_cfg_rsp = '{
          init_done: !walk_active_q,
          ack: cfg_ack_q,
          error: cfg_error_q,
          rdata: cfg_rdata_q
      };

endmodule
