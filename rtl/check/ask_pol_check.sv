// Assertions on op timing, RAM phases, forwarding, lane lockstep and the table port of ask_pol.
module ask_pol_check
  import ask_pkg::*;
#(
    parameter int unsigned NUM_POLICERS = 4096,
    parameter int unsigned NUM_AGGREGATES = MAX_AGGREGATES,
    localparam int unsigned POL_CTX_W = (NUM_POLICERS > 1) ? $clog2(NUM_POLICERS) : 1,
    localparam int unsigned CTX_W = POL_CTX_W,  // never fewer policers than aggregates
    localparam int unsigned LANES = 2  // 0 VLAN, 1 aggregate
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic        [NOW_W-1:0]            timer_pol_now,
    input logic                               cls_pol_op_valid,
    input pol_op_t                            cls_pol_op,
    input logic                               pol_qm_result_valid,
    input pol_result_t                        pol_qm_result,
    input cfg_req_t                           csr_pol_cfg_req,
    input cfg_rsp_t                           pol_csr_cfg_rsp,
    input logic                               agg_taken_s7,
    input logic        [AGG_W-1:0]            vlan_agg_s7,
    input logic        [LANES-1:0]            frame_issue,
    input logic        [LANES-1:0]            init_done,
    input logic        [LANES-1:0]            req_ours,
    input logic        [LANES-1:0]            req_open,
    input logic        [LANES-1:0]            lane_ack,
    input logic        [LANES-1:0]            issue_valid_s0,
    input logic        [LANES-1:0]            op_valid_s5,
    input logic        [LANES-1:0]            op_valid_s7,
    input logic        [LANES-1:0]            near_fwd_s5,
    input logic        [LANES-1:0][CTX_W-1:0] issue_context_s0,
    input logic        [LANES-1:0][      2:0] issue_fwd_s0,
    input logic        [LANES-1:0]            state_ram_en,
    input logic        [LANES-1:0]            state_ram_we,
    input logic        [LANES-1:0][CTX_W-1:0] state_ram_addr,
    input logic        [LANES-1:0]            cfg_ram_en,
    input logic        [LANES-1:0]            cfg_ram_we,
    input logic        [LANES-1:0]            frame_s7,
    input logic        [CTX_W-1:0]            agg_context_s7,
    input logic        [LANES-1:0][      1:0] debit_s7,
    input logic        [LANES-1:0]            short_c_s7,
    input logic        [LANES-1:0]            short_p_s7,
    input logic                               config_write_s2,
    input logic                               elapsed_clamped_s2
);

  localparam int unsigned RESULT_LATENCY = 8;
  localparam int unsigned DECISION_AGE = 7;
  localparam int unsigned WRITEBACK_AGE = 9;
  localparam int unsigned ACK_BOUND = 14;
  localparam logic [1:0] GREEN = 2'(COLOR_GREEN);
  localparam logic [1:0] RED = 2'(COLOR_RED);

  logic [1:0] phase;
  assign phase = timer_pol_now[1:0];

  logic inputs_unused;
  assign inputs_unused = ^{timer_pol_now[NOW_W-1:2], pol_csr_cfg_rsp.init_done, pol_csr_cfg_rsp.error,
                           pol_csr_cfg_rsp.rdata, cls_pol_op.policer, cls_pol_op.length,
                           cls_pol_op.dei, pol_qm_result.color, pol_qm_result.drop,
                           pol_qm_result.agg_red};

  logic req_any;
  logic open_any;
  assign req_any  = |req_ours;
  assign open_any = |req_open;

  // SAMPLED HISTORY
  // Delayed checks read these registers in place of sequences, $past and $stable, which cost
  // the simulator far more. The reset clears the histories that stand for attempts in flight,
  // as the reset disables those attempts.
  logic     [RESULT_LATENCY:1]            op_valid_past;
  logic     [RESULT_LATENCY:1]            op_history;
  logic     [RESULT_LATENCY:1]            aggregate_past;
  logic     [RESULT_LATENCY:1][AGG_W-1:0] agg_past;
  cfg_req_t                               cfg_req_past;
  logic     [     ACK_BOUND:1]            ack_wait;

  always_ff @(posedge clk) begin
    op_valid_past <= {op_valid_past[RESULT_LATENCY-1:1], cls_pol_op_valid};
    aggregate_past <= {aggregate_past[RESULT_LATENCY-1:1], cls_pol_op.aggregate};
    agg_past <= {agg_past[RESULT_LATENCY-1:1], cls_pol_op.agg};
    cfg_req_past <= csr_pol_cfg_req;
  end

  // Bit k of the ack wait is a request that began k cycles ago and has had no ack since.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_history <= '0;
      ack_wait   <= '0;
    end else begin
      op_history <= {op_history[RESULT_LATENCY-1:1], cls_pol_op_valid};
      ack_wait <= {
        ack_wait[ACK_BOUND-1:1] & {(ACK_BOUND - 1) {!pol_csr_cfg_rsp.ack}},
        req_any && !open_any && &init_done
      };
    end
  end

  // FRAME OP TIMING
  assert property (@(posedge clk) disable iff (!rst_n)
      cls_pol_op_valid |-> phase == 2'd2 && &init_done);
  assert property (@(posedge clk) disable iff (!rst_n)
      op_history[RESULT_LATENCY] |-> pol_qm_result_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
      pol_qm_result_valid |-> op_valid_past[RESULT_LATENCY]);
  assert property (@(posedge clk) disable iff (!rst_n)
      pol_qm_result_valid |-> pol_qm_result.agg == agg_past[RESULT_LATENCY]);

  // LANE LOCKSTEP
  // The aggregate lane issues with the VLAN lane when the frame names its aggregate, and both
  // lanes then hold that frame in stage 7, the aggregate lane at the frame's aggregate.
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_issue[1] |-> frame_issue[0] && cls_pol_op.aggregate &&
      ({1'b0, cls_pol_op.agg} < (AGG_W + 1)'(NUM_AGGREGATES)));
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_s7[0] == (init_done[0] && op_history[DECISION_AGE]));
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_s7[1] == (frame_s7[0] && aggregate_past[DECISION_AGE]));
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_s7[0] |-> vlan_agg_s7 == agg_past[DECISION_AGE]);
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_s7[1] |-> agg_context_s7 == CTX_W'(agg_past[DECISION_AGE]));
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_s7[1] && !agg_taken_s7 |-> debit_s7[1] == RED);
  assert property (@(posedge clk) disable iff (!rst_n)
      pol_qm_result_valid && pol_qm_result.agg_red |-> aggregate_past[RESULT_LATENCY]);

  // TABLE PORT
  // One lane answers each request, once, within the bound, while the request is held.
  assert property (@(posedge clk) disable iff (!rst_n) !(lane_ack[0] && lane_ack[1]));
  assert property (@(posedge clk) disable iff (!rst_n) !(req_ours[0] && req_ours[1]));
  assert property (@(posedge clk) disable iff (!rst_n) pol_csr_cfg_rsp.ack |-> req_any);
  assert property (@(posedge clk) disable iff (!rst_n)
      pol_csr_cfg_rsp.ack |=> !pol_csr_cfg_rsp.ack);
  assert property (@(posedge clk) disable iff (!rst_n)
      req_any && !pol_csr_cfg_rsp.ack |=>
      csr_pol_cfg_req.valid && (csr_pol_cfg_req == cfg_req_past));
  assert property (@(posedge clk) disable iff (!rst_n) ack_wait[ACK_BOUND] |-> pol_csr_cfg_rsp.ack);

  // PER LANE
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    // RAM phases
    assert property (@(posedge clk) disable iff (!rst_n)
        init_done[lane] && state_ram_en[lane] && !state_ram_we[lane] |-> !phase[0]);
    assert property (@(posedge clk) disable iff (!rst_n)
        init_done[lane] && state_ram_en[lane] && state_ram_we[lane] |-> phase[0]);
    assert property (@(posedge clk) disable iff (!rst_n)
        init_done[lane] && cfg_ram_en[lane] && cfg_ram_we[lane] |-> phase == 2'd0);
    assert property (@(posedge clk) disable iff (!rst_n)
        issue_valid_s0[lane] |-> init_done[lane] && state_ram_en[lane] && !state_ram_we[lane]);

    // Write-back of every op
    // Ops issued in the last nine cycles still have a write pending.
    logic [WRITEBACK_AGE:1] pending_valid;
    logic [CTX_W-1:0] pending_context[WRITEBACK_AGE:1];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_valid <= '0;
      end else begin
        pending_valid <= {pending_valid[WRITEBACK_AGE-1:1], issue_valid_s0[lane]};
      end
    end

    always_ff @(posedge clk) begin
      pending_context[1] <= issue_context_s0[lane];
      for (int a = 2; a <= WRITEBACK_AGE; a++) begin
        pending_context[a] <= pending_context[a-1];
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        init_done[lane] && pending_valid[WRITEBACK_AGE] |->
        state_ram_en[lane] && state_ram_we[lane] &&
        state_ram_addr[lane] == pending_context[WRITEBACK_AGE]);
    assert property (@(posedge clk) disable iff (!rst_n)
        init_done[lane] && state_ram_en[lane] && state_ram_we[lane] |->
        pending_valid[WRITEBACK_AGE]);

    // Forwarding
    // A read of a row with a pending write must take the newest such op.
    logic [2:0] expected_fwd;
    logic       odd_age_match;

    always_comb begin
      expected_fwd  = 3'd0;
      odd_age_match = 1'b0;
      for (int a = WRITEBACK_AGE - 1; a >= 1; a--) begin
        if (pending_valid[a] && (pending_context[a] == issue_context_s0[lane])) begin
          if (a % 2 == 1) begin
            odd_age_match = 1'b1;
          end else begin
            expected_fwd = 3'(a / 2);
          end
        end
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        issue_valid_s0[lane] |-> !odd_age_match && issue_fwd_s0[lane] == expected_fwd);

    // Stage 5 falls on odd cycles, when the history does not shift, and the
    // op two cycles ahead is then in stage 7.
    assert property (@(posedge clk) disable iff (!rst_n) op_valid_s5[lane] |-> phase[0]);
    assert property (@(posedge clk) disable iff (!rst_n) near_fwd_s5[lane] |-> op_valid_s7[lane]);

    // Debit never below zero
    assert property (@(posedge clk) disable iff (!rst_n)
        frame_s7[lane] && debit_s7[lane] != RED |-> !short_p_s7[lane]);
    assert property (@(posedge clk) disable iff (!rst_n)
        frame_s7[lane] && debit_s7[lane] == GREEN |-> !short_c_s7[lane]);
  end

  // COVER POINTS
  localparam logic [2:0] FWD_SLOT_BEHIND = 3'd2;
  localparam logic [2:0] FWD_CYCLE_BEHIND = 3'd1;
  localparam int unsigned SLOT_CYCLES = 4;

  logic frame_fwd_slot;
  logic [2*SLOT_CYCLES:1] frame_fwd_slot_past;
  assign frame_fwd_slot = cls_pol_op_valid && (issue_fwd_s0[0] == FWD_SLOT_BEHIND);

  always_ff @(posedge clk) begin
    frame_fwd_slot_past <= {frame_fwd_slot_past[2*SLOT_CYCLES-1:1], frame_fwd_slot};
  end

  // The last three ops each forward from the one a slot earlier.
  cover_four_slot_chain :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_fwd_slot && frame_fwd_slot_past[SLOT_CYCLES] && frame_fwd_slot_past[2*SLOT_CYCLES]);

  cover_frame_behind_config :
  cover property (@(posedge clk) disable iff (!rst_n)
      cls_pol_op_valid && (issue_fwd_s0[0] == FWD_CYCLE_BEHIND) && config_write_s2);

  cover_elapsed_clamped :
  cover property (@(posedge clk) disable iff (!rst_n) elapsed_clamped_s2);

