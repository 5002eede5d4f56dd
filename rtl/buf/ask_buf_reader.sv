// Egress reader: walks each frame's chain, reads its rows in spare bank cycles and frees its cells.
module ask_buf_reader
  import ask_pkg::*;
#(
    parameter  int unsigned NUM_CELLS   = 8192,
    localparam int unsigned CELL_IDX_W  = $clog2(NUM_CELLS),
    localparam int unsigned BANK_ADDR_W = CELL_IDX_W + 1,
    localparam int unsigned FRAME_ROW_W = LEN_W - 4,
    localparam int unsigned OUT_DEPTH   = 3,
    localparam int unsigned OUT_CNT_W   = $clog2(OUT_DEPTH + 1)
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      running,
    input  logic                                      sch_buf_read_valid,
    output logic                                      buf_sch_read_ready,
    input  read_cmd_t                                 sch_buf_read,
    output logic                                      buf_sch_row_valid,
    input  logic                                      sch_buf_row_ready,
    output read_row_t                                 buf_sch_row,
    input  logic      [            1:0]               write_reader_bank_busy,
    output logic                                      reader_bank_want,
    output logic                                      reader_bank_read_valid,
    output logic                                      reader_bank_read_bank,
    output logic      [BANK_ADDR_W-1:0]               reader_bank_read_addr,
    input  logic      [            1:0][ROW_BITS-1:0] bank_reader_rdata,
    input  logic                                      reclaim_link_busy,
    output logic                                      reader_link_read_valid,
    output logic      [ CELL_IDX_W-1:0]               reader_link_read_cell,
    input  logic      [ CELL_IDX_W-1:0]               link_reader_next,
    output logic                                      reader_free_return_valid,
    output logic      [ CELL_IDX_W-1:0]               reader_free_return_cell,
    output logic                                      reader_out_push,
    output logic                                      reader_out_full
);

  typedef struct packed {
    logic [CELL_IDX_W-1:0]  first_cell;
    logic [FRAME_ROW_W-1:0] rows;
  } frame_cmd_t;

  // COMMAND QUEUE
  // A command that finds the reader idle and the queue empty skips the queue, so its first row is
  // addressed in the cycle it is accepted.
  frame_cmd_t       cmd_in;
  frame_cmd_t       cmd_head;
  frame_cmd_t       cmd_next;
  logic             cmd_accept;
  logic             cmd_avail;
  logic             cmd_bypass;
  logic             cmd_push;
  logic             cmd_pop;
  logic             cmd_empty;
  logic             cmd_full;
  logic       [1:0] cmd_count;
  logic             frame_load;

  assign cmd_in.first_cell = sch_buf_read.first_cell[CELL_IDX_W-1:0];
  assign cmd_in.rows = FRAME_ROW_W'(((LEN_W + 1)'(sch_buf_read.length) + (LEN_W + 1)'(ROW_BYTES - 1)) >> 5);
  assign buf_sch_read_ready = running && !cmd_full;
  assign cmd_accept = sch_buf_read_valid && buf_sch_read_ready;
  assign cmd_avail = !cmd_empty || cmd_accept;
  assign cmd_next = cmd_empty ? cmd_in : cmd_head;
  assign cmd_bypass = frame_load && cmd_empty;
  assign cmd_push = cmd_accept && !cmd_bypass;
  assign cmd_pop = frame_load && !cmd_empty;

  ask_buf_fifo #(
      .WIDTH($bits(frame_cmd_t)),
      .DEPTH(2)
  ) u_cmd (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (cmd_push),
      .push_data(cmd_in),
      .pop      (cmd_pop),
      .head     (cmd_head),
      .count    (cmd_count),
      .empty    (cmd_empty),
      .full     (cmd_full)
  );

  // ROW ADDRESS STATE
  // The registered state holds the frame being read. A frame loaded in this cycle is read from the
  // command directly.
  logic                     frame_active;
  logic [   CELL_IDX_W-1:0] cur_cell;
  logic [ROW_IN_CELL_W-1:0] cur_row;
  logic [  FRAME_ROW_W-1:0] rows_left;  // rows of the frame not yet read, the current one included
  logic [   CELL_IDX_W-1:0] next_cell;
  logic                     next_valid;
  logic                     link_wait;

  logic                     view_active;
  logic [   CELL_IDX_W-1:0] view_cell;
  logic [ROW_IN_CELL_W-1:0] view_row;
  logic [  FRAME_ROW_W-1:0] view_rows_left;

  logic [    OUT_CNT_W-1:0] reader_out_count;
  logic                     out_room;
  logic                     in_flight_s1;
  logic                     in_flight_bank_s1;
  logic                     in_flight_last_s1;

  logic                     row_last_of_frame;
  logic                     row_last_of_cell;
  logic                     continues_past_cell;
  logic                     row_want;
  logic                     row_issue;

  assign frame_load = !frame_active && cmd_avail;
  assign view_active = frame_active || frame_load;
  assign view_cell = frame_active ? cur_cell : cmd_next.first_cell;
  assign view_row = frame_active ? cur_row : '0;
  assign view_rows_left = frame_active ? rows_left : cmd_next.rows;

  assign row_last_of_frame = (view_rows_left == FRAME_ROW_W'(1));
  assign row_last_of_cell = row_last_of_frame || (view_row == ROW_IN_CELL_W'(ROWS_PER_CELL - 1));
  assign continues_past_cell = view_rows_left > FRAME_ROW_W'(ROWS_PER_CELL - 32'(view_row));
  assign out_room = (OUT_CNT_W'(reader_out_count) + OUT_CNT_W'(in_flight_s1)) < OUT_CNT_W'(OUT_DEPTH);

  // A cell's last row waits for the next link so that the address can move on in the same step.
  // The want never depends on the bank, so the buffer can grant the bank from it.
  assign row_want = view_active && out_room && (!row_last_of_cell || row_last_of_frame || next_valid);
  assign row_issue = row_want && !write_reader_bank_busy[view_cell[0]];

  assign reader_bank_want = row_want;
  assign reader_bank_read_valid = row_issue;
  assign reader_bank_read_bank = view_cell[0];
  assign reader_bank_read_addr = {view_cell[CELL_IDX_W-1:1], view_row};

  // FREE LIST RETURN
  // A cell goes back to its free list in the cycle after its last needed row is read. The return
  // comes from a register so that the read command's path ends here and not in the free lists.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reader_free_return_valid <= 1'b0;
    end else begin
      reader_free_return_valid <= row_issue && row_last_of_cell;
    end
  end

  always_ff @(posedge clk) begin
    if (row_issue && row_last_of_cell) begin
      reader_free_return_cell <= view_cell;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_active <= 1'b0;
    end else begin
      frame_active <= view_active && !(row_issue && row_last_of_frame);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_row   <= '0;
      rows_left <= '0;
    end else if (row_issue) begin
      cur_row   <= view_row + ROW_IN_CELL_W'(1);
      rows_left <= view_rows_left - FRAME_ROW_W'(1);
    end else if (frame_load) begin
      cur_row   <= view_row;
      rows_left <= view_rows_left;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_cell <= '0;
    end else if (row_issue && row_last_of_cell) begin
      cur_cell <= next_cell;
    end else if (frame_load) begin
      cur_cell <= view_cell;
    end
  end

  // LINK PREFETCH
  // Fetched from the cycle after the load, which is still three rows ahead of the cell's end.
  logic link_needed;

  assign link_needed = frame_active && continues_past_cell && !next_valid && !link_wait;
  assign reader_link_read_valid = link_needed && !reclaim_link_busy;
  assign reader_link_read_cell = cur_cell;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_wait <= 1'b0;
    end else begin
      link_wait <= reader_link_read_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid <= 1'b0;
    end else if (link_wait) begin
      next_valid <= 1'b1;
    end else if (row_issue && row_last_of_cell) begin
      next_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (link_wait) begin
      next_cell <= link_reader_next;
    end
  end

  // ROWS IN FLIGHT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_s1 <= 1'b0;
    end else begin
      in_flight_s1 <= row_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (row_issue) begin
      in_flight_bank_s1 <= view_cell[0];
      in_flight_last_s1 <= row_last_of_frame;
    end
  end

  // OUTPUT QUEUE
  // A row read into an empty queue is offered straight from the bank and queued only when the
  // scheduler does not take it.
  read_row_t out_in;
  read_row_t out_head;
  logic      out_empty;
  logic      out_pop;

  assign out_in.last = in_flight_last_s1;
  assign out_in.data = bank_reader_rdata[in_flight_bank_s1];
  assign reader_out_push = in_flight_s1 && !(out_empty && sch_buf_row_ready);
  assign out_pop = !out_empty && sch_buf_row_ready;

  ask_buf_fifo #(
      .WIDTH($bits(read_row_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (reader_out_push),
      .push_data(out_in),
      .pop      (out_pop),
      .head     (out_head),
      .count    (reader_out_count),
      .empty    (out_empty),
      .full     (reader_out_full)
  );

  assign buf_sch_row_valid = !out_empty || in_flight_s1;
  assign buf_sch_row = out_empty ? out_in : out_head;

  logic unused_cmd_count;
  assign unused_cmd_count = ^cmd_count;

  if (CELL_IDX_W < CELL_W) begin : g_short_cells
    logic unused_first_high;
    assign unused_first_high = ^sch_buf_read.first_cell[CELL_W-1:CELL_IDX_W];
  end

endmodule
