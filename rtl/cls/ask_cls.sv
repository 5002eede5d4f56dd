// VLAN classifier with per-port frame slots.
module ask_cls
  import ask_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic        [       NOW_W-1:0] timer_cls_now,
    input  logic        [   NUM_PORTS-1:0] ing_cls_desc_valid,
    input  frame_desc_t [   NUM_PORTS-1:0] ing_cls_desc,
    output logic                           cls_pol_op_valid,
    output pol_op_t                        cls_pol_op,
    output logic                           cls_qm_desc_valid,
    output cls_desc_t                      cls_qm_desc,
    output logic                           cls_csr_vlan_invalid,
    input  cfg_req_t                       csr_cls_cfg_req,
    output cfg_rsp_t                       cls_csr_cfg_rsp
);
  // UNIT BODY NOT BUILT
  assign cls_pol_op_valid = 1'b0;
  assign cls_pol_op = '0;
  assign cls_qm_desc_valid = 1'b0;
  assign cls_qm_desc = '0;
  assign cls_csr_vlan_invalid = 1'b0;
  assign cls_csr_cfg_rsp = '0;
endmodule
