// Demand state of one port: report slots, charge history and per-ID flags.
module ask_dem_bank
  import ask_pkg::*;
#(
    parameter int unsigned ALLOCS_PER_PORT = 512,
    localparam int unsigned ROW_W = (ALLOCS_PER_PORT > 1) ? $clog2(ALLOCS_PER_PORT) : 1
) (
    input logic clk,
    input logic rst_n,

    // TIMEBASE
    input logic                  timer_bank_frame_start,
    input logic [FRAME_NO_W-1:0] timer_bank_frame_number,

    // RESET WALK
    input logic             dem_bank_walk_valid,
    input logic [ROW_W-1:0] dem_bank_walk_row,
    input logic             dem_bank_init_done,

    // EVENTS
    input  logic          ing_bank_report_valid,
    input  report_event_t ing_bank_report,
    output logic          bank_dem_report_ignored,
    input  logic          tl_bank_charge_valid,
    input  charge_event_t tl_bank_charge,

    input logic                            ing_bank_used_valid,
    input used_event_t                     ing_bank_used,
    input logic        [GRANT_WORDS_W-1:0] csr_bank_idle_words,

    // PROFILE SNOOP
    input logic                             dem_bank_profile_valid,
    input logic         [      ALLOC_W-1:0] dem_bank_profile_alloc,
    input logic                             dem_bank_profile_enable,
    input demand_mode_e                     dem_bank_profile_mode,
    input logic         [GRANT_WORDS_W-1:0] dem_bank_profile_monitor_step,

    // DEMAND READ, DATA ONE CYCLE AFTER THE REQUEST
    input logic dem_bank_read_valid,
    input logic dem_bank_read_pass,  // read by the pass, updates the estimate
    input logic [ROW_W-1:0] dem_bank_read_row,
    output logic [DEMAND_W-1:0] bank_dem_report_words_s1,
    output logic [DEMAND_W-1:0] bank_dem_report_base_s1,
    output logic [FRAME_TAG_W-1:0] bank_dem_report_tag_s1,
    output logic [DEMAND_W-1:0] bank_dem_charged_s1,
    output logic [GRANT_WORDS_W-1:0] bank_dem_charged_newest_s1,
    output logic bank_dem_charged_ahead_s1,
    output logic bank_dem_monitor_s1,
    output logic bank_dem_fresh_s1,  // the report read has not aged out
    output logic [DEMAND_W-1:0] bank_dem_estimate_s1
);

  // Reports need the charges of the last four map frames and the estimate needs a fifth.
  localparam int unsigned HISTORY = 5;
  localparam int unsigned SUM_W = GRANT_WORDS_W + 2;

  // Reports age by epochs of 2^10 frames and count until the second epoch start after arrival.
  localparam int unsigned EPOCH_LOG = 10;

  // Charge history, newest charge in words[0] for map frame last_frame.
  typedef struct packed {
    logic [HISTORY-1:0][GRANT_WORDS_W-1:0] words;
    logic [FRAME_NO_W-1:0] last_frame;
    logic [DEMAND_W-1:0] total;  // every charge since reset, modulo 2^32
  } history_row_t;

  // The report reads four entries, so its copy leaves out the fifth.
  typedef struct packed {
    logic [HISTORY-2:0][GRANT_WORDS_W-1:0] words;
    logic [FRAME_NO_W-1:0] last_frame;
    logic [DEMAND_W-1:0] total;
  } report_history_t;

  // Report and the charge total up to its send frame.
  typedef struct packed {
    logic [FRAME_TAG_W-1:0] tag;
    logic [DEMAND_W-1:0] base;
    logic [DEMAND_W-1:0] words;
  } slot_row_t;

  localparam int unsigned HISTORY_ROW_W = $bits(history_row_t);
  localparam int unsigned REPORT_HISTORY_W = $bits(report_history_t);
  localparam int unsigned SLOT_ROW_W = $bits(slot_row_t);

  // PER-ID FLAGS
  logic [ALLOCS_PER_PORT-1:0] enable_q;
  logic [ALLOCS_PER_PORT-1:0] monitor_q;
  logic [ALLOCS_PER_PORT-1:0] current_slot_q;  // slot of the latest report
  logic [ALLOCS_PER_PORT-1:0] arrived_q;  // latest report arrived in this frame
  logic [ALLOCS_PER_PORT-1:0] ahead_q;  // newest charge is for two frames ahead
  logic [ALLOCS_PER_PORT-1:0] fresh_q;  // latest report still counts
  logic [ALLOCS_PER_PORT-1:0] aged_q;  // an epoch started since the latest report
  logic [ALLOCS_PER_PORT-1:0] prior_fresh_q;  // fresh_q of the one before, at the latest's arrival

  // REPORT STAGE 0, ACCEPT AND PICK A SLOT
  logic report_in_range_s0;
  logic report_accept_s0;
  logic [ROW_W-1:0] report_row_s0;
  logic report_arrived_s0;
  logic report_slot_s0;
  logic [FRAME_TAG_W-1:0] report_lag_s0;
  logic [FRAME_NO_W-1:0] report_send_frame_s0;

  assign report_in_range_s0 = 32'(ing_bank_report.alloc) < ALLOCS_PER_PORT;
  assign report_row_s0 = ROW_W'(ing_bank_report.alloc);
  assign report_accept_s0 = ing_bank_report_valid && report_in_range_s0 && dem_bank_init_done &&
      enable_q[report_row_s0];
  assign report_arrived_s0 = arrived_q[report_row_s0];

  // A second report in its arrival frame replaces the first, so reads keep the older slot.
  assign report_slot_s0 = report_arrived_s0 ? current_slot_q[report_row_s0] :
      !current_slot_q[report_row_s0];

  // A pulse in the first cycle of a frame belongs to the previous frame.
  assign report_lag_s0 = FRAME_TAG_W'(timer_bank_frame_number[FRAME_TAG_W-1:0] -
                                      FRAME_TAG_W'(timer_bank_frame_start) -
                                      ing_bank_report.frame_tag);
  assign report_send_frame_s0 = timer_bank_frame_number - FRAME_NO_W'(timer_bank_frame_start) -
      FRAME_NO_W'(report_lag_s0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_dem_report_ignored <= 1'b0;
    end else begin
      bank_dem_report_ignored <= ing_bank_report_valid && !report_accept_s0;
    end
  end

  // CHARGE STAGE 0, MAP FRAME
  // The charge for map frame f arrives in frame f - 2, the latest frame up to now + 2 with its tag.
  logic charge_accept_s0;
  logic [ROW_W-1:0] charge_row_s0;
  logic [FRAME_TAG_W-1:0] charge_lead_s0;
  logic [FRAME_NO_W-1:0] charge_frame_s0;

  assign charge_accept_s0 = tl_bank_charge_valid && dem_bank_init_done &&
      (32'(tl_bank_charge.alloc) < ALLOCS_PER_PORT);
  assign charge_row_s0 = ROW_W'(tl_bank_charge.alloc);
  assign charge_lead_s0 = FRAME_TAG_W'(timer_bank_frame_number[FRAME_TAG_W-1:0] + 2'd2 -
                                       tl_bank_charge.frame_tag);
  assign charge_frame_s0 = timer_bank_frame_number + FRAME_NO_W'(2) - FRAME_NO_W'(charge_lead_s0);

  // HISTORY RAMS
  // The charge update, the report and the read each have a copy of their own to read.
  logic history_wen;
  logic [ROW_W-1:0] history_waddr;
  history_row_t history_wdata;
  report_history_t report_history_wdata;
  history_row_t charge_history_s1;
  report_history_t report_history_s1;
  history_row_t read_history_s1;
  logic charge_wen_s3;
  logic [ROW_W-1:0] charge_row_s3;
  history_row_t charge_history_s3;

  always_comb begin
    history_wen   = charge_wen_s3;
    history_waddr = charge_row_s3;
    history_wdata = charge_history_s3;
    if (dem_bank_walk_valid) begin
      history_wen   = 1'b1;
      history_waddr = dem_bank_walk_row;
      history_wdata = '0;
    end
  end

  assign report_history_wdata.words = history_wdata.words[HISTORY-2:0];
  assign report_history_wdata.last_frame = history_wdata.last_frame;
  assign report_history_wdata.total = history_wdata.total;

  ask_ram_2p #(
      .WIDTH (HISTORY_ROW_W),
      .DEPTH (ALLOCS_PER_PORT),
      .PACKED(1)
  ) u_charge_history_ram (
      .clk  (clk),
      .ren  (charge_accept_s0),
      .raddr(charge_row_s0),
      .rdata(charge_history_s1),
      .wen  (history_wen),
      .waddr(history_waddr),
      .wdata(history_wdata)
  );

  ask_ram_2p #(
      .WIDTH (REPORT_HISTORY_W),
      .DEPTH (ALLOCS_PER_PORT),
      .PACKED(1)
  ) u_report_history_ram (
      .clk  (clk),
      .ren  (report_accept_s0),
      .raddr(report_row_s0),
      .rdata(report_history_s1),
      .wen  (history_wen),
      .waddr(history_waddr),
      .wdata(report_history_wdata)
  );

  ask_ram_2p #(
      .WIDTH (HISTORY_ROW_W),
      .DEPTH (ALLOCS_PER_PORT),
      .PACKED(1)
  ) u_read_history_ram (
      .clk  (clk),
      .ren  (dem_bank_read_valid),
      .raddr(dem_bank_read_row),
      .rdata(read_history_s1),
      .wen  (history_wen),
      .waddr(history_waddr),
      .wdata(history_wdata)
  );

  // CHARGE STAGE 1
  logic charge_valid_s1;
  logic [ROW_W-1:0] charge_row_s1;
  logic [GRANT_WORDS_W-1:0] charge_words_s1;
  logic [FRAME_NO_W-1:0] charge_frame_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_valid_s1 <= 1'b0;
    end else begin
      charge_valid_s1 <= charge_accept_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (charge_accept_s0) begin
      charge_row_s1   <= charge_row_s0;
      // The report word of a grant is not data, so S and the history leave it out.
      charge_words_s1 <= tl_bank_charge.words - GRANT_WORDS_W'(tl_bank_charge.report_req);
      charge_frame_s1 <= charge_frame_s0;
    end
  end

  // CHARGE STAGE 2, HISTORY REGISTERED
  logic charge_valid_s2;
  logic [ROW_W-1:0] charge_row_s2;
  logic [GRANT_WORDS_W-1:0] charge_words_s2;
  logic [FRAME_NO_W-1:0] charge_frame_s2;
  history_row_t charge_history_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_valid_s2 <= 1'b0;
    end else begin
      charge_valid_s2 <= charge_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (charge_valid_s1) begin
      charge_row_s2 <= charge_row_s1;
      charge_words_s2 <= charge_words_s1;
      charge_frame_s2 <= charge_frame_s1;
      charge_history_s2 <= charge_history_s1;
    end
  end

  // CHARGE STAGE 2, SHIFT THE HISTORY
  logic [FRAME_NO_W-1:0] charge_step_s2;
  history_row_t charge_next_s2;

  assign charge_step_s2 = charge_frame_s2 - charge_history_s2.last_frame;

  always_comb begin
    charge_next_s2.total = charge_history_s2.total + DEMAND_W'(charge_words_s2);
    charge_next_s2.last_frame = charge_frame_s2;
    charge_next_s2.words = '0;
    charge_next_s2.words[0] = charge_words_s2;
    case (charge_step_s2)
      FRAME_NO_W'(0): begin
        // A second charge for one map frame adds to it.
        charge_next_s2.words = charge_history_s2.words;
        charge_next_s2.words[0] = charge_history_s2.words[0] + charge_words_s2;
      end
      FRAME_NO_W'(1): charge_next_s2.words[4:1] = charge_history_s2.words[3:0];
      FRAME_NO_W'(2): charge_next_s2.words[4:2] = charge_history_s2.words[2:0];
      FRAME_NO_W'(3): charge_next_s2.words[4:3] = charge_history_s2.words[1:0];
      FRAME_NO_W'(4): charge_next_s2.words[4] = charge_history_s2.words[0];
      default: ;
    endcase
  end

  // CHARGE STAGE 3, WRITE
  logic charge_valid_s3;
  logic charge_ahead_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_valid_s3 <= 1'b0;
    end else begin
      charge_valid_s3 <= charge_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (charge_valid_s2) begin
      charge_row_s3 <= charge_row_s2;
      charge_history_s3 <= charge_next_s2;
    end
  end

  assign charge_wen_s3 = charge_valid_s3;
  assign charge_ahead_s3 = (charge_history_s3.last_frame - FRAME_NO_W'(2)) ==
      timer_bank_frame_number;

  // REPORT STAGE 1
  logic report_valid_s1;
  logic [ROW_W-1:0] report_row_s1;
  logic report_slot_s1;
  logic [DEMAND_W-1:0] report_words_s1;
  logic [FRAME_TAG_W-1:0] report_tag_s1;
  logic [FRAME_NO_W-1:0] report_send_frame_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_valid_s1 <= 1'b0;
    end else begin
      report_valid_s1 <= report_accept_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (report_accept_s0) begin
      report_row_s1 <= report_row_s0;
      report_slot_s1 <= report_slot_s0;
      report_words_s1 <= ing_bank_report.words;
      report_tag_s1 <= ing_bank_report.frame_tag;
      report_send_frame_s1 <= report_send_frame_s0;
    end
  end

  // REPORT STAGE 1, CHARGES AFTER THE SEND FRAME
  // The count of history entries newer than the send frame and the prefix sums of the history
  // are both found here, so stage 2 keeps a single subtraction behind an AND-OR.
  localparam int unsigned AFTER_CHOICES = 5;
  localparam int unsigned HALF_FRAME_W = FRAME_NO_W / 2;

  logic [HALF_FRAME_W:0] newer_low_s1;
  logic [HALF_FRAME_W-1:0] newer_high_s1;
  logic [FRAME_NO_W-1:0] report_newer_s1;  // history entries newer than the send frame
  logic [AFTER_CHOICES-1:0] report_pick_s1;
  logic [AFTER_CHOICES-1:1][SUM_W-1:0] report_after_s1;  // charges in the newest k entries

  // The frame difference is split in halves and the borrow picks one of two high halves
  // through an AND-OR, so synthesis builds no carry chain across all 32 bits.
  logic [HALF_FRAME_W-1:0] newer_high_borrow_s1;

  assign newer_low_s1 = {1'b0, report_history_s1.last_frame[HALF_FRAME_W-1:0]} -
      {1'b0, report_send_frame_s1[HALF_FRAME_W-1:0]};
  assign newer_high_s1 = report_history_s1.last_frame[FRAME_NO_W-1:HALF_FRAME_W] -
      report_send_frame_s1[FRAME_NO_W-1:HALF_FRAME_W];
  assign newer_high_borrow_s1 = report_history_s1.last_frame[FRAME_NO_W-1:HALF_FRAME_W] -
      report_send_frame_s1[FRAME_NO_W-1:HALF_FRAME_W] - 1'b1;
  assign report_newer_s1 = {
    (newer_high_s1 & {HALF_FRAME_W{!newer_low_s1[HALF_FRAME_W]}}) |
        (newer_high_borrow_s1 & {HALF_FRAME_W{newer_low_s1[HALF_FRAME_W]}}),
    newer_low_s1[HALF_FRAME_W-1:0]
  };

  // A newest charge at or before the send frame, including a stale one, excludes nothing.
  always_comb begin
    report_pick_s1 = '0;
    if (report_newer_s1 == '0 || report_newer_s1[FRAME_NO_W-1]) begin
      report_pick_s1[0] = 1'b1;
    end else if (report_newer_s1 == FRAME_NO_W'(1)) begin
      report_pick_s1[1] = 1'b1;
    end else if (report_newer_s1 == FRAME_NO_W'(2)) begin
      report_pick_s1[2] = 1'b1;
    end else if (report_newer_s1 == FRAME_NO_W'(3)) begin
      report_pick_s1[3] = 1'b1;
    end else begin
      report_pick_s1[4] = 1'b1;
    end
  end

  assign report_after_s1[1] = SUM_W'(report_history_s1.words[0]);
  assign report_after_s1[2] = SUM_W'(report_history_s1.words[0]) +
      SUM_W'(report_history_s1.words[1]);
  assign report_after_s1[3] = SUM_W'(report_history_s1.words[0]) +
      SUM_W'(report_history_s1.words[1]) + SUM_W'(report_history_s1.words[2]);
  assign report_after_s1[4] = SUM_W'(report_history_s1.words[0]) +
      SUM_W'(report_history_s1.words[1]) + SUM_W'(report_history_s1.words[2]) +
      SUM_W'(report_history_s1.words[3]);

  // REPORT STAGE 2, REGISTERED
  logic report_valid_s2;
  logic [ROW_W-1:0] report_row_s2;
  logic report_slot_s2;
  logic [DEMAND_W-1:0] report_words_s2;
  logic [FRAME_TAG_W-1:0] report_tag_s2;
  logic [DEMAND_W-1:0] report_total_s2;
  logic [AFTER_CHOICES-1:0] report_pick_s2;
  logic [AFTER_CHOICES-1:1][SUM_W-1:0] report_after_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_valid_s2 <= 1'b0;
    end else begin
      report_valid_s2 <= report_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (report_valid_s1) begin
      report_row_s2   <= report_row_s1;
      report_slot_s2  <= report_slot_s1;
      report_words_s2 <= report_words_s1;
      report_tag_s2   <= report_tag_s1;
      report_total_s2 <= report_history_s1.total;
      report_pick_s2  <= report_pick_s1;
      report_after_s2 <= report_after_s1;
    end
  end

  // REPORT STAGE 2, BASE
  // B = C less the charges after the send frame. The charges fit SUM_W bits, so only the low
  // part is subtracted, and its borrow picks C or C - 2^SUM_W for the high part. Every choice
  // is formed beside the others and the registered pick only selects, through an AND-OR so that
  // synthesis cannot share one subtractor behind the pick.
  localparam int unsigned BASE_HIGH_W = DEMAND_W - SUM_W;

  logic [BASE_HIGH_W-1:0] report_total_high_s2;
  logic [BASE_HIGH_W-1:0] report_total_borrow_s2;
  logic [AFTER_CHOICES-1:1][SUM_W:0] report_base_low_s2;
  logic [AFTER_CHOICES-1:0][DEMAND_W-1:0] report_base_choice_s2;
  logic [DEMAND_W-1:0] report_base_s2;

  assign report_total_high_s2 = report_total_s2[DEMAND_W-1:SUM_W];
  assign report_total_borrow_s2 = report_total_high_s2 - 1'b1;
  assign report_base_choice_s2[0] = report_total_s2;

  for (genvar k = 1; k < AFTER_CHOICES; k++) begin : g_base
    assign report_base_low_s2[k] = {1'b0, report_total_s2[SUM_W-1:0]} - {1'b0, report_after_s2[k]};
    assign report_base_choice_s2[k] = {
      (report_total_high_s2 & {BASE_HIGH_W{!report_base_low_s2[k][SUM_W]}}) |
          (report_total_borrow_s2 & {BASE_HIGH_W{report_base_low_s2[k][SUM_W]}}),
      report_base_low_s2[k][SUM_W-1:0]
    };
  end

  always_comb begin
    report_base_s2 = '0;
    for (int k = 0; k < AFTER_CHOICES; k++) begin
      report_base_s2 |= report_base_choice_s2[k] & {DEMAND_W{report_pick_s2[k]}};
    end
  end

  // REPORT STAGE 3, SLOT WRITE
  // The base is formed a stage early so that a read at frame cycle 2 can still take a report
  // pulsed in the first cycle of the frame from the forwarding registers below.
  logic report_valid_s3;
  logic [ROW_W-1:0] report_row_s3;
  logic report_slot_s3;
  slot_row_t report_entry_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_valid_s3 <= 1'b0;
    end else begin
      report_valid_s3 <= report_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (report_valid_s2) begin
      report_row_s3 <= report_row_s2;
      report_slot_s3 <= report_slot_s2;
      report_entry_s3.tag <= report_tag_s2;
      report_entry_s3.base <= report_base_s2;
      report_entry_s3.words <= report_words_s2;
    end
  end

  // REPORT STAGE 4, LAST WRITE KEPT FOR FORWARDING
  slot_row_t report_entry_s4;

  always_ff @(posedge clk) begin
    if (report_valid_s3) begin
      report_entry_s4 <= report_entry_s3;
    end
  end

  // SLOT RAMS
  logic read_slot_s0;
  slot_row_t [1:0] slot_rdata_s1;

  assign read_slot_s0 = arrived_q[dem_bank_read_row] ? !current_slot_q[dem_bank_read_row] :
      current_slot_q[dem_bank_read_row];

  // DEMAND READ STAGE 0, SOURCE OF THE REPORT ENTRY
  // A report written in the read cycle or the one after is taken from its stage registers. The
  // match is made here against stages 2 and 3, so that stage 1 only selects among flops and RAM.
  logic read_fresh_s0;
  logic read_match_s2;
  logic read_match_s3;
  logic read_from_slot_s0;

  assign read_fresh_s0 = arrived_q[dem_bank_read_row] ? prior_fresh_q[dem_bank_read_row] :
      fresh_q[dem_bank_read_row];

  assign read_match_s2 = report_valid_s2 && (report_row_s2 == dem_bank_read_row) &&
      (report_slot_s2 == read_slot_s0);
  assign read_match_s3 = report_valid_s3 && !dem_bank_walk_valid &&
      (report_row_s3 == dem_bank_read_row) && (report_slot_s3 == read_slot_s0);

  assign read_from_slot_s0 = !read_match_s2 && !read_match_s3;

  for (genvar s = 0; s < 2; s++) begin : g_slot
    logic slot_wen;
    logic [ROW_W-1:0] slot_waddr;
    slot_row_t slot_wdata;

    always_comb begin
      slot_wen   = report_valid_s3 && (report_slot_s3 == 1'(s));
      slot_waddr = report_row_s3;
      slot_wdata = report_entry_s3;
      if (dem_bank_walk_valid) begin
        slot_wen   = 1'b1;
        slot_waddr = dem_bank_walk_row;
        slot_wdata = '0;
      end
    end

    ask_ram_2p #(
        .WIDTH (SLOT_ROW_W),
        .DEPTH (ALLOCS_PER_PORT),
        .PACKED(1)
    ) u_slot_ram (
        .clk  (clk),
        .ren  (dem_bank_read_valid && read_from_slot_s0 && (read_slot_s0 == 1'(s))),
        .raddr(dem_bank_read_row),
        .rdata(slot_rdata_s1[s]),
        .wen  (slot_wen),
        .waddr(slot_waddr),
        .wdata(slot_wdata)
    );
  end

  // DEMAND READ STAGE 1
  // The age of the report read comes from flops here, so nothing is added behind the RAMs.
  logic [1:0] read_forward_s1;  // entry taken from stage 3, from stage 4
  slot_row_t read_entry_s1;

  // The slot RAM read is zero when the entry is forwarded or the bank is not read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_forward_s1 <= '0;
    end else begin
      read_forward_s1[0] <= dem_bank_read_valid && read_match_s2;
      read_forward_s1[1] <= dem_bank_read_valid && !read_match_s2 && read_match_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (dem_bank_read_valid) begin
      bank_dem_charged_ahead_s1 <= ahead_q[dem_bank_read_row];
      bank_dem_monitor_s1 <= monitor_q[dem_bank_read_row];
      bank_dem_fresh_s1 <= read_fresh_s0;
    end
  end

  assign read_entry_s1 = slot_rdata_s1[0] | slot_rdata_s1[1] |
      (report_entry_s3 & {SLOT_ROW_W{read_forward_s1[0]}}) |
      (report_entry_s4 & {SLOT_ROW_W{read_forward_s1[1]}});

  assign bank_dem_report_words_s1 = read_entry_s1.words;
  assign bank_dem_report_base_s1 = read_entry_s1.base;
  assign bank_dem_report_tag_s1 = read_entry_s1.tag;
  assign bank_dem_charged_s1 = read_history_s1.total;
  assign bank_dem_charged_newest_s1 = read_history_s1.words[0];

  // MONITORING ESTIMATE
  logic read_update_s0;

  assign read_update_s0 = dem_bank_read_pass && enable_q[dem_bank_read_row] &&
      monitor_q[dem_bank_read_row];

  ask_dem_estimate #(
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT)
  ) u_estimate (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .timer_estimate_frame_start (timer_bank_frame_start),
      .timer_estimate_frame_number(timer_bank_frame_number),
      .bank_estimate_walk_valid   (dem_bank_walk_valid),
      .bank_estimate_walk_row     (dem_bank_walk_row),
      .bank_estimate_init_done    (dem_bank_init_done),
      .ing_estimate_used_valid    (ing_bank_used_valid),
      .ing_estimate_used          (ing_bank_used),
      .csr_estimate_idle_words    (csr_bank_idle_words),
      .bank_estimate_step_valid   (dem_bank_profile_valid),
      .bank_estimate_step_alloc   (dem_bank_profile_alloc),
      .bank_estimate_step         (dem_bank_profile_monitor_step),
      .bank_estimate_read_valid   (dem_bank_read_valid),
      .bank_estimate_read_pass    (dem_bank_read_pass),
      .bank_estimate_read_update  (read_update_s0),
      .bank_estimate_read_row     (dem_bank_read_row),
      .bank_estimate_last_frame_s1(read_history_s1.last_frame),
      .bank_estimate_granted_s1   (read_history_s1.words),
      .estimate_bank_estimate_s1  (bank_dem_estimate_s1)
  );

  // FLAG UPDATES
  logic [ROW_W-1:0] profile_row;

  assign profile_row = ROW_W'(dem_bank_profile_alloc);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q  <= '0;
      monitor_q <= '0;
    end else if (dem_bank_profile_valid && (32'(dem_bank_profile_alloc) < ALLOCS_PER_PORT)) begin
      enable_q[profile_row]  <= dem_bank_profile_enable;
      monitor_q[profile_row] <= (dem_bank_profile_mode == MODE_MONITOR);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_slot_q <= '0;
    end else if (report_accept_s0 && !report_arrived_s0) begin
      current_slot_q[report_row_s0] <= !current_slot_q[report_row_s0];
    end
  end

  // Frame start clears every flag; a report in that cycle is usable in the new frame.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrived_q <= '0;
    end else if (timer_bank_frame_start) begin
      arrived_q <= '0;
    end else if (report_accept_s0) begin
      arrived_q[report_row_s0] <= 1'b1;
    end
  end

  // REPORT AGE
  // At each epoch start a report that already saw one boundary goes stale. A report pulsed in
  // that cycle arrived in the epoch before, so it is marked as having seen the boundary.
  logic epoch_start;

  assign epoch_start = timer_bank_frame_start && (timer_bank_frame_number[EPOCH_LOG-1:0] == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= '0;
      aged_q  <= '0;
    end else begin
      if (epoch_start) begin
        fresh_q <= fresh_q & ~aged_q;
        aged_q  <= '1;
      end
      if (report_accept_s0) begin
        fresh_q[report_row_s0] <= 1'b1;
        aged_q[report_row_s0]  <= epoch_start;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prior_fresh_q <= '0;
    end else if (report_accept_s0 && !report_arrived_s0) begin
      prior_fresh_q[report_row_s0] <= fresh_q[report_row_s0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_q <= '0;
    end else begin
      if (timer_bank_frame_start) begin
        ahead_q <= '0;
      end
      if (charge_valid_s3) begin
        ahead_q[charge_row_s3] <= charge_ahead_s3;
      end
    end
  end

endmodule
