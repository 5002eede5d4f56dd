// One-port RAM with registered read data, mapped to ASAP7 macros above 4,096 bits.
module ask_ram_1p #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

`ifdef SYNTHESIS
  localparam bit USE_MACRO = (WIDTH * DEPTH) > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  // MACRO SHAPE
  localparam int unsigned MACRO_W = (WIDTH > 64) ? 256 : ((DEPTH >= 2048) ? 39 : 32);
  localparam int unsigned MACRO_D = (WIDTH > 64) ? 256 : ((DEPTH >= 2048) ? 2048 : 256);
  localparam int unsigned MACRO_A = $clog2(MACRO_D);
  localparam int unsigned COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int unsigned ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam int unsigned ROW_SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (!USE_MACRO) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end
  end else begin : g_macro
    logic [COLS*MACRO_W-1:0] wide_wdata;
    logic [COLS*MACRO_W-1:0] wide_rdata[ROWS];
    logic [ROW_SEL_W-1:0] row_sel;
    logic [ROW_SEL_W-1:0] row_sel_s1;
    logic [MACRO_A-1:0] macro_addr;

    assign wide_wdata = {{(COLS * MACRO_W - WIDTH) {1'b0}}, wdata};
    if (ROWS > 1) begin : g_row_sel
      assign row_sel = ROW_SEL_W'(addr >> MACRO_A);
    end else begin : g_one_row
      assign row_sel = '0;
    end
    assign macro_addr = MACRO_A'(addr);

    always_ff @(posedge clk) begin
      if (en && !we) begin
        row_sel_s1 <= row_sel;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic ce;
        assign ce = en && (row_sel == ROW_SEL_W'(r));
        if (MACRO_W == 256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wide_wdata[c*MACRO_W+:MACRO_W]),
              .rd_out (wide_rdata[r][c*MACRO_W+:MACRO_W])
          );
        end else if (MACRO_W == 39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wide_wdata[c*MACRO_W+:MACRO_W]),
              .rd_out (wide_rdata[r][c*MACRO_W+:MACRO_W])
          );
        end else begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wide_wdata[c*MACRO_W+:MACRO_W]),
              .rd_out (wide_rdata[r][c*MACRO_W+:MACRO_W])
          );
        end
      end
    end

    if (ROWS > 1) begin : g_row_mux
      assign rdata = WIDTH'(wide_rdata[row_sel_s1]);
    end else begin : g_single_row
      assign rdata = WIDTH'(wide_rdata[0]);
    end
  end

endmodule
