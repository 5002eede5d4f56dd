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

    // ACTIVE COPY AND REPLAY
    output cfg_regs_t                    commit_csr_regs,
    output drift_limit_t [MAX_PORTS-1:0] commit_csr_drift_limit,
    output cfg_req_t                     commit_csr_replay,       // valid in each W_k
    output logic                         commit_csr_pass_start
);

  localparam int unsigned QUEUE_ADDR_W = $clog2(QUEUE_ROWS);
  localparam int unsigned SLOT_W = 6;
  localparam logic [SLOT_W-1:0] SLOT_LAST_ROW = SLOT_W'(15);
  localparam logic [SLOT_W-1:0] SLOT_LAST_SCALE = SLOT_W'(47);  // divider needs 36 cycles
  localparam logic [FRAME_CYCLE_W-1:0] START_CYCLE = FRAME_CYCLE_W'(FRAME_CYCLES - 2);

  typedef struct packed {
    cfg_table_e table_id;
    logic [CFG_INDEX_W-1:0] index;
    logic [CFG_DATA_W-1:0] data;
  } staged_row_t;

  // QUEUE WRITE
  // A staged row reaches the RAM one cycle after its command, well before any read of it.
  logic push_q;
  logic [QUEUE_ADDR_W-1:0] push_addr_q;
  staged_row_t push_row_q;
  logic [QUEUE_COUNT_W-1:0] rows_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_q <= 1'b0;
    end else begin
      push_q <= csr_commit_stage.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (csr_commit_stage.valid) begin
      push_addr_q <= rows_q[QUEUE_ADDR_W-1:0];
      push_row_q <= '{
          table_id: csr_commit_stage.table_id,
          index: csr_commit_stage.index,
          data: csr_commit_stage.data
      };
    end
  end

  // Every staged row is a write
  logic stage_write_unused;
  assign stage_write_unused = csr_commit_stage.write;

  // REPLAY CONTROL
  logic pending_q;
  logic replay_q;  // from W_0 to W_n
  logic copy_q;  // cycle F - 1
  logic resume_q;  // cycle after W_n
  logic [SLOT_W-1:0] slot_left_q;
  logic [QUEUE_ADDR_W-1:0] read_index_q;
  logic replay_start;
  logic slot_end;
  logic row_issue;
  logic replay_end;
  staged_row_t read_row;

  // Pending at F - 2 means the COMMIT was written in F - 3 or earlier.
  assign replay_start = pending_q && !replay_q && (timer_commit_frame_cycle == START_CYCLE);
  assign slot_end = replay_q && (slot_left_q == '0);
  assign row_issue = slot_end && (rows_q != '0);
  assign replay_end = slot_end && (rows_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      replay_q <= 1'b0;
      copy_q <= 1'b0;
      resume_q <= 1'b0;
      slot_left_q <= '0;
      read_index_q <= '0;
      rows_q <= '0;
    end else begin
      copy_q   <= replay_start;
      resume_q <= replay_end;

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
      end else if (row_issue) begin
        slot_left_q <= (read_row.table_id == TBL_GROUP_SCALE) ? SLOT_LAST_SCALE : SLOT_LAST_ROW;
      end else if (replay_q) begin
        slot_left_q <= slot_left_q - 1'b1;
      end

      if (replay_end) begin
        read_index_q <= '0;
      end else if (row_issue) begin
        read_index_q <= read_index_q + 1'b1;
      end

      if (csr_commit_stage.valid) begin
        rows_q <= rows_q + 1'b1;
      end else if (row_issue) begin
        rows_q <= rows_q - 1'b1;
      end
    end
  end

  // QUEUE RAM
  // Pushes stop while a commit is pending and reads run only in the replay, so one port is
  // enough. Row k is read in the cycle before its W_k, row 0 in F - 2.
  logic queue_en;
  logic queue_read;
  logic [QUEUE_ADDR_W-1:0] queue_addr;

  assign queue_read = replay_start || (replay_q && (slot_left_q == SLOT_W'(1)));
  assign queue_en   = push_q || queue_read;
  assign queue_addr = push_q ? push_addr_q : read_index_q;

  ask_ram_1p #(
      .WIDTH($bits(staged_row_t)),
      .DEPTH(QUEUE_ROWS)
  ) u_queue_ram (
      .clk  (clk),
      .en   (queue_en),
      .we   (push_q),
      .addr (queue_addr),
      .wdata(push_row_q),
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
  // With no rows staged W_n is F - 1, and the resume meets the frame start.
  assign commit_csr_pass_start = (timer_commit_frame_start && !replay_q) || resume_q;

  assign commit_csr_pending = pending_q;
  assign commit_csr_rows = rows_q;
  assign commit_csr_full = rows_q == QUEUE_COUNT_W'(QUEUE_ROWS);

endmodule
