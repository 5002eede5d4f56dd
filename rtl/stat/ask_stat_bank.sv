// Byte and frame counters in one or more one-port RAMs, two entries to a RAM row.
module ask_stat_bank
  import ask_pkg::*;
#(
    parameter  int unsigned ENTRIES      = NUM_VLANS,
    parameter  int unsigned INDEX_W      = VID_W,
    parameter  int unsigned RAMS         = 1,
    localparam int unsigned RAM_SELECT_W = (RAMS > 1) ? $clog2(RAMS) : 1
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          intake_bank_update_valid,
    input  logic       [     INDEX_W-1:0] intake_bank_update_index,
    input  logic       [RAM_SELECT_W-1:0] intake_bank_update_ram,
    input  logic       [       LEN_W-1:0] intake_bank_update_length,
    input  logic                          cmd_bank_valid,
    input  logic       [     INDEX_W-1:0] cmd_bank_index,
    input  logic                          cmd_bank_clear,
    output logic                          bank_cmd_done,
    output stat_pair_t [        RAMS-1:0] bank_cmd_snapshot,
    output logic                          bank_init_done
);

  // An even and an odd entry share a 256-bit row, so 4096 VLANs or 512
  // aggregates fill 256x256 macros exactly.
  localparam int unsigned RAM_ROWS = ENTRIES / 2;
  localparam int unsigned RAM_ROW_W = (RAM_ROWS > 1) ? $clog2(RAM_ROWS) : 1;
  localparam int unsigned RAM_W = 2 * $bits(stat_pair_t);
  localparam int unsigned HIGH_W = STAT_COUNT_W - STAT_INC_W;

  typedef stat_pair_t [1:0] ram_row_t;

  typedef struct packed {
    logic [INDEX_W-1:0]      index;
    logic [RAM_SELECT_W-1:0] ram;
    logic [LEN_W-1:0]        length;
  } bank_update_t;

  // A counter add split at the carry between its halves
  typedef struct packed {
    logic [HIGH_W-1:0]   high;
    logic [HIGH_W-1:0]   high_next;
    logic [STAT_INC_W:0] low;
  } split_sum_t;

  function automatic split_sum_t split_add(input logic [STAT_COUNT_W-1:0] count,
                                           input logic [STAT_INC_W-1:0] amount);
    split_add.low = {1'b0, count[STAT_INC_W-1:0]} + {1'b0, amount};
    split_add.high = count[STAT_COUNT_W-1:STAT_INC_W];
    split_add.high_next = count[STAT_COUNT_W-1:STAT_INC_W] + 1'b1;
  endfunction

  function automatic logic [STAT_COUNT_W-1:0] split_join(input split_sum_t sum);
    return {sum.low[STAT_INC_W] ? sum.high_next : sum.high, sum.low[STAT_INC_W-1:0]};
  endfunction

  // Updates arrive in A - 1 and A is a multiple of four, so every four-cycle
  // window has fixed slots: update read in A - 1, command read in A, clear in
  // A + 1 and update write in A + 2.
  localparam logic [1:0] PHASE_COMMAND_READ = 2'd0;

  function automatic logic [RAM_ROW_W-1:0] row_of(input logic [INDEX_W-1:0] index);
    return RAM_ROW_W'(index >> 1);
  endfunction

  // CYCLE PHASE
  logic [1:0] phase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + 2'd1;
    end
  end

  // CLEAR AFTER RESET
  logic                 init_active_q;
  logic [RAM_ROW_W-1:0] init_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active_q <= 1'b1;
      init_row_q <= '0;
    end else if (init_active_q) begin
      init_row_q <= init_row_q + 1'b1;
      if (init_row_q == RAM_ROW_W'(RAM_ROWS - 1)) begin
        init_active_q <= 1'b0;
      end
    end
  end

  assign bank_init_done = !init_active_q;

  // UPDATE PIPELINE
  logic                            update_am1;
  logic                            update_a0;
  logic                            update_a1;
  logic                            update_a2;
  bank_update_t                    update_info_a0;
  logic         [     INDEX_W-1:0] update_index_a1;
  logic         [RAM_SELECT_W-1:0] update_ram_a1;
  logic         [RAM_SELECT_W-1:0] update_ram_a2;
  logic         [   RAM_ROW_W-1:0] update_row_a2;
  ram_row_t                        row_a0;
  stat_pair_t                      pair_a0;
  split_sum_t                      frames_sum_a1;
  split_sum_t                      amount_sum_a1;
  stat_pair_t                      other_a1;
  logic                            meet_index_a1;
  logic                            meet_row_clear_a1;
  stat_pair_t                      sum_pair_a1;
  ram_row_t                        new_row_a1;
  ram_row_t                        new_row_a2;

  assign update_am1 = intake_bank_update_valid && bank_init_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_a0 <= 1'b0;
      update_a1 <= 1'b0;
      update_a2 <= 1'b0;
    end else begin
      update_a0 <= update_am1;
      update_a1 <= update_a0;
      update_a2 <= update_a1;
    end
  end

  // COMMAND PIPELINE
  logic               command_a0;
  logic               command_a1;
  logic [INDEX_W-1:0] command_index_a1;
  logic               command_clear_a1;

  assign command_a0 = cmd_bank_valid && bank_init_done && (phase_q == PHASE_COMMAND_READ);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_a1 <= 1'b0;
    end else begin
      command_a1 <= command_a0;
    end
  end

  always_ff @(posedge clk) begin
    if (command_a0) begin
      command_index_a1 <= cmd_bank_index;
      command_clear_a1 <= cmd_bank_clear;
    end
  end

  // COUNTER RAMS
  logic     [RAMS-1:0]                ram_en;
  logic     [RAMS-1:0]                ram_we;
  logic     [RAMS-1:0][RAM_ROW_W-1:0] ram_addr;
  ram_row_t [RAMS-1:0]                ram_wdata;
  ram_row_t [RAMS-1:0]                ram_rdata;
  ram_row_t [RAMS-1:0]                clear_row;
  logic                               write_clear;

  assign write_clear = command_a1 && command_clear_a1;

  for (genvar r = 0; r < RAMS; r++) begin : g_ram
    logic read_update;
    logic write_update;

    assign read_update  = update_am1 && (intake_bank_update_ram == RAM_SELECT_W'(r));
    assign write_update = update_a2 && (update_ram_a2 == RAM_SELECT_W'(r));

    always_comb begin
      clear_row[r] = ram_rdata[r];
      clear_row[r][command_index_a1[0]] = '0;
    end

    always_comb begin
      ram_en[r]    = init_active_q || read_update || command_a0 || write_clear || write_update;
      ram_we[r]    = init_active_q || write_clear || write_update;
      ram_addr[r]  = update_row_a2;
      ram_wdata[r] = new_row_a2;
      if (init_active_q) begin
        ram_addr[r]  = init_row_q;
        ram_wdata[r] = '0;
      end else if (read_update) begin
        ram_addr[r] = row_of(intake_bank_update_index);
      end else if (command_a0) begin
        ram_addr[r] = row_of(cmd_bank_index);
      end else if (write_clear) begin
        ram_addr[r]  = row_of(command_index_a1);
        ram_wdata[r] = clear_row[r];
      end
    end

    ask_ram_1p #(
        .WIDTH(RAM_W),
        .DEPTH(RAM_ROWS)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en[r]),
        .we   (ram_we[r]),
        .addr (ram_addr[r]),
        .wdata(ram_wdata[r]),
        .rdata(ram_rdata[r])
    );
  end

  // STAGE A: ROW READ FOR THE UPDATE
  // Both halves of each counter are summed as the row leaves the RAM, so the
  // next stage only picks the upper half by the carry. A whole 64-bit add
  // there was the slowest path of the aggregate counters.
  always_comb begin
    row_a0 = ram_rdata[0];
    for (int r = 1; r < RAMS; r++) begin
      if (update_info_a0.ram == RAM_SELECT_W'(r)) begin
        row_a0 = ram_rdata[r];
      end
    end
  end

  assign pair_a0 = row_a0[update_info_a0.index[0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meet_index_a1 <= 1'b0;
      meet_row_clear_a1 <= 1'b0;
    end else begin
      meet_index_a1 <= update_a0 && command_a0 && (cmd_bank_index == update_info_a0.index);
      meet_row_clear_a1 <= update_a0 && command_a0 && cmd_bank_clear && (row_of(
          cmd_bank_index
      ) == row_of(
          update_info_a0.index
      ));
    end
  end

  always_ff @(posedge clk) begin
    if (update_am1) begin
      update_info_a0 <= '{
          index: intake_bank_update_index,
          ram: intake_bank_update_ram,
          length: intake_bank_update_length
      };
    end
    if (update_a0) begin
      update_index_a1 <= update_info_a0.index;
      update_ram_a1 <= update_info_a0.ram;
      frames_sum_a1 <= split_add(pair_a0.frames, STAT_INC_W'(1));
      amount_sum_a1 <= split_add(pair_a0.amount, STAT_INC_W'(update_info_a0.length));
      other_a1 <= row_a0[!update_info_a0.index[0]];
    end
  end

  // STAGE A+1: SUM, CLEAR MERGE AND SNAPSHOT
  // The clear of this window's command is written before the update, so the
  // update row carries that clear, whichever half of the row it names.
  assign sum_pair_a1 = '{frames: split_join(frames_sum_a1), amount: split_join(amount_sum_a1)};

  always_comb begin
    new_row_a1[update_index_a1[0]]  = (meet_row_clear_a1 && meet_index_a1) ? '0 : sum_pair_a1;
    new_row_a1[!update_index_a1[0]] = (meet_row_clear_a1 && !meet_index_a1) ? '0 : other_a1;
  end

  always_ff @(posedge clk) begin
    if (update_a1) begin
      update_ram_a2 <= update_ram_a1;
      update_row_a2 <= row_of(update_index_a1);
      new_row_a2 <= new_row_a1;
    end
  end

  always_comb begin
    for (int r = 0; r < RAMS; r++) begin
      bank_cmd_snapshot[r] = ram_rdata[r][command_index_a1[0]];
      if (meet_index_a1 && (update_ram_a1 == RAM_SELECT_W'(r))) begin
        bank_cmd_snapshot[r] = sum_pair_a1;
      end
    end
  end

  assign bank_cmd_done = command_a1;

endmodule
