// Assertions on the AXI4-Lite slave and the configuration bus of ask_csr.
module ask_csr_check
  import ask_pkg::*;
(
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
    input logic                      command_pending
);

  // RESPONSE CHANNELS HOLD UNTIL TAKEN
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  // ONE WRITE AND ONE READ OUTSTANDING
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> !s_axil_awready);
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> !s_axil_wready);
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> !s_axil_arready);

  // NO TRANSFER IN RESET
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);

  assert property (@(posedge clk) !rst_n && $past(!rst_n) |-> !s_axil_bvalid && !s_axil_rvalid);

  // CONFIGURATION REQUEST HOLDS UNTIL ACKNOWLEDGED
  logic any_ack;
  always_comb begin
    any_ack = 1'b0;
    for (int o = 0; o < NUM_OWNERS; o++) begin
      any_ack |= unit_csr_cfg_rsp[o].ack;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      csr_all_cfg_req.valid && !any_ack |=> csr_all_cfg_req.valid && $stable(
      csr_all_cfg_req
  ));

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

  cover_read_with_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_fire && s_axil_arvalid && s_axil_arready);

endmodule

bind ask_csr ask_csr_check u_ask_csr_check (.*);
