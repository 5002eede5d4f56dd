// Books of one guaranteed sweep: the fallback map's tally against what its cut left to hand out.
module ask_grant_sweep_books
  import ask_pkg::*;
#(
    parameter int unsigned ALLOCS_PER_PORT = 4,
    parameter int unsigned NUM_TERMS = 4,
    localparam int unsigned ALLOC_IDX_W = $clog2(ALLOCS_PER_PORT),
    localparam int unsigned TERM_IDX_W = $clog2(NUM_TERMS),
    localparam int unsigned SUM_W = 17,
    localparam int unsigned OH_W = OVERHEAD_W + 2,
    localparam int unsigned ACC_W = 26
) (
    input logic clk,
    input logic rst_n,
    input logic sweep_start,
    input logic [ALLOCS_PER_PORT-1:0][TERM_IDX_W-1:0] row_terminal,
    input logic [ALLOCS_PER_PORT-1:0][SUM_W-1:0] row_guaranteed,
    input logic [OH_W-1:0] overhead,
    input logic [ALLOCS_PER_PORT-1:0][SUM_W-1:0] cut_expected,
    input logic [NUM_TERMS-1:0] cut_funded,
    input logic signed [ACC_W-1:0] cut_total,
    input logic grant_valid,
    input logic [ALLOC_IDX_W-1:0] grant_alloc,
    input logic [TERM_IDX_W-1:0] grant_terminal,
    input logic [GRANT_WORDS_W-1:0] grant_size,
    input logic [SUM_W-1:0] sweep_left,  // words left at the cut
    input logic sweep_opened_last,  // last item opened its terminal
    output logic signed [ACC_W-1:0] tally,
    output logic books_wrong,
    output logic over_room,
    output logic grant_twice,
    output logic grant_over_request,
    output logic grant_row_wrong
);

  // TALLY OF THE FALLBACK MAP
  logic [NUM_TERMS-1:0] opened_q;
  logic [ALLOCS_PER_PORT-1:0] granted_q;
  logic signed [ACC_W-1:0] tally_q;
  logic grant_opens;

  assign grant_opens = grant_valid && (grant_size != '0) && !opened_q[grant_terminal];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opened_q  <= '0;
      granted_q <= '0;
      tally_q   <= '0;
    end else if (sweep_start) begin
      opened_q  <= '0;
      granted_q <= '0;
      tally_q   <= '0;
    end else if (grant_valid) begin
      granted_q[grant_alloc] <= 1'b1;
      tally_q <= tally_q + ACC_W'(grant_size) + (grant_opens ? ACC_W'(overhead) : '0);
      if (grant_opens) begin
        opened_q[grant_terminal] <= 1'b1;
      end
    end
  end

  assign tally = tally_q;

  // WORDS STILL TO COME
  // The tally, the words ahead of the cut not yet granted, the cut words of
  // the item in the last stage, the overheads ahead of the cut not yet
  // charged and the words left at the cut always add up to what the cut left
  // to hand out.
  logic started_q;
  logic signed [ACC_W-1:0] start_total_q;
  logic signed [ACC_W-1:0] still_to_come;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      start_total_q <= '0;
    end else if (sweep_start) begin
      started_q <= 1'b1;
      start_total_q <= cut_total;
    end
  end

  always_comb begin
    still_to_come = ACC_W'(sweep_left);
    for (int i = 0; i < ALLOCS_PER_PORT; i++) begin
      if (!granted_q[i]) begin
        still_to_come = still_to_come + ACC_W'(cut_expected[i]);
      end
    end
    for (int t = 0; t < NUM_TERMS; t++) begin
      if (cut_funded[t] && !opened_q[t]) begin
        still_to_come = still_to_come + ACC_W'(overhead);
      end
    end
    if (grant_valid) begin
      still_to_come = still_to_come + ACC_W'(grant_size) - ACC_W'(cut_expected[grant_alloc]) +
          (sweep_opened_last ? ACC_W'(overhead) : '0);
    end
  end

  // PROPERTIES
  assign books_wrong = started_q && (tally_q + still_to_come != start_total_q);
  assign over_room = started_q && (tally_q > start_total_q);
  assign grant_twice = grant_valid && granted_q[grant_alloc];
  assign grant_over_request = grant_valid && (SUM_W'(grant_size) > row_guaranteed[grant_alloc]);
  assign grant_row_wrong = grant_valid && (grant_terminal != row_terminal[grant_alloc]);

endmodule
