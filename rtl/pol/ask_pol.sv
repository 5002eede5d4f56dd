// trTCM policer with a VLAN lane and an aggregate lane decided together.
module ask_pol
  import ask_pkg::*;
#(
    parameter int unsigned NUM_POLICERS   = 4096,
    parameter int unsigned NUM_AGGREGATES = MAX_AGGREGATES
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic        [NOW_W-1:0] timer_pol_now,
    input  logic                    cls_pol_op_valid,
    input  pol_op_t                 cls_pol_op,
    output logic                    pol_qm_result_valid,
    output pol_result_t             pol_qm_result,
    input  cfg_req_t                csr_pol_cfg_req,
    output cfg_rsp_t                pol_csr_cfg_rsp
);

  localparam int unsigned POL_CTX_W = (NUM_POLICERS > 1) ? $clog2(NUM_POLICERS) : 1;
  localparam int unsigned AGG_CTX_W = (NUM_AGGREGATES > 1) ? $clog2(NUM_AGGREGATES) : 1;
  localparam int unsigned VLAN_NOTE_W = AGG_W + 1;

  typedef struct packed {
    logic dei;
    logic [AGG_W-1:0] agg;
  } vlan_note_t;

  // FRAME ISSUE
  logic       agg_frame_valid;
  vlan_note_t vlan_note;

  assign agg_frame_valid = cls_pol_op_valid && cls_pol_op.aggregate;
  assign vlan_note = '{dei: cls_pol_op.dei, agg: cls_pol_op.agg};

  // VLAN LANE
  cfg_rsp_t   vlan_rsp;
  logic       vlan_frame_s7;
  vlan_note_t vlan_note_s7;
  logic       vlan_short_c_s7;
  logic       vlan_short_p_s7;
  logic       vlan_aware_s7;
  logic       vlan_red_drop_s7;
  color_e     vlan_debit_s7;

  ask_pol_lane #(
      .NUM_CONTEXTS(NUM_POLICERS),
      .CFG_TABLE   (TBL_POL_CFG),
      .STATE_TABLE (TBL_POL_STATE),
      .NOTE_W      (VLAN_NOTE_W)
  ) u_vlan (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .timer_lane_now        (timer_pol_now),
      .pol_lane_frame_valid  (cls_pol_op_valid),
      .pol_lane_frame_context(cls_pol_op.policer[POL_CTX_W-1:0]),
      .pol_lane_frame_length (cls_pol_op.length),
      .pol_lane_frame_note   (vlan_note),
      .pol_lane_debit_s7     (vlan_debit_s7),
      .lane_pol_frame_s7     (vlan_frame_s7),
      .lane_pol_note_s7      (vlan_note_s7),
      .lane_pol_short_c_s7   (vlan_short_c_s7),
      .lane_pol_short_p_s7   (vlan_short_p_s7),
      .lane_pol_flag_s7      (vlan_aware_s7),
      .lane_pol_red_drop_s7  (vlan_red_drop_s7),
      .csr_lane_cfg_req      (csr_pol_cfg_req),
      .lane_pol_cfg_rsp      (vlan_rsp)
  );

  // AGGREGATE LANE
  cfg_rsp_t agg_rsp;
  logic     agg_frame_s7;
  logic     agg_note_unused;
  logic     agg_short_c_s7;
  logic     agg_short_p_s7;
  logic     agg_enable_s7;
  logic     agg_red_drop_s7;
  color_e   agg_debit_s7;

  ask_pol_lane #(
      .NUM_CONTEXTS(NUM_AGGREGATES),
      .CFG_TABLE   (TBL_AGG_CFG),
      .STATE_TABLE (TBL_AGG_STATE),
      .NOTE_W      (1)
  ) u_agg (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .timer_lane_now        (timer_pol_now),
      .pol_lane_frame_valid  (agg_frame_valid),
      .pol_lane_frame_context(cls_pol_op.agg[AGG_CTX_W-1:0]),
      .pol_lane_frame_length (cls_pol_op.length),
      .pol_lane_frame_note   (1'b0),
      .pol_lane_debit_s7     (agg_debit_s7),
      .lane_pol_frame_s7     (agg_frame_s7),
      .lane_pol_note_s7      (agg_note_unused),
      .lane_pol_short_c_s7   (agg_short_c_s7),
      .lane_pol_short_p_s7   (agg_short_p_s7),
      .lane_pol_flag_s7      (agg_enable_s7),
      .lane_pol_red_drop_s7  (agg_red_drop_s7),
      .csr_lane_cfg_req      (csr_pol_cfg_req),
      .lane_pol_cfg_rsp      (agg_rsp)
  );

  // STAGE 7 DECISION
  // Both lanes issue a frame in the same cycle, so their stage 7 holds the
  // same frame. The debit colors go back into the lanes' stage 7 and so reach
  // their forwarding muxes in the same cycle.
  color_e vlan_color_s7;  // c1
  color_e entry_color_s7;  // e
  color_e agg_color_s7;  // c2
  color_e final_color_s7;  // f
  logic   agg_taken_s7;
  logic   drop_s7;
  logic   agg_red_s7;

  always_comb begin
    if (vlan_short_p_s7) begin
      vlan_color_s7 = COLOR_RED;
    end else if (vlan_short_c_s7 || (vlan_aware_s7 && vlan_note_s7.dei)) begin
      vlan_color_s7 = COLOR_YELLOW;
    end else begin
      vlan_color_s7 = COLOR_GREEN;
    end
  end

  // Re-marked traffic still spends the aggregate's peak bucket
  assign entry_color_s7 = (vlan_color_s7 == COLOR_RED && !vlan_red_drop_s7) ? COLOR_YELLOW :
      vlan_color_s7;

  assign agg_taken_s7 = agg_frame_s7 && agg_enable_s7;

  always_comb begin
    agg_color_s7 = entry_color_s7;
    if (agg_taken_s7) begin
      if (entry_color_s7 == COLOR_RED || agg_short_p_s7) begin
        agg_color_s7 = COLOR_RED;
      end else if (entry_color_s7 == COLOR_YELLOW || agg_short_c_s7) begin
        agg_color_s7 = COLOR_YELLOW;
      end else begin
        agg_color_s7 = COLOR_GREEN;
      end
    end
  end

  assign final_color_s7 = (agg_color_s7 > vlan_color_s7) ? agg_color_s7 : vlan_color_s7;

  assign vlan_debit_s7 = final_color_s7;
  assign agg_debit_s7 = agg_taken_s7 ? agg_color_s7 : COLOR_RED;

  assign drop_s7 = (vlan_color_s7 == COLOR_RED && vlan_red_drop_s7) ||
      (agg_taken_s7 && agg_color_s7 == COLOR_RED && agg_red_drop_s7);
  assign agg_red_s7 = agg_taken_s7 && (agg_color_s7 == COLOR_RED) && (entry_color_s7 != COLOR_RED);

  // STAGE 8 RESULT
  logic        result_valid_s8;
  pol_result_t result_s8;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_s8 <= 1'b0;
    end else begin
      result_valid_s8 <= vlan_frame_s7;
    end
  end

  always_ff @(posedge clk) begin
    if (vlan_frame_s7) begin
      result_s8.color <= final_color_s7;
      result_s8.drop <= drop_s7;
      result_s8.agg_red <= agg_red_s7;
      result_s8.agg <= vlan_note_s7.agg;
    end
  end

  assign pol_qm_result_valid = result_valid_s8;
  assign pol_qm_result = result_s8;

  // TABLE RESPONSE
  // Only one request is on the bus at a time, and its table names one lane.
  assign pol_csr_cfg_rsp.init_done = vlan_rsp.init_done && agg_rsp.init_done;
  assign pol_csr_cfg_rsp.ack = vlan_rsp.ack || agg_rsp.ack;
  assign pol_csr_cfg_rsp.error = vlan_rsp.error || agg_rsp.error;
  assign pol_csr_cfg_rsp.rdata = agg_rsp.ack ? agg_rsp.rdata : vlan_rsp.rdata;

endmodule
