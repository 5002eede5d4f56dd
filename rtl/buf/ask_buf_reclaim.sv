// Reclaim: a FIFO per source, a shared chain queue and one walker that returns each chain's cells.
module ask_buf_reclaim
  import ask_pkg::*;
#(
    parameter  int unsigned NUM_SOURCES = 5,
    parameter  int unsigned NUM_CELLS   = 8192,
    parameter  int unsigned CHAIN_DEPTH = 512,
    localparam int unsigned CELL_IDX_W  = $clog2(NUM_CELLS),
    localparam int unsigned QUEUE_DEPTH = 4,
    localparam int unsigned CHAIN_PTR_W = $clog2(CHAIN_DEPTH),
    localparam int unsigned CHAIN_CNT_W = $clog2(CHAIN_DEPTH + 1)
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
    output logic                           reclaim_chain_full,
    output logic         [  CHAIN_CNT_W:0] reclaim_chain_count
);

  localparam int unsigned PREFETCH_DEPTH = 3;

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
  logic   [NUM_SOURCES-1:0] source_grant;
  logic                     source_move;
  chain_t                   source_chain;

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

  assign source_move = (source_grant != '0) && !reclaim_chain_full;
  assign reclaim_queue_pop = source_move ? source_grant : '0;

  // CHAIN QUEUE
  // Chains wait here while the walker is busy with a long one. Entries go to the RAM unless it and
  // the read in flight are empty and the prefetch has room, in which case they skip straight there.
  logic   [CHAIN_PTR_W-1:0] chain_write_ptr;
  logic   [CHAIN_PTR_W-1:0] chain_read_ptr;
  logic   [CHAIN_CNT_W-1:0] chain_stored;  // entries in the RAM not yet read
  logic                     chain_bypass;
  logic                     chain_ram_write;
  logic                     chain_ram_read;
  logic                     chain_read_valid_s1;
  chain_t                   chain_ram_rdata_s1;
  logic                     chain_load;
  logic                     prefetch_push;
  chain_t                   prefetch_push_data;
  logic                     prefetch_pop;
  chain_t                   prefetch_head;
  logic   [            1:0] prefetch_count;
  logic                     prefetch_empty;
  logic                     prefetch_full;

  assign reclaim_chain_full = (chain_stored == CHAIN_CNT_W'(CHAIN_DEPTH));
  assign chain_bypass = (chain_stored == '0) && !chain_read_valid_s1 &&
      (prefetch_count != 2'(PREFETCH_DEPTH));
  assign chain_ram_write = source_move && !chain_bypass;
  assign chain_ram_read = (chain_stored != '0) &&
      ((prefetch_count + {1'b0, chain_read_valid_s1}) < 2'(PREFETCH_DEPTH));

  ask_ram_2p #(
      .WIDTH($bits(chain_t)),
      .DEPTH(CHAIN_DEPTH)
  ) u_chain_ram (
      .clk  (clk),
      .ren  (chain_ram_read),
      .raddr(chain_read_ptr),
      .rdata(chain_ram_rdata_s1),
      .wen  (chain_ram_write),
      .waddr(chain_write_ptr),
      .wdata(source_chain)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_write_ptr <= '0;
    end else if (chain_ram_write) begin
      chain_write_ptr <= (chain_write_ptr == CHAIN_PTR_W'(CHAIN_DEPTH - 1)) ? '0 :
          chain_write_ptr + CHAIN_PTR_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_read_ptr <= '0;
    end else if (chain_ram_read) begin
      chain_read_ptr <= (chain_read_ptr == CHAIN_PTR_W'(CHAIN_DEPTH - 1)) ? '0 :
          chain_read_ptr + CHAIN_PTR_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_stored <= '0;
    end else if (chain_ram_write != chain_ram_read) begin
      chain_stored <= chain_ram_write ? chain_stored + CHAIN_CNT_W'(1) :
          chain_stored - CHAIN_CNT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_read_valid_s1 <= 1'b0;
    end else begin
      chain_read_valid_s1 <= chain_ram_read;
    end
  end

  // PREFETCH
  // Three entries let the walker take a chain every cycle while a RAM read is in flight.
  assign prefetch_push = chain_read_valid_s1 || (source_move && chain_bypass);
  assign prefetch_push_data = chain_read_valid_s1 ? chain_ram_rdata_s1 : source_chain;

  ask_buf_fifo #(
      .WIDTH($bits(chain_t)),
      .DEPTH(PREFETCH_DEPTH)
  ) u_prefetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (prefetch_push),
      .push_data(prefetch_push_data),
      .pop      (prefetch_pop),
      .head     (prefetch_head),
      .count    (prefetch_count),
      .empty    (prefetch_empty),
      .full     (prefetch_full)
  );

  assign reclaim_chain_count = (CHAIN_CNT_W + 1)'(chain_stored) +
      (CHAIN_CNT_W + 1)'(chain_read_valid_s1) + (CHAIN_CNT_W + 1)'(prefetch_count);
  assign prefetch_pop = chain_load;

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
  assign chain_load = !prefetch_empty && (!walk_active || (walk_step && walk_last));

  assign reclaim_link_read_valid = walk_step && !walk_last;
  assign reclaim_link_read_cell = walk_cell;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active <= 1'b0;
    end else if (chain_load) begin
      walk_active <= (prefetch_head.cell_count != '0);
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
      walk_cell <= prefetch_head.first_cell;
    end else if (walk_link_wait) begin
      walk_cell <= link_reclaim_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_remaining <= '0;
    end else if (chain_load) begin
      walk_remaining <= prefetch_head.cell_count;
    end else if (walk_step) begin
      walk_remaining <= walk_remaining - CELL_COUNT_W'(1);
    end
  end

  logic unused_queue_state;
  assign unused_queue_state = ^{queue_count, prefetch_full};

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
