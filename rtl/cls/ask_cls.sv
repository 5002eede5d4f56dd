// VLAN classifier with per-port frame slots.
module ask_cls
  import ask_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned NUM_POLICERS = 4096
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic        [    NOW_W-1:0] timer_cls_now,
    input  logic        [NUM_PORTS-1:0] ing_cls_desc_valid,
    input  frame_desc_t [NUM_PORTS-1:0] ing_cls_desc,
    output logic                        cls_pol_op_valid,
    output pol_op_t                     cls_pol_op,
    output logic                        cls_qm_desc_valid,
    output cls_desc_t                   cls_qm_desc,
    output logic                        cls_csr_vlan_invalid,
    input  cfg_req_t                    csr_cls_cfg_req,
    output cfg_rsp_t                    cls_csr_cfg_rsp
);

  localparam int unsigned VLAN_ROW_W = $bits(vlan_row_t);
  localparam int unsigned SLOT_W = $clog2(SLOT_PERIOD);
  localparam int unsigned SLOT_SPACING = SLOT_PERIOD / MAX_PORTS;
  localparam int unsigned PHASE_W = $clog2(SLOT_SPACING);
  localparam logic [VID_W-1:0] LAST_VID = VID_W'(NUM_VLANS - 1);

  // SLOT CYCLES
  logic [NUM_PORTS-1:0] slot_port_now;
  logic                 slot_phase_now;  // a slot cycle of some port, kept free of table accesses

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_slot
    assign slot_port_now[p] = timer_cls_now[SLOT_W-1:0] == SLOT_W'(SLOT_SPACING * p);
  end

  assign slot_phase_now = timer_cls_now[PHASE_W-1:0] == '0;

  logic now_high_unused;
  assign now_high_unused = ^timer_cls_now[NOW_W-1:SLOT_W];

  // DESCRIPTOR HOLD PER PORT
  logic        [NUM_PORTS-1:0] hold_pending;
  frame_desc_t [NUM_PORTS-1:0] hold_desc;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_hold
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_pending[p] <= 1'b0;
      end else if (ing_cls_desc_valid[p]) begin
        hold_pending[p] <= 1'b1;
      end else if (slot_port_now[p]) begin
        hold_pending[p] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (ing_cls_desc_valid[p]) begin
        hold_desc[p] <= ing_cls_desc[p];
      end
    end
  end

  // LOOKUP SELECT
  logic        lookup_valid_s0;
  frame_desc_t lookup_desc_s0;

  always_comb begin
    lookup_valid_s0 = 1'b0;
    lookup_desc_s0  = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (slot_port_now[p]) begin
        lookup_valid_s0 = hold_pending[p];
        lookup_desc_s0  = hold_desc[p];
      end
    end
  end

  // TABLE CLEAR AFTER RESET
  logic             init_done;
  logic [VID_W-1:0] clear_vid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done <= 1'b0;
      clear_vid <= '0;
    end else if (!init_done) begin
      clear_vid <= clear_vid + 1'b1;
      if (clear_vid == LAST_VID) begin
        init_done <= 1'b1;
      end
    end
  end

  // TABLE COMMANDS
  logic cfg_ours;
  logic cfg_bad_index;
  logic cfg_bad_policer;
  logic cfg_refused;
  logic cfg_open;  // request seen, not yet acknowledged
  logic cfg_done;  // RAM access made
  logic cfg_go;
  logic cfg_read_s1;
  logic cfg_ack_s1;
  logic cfg_error_s1;
  logic cfg_rsp_ack;
  logic cfg_rsp_error;
  logic [CFG_DATA_W-1:0] cfg_rsp_rdata;

  assign cfg_ours = csr_cls_cfg_req.valid && (csr_cls_cfg_req.table_id == TBL_VLAN);
  assign cfg_bad_index = csr_cls_cfg_req.index >= CFG_INDEX_W'(NUM_VLANS);
  assign cfg_bad_policer = csr_cls_cfg_req.write &&
      (32'(csr_cls_cfg_req.data[POL_W-1:0]) >= NUM_POLICERS);
  assign cfg_refused = cfg_bad_index || cfg_bad_policer;
  assign cfg_go = cfg_ours && cfg_open && !cfg_done && !slot_phase_now && init_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_open <= 1'b0;
      cfg_done <= 1'b0;
      cfg_ack_s1 <= 1'b0;
      cfg_read_s1 <= 1'b0;
      cfg_error_s1 <= 1'b0;
    end else begin
      cfg_ack_s1   <= cfg_go;
      cfg_read_s1  <= cfg_go && !csr_cls_cfg_req.write && !cfg_bad_index;
      cfg_error_s1 <= cfg_go && cfg_refused;
      if (cfg_rsp_ack) begin
        cfg_open <= 1'b0;
        cfg_done <= 1'b0;
      end else begin
        if (cfg_ours) begin
          cfg_open <= 1'b1;
        end
        if (cfg_go) begin
          cfg_done <= 1'b1;
        end
      end
    end
  end

  // VLAN TABLE
  logic                       vlan_ram_en;
  logic                       vlan_ram_we;
  logic      [     VID_W-1:0] vlan_ram_addr;
  logic      [VLAN_ROW_W-1:0] vlan_ram_wdata;
  vlan_row_t                  vlan_row_s1;

  always_comb begin
    vlan_ram_en = 1'b0;
    vlan_ram_we = 1'b0;
    vlan_ram_addr = lookup_desc_s0.vid;
    vlan_ram_wdata = '0;
    if (!init_done) begin
      vlan_ram_en   = 1'b1;
      vlan_ram_we   = 1'b1;
      vlan_ram_addr = clear_vid;
    end else if (lookup_valid_s0) begin
      vlan_ram_en = 1'b1;
    end else if (cfg_go && !cfg_refused) begin
      vlan_ram_en = 1'b1;
      vlan_ram_we = csr_cls_cfg_req.write;
      vlan_ram_addr = csr_cls_cfg_req.index[VID_W-1:0];
      vlan_ram_wdata = csr_cls_cfg_req.data[VLAN_ROW_W-1:0];
    end
  end

  ask_ram_1p #(
      .WIDTH(VLAN_ROW_W),
      .DEPTH(NUM_VLANS)
  ) u_vlan_ram (
      .clk  (clk),
      .en   (vlan_ram_en),
      .we   (vlan_ram_we),
      .addr (vlan_ram_addr),
      .wdata(vlan_ram_wdata),
      .rdata(vlan_row_s1)
  );

  // TABLE RESPONSE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_rsp_ack   <= 1'b0;
      cfg_rsp_error <= 1'b0;
    end else begin
      cfg_rsp_ack   <= cfg_ack_s1;
      cfg_rsp_error <= cfg_error_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (cfg_ack_s1) begin
      cfg_rsp_rdata <= cfg_read_s1 ? CFG_DATA_W'(vlan_row_s1) : '0;
    end
  end

  assign cls_csr_cfg_rsp.init_done = init_done;
  assign cls_csr_cfg_rsp.ack = cfg_rsp_ack;
  assign cls_csr_cfg_rsp.error = cfg_rsp_error;
  assign cls_csr_cfg_rsp.rdata = cfg_rsp_rdata;

  // LOOKUP STAGE 1
  logic        lookup_valid_s1;
  logic        lookup_ready_s1;  // table cleared when the row was read
  frame_desc_t lookup_desc_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_s1 <= 1'b0;
      lookup_ready_s1 <= 1'b0;
    end else begin
      lookup_valid_s1 <= lookup_valid_s0;
      lookup_ready_s1 <= init_done;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_valid_s0) begin
      lookup_desc_s1 <= lookup_desc_s0;
    end
  end

  // The classifier does not use these descriptor fields
  logic desc_fields_unused;
  assign desc_fields_unused = ^{lookup_desc_s1.alloc, lookup_desc_s1.pcp, lookup_desc_s1.last_cell};

  // DECISION
  logic      drop_s1;
  cls_desc_t desc_s1;
  pol_op_t   op_s1;

  assign drop_s1 = !lookup_ready_s1 || !vlan_row_s1.valid;

  always_comb begin
    desc_s1 = '0;
    desc_s1.drop = drop_s1;
    desc_s1.vid = lookup_desc_s1.vid;
    desc_s1.port = lookup_desc_s1.port;
    desc_s1.tag_fmt = lookup_desc_s1.tag_fmt;
    desc_s1.length = lookup_desc_s1.length;
    desc_s1.first_cell = lookup_desc_s1.first_cell;
    desc_s1.cell_count = lookup_desc_s1.cell_count;
    if (!drop_s1) begin
      desc_s1.queue_id = vlan_row_s1.queue_id;
      desc_s1.group = vlan_row_s1.group;
      desc_s1.traffic_class = vlan_row_s1.traffic_class;
      desc_s1.remark_pcp = vlan_row_s1.remark_pcp;
      desc_s1.remark_dei = vlan_row_s1.remark_dei;
    end
  end

  assign op_s1.aggregate = vlan_row_s1.aggregate;
  assign op_s1.agg = {lookup_desc_s1.port, lookup_desc_s1.terminal};
  assign op_s1.policer = vlan_row_s1.policer;
  assign op_s1.length = lookup_desc_s1.length;
  assign op_s1.dei = lookup_desc_s1.dei;

  // OUTPUT STAGE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cls_qm_desc_valid <= 1'b0;
      cls_pol_op_valid <= 1'b0;
      cls_csr_vlan_invalid <= 1'b0;
    end else begin
      cls_qm_desc_valid <= lookup_valid_s1;
      cls_pol_op_valid <= lookup_valid_s1 && !drop_s1;
      cls_csr_vlan_invalid <= lookup_valid_s1 && drop_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_valid_s1) begin
      cls_qm_desc <= desc_s1;
      cls_pol_op  <= op_s1;
    end
  end

endmodule
