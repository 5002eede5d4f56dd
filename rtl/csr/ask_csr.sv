// AXI4-Lite registers, indirect table access, drop counters and interrupts.
module ask_csr
  import ask_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned ALLOCS_PER_PORT = 512,
    parameter int unsigned NUM_POLICERS = 4096,
    parameter int unsigned NUM_CELLS = 8192
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic           [               15:0]       s_axil_awaddr,
    input  logic           [                2:0]       s_axil_awprot,
    input  logic                                       s_axil_awvalid,
    output logic                                       s_axil_awready,
    input  logic           [               31:0]       s_axil_wdata,
    input  logic           [                3:0]       s_axil_wstrb,
    input  logic                                       s_axil_wvalid,
    output logic                                       s_axil_wready,
    output logic           [                1:0]       s_axil_bresp,
    output logic                                       s_axil_bvalid,
    input  logic                                       s_axil_bready,
    input  logic           [               15:0]       s_axil_araddr,
    input  logic           [                2:0]       s_axil_arprot,
    input  logic                                       s_axil_arvalid,
    output logic                                       s_axil_arready,
    output logic           [               31:0]       s_axil_rdata,
    output logic           [                1:0]       s_axil_rresp,
    output logic                                       s_axil_rvalid,
    input  logic                                       s_axil_rready,
    output logic                                       csr_irq,
    output cfg_req_t                                   csr_all_cfg_req,
    input  cfg_rsp_t       [     NUM_OWNERS-1:0]       unit_csr_cfg_rsp,
    output cfg_regs_t                                  csr_all_regs,
    output drift_limit_t   [      NUM_PORTS-1:0]       csr_tl_drift_limit,
    output tl_pops_t       [      NUM_PORTS-1:0]       csr_tl_pops,
    input  tl_queues_t     [      NUM_PORTS-1:0]       tl_csr_queues,
    input  logic                                       timer_csr_frame_start,
    input  logic           [  FRAME_CYCLE_W-1:0]       timer_csr_frame_cycle,
    input  logic           [     FRAME_NO_W-1:0]       timer_csr_frame_number,
    output logic                                       csr_all_pass_start,
    input  status_events_t                             unit_csr_status,
    input  ing_event_t     [      NUM_PORTS-1:0]       ing_csr_event,
    input  logic           [      NUM_PORTS-1:0]       dem_csr_report_ignored,
    input  logic           [           CELL_W:0]       buf_csr_free_cells,
    input  logic           [  FRAME_CYCLE_W-1:0]       dba_csr_pass_cycles,
    output logic                                       csr_stat_cmd_valid,
    output stat_cmd_t                                  csr_stat_cmd,
    input  logic                                       stat_csr_done,
    input  logic           [STAT_DATA_WORDS-1:0][31:0] stat_csr_data,
    input  logic                                       stat_csr_init_done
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
  localparam logic [15:0] ADDR_COMMIT = 16'h0028;
  localparam logic [15:0] ADDR_COMMIT_STATUS = 16'h002C;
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

  localparam int unsigned COUNTER_W = 32;

  localparam logic [31:0] BLOCK_ID = 32'h4153_4B31;
  localparam logic [31:0] IRQ_MASK = 32'h0FFF_FFFF;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Leaves time to hand over a full map before the frame it belongs to
  localparam logic [FRAME_CYCLE_W-1:0] LAST_HANDOVER_CYCLE = FRAME_CYCLE_W'(38000);

  localparam port_regs_t PORT_RESET = '{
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
  localparam cfg_regs_t REGS_RESET = '{
      port: {MAX_PORTS{PORT_RESET}},
      handover_cycle: FRAME_CYCLE_W'(36000),
      uplink_25g: 1'b1,
      reserve_cells: CELL_W'(768)
  };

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

  // Readies are gated by reset itself, so no handshake completes while it is asserted. They
  // also stay low while a staged scaling row has its reciprocal computed.
  logic commit_write_hold;

  assign s_axil_awready = rst_n && !aw_held && !s_axil_bvalid && !commit_write_hold;
  assign s_axil_wready  = rst_n && !w_held && !s_axil_bvalid && !commit_write_hold;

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
  logic [3:0][31:0] table_data;
  logic [CFG_INDEX_W-1:0] table_index;
  logic [8:0] table_command;
  logic table_busy;
  logic table_error;
  logic [COUNTER_W-1:0] vlan_invalid_drops;
  logic [COUNTER_W-1:0] admit_drops;
  logic [COUNTER_W-1:0] red_drops;
  logic [STAT_ROW_W-1:0] stat_index;
  logic [8:0] stat_command;
  logic stat_busy;

  // SHADOW REGISTERS
  logic uplink_25g;
  logic [FRAME_CYCLE_W-1:0] handover_cycle;
  logic [CELL_W-1:0] reserve_cells;
  port_regs_t [MAX_PORTS-1:0] port_regs;
  drift_limit_t [MAX_PORTS-1:0] drift_limit;

  // COMMIT
  logic commit_pending;
  logic [8:0] commit_rows;
  logic commit_full;
  cfg_req_t commit_replay;
  drift_limit_t [MAX_PORTS-1:0] active_drift_limit;

  // TABLE READ RESULT
  logic table_read_valid;
  logic [CFG_DATA_W-1:0] table_read_data;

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
  logic [31:0] port_write_old;
  logic port_write_mapped;
  logic port_write_read_only;
  logic port_write_range_error;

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
      write_old = port_write_old;
    end
  end

  assign write_merged = merge_bytes(write_old, write_data, write_strb);

  always_comb begin
    write_mapped = 1'b0;
    write_read_only = 1'b0;
    if (write_global && (write_addr[1:0] == 2'b00)) begin
      case (write_addr)
        ADDR_ID, ADDR_STATUS, ADDR_FRAME_NUMBER, ADDR_PASS_CYCLES, ADDR_FREE_CELLS,
            ADDR_COMMIT_STATUS, ADDR_VLAN_INVALID_DROPS, ADDR_ADMIT_DROPS, ADDR_RED_DROPS: begin
          write_mapped = 1'b1;
          write_read_only = 1'b1;
        end
        ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE, ADDR_UPLINK, ADDR_HANDOVER_CYCLE, ADDR_RESERVE_CELLS,
            ADDR_COMMIT, ADDR_TBL_INDEX, ADDR_TBL_CMD: begin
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
    end else if (write_port) begin
      write_mapped = port_write_mapped;
      write_read_only = port_write_read_only;
    end
  end

  // The range checks merge each register with the written bytes on their own, so that the
  // compares run beside the address decode instead of behind it.
  logic [15:0] handover_merged;
  logic [CELL_W-1:0] reserve_merged;

  assign handover_merged = 16'(merge_bytes(32'(handover_cycle), write_data, write_strb));
  assign reserve_merged  = CELL_W'(merge_bytes(32'(reserve_cells), write_data, write_strb));

  always_comb begin
    write_range_error = 1'b0;
    if (write_global) begin
      case (write_addr)
        ADDR_HANDOVER_CYCLE: write_range_error = (handover_merged > LAST_HANDOVER_CYCLE);
        ADDR_RESERVE_CELLS: write_range_error = (32'(reserve_merged) >= NUM_CELLS);
        default: write_range_error = 1'b0;
      endcase
    end else if (write_port) begin
      write_range_error = port_write_range_error;
    end
  end

  // Data and index are frozen while a command is busy, so a read result cannot race a write.
  assign write_busy_error = table_busy && write_global && ((write_addr == ADDR_TBL_CMD) ||
      (write_addr == ADDR_COMMIT) || (write_addr == ADDR_TBL_INDEX) ||
      ((write_addr >= ADDR_TBL_DATA0) && (write_addr <= ADDR_TBL_DATA3)));

  // STAGING AND COMMIT CHECKS
  logic command_staged;
  logic write_exempt;
  logic commit_error;

  assign write_exempt = (write_global && (write_addr inside {ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE})) ||
      (write_stat && (write_addr inside {ADDR_STAT_INDEX, ADDR_STAT_CMD}));
  assign commit_error = (commit_pending && !write_exempt) ||
      (write_global && (write_addr == ADDR_TBL_CMD) && command_staged && commit_full);

  // COUNTER COMMAND CHECKS
  logic [1:0] stat_command_table;
  logic stat_command_in_range;
  logic stat_busy_error;

  assign stat_command_table = write_data[1:0];

  // Table 3 has no rows, so every command to it is refused.
  always_comb begin
    case (stat_command_table)
      STAT_VLAN: stat_command_in_range = 32'(stat_index) < NUM_VLANS;
      STAT_GRANT: begin
        stat_command_in_range = (32'(stat_index >> ALLOC_W) < NUM_PORTS) &&
            (32'(stat_index[ALLOC_W-1:0]) < ALLOCS_PER_PORT);
      end
      STAT_AGG:  stat_command_in_range = 32'(stat_index) < TERMS_PER_PORT * NUM_PORTS;
      default:   stat_command_in_range = 1'b0;
    endcase
  end
  assign stat_busy_error = stat_busy && write_stat &&
      ((write_addr == ADDR_STAT_INDEX) || (write_addr == ADDR_STAT_CMD));

  always_comb begin
    write_error = !write_mapped || write_read_only || write_range_error || write_busy_error ||
        stat_busy_error || commit_error;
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
      uplink_25g <= REGS_RESET.uplink_25g;
      handover_cycle <= REGS_RESET.handover_cycle;
      reserve_cells <= REGS_RESET.reserve_cells;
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

  // The write decode refuses a data register write only while a command is busy or a commit is
  // pending. This strobe, the commit strobe and the table command are formed from their own few
  // terms rather than from write_accept, whose decode of every address and range check takes
  // most of the cycle after the AXI input delay.
  logic table_data_write;

  assign table_data_write = write_fire && (write_addr >= ADDR_TBL_DATA0) &&
      (write_addr <= ADDR_TBL_DATA3) && (write_addr[1:0] == 2'b00) && !table_busy &&
      !commit_pending;

  // Data registers take software writes only while idle and read results only while busy.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_data <= '0;
    end else if (table_data_write) begin
      table_data[write_addr[3:2]] <= write_merged;
    end else if (table_read_valid) begin
      table_data <= table_read_data;
    end
  end

  // ACTIVE DRIFT LIMITS
  for (genvar p = 0; p < MAX_PORTS; p++) begin : g_drift_limit
    if (p < NUM_PORTS) begin : g_present
      assign csr_tl_drift_limit[p] = active_drift_limit[p];
    end else begin : g_absent
      logic drift_limit_unused;
      assign drift_limit_unused = ^active_drift_limit[p];
    end
  end

  // SHADOW COPY, STAGED ROWS AND REPLAY
  cfg_regs_t shadow_regs;
  cfg_req_t commit_stage;
  logic commit_arm;

  always_comb begin
    shadow_regs = '0;
    shadow_regs.port = port_regs;
    shadow_regs.handover_cycle = handover_cycle;
    shadow_regs.uplink_25g = uplink_25g;
    shadow_regs.reserve_cells = reserve_cells;
  end

  // COMMIT is refused only while a command is busy or a commit is pending
  assign commit_arm = write_fire && (write_addr == ADDR_COMMIT) && !table_busy && !commit_pending &&
      write_data[0];

  ask_csr_commit #(
      .RESET_REGS(REGS_RESET)
  ) u_commit (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .timer_commit_frame_start(timer_csr_frame_start),
      .timer_commit_frame_cycle(timer_csr_frame_cycle),
      .csr_commit_stage        (commit_stage),
      .csr_commit_arm          (commit_arm),
      .csr_commit_regs         (shadow_regs),
      .csr_commit_drift_limit  (drift_limit),
      .commit_csr_pending      (commit_pending),
      .commit_csr_rows         (commit_rows),
      .commit_csr_full         (commit_full),
      .commit_csr_write_hold   (commit_write_hold),
      .commit_csr_regs         (csr_all_regs),
      .commit_csr_drift_limit  (active_drift_limit),
      .commit_csr_replay       (commit_replay),
      .commit_csr_pass_start   (csr_all_pass_start)
  );

  // TABLE COMMANDS
  logic tables_ready;
  logic command_pending;
  logic table_command_valid;

  // A table command is refused for its own checks, a busy table, a pending commit or a full queue
  assign table_command_valid = write_fire && (write_addr == ADDR_TBL_CMD) && table_request_ok &&
      !table_busy && !commit_pending && !(command_staged && commit_full);

  ask_csr_table #(
      .NUM_PORTS      (NUM_PORTS),
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT),
      .NUM_POLICERS   (NUM_POLICERS)
  ) u_table (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .csr_table_command_valid(table_command_valid),
      .csr_table_command_table(write_data[3:0]),
      .csr_table_command_write(write_data[8]),
      .csr_table_index        (table_index),
      .csr_table_data         (table_data),
      .table_csr_request_ok   (table_request_ok),
      .table_csr_staged       (command_staged),
      .table_csr_stage        (commit_stage),
      .table_csr_ready        (tables_ready),
      .table_csr_busy         (table_busy),
      .table_csr_error        (table_error),
      .table_csr_pending      (command_pending),
      .table_csr_command      (table_command),
      .table_csr_read_valid   (table_read_valid),
      .table_csr_read_data    (table_read_data),
      .commit_table_replay    (commit_replay),
      .csr_all_cfg_req        (csr_all_cfg_req),
      .unit_csr_cfg_rsp       (unit_csr_cfg_rsp),
      .stat_csr_init_done     (stat_csr_init_done)
  );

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
        stat_command <= {write_data[8], 6'd0, stat_command_table};
        stat_busy <= 1'b1;
        csr_stat_cmd <= '{
            table_id: stat_table_e'(stat_command_table),
            clear: write_data[8],
            row: stat_index
        };
      end else if (stat_csr_done) begin
        stat_busy <= 1'b0;
      end
    end
  end

  // GLOBAL DROP COUNTERS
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
  logic [31:0] port_read_value;
  logic port_read_mapped;

  assign s_axil_arready = rst_n && !s_axil_rvalid;
  assign read_addr = s_axil_araddr;
  assign read_port = (read_addr[15:10] == PORT_BASE[15:10]) && (32'(read_addr[9:8]) < NUM_PORTS);
  assign read_port_index = read_addr[9:8];
  assign read_offset = read_addr[7:0];

  // PORT WINDOWS
  logic port_write_valid;
  logic port_read_fire;

  assign port_write_valid = write_accept && write_port;
  assign port_read_fire   = s_axil_arvalid && s_axil_arready && read_port;

  ask_csr_ports #(
      .NUM_PORTS (NUM_PORTS),
      .RESET_PORT(PORT_RESET)
  ) u_ports (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .csr_ports_write_valid      (port_write_valid),
      .csr_ports_write_port       (write_port_index),
      .csr_ports_write_offset     (write_offset),
      .csr_ports_write_data       (write_merged),
      .csr_ports_write_low        (write_data[15:0]),
      .csr_ports_write_low_strobes(write_strb[1:0]),
      .ports_csr_write_old        (port_write_old),
      .ports_csr_write_mapped     (port_write_mapped),
      .ports_csr_write_read_only  (port_write_read_only),
      .ports_csr_write_range_error(port_write_range_error),
      .csr_ports_read_fire        (port_read_fire),
      .csr_ports_read_port        (read_port_index),
      .csr_ports_read_offset      (read_offset),
      .ports_csr_read_value       (port_read_value),
      .ports_csr_read_mapped      (port_read_mapped),
      .ports_csr_regs             (port_regs),
      .ports_csr_drift_limit      (drift_limit),
      .csr_tl_pops                (csr_tl_pops),
      .tl_csr_queues              (tl_csr_queues),
      .ing_csr_event              (ing_csr_event),
      .dem_csr_report_ignored     (dem_csr_report_ignored)
  );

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
        ADDR_COMMIT: read_value = '0;
        ADDR_COMMIT_STATUS: read_value = {7'd0, commit_rows, 15'd0, commit_pending};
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
    end else if (read_port) begin
      read_value  = port_read_value;
      read_mapped = port_read_mapped;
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
