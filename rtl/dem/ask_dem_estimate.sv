// Traffic-monitoring estimate of one port: used words per frame tag, steps and estimates.
module ask_dem_estimate
  import ask_pkg::*;
#(
    parameter int unsigned ALLOCS_PER_PORT = 512,
    localparam int unsigned ROW_W = (ALLOCS_PER_PORT > 1) ? $clog2(ALLOCS_PER_PORT) : 1,
    localparam int unsigned HISTORY = 5
) (
    input logic clk,
    input logic rst_n,

    // TIMEBASE AND RESET WALK
    input logic                  timer_estimate_frame_start,
    input logic [FRAME_NO_W-1:0] timer_estimate_frame_number,
    input logic                  bank_estimate_walk_valid,
    input logic [     ROW_W-1:0] bank_estimate_walk_row,
    input logic                  bank_estimate_init_done,

    // USED WORDS AND IDLE COUNT
    input logic                            ing_estimate_used_valid,
    input used_event_t                     ing_estimate_used,
    input logic        [GRANT_WORDS_W-1:0] csr_estimate_idle_words,

    // MONITOR STEP FROM THE PROFILE SNOOP
    input logic                     bank_estimate_step_valid,
    input logic [      ALLOC_W-1:0] bank_estimate_step_alloc,
    input logic [GRANT_WORDS_W-1:0] bank_estimate_step,

    // READ, WITH THE CHARGE HISTORY ONE CYCLE LATER
    input logic bank_estimate_read_valid,
    input logic bank_estimate_read_pass,
    input logic bank_estimate_read_update,  // enabled monitoring ID
    input logic [ROW_W-1:0] bank_estimate_read_row,
    input logic [FRAME_NO_W-1:0] bank_estimate_last_frame_s1,
    input logic [HISTORY-1:0][GRANT_WORDS_W-1:0] bank_estimate_granted_s1,
    output logic [DEMAND_W-1:0] estimate_bank_estimate_s1
);

  localparam int unsigned STAMP_W = 6;  // used words carry frame bits 7:2
  localparam int unsigned USED_SLOTS = 4;  // used words kept per frame tag

  // Used words of one frame.
  typedef struct packed {
    logic [STAMP_W-1:0] stamp;
    logic [GRANT_WORDS_W-1:0] words;
  } used_row_t;

  localparam int unsigned USED_ROW_W = $bits(used_row_t);

  // IDLE WORDS, TAKEN AT FRAME START WITH THE PASS
  logic [GRANT_WORDS_W-1:0] idle_words_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_words_q <= '0;
    end else if (timer_estimate_frame_start) begin
      idle_words_q <= csr_estimate_idle_words;
    end
  end

  // USED STAGE 0, FRAME OF THE EVENT
  // Words count for frame f when their framer word arrives in frame f or f + 1. Later events
  // for f are dropped, so slot f mod 4 is never written while the pass of f + 2 reads it. An
  // event pulsed at frame start belongs to the frame before and is written in cycle 1, ahead
  // of the first read.
  localparam int unsigned EVENT_FRAME_W = FRAME_TAG_W + STAMP_W;

  logic used_accept_s0;
  logic [ROW_W-1:0] used_row_s0;
  logic [EVENT_FRAME_W-1:0] used_event_frame_s0;
  logic [FRAME_TAG_W-1:0] used_lag_s0;
  logic [STAMP_W-1:0] used_stamp_s0;

  assign used_event_frame_s0 = timer_estimate_frame_number[EVENT_FRAME_W-1:0] -
      EVENT_FRAME_W'(timer_estimate_frame_start);
  assign used_lag_s0 = FRAME_TAG_W'(used_event_frame_s0[FRAME_TAG_W-1:0] -
                                    ing_estimate_used.frame_tag);
  assign used_stamp_s0 = used_event_frame_s0[FRAME_TAG_W+:STAMP_W] -
      STAMP_W'(used_event_frame_s0[FRAME_TAG_W-1:0] < used_lag_s0);
  assign used_accept_s0 = ing_estimate_used_valid && bank_estimate_init_done &&
      (32'(ing_estimate_used.alloc) < ALLOCS_PER_PORT) && (used_lag_s0 <= FRAME_TAG_W'(1));
  assign used_row_s0 = ROW_W'(ing_estimate_used.alloc);

  // USED STAGE 1, ADD
  logic used_valid_s1;
  logic [ROW_W-1:0] used_row_s1;
  logic [FRAME_TAG_W-1:0] used_slot_s1;
  logic [STAMP_W-1:0] used_stamp_s1;
  logic [GRANT_WORDS_W-1:0] used_words_s1;
  used_row_t [USED_SLOTS-1:0] used_rdata_s1;
  used_row_t used_old_s1;
  used_row_t used_sum_s1;
  logic [GRANT_WORDS_W:0] used_total_s1;
  logic used_last_valid_q;
  logic [ROW_W-1:0] used_last_row_q;
  logic [FRAME_TAG_W-1:0] used_last_slot_q;
  used_row_t used_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_valid_s1 <= 1'b0;
      used_last_valid_q <= 1'b0;
    end else begin
      used_valid_s1 <= used_accept_s0;
      used_last_valid_q <= used_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (used_accept_s0) begin
      used_row_s1   <= used_row_s0;
      used_slot_s1  <= ing_estimate_used.frame_tag;
      used_stamp_s1 <= used_stamp_s0;
      used_words_s1 <= ing_estimate_used.words;
    end
    if (used_valid_s1) begin
      used_last_row_q <= used_row_s1;
      used_last_slot_q <= used_slot_s1;
      used_last_q <= used_sum_s1;
    end
  end

  // The RAM misses the write of the cycle before, which the last-write register holds.
  always_comb begin
    used_old_s1 = used_rdata_s1[used_slot_s1];
    if (used_last_valid_q && (used_last_row_q == used_row_s1) &&
        (used_last_slot_q == used_slot_s1)) begin
      used_old_s1 = used_last_q;
    end
  end

  assign used_total_s1 = (used_old_s1.stamp == used_stamp_s1) ?
      (GRANT_WORDS_W + 1)'(used_old_s1.words) + (GRANT_WORDS_W + 1)'(used_words_s1) :
      (GRANT_WORDS_W + 1)'(used_words_s1);
  assign used_sum_s1.stamp = used_stamp_s1;
  assign used_sum_s1.words = used_total_s1[GRANT_WORDS_W] ? '1 : used_total_s1[GRANT_WORDS_W-1:0];

  // USED RAMS, ONE PER FRAME TAG
  // The pass reads slot (N - 2) mod 4 and clears it in the same cycle, the read returning the
  // old row.
  logic [FRAME_TAG_W-1:0] pass_slot_s0;
  logic [STAMP_W-1:0] pass_stamp_s0;
  logic [FRAME_NO_W-1:0] pass_frame_s0;

  assign pass_frame_s0 = timer_estimate_frame_number - FRAME_NO_W'(2);
  assign pass_slot_s0  = pass_frame_s0[FRAME_TAG_W-1:0];
  assign pass_stamp_s0 = pass_frame_s0[FRAME_TAG_W+:STAMP_W];

  for (genvar k = 0; k < USED_SLOTS; k++) begin : g_used
    logic used_ren;
    logic [ROW_W-1:0] used_raddr;
    logic used_wen;
    logic [ROW_W-1:0] used_waddr;
    used_row_t used_wdata;

    always_comb begin
      used_ren   = 1'b0;
      used_raddr = used_row_s0;
      if (used_accept_s0 && (ing_estimate_used.frame_tag == FRAME_TAG_W'(k))) begin
        used_ren = 1'b1;
      end else if (bank_estimate_read_valid && (pass_slot_s0 == FRAME_TAG_W'(k))) begin
        used_ren   = 1'b1;
        used_raddr = bank_estimate_read_row;
      end

      used_wen   = 1'b0;
      used_waddr = used_row_s1;
      used_wdata = used_sum_s1;
      if (bank_estimate_walk_valid) begin
        used_wen   = 1'b1;
        used_waddr = bank_estimate_walk_row;
        used_wdata = '0;
      end else if (used_valid_s1 && (used_slot_s1 == FRAME_TAG_W'(k))) begin
        used_wen = 1'b1;
      end else if (bank_estimate_read_valid && bank_estimate_read_pass &&
                   (pass_slot_s0 == FRAME_TAG_W'(k))) begin
        used_wen   = 1'b1;
        used_waddr = bank_estimate_read_row;
        used_wdata = '{stamp: pass_stamp_s0, words: '0};
      end
    end

    ask_ram_2p #(
        .WIDTH (USED_ROW_W),
        .DEPTH (ALLOCS_PER_PORT),
        .PACKED(1)
    ) u_used_ram (
        .clk  (clk),
        .ren  (used_ren),
        .raddr(used_raddr),
        .rdata(used_rdata_s1[k]),
        .wen  (used_wen),
        .waddr(used_waddr),
        .wdata(used_wdata)
    );
  end

  // MONITOR STEP RAM
  logic step_wen;
  logic [ROW_W-1:0] step_waddr;
  logic [GRANT_WORDS_W-1:0] step_wdata;
  logic [GRANT_WORDS_W-1:0] read_step_s1;

  always_comb begin
    step_wen   = bank_estimate_step_valid && (32'(bank_estimate_step_alloc) < ALLOCS_PER_PORT);
    step_waddr = ROW_W'(bank_estimate_step_alloc);
    step_wdata = bank_estimate_step;
    if (bank_estimate_walk_valid) begin
      step_wen   = 1'b1;
      step_waddr = bank_estimate_walk_row;
      step_wdata = '0;
    end
  end

  ask_ram_2p #(
      .WIDTH (GRANT_WORDS_W),
      .DEPTH (ALLOCS_PER_PORT),
      .PACKED(1)
  ) u_step_ram (
      .clk  (clk),
      .ren  (bank_estimate_read_valid),
      .raddr(bank_estimate_read_row),
      .rdata(read_step_s1),
      .wen  (step_wen),
      .waddr(step_waddr),
      .wdata(step_wdata)
  );

  // ESTIMATE STAGE 1, UPDATE FROM FRAME N - 2
  logic read_valid_s1;
  logic read_update_s1;
  logic [ROW_W-1:0] estimate_row_s1;
  logic [FRAME_TAG_W-1:0] read_used_slot_s1;
  logic [STAMP_W-1:0] read_used_stamp_s1;
  logic [HISTORY-1:0][FRAME_NO_W-1:0] read_history_frame_s1;  // map frame of each entry
  logic [DEMAND_W-1:0] estimate_s1;
  logic [GRANT_WORDS_W-1:0] granted_s1;
  logic [GRANT_WORDS_W-1:0] used_s1;
  logic [GRANT_WORDS_W:0] used_idle_s1;
  logic [GRANT_WORDS_W:0] grown_low_s1;
  logic [DEMAND_W-GRANT_WORDS_W:0] grown_high_s1;  // upper half plus one
  logic estimate_full_s1;
  logic [DEMAND_W-1:0] estimate_grown_s1;
  logic [DEMAND_W-1:0] estimate_next_s1;

  // The answer is zero after a cycle without a read, as the estimate RAM reads then.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1  <= 1'b0;
      read_update_s1 <= 1'b0;
    end else begin
      read_valid_s1  <= bank_estimate_read_valid;
      read_update_s1 <= bank_estimate_read_valid && bank_estimate_read_update;
    end
  end

  always_ff @(posedge clk) begin
    if (bank_estimate_read_valid) begin
      estimate_row_s1 <= bank_estimate_read_row;
      read_used_slot_s1 <= pass_slot_s0;
      read_used_stamp_s1 <= pass_stamp_s0;
      for (int h = 0; h < HISTORY; h++) begin
        read_history_frame_s1[h] <= pass_frame_s0 + FRAME_NO_W'(h);
      end
    end
  end

  // Entry h of a history whose newest charge is for frame L holds frame L - h.
  always_comb begin
    granted_s1 = '0;
    for (int h = 0; h < HISTORY; h++) begin
      if (bank_estimate_last_frame_s1 == read_history_frame_s1[h]) begin
        granted_s1 = bank_estimate_granted_s1[h];
      end
    end
  end

  assign used_s1 = (used_rdata_s1[read_used_slot_s1].stamp == read_used_stamp_s1) ?
      used_rdata_s1[read_used_slot_s1].words : '0;
  assign used_idle_s1 = (GRANT_WORDS_W + 1)'(used_s1) + (GRANT_WORDS_W + 1)'(idle_words_q);

  // E grows by the step in two halves, the upper one chosen by the carry of the lower, so the
  // longest carry chain is that of the step.
  assign grown_low_s1 = (GRANT_WORDS_W + 1)'(estimate_s1[GRANT_WORDS_W-1:0]) +
      (GRANT_WORDS_W + 1)'(read_step_s1);
  assign grown_high_s1 = (DEMAND_W - GRANT_WORDS_W + 1)'(estimate_s1[DEMAND_W-1:GRANT_WORDS_W]) +
      1'b1;
  assign estimate_full_s1 = grown_low_s1[GRANT_WORDS_W] && grown_high_s1[DEMAND_W-GRANT_WORDS_W];
  assign estimate_grown_s1 = grown_low_s1[GRANT_WORDS_W] ?
      {grown_high_s1[DEMAND_W-GRANT_WORDS_W-1:0], grown_low_s1[GRANT_WORDS_W-1:0]} :
      {estimate_s1[DEMAND_W-1:GRANT_WORDS_W], grown_low_s1[GRANT_WORDS_W-1:0]};

  always_comb begin
    estimate_next_s1 = estimate_s1;
    if (granted_s1 == '0) begin
      estimate_next_s1 = estimate_s1;
    end else if ((used_s1 != '0) && (used_idle_s1 >= (GRANT_WORDS_W + 1)'(granted_s1))) begin
      estimate_next_s1 = estimate_full_s1 ? '1 : estimate_grown_s1;
    end else begin
      estimate_next_s1 = DEMAND_W'(used_s1);
    end
  end

  assign estimate_bank_estimate_s1 = read_update_s1 ? estimate_next_s1 : estimate_s1;

  // ESTIMATE RAM
  // Written back in the cycle after the read. The pass reads an ID once per frame, so the
  // read-modify-write needs no forwarding.
  logic estimate_wen;
  logic [ROW_W-1:0] estimate_waddr;
  logic [DEMAND_W-1:0] estimate_wdata;

  always_comb begin
    estimate_wen   = read_valid_s1 && read_update_s1;
    estimate_waddr = estimate_row_s1;
    estimate_wdata = estimate_next_s1;
    if (bank_estimate_walk_valid) begin
      estimate_wen   = 1'b1;
      estimate_waddr = bank_estimate_walk_row;
      estimate_wdata = '0;
    end
  end

  ask_ram_2p #(
      .WIDTH (DEMAND_W),
      .DEPTH (ALLOCS_PER_PORT),
      .PACKED(1)
  ) u_estimate_ram (
      .clk  (clk),
      .ren  (bank_estimate_read_valid),
      .raddr(bank_estimate_read_row),
      .rdata(estimate_s1),
      .wen  (estimate_wen),
      .waddr(estimate_waddr),
      .wdata(estimate_wdata)
  );

endmodule
