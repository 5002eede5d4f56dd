// Shared cell buffer: data banks, free lists, cell chains, reclaim and egress reader.
module ask_buf
  import ask_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned NUM_CELLS = 8192
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic         [NUM_PORTS-1:0] ing_buf_cell_req_valid,
    input  cell_req_t    [NUM_PORTS-1:0] ing_buf_cell_req,
    output logic         [NUM_PORTS-1:0] buf_ing_cell_rsp_valid,
    output cell_rsp_t    [NUM_PORTS-1:0] buf_ing_cell_rsp,
    input  logic         [NUM_PORTS-1:0] ing_buf_row_valid,
    output logic         [NUM_PORTS-1:0] buf_ing_row_ready,
    input  row_write_t   [NUM_PORTS-1:0] ing_buf_row,
    input  logic         [NUM_PORTS-1:0] ing_buf_reclaim_valid,
    input  reclaim_req_t [NUM_PORTS-1:0] ing_buf_reclaim,
    input  logic                         qm_buf_reclaim_valid,
    input  reclaim_req_t                 qm_buf_reclaim,
    input  logic                         sch_buf_read_valid,
    output logic                         buf_sch_read_ready,
    input  read_cmd_t                    sch_buf_read,
    output logic                         buf_sch_row_valid,
    input  logic                         sch_buf_row_ready,
    output read_row_t                    buf_sch_row,
    output logic         [     CELL_W:0] buf_csr_free_cells
);

  localparam int unsigned CELL_IDX_W = $clog2(NUM_CELLS);
  localparam int unsigned BANK_CELLS = NUM_CELLS / 2;
  localparam int unsigned BANK_CELL_W = CELL_IDX_W - 1;
  localparam int unsigned BANK_ROWS = BANK_CELLS * ROWS_PER_CELL;
  localparam int unsigned BANK_ADDR_W = BANK_CELL_W + ROW_IN_CELL_W;
  localparam int unsigned FREE_W = BANK_CELL_W + 1;
  localparam int unsigned NUM_SOURCES = NUM_PORTS + 1;

  // OUT OF RESET
  // Ready outputs stay low until the first cycle after reset so that nothing is accepted in reset.
  logic running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // FREE LISTS
  logic [1:0]                  free_alloc_head_valid;
  logic [1:0][BANK_CELL_W-1:0] free_alloc_head_cell;
  logic [1:0]                  free_alloc_empty;
  logic [1:0]                  alloc_free_pop;
  logic [1:0]                  ret_free_push_valid;
  logic [1:0][BANK_CELL_W-1:0] ret_free_push_cell;
  logic [1:0][     FREE_W-1:0] free_count;
  logic [1:0][     FREE_W-1:0] free_ram_count;
  logic [1:0][            2:0] free_prefetch_count;

  for (genvar b = 0; b < 2; b++) begin : g_free
    ask_buf_free #(
        .BANK_CELLS(BANK_CELLS)
    ) u_free (
        .clk                  (clk),
        .rst_n                (rst_n),
        .ret_free_push_valid  (ret_free_push_valid[b]),
        .ret_free_push_cell   (ret_free_push_cell[b]),
        .alloc_free_pop       (alloc_free_pop[b]),
        .free_alloc_head_valid(free_alloc_head_valid[b]),
        .free_alloc_head_cell (free_alloc_head_cell[b]),
        .free_count           (free_count[b]),
        .free_ram_count       (free_ram_count[b]),
        .free_prefetch_count  (free_prefetch_count[b])
    );

    assign free_alloc_empty[b] = (free_count[b] == '0);
  end

  assign buf_csr_free_cells = (CELL_W + 1)'(free_count[0]) + (CELL_W + 1)'(free_count[1]);

  // ALLOCATION
  logic                  alloc_link_write_valid;
  logic [CELL_IDX_W-1:0] alloc_link_write_cell;
  logic [CELL_IDX_W-1:0] alloc_link_write_next;

  ask_buf_alloc #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CELLS(NUM_CELLS)
  ) u_alloc (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .running               (running),
      .ing_buf_cell_req_valid(ing_buf_cell_req_valid),
      .ing_buf_cell_req      (ing_buf_cell_req),
      .buf_ing_cell_rsp_valid(buf_ing_cell_rsp_valid),
      .buf_ing_cell_rsp      (buf_ing_cell_rsp),
      .free_alloc_head_valid (free_alloc_head_valid),
      .free_alloc_head_cell  (free_alloc_head_cell),
      .free_alloc_empty      (free_alloc_empty),
      .alloc_free_pop        (alloc_free_pop),
      .alloc_link_write_valid(alloc_link_write_valid),
      .alloc_link_write_cell (alloc_link_write_cell),
      .alloc_link_write_next (alloc_link_write_next)
  );

  // LINK RAM
  // Writes come only from allocation. The walker owns the read port when it steps and the reader's
  // prefetch takes the cycles in between.
  logic                  reclaim_link_read_valid;
  logic [CELL_IDX_W-1:0] reclaim_link_read_cell;
  logic                  reader_link_read_valid;
  logic [CELL_IDX_W-1:0] reader_link_read_cell;
  logic [CELL_IDX_W-1:0] link_next;

  // Links are packed into register-file rows in a power of two per row, so that the row and the
  // lane are slices of the read address, which comes late from the walker and the reader.
  ask_ram_2p #(
      .WIDTH (CELL_IDX_W),
      .DEPTH (NUM_CELLS),
      .PACKED(1)
  ) u_link (
      .clk  (clk),
      .ren  (reclaim_link_read_valid || reader_link_read_valid),
      .raddr(reclaim_link_read_valid ? reclaim_link_read_cell : reader_link_read_cell),
      .rdata(link_next),
      .wen  (alloc_link_write_valid),
      .waddr(alloc_link_write_cell),
      .wdata(alloc_link_write_next)
  );

  // ROW WRITES
  // Each bank serves one port a cycle, round robin. A write beats the reader, except in the cycle
  // after it held the reader off, so that the uplink always gets at least every other bank cycle.
  logic       [1:0][NUM_PORTS-1:0] bank_write_req;
  logic       [1:0][NUM_PORTS-1:0] bank_write_grant;
  logic       [1:0]                write_reader_bank_busy;
  logic       [1:0]                reader_turn;
  logic       [1:0]                reader_turn_next;
  row_write_t [1:0]                bank_write_row;
  logic                            reader_bank_want;
  logic                            reader_bank_read_bank;

  always_comb begin
    bank_write_req = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (running && ing_buf_row_valid[p]) begin
        bank_write_req[ing_buf_row[p].cell_index[0]][p] = 1'b1;
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_write
    ask_buf_arb #(
        .NUM_REQ(NUM_PORTS)
    ) u_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (bank_write_req[b]),
        .advance(write_reader_bank_busy[b]),
        .grant  (bank_write_grant[b])
    );

    assign write_reader_bank_busy[b] = (bank_write_req[b] != '0) &&
        !(reader_turn[b] && reader_bank_want && (reader_bank_read_bank == 1'(b)));
    assign reader_turn_next[b] = reader_bank_want && (reader_bank_read_bank == 1'(b)) &&
        write_reader_bank_busy[b];

    always_comb begin
      bank_write_row[b] = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (bank_write_grant[b][p]) begin
          bank_write_row[b] = ing_buf_row[p];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reader_turn <= '0;
    end else begin
      reader_turn <= reader_turn_next;
    end
  end

  assign buf_ing_row_ready = (bank_write_grant[0] & {NUM_PORTS{write_reader_bank_busy[0]}}) |
      (bank_write_grant[1] & {NUM_PORTS{write_reader_bank_busy[1]}});

  // DATA BANKS
  logic                                 reader_bank_read_valid;
  logic [BANK_ADDR_W-1:0]               reader_bank_read_addr;
  logic [            1:0][ROW_BITS-1:0] bank_rdata;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic                   bank_read;
    logic [BANK_ADDR_W-1:0] bank_addr;

    assign bank_read = reader_bank_read_valid && (reader_bank_read_bank == 1'(b));
    assign bank_addr = write_reader_bank_busy[b] ?
        {bank_write_row[b].cell_index[CELL_IDX_W-1:1], bank_write_row[b].row} : reader_bank_read_addr;

    ask_ram_1p #(
        .WIDTH(ROW_BITS),
        .DEPTH(BANK_ROWS)
    ) u_data (
        .clk  (clk),
        .en   (write_reader_bank_busy[b] || bank_read),
        .we   (write_reader_bank_busy[b]),
        .addr (bank_addr),
        .wdata(bank_write_row[b].data),
        .rdata(bank_rdata[b])
    );
  end

  // RECLAIM
  logic         [NUM_SOURCES-1:0] src_reclaim_valid;
  reclaim_req_t [NUM_SOURCES-1:0] src_reclaim;
  logic                           reclaim_free_return_valid;
  logic         [ CELL_IDX_W-1:0] reclaim_free_return_cell;
  logic                           free_reclaim_return_ready;
  logic         [NUM_SOURCES-1:0] reclaim_queue_full;
  logic         [NUM_SOURCES-1:0] reclaim_queue_empty;
  logic         [NUM_SOURCES-1:0] reclaim_queue_pop;
  logic         [   CELL_IDX_W:0] reclaim_list_count;

  assign src_reclaim_valid = {qm_buf_reclaim_valid, ing_buf_reclaim_valid};
  assign src_reclaim = {qm_buf_reclaim, ing_buf_reclaim};

  ask_buf_reclaim #(
      .NUM_SOURCES(NUM_SOURCES),
      .NUM_CELLS  (NUM_CELLS)
  ) u_reclaim (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .src_reclaim_valid        (src_reclaim_valid),
      .src_reclaim              (src_reclaim),
      .reclaim_link_read_valid  (reclaim_link_read_valid),
      .reclaim_link_read_cell   (reclaim_link_read_cell),
      .link_reclaim_next        (link_next),
      .reclaim_free_return_valid(reclaim_free_return_valid),
      .reclaim_free_return_cell (reclaim_free_return_cell),
      .free_reclaim_return_ready(free_reclaim_return_ready),
      .reclaim_queue_full       (reclaim_queue_full),
      .reclaim_queue_empty      (reclaim_queue_empty),
      .reclaim_queue_pop        (reclaim_queue_pop),
      .reclaim_list_count       (reclaim_list_count)
  );

  // EGRESS READER
  logic                  reader_free_return_valid;
  logic [CELL_IDX_W-1:0] reader_free_return_cell;
  logic                  reader_out_push;
  logic                  reader_out_full;

  ask_buf_reader #(
      .NUM_CELLS(NUM_CELLS)
  ) u_reader (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .running                 (running),
      .sch_buf_read_valid      (sch_buf_read_valid),
      .buf_sch_read_ready      (buf_sch_read_ready),
      .sch_buf_read            (sch_buf_read),
      .buf_sch_row_valid       (buf_sch_row_valid),
      .sch_buf_row_ready       (sch_buf_row_ready),
      .buf_sch_row             (buf_sch_row),
      .write_reader_bank_busy  (write_reader_bank_busy),
      .reader_bank_want        (reader_bank_want),
      .reader_bank_read_valid  (reader_bank_read_valid),
      .reader_bank_read_bank   (reader_bank_read_bank),
      .reader_bank_read_addr   (reader_bank_read_addr),
      .bank_reader_rdata       (bank_rdata),
      .reclaim_link_busy       (reclaim_link_read_valid),
      .reader_link_read_valid  (reader_link_read_valid),
      .reader_link_read_cell   (reader_link_read_cell),
      .link_reader_next        (link_next),
      .reader_free_return_valid(reader_free_return_valid),
      .reader_free_return_cell (reader_free_return_cell),
      .reader_out_push         (reader_out_push),
      .reader_out_full         (reader_out_full)
  );

  // RETURNS TO THE FREE LISTS
  // Each free list takes one cell a cycle. The reader never waits, so the walker holds its step when
  // both return to the same bank.
  assign free_reclaim_return_ready = !(reader_free_return_valid &&
      (reader_free_return_cell[0] == reclaim_free_return_cell[0]));

  always_comb begin
    ret_free_push_valid = '0;
    ret_free_push_cell  = '0;
    if (reclaim_free_return_valid && free_reclaim_return_ready) begin
      ret_free_push_valid[reclaim_free_return_cell[0]] = 1'b1;
      ret_free_push_cell[reclaim_free_return_cell[0]]  = reclaim_free_return_cell[CELL_IDX_W-1:1];
    end
    if (reader_free_return_valid) begin
      ret_free_push_valid[reader_free_return_cell[0]] = 1'b1;
      ret_free_push_cell[reader_free_return_cell[0]]  = reader_free_return_cell[CELL_IDX_W-1:1];
    end
  end

  // UNUSED HIGH CELL BITS
  if (CELL_IDX_W < CELL_W) begin : g_short_cells
    logic unused_write_high;
    assign unused_write_high = ^{bank_write_row[0].cell_index[CELL_W-1:CELL_IDX_W],
                                 bank_write_row[1].cell_index[CELL_W-1:CELL_IDX_W]};
  end

endmodule
