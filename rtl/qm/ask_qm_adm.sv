// Color-aware admission with per-queue and per-group byte depths.
module ask_qm_adm
  import ask_pkg::*;
#(
    parameter int unsigned NUM_CELLS = 8192
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic           [    CELL_W-1:0]              csr_qm_reserve_cells,
    input  logic                                         cls_qm_desc_valid,
    input  cls_desc_t                                    cls_qm_desc,
    input  logic                                         pol_qm_result_valid,
    input  pol_result_t                                  pol_qm_result,
    input  logic                                         sch_qm_release_valid,
    input  release_event_t                               sch_qm_release,
    output logic                                         adm_list_push_valid,
    output egress_desc_t                                 adm_list_push,
    output logic                                         qm_sch_admit_valid,
    output admit_event_t                                 qm_sch_admit,
    output logic                                         qm_buf_reclaim_valid,
    output reclaim_req_t                                 qm_buf_reclaim,
    output logic                                         qm_csr_admit_drop,
    output logic                                         qm_csr_red_drop,
    output logic           [NUM_GROUPS-1:0][BYTES_W-1:0] qm_map_group_yellow,
    input  cfg_req_t                                     csr_qm_cfg_req,
    output cfg_rsp_t                                     qm_csr_cfg_rsp
);

  // Ages of a frame counted from its descriptor cycle D = A - 10.
  localparam int unsigned AGE_DECIDE = ADMIT_LATENCY - CLS_OP_LATENCY;
  localparam int unsigned AGE_COLOR = POL_COLOR_LATENCY;
  localparam int unsigned AGE_LOOKUP = AGE_DECIDE - 1;
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FIFO_PTR_W = $clog2(FIFO_DEPTH);
  localparam int unsigned SUM_W = BYTES_W + 2;
  localparam int unsigned LIMIT_W = 32;
  localparam int unsigned AVAIL_W = CELL_W + 2;
  localparam int unsigned WALK_W = QUEUE_W + 1;

  typedef struct packed {
    cls_desc_t desc;
    queue_adm_row_t row;
  } adm_frame_t;

  typedef enum logic [1:0] {
    CFG_IDLE,
    CFG_READ,
    CFG_ACK
  } cfg_state_e;

  // FRAME AGES
  logic [AGE_DECIDE:1] frame_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_age_q <= '0;
    end else begin
      frame_age_q <= {frame_age_q[AGE_DECIDE-1:1], cls_qm_desc_valid};
    end
  end

  // QUEUE ADMISSION ROWS
  logic                              adm_ram_en;
  logic                              adm_ram_we;
  logic [               QUEUE_W-1:0] adm_ram_addr;
  logic [$bits(queue_adm_row_t)-1:0] adm_ram_wdata;
  logic [$bits(queue_adm_row_t)-1:0] adm_ram_rdata;
  logic                              walk_active_q;
  logic [                WALK_W-1:0] walk_index_q;
  logic                              walk_adm_write;
  logic                              cfg_adm_write;
  logic                              cfg_adm_read;

  always_comb begin
    adm_ram_en = 1'b0;
    adm_ram_we = 1'b0;
    adm_ram_addr = cls_qm_desc.queue_id;
    adm_ram_wdata = csr_qm_cfg_req.data[$bits(queue_adm_row_t)-1:0];
    if (cls_qm_desc_valid) begin
      adm_ram_en = 1'b1;
    end else if (walk_adm_write) begin
      adm_ram_en = 1'b1;
      adm_ram_we = 1'b1;
      adm_ram_addr = walk_index_q[QUEUE_W-1:0];
      adm_ram_wdata = '0;
    end else if (cfg_adm_write || cfg_adm_read) begin
      adm_ram_en   = 1'b1;
      adm_ram_we   = cfg_adm_write;
      adm_ram_addr = csr_qm_cfg_req.index[QUEUE_W-1:0];
    end
  end

  ask_ram_1p #(
      .WIDTH($bits(queue_adm_row_t)),
      .DEPTH(NUM_QUEUES)
  ) u_adm_ram (
      .clk  (clk),
      .en   (adm_ram_en),
      .we   (adm_ram_we),
      .addr (adm_ram_addr),
      .wdata(adm_ram_wdata),
      .rdata(adm_ram_rdata)
  );

  // FRAME INTAKE
  logic      intake_valid_d1;
  cls_desc_t intake_desc_d1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_valid_d1 <= 1'b0;
    end else begin
      intake_valid_d1 <= cls_qm_desc_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (cls_qm_desc_valid) begin
      intake_desc_d1 <= cls_qm_desc;
    end
  end

  // FRAME FIFO
  adm_frame_t                  frame_fifo_q  [FIFO_DEPTH];
  logic       [FIFO_PTR_W-1:0] fifo_wr_ptr_q;
  logic       [FIFO_PTR_W-1:0] fifo_rd_ptr_q;
  logic       [  FIFO_PTR_W:0] fifo_count_q;
  logic                        fifo_push;
  logic                        fifo_pop;
  adm_frame_t                  head;

  assign fifo_push = intake_valid_d1;
  assign fifo_pop = frame_age_q[AGE_LOOKUP];
  assign head = frame_fifo_q[fifo_rd_ptr_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr_q <= '0;
      fifo_rd_ptr_q <= '0;
      fifo_count_q  <= '0;
    end else begin
      if (fifo_push) begin
        fifo_wr_ptr_q <= fifo_wr_ptr_q + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd_ptr_q <= fifo_rd_ptr_q + 1'b1;
      end
      if (fifo_push != fifo_pop) begin
        fifo_count_q <= fifo_push ? fifo_count_q + 1'b1 : fifo_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_push) begin
      frame_fifo_q[fifo_wr_ptr_q] <= '{
          desc: intake_desc_d1,
          row: queue_adm_row_t'(adm_ram_rdata)
      };
    end
  end

  // DEPTH ACCOUNTING STATE
  logic           [NUM_GROUPS-1:0][BYTES_W-1:0] group_green_q;
  logic           [NUM_GROUPS-1:0][BYTES_W-1:0] group_yellow_q;
  group_adm_row_t [NUM_GROUPS-1:0]              group_row_q;
  logic           [      CELL_W:0]              cells_q;

  // QUEUE DEPTH RAM
  logic                                         depth_ram_ren;
  logic           [   QUEUE_W-1:0]              depth_ram_raddr;
  depth_row_t                                   depth_ram_rdata;
  logic                                         depth_ram_wen;
  logic           [   QUEUE_W-1:0]              depth_ram_waddr;
  depth_row_t                                   depth_ram_wdata;
  logic           [   QUEUE_W-1:0]              depth_raddr_r1;
  logic                                         depth_write_r1;
  logic           [   QUEUE_W-1:0]              depth_waddr_r1;
  depth_row_t                                   depth_wdata_r1;
  depth_row_t                                   depth_row_r1;

  ask_ram_2p #(
      .WIDTH($bits(depth_row_t)),
      .DEPTH(NUM_QUEUES)
  ) u_depth_ram (
      .clk  (clk),
      .ren  (depth_ram_ren),
      .raddr(depth_ram_raddr),
      .rdata(depth_ram_rdata),
      .wen  (depth_ram_wen),
      .waddr(depth_ram_waddr),
      .wdata(depth_ram_wdata)
  );

  // A read returns the old row when the same row is written in its cycle, so
  // the written row is forwarded one cycle later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      depth_write_r1 <= 1'b0;
    end else begin
      depth_write_r1 <= depth_ram_wen;
    end
  end

  always_ff @(posedge clk) begin
    if (depth_ram_ren) begin
      depth_raddr_r1 <= depth_ram_raddr;
    end
    if (depth_ram_wen) begin
      depth_waddr_r1 <= depth_ram_waddr;
      depth_wdata_r1 <= depth_ram_wdata;
    end
  end

  assign depth_row_r1 = (depth_write_r1 && (depth_waddr_r1 == depth_raddr_r1)) ?
      depth_wdata_r1 : depth_ram_rdata;

  // RELEASE READ SLOT
  // The queue row is read at A - 2 and rewritten at A, so a release keeps off
  // the read port in A - 2 and A - 1 and waits in a holding register instead.
  logic                         release_block;
  logic                         release_hold_q;
  release_event_t               release_held_q;
  logic                         release_now_valid;
  release_event_t               release_now;
  logic                         release_read;
  logic                         release_rmw_r1;
  logic           [QUEUE_W-1:0] release_queue_r1;
  logic                         release_yellow_r1;
  logic           [BYTES_W-1:0] release_length_r1;
  logic           [   CELL_W:0] release_cells_r1;

  assign release_block = frame_age_q[AGE_COLOR] || frame_age_q[AGE_LOOKUP];
  assign release_now_valid = sch_qm_release_valid || release_hold_q;
  assign release_now = sch_qm_release_valid ? sch_qm_release : release_held_q;
  assign release_read = release_now_valid && !release_block;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_hold_q <= 1'b0;
      release_rmw_r1 <= 1'b0;
    end else begin
      release_hold_q <= release_now_valid && release_block;
      release_rmw_r1 <= release_read;
    end
  end

  always_ff @(posedge clk) begin
    if (release_now_valid && release_block) begin
      release_held_q <= release_now;
    end
    if (release_read) begin
      release_queue_r1  <= release_now.queue_id;
      release_yellow_r1 <= release_now.color != COLOR_GREEN;
      release_length_r1 <= BYTES_W'(release_now.length);
      release_cells_r1  <= (CELL_W + 1)'(release_now.cell_count);
    end
  end

  // STAGE A-2: GROUP AND CELL SNAPSHOT
  logic                         decide_am1;
  logic                         pol_drop_am1;
  color_e                       pol_color_am1;
  logic           [BYTES_W-1:0] group_green_am1;
  logic           [BYTES_W-1:0] group_yellow_am1;
  group_adm_row_t               group_row_am1;
  logic           [AVAIL_W-1:0] avail_am1;
  logic signed    [  AVAIL_W:0] avail_signed;

  assign avail_signed = $signed(
      {1'b0, AVAIL_W'(NUM_CELLS)}
  ) - $signed(
      {2'b0, csr_qm_reserve_cells}
  ) - $signed(
      {1'b0, AVAIL_W'(cells_q)}
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_am1 <= 1'b0;
    end else begin
      decide_am1 <= frame_age_q[AGE_COLOR];
    end
  end

  // Admission takes the final color and the drop; the aggregate fields are for the counters
  logic pol_agg_unused;
  assign pol_agg_unused = ^{pol_qm_result.agg_red, pol_qm_result.agg};

  always_ff @(posedge clk) begin
    if (frame_age_q[AGE_COLOR]) begin
      pol_drop_am1 <= pol_qm_result_valid && pol_qm_result.drop;
      pol_color_am1 <= pol_qm_result_valid ? pol_qm_result.color : COLOR_GREEN;
      group_green_am1 <= group_green_q[head.desc.group];
      group_yellow_am1 <= group_yellow_q[head.desc.group];
      group_row_am1 <= group_row_q[head.desc.group];
      avail_am1 <= avail_signed[AVAIL_W] ? '0 : avail_signed[AVAIL_W-1:0];
    end
  end

  // STAGE A-1: DECISION
  logic               yellow_am1;
  logic [  SUM_W-1:0] queue_total_am1;
  logic [  SUM_W-1:0] queue_yellow_am1;
  logic [  SUM_W-1:0] group_total_am1;
  logic [  SUM_W-1:0] group_yellow_sum_am1;
  logic [        3:0] alpha_am1;
  logic [LIMIT_W-1:0] limit_am1;
  logic               cells_ok_am1;
  logic               green_ok_am1;
  logic               yellow_ok_am1;
  logic               admit_am1;

  assign yellow_am1 = pol_color_am1 != COLOR_GREEN;
  assign queue_total_am1 = SUM_W'(depth_row_r1.green) + SUM_W'(depth_row_r1.yellow) +
      SUM_W'(head.desc.length);
  assign queue_yellow_am1 = SUM_W'(depth_row_r1.yellow) + SUM_W'(head.desc.length);
  assign group_total_am1 = SUM_W'(group_green_am1) + SUM_W'(group_yellow_am1) +
      SUM_W'(head.desc.length);
  assign group_yellow_sum_am1 = SUM_W'(group_yellow_am1) + SUM_W'(head.desc.length);
  assign alpha_am1 = yellow_am1 ? head.row.yellow_alpha : head.row.green_alpha;
  // free * 2^alpha / 16 with free = 128 * avail
  assign limit_am1 = LIMIT_W'(avail_am1) << ({1'b0, alpha_am1} + 5'd3);
  assign cells_ok_am1 = AVAIL_W'(head.desc.cell_count) <= avail_am1;

  assign green_ok_am1 = cells_ok_am1 &&
      (queue_total_am1 <= SUM_W'(head.row.green_thresh)) &&
      (group_total_am1 <= SUM_W'(group_row_am1.green_thresh)) &&
      (LIMIT_W'(queue_total_am1) <= limit_am1);
  assign yellow_ok_am1 = (queue_yellow_am1 <= SUM_W'(head.row.yellow_thresh)) &&
      (group_yellow_sum_am1 <= SUM_W'(group_row_am1.yellow_thresh));
  assign admit_am1 = !head.desc.drop && !pol_drop_am1 && green_ok_am1 &&
      (!yellow_am1 || yellow_ok_am1);

  // STAGE A: ADMIT OR DROP
  logic                       decide_a0;
  logic                       admit_a0;
  logic                       yellow_a0;
  logic                       red_drop_a0;
  logic                       cls_drop_a0;
  egress_desc_t               frame_a0;
  depth_row_t                 depth_row_a0;
  logic         [BYTES_W-1:0] length_a0;
  logic         [   CELL_W:0] cell_count_a0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_a0 <= 1'b0;
      admit_a0  <= 1'b0;
    end else begin
      decide_a0 <= decide_am1;
      admit_a0  <= decide_am1 && admit_am1;
    end
  end

  always_ff @(posedge clk) begin
    if (decide_am1) begin
      yellow_a0 <= yellow_am1;
      red_drop_a0 <= !head.desc.drop && pol_drop_am1;
      cls_drop_a0 <= head.desc.drop;
      depth_row_a0 <= depth_row_r1;
      frame_a0.queue_id <= head.desc.queue_id;
      frame_a0.group <= head.desc.group;
      frame_a0.color <= pol_color_am1;
      frame_a0.traffic_class <= head.desc.traffic_class;
      frame_a0.remark_pcp <= head.desc.remark_pcp;
      frame_a0.remark_dei <= head.desc.remark_dei;
      frame_a0.tag_fmt <= head.desc.tag_fmt;
      frame_a0.length <= head.desc.length;
      frame_a0.first_cell <= head.desc.first_cell;
      frame_a0.cell_count <= head.desc.cell_count;
    end
  end

  assign length_a0 = BYTES_W'(frame_a0.length);
  assign cell_count_a0 = (CELL_W + 1)'(frame_a0.cell_count);

  assign qm_sch_admit_valid = admit_a0;
  assign qm_sch_admit = '{queue_id: frame_a0.queue_id, length: frame_a0.length};
  assign adm_list_push_valid = admit_a0;
  assign adm_list_push = frame_a0;

  // STAGE A+1: RECLAIM AND COUNTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qm_buf_reclaim_valid <= 1'b0;
      qm_csr_admit_drop <= 1'b0;
      qm_csr_red_drop <= 1'b0;
    end else begin
      qm_buf_reclaim_valid <= decide_a0 && !admit_a0;
      qm_csr_admit_drop <= decide_a0 && !admit_a0 && !cls_drop_a0 && !red_drop_a0;
      qm_csr_red_drop <= decide_a0 && red_drop_a0;
    end
  end

  always_ff @(posedge clk) begin
    if (decide_a0 && !admit_a0) begin
      qm_buf_reclaim <= '{first_cell: frame_a0.first_cell, cell_count: frame_a0.cell_count};
    end
  end

  // QUEUE DEPTH WRITES
  // No write lands in A - 1, so the row seen at A - 2 is still current at A.
  logic walk_depth_write;

  always_comb begin
    depth_ram_wen   = 1'b0;
    depth_ram_waddr = frame_a0.queue_id;
    depth_ram_wdata = depth_row_a0;
    if (admit_a0) begin
      depth_ram_wen = 1'b1;
      if (yellow_a0) begin
        depth_ram_wdata.yellow = depth_row_a0.yellow + length_a0;
      end else begin
        depth_ram_wdata.green = depth_row_a0.green + length_a0;
      end
      depth_ram_wdata.cells = depth_row_a0.cells + cell_count_a0;
    end else if (release_rmw_r1) begin
      depth_ram_wen   = 1'b1;
      depth_ram_waddr = release_queue_r1;
      depth_ram_wdata = depth_row_r1;
      if (release_yellow_r1) begin
        depth_ram_wdata.yellow = depth_row_r1.yellow - release_length_r1;
      end else begin
        depth_ram_wdata.green = depth_row_r1.green - release_length_r1;
      end
      depth_ram_wdata.cells = depth_row_r1.cells - release_cells_r1;
    end else if (walk_depth_write) begin
      depth_ram_wen   = 1'b1;
      depth_ram_waddr = walk_index_q[QUEUE_W-1:0];
      depth_ram_wdata = '0;
    end
  end

  // QUEUE DEPTH READS
  logic cfg_depth_read;

  always_comb begin
    depth_ram_ren   = 1'b0;
    depth_ram_raddr = head.desc.queue_id;
    if (frame_age_q[AGE_COLOR]) begin
      depth_ram_ren = 1'b1;
    end else if (release_read) begin
      depth_ram_ren   = 1'b1;
      depth_ram_raddr = release_now.queue_id;
    end else if (cfg_depth_read) begin
      depth_ram_ren   = 1'b1;
      depth_ram_raddr = csr_qm_cfg_req.index[QUEUE_W-1:0];
    end
  end

  // GROUP AND CELL TOTALS
  logic [   BYTES_W-1:0] admit_green_add;
  logic [   BYTES_W-1:0] admit_yellow_add;
  logic [   BYTES_W-1:0] release_green_sub;
  logic [   BYTES_W-1:0] release_yellow_sub;
  logic                  release_yellow;
  logic [NUM_GROUPS-1:0] group_admit_hit;
  logic [NUM_GROUPS-1:0] group_release_hit;

  assign release_yellow = sch_qm_release.color != COLOR_GREEN;
  assign admit_green_add = (admit_a0 && !yellow_a0) ? length_a0 : '0;
  assign admit_yellow_add = (admit_a0 && yellow_a0) ? length_a0 : '0;
  assign release_green_sub = (sch_qm_release_valid && !release_yellow) ?
      BYTES_W'(sch_qm_release.length) : '0;
  assign release_yellow_sub = (sch_qm_release_valid && release_yellow) ?
      BYTES_W'(sch_qm_release.length) : '0;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_admit_hit[g]   = admit_a0 && (frame_a0.group == GROUP_W'(g));
      group_release_hit[g] = sch_qm_release_valid && (sch_qm_release.group == GROUP_W'(g));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_green_q <= '0;
      group_yellow_q <= '0;
      cells_q <= '0;
    end else begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (group_admit_hit[g] || group_release_hit[g]) begin
          group_green_q[g] <= group_green_q[g] + (group_admit_hit[g] ? admit_green_add : '0) -
              (group_release_hit[g] ? release_green_sub : '0);
          group_yellow_q[g] <= group_yellow_q[g] + (group_admit_hit[g] ? admit_yellow_add : '0) -
              (group_release_hit[g] ? release_yellow_sub : '0);
        end
      end
      if (admit_a0 || sch_qm_release_valid) begin
        cells_q <= cells_q + (admit_a0 ? cell_count_a0 : '0) -
            (sch_qm_release_valid ? (CELL_W + 1)'(sch_qm_release.cell_count) : '0);
      end
    end
  end

  assign qm_map_group_yellow = group_yellow_q;

  // CLEAR WALK
  assign walk_adm_write = walk_active_q && !cls_qm_desc_valid;
  assign walk_depth_write = walk_adm_write && !admit_a0 && !release_rmw_r1 && !decide_am1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b1;
      walk_index_q  <= '0;
    end else if (walk_depth_write) begin
      walk_index_q <= walk_index_q + 1'b1;
      if (walk_index_q == WALK_W'(NUM_QUEUES - 1)) begin
        walk_active_q <= 1'b0;
      end
    end
  end

  // TABLE ACCESS
  cfg_state_e                  cfg_state_q;
  logic                        cfg_ours;
  logic                        cfg_queue_table;
  logic                        cfg_in_range;
  logic                        cfg_read_only;
  logic                        cfg_from_depth_q;
  logic                        cfg_ack_q;
  logic                        cfg_error_q;
  logic       [CFG_DATA_W-1:0] cfg_rdata_q;
  logic       [   GROUP_W-1:0] cfg_group;

  assign cfg_queue_table = (csr_qm_cfg_req.table_id == TBL_QUEUE_ADM) ||
      (csr_qm_cfg_req.table_id == TBL_QUEUE_DEPTH);
  assign cfg_ours = csr_qm_cfg_req.valid && !walk_active_q && (cfg_state_q == CFG_IDLE) &&
      (cfg_queue_table || (csr_qm_cfg_req.table_id == TBL_GROUP_ADM) ||
      (csr_qm_cfg_req.table_id == TBL_GROUP_DEPTH));
  assign cfg_in_range = cfg_queue_table ? (csr_qm_cfg_req.index < CFG_INDEX_W'(NUM_QUEUES)) :
      (csr_qm_cfg_req.index < CFG_INDEX_W'(NUM_GROUPS));
  assign cfg_read_only = (csr_qm_cfg_req.table_id == TBL_QUEUE_DEPTH) ||
      (csr_qm_cfg_req.table_id == TBL_GROUP_DEPTH);
  assign cfg_group = csr_qm_cfg_req.index[GROUP_W-1:0];

  // The admission RAM serves frames first and the depth RAM serves decisions
  // and releases first, so a table access may wait a few cycles.
  assign cfg_adm_write = cfg_ours && cfg_in_range && csr_qm_cfg_req.write &&
      (csr_qm_cfg_req.table_id == TBL_QUEUE_ADM) && !cls_qm_desc_valid;
  assign cfg_adm_read = cfg_ours && cfg_in_range && !csr_qm_cfg_req.write &&
      (csr_qm_cfg_req.table_id == TBL_QUEUE_ADM) && !cls_qm_desc_valid;
  assign cfg_depth_read = cfg_ours && cfg_in_range && !csr_qm_cfg_req.write &&
      (csr_qm_cfg_req.table_id == TBL_QUEUE_DEPTH) && !frame_age_q[AGE_COLOR] && !release_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_state_q <= CFG_IDLE;
      cfg_ack_q <= 1'b0;
      cfg_error_q <= 1'b0;
      cfg_from_depth_q <= 1'b0;
      cfg_rdata_q <= '0;
      group_row_q <= '0;
    end else begin
      cfg_ack_q <= 1'b0;
      case (cfg_state_q)
        CFG_IDLE: begin
          if (cfg_ours) begin
            if (!cfg_in_range || (cfg_read_only && csr_qm_cfg_req.write)) begin
              cfg_state_q <= CFG_ACK;
              cfg_ack_q   <= 1'b1;
              cfg_error_q <= 1'b1;
              cfg_rdata_q <= '0;
            end else if (csr_qm_cfg_req.table_id == TBL_GROUP_ADM) begin
              cfg_state_q <= CFG_ACK;
              cfg_ack_q   <= 1'b1;
              cfg_error_q <= 1'b0;
              cfg_rdata_q <= CFG_DATA_W'(group_row_q[cfg_group]);
              if (csr_qm_cfg_req.write) begin
                group_row_q[cfg_group] <= group_adm_row_t'(csr_qm_cfg_req.data[$bits(
                    group_adm_row_t
                )-1:0]);
                cfg_rdata_q <= '0;
              end
            end else if (csr_qm_cfg_req.table_id == TBL_GROUP_DEPTH) begin
              cfg_state_q <= CFG_ACK;
              cfg_ack_q <= 1'b1;
              cfg_error_q <= 1'b0;
              cfg_rdata_q <= CFG_DATA_W'(depth_row_t
'{cells: '0, yellow: group_yellow_q[cfg_group], green: group_green_q[cfg_group]}
              );
            end else if (cfg_adm_write) begin
              cfg_state_q <= CFG_ACK;
              cfg_ack_q   <= 1'b1;
              cfg_error_q <= 1'b0;
              cfg_rdata_q <= '0;
            end else if (cfg_adm_read || cfg_depth_read) begin
              cfg_state_q <= CFG_READ;
              cfg_from_depth_q <= cfg_depth_read;
            end
          end
        end
        CFG_READ: begin
          cfg_state_q <= CFG_ACK;
          cfg_ack_q   <= 1'b1;
          cfg_error_q <= 1'b0;
          cfg_rdata_q <= cfg_from_depth_q ? CFG_DATA_W'(depth_row_r1) : CFG_DATA_W'(adm_ram_rdata);
        end
        default: begin
          cfg_state_q <= CFG_IDLE;
        end
      endcase
    end
  end

  assign qm_csr_cfg_rsp = '{
          init_done: !walk_active_q,
          ack: cfg_ack_q,
          error: cfg_error_q,
          rdata: cfg_rdata_q
      };

endmodule
