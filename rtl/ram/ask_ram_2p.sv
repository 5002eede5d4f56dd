// One-read one-write RAM with registered read data; a read of the row being written returns the old row.
module ask_ram_2p #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned PACKED = 0,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              ren,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata,
    input  logic              wen,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata
);

  // A packed RAM fills its macro rows, so a macro is smaller than flops from 1,024 bits on.
  localparam int unsigned FLOP_BITS = (PACKED != 0) ? 1024 : 4096;

  // Simulation maps onto the macro models too when ASK_RAM_MACROS is defined.
`ifdef SYNTHESIS
  localparam bit MAP_TO_MACROS = 1'b1;
`elsif ASK_RAM_MACROS
  localparam bit MAP_TO_MACROS = 1'b1;
`else
  localparam bit MAP_TO_MACROS = 1'b0;
`endif
  localparam bit USE_MACRO = MAP_TO_MACROS && ((WIDTH * DEPTH) > FLOP_BITS);

  localparam int unsigned MACRO_W = 64;
  localparam int unsigned MACRO_D = 128;
  localparam int unsigned MACRO_A = 7;
  localparam int unsigned COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int unsigned ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam int unsigned ROW_SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  // PACKED SHAPE
  // Whole columns hold the low bits. The remaining REST_W bits of REST_LANES consecutive rows share
  // one macro row and are written through the macro's mask. A packed RAM reads zero in the cycle
  // after no read, so its rows and lanes are picked by one-hot flops alone, and RAMs read one at
  // a time can be merged with an OR.
  function automatic int unsigned lane_count(input int unsigned rest_width,
                                             input int unsigned row_width);
    int unsigned lanes = 1;
    for (int doubling = 0; doubling < 6; doubling++) begin
      if (rest_width != 0 && 2 * lanes * rest_width <= row_width) begin
        lanes = 2 * lanes;
      end
    end
    return lanes;
  endfunction

  localparam int unsigned FULL_COLS = WIDTH / MACRO_W;
  localparam int unsigned REST_W = WIDTH % MACRO_W;

  // The remainder goes to 32x46 register files instead when they take less area. One has 30%
  // of the area of a 128x64.
  localparam int unsigned SMALL_W = 46;
  localparam int unsigned SMALL_D = 32;
  localparam int unsigned SMALL_A = 5;
  localparam int unsigned WIDE_LANES = lane_count(REST_W, MACRO_W);
  localparam int unsigned SMALL_LANES = lane_count(REST_W, SMALL_W);
  localparam int unsigned WIDE_ROWS =
      ((DEPTH + WIDE_LANES - 1) / WIDE_LANES + MACRO_D - 1) / MACRO_D;
  localparam int unsigned SMALL_ROWS =
      ((DEPTH + SMALL_LANES - 1) / SMALL_LANES + SMALL_D - 1) / SMALL_D;
  localparam bit REST_SMALL = (REST_W <= SMALL_W) && (3 * SMALL_ROWS < WIDE_ROWS * 10);
  localparam int unsigned REST_MACRO_W = REST_SMALL ? SMALL_W : MACRO_W;
  localparam int unsigned REST_MACRO_A = REST_SMALL ? SMALL_A : MACRO_A;

  localparam int unsigned REST_LANES = REST_SMALL ? SMALL_LANES : WIDE_LANES;
  localparam int unsigned REST_LANE_SHIFT = $clog2(REST_LANES);
  localparam int unsigned REST_LANE_W = (REST_LANES > 1) ? REST_LANE_SHIFT : 1;
  localparam int unsigned REST_ROWS = REST_SMALL ? SMALL_ROWS : WIDE_ROWS;
  localparam int unsigned REST_SEL_W = (REST_ROWS > 1) ? $clog2(REST_ROWS) : 1;
  localparam int unsigned REST_ADDR_W = (ADDR_W > REST_LANE_SHIFT) ? ADDR_W - REST_LANE_SHIFT : 1;

  if (!USE_MACRO) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    if (PACKED == 0) begin : g_hold
      always_ff @(posedge clk) begin
        if (ren) begin
          rdata <= mem[raddr];
        end
      end
    end else begin : g_clear
      always_ff @(posedge clk) begin
        rdata <= ren ? mem[raddr] : '0;
      end
    end

    always_ff @(posedge clk) begin
      if (wen) begin
        mem[waddr] <= wdata;
      end
    end
  end else if (PACKED == 0) begin : g_macro
    logic [COLS*MACRO_W-1:0] wide_wdata;
    logic [COLS*MACRO_W-1:0] wide_rdata[ROWS];
    logic [ROW_SEL_W-1:0] rrow_sel;
    logic [ROW_SEL_W-1:0] wrow_sel;
    logic [ROW_SEL_W-1:0] rrow_sel_s1;

    assign wide_wdata = {{(COLS * MACRO_W - WIDTH) {1'b0}}, wdata};
    if (ROWS > 1) begin : g_row_sel
      assign rrow_sel = ROW_SEL_W'(raddr >> MACRO_A);
      assign wrow_sel = ROW_SEL_W'(waddr >> MACRO_A);
    end else begin : g_one_row
      assign rrow_sel = '0;
      assign wrow_sel = '0;
    end

    always_ff @(posedge clk) begin
      if (ren) begin
        rrow_sel_s1 <= rrow_sel;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (ren && (rrow_sel == ROW_SEL_W'(r))),
            .raddr_in (MACRO_A'(raddr)),
            .rdata_out(wide_rdata[r][c*MACRO_W+:MACRO_W]),
            .wclk     (clk),
            .wen_in   (wen && (wrow_sel == ROW_SEL_W'(r))),
            .waddr_in (MACRO_A'(waddr)),
            .wdata_in (wide_wdata[c*MACRO_W+:MACRO_W]),
            .wmask_in ({MACRO_W{1'b1}})
        );
      end
    end

    if (ROWS > 1) begin : g_row_mux
      assign rdata = WIDTH'(wide_rdata[rrow_sel_s1]);
    end else begin : g_single_row
      assign rdata = WIDTH'(wide_rdata[0]);
    end
  end else begin : g_packed
    // WHOLE COLUMNS
    if (FULL_COLS > 0) begin : g_full
      logic [FULL_COLS*MACRO_W-1:0] full_rdata[ROWS];
      logic [ROW_SEL_W-1:0] rrow_sel;
      logic [ROW_SEL_W-1:0] wrow_sel;
      logic [ROWS-1:0] rrow_hot_s1;  // one-hot row read, zero after no read
      logic [ROWS-1:0][FULL_COLS*MACRO_W-1:0] full_rows_s1;  // zero but for the row read

      if (ROWS > 1) begin : g_row_sel
        assign rrow_sel = ROW_SEL_W'(raddr >> MACRO_A);
        assign wrow_sel = ROW_SEL_W'(waddr >> MACRO_A);
      end else begin : g_one_row
        assign rrow_sel = '0;
        assign wrow_sel = '0;
      end

      always_ff @(posedge clk) begin
        rrow_hot_s1 <= ren ? ROWS'(1) << rrow_sel : '0;
      end

      for (genvar r = 0; r < ROWS; r++) begin : g_row
        for (genvar c = 0; c < FULL_COLS; c++) begin : g_col
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (ren && (rrow_sel == ROW_SEL_W'(r))),
              .raddr_in (MACRO_A'(raddr)),
              .rdata_out(full_rdata[r][c*MACRO_W+:MACRO_W]),
              .wclk     (clk),
              .wen_in   (wen && (wrow_sel == ROW_SEL_W'(r))),
              .waddr_in (MACRO_A'(waddr)),
              .wdata_in (wdata[c*MACRO_W+:MACRO_W]),
              .wmask_in ({MACRO_W{1'b1}})
          );
        end

        assign full_rows_s1[r] = full_rdata[r] & {(FULL_COLS * MACRO_W) {rrow_hot_s1[r]}};
      end

      always_comb begin
        rdata[FULL_COLS*MACRO_W-1:0] = '0;
        for (int r = 0; r < ROWS; r++) begin
          rdata[FULL_COLS*MACRO_W-1:0] |= full_rows_s1[r];
        end
      end
    end

    // SHARED REMAINDER
    if (REST_W > 0) begin : g_rest
      logic [REST_ADDR_W-1:0] rest_raddr;
      logic [REST_ADDR_W-1:0] rest_waddr;
      logic [REST_LANE_W-1:0] rlane;
      logic [REST_LANE_W-1:0] wlane;
      logic [REST_SEL_W-1:0] rrow_sel;
      logic [REST_SEL_W-1:0] wrow_sel;
      logic [REST_MACRO_W-1:0] rest_wdata;
      logic [REST_MACRO_W-1:0] rest_wmask;
      logic [REST_MACRO_W-1:0] rest_rdata[REST_ROWS];
      logic [REST_ROWS*REST_LANES-1:0] rlane_hot_s1;  // one-hot row and lane read, zero after no read
      logic [REST_ROWS*REST_LANES-1:0][REST_W-1:0] rest_lanes_s1;  // zero but for the lane read

      assign rest_raddr = REST_ADDR_W'(raddr >> REST_LANE_SHIFT);
      assign rest_waddr = REST_ADDR_W'(waddr >> REST_LANE_SHIFT);
      assign rlane = REST_LANE_W'(raddr) & REST_LANE_W'(REST_LANES - 1);
      assign wlane = REST_LANE_W'(waddr) & REST_LANE_W'(REST_LANES - 1);

      if (REST_ROWS > 1) begin : g_row_sel
        assign rrow_sel = REST_SEL_W'(rest_raddr >> REST_MACRO_A);
        assign wrow_sel = REST_SEL_W'(rest_waddr >> REST_MACRO_A);
      end else begin : g_one_row
        assign rrow_sel = '0;
        assign wrow_sel = '0;
      end

      for (genvar lane = 0; lane < REST_LANES; lane++) begin : g_lane
        assign rest_wdata[lane*REST_W+:REST_W] = wdata[WIDTH-1-:REST_W];
        assign rest_wmask[lane*REST_W+:REST_W] = {REST_W{wlane == REST_LANE_W'(lane)}};
      end

      if (REST_LANES * REST_W < REST_MACRO_W) begin : g_spare
        assign rest_wdata[REST_MACRO_W-1:REST_LANES*REST_W] = '0;
        assign rest_wmask[REST_MACRO_W-1:REST_LANES*REST_W] = '0;
      end

      always_ff @(posedge clk) begin
        rlane_hot_s1 <= ren ? (REST_ROWS * REST_LANES)'(1) << (32'(rrow_sel) * REST_LANES + 32'(rlane)) : '0;
      end

      for (genvar r = 0; r < REST_ROWS; r++) begin : g_row
        if (REST_SMALL) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .ren_in   (ren && (rrow_sel == REST_SEL_W'(r))),
              .raddr_in (SMALL_A'(rest_raddr)),
              .rdata_out(rest_rdata[r]),
              .wclk     (clk),
              .wen_in   (wen && (wrow_sel == REST_SEL_W'(r))),
              .waddr_in (SMALL_A'(rest_waddr)),
              .wdata_in (rest_wdata),
              .wmask_in (rest_wmask)
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (ren && (rrow_sel == REST_SEL_W'(r))),
              .raddr_in (MACRO_A'(rest_raddr)),
              .rdata_out(rest_rdata[r]),
              .wclk     (clk),
              .wen_in   (wen && (wrow_sel == REST_SEL_W'(r))),
              .waddr_in (MACRO_A'(rest_waddr)),
              .wdata_in (rest_wdata),
              .wmask_in (rest_wmask)
          );
        end

        for (genvar lane = 0; lane < REST_LANES; lane++) begin : g_lane_out
          assign rest_lanes_s1[r*REST_LANES+lane] = rest_rdata[r][lane*REST_W+:REST_W] &
              {REST_W{rlane_hot_s1[r*REST_LANES+lane]}};
        end
      end

      always_comb begin
        rdata[WIDTH-1-:REST_W] = '0;
        for (int hot = 0; hot < REST_ROWS * REST_LANES; hot++) begin
          rdata[WIDTH-1-:REST_W] |= rest_lanes_s1[hot];
        end
      end
    end
  end

endmodule
