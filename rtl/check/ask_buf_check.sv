// Assertions on the handshakes, queues and cell ownership of ask_buf.
module ask_buf_check
  import ask_pkg::*;
#(
    parameter  int unsigned NUM_PORTS   = 4,
    parameter  int unsigned NUM_CELLS   = 8192,
    localparam int unsigned CELL_IDX_W  = $clog2(NUM_CELLS),
    localparam int unsigned BANK_CELL_W = CELL_IDX_W - 1,
    localparam int unsigned FREE_W      = BANK_CELL_W + 1,
    localparam int unsigned NUM_SOURCES = NUM_PORTS + 1
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic         [  NUM_PORTS-1:0]                  ing_buf_cell_req_valid,
    input cell_req_t    [  NUM_PORTS-1:0]                  ing_buf_cell_req,
    input logic         [  NUM_PORTS-1:0]                  buf_ing_cell_rsp_valid,
    input cell_rsp_t    [  NUM_PORTS-1:0]                  buf_ing_cell_rsp,
    input logic         [  NUM_PORTS-1:0]                  ing_buf_row_valid,
    input logic         [  NUM_PORTS-1:0]                  buf_ing_row_ready,
    input row_write_t   [  NUM_PORTS-1:0]                  ing_buf_row,
    input logic                                            sch_buf_read_valid,
    input logic                                            buf_sch_read_ready,
    input read_cmd_t                                       sch_buf_read,
    input logic                                            buf_sch_row_valid,
    input logic                                            sch_buf_row_ready,
    input read_row_t                                       buf_sch_row,
    input logic         [       CELL_W:0]                  buf_csr_free_cells,
    input logic         [            1:0]                  alloc_free_pop,
    input logic         [            1:0]                  free_alloc_head_valid,
    input logic         [            1:0][     FREE_W-1:0] free_count,
    input logic         [            1:0][     FREE_W-1:0] free_ram_count,
    input logic         [            1:0][            2:0] free_prefetch_count,
    input logic         [            1:0]                  ret_free_push_valid,
    input logic         [            1:0][BANK_CELL_W-1:0] ret_free_push_cell,
    input logic         [NUM_SOURCES-1:0]                  src_reclaim_valid,
    input reclaim_req_t [NUM_SOURCES-1:0]                  src_reclaim,
    input logic         [NUM_SOURCES-1:0]                  reclaim_queue_full,
    input logic         [NUM_SOURCES-1:0]                  reclaim_queue_empty,
    input logic         [NUM_SOURCES-1:0]                  reclaim_queue_pop,
    input logic         [   CELL_IDX_W:0]                  reclaim_list_count,
    input logic                                            list_append,
    input logic         [ CELL_IDX_W-1:0]                  list_append_cell,
    input logic                                            list_head_avail,
    input logic                                            list_chain_load,
    input logic         [ CELL_IDX_W-1:0]                  list_head_cell,
    input logic                                            list_ram_read,
    input logic                                            list_ram_write,
    input logic                                            reclaim_link_read_valid,
    input logic                                            reader_link_read_valid,
    input logic         [            1:0]                  write_reader_bank_busy,
    input logic         [            1:0][  NUM_PORTS-1:0] bank_write_grant,
    input logic                                            reader_bank_want,
    input logic                                            reader_bank_read_valid,
    input logic                                            reader_bank_read_bank,
    input logic         [ CELL_IDX_W-1:0]                  reader_bank_read_cell,
    input logic                                            reader_out_push,
    input logic                                            reader_out_full
);

  localparam int unsigned BANK_CELLS = NUM_CELLS / 2;
  localparam int unsigned MAX_WAIT = 6;
  // three other ports and the reader's turn after each of them and before the first
  localparam int unsigned MAX_ROW_WAIT = 7;

  // NOTHING ACCEPTED OR OFFERED IN RESET
  assert property (@(posedge clk) !rst_n |-> buf_ing_cell_rsp_valid == '0);
  assert property (@(posedge clk) !rst_n |-> buf_ing_row_ready == '0);
  assert property (@(posedge clk) !rst_n |-> !buf_sch_read_ready && !buf_sch_row_valid);

  // CELL OWNERSHIP
  // Every cell starts free, leaves the free lists only through a response and comes back only
  // through a free list push. The assertions read single bits looked up here, because a
  // whole table named in an assertion is sampled on every clock.
  logic free_bit[NUM_CELLS];
  logic [CELL_W:0] model_free_cells;
  logic rsp_any;
  logic rsp_none;
  logic [CELL_IDX_W-1:0] rsp_cell;
  logic rsp_cell_was_free;
  logic [1:0] push_cell_was_free;
  logic [1:0][CELL_IDX_W-1:0] push_cell;
  logic [NUM_PORTS-1:0] row_cell_was_free;
  logic [NUM_SOURCES-1:0] reclaim_cell_was_free;
  logic append_cell_was_free;
  logic read_cell_was_free;

  always_comb begin
    rsp_any  = 1'b0;
    rsp_none = 1'b0;
    rsp_cell = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (buf_ing_cell_rsp_valid[p]) begin
        rsp_any  = 1'b1;
        rsp_none = buf_ing_cell_rsp[p].none;
        rsp_cell = buf_ing_cell_rsp[p].cell_index[CELL_IDX_W-1:0];
      end
    end
    rsp_cell_was_free = free_bit[rsp_cell];
    for (int b = 0; b < 2; b++) begin
      push_cell[b] = {ret_free_push_cell[b], 1'(b)};
      push_cell_was_free[b] = free_bit[push_cell[b]];
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      row_cell_was_free[p] = free_bit[ing_buf_row[p].cell_index[CELL_IDX_W-1:0]];
    end
    for (int s = 0; s < NUM_SOURCES; s++) begin
      reclaim_cell_was_free[s] = free_bit[src_reclaim[s].first_cell[CELL_IDX_W-1:0]];
    end
    append_cell_was_free = free_bit[list_append_cell];
    read_cell_was_free   = free_bit[reader_bank_read_cell];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CELLS; c++) begin
        free_bit[c] <= 1'b1;
      end
    end else begin
      if (rsp_any && !rsp_none) begin
        free_bit[rsp_cell] <= 1'b0;
      end
      for (int b = 0; b < 2; b++) begin
        if (ret_free_push_valid[b]) begin
          free_bit[push_cell[b]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_free_cells <= (CELL_W + 1)'(NUM_CELLS);
    end else begin
      model_free_cells <= model_free_cells + (CELL_W + 1)'(ret_free_push_valid[0])
          + (CELL_W + 1)'(ret_free_push_valid[1]) - (CELL_W + 1)'(alloc_free_pop[0])
          - (CELL_W + 1)'(alloc_free_pop[1]);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) rsp_any && !rsp_none |-> rsp_cell_was_free);
  assert property (@(posedge clk) disable iff (!rst_n)
      ret_free_push_valid[0] |-> !push_cell_was_free[0]);
  assert property (@(posedge clk) disable iff (!rst_n)
      ret_free_push_valid[1] |-> !push_cell_was_free[1]);
  assert property (@(posedge clk) disable iff (!rst_n) buf_csr_free_cells == model_free_cells);
  assert property (@(posedge clk) disable iff (!rst_n)
      buf_csr_free_cells <= (CELL_W + 1)'(NUM_CELLS));

  // FREE LISTS
  for (genvar b = 0; b < 2; b++) begin : g_free
    assert property (@(posedge clk) disable iff (!rst_n)
        alloc_free_pop[b] |-> free_alloc_head_valid[b]);
    assert property (@(posedge clk) disable iff (!rst_n) free_count[b] <= FREE_W'(BANK_CELLS));
    assert property (@(posedge clk) disable iff (!rst_n) free_ram_count[b] <= FREE_W'(BANK_CELLS));
    assert property (@(posedge clk) disable iff (!rst_n) free_prefetch_count[b] <= 3'd4);
    assert property (@(posedge clk) disable iff (!rst_n)
        FREE_W'(free_prefetch_count[b]) <= free_count[b]);
  end

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(alloc_free_pop));

  // CELL ALLOCATION
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic [3:0] alloc_wait;
    logic       preferred_bank;
    logic       preferred_empty;
    logic [3:0] row_wait;

    // odd ports start frames in the other bank
    assign preferred_bank  = ing_buf_cell_req[p].bank ^ (ing_buf_cell_req[p].first && (p % 2 == 1));
    assign preferred_empty = (free_count[preferred_bank] == '0);

    // Registered here rather than taken with $past, which one simulator sampled stale on this net
    logic preferred_empty_q;
    always_ff @(posedge clk) begin
      preferred_empty_q <= preferred_empty;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        alloc_wait <= '0;
      end else if (ing_buf_cell_req_valid[p] && !buf_ing_cell_rsp_valid[p]) begin
        alloc_wait <= (alloc_wait == 4'hf) ? alloc_wait : alloc_wait + 4'd1;
      end else begin
        alloc_wait <= '0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        row_wait <= '0;
      end else if (ing_buf_row_valid[p] && !buf_ing_row_ready[p]) begin
        row_wait <= (row_wait == 4'hf) ? row_wait : row_wait + 4'd1;
      end else begin
        row_wait <= '0;
      end
    end

    // request held until answered, answered once and within six cycles
    assert property (@(posedge clk) disable iff (!rst_n)
        ing_buf_cell_req_valid[p] && !buf_ing_cell_rsp_valid[p] |=>
        ing_buf_cell_req_valid[p] && $stable(
        ing_buf_cell_req[p]
    ));
    assert property (@(posedge clk) disable iff (!rst_n)
        buf_ing_cell_rsp_valid[p] |-> ing_buf_cell_req_valid[p]);
    assert property (@(posedge clk) disable iff (!rst_n)
        buf_ing_cell_rsp_valid[p] |=> !buf_ing_cell_rsp_valid[p]);
    assert property (@(posedge clk) disable iff (!rst_n) alloc_wait <= 4'(MAX_WAIT));

    // none only with both lists empty, and the other bank only with the preferred one empty
    assert property (@(posedge clk) disable iff (!rst_n)
        buf_ing_cell_rsp_valid[p] && buf_ing_cell_rsp[p].none |->
        $past(
        free_count[0] == '0 && free_count[1] == '0
    ));
    assert property (@(posedge clk) disable iff (!rst_n)
        buf_ing_cell_rsp_valid[p] && !buf_ing_cell_rsp[p].none &&
        (buf_ing_cell_rsp[p].cell_index[0] != preferred_bank) |->
        preferred_empty_q);
    assert property (@(posedge clk) disable iff (!rst_n)
        buf_ing_cell_rsp_valid[p] |-> CELL_W'(CELL_IDX_W'(buf_ing_cell_rsp[p].cell_index)) == buf_ing_cell_rsp[p].cell_index);

    // row writes held until taken, taken within seven cycles, only into owned cells
    assert property (@(posedge clk) disable iff (!rst_n)
        ing_buf_row_valid[p] && !buf_ing_row_ready[p] |=>
        ing_buf_row_valid[p] && $stable(
        ing_buf_row[p]
    ));
    assert property (@(posedge clk) disable iff (!rst_n)
        buf_ing_row_ready[p] |-> ing_buf_row_valid[p]);
    assert property (@(posedge clk) disable iff (!rst_n) row_wait <= 4'(MAX_ROW_WAIT));
    assert property (@(posedge clk) disable iff (!rst_n)
        ing_buf_row_valid[p] |-> CELL_W'(CELL_IDX_W'(ing_buf_row[p].cell_index)) == ing_buf_row[p].cell_index);
    assert property (@(posedge clk) disable iff (!rst_n)
        ing_buf_row_valid[p] && buf_ing_row_ready[p] |->
        !row_cell_was_free[p]);
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_write_grant[b]));
    assert property (@(posedge clk) disable iff (!rst_n)
        write_reader_bank_busy[b] |-> bank_write_grant[b] != '0);
  end

  // RECLAIM QUEUES
  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_source
    logic [3:1] valid_history;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_history <= '0;
      end else begin
        valid_history <= {valid_history[2:1], src_reclaim_valid[s]};
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        src_reclaim_valid[s] && reclaim_queue_full[s] |-> reclaim_queue_pop[s]);
    assert property (@(posedge clk) disable iff (!rst_n)
        reclaim_queue_pop[s] |-> !reclaim_queue_empty[s]);
    // Three idle cycles follow a request. Each request is checked against the three before
    // it, which fails on the same cycle as a sequence and costs the simulator far less.
    assert property (@(posedge clk) disable iff (!rst_n)
        src_reclaim_valid[s] |-> !valid_history[1] && !valid_history[2] && !valid_history[3]);
    assert property (@(posedge clk) disable iff (!rst_n)
        src_reclaim_valid[s] && src_reclaim[s].cell_count != '0 |->
        CELL_W'(CELL_IDX_W'(src_reclaim[s].first_cell)) == src_reclaim[s].first_cell &&
        !reclaim_cell_was_free[s]);
  end

  // CHAIN LIST
  // A chain waits under its first cell, so a first cell must never be waiting twice.
  logic waiting_bit[NUM_CELLS];
  logic append_cell_waiting;
  logic head_cell_waiting;

  assign append_cell_waiting = waiting_bit[list_append_cell];
  assign head_cell_waiting   = waiting_bit[list_head_cell];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CELLS; c++) begin
        waiting_bit[c] <= 1'b0;
      end
    end else begin
      if (list_chain_load) begin
        waiting_bit[list_head_cell] <= 1'b0;
      end
      if (list_append) begin
        waiting_bit[list_append_cell] <= 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) list_append |-> !append_cell_waiting);
  assert property (@(posedge clk) disable iff (!rst_n) list_append |-> !append_cell_was_free);
  assert property (@(posedge clk) disable iff (!rst_n) list_chain_load |-> head_cell_waiting);
  assert property (@(posedge clk) disable iff (!rst_n)
      reclaim_list_count <= (CELL_IDX_W + 1)'(NUM_CELLS));
  assert property (@(posedge clk) disable iff (!rst_n)
      list_head_avail == (reclaim_list_count != '0));
  assert property (@(posedge clk) disable iff (!rst_n) list_chain_load |-> list_head_avail);
  assert property (@(posedge clk) disable iff (!rst_n)
      list_ram_read |-> reclaim_list_count > (CELL_IDX_W + 1)'(1));
  assert property (@(posedge clk) disable iff (!rst_n) list_ram_write |-> reclaim_list_count != '0);
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(reclaim_queue_pop));

  // LINK AND BANK PORTS
  assert property (@(posedge clk) disable iff (!rst_n)
      !(reclaim_link_read_valid && reader_link_read_valid));
  assert property (@(posedge clk) disable iff (!rst_n)
      reader_bank_read_valid |-> !write_reader_bank_busy[reader_bank_read_bank]);
  assert property (@(posedge clk) disable iff (!rst_n) reader_bank_read_valid |-> reader_bank_want);
  // a write holds the reader off its bank for one cycle at most
  assert property (@(posedge clk) disable iff (!rst_n)
      reader_bank_want && !reader_bank_read_valid |=> !reader_bank_want || reader_bank_read_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
      reader_bank_read_valid |-> !read_cell_was_free);

  // EGRESS COMMANDS AND ROWS
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_buf_read_valid && !buf_sch_read_ready |=>
      sch_buf_read_valid && $stable(
      sch_buf_read
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_buf_read_valid |-> sch_buf_read.length != '0 &&
      CELL_W'(CELL_IDX_W'(sch_buf_read.first_cell)) == sch_buf_read.first_cell);
  assert property (@(posedge clk) disable iff (!rst_n)
      buf_sch_row_valid && !sch_buf_row_ready |=> buf_sch_row_valid && $stable(
      buf_sch_row
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      reader_out_push && reader_out_full |-> buf_sch_row_valid && sch_buf_row_ready);

  // COVER POINTS
  cover_reclaim_from_ingress :
  cover property (@(posedge clk) disable iff (!rst_n) src_reclaim_valid[NUM_PORTS-1:0] != '0);

  cover_reclaim_from_queues :
  cover property (@(posedge clk) disable iff (!rst_n) src_reclaim_valid[NUM_PORTS]);

  cover_chain_backlog :
  cover property (@(posedge clk) disable iff (!rst_n) reclaim_list_count > (CELL_IDX_W + 1)'(4));

  cover_both_lists_empty :
  cover property (@(posedge clk) disable iff (!rst_n) free_count[0] == '0 && free_count[1] == '0);

endmodule

bind ask_buf ask_buf_check #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_CELLS(NUM_CELLS)
) u_ask_buf_check (
    .clk(clk),
    .rst_n(rst_n),
    .ing_buf_cell_req_valid(ing_buf_cell_req_valid),
    .ing_buf_cell_req(ing_buf_cell_req),
    .buf_ing_cell_rsp_valid(buf_ing_cell_rsp_valid),
    .buf_ing_cell_rsp(buf_ing_cell_rsp),
    .ing_buf_row_valid(ing_buf_row_valid),
    .buf_ing_row_ready(buf_ing_row_ready),
    .ing_buf_row(ing_buf_row),
    .sch_buf_read_valid(sch_buf_read_valid),
    .buf_sch_read_ready(buf_sch_read_ready),
    .sch_buf_read(sch_buf_read),
    .buf_sch_row_valid(buf_sch_row_valid),
    .sch_buf_row_ready(sch_buf_row_ready),
    .buf_sch_row(buf_sch_row),
    .buf_csr_free_cells(buf_csr_free_cells),
    .alloc_free_pop(alloc_free_pop),
    .free_alloc_head_valid(free_alloc_head_valid),
    .free_count(free_count),
    .free_ram_count(free_ram_count),
    .free_prefetch_count(free_prefetch_count),
    .ret_free_push_valid(ret_free_push_valid),
    .ret_free_push_cell(ret_free_push_cell),
    .src_reclaim_valid(src_reclaim_valid),
    .src_reclaim(src_reclaim),
    .reclaim_queue_full(reclaim_queue_full),
    .reclaim_queue_empty(reclaim_queue_empty),
    .reclaim_queue_pop(reclaim_queue_pop),
    .reclaim_list_count(reclaim_list_count),
    .list_append(u_reclaim.append),
    .list_append_cell(u_reclaim.source_chain.first_cell),
    .list_head_avail(u_reclaim.head_avail),
    .list_chain_load(u_reclaim.chain_load),
    .list_head_cell(u_reclaim.head.first_cell),
    .list_ram_read(u_reclaim.list_ram_read),
    .list_ram_write(u_reclaim.list_ram_write),
    .reclaim_link_read_valid(reclaim_link_read_valid),
    .reader_link_read_valid(reader_link_read_valid),
    .write_reader_bank_busy(write_reader_bank_busy),
    .bank_write_grant(bank_write_grant),
    .reader_bank_want(reader_bank_want),
    .reader_bank_read_valid(reader_bank_read_valid),
    .reader_bank_read_bank(reader_bank_read_bank),
    .reader_bank_read_cell({
      reader_bank_read_addr[BANK_ADDR_W-1:ROW_IN_CELL_W], reader_bank_read_bank
    }),
    .reader_out_push(reader_out_push),
    .reader_out_full(reader_out_full)
);

