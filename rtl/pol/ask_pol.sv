// trTCM policer engine.
module ask_pol
  import ask_pkg::*;
#(
    parameter int unsigned NUM_POLICERS = 4096
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic        [NOW_W-1:0]  timer_pol_now,
    input  logic                     cls_pol_op_valid,
    input  pol_op_t                  cls_pol_op,
    output logic                     pol_qm_result_valid,
    output pol_result_t              pol_qm_result,
    input  cfg_req_t                 csr_pol_cfg_req,
    output cfg_rsp_t                 pol_csr_cfg_rsp
);
  // UNIT BODY NOT BUILT
  assign pol_qm_result_valid = 1'b0;
  assign pol_qm_result = '0;
  assign pol_csr_cfg_rsp = '0;
endmodule
