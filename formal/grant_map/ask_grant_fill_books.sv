// Books of one port's fill: granted and filled words, overheads and the words left against the room.
module ask_grant_fill_books
  import ask_pkg::*;
#(
    parameter int unsigned NUM_TERMS = 4,
    localparam int unsigned TERM_IDX_W = $clog2(NUM_TERMS),
    localparam int unsigned TALLY_W = 17,
    localparam int unsigned OH_W = OVERHEAD_W + 2,
    localparam int unsigned ACC_W = 22
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     fill_clear,
    input  logic [         OH_W-1:0] overhead,
    input  logic [   WORD_POS_W-1:0] frame_words,
    input  logic [   WORD_POS_W-1:0] quiet_words,
    input  logic                     grant_valid,
    input  logic [   TERM_IDX_W-1:0] grant_terminal,
    input  logic [GRANT_WORDS_W-1:0] grant_words,
    input  logic                     fill_start,
    input  logic                     item_valid_p3,
    input  logic [   TERM_IDX_W-1:0] item_terminal_p3,
    input  logic [      TALLY_W-1:0] item_unmet_p3,
    input  logic [GRANT_WORDS_W-1:0] fill_words_p3,
    input  logic                     extend,
    input  logic [GRANT_WORDS_W-1:0] extend_words,
    input  logic [GRANT_WORDS_W-1:0] extend_size,
    input  logic [   TERM_IDX_W-1:0] extend_terminal,
    input  logic [    NUM_TERMS-1:0] fill_open,            // the fill's own open flags and sums
    input  logic [      TALLY_W-1:0] fill_granted,
    input  logic [      TALLY_W-1:0] fill_reserve,
    input  logic [      TALLY_W-1:0] fill_room,
    input  logic                     fill_last_valid,
    input  logic [GRANT_WORDS_W-1:0] fill_last_words,
    input  logic [GRANT_WORDS_W-1:0] fill_last_maximum,
    input  logic [   TERM_IDX_W-1:0] fill_last_terminal,
    output logic [    NUM_TERMS-1:0] open,
    output logic                     filling,
    output logic                     books_differ,
    output logic                     reserve_wrong,
    output logic                     room_broken,
    output logic                     fill_over_unmet,
    output logic                     extension_over_room,
    output logic                     extension_wrong,
    output logic                     last_wrong,
    output logic                     map_over_room
);

  // WORDS HANDED OUT SINCE THE CLEAR
  // Granted words, fill words and one overhead for every terminal that holds
  // either.
  logic [NUM_TERMS-1:0] open_q;
  logic filling_q;
  logic [ACC_W-1:0] granted_q;
  logic [ACC_W-1:0] filled_q;
  logic signed [ACC_W-1:0] room_start_q;  // the frame less the window at the fill start
  logic room_short_q;  // granted words and overheads passed that room
  logic [ACC_W-1:0] open_overheads;
  logic signed [ACC_W-1:0] start_room;

  always_comb begin
    open_overheads = '0;
    for (int t = 0; t < NUM_TERMS; t++) begin
      if (open_q[t]) begin
        open_overheads = open_overheads + ACC_W'(overhead);
      end
    end
  end

  assign start_room = $signed(
      ACC_W'(frame_words)
  ) - $signed(
      ACC_W'(quiet_words)
  ) - $signed(
      granted_q
  ) - $signed(
      open_overheads
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
      filling_q <= 1'b0;
      granted_q <= '0;
      filled_q <= '0;
      room_start_q <= '0;
      room_short_q <= 1'b0;
    end else if (fill_clear) begin
      open_q <= '0;
      filling_q <= 1'b0;
      granted_q <= '0;
      filled_q <= '0;
      room_start_q <= '0;
      room_short_q <= 1'b0;
    end else begin
      if (grant_valid) begin
        granted_q <= granted_q + ACC_W'(grant_words);
        if (grant_words != '0) begin
          open_q[grant_terminal] <= 1'b1;
        end
      end
      if (fill_start) begin
        filling_q <= 1'b1;
        room_start_q <= $signed(ACC_W'(frame_words)) - $signed(ACC_W'(quiet_words));
        room_short_q <= start_room < 0;
      end
      if (item_valid_p3) begin
        filled_q <= filled_q + ACC_W'(fill_words_p3);
        if (fill_words_p3 != '0) begin
          open_q[item_terminal_p3] <= 1'b1;
        end
      end
    end
  end

  assign open = open_q;
  assign filling = filling_q;

  // PROPERTIES
  // Before the fill, the reservation is one overhead for every open
  // terminal. From the fill start on, what is handed out plus the words left
  // is the room, or nothing is filled when the grants had already passed it.
  logic [ACC_W-1:0] handed_out;

  assign handed_out = granted_q + filled_q + open_overheads;
  assign books_differ = (fill_open != open_q) || (ACC_W'(fill_granted) != granted_q) ||
      (!filling_q && (filled_q != '0));
  assign reserve_wrong = !filling_q && (ACC_W'(fill_reserve) != open_overheads);
  assign room_broken = filling_q && (room_short_q ? ((fill_room != '0) || (filled_q != '0)) :
      ((room_start_q < 0) || ($signed(
      handed_out
  ) > room_start_q) || ($signed(
      handed_out + ACC_W'(fill_room)
  ) != room_start_q)));
  assign fill_over_unmet = item_valid_p3 && (TALLY_W'(fill_words_p3) > item_unmet_p3);
  assign extension_over_room = extend && (TALLY_W'(extend_words) > fill_room);
  assign extension_wrong = extend && (extend_words != '0) &&
      ((extend_size != extend_words + fill_last_words) || (fill_last_words == '0) ||
       (extend_size > fill_last_maximum) || !open_q[extend_terminal]);
  assign map_over_room = extend && filling_q && !room_short_q && ($signed(
      handed_out + ACC_W'(extend_words)
  ) > room_start_q);

  // The last open grant below its maximum, kept for the extension
  assign last_wrong = filling_q && fill_last_valid && ((fill_last_words == '0) ||
      (fill_last_words >= fill_last_maximum) || !open_q[fill_last_terminal]);

endmodule
