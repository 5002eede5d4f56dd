// Assertions on the sweep, budget and table handshakes of ask_map.
module ask_map_check
  import ask_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned ALLOCS_PER_PORT = 512
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           dba_map_sweep_valid,
    input sweep_req_t                     dba_map_sweep,
    input logic                           map_dba_request_valid,
    input logic                           map_dba_request_active,
    input logic                           map_dba_request_report_req,
    input logic       [              6:0] map_dba_request_frames_left,
    input logic       [     BUDGET_W-1:0] map_dba_request_budget,
    input logic       [     BUDGET_W+1:0] map_dba_request_guaranteed,
    input logic       [GRANT_WORDS_W-1:0] map_dba_request_non_assured,
    input logic       [GRANT_WORDS_W-1:0] map_dba_request_best_effort,
    input logic                           dba_map_budget_valid,
    input logic       [       PORT_W-1:0] dba_map_budget_port,
    input logic       [      ALLOC_W-1:0] dba_map_budget_alloc,
    input logic                           map_dem_read_valid,
    input logic                           csr_map_cfg_valid,
    input cfg_table_e                     csr_map_cfg_table,
    input logic                           map_csr_cfg_ack,
    input logic                           map_csr_cfg_init_done,
    input logic                           cfg_profile_ram_s0
);

  // Assertions are disabled through a copy of the reset, so that lint does not
  // see the reset used both asynchronously and synchronously.
  logic in_reset;
  assign in_reset = !rst_n;

  // SWEEP ANSWERED FOUR CYCLES LATER
  assert property (@(posedge clk) disable iff (in_reset)
      dba_map_sweep_valid |-> ##4 map_dba_request_valid);
  assert property (@(posedge clk) disable iff (in_reset) map_dba_request_valid |-> $past(
      dba_map_sweep_valid, 4
  ));

  // REQUEST INVARIANTS
  assert property (@(posedge clk) disable iff (in_reset)
      map_dba_request_valid && !map_dba_request_active |-> map_dba_request_guaranteed == '0);
  assert property (@(posedge clk) disable iff (in_reset)
      map_dba_request_valid && map_dba_request_active |->
      map_dba_request_guaranteed ==
      ((BUDGET_W + 2)'(map_dba_request_budget) + (BUDGET_W + 2)'(map_dba_request_report_req)));
  assert property (@(posedge clk) disable iff (in_reset)
      map_dba_request_valid && map_dba_request_report_req |-> map_dba_request_active);
  assert property (@(posedge clk) disable iff (in_reset)
      map_dba_request_valid && map_dba_request_active |->
      (map_dba_request_frames_left >= 7'd1) && (map_dba_request_frames_left <= 7'd64));
  assert property (@(posedge clk) disable iff (in_reset)
      map_dba_request_valid |-> map_dba_request_non_assured == '0 &&
      map_dba_request_best_effort == '0);

  // ENGINE NEVER WRITES THE BUDGET BEING READ
  assert property (@(posedge clk) disable iff (in_reset)
      dba_map_budget_valid && dba_map_sweep_valid |->
      (dba_map_budget_port != dba_map_sweep.port) ||
      (dba_map_budget_alloc != dba_map_sweep.alloc));
  assert property (@(posedge clk) disable iff (in_reset)
      dba_map_budget_valid |->
      (32'(dba_map_budget_port) < NUM_PORTS) && (32'(dba_map_budget_alloc) < ALLOCS_PER_PORT));

  // PROFILE RAM SHARED WITH THE SWEEP
  assert property (@(posedge clk) disable iff (in_reset) cfg_profile_ram_s0 |-> !dba_map_sweep_valid);

  // TABLE HANDSHAKE
  assert property (@(posedge clk) disable iff (in_reset)
      map_csr_cfg_ack |-> csr_map_cfg_valid &&
      ((csr_map_cfg_table == TBL_PROFILE) ||
       (csr_map_cfg_table == TBL_GROUP_SCALE)));
  assert property (@(posedge clk) disable iff (in_reset) map_csr_cfg_ack |=> !map_csr_cfg_ack);
  assert property (@(posedge clk) disable iff (in_reset)
      map_csr_cfg_init_done |=> map_csr_cfg_init_done);
  assert property (@(posedge clk) disable iff (in_reset) csr_map_cfg_valid |-> map_csr_cfg_init_done);

  // NO DEMAND READS YET
  assert property (@(posedge clk) disable iff (in_reset) !map_dem_read_valid);

endmodule

bind ask_map ask_map_check #(
    .NUM_PORTS      (NUM_PORTS),
    .ALLOCS_PER_PORT(ALLOCS_PER_PORT)
) u_ask_map_check (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .dba_map_sweep_valid        (dba_map_sweep_valid),
    .dba_map_sweep              (dba_map_sweep),
    .map_dba_request_valid      (map_dba_request_valid),
    .map_dba_request_active     (map_dba_request.active),
    .map_dba_request_report_req (map_dba_request.report_req),
    .map_dba_request_frames_left(map_dba_request.frames_left),
    .map_dba_request_budget     (map_dba_request.budget),
    .map_dba_request_guaranteed (map_dba_request.guaranteed),
    .map_dba_request_non_assured(map_dba_request.non_assured),
    .map_dba_request_best_effort(map_dba_request.best_effort),
    .dba_map_budget_valid       (dba_map_budget_valid),
    .dba_map_budget_port        (dba_map_budget.port),
    .dba_map_budget_alloc       (dba_map_budget.alloc),
    .map_dem_read_valid         (map_dem_read_valid),
    .csr_map_cfg_valid          (csr_map_cfg_req.valid),
    .csr_map_cfg_table          (csr_map_cfg_req.table_id),
    .map_csr_cfg_ack            (map_csr_cfg_rsp.ack),
    .map_csr_cfg_init_done      (map_csr_cfg_rsp.init_done),
    .cfg_profile_ram_s0         (cfg_profile_ram_s0)
);
