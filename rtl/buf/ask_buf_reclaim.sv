// Reclaim: a FIFO per source and one walker that follows each chain and returns its cells.
module ask_buf_reclaim
  import ask_pkg::*;
#(
    parameter  int unsigned NUM_SOURCES = 5,
    parameter  int unsigned NUM_CELLS   = 8192,
    localparam int unsigned CELL_IDX_W  = $clog2(NUM_CELLS),
    localparam int unsigned QUEUE_DEPTH = 4
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic         [NUM_SOURCES-1:0] src_reclaim_valid,
    input  reclaim_req_t [NUM_SOURCES-1:0] src_reclaim,
    output logic                           reclaim_link_read_valid,
    output logic         [ CELL_IDX_W-1:0] reclaim_link_read_cell,
    input  logic         [ CELL_IDX_W-1:0] link_reclaim_next,
    output logic                           reclaim_free_return_valid,
    output logic         [ CELL_IDX_W-1:0] reclaim_free_return_cell,
    input  logic                           free_reclaim_return_ready,
    output logic         [NUM_SOURCES-1:0] reclaim_queue_full,
    output logic         [NUM_SOURCES-1:0] reclaim_queue_empty,
    output logic         [NUM_SOURCES-1:0] reclaim_queue_pop
);

  // SOURCE QUEUES
  reclaim_req_t [NUM_SOURCES-1:0] queue_head;
  logic [NUM_SOURCES-1:0][2:0] queue_count;

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_source
    ask_buf_fifo #(
        .WIDTH($bits(reclaim_req_t)),
        .DEPTH(QUEUE_DEPTH)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (src_reclaim_valid[s]),
        .push_data(src_reclaim[s]),
        .pop      (reclaim_queue_pop[s]),
        .head     (queue_head[s]),
        .count    (queue_count[s]),
        .empty    (reclaim_queue_empty[s]),
        .full     (reclaim_queue_full[s])
    );
  end

  // SOURCE CHOICE
  logic         [NUM_SOURCES-1:0] source_grant;
  logic                           chain_load;
  reclaim_req_t                   chain_next;

  ask_buf_arb #(
      .NUM_REQ(NUM_SOURCES)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (~reclaim_queue_empty),
      .advance(chain_load),
      .grant  (source_grant)
  );

  always_comb begin
    chain_next = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (source_grant[s]) begin
        chain_next = queue_head[s];
      end
    end
  end

  assign reclaim_queue_pop = chain_load ? source_grant : '0;

  // WALKER
  // A step returns the current cell and reads its link, and the link arrives one cycle later, so a
  // chain moves at one cell per two cycles. The next chain loads in the cycle of the last step.
  logic                    walk_active;
  logic                    walk_link_wait;
  logic [  CELL_IDX_W-1:0] walk_cell;
  logic [CELL_COUNT_W-1:0] walk_remaining;  // cells left, the current one included
  logic                    walk_step;
  logic                    walk_last;

  assign reclaim_free_return_valid = walk_active && !walk_link_wait;
  assign reclaim_free_return_cell = walk_cell;
  assign walk_step = reclaim_free_return_valid && free_reclaim_return_ready;
  assign walk_last = (walk_remaining == CELL_COUNT_W'(1));
  assign chain_load = (source_grant != '0) && (!walk_active || (walk_step && walk_last));

  assign reclaim_link_read_valid = walk_step && !walk_last;
  assign reclaim_link_read_cell = walk_cell;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active <= 1'b0;
    end else if (chain_load) begin
      walk_active <= (chain_next.cell_count != '0);
    end else if (walk_step && walk_last) begin
      walk_active <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_link_wait <= 1'b0;
    end else begin
      walk_link_wait <= reclaim_link_read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (chain_load) begin
      walk_cell <= chain_next.first_cell[CELL_IDX_W-1:0];
    end else if (walk_link_wait) begin
      walk_cell <= link_reclaim_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_remaining <= '0;
    end else if (chain_load) begin
      walk_remaining <= chain_next.cell_count;
    end else if (walk_step) begin
      walk_remaining <= walk_remaining - CELL_COUNT_W'(1);
    end
  end

  logic unused_queue_count;
  assign unused_queue_count = ^queue_count;

  if (CELL_IDX_W < CELL_W) begin : g_short_cells
    logic unused_first_high;
    assign unused_first_high = ^chain_next.first_cell[CELL_W-1:CELL_IDX_W];
  end

endmodule
