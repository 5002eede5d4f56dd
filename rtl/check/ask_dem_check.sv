// Assertions on the event, read and table handshakes of ask_dem.
module ask_dem_check
  import ask_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned ALLOCS_PER_PORT = 512
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic          [      NUM_PORTS-1:0] ing_dem_report_valid,
    input report_event_t [      NUM_PORTS-1:0] ing_dem_report,
    input logic          [      NUM_PORTS-1:0] tl_dem_charge_valid,
    input charge_event_t [      NUM_PORTS-1:0] tl_dem_charge,
    input logic                                map_dem_read_valid,
    input sweep_req_t                          map_dem_read,
    input logic                                dem_map_demand_valid,
    input logic          [      NUM_PORTS-1:0] dem_csr_report_ignored,
    input logic                                csr_dem_cfg_valid,
    input logic                                csr_dem_cfg_write,
    input cfg_table_e                          csr_dem_cfg_table,
    input logic                                dem_csr_cfg_ack,
    input logic                                dem_csr_cfg_error,
    input logic                                dem_csr_cfg_init_done,
    input logic                                read_open,
    input logic                                cfg_read_issue_s0,
    input logic          [      NUM_PORTS-1:0] ing_dem_used_valid,
    input logic                                estimate_write,
    input logic                                estimate_walk,
    input logic                                estimate_update_s1,
    input logic                                estimate_read_s1,
    input logic          [  GRANT_WORDS_W-1:0] estimate_granted_s1,
    input logic          [  GRANT_WORDS_W-1:0] estimate_used_s1,
    input logic          [    GRANT_WORDS_W:0] estimate_used_idle_s1,
    input logic                                report_forwarded_s1,
    input logic                                read_valid_s1,
    input logic                                read_live_s1,
    input logic                                monitor_s1,
    input logic                                fresh_s1,
    input logic          [       DEMAND_W-1:0] dem_map_demand,
    input logic                                frame_start,
    input logic                                epoch_start,
    input logic                                report_accept_s0,
    input logic                                stale_at_epoch,
    input logic          [ALLOCS_PER_PORT-1:0] fresh_bits,
    input logic                                used_accept_s0,
    input logic          [    FRAME_TAG_W-1:0] used_lag_s0
);

  // Assertions are disabled through a copy of the reset, so that lint does not
  // see the reset used both asynchronously and synchronously.
  logic in_reset;
  assign in_reset = !rst_n;

  // PAST VALUES
  // The previous cycles' values are kept in local registers in place of $past, which costs the
  // simulator far more. They only sample, so they have no reset.
  logic [                1:0] read_valid_history_q;
  logic [ALLOCS_PER_PORT-1:0] fresh_bits_q;
  logic                       report_accept_q;

  always_ff @(posedge clk) begin
    read_valid_history_q <= {read_valid_history_q[0], map_dem_read_valid};
    fresh_bits_q <= fresh_bits;
    report_accept_q <= report_accept_s0;
  end

  // READ ANSWERED TWO CYCLES LATER
  assert property (@(posedge clk) disable iff (in_reset)
      map_dem_read_valid |-> ##2 dem_map_demand_valid);
  assert property (@(posedge clk) disable iff (in_reset)
      dem_map_demand_valid |-> read_valid_history_q[1]);

  // Reads in the first cycles of a frame could miss a report still being written.
  assert property (@(posedge clk) disable iff (in_reset) map_dem_read_valid |-> read_open);

  // READ PATH SHARED WITH TABLE READS
  assert property (@(posedge clk) disable iff (in_reset)
      cfg_read_issue_s0 |-> !map_dem_read_valid && read_open);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    // Charges of the last three cycles, the most recent first
    logic [            2:0]              charge_valid_history_q;
    logic [            2:0][ALLOC_W-1:0] charge_alloc_history_q;
    logic [FRAME_TAG_W-1:0]              charge_frame_tag_q;
    logic                                report_valid_q;

    always_ff @(posedge clk) begin
      charge_valid_history_q <= {charge_valid_history_q[1:0], tl_dem_charge_valid[p]};
      charge_alloc_history_q <= {charge_alloc_history_q[1:0], tl_dem_charge[p].alloc};
      charge_frame_tag_q <= tl_dem_charge[p].frame_tag;
      report_valid_q <= ing_dem_report_valid[p];
    end

    // The history update takes three cycles, so one ID is charged at most once in four.
    for (genvar k = 1; k <= 3; k++) begin : g_gap
      assert property (@(posedge clk) disable iff (in_reset)
          tl_dem_charge_valid[p] && charge_valid_history_q[k-1] |->
          tl_dem_charge[p].alloc != charge_alloc_history_q[k-1]);
    end

    // One map per burst, and a grant with the report word holds at least that word
    assert property (@(posedge clk) disable iff (in_reset)
        tl_dem_charge_valid[p] && charge_valid_history_q[0] |->
        tl_dem_charge[p].frame_tag == charge_frame_tag_q);
    assert property (@(posedge clk) disable iff (in_reset)
        tl_dem_charge_valid[p] && tl_dem_charge[p].report_req |-> tl_dem_charge[p].words != '0);

    assert property (@(posedge clk) disable iff (in_reset)
        dem_csr_report_ignored[p] |-> report_valid_q);
  end

  // REPORT AGE
  // An aged report asks for nothing, and only a report makes one fresh.
  assert property (@(posedge clk) disable iff (in_reset)
      read_valid_s1 && read_live_s1 && !monitor_s1 && !fresh_s1 |=> dem_map_demand == '0);
  assert property (@(posedge clk) disable iff (in_reset)
      |(fresh_bits & ~fresh_bits_q) |-> report_accept_q);

  // ESTIMATE WRITE-BACK
  // Only a pass read of a monitoring ID writes its estimate, in the cycle after the read.
  assert property (@(posedge clk) disable iff (in_reset)
      estimate_write && !estimate_walk |-> estimate_read_s1 && estimate_update_s1);
  assert property (@(posedge clk) disable iff (in_reset)
      estimate_update_s1 && estimate_read_s1 |-> read_valid_history_q[0]);

  // TABLE HANDSHAKE
  assert property (@(posedge clk) disable iff (in_reset)
      dem_csr_cfg_ack |-> csr_dem_cfg_valid && (csr_dem_cfg_table == TBL_DEMAND));
  assert property (@(posedge clk) disable iff (in_reset)
      dem_csr_cfg_ack && csr_dem_cfg_write |-> dem_csr_cfg_error);
  assert property (@(posedge clk) disable iff (in_reset) dem_csr_cfg_ack |=> !dem_csr_cfg_ack);
  assert property (@(posedge clk) disable iff (in_reset)
      dem_csr_cfg_init_done |=> dem_csr_cfg_init_done);

  // COVER POINTS
  logic estimate_granted;
  logic estimate_filled;

  assign estimate_granted = estimate_granted_s1 != '0;
  assign estimate_filled = (estimate_used_s1 != '0) &&
      (estimate_used_idle_s1 >= (GRANT_WORDS_W + 1)'(estimate_granted_s1));

  logic report_meets_read;

  always_comb begin
    report_meets_read = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (ing_dem_report_valid[p] && map_dem_read_valid && (32'(map_dem_read.port) == p) &&
          (ing_dem_report[p].alloc == map_dem_read.alloc)) begin
        report_meets_read = 1'b1;
      end
    end
  end

  cover_report_meets_read :
  cover property (@(posedge clk) disable iff (in_reset) report_meets_read);
  cover_report_forwarded :
  cover property (@(posedge clk) disable iff (in_reset) estimate_read_s1 && report_forwarded_s1);
  cover_estimate_grows :
  cover property (@(posedge clk) disable iff (in_reset)
      estimate_write && estimate_granted && estimate_filled);
  cover_estimate_collapses :
  cover property (@(posedge clk) disable iff (in_reset)
      estimate_write && estimate_granted && !estimate_filled);
  cover_used_event :
  cover property (@(posedge clk) disable iff (in_reset) |ing_dem_used_valid);
  cover_used_two_frames_back :
  cover property (@(posedge clk) disable iff (in_reset)
      frame_start && used_accept_s0 && (used_lag_s0 == FRAME_TAG_W'(1)));
  cover_report_aged :
  cover property (@(posedge clk) disable iff (in_reset) epoch_start && stale_at_epoch);
  cover_report_at_epoch_start :
  cover property (@(posedge clk) disable iff (in_reset) epoch_start && report_accept_s0);

endmodule

bind ask_dem ask_dem_check #(
    .NUM_PORTS(NUM_PORTS),
    .ALLOCS_PER_PORT(ALLOCS_PER_PORT)
) u_ask_dem_check (
    .clk(clk),
    .rst_n(rst_n),
    .ing_dem_report_valid(ing_dem_report_valid),
    .ing_dem_report(ing_dem_report),
    .tl_dem_charge_valid(tl_dem_charge_valid),
    .tl_dem_charge(tl_dem_charge),
    .map_dem_read_valid(map_dem_read_valid),
    .map_dem_read(map_dem_read),
    .dem_map_demand_valid(dem_map_demand_valid),
    .dem_csr_report_ignored(dem_csr_report_ignored),
    .csr_dem_cfg_valid(csr_dem_cfg_req.valid),
    .csr_dem_cfg_write(csr_dem_cfg_req.write),
    .csr_dem_cfg_table(csr_dem_cfg_req.table_id),
    .dem_csr_cfg_ack(dem_csr_cfg_rsp.ack),
    .dem_csr_cfg_error(dem_csr_cfg_rsp.error),
    .dem_csr_cfg_init_done(dem_csr_cfg_rsp.init_done),
    .read_open(read_open),
    .cfg_read_issue_s0(cfg_read_issue_s0),
    .ing_dem_used_valid(ing_dem_used_valid),
    .estimate_write(g_bank[0].u_bank.u_estimate.estimate_wen),
    .estimate_walk(g_bank[0].u_bank.u_estimate.bank_estimate_walk_valid),
    .estimate_update_s1(g_bank[0].u_bank.u_estimate.read_update_s1),
    .estimate_read_s1(g_bank[0].u_bank.u_estimate.read_valid_s1),
    .estimate_granted_s1(g_bank[0].u_bank.u_estimate.granted_s1),
    .estimate_used_s1(g_bank[0].u_bank.u_estimate.used_s1),
    .estimate_used_idle_s1(g_bank[0].u_bank.u_estimate.used_idle_s1),
    .report_forwarded_s1(|g_bank[0].u_bank.read_forward_s1),
    .read_valid_s1(read_valid_s1),
    .read_live_s1(read_live_s1),
    .monitor_s1(monitor_s1),
    .fresh_s1(fresh_s1),
    .dem_map_demand(dem_map_demand),
    .frame_start(timer_dem_frame_start),
    .epoch_start(g_bank[0].u_bank.epoch_start),
    .report_accept_s0(g_bank[0].u_bank.report_accept_s0),
    .stale_at_epoch(|(g_bank[0].u_bank.fresh_q & g_bank[0].u_bank.aged_q)),
    .fresh_bits(g_bank[0].u_bank.fresh_q),
    .used_accept_s0(g_bank[0].u_bank.u_estimate.used_accept_s0),
    .used_lag_s0(g_bank[0].u_bank.u_estimate.used_lag_s0)
);
