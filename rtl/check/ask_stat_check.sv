// Assertions on the frame intake, the VLAN and aggregate RAM slots and the command protocol of ask_stat.
module ask_stat_check
  import ask_pkg::*;
#(
    parameter  int unsigned NUM_PORTS = 4,
    localparam int unsigned AGG_ROW_W = $clog2(TERMS_PER_PORT * NUM_PORTS / 2)
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     cls_stat_desc_valid,
    input logic                                     cls_stat_desc_drop,
    input logic                                     pol_stat_result_valid,
    input logic        [  NUM_PORTS-1:0]            tl_stat_charge_valid,
    input logic                                     csr_stat_cmd_valid,
    input stat_table_e                              csr_stat_cmd_table,
    input logic        [     PORT_W-1:0]            csr_stat_cmd_port,
    input logic                                     stat_csr_done,
    input logic                                     stat_csr_init_done,
    input logic                                     command_pending_q,
    input logic                                     update_am1,
    input color_e                                   update_color_am1,
    input logic        [      VID_W-2:0]            update_row_am1,
    input logic                                     update_a1,
    input color_e                                   update_color_a1,
    input logic        [      VID_W-1:0]            update_vid_a1,
    input logic        [            1:0]            phase_q,
    input logic                                     command_a1,
    input logic        [      VID_W-1:0]            command_vid_a1,
    input logic                                     command_clear_a1,
    input logic        [STAT_COLORS-1:0]            ram_we,
    input logic        [STAT_COLORS-1:0]            ram_en,
    input logic        [STAT_COLORS-1:0][VID_W-2:0] ram_addr,
    input logic                                     pol_stat_result_agg_red,
    input logic        [      AGG_W-1:0]            pol_stat_result_agg,
    input logic        [ STAT_ROW_W-1:0]            csr_stat_cmd_row,
    input logic                                     vlan_cmd_done,
    input logic                                     grant_cmd_done,
    input logic                                     agg_cmd_done,
    input logic                                     agg_update_am1,
    input logic        [      AGG_W-1:0]            agg_index_am1,
    input logic        [            1:0]            agg_phase_q,
    input logic                                     agg_update_a1,
    input logic        [      AGG_W-1:0]            agg_update_index_a1,
    input logic                                     agg_command_a1,
    input logic        [      AGG_W-1:0]            agg_command_index_a1,
    input logic                                     agg_command_clear_a1,
    input logic                                     agg_ram_en,
    input logic                                     agg_ram_we,
    input logic        [  AGG_ROW_W-1:0]            agg_ram_addr
);

  localparam int unsigned NUM_AGGREGATES = TERMS_PER_PORT * NUM_PORTS;

  logic in_reset;
  assign in_reset = !rst_n;

  // SAMPLED HISTORY
  // Delayed checks read these registers in place of sequences and $past, which cost the
  // simulator far more. The reset clears the update history, which stands for attempts in
  // flight, as the reset disables those attempts.
  logic [            3:1]            desc_valid_past;
  logic [            3:1][VID_W-2:0] update_row_past;
  logic [STAT_COLORS-1:0][      3:1] update_history;
  logic [            3:1]            agg_update_history;
  logic [            3:1][AGG_W-1:0] agg_index_past;

  always_ff @(posedge clk) begin
    desc_valid_past <= {desc_valid_past[2:1], cls_stat_desc_valid};
    update_row_past <= {update_row_past[2:1], update_row_am1};
    agg_index_past  <= {agg_index_past[2:1], agg_index_am1};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_history <= '0;
      agg_update_history <= '0;
    end else begin
      agg_update_history <= {agg_update_history[2:1], agg_update_am1 && stat_csr_init_done};
      for (int c = 0; c < STAT_COLORS; c++) begin
        update_history[c] <= {
          update_history[c][2:1],
          update_am1 && stat_csr_init_done && (update_color_am1 == color_e'(c))
        };
      end
    end
  end

  // FRAMES WAITING FOR THEIR COLOR
  logic [2:0] waiting_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_count_q <= '0;
    end else begin
      waiting_count_q <= waiting_count_q + 3'((cls_stat_desc_valid && !cls_stat_desc_drop)) -
          3'(pol_stat_result_valid);
    end
  end

  assert property (@(posedge clk) disable iff (in_reset)
      pol_stat_result_valid |-> waiting_count_q != '0);
  assert property (@(posedge clk) disable iff (in_reset) waiting_count_q <= 3'd2);
  for (genvar k = 1; k <= 3; k++) begin : g_desc_gap
    assert property (@(posedge clk) disable iff (in_reset)
        cls_stat_desc_valid |-> !desc_valid_past[k]);
  end

  // VLAN RAM SLOTS
  // Updates read in A - 1 and write in A + 2, so a missed phase would collide
  // with the command slots.
  assert property (@(posedge clk) disable iff (in_reset) update_am1 |-> phase_q == 2'd3);
  for (genvar c = 0; c < STAT_COLORS; c++) begin : g_color
    assert property (@(posedge clk) disable iff (in_reset)
        update_history[c][3] |-> ram_en[c] && ram_we[c] && (ram_addr[c] == update_row_past[3]));
  end

  // AGGREGATE RAM SLOTS
  assert property (@(posedge clk) disable iff (in_reset)
      pol_stat_result_valid && pol_stat_result_agg_red |->
      32'(pol_stat_result_agg) < NUM_AGGREGATES);
  assert property (@(posedge clk) disable iff (in_reset) agg_update_am1 |-> agg_phase_q == 2'd3);
  assert property (@(posedge clk) disable iff (in_reset) agg_phase_q == phase_q);
  assert property (@(posedge clk) disable iff (in_reset)
      agg_update_history[3] |->
      agg_ram_en && agg_ram_we && (agg_ram_addr == AGG_ROW_W'(agg_index_past[3] >> 1)));

  // COMMAND PROTOCOL
  assert property (@(posedge clk) disable iff (in_reset) csr_stat_cmd_valid |-> !command_pending_q);
  assert property (@(posedge clk) disable iff (in_reset) stat_csr_done |-> command_pending_q);
  assert property (@(posedge clk) disable iff (in_reset) stat_csr_done |=> !command_pending_q);
  assert property (@(posedge clk) disable iff (in_reset)
      csr_stat_cmd_valid && (csr_stat_cmd_table == STAT_GRANT) |->
      32'(csr_stat_cmd_port) < NUM_PORTS);
  assert property (@(posedge clk) disable iff (in_reset)
      csr_stat_cmd_valid && (csr_stat_cmd_table == STAT_AGG) |->
      32'(csr_stat_cmd_row) < NUM_AGGREGATES);
  assert property (@(posedge clk) disable iff (in_reset)
      csr_stat_cmd_valid |-> csr_stat_cmd_table != stat_table_e'(2'd3));
  assert property (@(posedge clk) disable iff (in_reset) stat_csr_init_done |=> stat_csr_init_done);

  // Once the counters are cleared, a per-VLAN or per-aggregate command ends
  // within four cycles of its arrival and a per-ID command within one charge
  // stream and three.
  logic [15:0] busy_cycles_q;
  stat_table_e busy_table_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_cycles_q <= '0;
      busy_table_q  <= STAT_VLAN;
    end else if (csr_stat_cmd_valid) begin
      busy_cycles_q <= 16'd1;
      busy_table_q  <= csr_stat_cmd_table;
    end else if (command_pending_q && stat_csr_init_done && (busy_cycles_q != '1)) begin
      busy_cycles_q <= busy_cycles_q + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (in_reset)
      command_pending_q && (busy_table_q == STAT_VLAN) |-> busy_cycles_q <= 16'd4);
  assert property (@(posedge clk) disable iff (in_reset)
      command_pending_q && (busy_table_q == STAT_GRANT) |-> busy_cycles_q <= 16'd515);
  assert property (@(posedge clk) disable iff (in_reset)
      command_pending_q && (busy_table_q == STAT_AGG) |-> busy_cycles_q <= 16'd4);

  // Exactly one table answers a command, and only its own.
  assert property (@(posedge clk) disable iff (in_reset) $onehot0(
      {vlan_cmd_done, grant_cmd_done, agg_cmd_done}
  ));
  assert property (@(posedge clk) disable iff (in_reset)
      vlan_cmd_done |-> busy_table_q == STAT_VLAN);
  assert property (@(posedge clk) disable iff (in_reset)
      grant_cmd_done |-> busy_table_q == STAT_GRANT);
  assert property (@(posedge clk) disable iff (in_reset) agg_cmd_done |-> busy_table_q == STAT_AGG);

  // COVER POINTS
  for (genvar c = 0; c < STAT_COLORS; c++) begin : g_meet
    cover_command_meets_update :
    cover property (@(posedge clk) disable iff (in_reset)
        command_a1 && update_a1 && (update_vid_a1 == command_vid_a1) &&
        (update_color_a1 == color_e'(c)));
  end
  cover_clear_meets_update :
  cover property (@(posedge clk) disable iff (in_reset)
      command_a1 && command_clear_a1 && update_a1 && (update_vid_a1 == command_vid_a1));
  cover_clear_meets_row_neighbour :
  cover property (@(posedge clk) disable iff (in_reset)
      command_a1 && command_clear_a1 && update_a1 &&
      (update_vid_a1 == (command_vid_a1 ^ VID_W'(1))));
  for (genvar ph = 0; ph < 4; ph++) begin : g_phase
    cover_command_phase :
    cover property (@(posedge clk) disable iff (in_reset)
        csr_stat_cmd_valid && stat_csr_init_done && (phase_q == 2'(ph)));
  end
  cover_agg_command_meets_update :
  cover property (@(posedge clk) disable iff (in_reset)
      agg_command_a1 && agg_update_a1 && (agg_update_index_a1 == agg_command_index_a1));
  cover_agg_clear_meets_update :
  cover property (@(posedge clk) disable iff (in_reset)
      agg_command_a1 && agg_command_clear_a1 && agg_update_a1 &&
      (agg_update_index_a1 == agg_command_index_a1));
  cover_agg_clear_meets_row_neighbour :
  cover property (@(posedge clk) disable iff (in_reset)
      agg_command_a1 && agg_command_clear_a1 && agg_update_a1 &&
      (agg_update_index_a1 == (agg_command_index_a1 ^ AGG_W'(1))));
  cover_all_ports_charge :
  cover property (@(posedge clk) disable iff (in_reset) &tl_stat_charge_valid);
  cover_command_before_init :
  cover property (@(posedge clk) disable iff (in_reset) csr_stat_cmd_valid && !stat_csr_init_done);

endmodule

bind ask_stat ask_stat_check #(
    .NUM_PORTS(NUM_PORTS)
) u_ask_stat_check (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .cls_stat_desc_valid    (cls_stat_desc_valid),
    .cls_stat_desc_drop     (cls_stat_desc.drop),
    .pol_stat_result_valid  (pol_stat_result_valid),
    .tl_stat_charge_valid   (tl_stat_charge_valid),
    .csr_stat_cmd_valid     (csr_stat_cmd_valid),
    .csr_stat_cmd_table     (csr_stat_cmd.table_id),
    .csr_stat_cmd_port      (csr_stat_cmd.row[ALLOC_W+:PORT_W]),
    .stat_csr_done          (stat_csr_done),
    .stat_csr_init_done     (stat_csr_init_done),
    .command_pending_q      (command_pending_q),
    .update_am1             (update_am1),
    .update_color_am1       (update_info_am1.color),
    .update_row_am1         (update_info_am1.vid[VID_W-1:1]),
    .update_a1              (u_vlan.update_a1),
    .update_color_a1        (color_e'(u_vlan.update_ram_a1)),
    .update_vid_a1          (u_vlan.update_index_a1),
    .phase_q                (u_vlan.phase_q),
    .command_a1             (u_vlan.command_a1),
    .command_vid_a1         (u_vlan.command_index_a1),
    .command_clear_a1       (u_vlan.command_clear_a1),
    .ram_we                 (u_vlan.ram_we),
    .ram_en                 (u_vlan.ram_en),
    .ram_addr               (u_vlan.ram_addr),
    .pol_stat_result_agg_red(pol_stat_result.agg_red),
    .pol_stat_result_agg    (pol_stat_result.agg),
    .csr_stat_cmd_row       (csr_stat_cmd.row),
    .vlan_cmd_done          (vlan_cmd_done),
    .grant_cmd_done         (|grant_cmd_done),
    .agg_cmd_done           (agg_cmd_done),
    .agg_update_am1         (agg_update_am1),
    .agg_index_am1          (agg_index_am1),
    .agg_phase_q            (u_agg.phase_q),
    .agg_update_a1          (u_agg.update_a1),
    .agg_update_index_a1    (u_agg.update_index_a1),
    .agg_command_a1         (u_agg.command_a1),
    .agg_command_index_a1   (u_agg.command_index_a1),
    .agg_command_clear_a1   (u_agg.command_clear_a1),
    .agg_ram_en             (u_agg.ram_en[0]),
    .agg_ram_we             (u_agg.ram_we[0]),
    .agg_ram_addr           (u_agg.ram_addr[0])
);
