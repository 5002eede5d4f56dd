// AXI4-Lite registers, indirect table access, drop counters and interrupts.
module ask_csr
  import ask_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned ALLOCS_PER_PORT = 512,
    parameter int unsigned NUM_POLICERS = 4096,
    parameter int unsigned NUM_CELLS = 8192
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic           [             15:0] s_axil_awaddr,
    input  logic           [              2:0] s_axil_awprot,
    input  logic                               s_axil_awvalid,
    output logic                               s_axil_awready,
    input  logic           [             31:0] s_axil_wdata,
    input  logic           [              3:0] s_axil_wstrb,
    input  logic                               s_axil_wvalid,
    output logic                               s_axil_wready,
    output logic           [              1:0] s_axil_bresp,
    output logic                               s_axil_bvalid,
    input  logic                               s_axil_bready,
    input  logic           [             15:0] s_axil_araddr,
    input  logic           [              2:0] s_axil_arprot,
    input  logic                               s_axil_arvalid,
    output logic                               s_axil_arready,
    output logic           [             31:0] s_axil_rdata,
    output logic           [              1:0] s_axil_rresp,
    output logic                               s_axil_rvalid,
    input  logic                               s_axil_rready,
    output logic                               csr_irq,
    output cfg_req_t                           csr_all_cfg_req,
    input  cfg_rsp_t       [   NUM_OWNERS-1:0] unit_csr_cfg_rsp,
    output cfg_regs_t                          csr_all_regs,
    output drift_limit_t   [    NUM_PORTS-1:0] csr_tl_drift_limit,
    output tl_pops_t       [    NUM_PORTS-1:0] csr_tl_pops,
    input  tl_queues_t     [    NUM_PORTS-1:0] tl_csr_queues,
    input  logic           [   FRAME_NO_W-1:0] timer_csr_frame_number,
    input  status_events_t                     unit_csr_status,
    input  ing_event_t     [    NUM_PORTS-1:0] ing_csr_event,
    input  logic           [    NUM_PORTS-1:0] dem_csr_report_ignored,
    input  logic           [         CELL_W:0] buf_csr_free_cells,
    input  logic           [FRAME_CYCLE_W-1:0] dba_csr_pass_cycles,
    output logic                               csr_stat_cmd_valid,
    output stat_cmd_t                          csr_stat_cmd,
    input  logic                               stat_csr_done,
    input  logic [STAT_DATA_WORDS-1:0][31:0]   stat_csr_data,
    input  logic                               stat_csr_init_done
);

  // ADDRESS MAP
  localparam logic [15:0] ADDR_ID = 16'h0000;
  localparam logic [15:0] ADDR_STATUS = 16'h0004;
  localparam logic [15:0] ADDR_FRAME_NUMBER = 16'h0008;
  localparam logic [15:0] ADDR_PASS_CYCLES = 16'h000C;
  localparam logic [15:0] ADDR_FREE_CELLS = 16'h0010;
  localparam logic [15:0] ADDR_IRQ_STATUS = 16'h0014;
  localparam logic [15:0] ADDR_IRQ_ENABLE = 16'h0018;
  localparam logic [15:0] ADDR_UPLINK = 16'h001C;
  localparam logic [15:0] ADDR_HANDOVER_CYCLE = 16'h0020;
  localparam logic [15:0] ADDR_RESERVE_CELLS = 16'h0024;
  localparam logic [15:0] ADDR_TBL_DATA0 = 16'h0040;
  localparam logic [15:0] ADDR_TBL_DATA3 = 16'h004C;
  localparam logic [15:0] ADDR_TBL_INDEX = 16'h0050;
  localparam logic [15:0] ADDR_TBL_CMD = 16'h0054;
  localparam logic [15:0] ADDR_VLAN_INVALID_DROPS = 16'h0080;
  localparam logic [15:0] ADDR_ADMIT_DROPS = 16'h0084;
  localparam logic [15:0] ADDR_RED_DROPS = 16'h0088;
  localparam logic [15:0] ADDR_STAT_INDEX = 16'h0100;
  localparam logic [15:0] ADDR_STAT_CMD = 16'h0104;
  localparam logic [15:0] ADDR_STAT_DATA0 = 16'h0110;
  localparam logic [15:0] ADDR_STAT_DATA11 = 16'h013C;
  localparam logic [15:0] PORT_BASE = 16'h1000;

  localparam logic [7:0] PORT_CTRL = 8'h00;
  localparam logic [7:0] PORT_MAX_LENGTH = 8'h04;
  localparam logic [7:0] PORT_OVERHEAD = 8'h08;
  localparam logic [7:0] PORT_WINDOW = 8'h0C;
  localparam logic [7:0] PORT_QUIET = 8'h10;
  localparam logic [7:0] PORT_ENCAP_WORDS = 8'h14;
  localparam logic [7:0] PORT_DEADLINE = 8'h18;
  localparam logic [7:0] PORT_FAULT_LIMIT = 8'h1C;
  localparam logic [7:0] PORT_REPORT_LAG = 8'h20;
  localparam logic [7:0] PORT_IDLE_WORDS = 8'h28;
  localparam logic [7:0] PORT_DRIFT_LIMIT = 8'h24;
  localparam logic [7:0] PORT_DRIFT_EVENT = 8'h60;
  localparam logic [7:0] PORT_DRIFT_STATUS = 8'h64;
  localparam logic [7:0] PORT_RANGING_EVENT = 8'h68;
  localparam logic [7:0] PORT_RANGING_STATUS = 8'h6C;
  localparam logic [7:0] PORT_COUNTER_BASE = 8'h40;

  localparam int unsigned NUM_COUNTERS = 7;
  localparam int unsigned COUNTER_W = 32;

  localparam logic [31:0] BLOCK_ID = 32'h4153_4B31;
  localparam logic [31:0] IRQ_MASK = 32'h0FFF_FFFF;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  localparam logic [FRAME_CYCLE_W-1:0] LAST_FRAME_CYCLE = FRAME_CYCLE_W'(FRAME_CYCLES - 1);
  // Leaves time to hand over a full map before the frame it belongs to
  localparam logic [FRAME_CYCLE_W-1:0] LAST_HANDOVER_CYCLE = FRAME_CYCLE_W'(38000);
  localparam int unsigned MAX_REPORT_LAG = 1024;

  typedef struct packed {
    logic [31:0] value;
    logic error;
  } write_result_t;

  // PROTECTION BITS CARRY NO MEANING HERE
  logic prot_unused;
  assign prot_unused = ^{s_axil_awprot, s_axil_arprot};

  // WRITE CHANNELS
  logic aw_held;
  logic [15:0] aw_addr_held;
  logic w_held;
  logic [31:0] w_data_held;
  logic [3:0] w_strb_held;
  logic write_fire;
  logic [15:0] write_addr;
  logic [31:0] write_data;
  logic [3:0] write_strb;
  logic write_error;
  logic [1:0] bresp_next;

  // Readies are gated by reset itself, so no handshake completes while it is asserted.
  // Readies are gated by reset itself, so no handshake completes while it is asserted
  assign s_axil_awready = rst_n && !aw_held && !s_axil_bvalid;
  assign s_axil_wready  = rst_n && !w_held && !s_axil_bvalid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
      aw_addr_held <= '0;
      w_held <= 1'b0;
      w_data_held <= '0;
      w_strb_held <= '0;
    end else begin
      if (write_fire) begin
        aw_held <= 1'b0;
      end else if (s_axil_awvalid && s_axil_awready) begin
        aw_held <= 1'b1;
      end
      if (s_axil_awvalid && s_axil_awready) begin
        aw_addr_held <= s_axil_awaddr;
      end
      if (write_fire) begin
        w_held <= 1'b0;
      end else if (s_axil_wvalid && s_axil_wready) begin
        w_held <= 1'b1;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_data_held <= s_axil_wdata;
        w_strb_held <= s_axil_wstrb;
      end
    end
  end

  // A write acts in the cycle its second handshake completes.
  assign write_fire = (aw_held || (s_axil_awvalid && s_axil_awready)) &&
      (w_held || (s_axil_wvalid && s_axil_wready));
  assign write_addr = aw_held ? aw_addr_held : s_axil_awaddr;
  assign write_data = w_held ? w_data_held : s_axil_wdata;
  assign write_strb = w_held ? w_strb_held : s_axil_wstrb;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_bvalid <= 1'b0;
      s_axil_bresp  <= RESP_OKAY;
    end else begin
      if (write_fire) begin
        s_axil_bvalid <= 1'b1;
        s_axil_bresp  <= bresp_next;
      end else if (s_axil_bready) begin
        s_axil_bvalid <= 1'b0;
      end
    end
  end

  assign bresp_next = write_error ? RESP_SLVERR : RESP_OKAY;

  // REGISTERS
  logic [31:0] irq_status;
  logic [31:0] irq_enable;
  logic uplink_25g;
  logic [FRAME_CYCLE_W-1:0] handover_cycle;
  logic [CELL_W-1:0] reserve_cells;
  logic [3:0][31:0] table_data;
  logic [CFG_INDEX_W-1:0] table_index;
  logic [8:0] table_command;
  logic table_busy;
  logic table_error;
  port_regs_t [MAX_PORTS-1:0] port_regs;
  logic [MAX_PORTS-1:0][7:0][COUNTER_W-1:0] port_counters;
  logic [COUNTER_W-1:0] vlan_invalid_drops;
  logic [COUNTER_W-1:0] admit_drops;
  logic [COUNTER_W-1:0] red_drops;
  logic [STAT_ROW_W-1:0] stat_index;
  logic [8:0] stat_command;
  logic stat_busy;
  logic [MAX_PORTS-1:0][7:0] drift_limit;
  tl_queues_t [MAX_PORTS-1:0] queues;

  // TABLE OWNER
  cfg_rsp_t owner_response;
  logic [2:0] pending_owner;

  // WRITE DECODE
  logic write_global;
  logic write_stat;
  logic write_port;
  logic [PORT_W-1:0] write_port_index;
  logic [7:0] write_offset;
  logic write_mapped;
  logic write_read_only;
  logic write_range_error;
  logic write_busy_error;
  logic table_request_ok;
  logic [31:0] write_old;
  logic [31:0] write_merged;

  assign write_port = (write_addr[15:10] == PORT_BASE[15:10]) && (32'(write_addr[9:8]) < NUM_PORTS);
  assign write_port_index = write_addr[9:8];
  assign write_offset = write_addr[7:0];
  assign write_global = (write_addr[15:8] == 8'h00);
  assign write_stat = (write_addr[15:6] == ADDR_STAT_INDEX[15:6]);

  function automatic logic [31:0] merge_bytes(
      input logic [31:0] old_value, input logic [31:0] new_value, input logic [3:0] strobes);
    logic [31:0] merged;
    for (int b = 0; b < 4; b++) begin
      merged[8*b+:8] = strobes[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return merged;
  endfunction

  function automatic logic [31:0] port_register(input port_regs_t regs, input logic [7:0] offset);
    logic [31:0] value;
    value = '0;
    case (offset)
      PORT_CTRL: value = {30'd0, regs.rate_low, regs.enable};
      PORT_MAX_LENGTH: value = 32'(regs.max_length);
      PORT_OVERHEAD: value = {8'd0, regs.delimiter_words, regs.preamble_words, regs.guard_words};
      PORT_WINDOW: value = {16'd0, regs.strobe_offset, regs.window_tolerance};
      PORT_QUIET: value = {regs.quiet_length, 1'b0, regs.quiet_phase, 5'd0, regs.quiet_period_log};
      PORT_ENCAP_WORDS: value = 32'(regs.encap_words);
      PORT_DEADLINE: value = 32'(regs.deadline);
      PORT_FAULT_LIMIT: value = 32'(regs.fault_limit);
      PORT_REPORT_LAG: value = 32'(regs.report_lag);
      PORT_IDLE_WORDS: value = 32'(regs.idle_words);
      default: value = '0;
    endcase
    return value;
  endfunction

  function automatic logic port_rw_offset(input logic [7:0] offset);
    return offset inside {PORT_CTRL, PORT_MAX_LENGTH, PORT_OVERHEAD, PORT_WINDOW, PORT_QUIET,
                          PORT_ENCAP_WORDS, PORT_DEADLINE, PORT_FAULT_LIMIT, PORT_REPORT_LAG,
                          PORT_IDLE_WORDS};
  endfunction

  function automatic logic port_queue_offset(input logic [7:0] offset);
    return offset inside {PORT_DRIFT_EVENT, PORT_DRIFT_STATUS, PORT_RANGING_EVENT,
                          PORT_RANGING_STATUS};
  endfunction

  function automatic logic port_counter_offset(input logic [7:0] offset);
    return (offset >= PORT_COUNTER_BASE) && (offset < PORT_COUNTER_BASE + 8'(4 * NUM_COUNTERS)) &&
        (offset[1:0] == 2'b00);
  endfunction

  always_comb begin
    write_old = '0;
    if (write_global) begin
      case (write_addr)
        ADDR_IRQ_ENABLE: write_old = irq_enable;
        ADDR_UPLINK: write_old = {31'd0, uplink_25g};
        ADDR_HANDOVER_CYCLE: write_old = 32'(handover_cycle);
        ADDR_RESERVE_CELLS: write_old = 32'(reserve_cells);
        ADDR_TBL_INDEX: write_old = 32'(table_index);
        default: begin
          if ((write_addr >= ADDR_TBL_DATA0) && (write_addr <= ADDR_TBL_DATA3)) begin
            write_old = table_data[write_addr[3:2]];
          end
        end
      endcase
    end else if (write_stat && (write_addr == ADDR_STAT_INDEX)) begin
      write_old = 32'(stat_index);
    end else if (write_port) begin
      write_old = port_register(port_regs[write_port_index], write_offset);
      if (write_offset == PORT_DRIFT_LIMIT) begin
        write_old = 32'(drift_limit[write_port_index]);
      end
    end
  end

  assign write_merged = merge_bytes(write_old, write_data, write_strb);

  always_comb begin
    write_mapped = 1'b0;
    write_read_only = 1'b0;
    if (write_global && (write_addr[1:0] == 2'b00)) begin
      case (write_addr)
        ADDR_ID, ADDR_STATUS, ADDR_FRAME_NUMBER, ADDR_PASS_CYCLES, ADDR_FREE_CELLS,
            ADDR_VLAN_INVALID_DROPS, ADDR_ADMIT_DROPS, ADDR_RED_DROPS: begin
          write_mapped = 1'b1;
          write_read_only = 1'b1;
        end
        ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE, ADDR_UPLINK, ADDR_HANDOVER_CYCLE, ADDR_RESERVE_CELLS,
            ADDR_TBL_INDEX, ADDR_TBL_CMD: begin
          write_mapped = 1'b1;
        end
        default: begin
          write_mapped = (write_addr >= ADDR_TBL_DATA0) && (write_addr <= ADDR_TBL_DATA3);
        end
      endcase
    end else if (write_stat && (write_addr[1:0] == 2'b00)) begin
      if ((write_addr == ADDR_STAT_INDEX) || (write_addr == ADDR_STAT_CMD)) begin
        write_mapped = 1'b1;
      end else if ((write_addr >= ADDR_STAT_DATA0) && (write_addr <= ADDR_STAT_DATA11)) begin
        write_mapped = 1'b1;
        write_read_only = 1'b1;
      end
    end else if (write_port && (write_offset[1:0] == 2'b00)) begin
      if (port_rw_offset(write_offset)) begin
        write_mapped = 1'b1;
      end else if (port_counter_offset(write_offset)) begin
        write_mapped = 1'b1;
        write_read_only = 1'b1;
      end else if (write_offset == PORT_DRIFT_LIMIT) begin
        write_mapped = 1'b1;
      end else if (port_queue_offset(write_offset)) begin
        write_mapped = 1'b1;
        write_read_only = 1'b1;
      end
    end
  end

  always_comb begin
    write_range_error = 1'b0;
    if (write_global) begin
      case (write_addr)
        ADDR_HANDOVER_CYCLE: write_range_error = (write_merged[15:0] > LAST_HANDOVER_CYCLE);
        ADDR_RESERVE_CELLS: write_range_error = (32'(write_merged[CELL_W-1:0]) >= NUM_CELLS);
        default: write_range_error = 1'b0;
      endcase
    end else if (write_port) begin
      case (write_offset)
        PORT_MAX_LENGTH:
        write_range_error = (write_merged[LEN_W-1:0] < LEN_W'(MIN_FRAME_BYTES)) ||
            (write_merged[LEN_W-1:0] > LEN_W'(MAX_FRAME_BYTES));
        PORT_DEADLINE: write_range_error = (write_merged[15:0] > LAST_FRAME_CYCLE);
        PORT_REPORT_LAG: write_range_error = (write_merged[15:0] > 16'(MAX_REPORT_LAG));
        default: write_range_error = 1'b0;
      endcase
    end
  end

  // TABLE COMMAND CHECKS
  logic [3:0] command_table;
  logic command_write;
  logic command_known;
  logic command_read_only;
  logic command_in_range;
  logic [2:0] command_owner;

  assign command_table = write_data[3:0];
  assign command_write = write_data[8];

  function automatic logic index_in_range(input logic [3:0] table_number,
                                          input logic [CFG_INDEX_W-1:0] index);
    logic in_range;
    case (cfg_table_e'(table_number))
      TBL_MEMBER, TBL_TERMINAL: in_range = 32'(index) < TERMS_PER_PORT * NUM_PORTS;
      TBL_VLAN: in_range = 32'(index) < NUM_VLANS;
      TBL_POL_CFG, TBL_POL_STATE: in_range = 32'(index) < NUM_POLICERS;
      TBL_QUEUE_ADM, TBL_QUEUE_SCH, TBL_QUEUE_DEPTH: in_range = 32'(index) < NUM_QUEUES;
      TBL_GROUP_ADM, TBL_GROUP_SCALE, TBL_GROUP_DEPTH: in_range = 32'(index) < NUM_GROUPS;
      TBL_PROFILE, TBL_DEMAND: begin
        in_range = (32'(index >> ALLOC_W) < NUM_PORTS) &&
            (32'(index[ALLOC_W-1:0]) < ALLOCS_PER_PORT);
      end
      default: in_range = 1'b0;
    endcase
    return in_range;
  endfunction

  function automatic logic [2:0] table_owner(input logic [3:0] table_number);
    logic [2:0] owner;
    case (cfg_table_e'(table_number))
      TBL_MEMBER: owner = 3'(OWN_ING);
      TBL_VLAN: owner = 3'(OWN_CLS);
      TBL_POL_CFG, TBL_POL_STATE: owner = 3'(OWN_POL);
      TBL_QUEUE_ADM, TBL_GROUP_ADM, TBL_QUEUE_DEPTH, TBL_GROUP_DEPTH: owner = 3'(OWN_QM);
      TBL_QUEUE_SCH: owner = 3'(OWN_SCH);
      TBL_PROFILE, TBL_GROUP_SCALE: owner = 3'(OWN_MAP);
      TBL_DEMAND: owner = 3'(OWN_DEM);
      TBL_TERMINAL: owner = 3'(OWN_TL);
      default: owner = 3'(OWN_ING);
    endcase
    return owner;
  endfunction

  assign command_known = (command_table <= TBL_POL_STATE);
  assign command_read_only = cfg_table_e'(command_table) inside {TBL_DEMAND, TBL_QUEUE_DEPTH,
                                                                 TBL_GROUP_DEPTH, TBL_POL_STATE};
  assign command_in_range = index_in_range(command_table, table_index);
  assign command_owner = table_owner(command_table);

  // A VLAN row naming a policer the build does not have is refused, not wrapped.
  logic command_policer_missing;
  assign command_policer_missing = command_write && (cfg_table_e'(command_table) == TBL_VLAN) &&
      (32'(table_data[0][POL_W-1:0]) >= NUM_POLICERS);

  assign table_request_ok = command_known && command_in_range &&
      !(command_write && command_read_only) && !command_policer_missing;

  // Data and index are frozen while a command is busy, so a read result cannot race a write.
  assign write_busy_error = table_busy && write_global && ((write_addr == ADDR_TBL_CMD) ||
      (write_addr == ADDR_TBL_INDEX) || ((write_addr >= ADDR_TBL_DATA0) &&
      (write_addr <= ADDR_TBL_DATA3)));

  // COUNTER COMMAND CHECKS
  logic stat_command_grant;
  logic stat_command_in_range;
  logic stat_busy_error;

  assign stat_command_grant = write_data[0];
  assign stat_command_in_range = stat_command_grant ?
      ((32'(stat_index >> ALLOC_W) < NUM_PORTS) &&
      (32'(stat_index[ALLOC_W-1:0]) < ALLOCS_PER_PORT)) : (32'(stat_index) < NUM_VLANS);
  assign stat_busy_error = stat_busy && write_stat &&
      ((write_addr == ADDR_STAT_INDEX) || (write_addr == ADDR_STAT_CMD));

  always_comb begin
    write_error = !write_mapped || write_read_only || write_range_error || write_busy_error ||
        stat_busy_error;
    if (write_mapped && write_stat && (write_addr == ADDR_STAT_CMD) && !stat_command_in_range) begin
      write_error = 1'b1;
    end
    if (write_mapped && write_global && (write_addr == ADDR_TBL_CMD) && !table_request_ok) begin
      write_error = 1'b1;
    end
  end

  logic write_accept;
  assign write_accept = write_fire && !write_error;

  // GLOBAL REGISTER WRITES
  logic [31:0] irq_events;

  always_comb begin
    irq_events = '0;
    irq_events[3:0] = unit_csr_status.pass_late;
    irq_events[7:4] = unit_csr_status.clipped;
    irq_events[11:8] = unit_csr_status.delim_fault;
    irq_events[15:12] = unit_csr_status.ranging;
    irq_events[16] = unit_csr_status.vlan_invalid;
    irq_events[17] = unit_csr_status.admit_drop;
    irq_events[18] = unit_csr_status.red_drop;
    irq_events[19] = |dem_csr_report_ignored;
    irq_events[23:20] = unit_csr_status.drift;
    irq_events[27:24] = unit_csr_status.handover_cut;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= '0;
    end else begin
      if (write_accept && (write_addr == ADDR_IRQ_STATUS)) begin
        irq_status <= (irq_status & ~(write_data & {{8{write_strb[3]}}, {8{write_strb[2]}},
            {8{write_strb[1]}}, {8{write_strb[0]}}})) | irq_events;
      end else begin
        irq_status <= irq_status | irq_events;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable <= '0;
      uplink_25g <= 1'b1;
      handover_cycle <= FRAME_CYCLE_W'(36000);
      reserve_cells <= CELL_W'(768);
      table_index <= '0;
    end else if (write_accept && write_global) begin
      case (write_addr)
        ADDR_IRQ_ENABLE: irq_enable <= write_merged & IRQ_MASK;
        ADDR_UPLINK: uplink_25g <= write_merged[0];
        ADDR_HANDOVER_CYCLE: handover_cycle <= write_merged[FRAME_CYCLE_W-1:0];
        ADDR_RESERVE_CELLS: reserve_cells <= write_merged[CELL_W-1:0];
        ADDR_TBL_INDEX: table_index <= write_merged[CFG_INDEX_W-1:0];
        default: ;
      endcase
    end
  end

  // Data registers take software writes only while idle and read results only while busy.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_data <= '0;
    end else if (write_accept && write_global && (write_addr >= ADDR_TBL_DATA0) &&
                 (write_addr <= ADDR_TBL_DATA3)) begin
      table_data[write_addr[3:2]] <= write_merged;
    end else if (csr_all_cfg_req.valid && owner_response.ack && !csr_all_cfg_req.write) begin
      table_data <= owner_response.rdata;
    end
  end

  // PORT REGISTER WRITES
  for (genvar p = 0; p < MAX_PORTS; p++) begin : g_port_regs
    logic port_write;
    assign port_write = write_accept && write_port && (32'(write_port_index) == p) &&
        (p < NUM_PORTS);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        port_regs[p] <= '{
            enable: 1'b1,
            rate_low: 1'b0,
            max_length: LEN_W'(1522),
            guard_words: OVERHEAD_W'(4),
            preamble_words: OVERHEAD_W'(3),
            delimiter_words: OVERHEAD_W'(1),
            window_tolerance: OVERHEAD_W'(4),
            strobe_offset: OVERHEAD_W'(1),
            quiet_period_log: '0,
            quiet_phase: '0,
            quiet_length: '0,
            encap_words: '0,
            deadline: FRAME_CYCLE_W'(34000),
            fault_limit: 8'd3,
            report_lag: WORD_POS_W'(64),
            idle_words: '0
        };
      end else if (port_write) begin
        case (write_offset)
          PORT_CTRL: begin
            port_regs[p].enable   <= write_merged[0];
            port_regs[p].rate_low <= write_merged[1];
          end
          PORT_MAX_LENGTH: port_regs[p].max_length <= write_merged[LEN_W-1:0];
          PORT_OVERHEAD: begin
            port_regs[p].guard_words <= write_merged[7:0];
            port_regs[p].preamble_words <= write_merged[15:8];
            port_regs[p].delimiter_words <= write_merged[23:16];
          end
          PORT_WINDOW: begin
            port_regs[p].window_tolerance <= write_merged[7:0];
            port_regs[p].strobe_offset <= write_merged[15:8];
          end
          PORT_QUIET: begin
            port_regs[p].quiet_period_log <= write_merged[2:0];
            port_regs[p].quiet_phase <= write_merged[14:8];
            port_regs[p].quiet_length <= write_merged[31:16];
          end
          PORT_ENCAP_WORDS: port_regs[p].encap_words <= write_merged[7:0];
          PORT_DEADLINE: port_regs[p].deadline <= write_merged[FRAME_CYCLE_W-1:0];
          PORT_FAULT_LIMIT: port_regs[p].fault_limit <= write_merged[7:0];
          PORT_REPORT_LAG: port_regs[p].report_lag <= write_merged[WORD_POS_W-1:0];
          PORT_IDLE_WORDS: port_regs[p].idle_words <= write_merged[GRANT_WORDS_W-1:0];
          default: ;
        endcase
      end
    end
  end

  // TIMELINE EVENT QUEUES
  for (genvar p = 0; p < MAX_PORTS; p++) begin : g_queues
    if (p < NUM_PORTS) begin : g_present
      logic drift_limit_write;
      assign drift_limit_write = write_accept && write_port && (32'(write_port_index) == p) &&
          (write_offset == PORT_DRIFT_LIMIT);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          drift_limit[p] <= '0;
        end else if (drift_limit_write) begin
          drift_limit[p] <= write_merged[7:0];
        end
      end

      assign queues[p] = tl_csr_queues[p];
      assign csr_tl_drift_limit[p] = drift_limit[p];
    end else begin : g_absent
      assign drift_limit[p] = '0;
      assign queues[p] = '0;
    end
  end

  function automatic logic [31:0] queue_status(input tl_queue_status_t status);
    return {status.dropped, 8'd0, 8'(status.entries)};
  endfunction

  always_comb begin
    csr_all_regs = '0;
    csr_all_regs.port = port_regs;
    csr_all_regs.handover_cycle = handover_cycle;
    csr_all_regs.uplink_25g = uplink_25g;
    csr_all_regs.reserve_cells = reserve_cells;
  end

  // TABLE COMMANDS
  logic tables_ready;
  logic command_pending;

  always_comb begin
    tables_ready = stat_csr_init_done;
    for (int o = 0; o < NUM_OWNERS; o++) begin
      tables_ready &= unit_csr_cfg_rsp[o].init_done;
    end
  end

  assign owner_response = unit_csr_cfg_rsp[pending_owner];

  // The owner's own init flag is already part of tables_ready
  logic owner_init_unused;
  assign owner_init_unused = owner_response.init_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_busy <= 1'b0;
      table_error <= 1'b0;
      table_command <= '0;
      command_pending <= 1'b0;
      pending_owner <= '0;
      csr_all_cfg_req <= '0;
    end else begin
      if (write_accept && write_global && (write_addr == ADDR_TBL_CMD)) begin
        table_busy <= 1'b1;
        table_error <= 1'b0;
        table_command <= {command_write, 4'd0, command_table};
        pending_owner <= command_owner;
        csr_all_cfg_req.write <= command_write;
        csr_all_cfg_req.table_id <= cfg_table_e'(command_table);
        csr_all_cfg_req.index <= table_index;
        csr_all_cfg_req.data <= table_data;
        if (tables_ready) begin
          csr_all_cfg_req.valid <= 1'b1;
        end else begin
          command_pending <= 1'b1;
        end
      end else if (command_pending && tables_ready) begin
        command_pending <= 1'b0;
        csr_all_cfg_req.valid <= 1'b1;
      end else if (csr_all_cfg_req.valid && owner_response.ack) begin
        csr_all_cfg_req.valid <= 1'b0;
        table_busy <= 1'b0;
        table_error <= owner_response.error;
      end
    end
  end

  // COUNTER SNAPSHOT COMMANDS
  logic stat_command_write;
  assign stat_command_write = write_accept && write_stat && (write_addr == ADDR_STAT_CMD);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_index <= '0;
      stat_command <= '0;
      stat_busy <= 1'b0;
      csr_stat_cmd_valid <= 1'b0;
      csr_stat_cmd <= '0;
    end else begin
      if (write_accept && write_stat && (write_addr == ADDR_STAT_INDEX)) begin
        stat_index <= write_merged[STAT_ROW_W-1:0];
      end
      csr_stat_cmd_valid <= stat_command_write;
      if (stat_command_write) begin
        stat_command <= {write_data[8], 7'd0, write_data[0]};
        stat_busy <= 1'b1;
        csr_stat_cmd <= '{
            table_id: stat_table_e'(write_data[0]),
            clear: write_data[8],
            row: stat_index
        };
      end else if (stat_csr_done) begin
        stat_busy <= 1'b0;
      end
    end
  end

  // COUNTERS
  for (genvar p = 0; p < MAX_PORTS; p++) begin : g_counters
    logic [NUM_COUNTERS-1:0] counter_events;

    if (p < NUM_PORTS) begin : g_present
      assign counter_events = {
        dem_csr_report_ignored[p],
        ing_csr_event[p].truncated,
        ing_csr_event[p].malformed,
        ing_csr_event[p].not_member,
        ing_csr_event[p].oversize,
        ing_csr_event[p].fcs,
        ing_csr_event[p].runt
      };
    end else begin : g_absent
      assign counter_events = '0;
    end

    assign port_counters[p][7] = '0;

    for (genvar c = 0; c < NUM_COUNTERS; c++) begin : g_counter
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          port_counters[p][c] <= '0;
        end else if (counter_events[c]) begin
          port_counters[p][c] <= port_counters[p][c] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vlan_invalid_drops <= '0;
      admit_drops <= '0;
      red_drops <= '0;
    end else begin
      if (unit_csr_status.vlan_invalid) begin
        vlan_invalid_drops <= vlan_invalid_drops + 1'b1;
      end
      if (unit_csr_status.admit_drop) begin
        admit_drops <= admit_drops + 1'b1;
      end
      if (unit_csr_status.red_drop) begin
        red_drops <= red_drops + 1'b1;
      end
    end
  end

  // INTERRUPT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_irq <= 1'b0;
    end else begin
      csr_irq <= |(irq_status & irq_enable);
    end
  end

  // READ CHANNEL
  logic [15:0] read_addr;
  logic [31:0] read_value;
  logic read_mapped;
  logic read_port;
  logic [PORT_W-1:0] read_port_index;
  logic [7:0] read_offset;

  assign s_axil_arready = rst_n && !s_axil_rvalid;
  assign read_addr = s_axil_araddr;
  assign read_port = (read_addr[15:10] == PORT_BASE[15:10]) && (32'(read_addr[9:8]) < NUM_PORTS);
  assign read_port_index = read_addr[9:8];
  assign read_offset = read_addr[7:0];

  // A read pops in its AR handshake cycle and returns the head of that cycle.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_pops
    logic pop_read;
    assign pop_read = s_axil_arvalid && s_axil_arready && read_port && (32'(read_port_index) == p);
    assign csr_tl_pops[p].drift = pop_read && (read_offset == PORT_DRIFT_EVENT) &&
        queues[p].drift.valid;
    assign csr_tl_pops[p].ranging = pop_read && (read_offset == PORT_RANGING_EVENT) &&
        queues[p].ranging.valid;
  end

  always_comb begin
    read_value  = '0;
    read_mapped = 1'b0;
    if ((read_addr[15:8] == 8'h00) && (read_addr[1:0] == 2'b00)) begin
      read_mapped = 1'b1;
      case (read_addr)
        ADDR_ID: read_value = BLOCK_ID;
        ADDR_STATUS: read_value = {28'd0, stat_busy, table_error, table_busy, tables_ready};
        ADDR_FRAME_NUMBER: read_value = timer_csr_frame_number;
        ADDR_PASS_CYCLES: read_value = 32'(dba_csr_pass_cycles);
        ADDR_FREE_CELLS: read_value = 32'(buf_csr_free_cells);
        ADDR_IRQ_STATUS: read_value = irq_status;
        ADDR_IRQ_ENABLE: read_value = irq_enable;
        ADDR_UPLINK: read_value = {31'd0, uplink_25g};
        ADDR_HANDOVER_CYCLE: read_value = 32'(handover_cycle);
        ADDR_RESERVE_CELLS: read_value = 32'(reserve_cells);
        ADDR_TBL_INDEX: read_value = 32'(table_index);
        ADDR_TBL_CMD: read_value = 32'(table_command);
        ADDR_VLAN_INVALID_DROPS: read_value = vlan_invalid_drops;
        ADDR_ADMIT_DROPS: read_value = admit_drops;
        ADDR_RED_DROPS: read_value = red_drops;
        default: begin
          if ((read_addr >= ADDR_TBL_DATA0) && (read_addr <= ADDR_TBL_DATA3)) begin
            read_value = table_data[read_addr[3:2]];
          end else begin
            read_mapped = 1'b0;
          end
        end
      endcase
    end else if ((read_addr[15:6] == ADDR_STAT_INDEX[15:6]) && (read_addr[1:0] == 2'b00)) begin
      read_mapped = 1'b1;
      if (read_addr == ADDR_STAT_INDEX) begin
        read_value = 32'(stat_index);
      end else if (read_addr == ADDR_STAT_CMD) begin
        read_value = 32'(stat_command);
      end else if (read_addr < ADDR_STAT_DATA0) begin
        read_mapped = 1'b0;
      end
      for (int k = 0; k < STAT_DATA_WORDS; k++) begin
        if (read_addr == ADDR_STAT_DATA0 + 16'(4 * k)) begin
          read_value = stat_csr_data[k];
        end
      end
    end else if (read_port && (read_offset[1:0] == 2'b00)) begin
      if (port_rw_offset(read_offset)) begin
        read_mapped = 1'b1;
        read_value  = port_register(port_regs[read_port_index], read_offset);
      end else if (port_counter_offset(read_offset)) begin
        read_mapped = 1'b1;
        read_value  = port_counters[read_port_index][read_offset[4:2]];
      end else if (read_offset == PORT_DRIFT_LIMIT) begin
        read_mapped = 1'b1;
        read_value  = 32'(drift_limit[read_port_index]);
      end else if (port_queue_offset(read_offset)) begin
        read_mapped = 1'b1;
        case (read_offset)
          PORT_DRIFT_EVENT: read_value = queues[read_port_index].drift;
          PORT_DRIFT_STATUS: read_value = queue_status(queues[read_port_index].drift_status);
          PORT_RANGING_EVENT: read_value = queues[read_port_index].ranging;
          default: read_value = queue_status(queues[read_port_index].ranging_status);
        endcase
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_rvalid <= 1'b0;
      s_axil_rdata  <= '0;
      s_axil_rresp  <= RESP_OKAY;
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        s_axil_rvalid <= 1'b1;
        s_axil_rdata  <= read_value;
        s_axil_rresp  <= read_mapped ? RESP_OKAY : RESP_SLVERR;
      end else if (s_axil_rready) begin
        s_axil_rvalid <= 1'b0;
      end
    end
  end

endmodule
