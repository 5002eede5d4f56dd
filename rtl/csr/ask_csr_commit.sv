// Shadow copy, staged-write queue and commit replay at frame start.
module ask_csr_commit
  import ask_pkg::*;
#(
    parameter cfg_regs_t RESET_REGS = '0,
    localparam int unsigned QUEUE_ROWS = 256,
    localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_ROWS + 1)
) (
    input logic clk,
    input logic rst_n,

    // TIMEBASE
    input logic                     timer_commit_frame_start,
    input logic [FRAME_CYCLE_W-1:0] timer_commit_frame_cycle,

    // FIRMWARE SIDE
    input  cfg_req_t                         csr_commit_stage,        // valid appends the row
    input  logic                             csr_commit_arm,
    input  cfg_regs_t                        csr_commit_regs,
    input  drift_limit_t [    MAX_PORTS-1:0] csr_commit_drift_limit,
    output logic                             commit_csr_pending,
    output logic         [QUEUE_COUNT_W-1:0] commit_csr_rows,
    output logic                             commit_csr_full,
    output logic                             commit_csr_write_hold,   // reciprocal being computed

    // ACTIVE COPY AND REPLAY
    output cfg_regs_t                    commit_csr_regs,
    output drift_limit_t [MAX_PORTS-1:0] commit_csr_drift_limit,
    output cfg_req_t                     commit_csr_replay,       // valid in each W_k
    output logic                         commit_csr_pass_start
);

  localparam int unsigned QUEUE_ADDR_W = $clog2(QUEUE_ROWS);
  localparam int unsigned SLOT_W = 4;
  localparam logic [SLOT_W-1:0] SLOT_LAST_ROW = SLOT_W'(3);
  localparam logic [SLOT_W-1:0] SLOT_LAST_POLICER = SLOT_W'(15);  // maintenance op and its ack
  localparam logic [FRAME_CYCLE_W-1:0] START_CYCLE = FRAME_CYCLE_W'(FRAME_CYCLES - 2);
  localparam int unsigned DIVIDE_STEPS = RECIPROCAL_W;
  localparam int unsigned STEP_W = $clog2(DIVIDE_STEPS + 1);
  localparam int unsigned RECIPROCAL_LSB = $bits(group_scale_row_t);
  localparam logic [QUEUE_ADDR_W-1:0] BACK_FIRST = '1;

  typedef struct packed {
    cfg_table_e table_id;
    logic [CFG_INDEX_W-1:0] index;
    logic [CFG_DATA_W-1:0] data;
  } staged_row_t;

  // STAGING
  // Rows the pass reads fill the queue from row 0 up, and policer and aggregate rows from row 255
  // down. The replay then takes them in two runs without a search, and the second run keeps the
  // staging order across both kinds of its rows.
  group_scale_row_t stage_scale_row;
  logic stage_policer;
  logic stage_divide;
  logic [QUEUE_COUNT_W-1:0] rows_front_q;
  logic [QUEUE_COUNT_W-1:0] rows_back_q;

  assign stage_scale_row = csr_commit_stage.data[RECIPROCAL_LSB-1:0];
  assign stage_policer = csr_commit_stage.table_id inside {TBL_POL_CFG, TBL_AGG_CFG};
  assign stage_divide = csr_commit_stage.valid &&
      (csr_commit_stage.table_id == TBL_GROUP_SCALE) &&
      (stage_scale_row.upper > stage_scale_row.lower);

  // Every staged row is a write
  logic stage_write_unused;
  assign stage_write_unused = csr_commit_stage.write;

  // RECIPROCAL DIVIDER
  // Restoring division of 2^32 by the span, one quotient bit per cycle. The quotient is
  // cleared in every idle cycle, so a scaling row that needs no divide is pushed with zero.
  logic [STEP_W-1:0] steps_left_q;
  logic [BYTES_W-1:0] divisor_q;
  logic [BYTES_W-1:0] remainder_q;
  logic [RECIPROCAL_W-1:0] quotient_q;
  logic [BYTES_W:0] remainder_shifted;
  logic remainder_fits;
  logic dividing;

  assign dividing = steps_left_q != '0;
  assign remainder_shifted = {remainder_q, steps_left_q == STEP_W'(DIVIDE_STEPS)};
  assign remainder_fits = remainder_shifted >= (BYTES_W + 1)'(divisor_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      steps_left_q <= '0;
    end else if (stage_divide) begin
      steps_left_q <= STEP_W'(DIVIDE_STEPS);
    end else if (dividing) begin
      steps_left_q <= steps_left_q - 1'b1;
    end
  end

  // The divider loads in every idle cycle rather than on the staged row, which arrives late from
  // the write decode. No row can be staged while dividing, so the load in the staging cycle is
  // the one that counts.
  always_ff @(posedge clk) begin
    if (!dividing) begin
      divisor_q   <= stage_scale_row.upper - stage_scale_row.lower;
      remainder_q <= '0;
      quotient_q  <= '0;
    end else begin
      remainder_q <= remainder_fits ? BYTES_W'(remainder_shifted - (BYTES_W + 1)'(divisor_q)) :
          BYTES_W'(remainder_shifted);
      quotient_q <= {quotient_q[RECIPROCAL_W-2:0], remainder_fits};
    end
  end

  // The write channel stays closed while dividing, so no second row can arrive.
  assign commit_csr_write_hold = dividing;

  // QUEUE WRITE
  // A staged row reaches the RAM one cycle after its command, or after its divide.
  logic push_q;
  logic [QUEUE_ADDR_W-1:0] push_addr_q;
  staged_row_t push_row_q;
  staged_row_t push_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_q <= 1'b0;
    end else begin
      push_q <= (csr_commit_stage.valid && !stage_divide) || (steps_left_q == STEP_W'(1));
    end
  end

  // Loaded in every idle cycle as the divider is. The cycle after a staged row is either its push
  // or the first step of its divide, so the row and address are never replaced before use.
  always_ff @(posedge clk) begin
    if (!dividing) begin
      push_addr_q <= stage_policer ? BACK_FIRST - rows_back_q[QUEUE_ADDR_W-1:0] :
          rows_front_q[QUEUE_ADDR_W-1:0];
      push_row_q <= '{
          table_id: csr_commit_stage.table_id,
          index: csr_commit_stage.index,
          data: csr_commit_stage.data
      };
    end
  end

  always_comb begin
    push_row = push_row_q;
    if (push_row_q.table_id == TBL_GROUP_SCALE) begin
      push_row.data[RECIPROCAL_LSB+:RECIPROCAL_W] = quotient_q;
    end
  end

  // REPLAY CONTROL
  logic pending_q;
  logic replay_q;  // from W_0 to W_n
  logic back_run_q;  // policer and aggregate rows, from W_a
  logic copy_q;  // cycle F - 1
  logic resume_q;  // cycle after W_a
  logic [SLOT_W-1:0] slot_left_q;
  logic [QUEUE_ADDR_W-1:0] read_front_q;
  logic [QUEUE_ADDR_W-1:0] read_back_q;
  logic replay_start;
  logic slot_end;
  logic front_issue;
  logic front_end;
  logic back_issue;
  logic row_issue;
  logic replay_end;
  staged_row_t read_row;

  // Pending at F - 2 means the COMMIT was written in F - 3 or earlier.
  assign replay_start = pending_q && !replay_q && (timer_commit_frame_cycle == START_CYCLE);
  assign slot_end = replay_q && (slot_left_q == '0);
  assign front_issue = slot_end && !back_run_q && (rows_front_q != '0);
  assign front_end = slot_end && !back_run_q && (rows_front_q == '0);
  assign back_issue = slot_end && !front_issue && (rows_back_q != '0);
  assign row_issue = front_issue || back_issue;
  assign replay_end = slot_end && !front_issue && (rows_back_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      replay_q <= 1'b0;
      back_run_q <= 1'b0;
      copy_q <= 1'b0;
      resume_q <= 1'b0;
      slot_left_q <= '0;
      read_front_q <= '0;
      read_back_q <= BACK_FIRST;
      rows_front_q <= '0;
      rows_back_q <= '0;
    end else begin
      copy_q   <= replay_start;
      resume_q <= front_end;

      if (csr_commit_arm) begin
        pending_q <= 1'b1;
      end else if (replay_end) begin
        pending_q <= 1'b0;
      end

      if (replay_start) begin
        replay_q <= 1'b1;
        slot_left_q <= '0;
      end else if (replay_end) begin
        replay_q <= 1'b0;
      end else if (front_issue) begin
        slot_left_q <= SLOT_LAST_ROW;
      end else if (back_issue) begin
        slot_left_q <= SLOT_LAST_POLICER;
      end else if (replay_q) begin
        slot_left_q <= slot_left_q - 1'b1;
      end

      if (replay_end) begin
        back_run_q <= 1'b0;
      end else if (front_end) begin
        back_run_q <= 1'b1;
      end

      if (replay_end) begin
        read_front_q <= '0;
        read_back_q  <= BACK_FIRST;
      end else if (front_issue) begin
        read_front_q <= read_front_q + 1'b1;
      end else if (back_issue) begin
        read_back_q <= read_back_q - 1'b1;
      end

      if (csr_commit_stage.valid && !stage_policer) begin
        rows_front_q <= rows_front_q + 1'b1;
      end else if (front_issue) begin
        rows_front_q <= rows_front_q - 1'b1;
      end

      if (csr_commit_stage.valid && stage_policer) begin
        rows_back_q <= rows_back_q + 1'b1;
      end else if (back_issue) begin
        rows_back_q <= rows_back_q - 1'b1;
      end
    end
  end

  // QUEUE RAM
  // Pushes stop while a commit is pending and reads run only in the replay, so one port is
  // enough. Row k is read in the cycle before its W_k, the first one in F - 2. The front run
  // is read while rows of it are left, which the count already shows for the row in flight.
  logic queue_en;
  logic queue_read;
  logic [QUEUE_ADDR_W-1:0] queue_read_addr;
  logic [QUEUE_ADDR_W-1:0] queue_addr;

  assign queue_read = replay_start || (replay_q && (slot_left_q == SLOT_W'(1)));
  assign queue_read_addr = (!back_run_q && (rows_front_q != '0)) ? read_front_q : read_back_q;
  assign queue_en = push_q || queue_read;
  assign queue_addr = push_q ? push_addr_q : queue_read_addr;

  ask_ram_1p #(
      .WIDTH($bits(staged_row_t)),
      .DEPTH(QUEUE_ROWS)
  ) u_queue_ram (
      .clk  (clk),
      .en   (queue_en),
      .we   (push_q),
      .addr (queue_addr),
      .wdata(push_row),
      .rdata(read_row)
  );

  assign commit_csr_replay = '{
          valid: row_issue,
          write: 1'b1,
          table_id: read_row.table_id,
          index: read_row.index,
          data: read_row.data
      };

  // ACTIVE COPY
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_csr_regs <= RESET_REGS;
      commit_csr_drift_limit <= '0;
    end else if (copy_q) begin
      commit_csr_regs <= csr_commit_regs;
      commit_csr_drift_limit <= csr_commit_drift_limit;
    end
  end

  // PASS START
  // With no row ahead of the pass W_a is F - 1, and the resume meets the frame start.
  assign commit_csr_pass_start = (timer_commit_frame_start && !replay_q) || resume_q;

  assign commit_csr_pending = pending_q;
  assign commit_csr_rows = rows_front_q + rows_back_q;
  assign commit_csr_full = commit_csr_rows == QUEUE_COUNT_W'(QUEUE_ROWS);

endmodule
