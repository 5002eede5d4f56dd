// Per-port register windows: settings, drift limits, event queues and drop counters.
module ask_csr_ports
  import ask_pkg::*;
#(
    parameter int unsigned NUM_PORTS  = 4,
    parameter port_regs_t  RESET_PORT = '0
) (
    input logic clk,
    input logic rst_n,

    // WRITE SIDE
    input  logic              csr_ports_write_valid,        // accepted write to a port window
    input  logic [PORT_W-1:0] csr_ports_write_port,
    input  logic [       7:0] csr_ports_write_offset,
    input  logic [      31:0] csr_ports_write_data,         // already merged under the strobes
    input  logic [      15:0] csr_ports_write_low,          // low half as on the W channel
    input  logic [       1:0] csr_ports_write_low_strobes,
    output logic [      31:0] ports_csr_write_old,
    output logic              ports_csr_write_mapped,
    output logic              ports_csr_write_read_only,
    output logic              ports_csr_write_range_error,

    // READ SIDE
    input  logic              csr_ports_read_fire,    // AR handshake to a port window
    input  logic [PORT_W-1:0] csr_ports_read_port,
    input  logic [       7:0] csr_ports_read_offset,
    output logic [      31:0] ports_csr_read_value,
    output logic              ports_csr_read_mapped,

    // SHADOW SETTINGS
    output port_regs_t   [MAX_PORTS-1:0] ports_csr_regs,
    output drift_limit_t [MAX_PORTS-1:0] ports_csr_drift_limit,

    // UNITS
    output tl_pops_t   [NUM_PORTS-1:0] csr_tl_pops,
    input  tl_queues_t [NUM_PORTS-1:0] tl_csr_queues,
    input  ing_event_t [NUM_PORTS-1:0] ing_csr_event,
    input  logic       [NUM_PORTS-1:0] dem_csr_report_ignored
);

  // OFFSETS IN A PORT WINDOW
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

  localparam logic [FRAME_CYCLE_W-1:0] LAST_FRAME_CYCLE = FRAME_CYCLE_W'(FRAME_CYCLES - 1);
  localparam int unsigned MAX_REPORT_LAG = 1024;

  port_regs_t [MAX_PORTS-1:0] port_regs;
  drift_limit_t [MAX_PORTS-1:0] drift_limit;
  tl_queues_t [MAX_PORTS-1:0] queues;
  logic [MAX_PORTS-1:0][7:0][COUNTER_W-1:0] port_counters;

  assign ports_csr_regs = port_regs;
  assign ports_csr_drift_limit = drift_limit;

  // OFFSET DECODE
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

  function automatic logic [31:0] queue_status(input tl_queue_status_t status);
    return {status.dropped, 8'd0, 8'(status.entries)};
  endfunction

  // WRITE CHECKS
  always_comb begin
    ports_csr_write_old = port_register(port_regs[csr_ports_write_port], csr_ports_write_offset);
    if (csr_ports_write_offset == PORT_DRIFT_LIMIT) begin
      ports_csr_write_old = 32'(drift_limit[csr_ports_write_port]);
    end
  end

  always_comb begin
    ports_csr_write_mapped = 1'b0;
    ports_csr_write_read_only = 1'b0;
    if (csr_ports_write_offset[1:0] == 2'b00) begin
      if (port_rw_offset(csr_ports_write_offset)) begin
        ports_csr_write_mapped = 1'b1;
      end else if (port_counter_offset(csr_ports_write_offset)) begin
        ports_csr_write_mapped = 1'b1;
        ports_csr_write_read_only = 1'b1;
      end else if (csr_ports_write_offset == PORT_DRIFT_LIMIT) begin
        ports_csr_write_mapped = 1'b1;
      end else if (port_queue_offset(csr_ports_write_offset)) begin
        ports_csr_write_mapped = 1'b1;
        ports_csr_write_read_only = 1'b1;
      end
    end
  end

  // RANGE CHECKS
  // Each checked field is merged with the written bytes and compared in every port, and the
  // port and offset only pick a result. Merging after the register select put the compare
  // behind the whole address decode, late in the write cycle.
  function automatic logic [15:0] merge_low(
      input logic [15:0] old_value, input logic [15:0] new_value, input logic [1:0] strobes);
    return {
      strobes[1] ? new_value[15:8] : old_value[15:8], strobes[0] ? new_value[7:0] : old_value[7:0]
    };
  endfunction

  logic [MAX_PORTS-1:0] max_length_error;
  logic [MAX_PORTS-1:0] deadline_error;
  logic [MAX_PORTS-1:0] report_lag_error;

  for (genvar p = 0; p < MAX_PORTS; p++) begin : g_range
    logic [LEN_W-1:0] max_length;
    logic [15:0] deadline;
    logic [15:0] report_lag;

    assign max_length = LEN_W'(merge_low(
        16'(port_regs[p].max_length), csr_ports_write_low, csr_ports_write_low_strobes
    ));
    assign deadline = merge_low(
        16'(port_regs[p].deadline), csr_ports_write_low, csr_ports_write_low_strobes
    );
    assign report_lag = merge_low(
        16'(port_regs[p].report_lag), csr_ports_write_low, csr_ports_write_low_strobes
    );

    assign max_length_error[p] = (max_length < LEN_W'(MIN_FRAME_BYTES)) ||
        (max_length > LEN_W'(MAX_FRAME_BYTES));
    assign deadline_error[p] = deadline > LAST_FRAME_CYCLE;
    assign report_lag_error[p] = report_lag > 16'(MAX_REPORT_LAG);
  end

  always_comb begin
    case (csr_ports_write_offset)
      PORT_MAX_LENGTH: ports_csr_write_range_error = max_length_error[csr_ports_write_port];
      PORT_DEADLINE: ports_csr_write_range_error = deadline_error[csr_ports_write_port];
      PORT_REPORT_LAG: ports_csr_write_range_error = report_lag_error[csr_ports_write_port];
      default: ports_csr_write_range_error = 1'b0;
    endcase
  end

  // SETTINGS
  for (genvar p = 0; p < MAX_PORTS; p++) begin : g_port_regs
    logic port_write;
    assign port_write = csr_ports_write_valid && (32'(csr_ports_write_port) == p) &&
        (p < NUM_PORTS);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        port_regs[p] <= RESET_PORT;
      end else if (port_write) begin
        case (csr_ports_write_offset)
          PORT_CTRL: begin
            port_regs[p].enable   <= csr_ports_write_data[0];
            port_regs[p].rate_low <= csr_ports_write_data[1];
          end
          PORT_MAX_LENGTH: port_regs[p].max_length <= csr_ports_write_data[LEN_W-1:0];
          PORT_OVERHEAD: begin
            port_regs[p].guard_words <= csr_ports_write_data[7:0];
            port_regs[p].preamble_words <= csr_ports_write_data[15:8];
            port_regs[p].delimiter_words <= csr_ports_write_data[23:16];
          end
          PORT_WINDOW: begin
            port_regs[p].window_tolerance <= csr_ports_write_data[7:0];
            port_regs[p].strobe_offset <= csr_ports_write_data[15:8];
          end
          PORT_QUIET: begin
            port_regs[p].quiet_period_log <= csr_ports_write_data[2:0];
            port_regs[p].quiet_phase <= csr_ports_write_data[14:8];
            port_regs[p].quiet_length <= csr_ports_write_data[31:16];
          end
          PORT_ENCAP_WORDS: port_regs[p].encap_words <= csr_ports_write_data[7:0];
          PORT_DEADLINE: port_regs[p].deadline <= csr_ports_write_data[FRAME_CYCLE_W-1:0];
          PORT_FAULT_LIMIT: port_regs[p].fault_limit <= csr_ports_write_data[7:0];
          PORT_REPORT_LAG: port_regs[p].report_lag <= csr_ports_write_data[WORD_POS_W-1:0];
          PORT_IDLE_WORDS: port_regs[p].idle_words <= csr_ports_write_data[GRANT_WORDS_W-1:0];
          default: ;
        endcase
      end
    end
  end

  // DRIFT LIMITS AND TIMELINE EVENT QUEUES
  for (genvar p = 0; p < MAX_PORTS; p++) begin : g_queues
    if (p < NUM_PORTS) begin : g_present
      logic drift_limit_write;
      assign drift_limit_write = csr_ports_write_valid && (32'(csr_ports_write_port) == p) &&
          (csr_ports_write_offset == PORT_DRIFT_LIMIT);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          drift_limit[p] <= '0;
        end else if (drift_limit_write) begin
          drift_limit[p] <= csr_ports_write_data[7:0];
        end
      end

      assign queues[p] = tl_csr_queues[p];
    end else begin : g_absent
      assign drift_limit[p] = '0;
      assign queues[p] = '0;
    end
  end

  // A read pops in its AR handshake cycle and returns the head of that cycle.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_pops
    logic pop_read;
    assign pop_read = csr_ports_read_fire && (32'(csr_ports_read_port) == p);
    assign csr_tl_pops[p].drift = pop_read && (csr_ports_read_offset == PORT_DRIFT_EVENT) &&
        queues[p].drift.valid;
    assign csr_tl_pops[p].ranging = pop_read && (csr_ports_read_offset == PORT_RANGING_EVENT) &&
        queues[p].ranging.valid;
  end

  // DROP COUNTERS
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

  // READ DATA
  always_comb begin
    ports_csr_read_value  = '0;
    ports_csr_read_mapped = 1'b0;
    if (csr_ports_read_offset[1:0] == 2'b00) begin
      if (port_rw_offset(csr_ports_read_offset)) begin
        ports_csr_read_mapped = 1'b1;
        ports_csr_read_value = port_register(port_regs[csr_ports_read_port], csr_ports_read_offset);
      end else if (port_counter_offset(csr_ports_read_offset)) begin
        ports_csr_read_mapped = 1'b1;
        ports_csr_read_value  = port_counters[csr_ports_read_port][csr_ports_read_offset[4:2]];
      end else if (csr_ports_read_offset == PORT_DRIFT_LIMIT) begin
        ports_csr_read_mapped = 1'b1;
        ports_csr_read_value  = 32'(drift_limit[csr_ports_read_port]);
      end else if (port_queue_offset(csr_ports_read_offset)) begin
        ports_csr_read_mapped = 1'b1;
        case (csr_ports_read_offset)
          PORT_DRIFT_EVENT: ports_csr_read_value = queues[csr_ports_read_port].drift;
          PORT_DRIFT_STATUS:
          ports_csr_read_value = queue_status(queues[csr_ports_read_port].drift_status);
          PORT_RANGING_EVENT: ports_csr_read_value = queues[csr_ports_read_port].ranging;
          default: ports_csr_read_value = queue_status(queues[csr_ports_read_port].ranging_status);
        endcase
      end
    end
  end

endmodule
