// Grant store, terminal totals, burst placement and map record writes.
module ask_dba_place
  import ask_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned ALLOCS_PER_PORT = 512,
    parameter int unsigned NUM_TERMS = TERMS_PER_PORT,
    localparam int unsigned ALLOC_IDX_W = $clog2(ALLOCS_PER_PORT),
    localparam int unsigned TERM_IDX_W = $clog2(NUM_TERMS),
    localparam int unsigned OH_W = OVERHEAD_W + 2,
    localparam int unsigned RECORDS_W = MAP_SLOT_W + 1
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic       [       PORT_W-1:0] dba_place_port,
    input  map_kind_e                      dba_place_kind,
    input  logic       [         OH_W-1:0] dba_place_overhead,
    input  logic       [   WORD_POS_W-1:0] dba_place_quiet_words,
    input  logic                           dba_place_clear_start,
    input  logic                           dba_place_grant_valid_g3,
    input  logic       [  ALLOC_IDX_W-1:0] dba_place_grant_alloc_g3,
    input  logic       [       TERM_W-1:0] dba_place_grant_terminal_g3,
    input  logic                           dba_place_grant_report_req_g3,
    input  logic       [GRANT_WORDS_W-1:0] dba_place_grant_size_g3,
    input  logic                           dba_place_grant_extend_g3,
    input  logic       [GRANT_WORDS_W-1:0] dba_place_grant_extra_g3,
    input  logic                           dba_place_scan_start,
    input  logic                           dba_place_record_start,
    output logic                           place_dba_busy,
    output logic       [    RECORDS_W-1:0] place_dba_records,
    output logic                           dba_tl_write_valid,
    output map_write_t                     dba_tl_write
);

  localparam int unsigned GRANT_ROWS = NUM_PORTS * ALLOCS_PER_PORT;
  localparam int unsigned GRANT_ADDR_W = $clog2(GRANT_ROWS);
  localparam int unsigned TOTAL_ROWS = NUM_PORTS * NUM_TERMS;
  localparam int unsigned TOTAL_ADDR_W = $clog2(TOTAL_ROWS);
  localparam int unsigned ALLOC_COUNT_W = ALLOC_IDX_W + 1;
  localparam int unsigned TERM_COUNT_W = TERM_IDX_W + 1;
  localparam int unsigned START_W = WORD_POS_W + 1;

  typedef struct packed {
    logic [TERM_W-1:0] terminal;
    logic report_req;
    logic [GRANT_WORDS_W-1:0] size;
  } grant_row_t;

  typedef struct packed {
    logic [GRANT_WORDS_W-1:0] words;
    logic [RECORDS_W-1:0] records;
  } total_row_t;

  typedef struct packed {
    logic first;  // no grant of the burst placed yet
    logic [WORD_POS_W-1:0] word;
    logic [MAP_SLOT_W-1:0] slot;
  } cursor_row_t;

  // GRANT STORE
  logic grant_ram_en;
  logic [GRANT_ADDR_W-1:0] grant_ram_addr;
  grant_row_t grant_ram_wdata;
  grant_row_t grant_ram_rdata;
  logic record_read_valid_r0;
  logic [ALLOC_IDX_W-1:0] record_alloc_r0;

  assign grant_ram_en = dba_place_grant_valid_g3 || record_read_valid_r0;
  assign grant_ram_addr = dba_place_grant_valid_g3 ?
      GRANT_ADDR_W'({dba_place_port, dba_place_grant_alloc_g3}) :
      GRANT_ADDR_W'({dba_place_port, record_alloc_r0});
  assign grant_ram_wdata = '{
          terminal: dba_place_grant_terminal_g3,
          report_req: dba_place_grant_report_req_g3,
          size: dba_place_grant_size_g3
      };

  ask_ram_1p #(
      .WIDTH($bits(grant_row_t)),
      .DEPTH(GRANT_ROWS)
  ) u_grant_ram (
      .clk  (clk),
      .en   (grant_ram_en),
      .we   (dba_place_grant_valid_g3),
      .addr (grant_ram_addr),
      .wdata(grant_ram_wdata),
      .rdata(grant_ram_rdata)
  );

  // TERMINAL TOTALS
  logic total_ram_ren;
  logic [TOTAL_ADDR_W-1:0] total_ram_raddr;
  total_row_t total_ram_rdata;
  logic total_ram_wen;
  logic [TOTAL_ADDR_W-1:0] total_ram_waddr;
  total_row_t total_ram_wdata;

  ask_ram_2p #(
      .WIDTH($bits(total_row_t)),
      .DEPTH(TOTAL_ROWS)
  ) u_total_ram (
      .clk  (clk),
      .ren  (total_ram_ren),
      .raddr(total_ram_raddr),
      .rdata(total_ram_rdata),
      .wen  (total_ram_wen),
      .waddr(total_ram_waddr),
      .wdata(total_ram_wdata)
  );

  // Clear walk over the port's totals
  logic clear_active_q;
  logic [TERM_IDX_W-1:0] clear_terminal_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_active_q   <= 1'b0;
      clear_terminal_q <= '0;
    end else if (dba_place_clear_start) begin
      clear_active_q   <= 1'b1;
      clear_terminal_q <= '0;
    end else if (clear_active_q) begin
      clear_terminal_q <= clear_terminal_q + 1'b1;
      if (clear_terminal_q == TERM_IDX_W'(NUM_TERMS - 1)) begin
        clear_active_q <= 1'b0;
      end
    end
  end

  // Accumulate granted words and records per terminal
  logic accumulate_valid_a0;
  logic accumulate_valid_a1;
  logic [TOTAL_ADDR_W-1:0] accumulate_addr_a1;
  logic [GRANT_WORDS_W-1:0] accumulate_size_a1;
  logic accumulate_record_a1;
  total_row_t accumulate_base_a1;
  total_row_t accumulate_sum_a1;
  logic total_written_q;
  logic [TOTAL_ADDR_W-1:0] total_written_addr_q;
  total_row_t total_written_row_q;
  logic [TERM_IDX_W-1:0] grant_terminal_g3;

  assign accumulate_valid_a0 = dba_place_grant_valid_g3 && (dba_place_grant_size_g3 != '0);
  assign grant_terminal_g3   = dba_place_grant_terminal_g3[TERM_IDX_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accumulate_valid_a1 <= 1'b0;
    end else begin
      accumulate_valid_a1 <= accumulate_valid_a0;
    end
  end

  always_ff @(posedge clk) begin
    if (accumulate_valid_a0) begin
      accumulate_addr_a1 <= TOTAL_ADDR_W'({dba_place_port, grant_terminal_g3});
      accumulate_size_a1 <= dba_place_grant_extend_g3 ? dba_place_grant_extra_g3 :
          dba_place_grant_size_g3;
      accumulate_record_a1 <= !dba_place_grant_extend_g3;
    end
  end

  // An extension adds its extra words to a grant already counted, so it adds
  // no record. A row written in the previous cycle is still old in the RAM
  // read data.
  assign accumulate_base_a1 = (total_written_q && (total_written_addr_q == accumulate_addr_a1)) ?
      total_written_row_q : total_ram_rdata;
  assign accumulate_sum_a1 = '{
          words: accumulate_base_a1.words + accumulate_size_a1,
          records: accumulate_base_a1.records + RECORDS_W'(accumulate_record_a1)
      };

  // Scan reads share the read port
  logic scan_read_valid_c0;
  logic [TERM_IDX_W-1:0] scan_terminal_c0;

  assign total_ram_ren = accumulate_valid_a0 || scan_read_valid_c0;
  assign total_ram_raddr = accumulate_valid_a0 ?
      TOTAL_ADDR_W'({dba_place_port, grant_terminal_g3}) :
      TOTAL_ADDR_W'({dba_place_port, scan_terminal_c0});
  assign total_ram_wen = clear_active_q || accumulate_valid_a1;
  assign total_ram_waddr = clear_active_q ?
      TOTAL_ADDR_W'({dba_place_port, clear_terminal_q}) : accumulate_addr_a1;
  assign total_ram_wdata = clear_active_q ? '0 : accumulate_sum_a1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_written_q <= 1'b0;
    end else begin
      total_written_q <= total_ram_wen;
    end
  end

  always_ff @(posedge clk) begin
    if (total_ram_wen) begin
      total_written_addr_q <= total_ram_waddr;
      total_written_row_q  <= total_ram_wdata;
    end
  end

  // TERMINAL SCAN
  logic scan_active_q;
  logic [TERM_COUNT_W-1:0] scan_count_q;
  logic scan_valid_c1;
  logic scan_valid_c2;
  total_row_t scan_total_c2;
  logic [TERM_IDX_W-1:0] scan_terminal_c1;
  logic [TERM_IDX_W-1:0] scan_terminal_c2;
  logic [START_W-1:0] burst_start_q;
  logic [RECORDS_W-1:0] slot_base_q;
  logic scan_place_c2;

  assign scan_read_valid_c0 = scan_active_q && !scan_count_q[TERM_IDX_W];
  assign scan_terminal_c0   = scan_count_q[TERM_IDX_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_active_q <= 1'b0;
      scan_count_q  <= '0;
      scan_valid_c1 <= 1'b0;
      scan_valid_c2 <= 1'b0;
    end else begin
      if (dba_place_scan_start) begin
        scan_active_q <= 1'b1;
        scan_count_q  <= '0;
      end else if (scan_read_valid_c0) begin
        scan_count_q <= scan_count_q + 1'b1;
      end else if (scan_active_q && !scan_valid_c1 && !scan_valid_c2) begin
        scan_active_q <= 1'b0;
      end
      scan_valid_c1 <= scan_read_valid_c0;
      scan_valid_c2 <= scan_valid_c1;
    end
  end

  always_ff @(posedge clk) begin
    if (scan_read_valid_c0) begin
      scan_terminal_c1 <= scan_terminal_c0;
    end
    if (scan_valid_c1) begin
      scan_terminal_c2 <= scan_terminal_c1;
      scan_total_c2 <= total_ram_rdata;
    end
  end

  // Bursts follow in terminal order from the end of the quiet window
  assign scan_place_c2 = scan_valid_c2 && (scan_total_c2.words != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_start_q <= '0;
      slot_base_q   <= '0;
    end else if (dba_place_scan_start) begin
      burst_start_q <= START_W'(dba_place_quiet_words);
      slot_base_q   <= '0;
    end else if (scan_place_c2) begin
      burst_start_q <= burst_start_q + START_W'(dba_place_overhead) + START_W'(scan_total_c2.words);
      slot_base_q <= slot_base_q + scan_total_c2.records;
    end
  end

  assign place_dba_records = slot_base_q;

  // CURSORS PER TERMINAL
  logic cursor_ren;
  logic [TERM_IDX_W-1:0] cursor_raddr;
  cursor_row_t cursor_rdata;
  logic cursor_wen;
  logic [TERM_IDX_W-1:0] cursor_waddr;
  cursor_row_t cursor_wdata;
  logic record_place_r2;
  logic record_place_r3;
  logic [TERM_W-1:0] record_terminal_r2;
  logic [TERM_W-1:0] record_terminal_r3;
  logic [ALLOC_IDX_W-1:0] record_alloc_r3;
  logic record_report_req_r3;
  logic [GRANT_WORDS_W-1:0] record_size_r3;
  cursor_row_t cursor_now_r3;
  cursor_row_t cursor_next_r3;
  logic cursor_written_q;
  logic [TERM_IDX_W-1:0] cursor_written_addr_q;
  cursor_row_t cursor_written_row_q;

  ask_ram_2p #(
      .WIDTH($bits(cursor_row_t)),
      .DEPTH(NUM_TERMS)
  ) u_cursor_ram (
      .clk  (clk),
      .ren  (cursor_ren),
      .raddr(cursor_raddr),
      .rdata(cursor_rdata),
      .wen  (cursor_wen),
      .waddr(cursor_waddr),
      .wdata(cursor_wdata)
  );

  assign cursor_ren = record_place_r2;
  assign cursor_raddr = record_terminal_r2[TERM_IDX_W-1:0];
  assign cursor_wen = scan_place_c2 || record_place_r3;
  assign cursor_waddr = scan_place_c2 ? scan_terminal_c2 : record_terminal_r3[TERM_IDX_W-1:0];
  assign cursor_wdata = scan_place_c2 ?
      '{
          first: 1'b1,
          word: WORD_POS_W'(burst_start_q + START_W'(dba_place_overhead)),
          slot: MAP_SLOT_W'(slot_base_q)
      }
      : cursor_next_r3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cursor_written_q <= 1'b0;
    end else begin
      cursor_written_q <= cursor_wen;
    end
  end

  always_ff @(posedge clk) begin
    if (cursor_wen) begin
      cursor_written_addr_q <= cursor_waddr;
      cursor_written_row_q  <= cursor_wdata;
    end
  end

  // RECORD SWEEP
  logic record_active_q;
  logic [ALLOC_COUNT_W-1:0] record_count_q;
  logic record_valid_r1;
  logic record_valid_r2;
  logic [ALLOC_IDX_W-1:0] record_alloc_r1;
  logic [ALLOC_IDX_W-1:0] record_alloc_r2;
  grant_row_t record_row_r2;

  assign record_read_valid_r0 = record_active_q && !record_count_q[ALLOC_IDX_W];
  assign record_alloc_r0 = record_count_q[ALLOC_IDX_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_active_q <= 1'b0;
      record_count_q  <= '0;
      record_valid_r1 <= 1'b0;
      record_valid_r2 <= 1'b0;
      record_place_r3 <= 1'b0;
    end else begin
      if (dba_place_record_start) begin
        record_active_q <= 1'b1;
        record_count_q  <= '0;
      end else if (record_read_valid_r0) begin
        record_count_q <= record_count_q + 1'b1;
      end else if (record_active_q && !record_valid_r1 && !record_valid_r2 && !record_place_r3) begin
        record_active_q <= 1'b0;
      end
      record_valid_r1 <= record_read_valid_r0;
      record_valid_r2 <= record_valid_r1;
      record_place_r3 <= record_place_r2;
    end
  end

  always_ff @(posedge clk) begin
    if (record_read_valid_r0) begin
      record_alloc_r1 <= record_alloc_r0;
    end
    if (record_valid_r1) begin
      record_alloc_r2 <= record_alloc_r1;
      record_row_r2   <= grant_ram_rdata;
    end
    if (record_place_r2) begin
      record_terminal_r3 <= record_terminal_r2;
      record_alloc_r3 <= record_alloc_r2;
      record_report_req_r3 <= record_row_r2.report_req;
      record_size_r3 <= record_row_r2.size;
    end
  end

  assign record_place_r2 = record_valid_r2 && (record_row_r2.size != '0);
  assign record_terminal_r2 = record_row_r2.terminal;

  // Grants of a terminal come in index order, each placed after the last
  assign cursor_now_r3 = (cursor_written_q &&
      (cursor_written_addr_q == record_terminal_r3[TERM_IDX_W-1:0])) ?
      cursor_written_row_q : cursor_rdata;
  assign cursor_next_r3 = '{
          first: 1'b0,
          word: cursor_now_r3.word + record_size_r3,
          slot: cursor_now_r3.slot + 1'b1
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dba_tl_write_valid <= 1'b0;
    end else begin
      dba_tl_write_valid <= record_place_r3;
    end
  end

  always_ff @(posedge clk) begin
    if (record_place_r3) begin
      dba_tl_write <= '{
          port: dba_place_port,
          kind: dba_place_kind,
          slot: cursor_now_r3.slot,
          rec: '{
              burst_first: cursor_now_r3.first,
              terminal: record_terminal_r3,
              alloc: ALLOC_W'(record_alloc_r3),
              start: cursor_now_r3.word,
              size: record_size_r3,
              report_req: record_report_req_r3
          }
      };
    end
  end

  assign place_dba_busy = clear_active_q || accumulate_valid_a1 || scan_active_q || record_active_q;

endmodule
