// Assertions on the frame slots, lookups and table port of ask_cls.
module ask_cls_check
  import ask_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic      [    NOW_W-1:0] timer_cls_now,
    input logic      [NUM_PORTS-1:0] ing_cls_desc_valid,
    input logic      [NUM_PORTS-1:0] hold_pending,
    input logic      [NUM_PORTS-1:0] slot_port_now,
    input logic                      slot_phase_now,
    input logic                      lookup_valid_s0,
    input logic                      init_done,
    input logic                      cfg_go,
    input logic                      cfg_open,
    input logic                      cfg_bad_policer,
    input logic                      cfg_refused,
    input logic                      vlan_ram_we,
    input logic                      cls_pol_op_valid,
    input logic                      cls_qm_desc_valid,
    input cls_desc_t                 cls_qm_desc,
    input logic                      cls_csr_vlan_invalid,
    input cfg_req_t                  csr_cls_cfg_req,
    input cfg_rsp_t                  cls_csr_cfg_rsp
);

  localparam int unsigned ACK_BOUND = 8;

  logic inputs_unused;
  assign inputs_unused = ^{timer_cls_now[NOW_W-1:2], cls_csr_cfg_rsp.init_done,
                           cls_csr_cfg_rsp.rdata, cls_qm_desc[$bits(
      cls_desc_t
  )-2:0]};

  logic req_vlan;
  assign req_vlan = csr_cls_cfg_req.valid && (csr_cls_cfg_req.table_id == TBL_VLAN);

  // PAST VALUES
  // The previous cycles' values are kept in local registers in place of $past and $stable, which
  // cost the simulator far more. They only sample, so they have no reset.
  logic     [1:0] lookup_history_q;
  cfg_req_t       cfg_req_q;

  always_ff @(posedge clk) begin
    lookup_history_q <= {lookup_history_q[0], lookup_valid_s0};
    cfg_req_q <= csr_cls_cfg_req;
  end

  // ONE DESCRIPTOR WAITS PER PORT
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assert property (@(posedge clk) disable iff (!rst_n)
        ing_cls_desc_valid[p] && hold_pending[p] |-> slot_port_now[p]);
  end

  // FIXED DECISION TIMING
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid_s0 |-> ##2 cls_qm_desc_valid);
  assert property (@(posedge clk) disable iff (!rst_n) cls_qm_desc_valid |-> lookup_history_q[1]);
  assert property (@(posedge clk) disable iff (!rst_n)
      cls_qm_desc_valid |-> timer_cls_now[1:0] == 2'd2);
  assert property (@(posedge clk) disable iff (!rst_n)
      cls_pol_op_valid |-> cls_qm_desc_valid && !cls_qm_desc.drop);
  assert property (@(posedge clk) disable iff (!rst_n)
      cls_csr_vlan_invalid == (cls_qm_desc_valid && cls_qm_desc.drop));

  // TABLE PORT SHARING
  assert property (@(posedge clk) disable iff (!rst_n) cfg_go |-> !slot_phase_now && init_done);
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid_s0 |-> slot_phase_now);

  // CONFIGURATION HANDSHAKE
  assert property (@(posedge clk) disable iff (!rst_n) cls_csr_cfg_rsp.ack |-> req_vlan);
  assert property (@(posedge clk) disable iff (!rst_n)
      cls_csr_cfg_rsp.ack |=> !cls_csr_cfg_rsp.ack);
  assert property (@(posedge clk) disable iff (!rst_n)
      req_vlan && !cls_csr_cfg_rsp.ack |=>
      csr_cls_cfg_req.valid && (csr_cls_cfg_req == cfg_req_q));
  assert property (@(posedge clk) disable iff (!rst_n)
      req_vlan && !cfg_open && init_done |-> ##[1:ACK_BOUND] cls_csr_cfg_rsp.ack);
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !cls_csr_cfg_rsp.ack);

  // REFUSED ROWS
  assert property (@(posedge clk) disable iff (!rst_n) cfg_go && cfg_refused |-> !vlan_ram_we);
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_go && cfg_refused |-> ##2 cls_csr_cfg_rsp.ack && cls_csr_cfg_rsp.error);

  cover_policer_refused :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_go && cfg_bad_policer);

endmodule

bind ask_cls ask_cls_check #(.NUM_PORTS(NUM_PORTS)) u_ask_cls_check (.*);