endmodule

// The checker reads both lanes' internals through the lane instances.
bind ask_pol ask_pol_check #(
    .NUM_POLICERS  (NUM_POLICERS),
    .NUM_AGGREGATES(NUM_AGGREGATES)
) u_ask_pol_check (
    .agg_taken_s7(agg_taken_s7),
    .vlan_agg_s7(vlan_note_s7.agg),
    .frame_issue({u_agg.frame_issue, u_vlan.frame_issue}),
    .init_done({u_agg.init_done, u_vlan.init_done}),
    .req_ours({u_agg.req_ours, u_vlan.req_ours}),
    .req_open({u_agg.req_open, u_vlan.req_open}),
    .lane_ack({agg_rsp.ack, vlan_rsp.ack}),
    .issue_valid_s0({u_agg.issue_valid_s0, u_vlan.issue_valid_s0}),
    .op_valid_s5({u_agg.op_valid_s[5], u_vlan.op_valid_s[5]}),
    .op_valid_s7({u_agg.op_valid_s[7], u_vlan.op_valid_s[7]}),
    .near_fwd_s5({
      u_agg.op_valid_s[5] && (3'(u_agg.op_tag_s[5].fwd) == 3'd1),
      u_vlan.op_valid_s[5] && (3'(u_vlan.op_tag_s[5].fwd) == 3'd1)
    }),
    .issue_context_s0({POL_CTX_W'(u_agg.issue_context_s0), POL_CTX_W'(u_vlan.issue_context_s0)}),
    .issue_fwd_s0({3'(u_agg.issue_fwd_s0), 3'(u_vlan.issue_fwd_s0)}),
    .state_ram_en({u_agg.state_ram_en, u_vlan.state_ram_en}),
    .state_ram_we({u_agg.state_ram_we, u_vlan.state_ram_we}),
    .state_ram_addr({POL_CTX_W'(u_agg.state_ram_addr), POL_CTX_W'(u_vlan.state_ram_addr)}),
    .cfg_ram_en({u_agg.cfg_ram_en, u_vlan.cfg_ram_en}),
    .cfg_ram_we({u_agg.cfg_ram_we, u_vlan.cfg_ram_we}),
    .frame_s7({agg_frame_s7, vlan_frame_s7}),
    .agg_context_s7(POL_CTX_W'(u_agg.op_tag_s[7].ctx)),
    .debit_s7({2'(agg_debit_s7), 2'(vlan_debit_s7)}),
    .short_c_s7({agg_short_c_s7, vlan_short_c_s7}),
    .short_p_s7({agg_short_p_s7, vlan_short_p_s7}),
    .config_write_s2(u_vlan.op_valid_s[2] && (3'(u_vlan.op_tag_s[2].kind) == 3'd2)),
    .elapsed_clamped_s2(u_vlan.op_valid_s[2] && (u_vlan.elapsed_raw_s2 > (NOW_W'(1) << (NOW_W - 1)))),
    .*
);
