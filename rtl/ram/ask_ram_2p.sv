// One-read one-write RAM with registered read data; a read of the row being written returns the old row.
module ask_ram_2p #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned LANES  = 1,                               // entries per macro row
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

`ifdef SYNTHESIS
  localparam bit USE_MACRO = (WIDTH * DEPTH) > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  localparam int unsigned MACRO_W = 64;
  localparam int unsigned MACRO_D = 128;
  localparam int unsigned MACRO_A = 7;
  localparam int unsigned COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int unsigned ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam int unsigned ROW_SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (!USE_MACRO) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (ren) begin
        rdata <= mem[raddr];
      end
    end

    always_ff @(posedge clk) begin
      if (wen) begin
        mem[waddr] <= wdata;
      end
    end
  end else if (LANES == 1) begin : g_macro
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
    // Narrow entries share a macro row, and a write changes only its own lane through the write
    // mask. A read of one lane while another lane of the row is written returns the stored
    // lane, so the wrapper behaves as one row per entry.
    localparam int unsigned WORDS = (DEPTH + LANES - 1) / LANES;
    localparam int unsigned WORD_W = (WORDS > 1) ? $clog2(WORDS) : 1;
    localparam int unsigned LANE_W = $clog2(LANES);
    localparam int unsigned PACKED_ROWS = (WORDS + MACRO_D - 1) / MACRO_D;
    localparam int unsigned PACKED_SEL_W = (PACKED_ROWS > 1) ? $clog2(PACKED_ROWS) : 1;

    if (LANES * WIDTH > MACRO_W) begin : g_lanes_too_wide
      $error("ask_ram_2p: %0d lanes of %0d bits exceed a macro row", LANES, WIDTH);
    end

    logic [WORD_W-1:0] read_word;
    logic [WORD_W-1:0] write_word;
    logic [LANE_W-1:0] read_lane;
    logic [LANE_W-1:0] write_lane;
    logic [LANE_W-1:0] read_lane_s1;
    logic [PACKED_SEL_W-1:0] read_row;
    logic [PACKED_SEL_W-1:0] write_row;
    logic [PACKED_SEL_W-1:0] read_row_s1;
    logic [MACRO_W-1:0] lane_wdata;
    logic [MACRO_W-1:0] lane_mask;
    logic [MACRO_W-1:0] packed_rdata[PACKED_ROWS];
    logic [MACRO_W-1:0] row_rdata;

    assign read_word  = WORD_W'(raddr / ADDR_W'(LANES));
    assign write_word = WORD_W'(waddr / ADDR_W'(LANES));
    assign read_lane  = LANE_W'(raddr % ADDR_W'(LANES));
    assign write_lane = LANE_W'(waddr % ADDR_W'(LANES));
    assign lane_wdata = MACRO_W'({LANES{wdata}});
    assign lane_mask  = MACRO_W'({WIDTH{1'b1}}) << (32'(write_lane) * WIDTH);

    if (PACKED_ROWS > 1) begin : g_row_sel
      assign read_row  = PACKED_SEL_W'(read_word >> MACRO_A);
      assign write_row = PACKED_SEL_W'(write_word >> MACRO_A);
    end else begin : g_one_row
      assign read_row  = '0;
      assign write_row = '0;
    end

    always_ff @(posedge clk) begin
      if (ren) begin
        read_row_s1  <= read_row;
        read_lane_s1 <= read_lane;
      end
    end

    for (genvar r = 0; r < PACKED_ROWS; r++) begin : g_row
      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .ren_in   (ren && (read_row == PACKED_SEL_W'(r))),
          .raddr_in (MACRO_A'(read_word)),
          .rdata_out(packed_rdata[r]),
          .wclk     (clk),
          .wen_in   (wen && (write_row == PACKED_SEL_W'(r))),
          .waddr_in (MACRO_A'(write_word)),
          .wdata_in (lane_wdata),
          .wmask_in (lane_mask)
      );
    end

    // Rows by compare, so that a row count below a power of two never reads past the last macro.
    always_comb begin
      row_rdata = packed_rdata[0];
      for (int r = 1; r < PACKED_ROWS; r++) begin
        if (read_row_s1 == PACKED_SEL_W'(r)) begin
          row_rdata = packed_rdata[r];
        end
      end
    end

    assign rdata = WIDTH'(row_rdata >> (32'(read_lane_s1) * WIDTH));
  end

endmodule
