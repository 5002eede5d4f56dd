// One-read one-write RAM with registered read data; a read of the row being written returns the old row.
module ask_ram_2p #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 64,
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
  end else begin : g_macro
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
  end

endmodule
