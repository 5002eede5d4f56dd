// Open terminals, granted words and the fill sweep of each port, with the last open grant.
module ask_dba_fill
  import ask_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned ALLOCS_PER_PORT = 512,
    parameter int unsigned NUM_TERMS = TERMS_PER_PORT,
    localparam int unsigned ALLOC_IDX_W = $clog2(ALLOCS_PER_PORT),
    localparam int unsigned TALLY_W = 17,
    localparam int unsigned OH_W = OVERHEAD_W + 2
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic [       PORT_W-1:0] share_fill_port,
    input  logic [         OH_W-1:0] share_fill_overhead,
    input  logic                     share_fill_clear,
    input  logic                     share_fill_grant_valid,
    input  logic [       TERM_W-1:0] share_fill_grant_terminal,
    input  logic [GRANT_WORDS_W-1:0] share_fill_grant_words,
    input  logic                     share_fill_start,               // first fill sweep
    input  logic                     share_fill_sweep_start,         // either fill sweep
    input  logic [   WORD_POS_W-1:0] share_fill_frame_words,
    input  logic [   WORD_POS_W-1:0] share_fill_quiet_words,
    input  logic [       TERM_W-1:0] share_fill_item_terminal_p2,
    input  logic                     share_fill_item_valid_p3,
    input  logic [       TERM_W-1:0] share_fill_item_terminal_p3,
    input  logic [      TALLY_W-1:0] share_fill_item_unmet_p3,
    output logic [GRANT_WORDS_W-1:0] fill_share_words_p3,
    output logic [GRANT_WORDS_W-1:0] fill_share_room,                // F left for the item
    output logic                     fill_share_take_p3,
    output logic                     fill_share_open_p3,             // terminal already open
    output logic                     fill_share_cut_p3,              // F cuts the unmet words
    input  logic                     share_fill_item_valid_p4,
    input  logic [  ALLOC_IDX_W-1:0] share_fill_item_alloc_p4,
    input  logic [       TERM_W-1:0] share_fill_item_terminal_p4,
    input  logic                     share_fill_item_report_req_p4,
    input  logic [GRANT_WORDS_W-1:0] share_fill_item_words_p4,
    input  logic [GRANT_WORDS_W-1:0] share_fill_item_maximum_p4,
    input  logic                     share_fill_item_short_p4,       // request still not met
    output logic [GRANT_WORDS_W-1:0] fill_share_extend_words,
    output logic [  ALLOC_IDX_W-1:0] fill_share_extend_alloc,
    output logic [       TERM_W-1:0] fill_share_extend_terminal,
    output logic                     fill_share_extend_report_req,
    output logic [GRANT_WORDS_W-1:0] fill_share_extend_size,
    output logic [      TALLY_W-1:0] fill_share_reserve,
    output logic                     fill_share_has_room             // F above zero
);

  localparam int unsigned ROOM_W = TALLY_W + 3;  // signed, below zero with long quiet windows

  // OPEN TERMINALS AND GRANTED WORDS PER PORT
  // A terminal is open once any of its IDs holds granted words. Each newly
  // open terminal adds one overhead to the port's reservation.
  logic [NUM_TERMS-1:0] open_q[NUM_PORTS];
  logic [TALLY_W-1:0] granted_q[NUM_PORTS];
  logic [TALLY_W-1:0] reserve_q[NUM_PORTS];
  logic [NUM_TERMS-1:0] port_open;
  logic [TALLY_W-1:0] port_granted;
  logic [TALLY_W-1:0] port_reserve;
  logic grant_opens;
  logic fill_opens_p3;

  always_comb begin
    port_open = open_q[0];
    port_granted = granted_q[0];
    port_reserve = reserve_q[0];
    for (int p = 1; p < NUM_PORTS; p++) begin
      if (share_fill_port == PORT_W'(p)) begin
        port_open = open_q[p];
        port_granted = granted_q[p];
        port_reserve = reserve_q[p];
      end
    end
  end

  assign fill_share_reserve = port_reserve;
  assign grant_opens = share_fill_grant_valid && (share_fill_grant_words != '0) &&
      !port_open[share_fill_grant_terminal];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        open_q[p] <= '0;
        granted_q[p] <= '0;
        reserve_q[p] <= '0;
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (share_fill_port == PORT_W'(p)) begin
          if (share_fill_clear) begin
            open_q[p] <= '0;
            granted_q[p] <= '0;
            reserve_q[p] <= '0;
          end else if (share_fill_grant_valid) begin
            granted_q[p] <= granted_q[p] + TALLY_W'(share_fill_grant_words);
            if (grant_opens) begin
              open_q[p][share_fill_grant_terminal] <= 1'b1;
              reserve_q[p] <= reserve_q[p] + TALLY_W'(share_fill_overhead);
            end
          end else if (fill_opens_p3) begin
            open_q[p][share_fill_item_terminal_p3] <= 1'b1;
          end
        end
      end
    end
  end

  // WORDS FOR THE FILL
  // F = W - Qw - granted - open reservations; below zero nothing is filled,
  // so it is held at zero.
  logic signed [ROOM_W-1:0] start_room;
  logic [TALLY_W-1:0] room_q;

  assign start_room = $signed(
      ROOM_W'(share_fill_frame_words)
  ) - $signed(
      ROOM_W'(share_fill_quiet_words)
  ) - $signed(
      ROOM_W'(port_granted)
  ) - $signed(
      ROOM_W'(port_reserve)
  );

  assign fill_share_has_room = !start_room[ROOM_W-1] && (start_room != '0);

  // FILL ITEM
  // Both outcomes, with the terminal open and with it opened now, are
  // formed in parallel from one subtraction each, so the room update is a
  // single adder deep after the flag select.
  localparam int unsigned DIFF_W = TALLY_W + 2;
  logic item_open_p3;
  logic item_can_open_p3;
  logic item_take_p3;
  logic [TALLY_W-1:0] item_room_p3;
  logic [TALLY_W-1:0] item_words_p3;
  logic [TALLY_W-1:0] opened_room_p3;
  logic signed [DIFF_W-1:0] open_diff_p3;
  logic signed [DIFF_W-1:0] opened_diff_p3;
  logic signed [DIFF_W-1:0] item_diff_p3;
  logic [TALLY_W-1:0] room_next_p3;

  // The flag is read a cycle ahead. An opening by the item just before is
  // not in that read yet, so it is taken from a one-entry bypass.
  logic open_read_p3;
  logic opened_last_q;
  logic [TERM_W-1:0] opened_terminal_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opened_last_q <= 1'b0;
    end else begin
      opened_last_q <= fill_opens_p3;
    end
  end

  always_ff @(posedge clk) begin
    open_read_p3 <= port_open[share_fill_item_terminal_p2];
    opened_terminal_q <= share_fill_item_terminal_p3;
  end

  assign item_open_p3 = open_read_p3 ||
      (opened_last_q && (opened_terminal_q == share_fill_item_terminal_p3));
  assign item_can_open_p3 = room_q > TALLY_W'(share_fill_overhead);
  assign opened_room_p3 = room_q - TALLY_W'(share_fill_overhead);
  assign open_diff_p3 = $signed(DIFF_W'(room_q)) - $signed(DIFF_W'(share_fill_item_unmet_p3));
  assign opened_diff_p3 = $signed(
      DIFF_W'(room_q)
  ) - $signed(
      DIFF_W'(share_fill_overhead)
  ) - $signed(
      DIFF_W'(share_fill_item_unmet_p3)
  );
  assign item_take_p3 = share_fill_item_valid_p3 && (share_fill_item_unmet_p3 != '0) &&
      (item_open_p3 || item_can_open_p3);
  assign item_room_p3 = item_open_p3 ? room_q : opened_room_p3;
  assign item_diff_p3 = item_open_p3 ? open_diff_p3 : opened_diff_p3;
  assign item_words_p3 = item_diff_p3[DIFF_W-1] ? item_room_p3 : share_fill_item_unmet_p3;
  assign room_next_p3 = item_diff_p3[DIFF_W-1] ? '0 : TALLY_W'(item_diff_p3);
  assign fill_opens_p3 = item_take_p3 && !item_open_p3;
  assign fill_share_words_p3 = item_take_p3 ? GRANT_WORDS_W'(item_words_p3) : '0;
  assign fill_share_room = GRANT_WORDS_W'(room_q);
  assign fill_share_take_p3 = item_take_p3;
  assign fill_share_open_p3 = item_open_p3;
  assign fill_share_cut_p3 = item_diff_p3[DIFF_W-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_q <= '0;
    end else if (share_fill_start) begin
      room_q <= start_room[ROOM_W-1] ? '0 : TALLY_W'(start_room);
    end else if (item_take_p3) begin
      room_q <= room_next_p3;
    end
  end

  // LAST OPEN GRANT
  // The serving order decides which grant is last, so the register is simply
  // overwritten by every grant that is open and below its maximum. Only the
  // second fill sweep, which sees the final words, offers items here.
  logic last_valid_q;
  logic short_q;
  logic [ALLOC_IDX_W-1:0] last_alloc_q;
  logic [TERM_W-1:0] last_terminal_q;
  logic last_report_req_q;
  logic [GRANT_WORDS_W-1:0] last_words_q;
  logic [GRANT_WORDS_W-1:0] last_maximum_q;
  logic item_below_maximum_p4;

  assign item_below_maximum_p4 = (share_fill_item_words_p4 != '0) &&
      (share_fill_item_words_p4 < share_fill_item_maximum_p4);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
      short_q <= 1'b0;
    end else if (share_fill_sweep_start) begin
      last_valid_q <= 1'b0;
      short_q <= 1'b0;
    end else if (share_fill_item_valid_p4) begin
      if (item_below_maximum_p4) begin
        last_valid_q <= 1'b1;
      end
      if (share_fill_item_short_p4) begin
        short_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (share_fill_item_valid_p4 && item_below_maximum_p4) begin
      last_alloc_q <= share_fill_item_alloc_p4;
      last_terminal_q <= share_fill_item_terminal_p4;
      last_report_req_q <= share_fill_item_report_req_p4;
      last_words_q <= share_fill_item_words_p4;
      last_maximum_q <= share_fill_item_maximum_p4;
    end
  end

  // EXTENSION
  // Registered, so the rewrite of the extended grant starts from flops. The
  // share waits a cycle after the sweep drains before it reads these.
  logic [GRANT_WORDS_W-1:0] last_headroom;
  logic [GRANT_WORDS_W-1:0] extend_words;

  assign last_headroom = last_maximum_q - last_words_q;
  assign extend_words = (last_valid_q && short_q && (room_q != '0)) ?
      ((TALLY_W'(last_headroom) < room_q) ? last_headroom : GRANT_WORDS_W'(room_q)) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_share_extend_words <= '0;
    end else begin
      fill_share_extend_words <= extend_words;
    end
  end

  always_ff @(posedge clk) begin
    fill_share_extend_alloc <= last_alloc_q;
    fill_share_extend_terminal <= last_terminal_q;
    fill_share_extend_report_req <= last_report_req_q;
    fill_share_extend_size <= last_words_q + extend_words;
  end

endmodule
