// Per-aggregate counter rows from a random initial state against a model of red frames and bytes.
module tb_stat_agg_rows
  import ask_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output logic failed
);

  localparam int unsigned AGGREGATES = MAX_AGGREGATES;
  localparam int unsigned UPDATES = 3000;
  localparam int unsigned INIT_BOUND = 8192;
  localparam int unsigned SETTLE_CYCLES = 8;

  typedef enum logic [2:0] {
    STEP_INIT,
    STEP_READ_FIRST,
    STEP_UPDATE,
    STEP_SETTLE,
    STEP_READ_CLEAR,
    STEP_READ_AFTER,
    STEP_FINISH
  } step_e;

  // DEVICE
  logic                   update_valid;
  logic       [AGG_W-1:0] update_index;
  logic       [LEN_W-1:0] update_length;
  logic                   command_valid;
  logic       [AGG_W-1:0] command_index;
  logic                   command_clear;
  logic                   command_done;
  stat_pair_t             snapshot;
  logic                   init_done;

  ask_stat_bank #(
      .ENTRIES(AGGREGATES),
      .INDEX_W(AGG_W),
      .RAMS   (1)
  ) u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .intake_bank_update_valid (update_valid),
      .intake_bank_update_index (update_index),
      .intake_bank_update_ram   (1'b0),
      .intake_bank_update_length(update_length),
      .cmd_bank_valid           (command_valid),
      .cmd_bank_index           (command_index),
      .cmd_bank_clear           (command_clear),
      .bank_cmd_done            (command_done),
      .bank_cmd_snapshot        (snapshot),
      .bank_init_done           (init_done)
  );

  // MODEL AND CHECKS
  longint unsigned frames_q[AGGREGATES];
  longint unsigned bytes_q[AGGREGATES];
  step_e step_q;
  logic [31:0] random_q;
  longint unsigned cycle_q;
  int unsigned count_q;
  int unsigned checks;
  int unsigned failures;

  task automatic check(input logic ok, input string what, input int unsigned index,
                       input longint unsigned expected, input longint unsigned seen);
    checks = checks + 1;
    if (!ok) begin
      failures = failures + 1;
      if (failures <= 40) begin
        $display("FAIL cycle %0d: %0s of aggregate %0d expected %0h seen %0h", cycle_q, what,
                 index, expected, seen);
      end
    end
  endtask

  function automatic logic [31:0] next_random(input logic [31:0] value);
    logic [31:0] next;
    next = value ^ (value << 13);
    next = next ^ (next >> 17);
    next = next ^ (next << 5);
    return next;
  endfunction

  // Updates come once in four cycles, in the slot before the command read, as from the intake.
  assign update_valid  = (step_q == STEP_UPDATE) && (cycle_q[1:0] == 2'd3);
  assign update_index  = AGG_W'(random_q % AGGREGATES);
  assign update_length = LEN_W'(1 + (random_q >> 12) % ((1 << LEN_W) - 1));

  assign command_valid = step_q inside {STEP_READ_FIRST, STEP_READ_CLEAR, STEP_READ_AFTER};
  assign command_index = AGG_W'(count_q);
  assign command_clear = step_q == STEP_READ_CLEAR;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q   <= STEP_INIT;
      random_q <= 32'h2468_ace1;
      cycle_q  <= 0;
      count_q  <= 0;
      done     <= 1'b0;
      failed   <= 1'b0;
      checks   = 0;
      failures = 0;
      for (int a = 0; a < AGGREGATES; a++) begin
        frames_q[a] <= 0;
        bytes_q[a]  <= 0;
      end
    end else begin
      cycle_q <= cycle_q + 1;

      case (step_q)
        STEP_INIT: begin
          if (init_done) begin
            step_q <= STEP_READ_FIRST;
          end else if (cycle_q == INIT_BOUND) begin
            check(1'b0, "init_done within the bound", 0, INIT_BOUND, cycle_q);
            step_q <= STEP_FINISH;
          end
        end

        // Every row must read zero after the clear walk
        STEP_READ_FIRST, STEP_READ_AFTER: begin
          if (command_done) begin
            check(snapshot.frames == 0, "frames", count_q, 0, snapshot.frames);
            check(snapshot.amount == 0, "bytes", count_q, 0, snapshot.amount);
            if (count_q == AGGREGATES - 1) begin
              count_q <= 0;
              step_q  <= (step_q == STEP_READ_FIRST) ? STEP_UPDATE : STEP_FINISH;
            end else begin
              count_q <= count_q + 1;
            end
          end
        end

        STEP_UPDATE: begin
          if (update_valid) begin
            frames_q[update_index] <= frames_q[update_index] + 1;
            bytes_q[update_index] <= bytes_q[update_index] + longint'(update_length);
            random_q <= next_random(random_q);
            if (count_q == UPDATES - 1) begin
              count_q <= 0;
              step_q  <= STEP_SETTLE;
            end else begin
              count_q <= count_q + 1;
            end
          end
        end

        STEP_SETTLE: begin
          if (count_q == SETTLE_CYCLES - 1) begin
            count_q <= 0;
            step_q  <= STEP_READ_CLEAR;
          end else begin
            count_q <= count_q + 1;
          end
        end

        STEP_READ_CLEAR: begin
          if (command_done) begin
            check(snapshot.frames == frames_q[count_q], "frames", count_q, frames_q[count_q],
                  snapshot.frames);
            check(snapshot.amount == bytes_q[count_q], "bytes", count_q, bytes_q[count_q],
                  snapshot.amount);
            if (count_q == AGGREGATES - 1) begin
              count_q <= 0;
              step_q  <= STEP_READ_AFTER;
            end else begin
              count_q <= count_q + 1;
            end
          end
        end

        default: begin
          if (!done) begin
            $display("unit-stat-agg-rows: %0d checks, %0d failures", checks, failures);
            failed <= (failures != 0) || (checks == 0);
            done   <= 1'b1;
          end
        end
      endcase
    end
  end

endmodule
