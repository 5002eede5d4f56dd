// Reclaim: a FIFO per source, a list of waiting chains and one walker that returns each chain's cells.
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
    output logic         [NUM_SOURCES-1:0] reclaim_queue_pop,
    output logic         [   CELL_IDX_W:0] reclaim_list_count
);

  typedef struct packed {
    logic [CELL_IDX_W-1:0]   first_cell;
    logic [CELL_COUNT_W-1:0] cell_count;
  } chain_t;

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
  // The list never fills, so one head moves every cycle. A chain with no cells is dropped here.
  logic   [NUM_SOURCES-1:0] source_grant;
  logic                     source_move;
  chain_t                   source_chain;
  logic                     append;

  ask_buf_arb #(
      .NUM_REQ(NUM_SOURCES)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (~reclaim_queue_empty),
      .advance(source_move),
      .grant  (source_grant)
  );

  always_comb begin
    source_chain = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (source_grant[s]) begin
        source_chain.first_cell = queue_head[s].first_cell[CELL_IDX_W-1:0];
        source_chain.cell_count = queue_head[s].cell_count;
      end
    end
  end

  assign source_move = (source_grant != '0);
  assign reclaim_queue_pop = source_grant;
  assign append = source_move && (source_chain.cell_count != '0);

  // CHAIN LIST
  // Waiting chains form a list through a RAM indexed by first cell: the row of a chain's first cell
  // holds the chain queued behind it. Every waiting chain owns its first cell, which no other chain
  // and no free list holds, so rows never collide and the list cannot hold more than NUM_CELLS.
  // The head sits in a register, and its successor is read when the walker takes it.
  logic   [  CELL_IDX_W:0] list_count;  // waiting chains, the head included
  logic                    head_valid;
  chain_t                  head_held;
  logic                    head_read_s1;  // the head arrives from the RAM this cycle
  chain_t                  list_ram_rdata;
  chain_t                  head;
  logic                    head_avail;
  logic   [CELL_IDX_W-1:0] tail_cell;
  logic                    chain_load;
  logic                    append_head;
  logic                    list_ram_write;
  logic                    list_ram_read;

  assign head_avail = head_valid || head_read_s1;
  assign head = head_valid ? head_held : list_ram_rdata;
  assign append_head = append && (list_count == (CELL_IDX_W + 1)'(chain_load));
  assign list_ram_write = append && !append_head;
  assign list_ram_read = chain_load && (list_count > (CELL_IDX_W + 1)'(1));

  ask_ram_2p #(
      .WIDTH ($bits(chain_t)),
      .DEPTH (NUM_CELLS),
      .PACKED(1)
  ) u_list_ram (
      .clk  (clk),
      .ren  (list_ram_read),
      .raddr(head.first_cell),
      .rdata(list_ram_rdata),
      .wen  (list_ram_write),
      .waddr(tail_cell),
      .wdata(source_chain)
  );

  // Both counts are formed from the register and the late append and load only select, to
  // keep the queue manager's descriptor read out of the carry chain.
  logic [CELL_IDX_W:0] list_count_up;
  logic [CELL_IDX_W:0] list_count_down;

  assign list_count_up   = list_count + 1'b1;
  assign list_count_down = list_count - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_count <= '0;
    end else if (append && !chain_load) begin
      list_count <= list_count_up;
    end else if (chain_load && !append) begin
      list_count <= list_count_down;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid   <= 1'b0;
      head_read_s1 <= 1'b0;
    end else begin
      head_valid   <= append_head || (head_avail && !chain_load);
      head_read_s1 <= list_ram_read;
    end
  end

  always_ff @(posedge clk) begin
    if (append_head) begin
      head_held <= source_chain;
    end else if (head_read_s1 && !chain_load) begin
      head_held <= list_ram_rdata;
    end
  end

  always_ff @(posedge clk) begin
    if (append) begin
      tail_cell <= source_chain.first_cell;
    end
  end

  assign reclaim_list_count = list_count;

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
  assign chain_load = head_avail && (!walk_active || (walk_step && walk_last));

  assign reclaim_link_read_valid = walk_step && !walk_last;
  assign reclaim_link_read_cell = walk_cell;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active <= 1'b0;
    end else if (chain_load) begin
      walk_active <= 1'b1;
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
      walk_cell <= head.first_cell;
    end else if (walk_link_wait) begin
      walk_cell <= link_reclaim_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_remaining <= '0;
    end else if (chain_load) begin
      walk_remaining <= head.cell_count;
    end else if (walk_step) begin
      walk_remaining <= walk_remaining - CELL_COUNT_W'(1);
    end
  end

  logic unused_queue_count;
  assign unused_queue_count = ^queue_count;

  if (CELL_IDX_W < CELL_W) begin : g_short_cells
    logic unused_first_high;
    always_comb begin
      unused_first_high = 1'b0;
      for (int s = 0; s < NUM_SOURCES; s++) begin
        unused_first_high ^= ^queue_head[s].first_cell[CELL_W-1:CELL_IDX_W];
      end
    end
  end

endmodule
