// Membership rows of one port: the per-frame read, table access and the clear after reset.
module ask_ing_member
  import ask_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     ing_member_start,
    input  logic        [TERM_W-1:0] ing_member_terminal,
    output member_row_t              member_ing_row,
    output logic                     member_ing_ready,
    input  cfg_req_t                 csr_ing_cfg_req,
    output cfg_rsp_t                 ing_csr_cfg_rsp
);

  localparam int unsigned ROW_W = $bits(member_row_t);
  localparam int unsigned PORT_INDEX_W = CFG_INDEX_W - TERM_W;
  localparam logic [PORT_INDEX_W-1:0] PORT_INDEX = PORT_INDEX_W'(PORT);
  localparam logic [TERM_W-1:0] LAST_ROW = '1;

  // CLEAR WALK
  logic              walk_active_q;
  logic [TERM_W-1:0] walk_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b1;
      walk_addr_q   <= '0;
    end else if (walk_active_q) begin
      walk_addr_q <= walk_addr_q + 1'b1;
      if (walk_addr_q == LAST_ROW) begin
        walk_active_q <= 1'b0;
      end
    end
  end

  // TABLE ACCESS
  logic cfg_mine;
  logic cfg_issue;
  logic cfg_write;
  logic cfg_ack_s1;
  logic cfg_read_s1;

  assign cfg_mine = csr_ing_cfg_req.valid && (csr_ing_cfg_req.table_id == TBL_MEMBER) &&
      (csr_ing_cfg_req.index[CFG_INDEX_W-1:TERM_W] == PORT_INDEX);
  // The request is still high in the ack cycle, so it is not issued again then.
  assign cfg_issue = cfg_mine && !cfg_ack_s1 && !walk_active_q;
  assign cfg_write = cfg_issue && csr_ing_cfg_req.write;

  // FRAME READ
  logic              read_pending_q;
  logic [TERM_W-1:0] terminal_q;
  logic              frame_issue;
  logic              frame_read_s1;
  logic              snoop_write;
  logic              walk_fill;
  logic              row_load;

  assign frame_issue = read_pending_q && !walk_active_q && !cfg_issue;
  assign snoop_write = cfg_write && (csr_ing_cfg_req.index[TERM_W-1:0] == terminal_q);
  assign walk_fill = walk_active_q && read_pending_q;
  assign row_load = !ing_member_start && (walk_fill || snoop_write || frame_read_s1);

  // RAM
  logic              ram_en;
  logic              ram_we;
  logic [TERM_W-1:0] ram_addr;
  logic [ ROW_W-1:0] ram_wdata;
  logic [ ROW_W-1:0] ram_rdata;

  assign ram_en = walk_active_q || cfg_issue || frame_issue;
  assign ram_we = walk_active_q || cfg_write;
  always_comb begin
    if (walk_active_q) begin
      ram_addr = walk_addr_q;
    end else if (cfg_issue) begin
      ram_addr = csr_ing_cfg_req.index[TERM_W-1:0];
    end else begin
      ram_addr = terminal_q;
    end
  end
  assign ram_wdata = walk_active_q ? '0 : csr_ing_cfg_req.data[ROW_W-1:0];

  ask_ram_1p #(
      .WIDTH(ROW_W),
      .DEPTH(TERMS_PER_PORT)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // CONTROL STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_ack_s1       <= 1'b0;
      cfg_read_s1      <= 1'b0;
      frame_read_s1    <= 1'b0;
      read_pending_q   <= 1'b0;
      member_ing_ready <= 1'b0;
      terminal_q       <= '0;
    end else begin
      cfg_ack_s1    <= cfg_issue;
      cfg_read_s1   <= cfg_issue && !csr_ing_cfg_req.write;
      frame_read_s1 <= frame_issue && !ing_member_start;
      if (ing_member_start) begin
        read_pending_q   <= 1'b1;
        member_ing_ready <= 1'b0;
        terminal_q       <= ing_member_terminal;
      end else begin
        if (walk_fill || frame_issue) begin
          read_pending_q <= 1'b0;
        end
        if (walk_fill || frame_read_s1) begin
          member_ing_ready <= 1'b1;
        end
      end
    end
  end

  // ROW OF THE CURRENT FRAME
  // A table write to the frame's terminal is copied into the row, so the frame sees the write
  // even when its own read has already been made.
  always_ff @(posedge clk) begin
    if (row_load) begin
      if (walk_fill) begin
        member_ing_row <= '0;
      end else if (snoop_write) begin
        member_ing_row <= member_row_t'(ram_wdata);
      end else begin
        member_ing_row <= member_row_t'(ram_rdata);
      end
    end
  end

  // RESPONSE
  always_comb begin
    ing_csr_cfg_rsp = '0;
    ing_csr_cfg_rsp.init_done = !walk_active_q;
    ing_csr_cfg_rsp.ack = cfg_ack_s1;
    if (cfg_read_s1) begin
      ing_csr_cfg_rsp.rdata = CFG_DATA_W'(ram_rdata);
    end
  end

endmodule
