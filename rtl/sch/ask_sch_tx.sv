// Uplink reader commands, pacer and AXI4-Stream beat formatter.
module ask_sch_tx
  import ask_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            csr_sch_uplink_25g,
    input  logic                            qm_sch_pop_valid,
    input  egress_desc_t                    qm_sch_pop_desc,
    output logic                            tx_drr_start,
    output logic                            sch_qm_release_valid,
    output release_event_t                  sch_qm_release,
    output logic                            sch_buf_read_valid,
    input  logic                            buf_sch_read_ready,
    output read_cmd_t                       sch_buf_read,
    input  logic                            buf_sch_row_valid,
    output logic                            sch_buf_row_ready,
    input  read_row_t                       buf_sch_row,
    output logic           [ BEAT_BITS-1:0] sch_mac_tdata,
    output logic           [BEAT_BYTES-1:0] sch_mac_tkeep,
    output logic                            sch_mac_tlast,
    output logic                            sch_mac_tvalid,
    input  logic                            mac_sch_tready
);

  localparam int unsigned BEAT_INDEX_W = 10;  // up to 600 beats
  localparam int unsigned BEAT_BYTE_W = $clog2(BEAT_BYTES);
  localparam int unsigned CREDIT_W = 32;
  localparam int unsigned TAG_BYTE = 14;
  localparam int unsigned FCS_BYTES = 4;

  typedef struct packed {
    egress_desc_t desc;
    logic [BEAT_INDEX_W-1:0] last_beat;
    logic [BEAT_BYTE_W-1:0] tail_bytes;  // bytes in the last beat, 0 for a full beat
  } tx_frame_t;

  // FRAME QUEUE
  // Holds the frame on the wire and the one selected behind it.
  tx_frame_t             frame_fifo_q   [2];
  logic                  frame_wr_ptr_q;
  logic                  frame_rd_ptr_q;
  logic      [      1:0] frame_count_q;
  logic                  frame_push;
  logic                  frame_pop;
  tx_frame_t             frame_new;
  tx_frame_t             frame;
  logic      [LEN_W-1:0] out_bytes_new;

  assign out_bytes_new = qm_sch_pop_desc.length - LEN_W'(FCS_BYTES);
  assign frame_new = '{
          desc: qm_sch_pop_desc,
          last_beat: BEAT_INDEX_W'((out_bytes_new - 1'b1) >> BEAT_BYTE_W),
          tail_bytes: out_bytes_new[BEAT_BYTE_W-1:0]
      };
  assign frame_push = qm_sch_pop_valid;
  assign frame = frame_fifo_q[frame_rd_ptr_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_wr_ptr_q <= 1'b0;
      frame_rd_ptr_q <= 1'b0;
      frame_count_q  <= '0;
    end else begin
      if (frame_push) begin
        frame_wr_ptr_q <= !frame_wr_ptr_q;
      end
      if (frame_pop) begin
        frame_rd_ptr_q <= !frame_rd_ptr_q;
      end
      if (frame_push != frame_pop) begin
        frame_count_q <= frame_push ? frame_count_q + 1'b1 : frame_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (frame_push) begin
      frame_fifo_q[frame_wr_ptr_q] <= frame_new;
    end
  end

  // READ COMMAND
  // The command goes out in the cycle the descriptor returns and is held only while the reader is
  // full, so the first row can be addressed in the same cycle.
  logic      read_hold_q;
  read_cmd_t read_held_q;
  read_cmd_t read_new;

  assign read_new = '{first_cell: qm_sch_pop_desc.first_cell, length: qm_sch_pop_desc.length};
  assign sch_buf_read_valid = qm_sch_pop_valid || read_hold_q;
  assign sch_buf_read = read_hold_q ? read_held_q : read_new;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_hold_q <= 1'b0;
    end else begin
      read_hold_q <= sch_buf_read_valid && !buf_sch_read_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (qm_sch_pop_valid) begin
      read_held_q <= read_new;
    end
  end

  // ROW QUEUE
  read_row_t       row_fifo_q   [2];
  logic            row_wr_ptr_q;
  logic            row_rd_ptr_q;
  logic      [1:0] row_count_q;
  logic            row_push;
  logic            row_pop;
  read_row_t       row;
  logic            row_valid;

  assign sch_buf_row_ready = row_count_q != 2'd2;
  assign row_push = buf_sch_row_valid && sch_buf_row_ready;
  assign row_valid = row_count_q != '0;
  assign row = row_fifo_q[row_rd_ptr_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_wr_ptr_q <= 1'b0;
      row_rd_ptr_q <= 1'b0;
      row_count_q  <= '0;
    end else begin
      if (row_push) begin
        row_wr_ptr_q <= !row_wr_ptr_q;
      end
      if (row_pop) begin
        row_rd_ptr_q <= !row_rd_ptr_q;
      end
      if (row_push != row_pop) begin
        row_count_q <= row_push ? row_count_q + 1'b1 : row_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (row_push) begin
      row_fifo_q[row_wr_ptr_q] <= buf_sch_row;
    end
  end

  // PACER
  logic signed [CREDIT_W-1:0] credit_q;
  logic signed [CREDIT_W-1:0] credit_sum;
  logic        [CREDIT_W-1:0] credit_rate;
  logic        [CREDIT_W-1:0] credit_debit;
  logic                       credit_ready;
  logic                       first_beat_taken;

  assign credit_rate = CREDIT_W'(csr_sch_uplink_25g ? PACE_RATE_25G : PACE_RATE_10G);
  assign credit_debit = first_beat_taken ?
      (CREDIT_W'(frame.desc.length) + CREDIT_W'(LINE_OVERHEAD_BYTES)) << PACE_FRAC_W : '0;
  assign credit_sum = credit_q + $signed(credit_rate) - $signed(credit_debit);
  assign credit_ready = !credit_q[CREDIT_W-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= '0;
    end else begin
      // Capped at one cycle's rate, so the fraction left when a frame starts is kept.
      credit_q <= (credit_sum > $signed(credit_rate)) ? $signed(credit_rate) : credit_sum;
    end
  end

  // BEATS
  // Rows after the last beat hold only FCS bytes and are dropped.
  logic [BEAT_INDEX_W-1:0] beat_q;
  logic                    drain_q;
  logic                    beat_first;
  logic                    beat_last;
  logic                    beat_taken;
  logic                    frame_valid;
  logic [   BEAT_BITS-1:0] beat_data;
  logic [             7:0] tag_byte;
  logic [             7:0] tag_byte_marked;

  assign frame_valid = frame_count_q != '0;
  assign beat_first = beat_q == '0;
  assign beat_last = beat_q == frame.last_beat;
  assign sch_mac_tvalid = frame_valid && row_valid && !drain_q && (!beat_first || credit_ready);
  assign beat_taken = sch_mac_tvalid && mac_sch_tready;
  assign first_beat_taken = beat_taken && beat_first;
  assign row_pop = (beat_taken && (beat_q[0] || beat_last)) || (drain_q && row_valid);
  assign frame_pop = (beat_taken && beat_last && row.last) || (drain_q && row_valid && row.last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q  <= '0;
      drain_q <= 1'b0;
    end else begin
      if (beat_taken) begin
        beat_q <= beat_last ? '0 : beat_q + 1'b1;
      end
      if (beat_taken && beat_last && !row.last) begin
        drain_q <= 1'b1;
      end else if (drain_q && row_valid && row.last) begin
        drain_q <= 1'b0;
      end
    end
  end

  // OUTER TAG RE-MARK
  assign beat_data = beat_q[0] ? row.data[ROW_BITS-1:BEAT_BITS] : row.data[BEAT_BITS-1:0];
  assign tag_byte  = beat_data[8*TAG_BYTE+:8];

  always_comb begin
    tag_byte_marked = tag_byte;
    if (frame.desc.remark_pcp) begin
      tag_byte_marked[7:5] = frame.desc.traffic_class;
    end
    if (frame.desc.color == COLOR_RED) begin
      tag_byte_marked[4] = 1'b1;
    end else if (frame.desc.remark_dei) begin
      tag_byte_marked[4] = frame.desc.color == COLOR_YELLOW;
    end
  end

  always_comb begin
    sch_mac_tdata = beat_data;
    if (beat_first && (frame.desc.tag_fmt != TAG_NONE)) begin
      sch_mac_tdata[8*TAG_BYTE+:8] = tag_byte_marked;
    end
  end

  assign sch_mac_tkeep = (beat_last && (frame.tail_bytes != '0)) ?
      BEAT_BYTES'((17'd1 << frame.tail_bytes) - 1'b1) : '1;
  assign sch_mac_tlast = beat_last;

  // RELEASE, CYCLE U + 1
  assign tx_drr_start = first_beat_taken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_qm_release_valid <= 1'b0;
    end else begin
      sch_qm_release_valid <= first_beat_taken;
    end
  end

  always_ff @(posedge clk) begin
    if (first_beat_taken) begin
      sch_qm_release <= '{
          queue_id: frame.desc.queue_id,
          group: frame.desc.group,
          color: frame.desc.color,
          length: frame.desc.length,
          cell_count: frame.desc.cell_count
      };
    end
  end

endmodule
