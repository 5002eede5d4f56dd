// Granted words and grant frames per allocation ID of one port.
module ask_stat_grant
  import ask_pkg::*;
#(
    parameter int unsigned ALLOCS_PER_PORT = 512
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           tl_grant_charge_valid,
    input  logic       [      ALLOC_W-1:0] tl_grant_charge_alloc,
    input  logic       [GRANT_WORDS_W-1:0] tl_grant_charge_words,
    input  logic                           cmd_grant_valid,
    input  logic       [      ALLOC_W-1:0] cmd_grant_alloc,
    input  logic                           cmd_grant_clear,
    output logic                           grant_cmd_done,
    output stat_pair_t                     grant_cmd_snapshot,
    output logic                           grant_init_done
);

  localparam int unsigned ROW_W = (ALLOCS_PER_PORT > 1) ? $clog2(ALLOCS_PER_PORT) : 1;
  localparam int unsigned HALF_W = STAT_COUNT_W / 2;
  localparam int unsigned LANES = 4;
  localparam int unsigned LANE_W = 2 * HALF_W / LANES;

  typedef struct packed {
    logic command;
    logic clear;
    logic [ROW_W-1:0] row;
    logic [STAT_INC_W-1:0] amount;
    logic [STAT_INC_W-1:0] frames;
  } grant_op_t;

  typedef struct packed {
    logic [HALF_W-1:0] frames;
    logic [HALF_W-1:0] amount;
  } half_pair_t;

  // CLEAR AFTER RESET
  logic             init_active_q;
  logic [ROW_W-1:0] init_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active_q <= 1'b1;
      init_row_q <= '0;
    end else if (init_active_q) begin
      init_row_q <= init_row_q + 1'b1;
      if (init_row_q == ROW_W'(ALLOCS_PER_PORT - 1)) begin
        init_active_q <= 1'b0;
      end
    end
  end

  assign grant_init_done = !init_active_q;

  // ISSUE
  // A command waits while charges of other IDs hold the read port. A charge of
  // its own ID issues the command at once and rides with it, to be added after
  // the snapshot, so the snapshot holds exactly the charges before it.
  logic                       command_issued_q;
  logic                       charge_counted;
  logic                       command_waiting;
  logic                       charge_held;
  logic                       charge_issue;
  logic                       command_issue;
  logic      [STAT_INC_W-1:0] held_amount;
  logic      [STAT_INC_W-1:0] held_frames;
  grant_op_t                  op_s0;

  assign charge_counted = tl_grant_charge_valid && (tl_grant_charge_words != '0) && grant_init_done;
  assign command_waiting = cmd_grant_valid && !command_issued_q && grant_init_done;
  assign charge_held = charge_counted && command_waiting &&
      (tl_grant_charge_alloc == cmd_grant_alloc);
  assign charge_issue = charge_counted && !charge_held;
  assign command_issue = command_waiting && !charge_issue;

  assign held_amount = charge_held ? STAT_INC_W'(tl_grant_charge_words) : '0;
  assign held_frames = charge_held ? STAT_INC_W'(1) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_issued_q <= 1'b0;
    end else if (command_issue) begin
      command_issued_q <= 1'b1;
    end else if (grant_cmd_done) begin
      command_issued_q <= 1'b0;
    end
  end

  always_comb begin
    op_s0.command = command_issue;
    op_s0.clear   = command_issue && cmd_grant_clear;
    if (command_issue) begin
      op_s0.row = cmd_grant_alloc[ROW_W-1:0];
      op_s0.amount = held_amount;
      op_s0.frames = held_frames;
    end else begin
      op_s0.row = tl_grant_charge_alloc[ROW_W-1:0];
      op_s0.amount = STAT_INC_W'(tl_grant_charge_words);
      op_s0.frames = STAT_INC_W'(1);
    end
  end

  // COUNTER RAM
  logic                   valid_s1;
  logic                   valid_s2;
  logic                   valid_s3;
  grant_op_t              op_s1;
  grant_op_t              op_s2;
  stat_pair_t             ram_rdata;
  logic                   ram_wen;
  logic       [ROW_W-1:0] ram_waddr;
  stat_pair_t             ram_wdata;
  logic       [ROW_W-1:0] row_s3;
  stat_pair_t             result_s3;

  always_comb begin
    ram_wen   = valid_s3;
    ram_waddr = row_s3;
    ram_wdata = result_s3;
    if (init_active_q) begin
      ram_wen   = 1'b1;
      ram_waddr = init_row_q;
      ram_wdata = '0;
    end
  end

  ask_ram_2p #(
      .WIDTH($bits(stat_pair_t)),
      .DEPTH(ALLOCS_PER_PORT)
  ) u_ram (
      .clk  (clk),
      .ren  (charge_issue || command_issue),
      .raddr(op_s0.row),
      .rdata(ram_rdata),
      .wen  (ram_wen),
      .waddr(ram_waddr),
      .wdata(ram_wdata)
  );

  // PIPELINE
  // The add is split at bit 32: the low halves in s2, the high halves with the
  // carry in s3, where the row is written. The op one ahead gives its low
  // halves from s3 to s2 and its high halves from the last write to s3.
  logic                   written_q;
  logic       [ROW_W-1:0] written_row_q;
  stat_pair_t             written_data_q;
  stat_pair_t             row_s1;
  stat_pair_t             row_s2;
  logic                   ahead_next;
  logic                   ahead_s2;
  logic                   ahead_s3;
  logic       [LANES-1:0] take_row_s2;
  logic       [LANES-1:0] take_ahead_s2;
  half_pair_t             base_low_s2;
  half_pair_t             row_low_s2;
  half_pair_t             add_low_s2;
  logic       [ HALF_W:0] amount_low_s2;
  logic       [ HALF_W:0] frames_low_s2;
  half_pair_t             base_low_s3;
  half_pair_t             low_s3;
  half_pair_t             base_high_row_s3;
  half_pair_t             base_high_s3;
  logic                   amount_carry_s3;
  logic                   frames_carry_s3;
  logic                   command_s3;
  logic                   clear_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1  <= 1'b0;
      valid_s2  <= 1'b0;
      valid_s3  <= 1'b0;
      written_q <= 1'b0;
    end else begin
      valid_s1  <= charge_issue || command_issue;
      valid_s2  <= valid_s1;
      valid_s3  <= valid_s2;
      written_q <= valid_s3;
    end
  end

  // S1: the RAM returns the old row when it is written in the read cycle, and
  // the write after that has not landed yet, so both are forwarded whole.
  always_comb begin
    row_s1 = ram_rdata;
    if (valid_s3 && (row_s3 == op_s1.row)) begin
      row_s1 = result_s3;
    end else if (written_q && (written_row_q == op_s1.row)) begin
      row_s1 = written_data_q;
    end
  end

  // The choice of low base (RAM row, the op ahead, or zero for a clear) is
  // held once per 16-bit lane to keep its fan-out off the carry chain.
  assign ahead_next = valid_s1 && valid_s2 && (op_s2.row == op_s1.row);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_s2 <= 1'b0;
      ahead_s3 <= 1'b0;
      take_row_s2 <= '0;
      take_ahead_s2 <= '0;
    end else begin
      ahead_s2 <= ahead_next;
      ahead_s3 <= ahead_s2;
      take_row_s2 <= {LANES{!ahead_next && !op_s1.clear}};
      take_ahead_s2 <= {LANES{ahead_next && !op_s1.clear}};
    end
  end

  // S2: LOW HALVES
  assign row_low_s2  = '{frames: row_s2.frames[HALF_W-1:0], amount: row_s2.amount[HALF_W-1:0]};
  assign base_low_s2 = ahead_s2 ? low_s3 : row_low_s2;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      add_low_s2[LANE_W*lane+:LANE_W] =
          (row_low_s2[LANE_W*lane+:LANE_W] & {LANE_W{take_row_s2[lane]}}) |
          (low_s3[LANE_W*lane+:LANE_W] & {LANE_W{take_ahead_s2[lane]}});
    end
  end

  assign amount_low_s2 = {1'b0, add_low_s2.amount} + {1'b0, op_s2.amount};
  assign frames_low_s2 = {1'b0, add_low_s2.frames} + {1'b0, op_s2.frames};

  // S3: HIGH HALVES AND WRITE
  assign base_high_s3 = ahead_s3 ?
      '{
          frames: written_data_q.frames[STAT_COUNT_W-1:HALF_W],
          amount: written_data_q.amount[STAT_COUNT_W-1:HALF_W]
      }
      : base_high_row_s3;

  always_comb begin
    result_s3.amount = {
      (clear_s3 ? '0 : base_high_s3.amount) + HALF_W'(amount_carry_s3), low_s3.amount
    };
    result_s3.frames = {
      (clear_s3 ? '0 : base_high_s3.frames) + HALF_W'(frames_carry_s3), low_s3.frames
    };
  end

  always_ff @(posedge clk) begin
    if (charge_issue || command_issue) begin
      op_s1 <= op_s0;
    end
    if (valid_s1) begin
      op_s2  <= op_s1;
      row_s2 <= row_s1;
    end
    if (valid_s2) begin
      row_s3 <= op_s2.row;
      command_s3 <= op_s2.command;
      clear_s3 <= op_s2.clear;
      base_low_s3 <= base_low_s2;
      base_high_row_s3 <= '{
          frames: row_s2.frames[STAT_COUNT_W-1:HALF_W],
          amount: row_s2.amount[STAT_COUNT_W-1:HALF_W]
      };
      low_s3 <= '{frames: frames_low_s2[HALF_W-1:0], amount: amount_low_s2[HALF_W-1:0]};
      amount_carry_s3 <= amount_low_s2[HALF_W];
      frames_carry_s3 <= frames_low_s2[HALF_W];
    end
    if (valid_s3) begin
      written_row_q  <= row_s3;
      written_data_q <= result_s3;
    end
  end

  assign grant_cmd_done = valid_s3 && command_s3;
  assign grant_cmd_snapshot = '{
          frames: {base_high_s3.frames, base_low_s3.frames},
          amount: {base_high_s3.amount, base_low_s3.amount}
      };

endmodule
