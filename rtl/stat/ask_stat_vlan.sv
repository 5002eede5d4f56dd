// Per-VLAN byte and frame counters by color, one one-port RAM per color.
module ask_stat_vlan
  import ask_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           intake_vlan_update_valid,
    input  stat_update_t                   intake_vlan_update,
    input  logic                           cmd_vlan_valid,
    input  logic         [      VID_W-1:0] cmd_vlan_vid,
    input  logic                           cmd_vlan_clear,
    output logic                           vlan_cmd_done,
    output stat_pair_t   [STAT_COLORS-1:0] vlan_cmd_snapshot,
    output logic                           vlan_init_done
);

  // Two VIDs share a RAM row, so each color fills 256x256 macros exactly.
  localparam int unsigned RAM_ROWS = NUM_VLANS / 2;
  localparam int unsigned RAM_ROW_W = $clog2(RAM_ROWS);
  localparam int unsigned RAM_W = 2 * $bits(stat_pair_t);

  typedef stat_pair_t [1:0] ram_row_t;

  // Updates arrive in A - 1 and A is a multiple of four, so every four-cycle
  // window has fixed slots: update read in A - 1, command read in A, clear in
  // A + 1 and update write in A + 2.
  localparam logic [1:0] PHASE_COMMAND_READ = 2'd0;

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

  assign vlan_init_done = !init_active_q;

  // UPDATE PIPELINE
  logic                         update_am1;
  logic                         update_a0;
  logic                         update_a1;
  logic                         update_a2;
  stat_update_t                 update_info_a0;
  stat_update_t                 update_info_a1;
  color_e                       update_color_a2;
  logic         [RAM_ROW_W-1:0] update_row_a2;
  ram_row_t                     color_row_a0;
  stat_pair_t                   pair_a1;
  stat_pair_t                   other_a1;
  logic                         meet_vid_a1;
  logic                         meet_row_clear_a1;
  ram_row_t                     new_row_a1;
  ram_row_t                     new_row_a2;
  stat_pair_t                   sum_pair_a1;

  assign update_am1 = intake_vlan_update_valid && vlan_init_done;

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
  logic             command_a0;
  logic             command_a1;
  logic [VID_W-1:0] command_vid_a1;
  logic             command_clear_a1;

  assign command_a0 = cmd_vlan_valid && vlan_init_done && (phase_q == PHASE_COMMAND_READ);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_a1 <= 1'b0;
    end else begin
      command_a1 <= command_a0;
    end
  end

  always_ff @(posedge clk) begin
    if (command_a0) begin
      command_vid_a1   <= cmd_vlan_vid;
      command_clear_a1 <= cmd_vlan_clear;
    end
  end

  // COLOR RAMS
  logic     [STAT_COLORS-1:0]                ram_en;
  logic     [STAT_COLORS-1:0]                ram_we;
  logic     [STAT_COLORS-1:0][RAM_ROW_W-1:0] ram_addr;
  ram_row_t [STAT_COLORS-1:0]                ram_wdata;
  ram_row_t [STAT_COLORS-1:0]                ram_rdata;
  ram_row_t [STAT_COLORS-1:0]                clear_row;

  for (genvar c = 0; c < STAT_COLORS; c++) begin : g_color
    logic read_update;
    logic write_clear;
    logic write_update;

    assign read_update  = update_am1 && (intake_vlan_update.color == color_e'(c));
    assign write_clear  = command_a1 && command_clear_a1;
    assign write_update = update_a2 && (update_color_a2 == color_e'(c));

    always_comb begin
      clear_row[c] = ram_rdata[c];
      clear_row[c][command_vid_a1[0]] = '0;
    end

    always_comb begin
      ram_en[c]    = init_active_q || read_update || command_a0 || write_clear || write_update;
      ram_we[c]    = init_active_q || write_clear || write_update;
      ram_addr[c]  = update_row_a2;
      ram_wdata[c] = new_row_a2;
      if (init_active_q) begin
        ram_addr[c]  = init_row_q;
        ram_wdata[c] = '0;
      end else if (read_update) begin
        ram_addr[c] = intake_vlan_update.vid[VID_W-1:1];
      end else if (command_a0) begin
        ram_addr[c] = cmd_vlan_vid[VID_W-1:1];
      end else if (write_clear) begin
        ram_addr[c]  = command_vid_a1[VID_W-1:1];
        ram_wdata[c] = clear_row[c];
      end
    end

    ask_ram_1p #(
        .WIDTH(RAM_W),
        .DEPTH(RAM_ROWS)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en[c]),
        .we   (ram_we[c]),
        .addr (ram_addr[c]),
        .wdata(ram_wdata[c]),
        .rdata(ram_rdata[c])
    );
  end

  // STAGE A: ROW READ FOR THE UPDATE
  // The half and the meeting with this window's command are picked here, so
  // that the next stage holds only the add.
  always_comb begin
    case (update_info_a0.color)
      COLOR_YELLOW: color_row_a0 = ram_rdata[1];
      COLOR_RED: color_row_a0 = ram_rdata[2];
      default: color_row_a0 = ram_rdata[0];
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meet_vid_a1 <= 1'b0;
      meet_row_clear_a1 <= 1'b0;
    end else begin
      meet_vid_a1 <= update_a0 && command_a0 && (cmd_vlan_vid == update_info_a0.vid);
      meet_row_clear_a1 <= update_a0 && command_a0 && cmd_vlan_clear &&
          (cmd_vlan_vid[VID_W-1:1] == update_info_a0.vid[VID_W-1:1]);
    end
  end

  always_ff @(posedge clk) begin
    if (update_am1) begin
      update_info_a0 <= intake_vlan_update;
    end
    if (update_a0) begin
      update_info_a1 <= update_info_a0;
      pair_a1 <= color_row_a0[update_info_a0.vid[0]];
      other_a1 <= color_row_a0[!update_info_a0.vid[0]];
    end
  end

  // STAGE A+1: SUM, CLEAR MERGE AND SNAPSHOT
  // The clear of a command in this window is written before the update, so
  // the update row carries the clear of its own VID or of the other VID in
  // the same RAM row.
  assign sum_pair_a1 = '{
          frames: stat_add(pair_a1.frames, STAT_INC_W'(1)),
          amount: stat_add(pair_a1.amount, STAT_INC_W'(update_info_a1.length))
      };

  always_comb begin
    new_row_a1[update_info_a1.vid[0]]  = (meet_row_clear_a1 && meet_vid_a1) ? '0 : sum_pair_a1;
    new_row_a1[!update_info_a1.vid[0]] = (meet_row_clear_a1 && !meet_vid_a1) ? '0 : other_a1;
  end

  always_ff @(posedge clk) begin
    if (update_a1) begin
      update_color_a2 <= update_info_a1.color;
      update_row_a2 <= update_info_a1.vid[VID_W-1:1];
      new_row_a2 <= new_row_a1;
    end
  end

  always_comb begin
    for (int c = 0; c < STAT_COLORS; c++) begin
      vlan_cmd_snapshot[c] = ram_rdata[c][command_vid_a1[0]];
      if (meet_vid_a1 && (update_info_a1.color == color_e'(c))) begin
        vlan_cmd_snapshot[c] = sum_pair_a1;
      end
    end
  end

  assign vlan_cmd_done = command_a1;

endmodule
