// Burst timeline for one port: map banks, handover, strobes, windows and delimiter checks.
module ask_tl
  import ask_pkg::*;
#(
    parameter int unsigned PORT = 0,
    parameter int unsigned ALLOCS_PER_PORT = 512
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               timer_tl_frame_start,
    input  logic          [ FRAME_CYCLE_W-1:0] timer_tl_frame_cycle,
    input  logic          [    FRAME_NO_W-1:0] timer_tl_frame_number,
    input  port_regs_t                         csr_tl_regs,
    input  logic          [ FRAME_CYCLE_W-1:0] csr_tl_handover_cycle,
    input  logic                               dba_tl_write_valid,
    input  map_write_t                         dba_tl_write,
    input  logic                               dba_tl_done_valid,
    input  map_done_t                          dba_tl_done,
    output logic                               tl_framer_grant_valid,
    input  logic                               tl_framer_grant_ready,
    output logic          [       ALLOC_W-1:0] tl_framer_grant_alloc,
    output logic          [    WORD_POS_W-1:0] tl_framer_grant_start,
    output logic          [ GRANT_WORDS_W-1:0] tl_framer_grant_size,
    output logic                               tl_framer_grant_report_req,
    output logic                               tl_framer_grant_quiet,
    output logic                               tl_framer_grant_last,
    output logic                               tl_framer_grant_fallback,
    output logic                               tl_framer_burst_reset,
    output logic                               tl_framer_burst_window,
    output logic          [        TERM_W-1:0] tl_framer_burst_terminal,
    output logic                               tl_framer_rate_low,
    input  logic                               ing_tl_delim_valid,
    input  delim_event_t                       ing_tl_delim,
    output logic                               tl_dem_charge_valid,
    output charge_event_t                      tl_dem_charge,
    output logic          [TERMS_PER_PORT-1:0] tl_map_suppressed,
    output logic                               tl_csr_pass_late,
    output logic                               tl_csr_delim_fault,
    output logic                               tl_csr_ranging,
    output logic                               tl_csr_drift,
    output logic                               tl_csr_handover_cut,
    input  logic          [               7:0] csr_tl_drift_limit,
    input  tl_pops_t                           csr_tl_pops,
    output tl_queues_t                         tl_csr_queues,
    input  cfg_req_t                           csr_tl_cfg_req,
    output cfg_rsp_t                           tl_csr_cfg_rsp
);

  localparam int unsigned NUM_BANKS = 4;
  localparam int unsigned BANK_W = 2;
  localparam int unsigned ROW_W = (ALLOCS_PER_PORT > 1) ? $clog2(ALLOCS_PER_PORT) : 1;
  localparam int unsigned COUNT_W = MAP_SLOT_W + 1;
  localparam int unsigned LAG_W = 11;
  localparam int unsigned STREAM_DEPTH = 4;
  localparam int unsigned STREAM_PTR_W = 2;
  localparam logic [PORT_W-1:0] PORT_ID = PORT_W'(PORT);
  localparam logic [COUNT_W-1:0] MAX_COUNT = COUNT_W'(ALLOCS_PER_PORT);
  localparam logic [FRAME_CYCLE_W-1:0] LAST_CYCLE = FRAME_CYCLE_W'(FRAME_CYCLES - 1);
  localparam logic [FRAME_CYCLE_W-1:0] ROTATE_CYCLE = FRAME_CYCLE_W'(FRAME_CYCLES - 2);
  localparam logic [FRAME_CYCLE_W-1:0] LATEST_DEADLINE = FRAME_CYCLE_W'(FRAME_CYCLES - 600);
  localparam logic [WORD_POS_W-1:0] MAX_LAG = WORD_POS_W'(1024);

  // Map row as the banks hold it. Terminal and burst_first live in the burst tables.
  typedef struct packed {
    logic [ALLOC_W-1:0] alloc;
    logic [WORD_POS_W-1:0] start;
    logic [GRANT_WORDS_W-1:0] size;
    logic report_req;
  } grant_row_t;

  // Window settings frozen with each map at its deadline
  typedef struct packed {
    logic [OVERHEAD_W-1:0] tolerance;
    logic [OVERHEAD_W-1:0] strobe_offset;
    logic [LAG_W-1:0] report_lag;
  } line_regs_t;

  typedef struct packed {
    logic [ALLOC_W-1:0] alloc;
    logic [WORD_POS_W-1:0] start;
    logic [GRANT_WORDS_W-1:0] size;
    logic report_req;
    logic quiet;
    logic last;
    logic fallback;
  } grant_out_t;

  typedef enum logic [1:0] {
    SEL_FULL = 2'd0,
    SEL_FALLBACK = 2'd1,
    SEL_EMPTY = 2'd2
  } select_e;

  // TIMEBASE
  // Tables and walkers switch one cycle before the frame so that registered
  // outputs for word 0 come from the new map.
  logic                     frame_last;
  logic                     rotate;
  logic [FRAME_CYCLE_W-1:0] ahead_cycle_q;
  logic                     ahead_parity;

  assign frame_last = (timer_tl_frame_cycle == LAST_CYCLE);
  assign rotate = (timer_tl_frame_cycle == ROTATE_CYCLE);
  assign ahead_parity = timer_tl_frame_number[0] ^ frame_last;

  // The walkers' cycle of the next clock is registered to keep the increment
  // off their compare paths. It resets to 1 because the timer restarts at
  // cycle 0 with the same reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_cycle_q <= FRAME_CYCLE_W'(1);
    end else if (rotate) begin
      ahead_cycle_q <= '0;
    end else if (frame_last) begin
      ahead_cycle_q <= FRAME_CYCLE_W'(1);
    end else begin
      ahead_cycle_q <= timer_tl_frame_cycle + FRAME_CYCLE_W'(2);
    end
  end

  // MAP INTAKE
  logic      selected_q;
  logic      write_take;
  logic      done_take;
  logic      write_full;
  logic      write_burst;
  logic      full_done_q;
  logic      fallback_done_q;
  map_done_t full_shape_q;
  map_done_t fallback_shape_q;
  logic      pass_rate_low_q;

  assign write_take = dba_tl_write_valid && (dba_tl_write.port == PORT_ID) && !selected_q &&
      (32'(dba_tl_write.slot) < ALLOCS_PER_PORT);
  assign done_take = dba_tl_done_valid && (dba_tl_done.port == PORT_ID) && !selected_q;
  assign write_full = (dba_tl_write.kind == MAP_FULL);
  assign write_burst = write_take && dba_tl_write.rec.burst_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_done_q <= 1'b0;
      fallback_done_q <= 1'b0;
    end else if (rotate) begin
      full_done_q <= 1'b0;
      fallback_done_q <= 1'b0;
    end else if (done_take) begin
      if (dba_tl_done.kind == MAP_FULL) begin
        full_done_q <= 1'b1;
      end else begin
        fallback_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_shape_q <= '0;
      fallback_shape_q <= '0;
    end else if (done_take) begin
      if (dba_tl_done.kind == MAP_FULL) begin
        full_shape_q <= dba_tl_done;
      end else begin
        fallback_shape_q <= dba_tl_done;
      end
    end
  end

  // An empty map runs at the rate the pass read at its frame start.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_rate_low_q <= 1'b0;
    end else if (timer_tl_frame_start) begin
      pass_rate_low_q <= csr_tl_regs.rate_low;
    end
  end

  // DEADLINE SELECTION
  logic       [FRAME_CYCLE_W-1:0] deadline;
  logic                           select_now;
  select_e                        select_kind;
  select_e                        selected_kind_q;
  map_done_t                      select_shape;
  map_done_t                      chosen_shape_q;
  line_regs_t                     chosen_regs_q;
  logic                           pass_late_q;

  assign deadline = (csr_tl_regs.deadline > LATEST_DEADLINE) ? LATEST_DEADLINE : csr_tl_regs.deadline;
  assign select_now = !selected_q && (timer_tl_frame_cycle >= deadline);

  always_comb begin
    if (full_done_q) begin
      select_kind = SEL_FULL;
      select_shape = full_shape_q;
      select_shape.kind = MAP_FULL;
    end else if (fallback_done_q) begin
      select_kind = SEL_FALLBACK;
      select_shape = fallback_shape_q;
      select_shape.kind = MAP_FALLBACK;
    end else begin
      select_kind = SEL_EMPTY;
      select_shape = '0;
      select_shape.kind = MAP_FALLBACK;
      select_shape.rate_low = pass_rate_low_q;
    end
    select_shape.port = PORT_ID;
    if (select_shape.count > MAX_COUNT) begin
      select_shape.count = MAX_COUNT;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      selected_q <= 1'b0;
      selected_kind_q <= SEL_EMPTY;
      chosen_shape_q <= '0;
      chosen_regs_q <= '0;
    end else if (select_now) begin
      selected_q <= 1'b1;
      selected_kind_q <= select_kind;
      chosen_shape_q <= select_shape;
      chosen_regs_q.tolerance <= csr_tl_regs.window_tolerance;
      chosen_regs_q.strobe_offset <= csr_tl_regs.strobe_offset;
      chosen_regs_q.report_lag <= LAG_W'((csr_tl_regs.report_lag > MAX_LAG) ? MAX_LAG :
                                         csr_tl_regs.report_lag);
    end else if (frame_last) begin
      selected_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_late_q <= 1'b0;
    end else begin
      pass_late_q <= select_now && !full_done_q;
    end
  end

  assign tl_csr_pass_late = pass_late_q;

  // BANK ROLES
  logic [BANK_W-1:0] role_active_q;
  logic [BANK_W-1:0] role_handed_q;
  logic [BANK_W-1:0] role_full_q;
  logic [BANK_W-1:0] role_fallback_q;
  logic [BANK_W-1:0] chosen_bank;
  logic [BANK_W-1:0] other_bank;

  assign chosen_bank = (selected_kind_q == SEL_FALLBACK) ? role_fallback_q : role_full_q;
  assign other_bank  = (selected_kind_q == SEL_FALLBACK) ? role_full_q : role_fallback_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      role_active_q <= BANK_W'(0);
      role_handed_q <= BANK_W'(1);
      role_full_q <= BANK_W'(2);
      role_fallback_q <= BANK_W'(3);
    end else if (rotate) begin
      role_active_q <= role_handed_q;
      role_handed_q <= chosen_bank;
      role_full_q <= role_active_q;
      role_fallback_q <= other_bank;
    end
  end

  // BURST TABLES
  // One entry per terminal, copied from role to role at the rotation.
  logic       [TERMS_PER_PORT-1:0]                 full_valid_q;
  logic       [TERMS_PER_PORT-1:0]                 fallback_valid_q;
  logic       [TERMS_PER_PORT-1:0]                 handed_valid_q;
  logic       [TERMS_PER_PORT-1:0]                 active_valid_q;
  logic       [TERMS_PER_PORT-1:0]                 prev_valid_q;
  logic       [TERMS_PER_PORT-1:0][WORD_POS_W-1:0] full_start_q;
  logic       [TERMS_PER_PORT-1:0][WORD_POS_W-1:0] fallback_start_q;
  logic       [TERMS_PER_PORT-1:0][WORD_POS_W-1:0] handed_start_q;
  logic       [TERMS_PER_PORT-1:0][WORD_POS_W-1:0] active_start_q;
  logic       [TERMS_PER_PORT-1:0][WORD_POS_W-1:0] prev_start_q;
  map_done_t                                       handed_shape_q;
  map_done_t                                       active_shape_q;
  map_done_t                                       prev_shape_q;
  line_regs_t                                      handed_regs_q;
  line_regs_t                                      active_regs_q;
  line_regs_t                                      prev_regs_q;
  logic       [    WORD_POS_W-1:0]                 older_quiet_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_valid_q <= '0;
      fallback_valid_q <= '0;
    end else if (rotate) begin
      full_valid_q <= '0;
      fallback_valid_q <= '0;
    end else if (write_burst) begin
      if (write_full) begin
        full_valid_q[dba_tl_write.rec.terminal] <= 1'b1;
      end else begin
        fallback_valid_q[dba_tl_write.rec.terminal] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_burst && write_full) begin
      full_start_q[dba_tl_write.rec.terminal] <= dba_tl_write.rec.start;
    end
    if (write_burst && !write_full) begin
      fallback_start_q[dba_tl_write.rec.terminal] <= dba_tl_write.rec.start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handed_valid_q <= '0;
      active_valid_q <= '0;
      prev_valid_q <= '0;
      handed_shape_q <= '0;
      active_shape_q <= '0;
      prev_shape_q <= '0;
      handed_regs_q <= '0;
      active_regs_q <= '0;
      prev_regs_q <= '0;
      older_quiet_q <= '0;
    end else if (rotate) begin
      case (selected_kind_q)
        SEL_FULL: handed_valid_q <= full_valid_q;
        SEL_FALLBACK: handed_valid_q <= fallback_valid_q;
        default: handed_valid_q <= '0;
      endcase
      active_valid_q <= handed_valid_q;
      prev_valid_q <= active_valid_q;
      handed_shape_q <= chosen_shape_q;
      active_shape_q <= handed_shape_q;
      prev_shape_q <= active_shape_q;
      handed_regs_q <= chosen_regs_q;
      active_regs_q <= handed_regs_q;
      prev_regs_q <= active_regs_q;
      older_quiet_q <= prev_shape_q.quiet_length;
    end
  end

  always_ff @(posedge clk) begin
    if (rotate) begin
      handed_start_q <= (selected_kind_q == SEL_FALLBACK) ? fallback_start_q : full_start_q;
      active_start_q <= handed_start_q;
      prev_start_q   <= active_start_q;
    end
  end

  // CHARGE STREAM
  logic                            charge_busy_q;
  logic          [      ROW_W-1:0] charge_row_q;
  logic          [      ROW_W-1:0] charge_last_row_q;
  logic          [FRAME_TAG_W-1:0] charge_tag_q;
  logic                            charge_data_q;
  logic                            charge_out_valid_q;
  charge_event_t                   charge_out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_busy_q <= 1'b0;
      charge_row_q <= '0;
      charge_last_row_q <= '0;
      charge_tag_q <= '0;
    end else if (select_now) begin
      charge_busy_q <= (select_shape.count != '0);
      charge_row_q <= '0;
      charge_last_row_q <= ROW_W'(select_shape.count - 1'b1);
      charge_tag_q <= FRAME_TAG_W'(timer_tl_frame_number + 2'd2);
    end else if (charge_busy_q) begin
      charge_row_q <= charge_row_q + 1'b1;
      if (charge_row_q == charge_last_row_q) begin
        charge_busy_q <= 1'b0;
      end
    end
  end

  // HANDOVER STREAM
  // Item 0 is the quiet record, items 1 to count the map rows.
  logic                          handover_start;
  logic                          stream_busy_q;
  logic       [     COUNT_W-1:0] stream_item_q;
  logic       [     COUNT_W-1:0] stream_count_q;
  logic       [      BANK_W-1:0] stream_bank_q;
  logic       [  WORD_POS_W-1:0] stream_quiet_q;
  logic                          stream_fallback_q;
  logic                          stream_issue;
  logic                          stream_read;
  logic       [       ROW_W-1:0] stream_row;
  logic                          inflight_q;
  logic                          inflight_quiet_q;
  logic                          inflight_last_q;
  logic                          inflight_fallback_q;
  logic       [      BANK_W-1:0] inflight_bank_q;
  logic       [  WORD_POS_W-1:0] inflight_size_q;
  grant_out_t                    stream_fifo_q       [STREAM_DEPTH];
  logic       [STREAM_PTR_W-1:0] stream_wr_q;
  logic       [STREAM_PTR_W-1:0] stream_rd_q;
  logic       [  STREAM_PTR_W:0] stream_fill_q;
  logic                          stream_push;
  logic                          stream_pop;
  grant_out_t                    stream_entry;

  assign handover_start = (timer_tl_frame_cycle == csr_tl_handover_cycle);
  assign stream_issue = stream_busy_q &&
      ((stream_fill_q + {{STREAM_PTR_W{1'b0}}, inflight_q}) < (STREAM_PTR_W + 1)'(STREAM_DEPTH));
  assign stream_read = stream_issue && (stream_item_q != '0);
  assign stream_row = ROW_W'(stream_item_q - 1'b1);

  // A handover still running when the next one starts, or when its bank goes
  // back to the pass, is cut. Records already read still drain ahead of the
  // next map, and none of them is marked last.
  logic stream_finishing;
  logic stream_cut;
  logic handover_cut_q;

  assign stream_finishing = stream_issue && (stream_item_q == stream_count_q);
  assign stream_cut = stream_busy_q && !stream_finishing &&
      (handover_start || (rotate && (stream_bank_q == role_active_q)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handover_cut_q <= 1'b0;
    end else begin
      handover_cut_q <= stream_cut;
    end
  end

  assign tl_csr_handover_cut = handover_cut_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_busy_q <= 1'b0;
      stream_item_q <= '0;
      stream_count_q <= '0;
      stream_bank_q <= '0;
      stream_quiet_q <= '0;
      stream_fallback_q <= 1'b0;
    end else if (handover_start) begin
      stream_busy_q <= 1'b1;
      stream_item_q <= '0;
      stream_count_q <= frame_last ? active_shape_q.count : handed_shape_q.count;
      stream_bank_q <= frame_last ? role_active_q : role_handed_q;
      stream_quiet_q <= frame_last ? active_shape_q.quiet_length : handed_shape_q.quiet_length;
      stream_fallback_q <= frame_last ? (active_shape_q.kind == MAP_FALLBACK) :
                                        (handed_shape_q.kind == MAP_FALLBACK);
    end else if (rotate && (stream_bank_q == role_active_q)) begin
      stream_busy_q <= 1'b0;
    end else if (stream_issue) begin
      stream_item_q <= stream_item_q + 1'b1;
      if (stream_item_q == stream_count_q) begin
        stream_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= 1'b0;
      inflight_quiet_q <= 1'b0;
      inflight_last_q <= 1'b0;
      inflight_fallback_q <= 1'b0;
      inflight_bank_q <= '0;
      inflight_size_q <= '0;
    end else begin
      inflight_q <= stream_issue;
      if (stream_issue) begin
        inflight_quiet_q <= (stream_item_q == '0);
        inflight_last_q <= (stream_item_q == stream_count_q);
        inflight_fallback_q <= stream_fallback_q;
        inflight_bank_q <= stream_bank_q;
        inflight_size_q <= stream_quiet_q;
      end
    end
  end

  // MAP BANKS
  logic       [NUM_BANKS-1:0] bank_write;
  logic       [NUM_BANKS-1:0] bank_charge;
  logic       [NUM_BANKS-1:0] bank_stream;
  logic       [NUM_BANKS-1:0] bank_en;
  logic       [    ROW_W-1:0] bank_addr   [NUM_BANKS];
  grant_row_t                 bank_rdata  [NUM_BANKS];
  grant_row_t                 write_row;
  logic       [   BANK_W-1:0] write_bank;

  assign write_bank = write_full ? role_full_q : role_fallback_q;
  assign write_row = '{
          alloc: dba_tl_write.rec.alloc,
          start: dba_tl_write.rec.start,
          size: dba_tl_write.rec.size,
          report_req: dba_tl_write.rec.report_req
      };

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    assign bank_write[b] = write_take && (write_bank == BANK_W'(b));
    assign bank_charge[b] = charge_busy_q && (chosen_bank == BANK_W'(b));
    assign bank_stream[b] = stream_read && (stream_bank_q == BANK_W'(b));
    assign bank_en[b] = bank_write[b] || bank_charge[b] || bank_stream[b];

    always_comb begin
      if (bank_write[b]) begin
        bank_addr[b] = ROW_W'(dba_tl_write.slot);
      end else if (bank_charge[b]) begin
        bank_addr[b] = charge_row_q;
      end else begin
        bank_addr[b] = stream_row;
      end
    end

    ask_ram_1p #(
        .WIDTH($bits(grant_row_t)),
        .DEPTH(ALLOCS_PER_PORT)
    ) u_ram (
        .clk  (clk),
        .en   (bank_en[b]),
        .we   (bank_write[b]),
        .addr (bank_addr[b]),
        .wdata(write_row),
        .rdata(bank_rdata[b])
    );
  end

  // CHARGE OUTPUT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_data_q <= 1'b0;
      charge_out_valid_q <= 1'b0;
    end else begin
      charge_data_q <= charge_busy_q;
      charge_out_valid_q <= charge_data_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_out_q <= '0;
    end else if (charge_data_q) begin
      charge_out_q.alloc <= bank_rdata[chosen_bank].alloc;
      charge_out_q.frame_tag <= charge_tag_q;
      charge_out_q.report_req <= bank_rdata[chosen_bank].report_req;
      charge_out_q.words <= bank_rdata[chosen_bank].size;
    end
  end

  assign tl_dem_charge_valid = charge_out_valid_q;
  assign tl_dem_charge = charge_out_q;

  // HANDOVER FIFO
  assign stream_push = inflight_q;
  assign stream_pop = tl_framer_grant_valid && tl_framer_grant_ready;

  always_comb begin
    if (inflight_quiet_q) begin
      stream_entry.alloc = '0;
      stream_entry.start = '0;
      stream_entry.size = inflight_size_q;
      stream_entry.report_req = 1'b0;
    end else begin
      stream_entry.alloc = bank_rdata[inflight_bank_q].alloc;
      stream_entry.start = bank_rdata[inflight_bank_q].start;
      stream_entry.size = bank_rdata[inflight_bank_q].size;
      stream_entry.report_req = bank_rdata[inflight_bank_q].report_req;
    end
    stream_entry.quiet = inflight_quiet_q;
    stream_entry.last = inflight_last_q;
    stream_entry.fallback = inflight_fallback_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_wr_q   <= '0;
      stream_rd_q   <= '0;
      stream_fill_q <= '0;
    end else begin
      if (stream_push) begin
        stream_wr_q <= stream_wr_q + 1'b1;
      end
      if (stream_pop) begin
        stream_rd_q <= stream_rd_q + 1'b1;
      end
      if (stream_push && !stream_pop) begin
        stream_fill_q <= stream_fill_q + 1'b1;
      end else if (stream_pop && !stream_push) begin
        stream_fill_q <= stream_fill_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stream_push) begin
      stream_fifo_q[stream_wr_q] <= stream_entry;
    end
  end

  assign tl_framer_grant_valid = (stream_fill_q != '0);
  assign tl_framer_grant_alloc = stream_fifo_q[stream_rd_q].alloc;
  assign tl_framer_grant_start = stream_fifo_q[stream_rd_q].start;
  assign tl_framer_grant_size = stream_fifo_q[stream_rd_q].size;
  assign tl_framer_grant_report_req = stream_fifo_q[stream_rd_q].report_req;
  assign tl_framer_grant_quiet = stream_fifo_q[stream_rd_q].quiet;
  assign tl_framer_grant_last = stream_fifo_q[stream_rd_q].last;
  assign tl_framer_grant_fallback = stream_fifo_q[stream_rd_q].fallback;

  // STROBES AND WINDOWS
  // The timeline also finds the first three bursts of the handed-over map,
  // where both walkers of the new frame start.
  logic                  handed_first_valid;
  logic [    TERM_W-1:0] handed_first_terminal;
  logic [WORD_POS_W-1:0] handed_first_start;
  logic                  handed_second_valid;
  logic [    TERM_W-1:0] handed_second_terminal;
  logic [WORD_POS_W-1:0] handed_second_start;
  logic                  handed_third_valid;
  logic [    TERM_W-1:0] handed_third_terminal;

  ask_tl_timeline u_timeline (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .tl_line_ahead_cycle     (ahead_cycle_q),
      .tl_line_rotate          (rotate),
      .active_valid            (active_valid_q),
      .active_start            (active_start_q),
      .active_rate_low         (active_shape_q.rate_low),
      .active_overhead         (active_shape_q.overhead),
      .active_delimiter_words  (active_shape_q.delimiter_words),
      .active_tolerance        (active_regs_q.tolerance),
      .active_strobe_offset    (active_regs_q.strobe_offset),
      .handed_valid            (handed_valid_q),
      .handed_start            (handed_start_q),
      .handed_delimiter_words  (handed_shape_q.delimiter_words),
      .handed_tolerance        (handed_regs_q.tolerance),
      .handed_first_valid      (handed_first_valid),
      .handed_first_terminal   (handed_first_terminal),
      .handed_first_start      (handed_first_start),
      .handed_second_valid     (handed_second_valid),
      .handed_second_terminal  (handed_second_terminal),
      .handed_second_start     (handed_second_start),
      .handed_third_valid      (handed_third_valid),
      .handed_third_terminal   (handed_third_terminal),
      .tl_framer_burst_reset   (tl_framer_burst_reset),
      .tl_framer_burst_window  (tl_framer_burst_window),
      .tl_framer_burst_terminal(tl_framer_burst_terminal),
      .tl_framer_rate_low      (tl_framer_rate_low)
  );

  // DELIMITER CHECKS
  logic     [        TERM_W-1:0] due_older_terminal;
  logic     [        TERM_W-1:0] due_newer_terminal;
  logic                          outcome_older_valid;
  logic     [        TERM_W-1:0] outcome_older_terminal;
  outcome_e                      outcome_older;
  logic     [DRIFT_OFFSET_W-1:0] outcome_older_offset;
  logic     [ DRIFT_FRAME_W-1:0] outcome_older_frame;
  logic                          outcome_newer_valid;
  logic     [        TERM_W-1:0] outcome_newer_terminal;
  outcome_e                      outcome_newer;
  logic     [DRIFT_OFFSET_W-1:0] outcome_newer_offset;
  logic     [ DRIFT_FRAME_W-1:0] outcome_newer_frame;

  ask_tl_delim u_delim (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .tl_delim_frame_tag    (timer_tl_frame_number[FRAME_TAG_W-1:0]),
      .tl_delim_frame_number (timer_tl_frame_number[RANGING_FRAME_W-1:0]),
      .tl_delim_frame_last   (frame_last),
      .tl_delim_ahead_cycle  (ahead_cycle_q),
      .tl_delim_ahead_parity (ahead_parity),
      .tl_delim_rotate       (rotate),
      .active_valid          (active_valid_q),
      .active_start          (active_start_q),
      .active_rate_low       (active_shape_q.rate_low),
      .active_quiet_length   (active_shape_q.quiet_length),
      .active_delimiter_words(active_shape_q.delimiter_words),
      .active_tolerance      (active_regs_q.tolerance),
      .active_report_lag     (active_regs_q.report_lag),
      .prev_valid            (prev_valid_q),
      .prev_start            (prev_start_q),
      .prev_rate_low         (prev_shape_q.rate_low),
      .prev_quiet_length     (prev_shape_q.quiet_length),
      .prev_delimiter_words  (prev_shape_q.delimiter_words),
      .prev_tolerance        (prev_regs_q.tolerance),
      .prev_report_lag       (prev_regs_q.report_lag),
      .older_quiet_length    (older_quiet_q),
      .handed_first_valid    (handed_first_valid),
      .handed_first_terminal (handed_first_terminal),
      .handed_first_start    (handed_first_start),
      .handed_second_valid   (handed_second_valid),
      .handed_second_terminal(handed_second_terminal),
      .handed_second_start   (handed_second_start),
      .handed_third_valid    (handed_third_valid),
      .handed_third_terminal (handed_third_terminal),
      .ing_tl_delim_valid    (ing_tl_delim_valid),
      .ing_tl_delim          (ing_tl_delim),
      .tl_csr_ranging        (tl_csr_ranging),
      .csr_tl_ranging_pop    (csr_tl_pops.ranging),
      .tl_csr_ranging_event  (tl_csr_queues.ranging),
      .tl_csr_ranging_status (tl_csr_queues.ranging_status),
      .due_older_terminal    (due_older_terminal),
      .due_newer_terminal    (due_newer_terminal),
      .outcome_older_valid   (outcome_older_valid),
      .outcome_older_terminal(outcome_older_terminal),
      .outcome_older         (outcome_older),
      .outcome_older_offset  (outcome_older_offset),
      .outcome_older_frame   (outcome_older_frame),
      .outcome_newer_valid   (outcome_newer_valid),
      .outcome_newer_terminal(outcome_newer_terminal),
      .outcome_newer         (outcome_newer),
      .outcome_newer_offset  (outcome_newer_offset),
      .outcome_newer_frame   (outcome_newer_frame)
  );

  // TERMINAL ROWS
  ask_tl_terminal #(
      .PORT(PORT)
  ) u_terminal (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .csr_tl_fault_limit    (csr_tl_regs.fault_limit),
      .csr_tl_drift_limit    (csr_tl_drift_limit),
      .due_older_terminal    (due_older_terminal),
      .due_newer_terminal    (due_newer_terminal),
      .outcome_older_valid   (outcome_older_valid),
      .outcome_older_terminal(outcome_older_terminal),
      .outcome_older         (outcome_older),
      .outcome_older_offset  (outcome_older_offset),
      .outcome_older_frame   (outcome_older_frame),
      .outcome_newer_valid   (outcome_newer_valid),
      .outcome_newer_terminal(outcome_newer_terminal),
      .outcome_newer         (outcome_newer),
      .outcome_newer_offset  (outcome_newer_offset),
      .outcome_newer_frame   (outcome_newer_frame),
      .tl_map_suppressed     (tl_map_suppressed),
      .tl_csr_delim_fault    (tl_csr_delim_fault),
      .tl_csr_drift          (tl_csr_drift),
      .csr_tl_drift_pop      (csr_tl_pops.drift),
      .tl_csr_drift_event    (tl_csr_queues.drift),
      .tl_csr_drift_status   (tl_csr_queues.drift_status),
      .csr_tl_cfg_req        (csr_tl_cfg_req),
      .tl_csr_cfg_rsp        (tl_csr_cfg_rsp)
  );

  // UNUSED FIELDS
  logic unused_fields;
  assign unused_fields = ^{
      csr_tl_regs.enable,
      csr_tl_regs.max_length,
      csr_tl_regs.guard_words,
      csr_tl_regs.preamble_words,
      csr_tl_regs.delimiter_words,
      csr_tl_regs.quiet_period_log,
      csr_tl_regs.quiet_phase,
      csr_tl_regs.quiet_length,
      csr_tl_regs.encap_words,
      csr_tl_regs.idle_words,
      prev_shape_q.port,
      prev_shape_q.kind,
      prev_shape_q.count,
      prev_shape_q.overhead,
      prev_regs_q.strobe_offset
  };

endmodule
