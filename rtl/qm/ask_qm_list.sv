// Per-queue frame lists with descriptors kept by first cell.
module ask_qm_list
  import ask_pkg::*;
#(
    parameter int unsigned NUM_CELLS = 8192
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       adm_list_push_valid,
    input  egress_desc_t               adm_list_push,
    input  logic                       sch_qm_pop_valid,
    input  logic         [QUEUE_W-1:0] sch_qm_pop_queue,
    output logic                       qm_sch_pop_valid,
    output egress_desc_t               qm_sch_pop_desc
);

  localparam int unsigned ADDR_W = (NUM_CELLS > 1) ? $clog2(NUM_CELLS) : 1;

  typedef struct packed {
    logic [GROUP_W-1:0] group;
    color_e color;
    logic [2:0] traffic_class;
    logic remark_pcp;
    logic remark_dei;
    tag_fmt_e tag_fmt;
    logic [LEN_W-1:0] length;
    logic [CELL_COUNT_W-1:0] cell_count;
  } list_desc_t;

  // LIST STATE
  logic [NUM_QUEUES-1:0][CELL_W-1:0] head_cell_q;
  logic [NUM_QUEUES-1:0][CELL_W-1:0] tail_cell_q;
  logic [NUM_QUEUES-1:0]             nonempty_q;
  logic [    CELL_W-1:0]             link_rdata;

  // POP, CYCLE P
  // The head cell addresses both RAMs in P, so the descriptor and the next head are back in P + 1.
  logic                              pop_last;
  logic [    CELL_W-1:0]             pop_cell;
  logic                              pop_valid_p1;
  logic [   QUEUE_W-1:0]             pop_queue_p1;
  logic [    CELL_W-1:0]             pop_cell_p1;
  logic                              pop_last_p1;

  assign pop_cell = head_cell_q[sch_qm_pop_queue];
  assign pop_last = pop_cell == tail_cell_q[sch_qm_pop_queue];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_valid_p1 <= 1'b0;
    end else begin
      pop_valid_p1 <= sch_qm_pop_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sch_qm_pop_valid) begin
      pop_queue_p1 <= sch_qm_pop_queue;
      pop_cell_p1  <= pop_cell;
      pop_last_p1  <= pop_last;
    end
  end

  // PUSH, CYCLE A
  // A pop and a push on one queue in one cycle act as pop first, so a push
  // onto a list whose only frame leaves starts a new list.
  logic              push_empty;
  logic [CELL_W-1:0] push_tail;

  assign push_tail = tail_cell_q[adm_list_push.queue_id];
  assign push_empty = !nonempty_q[adm_list_push.queue_id] ||
      (sch_qm_pop_valid && pop_last && (sch_qm_pop_queue == adm_list_push.queue_id));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_cell_q <= '0;
      tail_cell_q <= '0;
      nonempty_q  <= '0;
    end else begin
      if (sch_qm_pop_valid && pop_last) begin
        nonempty_q[sch_qm_pop_queue] <= 1'b0;
      end
      if (pop_valid_p1 && !pop_last_p1) begin
        head_cell_q[pop_queue_p1] <= link_rdata;
      end
      if (adm_list_push_valid) begin
        tail_cell_q[adm_list_push.queue_id] <= adm_list_push.first_cell;
        if (push_empty) begin
          head_cell_q[adm_list_push.queue_id] <= adm_list_push.first_cell;
          nonempty_q[adm_list_push.queue_id]  <= 1'b1;
        end
      end
    end
  end

  // DESCRIPTOR AND LINK WRITES
  // Pop reads own the RAM ports, so a push that meets one writes a cycle later.
  logic                    write_now;
  logic                    write_link_now;
  logic       [CELL_W-1:0] write_cell_now;
  list_desc_t              write_desc_now;
  logic       [CELL_W-1:0] write_link_cell_now;
  logic                    write_hold_q;
  logic                    write_link_hold_q;
  logic       [CELL_W-1:0] write_cell_hold_q;
  list_desc_t              write_desc_hold_q;
  logic       [CELL_W-1:0] write_link_cell_hold_q;
  list_desc_t              push_desc;

  assign push_desc = '{
          group: adm_list_push.group,
          color: adm_list_push.color,
          traffic_class: adm_list_push.traffic_class,
          remark_pcp: adm_list_push.remark_pcp,
          remark_dei: adm_list_push.remark_dei,
          tag_fmt: adm_list_push.tag_fmt,
          length: adm_list_push.length,
          cell_count: adm_list_push.cell_count
      };

  assign write_now = adm_list_push_valid || write_hold_q;
  assign write_link_now = adm_list_push_valid ? !push_empty : write_link_hold_q;
  assign write_cell_now = adm_list_push_valid ? adm_list_push.first_cell : write_cell_hold_q;
  assign write_desc_now = adm_list_push_valid ? push_desc : write_desc_hold_q;
  assign write_link_cell_now = adm_list_push_valid ? push_tail : write_link_cell_hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_hold_q <= 1'b0;
      write_link_hold_q <= 1'b0;
    end else begin
      write_hold_q <= write_now && sch_qm_pop_valid;
      write_link_hold_q <= write_now && sch_qm_pop_valid && write_link_now;
    end
  end

  always_ff @(posedge clk) begin
    if (write_now && sch_qm_pop_valid) begin
      write_cell_hold_q <= write_cell_now;
      write_desc_hold_q <= write_desc_now;
      write_link_cell_hold_q <= write_link_cell_now;
    end
  end

  // DESCRIPTOR AND LINK RAMS
  logic                    desc_ram_en;
  logic       [ADDR_W-1:0] desc_ram_addr;
  list_desc_t              desc_rdata;
  logic                    link_ram_en;
  logic       [ADDR_W-1:0] link_ram_addr;

  assign desc_ram_en   = sch_qm_pop_valid || write_now;
  assign desc_ram_addr = ADDR_W'(sch_qm_pop_valid ? pop_cell : write_cell_now);
  assign link_ram_en   = sch_qm_pop_valid || (write_now && write_link_now);
  assign link_ram_addr = ADDR_W'(sch_qm_pop_valid ? pop_cell : write_link_cell_now);

  ask_ram_1p #(
      .WIDTH($bits(list_desc_t)),
      .DEPTH(NUM_CELLS)
  ) u_desc_ram (
      .clk  (clk),
      .en   (desc_ram_en),
      .we   (!sch_qm_pop_valid),
      .addr (desc_ram_addr),
      .wdata(write_desc_now),
      .rdata(desc_rdata)
  );

  ask_ram_1p #(
      .WIDTH(CELL_W),
      .DEPTH(NUM_CELLS)
  ) u_link_ram (
      .clk  (clk),
      .en   (link_ram_en),
      .we   (!sch_qm_pop_valid),
      .addr (link_ram_addr),
      .wdata(write_cell_now),
      .rdata(link_rdata)
  );

  // POP RESULT, CYCLE P + 1
  assign qm_sch_pop_valid = pop_valid_p1;
  assign qm_sch_pop_desc = '{
          queue_id: pop_queue_p1,
          group: desc_rdata.group,
          color: desc_rdata.color,
          traffic_class: desc_rdata.traffic_class,
          remark_pcp: desc_rdata.remark_pcp,
          remark_dei: desc_rdata.remark_dei,
          tag_fmt: desc_rdata.tag_fmt,
          length: desc_rdata.length,
          first_cell: pop_cell_p1,
          cell_count: desc_rdata.cell_count
      };

endmodule
