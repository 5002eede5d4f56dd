// Cell allocator: serves cell requests round robin from the two free lists and links chains.
module ask_buf_alloc
  import ask_pkg::*;
#(
    parameter  int unsigned NUM_PORTS   = 4,
    parameter  int unsigned NUM_CELLS   = 8192,
    localparam int unsigned CELL_IDX_W  = $clog2(NUM_CELLS),
    localparam int unsigned BANK_CELL_W = CELL_IDX_W - 1
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        running,
    input  logic      [ NUM_PORTS-1:0]                  ing_buf_cell_req_valid,
    input  cell_req_t [ NUM_PORTS-1:0]                  ing_buf_cell_req,
    output logic      [ NUM_PORTS-1:0]                  buf_ing_cell_rsp_valid,
    output cell_rsp_t [ NUM_PORTS-1:0]                  buf_ing_cell_rsp,
    input  logic      [           1:0]                  free_alloc_head_valid,
    input  logic      [           1:0][BANK_CELL_W-1:0] free_alloc_head_cell,
    input  logic      [           1:0]                  free_alloc_empty,
    output logic      [           1:0]                  alloc_free_pop,
    output logic                                        alloc_link_write_valid,
    output logic      [CELL_IDX_W-1:0]                  alloc_link_write_cell,
    output logic      [CELL_IDX_W-1:0]                  alloc_link_write_next
);

  // SERVICEABLE PORTS
  // A port can be served when its preferred bank has a prefetched cell, when that list is empty and
  // the other bank has one, or when both lists are empty. Ports waiting for a refill are skipped so
  // that they do not hold up the others.
  logic                 both_empty;
  logic [NUM_PORTS-1:0] port_bank;
  logic [NUM_PORTS-1:0] port_ready;

  assign both_empty = free_alloc_empty[0] && free_alloc_empty[1];

  // Odd ports start their frames in the other bank. Ports whose frames line up then split their row
  // writes over both banks instead of holding one bank for every port's rows at once.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_bank[p] = ing_buf_cell_req[p].bank ^ (ing_buf_cell_req[p].first && (p % 2 == 1));
      port_ready[p] = free_alloc_head_valid[port_bank[p]] ||
          (free_alloc_empty[port_bank[p]] && free_alloc_head_valid[!port_bank[p]]) || both_empty;
    end
  end

  // ARBITRATION
  // A port whose response goes out this cycle still shows its old request, so it is masked.
  logic      [NUM_PORTS-1:0] port_eligible;
  logic      [NUM_PORTS-1:0] port_grant;
  logic                      grant_fire;
  cell_req_t                 granted_req;
  logic                      granted_odd;
  logic                      granted_bank;

  assign port_eligible = running ? (ing_buf_cell_req_valid & ~buf_ing_cell_rsp_valid & port_ready) : '0;

  ask_buf_arb #(
      .NUM_REQ(NUM_PORTS)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (port_eligible),
      .advance(grant_fire),
      .grant  (port_grant)
  );

  always_comb begin
    granted_req = '0;
    granted_odd = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_grant[p]) begin
        granted_req = ing_buf_cell_req[p];
        granted_odd = (p % 2 == 1);
      end
    end
  end

  assign granted_bank = granted_req.bank ^ (granted_req.first && granted_odd);

  // BANK CHOICE
  logic answer_none;
  logic chosen_bank;

  assign answer_none = both_empty;
  assign chosen_bank = free_alloc_head_valid[granted_bank] ? granted_bank : !granted_bank;
  assign grant_fire  = (port_grant != '0);

  always_comb begin
    alloc_free_pop = '0;
    if (grant_fire && !answer_none) begin
      alloc_free_pop[chosen_bank] = 1'b1;
    end
  end

  // RESPONSE
  cell_rsp_t                  rsp_s1;
  logic      [CELL_IDX_W-1:0] chosen_cell;

  assign chosen_cell = {free_alloc_head_cell[chosen_bank], chosen_bank};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_ing_cell_rsp_valid <= '0;
    end else begin
      buf_ing_cell_rsp_valid <= grant_fire ? port_grant : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_fire) begin
      rsp_s1.none <= answer_none;
      rsp_s1.cell_index <= answer_none ? '0 : CELL_W'(chosen_cell);
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_rsp
    assign buf_ing_cell_rsp[p] = rsp_s1;
  end

  // CHAIN LINK
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_link_write_valid <= 1'b0;
    end else begin
      alloc_link_write_valid <= grant_fire && !answer_none && !granted_req.first;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_fire) begin
      alloc_link_write_cell <= granted_req.prev_cell[CELL_IDX_W-1:0];
      alloc_link_write_next <= chosen_cell;
    end
  end

  if (CELL_IDX_W < CELL_W) begin : g_short_cells
    logic unused_prev_high;
    assign unused_prev_high = ^granted_req.prev_cell[CELL_W-1:CELL_IDX_W];
  end

endmodule
