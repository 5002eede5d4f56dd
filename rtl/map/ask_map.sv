// Grant-request mapper: service profiles, intervals and congestion scaling.
module ask_map
  import ask_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned ALLOCS_PER_PORT = 512
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               timer_map_frame_start,
    input  logic                                               dba_map_sweep_valid,
    input  sweep_req_t                                         dba_map_sweep,
    input  logic          [FRAME_NO_W-1:0]                     dba_map_frame,
    output logic                                               map_dba_request_valid,
    output request_t                                           map_dba_request,
    input  logic                                               dba_map_budget_valid,
    input  budget_write_t                                      dba_map_budget,
    output logic                                               map_dem_read_valid,
    output sweep_req_t                                         map_dem_read,
    input  logic                                               dem_map_demand_valid,
    input  logic          [  DEMAND_W-1:0]                     dem_map_demand,
    input  logic          [NUM_GROUPS-1:0][       BYTES_W-1:0] qm_map_group_yellow,
    input  logic          [ NUM_PORTS-1:0][TERMS_PER_PORT-1:0] tl_map_suppressed,
    input  cfg_req_t                                           csr_map_cfg_req,
    output cfg_rsp_t                                           map_csr_cfg_rsp
);

  localparam int unsigned PROFILE_ROWS = NUM_PORTS * ALLOCS_PER_PORT;
  localparam int unsigned ROW_W = (PROFILE_ROWS > 1) ? $clog2(PROFILE_ROWS) : 1;
  localparam int unsigned PROFILE_W = $bits(profile_row_t);
  localparam int unsigned GROUP_SCALE_W = $bits(group_scale_row_t);
  localparam int unsigned POS_W = 6;  // position inside an interval of up to 64 frames
  localparam int unsigned FRAMES_LEFT_W = POS_W + 1;
  localparam logic [INTERVAL_LOG_W-1:0] MAX_INTERVAL_LOG = INTERVAL_LOG_W'(6);

  // Fields of a profile row that the request needs.
  typedef struct packed {
    logic enable;
    demand_mode_e mode;
    logic [TERM_W-1:0] terminal;
    logic [INTERVAL_LOG_W-1:0] interval_log;
    logic [POS_W-1:0] phase;
    logic [WEIGHT_W-1:0] weight;
    logic [BUDGET_W-1:0] fixed;
    logic [GRANT_WORDS_W-1:0] maximum;
  } profile_use_t;

  function automatic logic [ROW_W-1:0] profile_row(input logic [PORT_W-1:0] port,
                                                   input logic [ALLOC_W-1:0] alloc);
    return ROW_W'(32'(port) * ALLOCS_PER_PORT + 32'(alloc));
  endfunction

  function automatic logic id_in_range(input logic [PORT_W-1:0] port,
                                       input logic [ALLOC_W-1:0] alloc);
    return (32'(port) < NUM_PORTS) && (32'(alloc) < ALLOCS_PER_PORT);
  endfunction

  // RESET WALK
  // Both RAMs are cleared together. The walk yields the profile port to the sweep.
  logic walk_active_q;
  logic [ROW_W-1:0] walk_row_q;
  logic walk_write;

  assign walk_write = walk_active_q && !dba_map_sweep_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b1;
      walk_row_q <= '0;
    end else if (walk_write) begin
      walk_row_q <= walk_row_q + 1'b1;
      if (32'(walk_row_q) == PROFILE_ROWS - 1) begin
        walk_active_q <= 1'b0;
      end
    end
  end

  // TABLE COMMAND DECODE
  logic cfg_profile_req;
  logic cfg_group_req;
  logic cfg_profile_in_range;
  logic cfg_group_in_range;
  logic [PORT_W-1:0] cfg_port;
  logic [ALLOC_W-1:0] cfg_alloc;
  logic cfg_ack_s1;
  logic cfg_ack_s2;
  logic cfg_busy;
  logic cfg_profile_issue_s0;
  logic cfg_group_issue_s0;
  logic cfg_profile_ram_s0;

  assign cfg_port = csr_map_cfg_req.index[ALLOC_W+:PORT_W];
  assign cfg_alloc = csr_map_cfg_req.index[ALLOC_W-1:0];
  assign cfg_profile_req = csr_map_cfg_req.valid && (csr_map_cfg_req.table_id == TBL_PROFILE);
  assign cfg_group_req = csr_map_cfg_req.valid && (csr_map_cfg_req.table_id == TBL_GROUP_SCALE);
  assign cfg_profile_in_range = (32'(csr_map_cfg_req.index) < NUM_PORTS * MAX_ALLOCS_PER_PORT) &&
      id_in_range(
      cfg_port, cfg_alloc
  );
  assign cfg_group_in_range = 32'(csr_map_cfg_req.index) < NUM_GROUPS;

  // A request stays valid for one cycle after its ack, so two cycles are skipped.
  assign cfg_busy = cfg_ack_s1 || cfg_ack_s2;

  // Profile accesses take cycles with no sweep read.
  assign cfg_profile_issue_s0 = cfg_profile_req && !cfg_busy && !walk_active_q &&
      !dba_map_sweep_valid;
  assign cfg_group_issue_s0 = cfg_group_req && !cfg_busy;
  assign cfg_profile_ram_s0 = cfg_profile_issue_s0 && cfg_profile_in_range;

  // PROFILE RAM
  logic profile_en;
  logic profile_we;
  logic [ROW_W-1:0] profile_addr;
  logic [PROFILE_W-1:0] profile_wdata;
  profile_row_t profile_rdata_s1;
  logic [ROW_W-1:0] sweep_row_s0;

  assign sweep_row_s0 = profile_row(dba_map_sweep.port, dba_map_sweep.alloc);

  always_comb begin
    profile_en = 1'b0;
    profile_we = 1'b0;
    profile_addr = sweep_row_s0;
    profile_wdata = '0;
    if (dba_map_sweep_valid) begin
      profile_en = 1'b1;
    end else if (walk_active_q) begin
      profile_en   = 1'b1;
      profile_we   = 1'b1;
      profile_addr = walk_row_q;
    end else if (cfg_profile_ram_s0) begin
      profile_en = 1'b1;
      profile_we = csr_map_cfg_req.write;
      profile_addr = profile_row(cfg_port, cfg_alloc);
      profile_wdata = csr_map_cfg_req.data[PROFILE_W-1:0];
    end
  end

  ask_ram_1p #(
      .WIDTH(PROFILE_W),
      .DEPTH(PROFILE_ROWS)
  ) u_profile_ram (
      .clk  (clk),
      .en   (profile_en),
      .we   (profile_we),
      .addr (profile_addr),
      .wdata(profile_wdata),
      .rdata(profile_rdata_s1)
  );

  // BUDGET RAM
  // Engine writes are dropped during the walk, when every budget is still zero.
  logic budget_wen;
  logic [ROW_W-1:0] budget_waddr;
  logic [BUDGET_W-1:0] budget_wdata;
  logic [BUDGET_W-1:0] budget_rdata_s1;

  always_comb begin
    budget_wen   = 1'b0;
    budget_waddr = profile_row(dba_map_budget.port, dba_map_budget.alloc);
    budget_wdata = dba_map_budget.remaining;
    if (walk_active_q) begin
      budget_wen   = walk_write;
      budget_waddr = walk_row_q;
      budget_wdata = '0;
    end else if (dba_map_budget_valid) begin
      budget_wen = id_in_range(dba_map_budget.port, dba_map_budget.alloc);
    end
  end

  ask_ram_2p #(
      .WIDTH(BUDGET_W),
      .DEPTH(PROFILE_ROWS)
  ) u_budget_ram (
      .clk  (clk),
      .ren  (dba_map_sweep_valid),
      .raddr(sweep_row_s0),
      .rdata(budget_rdata_s1),
      .wen  (budget_wen),
      .waddr(budget_waddr),
      .wdata(budget_wdata)
  );

  // SWEEP STAGE 1, RAM READ
  logic sweep_valid_s1;
  logic sweep_live_s1;  // row cleared and ID in range
  logic [PORT_W-1:0] sweep_port_s1;
  logic [POS_W-1:0] map_frame_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_valid_s1 <= 1'b0;
    end else begin
      sweep_valid_s1 <= dba_map_sweep_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (dba_map_sweep_valid) begin
      sweep_live_s1 <= !walk_active_q && id_in_range(dba_map_sweep.port, dba_map_sweep.alloc);
      sweep_port_s1 <= dba_map_sweep.port;
      map_frame_s1  <= dba_map_frame[POS_W-1:0];
    end
  end

  // Only the interval position is taken from the map frame, and frame start waits for the
  // group depth sampling of the scaled classes
  logic map_inputs_unused;
  assign map_inputs_unused = ^{dba_map_frame[FRAME_NO_W-1:POS_W], timer_map_frame_start};

  // SWEEP STAGE 2, PROFILE REGISTERED
  logic sweep_valid_s2;
  logic sweep_live_s2;
  logic [PORT_W-1:0] sweep_port_s2;
  logic [POS_W-1:0] map_frame_s2;
  profile_use_t profile_s2;
  logic [BUDGET_W-1:0] stored_budget_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_valid_s2 <= 1'b0;
    end else begin
      sweep_valid_s2 <= sweep_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (sweep_valid_s1) begin
      sweep_live_s2 <= sweep_live_s1;
      sweep_port_s2 <= sweep_port_s1;
      map_frame_s2 <= map_frame_s1;
      profile_s2.enable <= profile_rdata_s1.enable;
      profile_s2.mode <= profile_rdata_s1.mode;
      profile_s2.terminal <= profile_rdata_s1.terminal;
      profile_s2.interval_log <= profile_rdata_s1.interval_log;
      profile_s2.phase <= profile_rdata_s1.phase;
      profile_s2.weight <= profile_rdata_s1.weight;
      profile_s2.fixed <= profile_rdata_s1.fixed;
      profile_s2.maximum <= profile_rdata_s1.maximum;
      stored_budget_s2 <= budget_rdata_s1;
    end
  end

  // SWEEP STAGE 2, INTERVAL POSITION
  // Interval logs above 6 are served as 64 frames, the longest interval the phase can place.
  logic [INTERVAL_LOG_W-1:0] interval_log_s2;
  logic [POS_W-1:0] pos_mask_s2;
  logic [POS_W-1:0] pos_s2;
  logic opens_s2;
  logic suppressed_s2;
  logic active_s2;

  assign interval_log_s2 = (profile_s2.interval_log > MAX_INTERVAL_LOG) ? MAX_INTERVAL_LOG :
      profile_s2.interval_log;
  assign pos_mask_s2 = POS_W'((FRAMES_LEFT_W'(1) << interval_log_s2) - 1'b1);
  assign pos_s2 = (map_frame_s2 - profile_s2.phase) & pos_mask_s2;
  assign opens_s2 = (pos_s2 == '0);

  always_comb begin
    suppressed_s2 = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (32'(sweep_port_s2) == p) begin
        suppressed_s2 = tl_map_suppressed[p][profile_s2.terminal];
      end
    end
  end

  assign active_s2 = sweep_live_s2 && profile_s2.enable && !suppressed_s2;

  // SWEEP STAGE 3, BUDGET
  logic sweep_valid_s3;
  logic sweep_live_s3;
  logic active_s3;
  logic report_req_s3;
  logic [BUDGET_W-1:0] budget_s3;
  logic [FRAMES_LEFT_W-1:0] frames_left_s3;
  logic [TERM_W-1:0] terminal_s3;
  logic [WEIGHT_W-1:0] weight_s3;
  logic [GRANT_WORDS_W-1:0] maximum_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_valid_s3 <= 1'b0;
    end else begin
      sweep_valid_s3 <= sweep_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (sweep_valid_s2) begin
      sweep_live_s3 <= sweep_live_s2;
      active_s3 <= active_s2;
      report_req_s3 <= active_s2 && (profile_s2.mode == MODE_STATUS) && opens_s2;
      budget_s3 <= opens_s2 ? profile_s2.fixed : stored_budget_s2;
      frames_left_s3 <= (FRAMES_LEFT_W'(1) << interval_log_s2) - FRAMES_LEFT_W'(pos_s2);
      terminal_s3 <= profile_s2.terminal;
      weight_s3 <= profile_s2.weight;
      maximum_s3 <= profile_s2.maximum;
    end
  end

  // SWEEP STAGE 4, REQUEST
  request_t request_s3;

  always_comb begin
    request_s3 = '0;
    if (sweep_live_s3) begin
      request_s3.active = active_s3;
      request_s3.terminal = terminal_s3;
      request_s3.report_req = report_req_s3;
      request_s3.frames_left = frames_left_s3;
      request_s3.budget = budget_s3;
      request_s3.poll = GRANT_WORDS_W'(report_req_s3);
      request_s3.guaranteed = active_s3 ? ((BUDGET_W + 2)'(budget_s3) + (BUDGET_W + 2)'(report_req_s3)) : '0;
      request_s3.weight = weight_s3;
      request_s3.maximum = maximum_s3;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_dba_request_valid <= 1'b0;
    end else begin
      map_dba_request_valid <= sweep_valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (sweep_valid_s3) begin
      map_dba_request <= request_s3;
    end
  end

  // GROUP SCALING TABLE
  group_scale_row_t [NUM_GROUPS-1:0] group_scale_q;
  logic [GROUP_W-1:0] cfg_group;

  assign cfg_group = csr_map_cfg_req.index[GROUP_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_scale_q <= '0;
    end else if (cfg_group_issue_s0 && cfg_group_in_range && csr_map_cfg_req.write) begin
      group_scale_q[cfg_group] <= csr_map_cfg_req.data[GROUP_SCALE_W-1:0];
    end
  end

  // TABLE RESPONSE
  logic cfg_error_s1;
  logic cfg_profile_read_s1;
  logic [GROUP_SCALE_W-1:0] cfg_group_rdata_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_ack_s1 <= 1'b0;
      cfg_ack_s2 <= 1'b0;
      cfg_error_s1 <= 1'b0;
      cfg_profile_read_s1 <= 1'b0;
      cfg_group_rdata_s1 <= '0;
    end else begin
      cfg_ack_s1 <= cfg_profile_issue_s0 || cfg_group_issue_s0;
      cfg_ack_s2 <= cfg_ack_s1;
      cfg_error_s1 <= (cfg_profile_issue_s0 && !cfg_profile_in_range) ||
          (cfg_group_issue_s0 && !cfg_group_in_range);
      cfg_profile_read_s1 <= cfg_profile_ram_s0 && !csr_map_cfg_req.write;
      if (cfg_group_issue_s0 && cfg_group_in_range && !csr_map_cfg_req.write) begin
        cfg_group_rdata_s1 <= group_scale_q[cfg_group];
      end else begin
        cfg_group_rdata_s1 <= '0;
      end
    end
  end

  always_comb begin
    map_csr_cfg_rsp = '0;
    map_csr_cfg_rsp.init_done = !walk_active_q;
    map_csr_cfg_rsp.ack = cfg_ack_s1;
    map_csr_cfg_rsp.error = cfg_error_s1;
    if (cfg_profile_read_s1) begin
      map_csr_cfg_rsp.rdata = CFG_DATA_W'(profile_rdata_s1);
    end else begin
      map_csr_cfg_rsp.rdata = CFG_DATA_W'(cfg_group_rdata_s1);
    end
  end

  // DEMAND READS
  // No class reads demand until the scaled classes are built.
  assign map_dem_read_valid = 1'b0;
  assign map_dem_read = '0;

endmodule
