// Starts the layout netlist from unknown state and checks after reset that every control output is known.
`timescale 1ps / 1ps
module ask_reset_x_tb;
  import ask_pkg::*;

  localparam int unsigned NUM_PORTS = 1;
  localparam time HALF_PERIOD = 1608ps;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned READ_GAP = 40;  // cycles between register accesses
  localparam int unsigned INIT_CYCLES = 8192;  // longest table clear
  localparam logic [31:0] ID_VALUE = 32'h4153_4B31;
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_STATUS = 16'h0004;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0018;

  // Cycles checked after reset; +cycles=N overrides.
  int unsigned                                     check_cycles = 600;

  logic                                            clk;
  logic                                            rst_n;

  // FRAMER
  logic        [ NUM_PORTS-1:0]                    framer_ing_valid;
  logic        [ NUM_PORTS-1:0][              1:0] framer_ing_kind;
  logic        [ NUM_PORTS-1:0]                    framer_ing_sof;
  logic        [ NUM_PORTS-1:0]                    framer_ing_eof;
  logic        [ NUM_PORTS-1:0][              1:0] framer_ing_last_bytes;
  logic        [ NUM_PORTS-1:0]                    framer_ing_fcs_error;
  logic        [ NUM_PORTS-1:0][       TERM_W-1:0] framer_ing_terminal;
  logic        [ NUM_PORTS-1:0][      ALLOC_W-1:0] framer_ing_alloc;
  logic        [ NUM_PORTS-1:0][  FRAME_TAG_W-1:0] framer_ing_frame_tag;
  logic        [ NUM_PORTS-1:0][             31:0] framer_ing_data;

  // GRANTS AND BURSTS
  logic        [ NUM_PORTS-1:0]                    tl_framer_grant_valid;
  logic        [ NUM_PORTS-1:0]                    tl_framer_grant_ready;
  logic        [ NUM_PORTS-1:0][      ALLOC_W-1:0] tl_framer_grant_alloc;
  logic        [ NUM_PORTS-1:0][   WORD_POS_W-1:0] tl_framer_grant_start;
  logic        [ NUM_PORTS-1:0][GRANT_WORDS_W-1:0] tl_framer_grant_size;
  logic        [ NUM_PORTS-1:0]                    tl_framer_grant_report_req;
  logic        [ NUM_PORTS-1:0]                    tl_framer_grant_quiet;
  logic        [ NUM_PORTS-1:0]                    tl_framer_grant_last;
  logic        [ NUM_PORTS-1:0]                    tl_framer_grant_fallback;
  logic        [ NUM_PORTS-1:0]                    tl_framer_burst_reset;
  logic        [ NUM_PORTS-1:0]                    tl_framer_burst_window;
  logic        [ NUM_PORTS-1:0][       TERM_W-1:0] tl_framer_burst_terminal;
  logic        [ NUM_PORTS-1:0]                    tl_framer_rate_low;
  logic                                            frame_start;

  // UPLINK
  logic        [ BEAT_BITS-1:0]                    m_axis_tdata;
  logic        [BEAT_BYTES-1:0]                    m_axis_tkeep;
  logic                                            m_axis_tlast;
  logic                                            m_axis_tvalid;
  logic                                            m_axis_tready;

  // CONTROL BUS
  logic        [          15:0]                    s_axil_awaddr;
  logic        [           2:0]                    s_axil_awprot;
  logic                                            s_axil_awvalid;
  logic                                            s_axil_awready;
  logic        [          31:0]                    s_axil_wdata;
  logic        [           3:0]                    s_axil_wstrb;
  logic                                            s_axil_wvalid;
  logic                                            s_axil_wready;
  logic        [           1:0]                    s_axil_bresp;
  logic                                            s_axil_bvalid;
  logic                                            s_axil_bready;
  logic        [          15:0]                    s_axil_araddr;
  logic        [           2:0]                    s_axil_arprot;
  logic                                            s_axil_arvalid;
  logic                                            s_axil_arready;
  logic        [          31:0]                    s_axil_rdata;
  logic        [           1:0]                    s_axil_rresp;
  logic                                            s_axil_rvalid;
  logic                                            s_axil_rready;
  logic                                            irq;

  ask_top u_dut (.*);

  int unsigned       cycle;
  int unsigned       unknowns;
  int unsigned       failures;
  int unsigned       reads_done;
  int unsigned       writes_done;
  int unsigned       records_seen;
  logic        [2:0] first_record;  // quiet, last and size == 0 of the first grant record
  bit                in_reset;
  bit                init_seen;

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // CHECKS
  function automatic void expect_known(string name, logic [BEAT_BITS-1:0] value);
    if (!$isunknown(value)) return;
    unknowns++;
    if (unknowns <= 20) $error("cycle %0d: %s is unknown", cycle, name);
  endfunction

  function automatic void expect_low(string name, logic value);
    if (value === 1'b0) return;
    failures++;
    if (failures <= 20) $error("reset: %s is %b while rst_n is low", name, value);
  endfunction

  // Control outputs must be known in every cycle, and the fields that a valid qualifies
  // whenever that valid is high.
  task automatic check_outputs();
    expect_known("tl_framer_grant_valid", BEAT_BITS'(tl_framer_grant_valid));
    expect_known("tl_framer_burst_reset", BEAT_BITS'(tl_framer_burst_reset));
    expect_known("tl_framer_burst_window", BEAT_BITS'(tl_framer_burst_window));
    expect_known("tl_framer_rate_low", BEAT_BITS'(tl_framer_rate_low));
    expect_known("frame_start", BEAT_BITS'(frame_start));
    expect_known("m_axis_tvalid", BEAT_BITS'(m_axis_tvalid));
    expect_known("s_axil_awready", BEAT_BITS'(s_axil_awready));
    expect_known("s_axil_wready", BEAT_BITS'(s_axil_wready));
    expect_known("s_axil_bvalid", BEAT_BITS'(s_axil_bvalid));
    expect_known("s_axil_arready", BEAT_BITS'(s_axil_arready));
    expect_known("s_axil_rvalid", BEAT_BITS'(s_axil_rvalid));
    expect_known("irq", BEAT_BITS'(irq));

    for (int p = 0; p < NUM_PORTS; p++) begin
      if (tl_framer_grant_valid[p] === 1'b1) begin
        if (records_seen == 0) begin
          first_record = {
            tl_framer_grant_quiet[p], tl_framer_grant_last[p], tl_framer_grant_size[p] == '0
          };
        end
        records_seen++;
        expect_known("tl_framer_grant_alloc", BEAT_BITS'(tl_framer_grant_alloc[p]));
        expect_known("tl_framer_grant_start", BEAT_BITS'(tl_framer_grant_start[p]));
        expect_known("tl_framer_grant_size", BEAT_BITS'(tl_framer_grant_size[p]));
        expect_known("tl_framer_grant_report_req", BEAT_BITS'(tl_framer_grant_report_req[p]));
        expect_known("tl_framer_grant_quiet", BEAT_BITS'(tl_framer_grant_quiet[p]));
        expect_known("tl_framer_grant_last", BEAT_BITS'(tl_framer_grant_last[p]));
        expect_known("tl_framer_grant_fallback", BEAT_BITS'(tl_framer_grant_fallback[p]));
      end
      if (tl_framer_burst_window[p] === 1'b1) begin
        expect_known("tl_framer_burst_terminal", BEAT_BITS'(tl_framer_burst_terminal[p]));
      end
    end
    if (m_axis_tvalid === 1'b1) begin
      expect_known("m_axis_tdata", m_axis_tdata);
      expect_known("m_axis_tkeep", BEAT_BITS'(m_axis_tkeep));
      expect_known("m_axis_tlast", BEAT_BITS'(m_axis_tlast));
    end
    if (s_axil_bvalid === 1'b1) expect_known("s_axil_bresp", BEAT_BITS'(s_axil_bresp));
    if (s_axil_rvalid === 1'b1) begin
      expect_known("s_axil_rresp", BEAT_BITS'(s_axil_rresp));
      expect_known("s_axil_rdata", BEAT_BITS'(s_axil_rdata));
    end
  endtask

  // Outputs are sampled half a cycle after the rising edge.
  always @(negedge clk) begin
    if (in_reset && cycle > 0) begin
      expect_low("s_axil_awready", s_axil_awready);
      expect_low("s_axil_wready", s_axil_wready);
      expect_low("s_axil_arready", s_axil_arready);
      expect_low("s_axil_bvalid", s_axil_bvalid);
      expect_low("s_axil_rvalid", s_axil_rvalid);
      expect_low("m_axis_tvalid", m_axis_tvalid);
      expect_low("tl_framer_grant_valid", |tl_framer_grant_valid);
    end else if (!in_reset) begin
      check_outputs();
      if (frame_start !== (cycle % FRAME_CYCLES == 0)) begin
        failures++;
        if (failures <= 20) $error("cycle %0d: frame_start is %b", cycle, frame_start);
      end
    end
  end

  // REGISTER ACCESS
  // The master raises rready and bready only while it waits for a response, which keeps an
  // unknown response valid from being cleared by the handshake.
  task automatic read_register(input logic [15:0] address, output logic [31:0] data);
    @(posedge clk);
    s_axil_araddr  <= address;
    s_axil_arvalid <= 1'b1;
    s_axil_rready  <= 1'b1;
    do @(posedge clk); while (s_axil_arready !== 1'b1);
    s_axil_arvalid <= 1'b0;
    while (s_axil_rvalid !== 1'b1) @(posedge clk);
    data = s_axil_rdata;
    s_axil_rready <= 1'b0;
    reads_done++;
  endtask

  task automatic write_register(input logic [15:0] address, input logic [31:0] data);
    @(posedge clk);
    s_axil_awaddr  <= address;
    s_axil_awvalid <= 1'b1;
    s_axil_wdata   <= data;
    s_axil_wstrb   <= 4'hF;
    s_axil_wvalid  <= 1'b1;
    s_axil_bready  <= 1'b1;
    fork
      begin
        do @(posedge clk); while (s_axil_awready !== 1'b1);
        s_axil_awvalid <= 1'b0;
      end
      begin
        do @(posedge clk); while (s_axil_wready !== 1'b1);
        s_axil_wvalid <= 1'b0;
      end
    join
    while (s_axil_bvalid !== 1'b1) @(posedge clk);
    s_axil_bready <= 1'b0;
    writes_done++;
  endtask

  // STIMULUS
  initial begin
    logic [31:0] data;
    void'($value$plusargs("cycles=%d", check_cycles));

    framer_ing_valid = '0;
    framer_ing_kind = '0;
    framer_ing_sof = '0;
    framer_ing_eof = '0;
    framer_ing_last_bytes = '0;
    framer_ing_fcs_error = '0;
    framer_ing_terminal = '0;
    framer_ing_alloc = '0;
    framer_ing_frame_tag = '0;
    framer_ing_data = '0;
    tl_framer_grant_ready = '1;
    m_axis_tready = 1'b1;
    s_axil_awaddr = '0;
    s_axil_awprot = '0;
    s_axil_awvalid = 1'b0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_wvalid = 1'b0;
    s_axil_bready = 1'b0;
    s_axil_araddr = '0;
    s_axil_arprot = '0;
    s_axil_arvalid = 1'b0;
    s_axil_rready = 1'b0;

    // RESET
    // rst_n stays unknown for the first quarter cycle, as the flops do.
    in_reset = 1'b1;
    cycle = 0;
    #(HALF_PERIOD / 2);
    rst_n = 1'b0;
    repeat (RESET_CYCLES) begin
      @(posedge clk);
      cycle++;
    end
    #1;
    rst_n = 1'b1;
    cycle = 0;
    in_reset = 1'b0;

    // CYCLES AFTER RESET
    fork
      forever begin
        @(posedge clk);
        cycle++;
      end
      begin
        write_register(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
        read_register(REG_ID, data);
        if (data !== ID_VALUE) begin
          failures++;
          $error("ID reads %h, expected %h", data, ID_VALUE);
        end
        forever begin
          repeat (READ_GAP) @(posedge clk);
          read_register(REG_STATUS, data);
          if (data[0] === 1'b1) init_seen = 1'b1;
        end
      end
    join_none
    wait (cycle >= check_cycles);
    @(negedge clk);

    // VERDICT
    $display(
        "reset-x: %0d cycles after reset, %0d reads, %0d writes, %0d grant records, %0d unknown samples, %0d other failures, init_done %s",
        check_cycles, reads_done, writes_done, records_seen, unknowns, failures,
        init_seen ? "seen" : "not seen");
    // After reset the map for frame 1 is one quiet record of size 0, handed over in frame 0.
    if (check_cycles >= FRAME_CYCLES && (records_seen == 0 || first_record !== 3'b111)) begin
      failures++;
      $error("%0d grant records, the first with quiet, last and size 0 as %b, expected 111",
             records_seen, first_record);
    end
    if (check_cycles >= INIT_CYCLES + 4 * READ_GAP && !init_seen) begin
      failures++;
      $error("STATUS.init_done not seen within %0d cycles", check_cycles);
    end
    if (unknowns != 0 || failures != 0 || reads_done == 0 || writes_done == 0) begin
      $display("FAIL netlist-reset-x");
      $fatal(1, "unknown or wrong outputs after reset");
    end
    $display("PASS netlist-reset-x");
    $finish;
  end

endmodule
