// Grant-request mapper: service profiles, intervals, demand and congestion scaling.
module ask_map
  import ask_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned ALLOCS_PER_PORT = 512
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               timer_map_frame_start,
    input  logic                                               csr_map_pass_start,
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
  localparam int unsigned POS_W = 6;  // position inside an interval of up to 64 frames
  localparam int unsigned FRAMES_LEFT_W = POS_W + 1;
  localparam logic [INTERVAL_LOG_W-1:0] MAX_INTERVAL_LOG = INTERVAL_LOG_W'(6);
  localparam int unsigned SCALE_W = GRANT_WORDS_W + 1;
  localparam int unsigned GUARANTEED_W = BUDGET_W + 2;
  localparam int unsigned LEFT_W = DEMAND_W + 2;  // demand less budgets, signed
  localparam int unsigned OFFSET_W = BUDGET_W + 3;  // budget sums less the probe, signed
  localparam int unsigned ROOM_W = GUARANTEED_W + 2;  // maximum less G, signed

  // Budgets kept per ID between passes.
  typedef struct packed {
    logic poll_pending;  // a poll offered and not granted
    logic [BUDGET_W-1:0] assured;
    logic [BUDGET_W-1:0] fixed;
  } budget_row_t;

  localparam int unsigned BUDGET_ROW_W = $bits(budget_row_t);

  function automatic logic [ROW_W-1:0] profile_row(input logic [PORT_W-1:0] port,
                                                   input logic [ALLOC_W-1:0] alloc);
    return ROW_W'(32'(port) * ALLOCS_PER_PORT + 32'(alloc));
  endfunction

  function automatic logic id_in_range(input logic [PORT_W-1:0] port,
                                       input logic [ALLOC_W-1:0] alloc);
    return (32'(port) < NUM_PORTS) && (32'(alloc) < ALLOCS_PER_PORT);
  endfunction

  // S(x) = floor(x * s / 65,536) for a request below 65,536 words. Each product is reduced to
  // two rows by 3:2 compressors (PRODUCTS below), and the rows are summed here in bytes, each
  // carry picking one of two sums of the next byte through an AND-OR. With a plain multiply,
  // synthesis built long ripple carries into the products.
  localparam int unsigned PRODUCT_W = 2 * GRANT_WORDS_W;  // request times scale, below 2^32
  localparam int unsigned BYTE_W = 8;

  function automatic logic low_carry(input logic [GRANT_WORDS_W-1:0] first,
                                     input logic [GRANT_WORDS_W-1:0] second);
    logic [BYTE_W:0] bottom;
    logic [BYTE_W:0] top;
    logic [BYTE_W:0] top_carried;
    bottom = {1'b0, first[BYTE_W-1:0]} + {1'b0, second[BYTE_W-1:0]};
    top = {1'b0, first[2*BYTE_W-1:BYTE_W]} + {1'b0, second[2*BYTE_W-1:BYTE_W]};
    top_carried = {1'b0, first[2*BYTE_W-1:BYTE_W]} + {1'b0, second[2*BYTE_W-1:BYTE_W]} + 1'b1;
    return (top[BYTE_W] && !bottom[BYTE_W]) || (top_carried[BYTE_W] && bottom[BYTE_W]);
  endfunction

  function automatic logic [GRANT_WORDS_W-1:0] scaled_sum(input logic [PRODUCT_W-1:0] first,
                                                          input logic [PRODUCT_W-1:0] second);
    logic [  BYTE_W:0] low;
    logic [BYTE_W-1:0] high;
    logic [BYTE_W-1:0] high_carried;
    low = {1'b0, first[3*BYTE_W-1:2*BYTE_W]} + {1'b0, second[3*BYTE_W-1:2*BYTE_W]} +
        (BYTE_W + 1)'(low_carry(first[GRANT_WORDS_W-1:0], second[GRANT_WORDS_W-1:0]));
    high = first[4*BYTE_W-1:3*BYTE_W] + second[4*BYTE_W-1:3*BYTE_W];
    high_carried = first[4*BYTE_W-1:3*BYTE_W] + second[4*BYTE_W-1:3*BYTE_W] + 1'b1;
    return {
      (high & {BYTE_W{!low[BYTE_W]}}) | (high_carried & {BYTE_W{low[BYTE_W]}}), low[BYTE_W-1:0]
    };
  endfunction

  // Rows left after each level of 3:2 compressors, starting from one row per bit of a request.
  function automatic int unsigned tree_rows(input int unsigned level);
    int unsigned rows = GRANT_WORDS_W;
    for (int unsigned l = 0; l < level; l++) begin
      rows = 2 * (rows / 3) + rows % 3;
    end
    return rows;
  endfunction

  function automatic int unsigned tree_levels();
    int unsigned levels = 0;
    while (tree_rows(
        levels
    ) > 2) begin
      levels++;
    end
    return levels;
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
  logic [PORT_W-1:0] cfg_port;
  logic [ALLOC_W-1:0] cfg_alloc;
  logic cfg_ack_s1;
  logic cfg_ack_s2;
  logic cfg_busy;
  logic cfg_profile_issue_s0;
  logic cfg_profile_ram_s0;

  assign cfg_port = csr_map_cfg_req.index[ALLOC_W+:PORT_W];
  assign cfg_alloc = csr_map_cfg_req.index[ALLOC_W-1:0];
  assign cfg_profile_req = csr_map_cfg_req.valid && (csr_map_cfg_req.table_id == TBL_PROFILE);
  assign cfg_group_req = csr_map_cfg_req.valid && (csr_map_cfg_req.table_id == TBL_GROUP_SCALE);
  assign cfg_profile_in_range = (32'(csr_map_cfg_req.index) < NUM_PORTS * MAX_ALLOCS_PER_PORT) &&
      id_in_range(
      cfg_port, cfg_alloc
  );

  // A request stays valid for one cycle after its ack, so two cycles are skipped.
  assign cfg_busy = cfg_ack_s1 || cfg_ack_s2;

  // Profile accesses take cycles with no sweep read.
  assign cfg_profile_issue_s0 = cfg_profile_req && !cfg_busy && !walk_active_q &&
      !dba_map_sweep_valid;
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
  budget_row_t budget_wdata;
  budget_row_t budget_rdata_s1;

  always_comb begin
    budget_wen = 1'b0;
    budget_waddr = profile_row(dba_map_budget.port, dba_map_budget.alloc);
    budget_wdata.fixed = dba_map_budget.remaining;
    budget_wdata.assured = dba_map_budget.assured_remaining;
    budget_wdata.poll_pending = dba_map_budget.poll_missed;
    if (walk_active_q) begin
      budget_wen   = walk_write;
      budget_waddr = walk_row_q;
      budget_wdata = '0;
    end else if (dba_map_budget_valid) begin
      budget_wen = id_in_range(dba_map_budget.port, dba_map_budget.alloc);
    end
  end

  ask_ram_2p #(
      .WIDTH(BUDGET_ROW_W),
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

  // DEMAND READS
  // Every sweep reads its demand, which comes back two cycles later.
  assign map_dem_read_valid = dba_map_sweep_valid;
  assign map_dem_read = dba_map_sweep;

  // CONGESTION SCALE
  logic [NUM_GROUPS-1:0][SCALE_W-1:0] group_scale;
  logic scale_ack;
  logic scale_error;
  logic [CFG_DATA_W-1:0] scale_rdata;

  ask_map_scale u_scale (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .timer_scale_frame_start(timer_map_frame_start),
      .csr_scale_pass_start   (csr_map_pass_start),
      .qm_scale_group_yellow  (qm_map_group_yellow),
      .map_scale_cfg_valid    (cfg_group_req),
      .map_scale_cfg_write    (csr_map_cfg_req.write),
      .map_scale_cfg_index    (csr_map_cfg_req.index),
      .map_scale_cfg_command  (csr_map_cfg_req.data[$bits(group_scale_cmd_t)-1:0]),
      .scale_map_cfg_ack      (scale_ack),
      .scale_map_cfg_error    (scale_error),
      .scale_map_cfg_rdata    (scale_rdata),
      .scale_map_scale        (group_scale)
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

  // Only the interval position is taken from the map frame.
  logic map_frame_unused;
  assign map_frame_unused = ^dba_map_frame[FRAME_NO_W-1:POS_W];

  // SWEEP STAGE 1, INTERVAL POSITION AND BUDGETS
  // Interval logs above 6 are served as 64 frames, the longest interval the phase can place.
  logic [INTERVAL_LOG_W-1:0] interval_log_s1;
  logic [POS_W-1:0] pos_mask_s1;
  logic [POS_W-1:0] pos_s1;
  logic opens_s1;
  logic status_mode_s1;
  logic poll_due_s1;
  logic [GRANT_WORDS_W-1:0] poll_s1;
  logic [GRANT_WORDS_W-1:0] probe_s1;
  logic [GRANT_WORDS_W-1:0] extra_s1;  // poll or probe, never both

  assign interval_log_s1 = (profile_rdata_s1.interval_log > MAX_INTERVAL_LOG) ? MAX_INTERVAL_LOG :
      profile_rdata_s1.interval_log;
  assign pos_mask_s1 = POS_W'((FRAMES_LEFT_W'(1) << interval_log_s1) - 1'b1);
  assign pos_s1 = (map_frame_s1 - profile_rdata_s1.phase) & pos_mask_s1;
  assign opens_s1 = (pos_s1 == '0);
  assign status_mode_s1 = profile_rdata_s1.mode == MODE_STATUS;

  // A poll the engine could not grant stays due until a grant serves it.
  assign poll_due_s1 = status_mode_s1 && (opens_s1 || budget_rdata_s1.poll_pending);
  assign poll_s1 = poll_due_s1 ? GRANT_WORDS_W'(1) : '0;
  assign probe_s1 = (!status_mode_s1 && opens_s1) ? profile_rdata_s1.monitor_step : '0;
  assign extra_s1 = status_mode_s1 ? poll_s1 : probe_s1;

  // SWEEP STAGE 1, DEMAND OFFSETS
  // The probe is demand, so it is taken off the budget sums here and stage 2 subtracts one
  // registered offset from the demand. Both budget cases are summed before the position
  // selects one, which keeps the adders beside the interval arithmetic.
  logic [OFFSET_W-1:0] open_fixed_offset_s1;
  logic [OFFSET_W-1:0] open_assured_offset_s1;
  logic [OFFSET_W-1:0] open_non_assured_offset_s1;
  logic [OFFSET_W-1:0] stored_fixed_offset_s1;
  logic [OFFSET_W-1:0] stored_assured_offset_s1;
  logic [OFFSET_W-1:0] stored_non_assured_offset_s1;
  logic [GRANT_WORDS_W-1:0] open_probe_s1;

  assign open_probe_s1 = status_mode_s1 ? '0 : profile_rdata_s1.monitor_step;
  assign open_fixed_offset_s1 = OFFSET_W'(profile_rdata_s1.fixed) - OFFSET_W'(open_probe_s1);
  assign open_assured_offset_s1 = OFFSET_W'(profile_rdata_s1.fixed) +
      OFFSET_W'(profile_rdata_s1.assured) - OFFSET_W'(open_probe_s1);
  assign open_non_assured_offset_s1 = OFFSET_W'(profile_rdata_s1.fixed) +
      OFFSET_W'(profile_rdata_s1.assured) + OFFSET_W'(profile_rdata_s1.non_assured) -
      OFFSET_W'(open_probe_s1);
  assign stored_fixed_offset_s1 = OFFSET_W'(budget_rdata_s1.fixed);
  assign stored_assured_offset_s1 = OFFSET_W'(budget_rdata_s1.fixed) +
      OFFSET_W'(budget_rdata_s1.assured);
  assign stored_non_assured_offset_s1 = OFFSET_W'(budget_rdata_s1.fixed) +
      OFFSET_W'(budget_rdata_s1.assured) + OFFSET_W'(profile_rdata_s1.non_assured);

  // SWEEP STAGE 1, ROOM UNDER THE MAXIMUM
  // The room offset is room_full plus the non-assured demand offset, in which the budgets cancel.
  // Both budget cases are summed and registered, and the position selects one in stage 2.
  // Selected here, synthesis moved the choice in front of one shared adder behind the late
  // position test.
  logic [GRANT_WORDS_W-1:0] open_poll_s1;
  logic [GRANT_WORDS_W-1:0] stored_poll_s1;
  logic [ROOM_W-1:0] open_room_full_s1;
  logic [ROOM_W-1:0] stored_room_full_s1;
  logic [ROOM_W-1:0] open_room_offset_s1;
  logic [ROOM_W-1:0] stored_room_offset_s1;

  assign open_poll_s1 = status_mode_s1 ? GRANT_WORDS_W'(1) : '0;
  assign stored_poll_s1 = (status_mode_s1 && budget_rdata_s1.poll_pending) ? GRANT_WORDS_W'(1) : '0;
  assign open_room_full_s1 = ROOM_W'(profile_rdata_s1.maximum) - ROOM_W'(open_poll_s1) -
      ROOM_W'(profile_rdata_s1.fixed) - ROOM_W'(profile_rdata_s1.assured);
  assign stored_room_full_s1 = ROOM_W'(profile_rdata_s1.maximum) - ROOM_W'(stored_poll_s1) -
      ROOM_W'(budget_rdata_s1.fixed) - ROOM_W'(budget_rdata_s1.assured);
  assign open_room_offset_s1 = ROOM_W'(profile_rdata_s1.maximum) - ROOM_W'(open_poll_s1) +
      ROOM_W'(profile_rdata_s1.non_assured) - ROOM_W'(open_probe_s1);
  assign stored_room_offset_s1 = ROOM_W'(profile_rdata_s1.maximum) - ROOM_W'(stored_poll_s1) +
      ROOM_W'(profile_rdata_s1.non_assured);

  // SWEEP STAGE 1, SCALED NON-ASSURED BUDGET
  // S(non_assured) is taken here as two rows whose high halves and low carry are registered, so
  // stage 2 adds them into its room sums and holds no multiplier. With the product formed in
  // stage 2, the best-effort choice had a multiplier, a subtraction and a compare in series
  // behind the demand.
  localparam int unsigned TREE_LEVELS = tree_levels();
  localparam int unsigned PRODUCTS = 3;  // S(non_assured) in stage 1, N and B in stage 3
  localparam int unsigned BUDGET_PRODUCT = 0;
  localparam int unsigned NON_ASSURED_PRODUCT = 1;
  localparam int unsigned BEST_EFFORT_PRODUCT = 2;

  logic [SCALE_W-1:0] scale_s1;
  logic [PRODUCTS-1:0][GRANT_WORDS_W-1:0] product_words;
  logic [PRODUCTS-1:0][SCALE_W-1:0] product_scale;
  logic [PRODUCTS-1:0][PRODUCT_W-1:0] product_first;
  logic [PRODUCTS-1:0][PRODUCT_W-1:0] product_second;

  assign scale_s1 = group_scale[profile_rdata_s1.group];

  // PRODUCTS
  // Every row is at most the product, which is below 2^32, so no carry is lost at the top.
  for (genvar m = 0; m < PRODUCTS; m++) begin : g_product
    for (genvar l = 0; l <= TREE_LEVELS; l++) begin : g_tree
      localparam int unsigned ROWS = tree_rows(l);
      logic [PRODUCT_W-1:0] rows[ROWS];

      if (l == 0) begin : g_partial
        for (genvar b = 0; b < ROWS; b++) begin : g_row
          assign rows[b] = product_words[m][b] ? (PRODUCT_W'(product_scale[m]) << b) : '0;
        end
      end else begin : g_compress
        localparam int unsigned ABOVE = tree_rows(l - 1);
        for (genvar g = 0; g < ABOVE / 3; g++) begin : g_group
          logic [PRODUCT_W-1:0] first;
          logic [PRODUCT_W-1:0] second;
          logic [PRODUCT_W-1:0] third;
          logic [PRODUCT_W-2:0] majority;
          assign first = g_tree[l-1].rows[3*g];
          assign second = g_tree[l-1].rows[3*g+1];
          assign third = g_tree[l-1].rows[3*g+2];
          assign majority = (first[PRODUCT_W-2:0] & second[PRODUCT_W-2:0]) |
              (first[PRODUCT_W-2:0] & third[PRODUCT_W-2:0]) |
              (second[PRODUCT_W-2:0] & third[PRODUCT_W-2:0]);
          assign rows[2*g] = first ^ second ^ third;
          assign rows[2*g+1] = {majority, 1'b0};
        end
        for (genvar r = 0; r < ABOVE % 3; r++) begin : g_pass
          assign rows[2*(ABOVE/3)+r] = g_tree[l-1].rows[3*(ABOVE/3)+r];
        end
      end
    end

    assign product_first[m]  = g_tree[TREE_LEVELS].rows[0];
    assign product_second[m] = g_tree[TREE_LEVELS].rows[1];
  end

  assign product_words[BUDGET_PRODUCT] = profile_rdata_s1.non_assured;
  assign product_scale[BUDGET_PRODUCT] = scale_s1;

  // SWEEP STAGE 2, OPERANDS REGISTERED
  logic sweep_valid_s2;
  logic sweep_live_s2;
  logic [PORT_W-1:0] sweep_port_s2;
  logic enable_s2;
  logic status_poll_s2;
  logic [TERM_W-1:0] terminal_s2;
  logic [WEIGHT_W-1:0] weight_s2;
  logic [FRAMES_LEFT_W-1:0] frames_left_s2;
  logic [BUDGET_W-1:0] fixed_s2;
  logic [BUDGET_W-1:0] assured_s2;
  logic [GRANT_WORDS_W-1:0] poll_s2;
  logic [GRANT_WORDS_W-1:0] extra_s2;
  logic [OFFSET_W-1:0] fixed_offset_s2;
  logic [OFFSET_W-1:0] assured_offset_s2;
  logic [OFFSET_W-1:0] non_assured_offset_s2;
  logic [GRANT_WORDS_W-1:0] non_assured_s2;
  logic [GRANT_WORDS_W-1:0] maximum_s2;
  logic [SCALE_W-1:0] scale_s2;
  logic [GRANT_WORDS_W-1:0] scaled_first_s2;  // S(non_assured) = first + second + carry
  logic [GRANT_WORDS_W-1:0] scaled_second_s2;
  logic scaled_carry_s2;
  logic opens_s2;
  logic [ROOM_W-1:0] open_room_full_s2;
  logic [ROOM_W-1:0] stored_room_full_s2;
  logic [ROOM_W-1:0] open_room_offset_s2;
  logic [ROOM_W-1:0] stored_room_offset_s2;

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
      enable_s2 <= profile_rdata_s1.enable;
      status_poll_s2 <= poll_due_s1;
      terminal_s2 <= profile_rdata_s1.terminal;
      weight_s2 <= profile_rdata_s1.weight;
      frames_left_s2 <= (FRAMES_LEFT_W'(1) << interval_log_s1) - FRAMES_LEFT_W'(pos_s1);
      fixed_s2 <= opens_s1 ? profile_rdata_s1.fixed : budget_rdata_s1.fixed;
      assured_s2 <= opens_s1 ? profile_rdata_s1.assured : budget_rdata_s1.assured;
      poll_s2 <= poll_s1;
      extra_s2 <= extra_s1;
      fixed_offset_s2 <= opens_s1 ? open_fixed_offset_s1 : stored_fixed_offset_s1;
      assured_offset_s2 <= opens_s1 ? open_assured_offset_s1 : stored_assured_offset_s1;
      non_assured_offset_s2 <= opens_s1 ? open_non_assured_offset_s1 : stored_non_assured_offset_s1;
      non_assured_s2 <= profile_rdata_s1.non_assured;
      maximum_s2 <= profile_rdata_s1.maximum;
      scale_s2 <= scale_s1;
      scaled_first_s2 <= product_first[BUDGET_PRODUCT][PRODUCT_W-1:GRANT_WORDS_W];
      scaled_second_s2 <= product_second[BUDGET_PRODUCT][PRODUCT_W-1:GRANT_WORDS_W];
      scaled_carry_s2 <= low_carry(
          product_first[BUDGET_PRODUCT][GRANT_WORDS_W-1:0],
          product_second[BUDGET_PRODUCT][GRANT_WORDS_W-1:0]
      );
      opens_s2 <= opens_s1;
      open_room_full_s2 <= open_room_full_s1;
      stored_room_full_s2 <= stored_room_full_s1;
      open_room_offset_s2 <= open_room_offset_s1;
      stored_room_offset_s2 <= stored_room_offset_s1;
    end
  end

  // SUPPRESSION AT PASS START
  // The terminal rows are copied in the pass-start cycle and the copy serves the whole pass.
  // Outcomes and row clears land while the sweep runs, and read live they would drop a terminal
  // from part of a map.
  logic [NUM_PORTS-1:0][TERMS_PER_PORT-1:0] pass_suppressed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_suppressed_q <= '0;
    end else if (csr_map_pass_start) begin
      pass_suppressed_q <= tl_map_suppressed;
    end
  end

  // SWEEP STAGE 2, SUPPRESSION
  logic suppressed_s2;
  logic active_s2;

  always_comb begin
    suppressed_s2 = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (32'(sweep_port_s2) == p) begin
        suppressed_s2 = pass_suppressed_q[p][terminal_s2];
      end
    end
  end

  // An ID whose demand read went unanswered requests nothing, which keeps the valid off the
  // arithmetic below.
  assign active_s2 = sweep_live_s2 && enable_s2 && !suppressed_s2 && dem_map_demand_valid;

  // SWEEP STAGE 2, DEMAND LEFT AFTER EACH BUDGET
  // The three differences and every candidate sum are formed side by side from registered
  // operands, and the signs only select. The demand here includes the probe.
  logic [LEFT_W-1:0] demand_s2;
  logic [LEFT_W-1:0] after_fixed_s2;
  logic [LEFT_W-1:0] after_assured_s2;
  logic [LEFT_W-1:0] after_non_assured_s2;
  logic short_of_fixed_s2;
  logic short_of_assured_s2;
  logic short_of_non_assured_s2;

  assign demand_s2 = LEFT_W'(dem_map_demand);
  assign after_fixed_s2 = demand_s2 - LEFT_W'($signed(fixed_offset_s2));
  assign after_assured_s2 = demand_s2 - LEFT_W'($signed(assured_offset_s2));
  assign after_non_assured_s2 = demand_s2 - LEFT_W'($signed(non_assured_offset_s2));
  assign short_of_fixed_s2 = after_fixed_s2[LEFT_W-1];
  assign short_of_assured_s2 = after_assured_s2[LEFT_W-1];
  assign short_of_non_assured_s2 = after_non_assured_s2[LEFT_W-1];

  // SWEEP STAGE 2, GUARANTEED AND NON-ASSURED
  // The non-assured words are only chosen here and are scaled in stage 3, so the demand
  // subtraction and the multiplier sit in different stages.
  logic [GUARANTEED_W-1:0] guaranteed_s2;
  logic [GRANT_WORDS_W-1:0] non_assured_words_s2;  // words before scaling
  logic [SCALE_W-1:0] best_effort_cap_s2;  // d1 - ga - na, held at 65,536
  logic [GUARANTEED_W-1:0] guaranteed_fixed_s2;
  logic [GUARANTEED_W-1:0] guaranteed_demand_s2;
  logic [GUARANTEED_W-1:0] guaranteed_full_s2;

  assign guaranteed_fixed_s2 = GUARANTEED_W'(poll_s2) + GUARANTEED_W'(fixed_s2);
  assign guaranteed_demand_s2 = GUARANTEED_W'(extra_s2) + GUARANTEED_W'(demand_s2);
  assign guaranteed_full_s2 = GUARANTEED_W'(poll_s2) + GUARANTEED_W'(fixed_s2) +
      GUARANTEED_W'(assured_s2);

  always_comb begin
    if (short_of_fixed_s2) begin
      guaranteed_s2 = guaranteed_fixed_s2;
    end else if (short_of_assured_s2) begin
      guaranteed_s2 = guaranteed_demand_s2;
    end else begin
      guaranteed_s2 = guaranteed_full_s2;
    end

    // Below the assured budget the demand left is under the non-assured cap, so it fits 16 bits.
    if (short_of_assured_s2) begin
      non_assured_words_s2 = '0;
    end else if (short_of_non_assured_s2) begin
      non_assured_words_s2 = after_assured_s2[GRANT_WORDS_W-1:0];
    end else begin
      non_assured_words_s2 = non_assured_s2;
    end

    if (short_of_non_assured_s2) begin
      best_effort_cap_s2 = '0;
    end else if (after_non_assured_s2[LEFT_W-2:GRANT_WORDS_W] != '0) begin
      best_effort_cap_s2 = SCALE_W'(1) << GRANT_WORDS_W;
    end else begin
      best_effort_cap_s2 = SCALE_W'(after_non_assured_s2[GRANT_WORDS_W-1:0]);
    end
  end

  // SWEEP STAGE 2, ROOM UNDER THE MAXIMUM
  logic [ROOM_W-1:0] room_full_s2;  // maximum - q - bf - ba, signed
  logic [ROOM_W-1:0] room_offset_s2;  // maximum - q + non_assured - p, signed

  assign room_full_s2   = opens_s2 ? open_room_full_s2 : stored_room_full_s2;
  assign room_offset_s2 = opens_s2 ? open_room_offset_s2 : stored_room_offset_s2;

  // SWEEP STAGE 2, BEST-EFFORT WORDS
  // S is monotonic, so S(min(room, cap)) is S of the smaller one, and the choice is made here so
  // that stage 3 has a single product. With room = room_full - S(non_assured) and
  // cap = d - (bf + ba + non_assured - p), room < cap is S(non_assured) + d > room_offset, one
  // sum and compare behind the demand and the product. A short demand gives a zero cap and a
  // zero request, and a cap held at 65,536 is above any room.
  //
  // S(non_assured) enters each sum as its two registered halves and the carry. A demand of
  // 2^(ROOM_W - 1) or more is above any room offset, so it is held there to keep that sum short.
  localparam int unsigned ROOM_SUM_W = ROOM_W + 1;
  localparam int unsigned OVER_W = ROOM_W + 2;

  logic [ROOM_SUM_W-1:0] room_left_s2;  // room_full - S(non_assured), signed
  logic [GRANT_WORDS_W-1:0] room_low_s2;
  logic room_positive_s2;
  logic cap_held_s2;
  logic [ROOM_W-1:0] demand_held_s2;
  logic [OVER_W-1:0] demand_over_s2;  // S(non_assured) + d - room_offset - 1, signed
  logic room_below_demand_s2;
  logic [GRANT_WORDS_W-1:0] best_effort_words_s2;  // words before scaling

  assign room_left_s2 = ROOM_SUM_W'($signed(
      room_full_s2
  )) - ROOM_SUM_W'(scaled_first_s2) - ROOM_SUM_W'(scaled_second_s2) - ROOM_SUM_W'(scaled_carry_s2);
  assign room_low_s2 = room_left_s2[GRANT_WORDS_W-1:0];
  assign room_positive_s2 = $signed(room_left_s2) > 0;
  assign cap_held_s2 = best_effort_cap_s2[GRANT_WORDS_W];
  assign demand_held_s2 = (demand_s2[LEFT_W-1:ROOM_W-1] != '0) ? (ROOM_W'(1) << (ROOM_W - 1)) :
      ROOM_W'(demand_s2[ROOM_W-2:0]);
  assign demand_over_s2 = OVER_W'(scaled_first_s2) + OVER_W'(scaled_second_s2) +
      OVER_W'(scaled_carry_s2) + OVER_W'(demand_held_s2) + OVER_W'($signed(
      ~room_offset_s2
  ));
  assign room_below_demand_s2 = !demand_over_s2[OVER_W-1];

  always_comb begin
    if (!room_positive_s2 || short_of_non_assured_s2) begin
      best_effort_words_s2 = '0;
    end else if (cap_held_s2 || room_below_demand_s2) begin
      best_effort_words_s2 = room_low_s2;
    end else begin
      best_effort_words_s2 = best_effort_cap_s2[GRANT_WORDS_W-1:0];
    end
  end

  // SWEEP STAGE 3
  logic sweep_valid_s3;
  logic sweep_live_s3;
  logic active_s3;
  logic report_req_s3;
  logic [TERM_W-1:0] terminal_s3;
  logic [WEIGHT_W-1:0] weight_s3;
  logic [FRAMES_LEFT_W-1:0] frames_left_s3;
  logic [BUDGET_W-1:0] fixed_s3;
  logic [BUDGET_W-1:0] assured_s3;
  logic [GRANT_WORDS_W-1:0] poll_s3;
  logic [GRANT_WORDS_W-1:0] maximum_s3;
  logic [SCALE_W-1:0] scale_s3;
  logic [GUARANTEED_W-1:0] guaranteed_s3;
  logic [GRANT_WORDS_W-1:0] non_assured_words_s3;
  logic [GRANT_WORDS_W-1:0] best_effort_words_s3;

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
      report_req_s3 <= active_s2 && status_poll_s2;
      terminal_s3 <= terminal_s2;
      weight_s3 <= weight_s2;
      frames_left_s3 <= frames_left_s2;
      fixed_s3 <= fixed_s2;
      assured_s3 <= assured_s2;
      poll_s3 <= poll_s2;
      maximum_s3 <= maximum_s2;
      scale_s3 <= scale_s2;
      guaranteed_s3 <= guaranteed_s2;
      non_assured_words_s3 <= non_assured_words_s2;
      best_effort_words_s3 <= best_effort_words_s2;
    end
  end

  // SWEEP STAGE 3, SCALED REQUESTS
  logic [GRANT_WORDS_W-1:0] non_assured_s3;
  logic [GRANT_WORDS_W-1:0] best_effort_s3;

  assign product_words[NON_ASSURED_PRODUCT] = non_assured_words_s3;
  assign product_scale[NON_ASSURED_PRODUCT] = scale_s3;
  assign product_words[BEST_EFFORT_PRODUCT] = best_effort_words_s3;
  assign product_scale[BEST_EFFORT_PRODUCT] = scale_s3;

  assign non_assured_s3 = scaled_sum(
      product_first[NON_ASSURED_PRODUCT], product_second[NON_ASSURED_PRODUCT]
  );
  assign best_effort_s3 = scaled_sum(
      product_first[BEST_EFFORT_PRODUCT], product_second[BEST_EFFORT_PRODUCT]
  );

  // SWEEP STAGE 3, REQUEST
  request_t request_s3;

  always_comb begin
    request_s3 = '0;
    if (sweep_live_s3) begin
      request_s3.active = active_s3;
      request_s3.terminal = terminal_s3;
      request_s3.report_req = report_req_s3;
      request_s3.frames_left = frames_left_s3;
      request_s3.budget = fixed_s3;
      request_s3.assured_budget = assured_s3;
      request_s3.weight = weight_s3;
      request_s3.maximum = maximum_s3;
      if (active_s3) begin
        request_s3.poll = poll_s3;
        request_s3.guaranteed = guaranteed_s3;
        request_s3.non_assured = non_assured_s3;
        request_s3.best_effort = best_effort_s3;
      end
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

  // TABLE RESPONSE
  logic cfg_profile_ack_s1;
  logic cfg_error_s1;
  logic cfg_profile_read_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_ack_s2 <= 1'b0;
      cfg_profile_ack_s1 <= 1'b0;
      cfg_error_s1 <= 1'b0;
      cfg_profile_read_s1 <= 1'b0;
    end else begin
      cfg_ack_s2 <= cfg_ack_s1;
      cfg_profile_ack_s1 <= cfg_profile_issue_s0;
      cfg_error_s1 <= cfg_profile_issue_s0 && !cfg_profile_in_range;
      cfg_profile_read_s1 <= cfg_profile_ram_s0 && !csr_map_cfg_req.write;
    end
  end

  assign cfg_ack_s1 = cfg_profile_ack_s1;

  always_comb begin
    map_csr_cfg_rsp = '0;
    map_csr_cfg_rsp.init_done = !walk_active_q;
    map_csr_cfg_rsp.ack = cfg_profile_ack_s1 || scale_ack;
    map_csr_cfg_rsp.error = cfg_error_s1 || scale_error;
    if (cfg_profile_read_s1) begin
      map_csr_cfg_rsp.rdata = CFG_DATA_W'(profile_rdata_s1);
    end else begin
      map_csr_cfg_rsp.rdata = scale_rdata;
    end
  end

endmodule
