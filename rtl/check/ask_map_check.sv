// Assertions on the sweep, request, scale and table handshakes of ask_map.
module ask_map_check
  import ask_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned ALLOCS_PER_PORT = 512
) (
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               csr_map_pass_start,
    input logic                                               dba_map_sweep_valid,
    input sweep_req_t                                         dba_map_sweep,
    input logic                                               map_dba_request_valid,
    input request_t                                           map_dba_request,
    input logic                                               dba_map_budget_valid,
    input logic             [    PORT_W-1:0]                  dba_map_budget_port,
    input logic             [   ALLOC_W-1:0]                  dba_map_budget_alloc,
    input logic                                               dba_map_budget_poll_missed,
    input logic                                               map_dem_read_valid,
    input sweep_req_t                                         map_dem_read,
    input logic                                               dem_map_demand_valid,
    input logic                                               csr_map_cfg_valid,
    input cfg_table_e                                         csr_map_cfg_table,
    input logic                                               map_csr_cfg_ack,
    input logic                                               map_csr_cfg_init_done,
    input logic                                               cfg_profile_ram_s0,
    input logic             [NUM_GROUPS-1:0][GRANT_WORDS_W:0] group_scale,
    input logic                                               scale_commit,
    input logic                                               scale_commit_pending,
    input logic                                               scale_round_first,
    input group_scale_row_t                                   scale_command_row,
    input logic             [          32:0]                  scale_reciprocal
);

  // Assertions are disabled through a copy of the reset, so that lint does not
  // see the reset used both asynchronously and synchronously.
  logic in_reset;
  assign in_reset = !rst_n;

  localparam logic [32:0] TWO_TO_32 = 33'h1_0000_0000;
  localparam int unsigned GUARANTEED_W = BUDGET_W + 2;
  localparam int unsigned ID_ROWS = NUM_PORTS * ALLOCS_PER_PORT;

  // Sweeps in flight, by age
  logic       [3:0] answer_valid_q;
  sweep_req_t [3:0] answer_id_q;

  // SAMPLED HISTORY
  // Delayed checks read these registers in place of sequences and $past, which cost the
  // simulator far more. The reset clears the histories that stand for attempts in flight, as
  // the reset disables those attempts.
  logic       [4:1] sweep_valid_past;
  logic       [2:1] read_valid_history;
  logic             pass_start_history;

  always_ff @(posedge clk) begin
    sweep_valid_past <= {sweep_valid_past[3:1], dba_map_sweep_valid};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_history <= '0;
      pass_start_history <= 1'b0;
    end else begin
      read_valid_history <= {read_valid_history[1], map_dem_read_valid};
      pass_start_history <= csr_map_pass_start && !dba_map_sweep_valid;
    end
  end

  // SWEEP ANSWERED FOUR CYCLES LATER
  assert property (@(posedge clk) disable iff (in_reset)
      answer_valid_q[3] |-> map_dba_request_valid);
  assert property (@(posedge clk) disable iff (in_reset)
      map_dba_request_valid |-> sweep_valid_past[4]);

  // DEMAND READ PER SWEEP, ANSWERED BEFORE THE STAGE THAT USES IT
  assert property (@(posedge clk) disable iff (in_reset) map_dem_read_valid == dba_map_sweep_valid);
  assert property (@(posedge clk) disable iff (in_reset)
      map_dem_read_valid |-> map_dem_read == dba_map_sweep);
  assert property (@(posedge clk) disable iff (in_reset)
      read_valid_history[2] |-> dem_map_demand_valid);

  // The scales of a pass are complete from its third cycle, when the first sweep may use them.
  // A pass start already failed by a sweep in its own cycle is not checked again in the next.
  assert property (@(posedge clk) disable iff (in_reset)
      dba_map_sweep_valid |-> !csr_map_pass_start && !pass_start_history);

  // REQUEST INVARIANTS
  assert property (@(posedge clk) disable iff (in_reset)
      map_dba_request_valid && !map_dba_request.active |->
      map_dba_request.guaranteed == '0 && map_dba_request.poll == '0 &&
      map_dba_request.non_assured == '0 && map_dba_request.best_effort == '0 &&
      !map_dba_request.report_req);
  assert property (@(posedge clk) disable iff (in_reset)
      map_dba_request_valid && map_dba_request.active |->
      (map_dba_request.guaranteed >=
       GUARANTEED_W'(map_dba_request.poll) + GUARANTEED_W'(map_dba_request.budget)) &&
      (map_dba_request.guaranteed <=
       GUARANTEED_W'(map_dba_request.poll) + GUARANTEED_W'(map_dba_request.budget) +
       GUARANTEED_W'(map_dba_request.assured_budget)));
  assert property (@(posedge clk) disable iff (in_reset)
      map_dba_request_valid && map_dba_request.report_req |-> map_dba_request.poll == 16'd1);
  assert property (@(posedge clk) disable iff (in_reset)
      map_dba_request_valid && map_dba_request.active |->
      (map_dba_request.frames_left >= 7'd1) && (map_dba_request.frames_left <= 7'd64));

  // Best effort only fills the room under the maximum.
  assert property (@(posedge clk) disable iff (in_reset)
      map_dba_request_valid && (map_dba_request.best_effort != '0) |->
      (GUARANTEED_W'(map_dba_request.maximum) >= map_dba_request.guaranteed +
       GUARANTEED_W'(map_dba_request.non_assured) + GUARANTEED_W'(map_dba_request.best_effort)));

  // ENGINE NEVER WRITES THE BUDGET BEING READ
  assert property (@(posedge clk) disable iff (in_reset)
      dba_map_budget_valid && dba_map_sweep_valid |->
      (dba_map_budget_port != dba_map_sweep.port) ||
      (dba_map_budget_alloc != dba_map_sweep.alloc));
  assert property (@(posedge clk) disable iff (in_reset)
      dba_map_budget_valid |->
      (32'(dba_map_budget_port) < NUM_PORTS) && (32'(dba_map_budget_alloc) < ALLOCS_PER_PORT));

  // MISSED POLLS
  // Only an ID whose last answer carried a poll can have missed it.
  logic [ID_ROWS-1:0] polled_q;
  logic budget_id_polled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      polled_q <= '0;
      answer_valid_q <= '0;
    end else begin
      answer_valid_q <= {answer_valid_q[2:0], dba_map_sweep_valid};
      answer_id_q <= {answer_id_q[2:0], dba_map_sweep};
      if (map_dba_request_valid && answer_valid_q[3] &&
          (32'(answer_id_q[3].port) < NUM_PORTS) &&
          (32'(answer_id_q[3].alloc) < ALLOCS_PER_PORT)) begin
        polled_q[32'(answer_id_q[3].port)*ALLOCS_PER_PORT+32'(answer_id_q[3].alloc)] <=
            map_dba_request.poll != '0;
      end
    end
  end

  // The bit is looked up here, since a whole table named in an assertion is sampled every clock.
  assign budget_id_polled = polled_q[32'(dba_map_budget_port)*ALLOCS_PER_PORT+32'(dba_map_budget_alloc)];

  assert property (@(posedge clk) disable iff (in_reset)
      dba_map_budget_valid && dba_map_budget_poll_missed &&
      (32'(dba_map_budget_port) < NUM_PORTS) && (32'(dba_map_budget_alloc) < ALLOCS_PER_PORT) |->
      budget_id_polled);

  // PROFILE RAM SHARED WITH THE SWEEP
  assert property (@(posedge clk) disable iff (in_reset) cfg_profile_ram_s0 |-> !dba_map_sweep_valid);

  // SCALE RANGE
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    assert property (@(posedge clk) disable iff (in_reset)
        group_scale[g] <= (GRANT_WORDS_W + 1)'(TWO_TO_32 >> GRANT_WORDS_W));
  end

  // SCALING ROW STORE
  // The reciprocal comes from the register block, so its value is checked where it is stored.
  assert property (@(posedge clk) disable iff (in_reset)
      scale_commit && (scale_command_row.upper > scale_command_row.lower) |->
      scale_reciprocal == 33'(TWO_TO_32 / 33'(scale_command_row.upper - scale_command_row.lower)));
  assert property (@(posedge clk) disable iff (in_reset)
      scale_commit && (scale_command_row.upper <= scale_command_row.lower) |->
      scale_command_row.upper == '0 && scale_reciprocal == '0);
  assert property (@(posedge clk) disable iff (in_reset)
      scale_commit |-> !csr_map_pass_start && !scale_round_first);
  assert property (@(posedge clk) disable iff (in_reset)
      scale_commit_pending && !scale_commit |=> scale_commit_pending);

  // TABLE HANDSHAKE
  assert property (@(posedge clk) disable iff (in_reset)
      map_csr_cfg_ack |-> csr_map_cfg_valid &&
      ((csr_map_cfg_table == TBL_PROFILE) ||
       (csr_map_cfg_table == TBL_GROUP_SCALE)));
  assert property (@(posedge clk) disable iff (in_reset) map_csr_cfg_ack |=> !map_csr_cfg_ack);
  assert property (@(posedge clk) disable iff (in_reset)
      map_csr_cfg_init_done |=> map_csr_cfg_init_done);
  assert property (@(posedge clk) disable iff (in_reset) csr_map_cfg_valid |-> map_csr_cfg_init_done);

  // Terminal and weight pass through unchanged.
  logic request_unused;
  assign request_unused = ^{map_dba_request.terminal, map_dba_request.weight};

  // COVER POINTS
  logic scale_between;

  always_comb begin
    scale_between = 1'b0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if ((group_scale[g] != '0) && !group_scale[g][GRANT_WORDS_W]) begin
        scale_between = 1'b1;
      end
    end
  end

  cover_scale_between :
  cover property (@(posedge clk) disable iff (in_reset) scale_between);
  cover_commit_deferred :
  cover property (@(posedge clk) disable iff (in_reset)
      scale_commit_pending && (csr_map_pass_start || scale_round_first));
  cover_best_effort :
  cover property (@(posedge clk) disable iff (in_reset)
      map_dba_request_valid && (map_dba_request.best_effort != '0) &&
      (map_dba_request.non_assured != '0));

endmodule

bind ask_map ask_map_check #(
    .NUM_PORTS      (NUM_PORTS),
    .ALLOCS_PER_PORT(ALLOCS_PER_PORT)
) u_ask_map_check (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .csr_map_pass_start        (csr_map_pass_start),
    .dba_map_sweep_valid       (dba_map_sweep_valid),
    .dba_map_sweep             (dba_map_sweep),
    .map_dba_request_valid     (map_dba_request_valid),
    .map_dba_request           (map_dba_request),
    .dba_map_budget_valid      (dba_map_budget_valid),
    .dba_map_budget_port       (dba_map_budget.port),
    .dba_map_budget_alloc      (dba_map_budget.alloc),
    .dba_map_budget_poll_missed(dba_map_budget.poll_missed),
    .map_dem_read_valid        (map_dem_read_valid),
    .map_dem_read              (map_dem_read),
    .dem_map_demand_valid      (dem_map_demand_valid),
    .csr_map_cfg_valid         (csr_map_cfg_req.valid),
    .csr_map_cfg_table         (csr_map_cfg_req.table_id),
    .map_csr_cfg_ack           (map_csr_cfg_rsp.ack),
    .map_csr_cfg_init_done     (map_csr_cfg_rsp.init_done),
    .cfg_profile_ram_s0        (cfg_profile_ram_s0),
    .group_scale               (group_scale),
    .scale_commit              (u_scale.commit_now),
    .scale_commit_pending      (u_scale.commit_pending_q),
    .scale_round_first         (u_scale.round_first_q),
    .scale_command_row         (u_scale.command_row_q),
    .scale_reciprocal          (u_scale.command_reciprocal_q)
);
