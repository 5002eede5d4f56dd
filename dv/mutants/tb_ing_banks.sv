// Bank preference of the ingress cell requests over long frames, short frames and idle gaps.
module tb_ing_banks
  import ask_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output logic failed
);

  localparam int unsigned FRAMES = 240;
  localparam int unsigned IDLE_GAP = 90;  // past the spare cell's idle return
  localparam int unsigned MAX_WORDS = 600;

  // DEVICE UNDER TEST
  logic [NOW_W-1:0] now_q;
  port_regs_t regs;
  logic word_valid;
  framer_word_t word;
  logic desc_valid;
  frame_desc_t desc;
  logic cell_req_valid;
  cell_req_t cell_req;
  logic cell_rsp_valid;
  cell_rsp_t cell_rsp;
  logic row_valid;
  row_write_t row;
  logic reclaim_valid;
  reclaim_req_t reclaim;
  logic report_valid;
  report_event_t report;
  logic used_valid;
  used_event_t used;
  logic delim_valid;
  delim_event_t delim;
  ing_event_t counters;
  cfg_rsp_t cfg_rsp;

  always_comb begin
    regs = '0;
    regs.enable = 1'b1;
    regs.max_length = LEN_W'(MAX_FRAME_BYTES);
  end

  ask_ing #(
      .PORT(1)
  ) u_ing (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .timer_ing_now         (now_q),
      .csr_ing_regs          (regs),
      .framer_ing_valid      (word_valid),
      .framer_ing_word       (word),
      .ing_cls_desc_valid    (desc_valid),
      .ing_cls_desc          (desc),
      .ing_buf_cell_req_valid(cell_req_valid),
      .ing_buf_cell_req      (cell_req),
      .buf_ing_cell_rsp_valid(cell_rsp_valid),
      .buf_ing_cell_rsp      (cell_rsp),
      .ing_buf_row_valid     (row_valid),
      .buf_ing_row_ready     (1'b1),
      .ing_buf_row           (row),
      .ing_buf_reclaim_valid (reclaim_valid),
      .ing_buf_reclaim       (reclaim),
      .ing_dem_report_valid  (report_valid),
      .ing_dem_report        (report),
      .ing_dem_used_valid    (used_valid),
      .ing_dem_used          (used),
      .ing_tl_delim_valid    (delim_valid),
      .ing_tl_delim          (delim),
      .ing_csr_event         (counters),
      .csr_ing_cfg_req       ('0),
      .ing_csr_cfg_rsp       (cfg_rsp)
  );

  // BUFFER STAND-IN
  // Every request is answered after one to four cycles with a cell of the preferred bank.
  logic [CELL_W-2:0] next_row_q;
  logic [2:0] answer_wait_q;
  logic request_open_q;
  logic [31:0] random_q;

  function automatic logic [31:0] step(input logic [31:0] value);
    logic [31:0] next;
    next = value ^ (value << 13);
    next = next ^ (next >> 17);
    next = next ^ (next << 5);
    return next;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_row_q <= '0;
      answer_wait_q <= '0;
      request_open_q <= 1'b0;
      cell_rsp_valid <= 1'b0;
      cell_rsp <= '0;
    end else begin
      cell_rsp_valid <= 1'b0;
      if (cell_req_valid && !request_open_q && !cell_rsp_valid) begin
        request_open_q <= 1'b1;
        answer_wait_q  <= 3'(random_q[1:0]);
      end else if (request_open_q && (answer_wait_q != '0)) begin
        answer_wait_q <= answer_wait_q - 3'd1;
      end else if (request_open_q) begin
        request_open_q <= 1'b0;
        cell_rsp_valid <= 1'b1;
        cell_rsp <= '{none: 1'b0, cell_index: {next_row_q, cell_req.bank}};
        next_row_q <= next_row_q + 1'b1;
      end
    end
  end

  // FRAMES
  int unsigned frames_q;
  int unsigned words_left_q;
  int unsigned gap_q;
  logic in_frame_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
      random_q <= 32'h2468_ACE1;
      frames_q <= 0;
      words_left_q <= 0;
      gap_q <= 8;
      in_frame_q <= 1'b0;
      word_valid <= 1'b0;
      word <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      random_q <= step(random_q);
      word_valid <= 1'b0;
      word.sof <= 1'b0;
      word.eof <= 1'b0;
      if (in_frame_q) begin
        word_valid <= 1'b1;
        word.data <= random_q;
        word.eof <= (words_left_q == 1);
        words_left_q <= words_left_q - 1;
        if (words_left_q == 1) begin
          in_frame_q <= 1'b0;
          frames_q <= frames_q + 1;
          // Every eighth gap is long enough for the spare cell to go back.
          gap_q <= (random_q[2:0] == '0) ? IDLE_GAP : int'(random_q[7:3]) + 1;
        end
      end else if (gap_q != 0) begin
        gap_q <= gap_q - 1;
      end else if (frames_q < FRAMES) begin
        in_frame_q <= 1'b1;
        word_valid <= 1'b1;
        word <= '{
            kind: FK_FRAME,
            sof: 1'b1,
            eof: 1'b0,
            last_bytes: 2'd3,
            fcs_error: 1'b0,
            terminal: TERM_W'(random_q[6:0]),
            alloc: ALLOC_W'(random_q[15:7]),
            frame_tag: FRAME_TAG_W'(random_q[17:16]),
            data: random_q
        };
        // 17 to 600 words, so frames of one to nineteen cells
        words_left_q <= 16 + (int'(random_q[31:20]) % (MAX_WORDS - 16));
      end
    end
  end

  // CHECKS
  int unsigned checks;
  int unsigned failures;
  int unsigned linked_q;
  int unsigned firsts_q;
  int unsigned drain_q;
  logic first_bank_seen_q;
  logic last_first_bank_q;
  logic request_seen_q;

  task automatic check(input logic ok, input string what, input longint unsigned expected,
                       input longint unsigned seen);
    checks = checks + 1;
    if (!ok) begin
      failures = failures + 1;
      $display("FAIL cycle %0d: %0s expected %0h seen %0h", now_q, what, expected, seen);
    end
  endtask

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks   = 0;
      failures = 0;
      linked_q <= 0;
      firsts_q <= 0;
      drain_q <= 0;
      first_bank_seen_q <= 1'b0;
      last_first_bank_q <= 1'b0;
      request_seen_q <= 1'b0;
      done <= 1'b0;
      failed <= 1'b0;
    end else begin
      request_seen_q <= cell_req_valid;

      // A linked cell goes to the other bank from the cell it follows, and first cells alternate.
      if (cell_req_valid && !request_seen_q) begin
        if (cell_req.first) begin
          firsts_q <= firsts_q + 1;
          if (first_bank_seen_q) begin
            check(cell_req.bank != last_first_bank_q, "first cell bank alternates",
                  !last_first_bank_q, cell_req.bank);
          end
          first_bank_seen_q <= 1'b1;
          last_first_bank_q <= cell_req.bank;
        end else begin
          linked_q <= linked_q + 1;
          check(cell_req.bank == !cell_req.prev_cell[0], "linked cell bank", !cell_req.prev_cell[0],
                cell_req.bank);
        end
      end

      if ((frames_q == FRAMES) && !in_frame_q && !done) begin
        drain_q <= drain_q + 1;
        if (drain_q == IDLE_GAP) begin
          check(linked_q > FRAMES, "linked requests", FRAMES, linked_q);
          check(firsts_q > FRAMES / 16, "first requests", FRAMES / 16, firsts_q);
          $display(
              "unit-ing-cell-banks: %0d checks, %0d failures, %0d first and %0d linked requests",
              checks, failures, firsts_q, linked_q);
          failed <= (failures != 0) || (checks == 0);
          done   <= 1'b1;
        end
      end
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{desc_valid, desc, row_valid, row, reclaim_valid, reclaim, report_valid,
                            report, used_valid, used, delim_valid, delim, counters, cfg_rsp};

endmodule
