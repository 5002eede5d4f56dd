// Free list of one bank: a never-used counter, a RAM FIFO of returned cells and a prefetch queue.
module ask_buf_free #(
    parameter  int unsigned BANK_CELLS  = 4096,
    localparam int unsigned BANK_CELL_W = $clog2(BANK_CELLS),
    localparam int unsigned FREE_W      = BANK_CELL_W + 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   ret_free_push_valid,
    input  logic [BANK_CELL_W-1:0] ret_free_push_cell,
    input  logic                   alloc_free_pop,
    output logic                   free_alloc_head_valid,
    output logic [BANK_CELL_W-1:0] free_alloc_head_cell,
    output logic [     FREE_W-1:0] free_count,
    output logic [     FREE_W-1:0] free_ram_count,
    output logic [            2:0] free_prefetch_count
);

  localparam int unsigned PREFETCH_DEPTH = 4;

  // RETURN PATH
  // A returned cell skips the RAM when the RAM holds nothing and no fill is landing, so that a
  // nearly empty list hands the cell out in the next cycle.
  logic bypass;
  logic ram_write;
  logic fill_valid_s1;

  assign bypass = ret_free_push_valid && (free_ram_count == '0) && !fill_valid_s1 &&
      (free_prefetch_count < 3'(PREFETCH_DEPTH));
  assign ram_write = ret_free_push_valid && !bypass;

  // RETURNED CELL FIFO
  logic [BANK_CELL_W-1:0] ram_write_ptr;
  logic [BANK_CELL_W-1:0] ram_read_ptr;
  logic [BANK_CELL_W-1:0] ram_rdata;
  logic                   ram_read;

  ask_ram_2p #(
      .WIDTH (BANK_CELL_W),
      .DEPTH (BANK_CELLS),
      .PACKED(1)
  ) u_returned (
      .clk  (clk),
      .ren  (ram_read),
      .raddr(ram_read_ptr),
      .rdata(ram_rdata),
      .wen  (ram_write),
      .waddr(ram_write_ptr),
      .wdata(ret_free_push_cell)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_write_ptr <= '0;
    end else if (ram_write) begin
      ram_write_ptr <= ram_write_ptr + BANK_CELL_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_read_ptr <= '0;
    end else if (ram_read) begin
      ram_read_ptr <= ram_read_ptr + BANK_CELL_W'(1);
    end
  end

  // Both counts are formed from the register and the late write and read only
  // select, to keep the returned cell out of the carry chain.
  logic [FREE_W-1:0] ram_count_up;
  logic [FREE_W-1:0] ram_count_down;

  assign ram_count_up   = free_ram_count + FREE_W'(1);
  assign ram_count_down = free_ram_count - FREE_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_ram_count <= '0;
    end else if (ram_write && !ram_read) begin
      free_ram_count <= ram_count_up;
    end else if (ram_read && !ram_write) begin
      free_ram_count <= ram_count_down;
    end
  end

  // PREFETCH FILL
  // A fill is taken from the RAM or the never-used counter in stage 0 and lands in the queue in
  // stage 1, so both sources share the RAM's one-cycle latency.
  logic [     FREE_W-1:0] never_used;  // cells below this index have been handed out once
  logic                   fill_from_ram_s1;
  logic [BANK_CELL_W-1:0] fill_cell_s1;
  logic                   fill_room;
  logic                   room_alone;  // room for a fill when no cell bypasses
  logic                   room_beside;  // room for a fill beside a bypassing cell
  logic                   fill_new;

  // Counted in four bits, so the compare holds at the smallest bank sizes too. The late bypass
  // only selects between the two compares.
  assign room_alone = (4'(free_prefetch_count) + 4'(fill_valid_s1)) < 4'(PREFETCH_DEPTH);
  assign room_beside = (4'(free_prefetch_count) + 4'(fill_valid_s1)) < 4'(PREFETCH_DEPTH - 1);
  assign fill_room = bypass ? room_beside : room_alone;
  assign ram_read = fill_room && (free_ram_count != '0);
  assign fill_new = fill_room && (free_ram_count == '0) && (never_used != FREE_W'(BANK_CELLS));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      never_used <= '0;
    end else if (fill_new) begin
      never_used <= never_used + FREE_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid_s1 <= 1'b0;
      fill_from_ram_s1 <= 1'b0;
    end else begin
      fill_valid_s1 <= ram_read || fill_new;
      fill_from_ram_s1 <= ram_read;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_new) begin
      fill_cell_s1 <= never_used[BANK_CELL_W-1:0];
    end
  end

  // PREFETCH QUEUE
  logic prefetch_empty;
  logic prefetch_full;

  ask_buf_fifo #(
      .WIDTH(BANK_CELL_W),
      .DEPTH(PREFETCH_DEPTH)
  ) u_prefetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (fill_valid_s1 || bypass),
      .push_data(bypass ? ret_free_push_cell : (fill_from_ram_s1 ? ram_rdata : fill_cell_s1)),
      .pop      (alloc_free_pop),
      .head     (free_alloc_head_cell),
      .count    (free_prefetch_count),
      .empty    (prefetch_empty),
      .full     (prefetch_full)
  );

  assign free_alloc_head_valid = !prefetch_empty;

  // FREE COUNT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count <= FREE_W'(BANK_CELLS);
    end else if (ret_free_push_valid != alloc_free_pop) begin
      free_count <= ret_free_push_valid ? free_count + FREE_W'(1) : free_count - FREE_W'(1);
    end
  end

  logic unused_prefetch_full;
  assign unused_prefetch_full = prefetch_full;

endmodule
