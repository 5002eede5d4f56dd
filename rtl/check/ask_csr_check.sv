// Assertions on the AXI4-Lite slave, the configuration bus and the commit replay of ask_csr.
module ask_csr_check
  import ask_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4
) (
    input logic clk,
    input logic rst_n,

    input logic s_axil_awready,

    input logic       s_axil_wready,
    input logic [1:0] s_axil_bresp,
    input logic       s_axil_bvalid,
    input logic       s_axil_bready,

    input logic                      s_axil_arvalid,
    input logic                      s_axil_arready,
    input logic     [          31:0] s_axil_rdata,
    input logic     [           1:0] s_axil_rresp,
    input logic                      s_axil_rvalid,
    input logic                      s_axil_rready,
    input cfg_req_t                  csr_all_cfg_req,
    input cfg_rsp_t [NUM_OWNERS-1:0] unit_csr_cfg_rsp,
    input logic                      write_fire,
    input logic                      command_pending,

    input logic                          timer_csr_frame_start,
    input logic      [FRAME_CYCLE_W-1:0] timer_csr_frame_cycle,
    input logic                          csr_all_pass_start,
    input logic                          write_error,
    input logic                          write_exempt,
    input logic                          table_busy,
    input logic                          commit_pending,
    input logic      [              8:0] commit_rows,
    input cfg_req_t                      commit_replay,
    input logic                          replay_slot_end,
    input logic                          replay_copy,
    input logic                          replay_front_end,
    input logic                          replay_back_run,
    input logic      [              8:0] replay_front_rows,
    input logic                          commit_write_hold,
    input logic      [             15:0] write_addr,
    input logic                          write_data_low,
    input logic                          table_data_write,
    input logic                          table_command_valid,
    input logic                          commit_arm,
    input logic                          csr_stat_cmd_valid,
    input stat_cmd_t                     csr_stat_cmd
);

  localparam logic [FRAME_CYCLE_W-1:0] LAST_FRAME_CYCLE = FRAME_CYCLE_W'(FRAME_CYCLES - 1);
  localparam logic [15:0] ADDR_COMMIT = 16'h0028;
  localparam logic [15:0] ADDR_TBL_DATA0 = 16'h0040;
  localparam logic [15:0] ADDR_TBL_DATA3 = 16'h004C;
  localparam logic [15:0] ADDR_TBL_CMD = 16'h0054;
  localparam int unsigned AGGREGATES = TERMS_PER_PORT * NUM_PORTS;

  // PAST VALUES
  // The previous cycle's values are kept in local registers in place of $past and $stable, which
  // cost the simulator far more. They only sample, so they have no reset.
  logic       [            1:0] bresp_q;
  logic       [           31:0] rdata_q;
  logic       [            1:0] rresp_q;
  logic                         in_reset_q;
  cfg_req_t                     cfg_req_q;
  cfg_table_e                   replay_table_q;
  logic       [CFG_INDEX_W-1:0] replay_index_q;
  logic       [ CFG_DATA_W-1:0] replay_data_q;
  logic       [            8:0] commit_rows_q;
  logic                         front_end_q;

  always_ff @(posedge clk) begin
    bresp_q <= s_axil_bresp;
    rdata_q <= s_axil_rdata;
    rresp_q <= s_axil_rresp;
    in_reset_q <= !rst_n;
    cfg_req_q <= csr_all_cfg_req;
    replay_table_q <= commit_replay.table_id;
    replay_index_q <= commit_replay.index;
    replay_data_q <= commit_replay.data;
    commit_rows_q <= commit_rows;
    front_end_q <= replay_front_end;
  end

  // RESPONSE CHANNELS HOLD UNTIL TAKEN
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && (s_axil_bresp == bresp_q));
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=>
      s_axil_rvalid && (s_axil_rdata == rdata_q) && (s_axil_rresp == rresp_q));

  // ONE WRITE AND ONE READ OUTSTANDING
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> !s_axil_awready);
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> !s_axil_wready);
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> !s_axil_arready);

  // NO TRANSFER IN RESET
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);

  assert property (@(posedge clk) !rst_n && in_reset_q |-> !s_axil_bvalid && !s_axil_rvalid);

  // CONFIGURATION REQUEST HOLDS UNTIL ACKNOWLEDGED
  logic any_ack;
  always_comb begin
    any_ack = 1'b0;
    for (int o = 0; o < NUM_OWNERS; o++) begin
      any_ack |= unit_csr_cfg_rsp[o].ack;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      csr_all_cfg_req.valid && !any_ack |=>
      csr_all_cfg_req.valid && (csr_all_cfg_req == cfg_req_q));

  for (genvar o = 0; o < NUM_OWNERS; o++) begin : g_owner
    assert property (@(posedge clk) disable iff (!rst_n)
        unit_csr_cfg_rsp[o].ack |-> csr_all_cfg_req.valid);
    assert property (@(posedge clk) disable iff (!rst_n)
        unit_csr_cfg_rsp[o].ack |=> !unit_csr_cfg_rsp[o].ack);
  end

  // Only one owner answers a request
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {
        unit_csr_cfg_rsp[7].ack,
        unit_csr_cfg_rsp[6].ack,
        unit_csr_cfg_rsp[5].ack,
        unit_csr_cfg_rsp[4].ack,
        unit_csr_cfg_rsp[3].ack,
        unit_csr_cfg_rsp[2].ack,
        unit_csr_cfg_rsp[1].ack,
        unit_csr_cfg_rsp[0].ack
      }
  ));

  // REPLAY
  // A replayed row is acknowledged and off the bus by the next W, and the last one by W_n.
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_slot_end |-> !csr_all_cfg_req.valid && !command_pending && !table_busy);
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_replay.valid |=> (csr_all_cfg_req.valid || command_pending) && csr_all_cfg_req.write &&
      (csr_all_cfg_req.table_id == replay_table_q) &&
      (csr_all_cfg_req.index == replay_index_q) && (csr_all_cfg_req.data == replay_data_q));
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_replay.valid |-> commit_pending && commit_replay.write);
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_replay.valid |=> commit_rows == commit_rows_q - 1'b1);
  assert property (@(posedge clk) disable iff (!rst_n) commit_rows <= 9'd256);
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_copy |-> timer_csr_frame_cycle == LAST_FRAME_CYCLE);

  // No write lands while a reciprocal is computed, and no policer or aggregate row runs ahead of
  // the pass.
  logic replay_beside_pass;
  assign replay_beside_pass = commit_replay.table_id inside {TBL_POL_CFG, TBL_AGG_CFG};

  assert property (@(posedge clk) disable iff (!rst_n) commit_write_hold |-> !write_fire);
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_replay.valid && replay_beside_pass |-> replay_back_run || replay_front_end);
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_replay.valid && !replay_beside_pass |-> !replay_back_run);
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_replay.valid |-> commit_replay.table_id inside {TBL_POL_CFG, TBL_PROFILE,
                                                             TBL_GROUP_SCALE, TBL_TERMINAL,
                                                             TBL_AGG_CFG});

  // STAGED AND READ-ONLY TABLES ON THE BUS
  // A write of a staged table reaches its owner only from the replay of an apply.
  logic request_staged_write;
  logic request_read_only_write;

  assign request_staged_write = csr_all_cfg_req.valid && csr_all_cfg_req.write &&
      (csr_all_cfg_req.table_id inside {TBL_POL_CFG, TBL_PROFILE, TBL_GROUP_SCALE, TBL_TERMINAL,
                                        TBL_AGG_CFG});
  assign request_read_only_write = csr_all_cfg_req.valid && csr_all_cfg_req.write &&
      (csr_all_cfg_req.table_id inside {TBL_DEMAND, TBL_QUEUE_DEPTH, TBL_GROUP_DEPTH,
                                        TBL_POL_STATE, TBL_AGG_STATE});

  assert property (@(posedge clk) disable iff (!rst_n) request_staged_write |-> commit_pending);
  assert property (@(posedge clk) disable iff (!rst_n) !request_read_only_write);

  // AGGREGATE ROWS IN RANGE
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_all_cfg_req.valid && (csr_all_cfg_req.table_id inside {TBL_AGG_CFG, TBL_AGG_STATE}) |->
      32'(csr_all_cfg_req.index) < AGGREGATES);

  // COUNTER COMMANDS
  logic stat_clear_unused;
  assign stat_clear_unused = csr_stat_cmd.clear;

  assert property (@(posedge clk) disable iff (!rst_n)
      csr_stat_cmd_valid |-> csr_stat_cmd.table_id inside {STAT_VLAN, STAT_GRANT, STAT_AGG});
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_stat_cmd_valid && (csr_stat_cmd.table_id == STAT_AGG) |->
      32'(csr_stat_cmd.row) < AGGREGATES);

  // The strobes decoded on their own agree with the write decode
  assert property (@(posedge clk) disable iff (!rst_n)
      table_data_write == (write_fire && !write_error && (write_addr >= ADDR_TBL_DATA0) &&
      (write_addr <= ADDR_TBL_DATA3)));
  assert property (@(posedge clk) disable iff (!rst_n)
      table_command_valid == (write_fire && !write_error && (write_addr == ADDR_TBL_CMD)));
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_arm == (write_fire && !write_error && (write_addr == ADDR_COMMIT) && write_data_low));

  // Only the interrupt and counter window registers are written while a commit is pending
  assert property (@(posedge clk) disable iff (!rst_n)
      write_fire && commit_pending && !write_exempt |-> write_error);

  // PASS START ONCE PER FRAME
  logic pass_seen_q;  // a pass has started in this frame before this cycle
  logic rows_at_apply_q;  // the apply of this frame replays rows ahead of the pass

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_seen_q <= 1'b0;
      rows_at_apply_q <= 1'b0;
    end else begin
      if (timer_csr_frame_cycle == LAST_FRAME_CYCLE) begin
        pass_seen_q <= 1'b0;
      end else if (csr_all_pass_start) begin
        pass_seen_q <= 1'b1;
      end
      if (replay_copy) begin
        rows_at_apply_q <= replay_front_rows != '0;
      end else if (timer_csr_frame_cycle == LAST_FRAME_CYCLE) begin
        rows_at_apply_q <= 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) csr_all_pass_start |-> !pass_seen_q);
  assert property (@(posedge clk) disable iff (!rst_n)
      timer_csr_frame_cycle == LAST_FRAME_CYCLE |-> pass_seen_q);
  assert property (@(posedge clk) disable iff (!rst_n)
      timer_csr_frame_start |-> csr_all_pass_start == !rows_at_apply_q);
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_all_pass_start && !timer_csr_frame_start |-> front_end_q && rows_at_apply_q);

  // COVER POINTS
  logic command_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_pending_q <= 1'b0;
    end else begin
      command_pending_q <= command_pending;
    end
  end

  cover_command_before_init :
  cover property (@(posedge clk) disable iff (!rst_n) command_pending && !command_pending_q);

  logic replay_policer_q;  // the last replayed row was a policer row

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_policer_q <= 1'b0;
    end else if (commit_replay.valid) begin
      replay_policer_q <= commit_replay.table_id == TBL_POL_CFG;
    end
  end

  cover_replay_aggregate_after_policer :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit_replay.valid && (commit_replay.table_id == TBL_AGG_CFG) && replay_policer_q);
  cover_stat_aggregate :
  cover property (@(posedge clk) disable iff (!rst_n)
      csr_stat_cmd_valid && (csr_stat_cmd.table_id == STAT_AGG));

  cover_replay_scale_row :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit_replay.valid && (commit_replay.table_id == TBL_GROUP_SCALE));
  cover_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) commit_rows == 9'd256);
  cover_pass_after_replay :
  cover property (@(posedge clk) disable iff (!rst_n) csr_all_pass_start && !timer_csr_frame_start);

  cover_read_with_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_fire && s_axil_arvalid && s_axil_arready);

endmodule

bind ask_csr ask_csr_check #(
    .NUM_PORTS(NUM_PORTS)
) u_ask_csr_check (
    .*,
    .write_data_low   (write_data[0]),
    .replay_slot_end  (u_commit.slot_end),
    .replay_copy      (u_commit.copy_q),
    .replay_front_end (u_commit.front_end),
    .replay_back_run  (u_commit.back_run_q),
    .replay_front_rows(u_commit.rows_front_q)
);
