// Assertions on op timing, RAM phases, forwarding and the table port of ask_pol.
module ask_pol_check
  import ask_pkg::*;
#(
    parameter int unsigned NUM_POLICERS = 4096,
    localparam int unsigned CTX_W = (NUM_POLICERS > 1) ? $clog2(NUM_POLICERS) : 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic     [NOW_W-1:0] timer_pol_now,
    input logic                 cls_pol_op_valid,
    input logic                 pol_qm_result_valid,
    input cfg_req_t             csr_pol_cfg_req,
    input cfg_rsp_t             pol_csr_cfg_rsp,
    input logic                 init_done,
    input logic                 req_ours,
    input logic                 req_open,
    input logic                 issue_valid_s0,
    input logic                 op_valid_s5,
    input logic                 op_valid_s7,
    input logic                 near_fwd_s5,
    input logic     [CTX_W-1:0] issue_policer_s0,
    input logic     [      2:0] issue_fwd_s0,
    input logic                 state_ram_en,
    input logic                 state_ram_we,
    input logic     [CTX_W-1:0] state_ram_addr,
    input logic                 cfg_ram_en,
    input logic                 cfg_ram_we,
    input logic                 config_write_s2,
    input logic                 elapsed_clamped_s2
);

  localparam int unsigned RESULT_LATENCY = 8;
  localparam int unsigned WRITEBACK_AGE = 9;
  localparam int unsigned ACK_BOUND = 14;

  logic [1:0] phase;
  assign phase = timer_pol_now[1:0];

  logic inputs_unused;
  assign inputs_unused = ^{timer_pol_now[NOW_W-1:2], pol_csr_cfg_rsp.init_done, pol_csr_cfg_rsp.error,
                           pol_csr_cfg_rsp.rdata};

  // SAMPLED HISTORY
  // Delayed checks read these registers in place of sequences, $past and $stable, which cost
  // the simulator far more. The reset clears the histories that stand for attempts in flight,
  // as the reset disables those attempts.
  logic     [RESULT_LATENCY:1] op_valid_past;
  logic     [RESULT_LATENCY:1] op_history;
  cfg_req_t                    cfg_req_past;
  logic     [     ACK_BOUND:1] ack_wait;

  always_ff @(posedge clk) begin
    op_valid_past <= {op_valid_past[RESULT_LATENCY-1:1], cls_pol_op_valid};
    cfg_req_past  <= csr_pol_cfg_req;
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
        req_ours && !req_open && init_done
      };
    end
  end

  // FRAME OP TIMING
  assert property (@(posedge clk) disable iff (!rst_n)
      cls_pol_op_valid |-> phase == 2'd2 && init_done);
  assert property (@(posedge clk) disable iff (!rst_n)
      op_history[RESULT_LATENCY] |-> pol_qm_result_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
      pol_qm_result_valid |-> op_valid_past[RESULT_LATENCY]);

  // RAM PHASES
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done && state_ram_en && !state_ram_we |-> !phase[0]);
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done && state_ram_en && state_ram_we |-> phase[0]);
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done && cfg_ram_en && cfg_ram_we |-> phase == 2'd0);
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid_s0 |-> init_done && state_ram_en && !state_ram_we);

  // WRITE-BACK OF EVERY OP
  // Ops issued in the last nine cycles still have a write pending.
  logic [WRITEBACK_AGE:1] pending_valid;
  logic [CTX_W-1:0] pending_policer[WRITEBACK_AGE:1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid <= '0;
    end else begin
      pending_valid <= {pending_valid[WRITEBACK_AGE-1:1], issue_valid_s0};
    end
  end

  always_ff @(posedge clk) begin
    pending_policer[1] <= issue_policer_s0;
    for (int a = 2; a <= WRITEBACK_AGE; a++) begin
      pending_policer[a] <= pending_policer[a-1];
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      init_done && pending_valid[WRITEBACK_AGE] |->
      state_ram_en && state_ram_we && state_ram_addr == pending_policer[WRITEBACK_AGE]);
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done && state_ram_en && state_ram_we |-> pending_valid[WRITEBACK_AGE]);

  // FORWARDING
  // A read of a row with a pending write must take the newest such op.
  logic [2:0] expected_fwd;
  logic       odd_age_match;

  always_comb begin
    expected_fwd  = 3'd0;
    odd_age_match = 1'b0;
    for (int a = WRITEBACK_AGE - 1; a >= 1; a--) begin
      if (pending_valid[a] && (pending_policer[a] == issue_policer_s0)) begin
        if (a % 2 == 1) begin
          odd_age_match = 1'b1;
        end else begin
          expected_fwd = 3'(a / 2);
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid_s0 |-> !odd_age_match && issue_fwd_s0 == expected_fwd);

  // Stage 5 falls on odd cycles, when the history does not shift, and the
  // op two cycles ahead is then in stage 7.
  assert property (@(posedge clk) disable iff (!rst_n) op_valid_s5 |-> phase[0]);
  assert property (@(posedge clk) disable iff (!rst_n) near_fwd_s5 |-> op_valid_s7);

  // CONFIGURATION HANDSHAKE
  assert property (@(posedge clk) disable iff (!rst_n) pol_csr_cfg_rsp.ack |-> req_ours);
  assert property (@(posedge clk) disable iff (!rst_n)
      pol_csr_cfg_rsp.ack |=> !pol_csr_cfg_rsp.ack);
  assert property (@(posedge clk) disable iff (!rst_n)
      req_ours && !pol_csr_cfg_rsp.ack |=>
      csr_pol_cfg_req.valid && (csr_pol_cfg_req == cfg_req_past));
  assert property (@(posedge clk) disable iff (!rst_n) ack_wait[ACK_BOUND] |-> pol_csr_cfg_rsp.ack);

  // COVER POINTS
  localparam logic [2:0] FWD_SLOT_BEHIND = 3'd2;
  localparam logic [2:0] FWD_CYCLE_BEHIND = 3'd1;
  localparam int unsigned SLOT_CYCLES = 4;

  logic frame_fwd_slot;
  logic [2*SLOT_CYCLES:1] frame_fwd_slot_past;
  assign frame_fwd_slot = cls_pol_op_valid && (issue_fwd_s0 == FWD_SLOT_BEHIND);

  always_ff @(posedge clk) begin
    frame_fwd_slot_past <= {frame_fwd_slot_past[2*SLOT_CYCLES-1:1], frame_fwd_slot};
  end

  // The last three ops each forward from the one a slot earlier.
  cover_four_slot_chain :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_fwd_slot && frame_fwd_slot_past[SLOT_CYCLES] && frame_fwd_slot_past[2*SLOT_CYCLES]);

  cover_frame_behind_config :
  cover property (@(posedge clk) disable iff (!rst_n)
      cls_pol_op_valid && (issue_fwd_s0 == FWD_CYCLE_BEHIND) && config_write_s2);

  cover_elapsed_clamped :
  cover property (@(posedge clk) disable iff (!rst_n) elapsed_clamped_s2);

endmodule

bind ask_pol ask_pol_check #(
    .NUM_POLICERS(NUM_POLICERS)
) u_ask_pol_check (
    .issue_fwd_s0(3'(issue_fwd_s0)),
    .op_valid_s5(op_valid_s[5]),
    .op_valid_s7(op_valid_s[7]),
    .near_fwd_s5(op_valid_s[5] && (op_tag_s[5].fwd == FWD_AGE2)),
    .config_write_s2(op_valid_s[2] && (op_tag_s[2].kind == OP_CFG_WRITE)),
    .elapsed_clamped_s2(op_valid_s[2] && (elapsed_raw_s2 > ELAPSED_MAX)),
    .*
);
