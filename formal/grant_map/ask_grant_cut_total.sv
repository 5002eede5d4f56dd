// Words and overheads ahead of a cut, and the words left there, for the rows of one port.
module ask_grant_cut_total
  import ask_pkg::*;
#(
    parameter int unsigned ALLOCS_PER_PORT = 4,
    parameter int unsigned NUM_TERMS = 4,
    localparam int unsigned TERM_IDX_W = $clog2(NUM_TERMS),
    localparam int unsigned FL_IDX_W = 6,
    localparam int unsigned SUM_W = 17,
    localparam int unsigned OH_W = OVERHEAD_W + 2,
    localparam int unsigned ACC_W = 26
) (
    input logic [ALLOCS_PER_PORT-1:0][TERM_IDX_W-1:0] row_terminal,
    input logic [ALLOCS_PER_PORT-1:0][FL_IDX_W-1:0] row_bin,
    input logic [ALLOCS_PER_PORT-1:0][SUM_W-1:0] row_guaranteed,
    input logic [ALLOCS_PER_PORT-1:0][SUM_W-1:0] row_first,
    input logic [OH_W-1:0] overhead,
    input logic cut_fits,
    input logic [FL_IDX_W-1:0] cut_level,
    input logic cut_assured,
    input logic [SUM_W-1:0] cut_left,
    input logic [NUM_TERMS-1:0] cut_open,
    output logic [ALLOCS_PER_PORT-1:0][SUM_W-1:0] cut_expected,  // words ahead of the cut
    output logic [NUM_TERMS-1:0] cut_funded,  // overhead counted ahead
    output logic cut_unfunded,  // words ahead, no overhead
    output logic signed [ACC_W-1:0] cut_total
);

  // A row below the cut level is served whole, and at the level of a cut in
  // the assured parts its first words are. When the requests fit, every
  // terminal with words has its overhead counted.
  always_comb begin
    cut_unfunded = 1'b0;
    for (int t = 0; t < NUM_TERMS; t++) begin
      cut_funded[t] = cut_fits ? 1'b0 : cut_open[t];
    end
    for (int i = 0; i < ALLOCS_PER_PORT; i++) begin
      if (cut_fits || (row_bin[i] < cut_level)) begin
        cut_expected[i] = row_guaranteed[i];
      end else if ((row_bin[i] == cut_level) && cut_assured) begin
        cut_expected[i] = row_first[i];
      end else begin
        cut_expected[i] = '0;
      end
      if (cut_fits && (row_guaranteed[i] != '0)) begin
        cut_funded[row_terminal[i]] = 1'b1;
      end
    end
    for (int i = 0; i < ALLOCS_PER_PORT; i++) begin
      if ((cut_expected[i] != '0) && !cut_funded[row_terminal[i]]) begin
        cut_unfunded = 1'b1;
      end
    end
  end

  always_comb begin
    cut_total = ACC_W'(cut_left);
    for (int i = 0; i < ALLOCS_PER_PORT; i++) begin
      cut_total = cut_total + ACC_W'(cut_expected[i]);
    end
    for (int t = 0; t < NUM_TERMS; t++) begin
      if (cut_funded[t]) begin
        cut_total = cut_total + ACC_W'(overhead);
      end
    end
  end

endmodule
