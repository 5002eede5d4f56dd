// Demand tracker per allocation ID.
module ask_dem
  import ask_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned ALLOCS_PER_PORT = 512
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              timer_dem_frame_start,
    input  logic          [FRAME_NO_W-1:0]                    timer_dem_frame_number,
    input  logic          [ NUM_PORTS-1:0]                    ing_dem_report_valid,
    input  report_event_t [ NUM_PORTS-1:0]                    ing_dem_report,
    input  logic          [ NUM_PORTS-1:0]                    ing_dem_used_valid,
    input  used_event_t   [ NUM_PORTS-1:0]                    ing_dem_used,
    input  logic          [ NUM_PORTS-1:0][GRANT_WORDS_W-1:0] csr_dem_idle_words,
    input  logic          [ NUM_PORTS-1:0]                    tl_dem_charge_valid,
    input  charge_event_t [ NUM_PORTS-1:0]                    tl_dem_charge,
    input  logic                                              map_dem_read_valid,
    input  sweep_req_t                                        map_dem_read,
    output logic                                              dem_map_demand_valid,
    output logic          [  DEMAND_W-1:0]                    dem_map_demand,
    output logic          [ NUM_PORTS-1:0]                    dem_csr_report_ignored,
    input  cfg_req_t                                          csr_dem_cfg_req,
    output cfg_rsp_t                                          dem_csr_cfg_rsp
);

  localparam int unsigned ROW_W = (ALLOCS_PER_PORT > 1) ? $clog2(ALLOCS_PER_PORT) : 1;

  // Reads wait two cycles after frame start. A report pulsed at frame start is then still
  // in flight, and the bank forwards it.
  localparam int unsigned READ_SETTLE = 2;
  localparam int unsigned SETTLE_W = $clog2(READ_SETTLE + 1);

  localparam int unsigned PROFILE_ENABLE_BIT = 122;
  localparam int unsigned PROFILE_MODE_BIT = 121;
  localparam int unsigned PROFILE_STEP_LSB = 0;

  function automatic logic id_in_range(input logic [PORT_W-1:0] port,
                                       input logic [ALLOC_W-1:0] alloc);
    return (32'(port) < NUM_PORTS) && (32'(alloc) < ALLOCS_PER_PORT);
  endfunction

  // FRAME SETTLE COUNT
  logic [SETTLE_W-1:0] settle_q;
  logic read_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (timer_dem_frame_start) begin
      settle_q <= SETTLE_W'(1);
    end else if (32'(settle_q) < READ_SETTLE) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  assign read_open = !timer_dem_frame_start && (32'(settle_q) >= READ_SETTLE);

  // RESET WALK
  logic walk_active_q;
  logic [ROW_W-1:0] walk_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b1;
      walk_row_q <= '0;
    end else if (walk_active_q) begin
      walk_row_q <= walk_row_q + 1'b1;
      if (32'(walk_row_q) == ALLOCS_PER_PORT - 1) begin
        walk_active_q <= 1'b0;
      end
    end
  end

  // TABLE COMMAND DECODE
  logic [PORT_W-1:0] cfg_port;
  logic [ALLOC_W-1:0] cfg_alloc;
  logic cfg_in_range;
  logic cfg_demand_req;
  logic cfg_pending_q;
  logic cfg_ack_q;
  logic cfg_idle;
  logic cfg_error_issue_s0;
  logic cfg_read_issue_s0;

  assign cfg_port = csr_dem_cfg_req.index[ALLOC_W+:PORT_W];
  assign cfg_alloc = csr_dem_cfg_req.index[ALLOC_W-1:0];
  assign cfg_in_range = (32'(csr_dem_cfg_req.index) < NUM_PORTS * MAX_ALLOCS_PER_PORT) &&
      id_in_range(
      cfg_port, cfg_alloc
  );
  assign cfg_demand_req = csr_dem_cfg_req.valid && (csr_dem_cfg_req.table_id == TBL_DEMAND);

  // The request is still valid in the cycle after its ack.
  assign cfg_idle = cfg_demand_req && !cfg_pending_q && !cfg_ack_q;
  assign cfg_error_issue_s0 = cfg_idle && (csr_dem_cfg_req.write || !cfg_in_range);

  // Table reads use the read path in cycles without a demand read.
  assign cfg_read_issue_s0 = cfg_idle && !csr_dem_cfg_req.write && cfg_in_range &&
      !walk_active_q && !map_dem_read_valid && read_open;

  // PROFILE SNOOP
  // Enable and mode follow every profile write seen on the bus, held or not, so repeats are harmless.
  logic profile_snoop;

  assign profile_snoop = csr_dem_cfg_req.valid && csr_dem_cfg_req.write &&
      (csr_dem_cfg_req.table_id == TBL_PROFILE) && cfg_in_range;

  // READ STAGE 0
  logic read_valid_s0;
  logic read_live_s0;
  logic [PORT_W-1:0] read_port_s0;
  logic [ALLOC_W-1:0] read_alloc_s0;

  always_comb begin
    read_valid_s0 = map_dem_read_valid || cfg_read_issue_s0;
    read_port_s0  = cfg_port;
    read_alloc_s0 = cfg_alloc;
    if (map_dem_read_valid) begin
      read_port_s0  = map_dem_read.port;
      read_alloc_s0 = map_dem_read.alloc;
    end
  end

  assign read_live_s0 = id_in_range(read_port_s0, read_alloc_s0) && !walk_active_q;

  // PORT BANKS
  logic [NUM_PORTS-1:0][DEMAND_W-1:0] bank_report_words_s1;
  logic [NUM_PORTS-1:0][DEMAND_W-1:0] bank_report_base_s1;
  logic [NUM_PORTS-1:0][FRAME_TAG_W-1:0] bank_report_tag_s1;
  logic [NUM_PORTS-1:0][DEMAND_W-1:0] bank_charged_s1;
  logic [NUM_PORTS-1:0][GRANT_WORDS_W-1:0] bank_charged_newest_s1;
  logic [NUM_PORTS-1:0] bank_charged_ahead_s1;
  logic [NUM_PORTS-1:0] bank_monitor_s1;
  logic [NUM_PORTS-1:0] bank_fresh_s1;
  logic [NUM_PORTS-1:0][DEMAND_W-1:0] bank_estimate_s1;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_bank
    logic bank_read_valid;
    logic bank_profile_valid;

    assign bank_read_valid = read_valid_s0 && read_live_s0 && (32'(read_port_s0) == p);
    assign bank_profile_valid = profile_snoop && (32'(cfg_port) == p);

    ask_dem_bank #(
        .ALLOCS_PER_PORT(ALLOCS_PER_PORT)
    ) u_bank (
        .clk                          (clk),
        .rst_n                        (rst_n),
        .timer_bank_frame_start       (timer_dem_frame_start),
        .timer_bank_frame_number      (timer_dem_frame_number),
        .dem_bank_walk_valid          (walk_active_q),
        .dem_bank_walk_row            (walk_row_q),
        .dem_bank_init_done           (!walk_active_q),
        .ing_bank_report_valid        (ing_dem_report_valid[p]),
        .ing_bank_report              (ing_dem_report[p]),
        .bank_dem_report_ignored      (dem_csr_report_ignored[p]),
        .tl_bank_charge_valid         (tl_dem_charge_valid[p]),
        .tl_bank_charge               (tl_dem_charge[p]),
        .ing_bank_used_valid          (ing_dem_used_valid[p]),
        .ing_bank_used                (ing_dem_used[p]),
        .csr_bank_idle_words          (csr_dem_idle_words[p]),
        .dem_bank_profile_valid       (bank_profile_valid),
        .dem_bank_profile_alloc       (cfg_alloc),
        .dem_bank_profile_enable      (csr_dem_cfg_req.data[PROFILE_ENABLE_BIT]),
        .dem_bank_profile_mode        (demand_mode_e'(csr_dem_cfg_req.data[PROFILE_MODE_BIT])),
        .dem_bank_profile_monitor_step(csr_dem_cfg_req.data[PROFILE_STEP_LSB+:GRANT_WORDS_W]),
        .dem_bank_read_valid          (bank_read_valid),
        .dem_bank_read_pass           (map_dem_read_valid),
        .dem_bank_read_row            (ROW_W'(read_alloc_s0)),
        .bank_dem_report_words_s1     (bank_report_words_s1[p]),
        .bank_dem_report_base_s1      (bank_report_base_s1[p]),
        .bank_dem_report_tag_s1       (bank_report_tag_s1[p]),
        .bank_dem_charged_s1          (bank_charged_s1[p]),
        .bank_dem_charged_newest_s1   (bank_charged_newest_s1[p]),
        .bank_dem_charged_ahead_s1    (bank_charged_ahead_s1[p]),
        .bank_dem_monitor_s1          (bank_monitor_s1[p]),
        .bank_dem_fresh_s1            (bank_fresh_s1[p]),
        .bank_dem_estimate_s1         (bank_estimate_s1[p])
    );
  end

  // READ STAGE 1
  logic read_valid_s1;
  logic read_table_s1;
  logic read_live_s1;
  logic [NUM_PORTS-1:0] read_bank_s1;  // one-hot, so each flop selects one bank

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1 <= 1'b0;
      read_table_s1 <= 1'b0;
    end else begin
      read_valid_s1 <= map_dem_read_valid;
      read_table_s1 <= cfg_read_issue_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_s0) begin
      read_live_s1 <= read_live_s0;
      read_bank_s1 <= NUM_PORTS'(1) << read_port_s0;
    end
  end

  // READ STAGE 1, DEMAND
  // A bank's RAM data and report entry are zero in a cycle after it was not read, so the banks
  // are merged with an OR, and only the flags from flops are picked by bank.
  logic [DEMAND_W-1:0] report_words_s1;
  logic [DEMAND_W-1:0] report_base_s1;
  logic [FRAME_TAG_W-1:0] report_tag_s1;
  logic [DEMAND_W-1:0] charged_s1;
  logic [GRANT_WORDS_W-1:0] ahead_words_s1;  // charge for frame N + 2 already in C
  logic monitor_s1;
  logic fresh_s1;
  logic [DEMAND_W-1:0] estimate_s1;
  logic [DEMAND_W-1:0] since_report_s1;
  logic [DEMAND_W+2:0] left_wide_s1;  // R + B + A - C
  logic report_covers_s1;  // S <= R
  logic [DEMAND_W-1:0] left_s1;
  logic [DEMAND_W-1:0] demand_s1;

  always_comb begin
    report_words_s1 = '0;
    report_base_s1 = '0;
    report_tag_s1 = '0;
    charged_s1 = '0;
    ahead_words_s1 = '0;
    monitor_s1 = 1'b0;
    fresh_s1 = 1'b0;
    estimate_s1 = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      report_words_s1 |= bank_report_words_s1[p];
      report_base_s1 |= bank_report_base_s1[p];
      report_tag_s1 |= bank_report_tag_s1[p];
      charged_s1 |= bank_charged_s1[p];
      ahead_words_s1 |= bank_charged_newest_s1[p] & {GRANT_WORDS_W{bank_charged_ahead_s1[p]}};
      monitor_s1 |= bank_monitor_s1[p] && read_bank_s1[p];
      fresh_s1 |= bank_fresh_s1[p] && read_bank_s1[p];
      estimate_s1 |= bank_estimate_s1[p];
    end
  end

  // DEMAND SUMS
  // With A the charge for frame N + 2 that C already holds, S = C - A - B modulo 2^32, and R - S
  // is the exact sum R + B + A - C, less 2^32 when C - A - B is negative. S of a fresh report is
  // far below 2^32, so that difference wraps at most once. The compare of S with R then reads
  // the top bits of both sums, with no carry chain behind another.
  localparam int unsigned WIDE_W = DEMAND_W + 3;
  localparam int unsigned LOW_W = WIDE_W / 2;
  localparam int unsigned HIGH_W = WIDE_W - LOW_W;

  // Both sums are reduced to two rows by carry-save stages, and the rows are added in two
  // halves, the low carry picking one of two high sums through an AND-OR. Synthesis otherwise
  // built one carry chain over all 35 bits behind the RAM read.
  function automatic logic [WIDE_W-1:0] halves_sum(
      input logic [WIDE_W-1:0] first, input logic [WIDE_W-1:0] second, input logic carry_in);
    logic [LOW_W:0] low;
    logic [HIGH_W-1:0] high;
    logic [HIGH_W-1:0] high_carried;
    low = {1'b0, first[LOW_W-1:0]} + {1'b0, second[LOW_W-1:0]} + (LOW_W + 1)'(carry_in);
    high = first[WIDE_W-1:LOW_W] + second[WIDE_W-1:LOW_W];
    high_carried = first[WIDE_W-1:LOW_W] + second[WIDE_W-1:LOW_W] + 1'b1;
    return {(high & {HIGH_W{!low[LOW_W]}}) | (high_carried & {HIGH_W{low[LOW_W]}}), low[LOW_W-1:0]};
  endfunction

  logic [WIDE_W-1:0] report_words_wide_s1;
  logic [WIDE_W-1:0] report_base_wide_s1;
  logic [WIDE_W-1:0] ahead_words_wide_s1;
  logic [WIDE_W-1:0] charged_wide_s1;
  logic [WIDE_W-1:0] left_sum_s1;  // R + B + A
  logic [WIDE_W-1:0] left_carry_s1;
  logic [WIDE_W-1:0] left_row_s1;  // R + B + A - C - 1 in two rows
  logic [WIDE_W-1:0] left_row_carry_s1;
  logic [WIDE_W-1:0] since_row_s1;  // C - A - B - 1 in two rows
  logic [WIDE_W-1:0] since_row_carry_s1;
  logic [WIDE_W-1:0] since_wide_s1;

  assign report_words_wide_s1 = WIDE_W'(report_words_s1);
  assign report_base_wide_s1 = WIDE_W'(report_base_s1);
  assign ahead_words_wide_s1 = WIDE_W'(ahead_words_s1);
  assign charged_wide_s1 = WIDE_W'(charged_s1);

  assign left_sum_s1 = report_words_wide_s1 ^ report_base_wide_s1 ^ ahead_words_wide_s1;
  assign left_carry_s1 = {
    (report_words_wide_s1[WIDE_W-2:0] & report_base_wide_s1[WIDE_W-2:0]) |
        (report_words_wide_s1[WIDE_W-2:0] & ahead_words_wide_s1[WIDE_W-2:0]) |
        (report_base_wide_s1[WIDE_W-2:0] & ahead_words_wide_s1[WIDE_W-2:0]),
    1'b0
  };
  assign left_row_s1 = left_sum_s1 ^ left_carry_s1 ^ ~charged_wide_s1;
  assign left_row_carry_s1 = {
    (left_sum_s1[WIDE_W-2:0] & left_carry_s1[WIDE_W-2:0]) |
        (left_sum_s1[WIDE_W-2:0] & ~charged_wide_s1[WIDE_W-2:0]) |
        (left_carry_s1[WIDE_W-2:0] & ~charged_wide_s1[WIDE_W-2:0]),
    1'b0
  };

  assign since_row_s1 = charged_wide_s1 ^ ~ahead_words_wide_s1 ^ ~report_base_wide_s1;
  assign since_row_carry_s1 = {
    (charged_wide_s1[WIDE_W-2:0] & ~ahead_words_wide_s1[WIDE_W-2:0]) |
        (charged_wide_s1[WIDE_W-2:0] & ~report_base_wide_s1[WIDE_W-2:0]) |
        (~ahead_words_wide_s1[WIDE_W-2:0] & ~report_base_wide_s1[WIDE_W-2:0]),
    1'b1
  };

  assign left_wide_s1 = halves_sum(left_row_s1, left_row_carry_s1, 1'b1);
  assign since_wide_s1 = halves_sum(since_row_s1, since_row_carry_s1, 1'b1);

  assign since_report_s1 = since_wide_s1[DEMAND_W-1:0];
  assign left_s1 = left_wide_s1[DEMAND_W-1:0];

  assign report_covers_s1 = !left_wide_s1[WIDE_W-1] &&
      (!since_wide_s1[WIDE_W-1] || (|left_wide_s1[DEMAND_W+1:DEMAND_W]));

  // The qualifiers come from flops, so the compare of S with R stays the only late select.
  logic estimate_pick_s1;
  logic report_pick_s1;

  assign estimate_pick_s1 = read_live_s1 && monitor_s1;
  assign report_pick_s1   = read_live_s1 && !monitor_s1 && fresh_s1;

  always_comb begin
    demand_s1 = '0;
    if (estimate_pick_s1) begin
      demand_s1 = estimate_s1;
    end else if (report_pick_s1 && report_covers_s1) begin
      demand_s1 = left_s1;
    end
  end

  // READ STAGE 2, ANSWER
  logic [CFG_DATA_W-1:0] cfg_rdata_s2;
  logic cfg_read_ack_s2;
  logic cfg_error_ack_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dem_map_demand_valid <= 1'b0;
      cfg_read_ack_s2 <= 1'b0;
    end else begin
      dem_map_demand_valid <= read_valid_s1;
      cfg_read_ack_s2 <= read_table_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_s1) begin
      dem_map_demand <= demand_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (read_table_s1) begin
      cfg_rdata_s2 <= CFG_DATA_W'({
        fresh_s1, estimate_s1, report_tag_s1, since_report_s1, report_words_s1
      });
    end
  end

  // TABLE RESPONSE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_pending_q <= 1'b0;
      cfg_ack_q <= 1'b0;
      cfg_error_ack_s1 <= 1'b0;
    end else begin
      cfg_error_ack_s1 <= cfg_error_issue_s0;
      cfg_ack_q <= dem_csr_cfg_rsp.ack;
      if (cfg_error_issue_s0 || cfg_read_issue_s0) begin
        cfg_pending_q <= 1'b1;
      end else if (dem_csr_cfg_rsp.ack) begin
        cfg_pending_q <= 1'b0;
      end
    end
  end

  always_comb begin
    dem_csr_cfg_rsp = '0;
    dem_csr_cfg_rsp.init_done = !walk_active_q;
    dem_csr_cfg_rsp.ack = cfg_error_ack_s1 || cfg_read_ack_s2;
    dem_csr_cfg_rsp.error = cfg_error_ack_s1;
    if (cfg_read_ack_s2) begin
      dem_csr_cfg_rsp.rdata = cfg_rdata_s2;
    end
  end

endmodule
