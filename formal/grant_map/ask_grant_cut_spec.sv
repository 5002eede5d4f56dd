// Cut of one port's guaranteed requests, computed from the stored rows as the unit note states it.
module ask_grant_cut_spec
  import ask_pkg::*;
#(
    parameter int unsigned ALLOCS_PER_PORT = 4,
    parameter int unsigned NUM_TERMS = 4,
    parameter int unsigned MAX_FRAMES_LEFT = 2,
    localparam int unsigned TERM_IDX_W = $clog2(NUM_TERMS),
    localparam int unsigned FL_IDX_W = 6,
    localparam int unsigned SUM_W = 17,
    localparam int unsigned CAP_W = 19,
    localparam int unsigned OH_W = OVERHEAD_W + 2
) (
    input logic [ALLOCS_PER_PORT-1:0][TERM_IDX_W-1:0] row_terminal,
    input logic [ALLOCS_PER_PORT-1:0][FL_IDX_W-1:0] row_bin,
    input logic [ALLOCS_PER_PORT-1:0][SUM_W-1:0] row_guaranteed,
    input logic [ALLOCS_PER_PORT-1:0][SUM_W-1:0] row_first,
    input logic [OH_W-1:0] overhead,
    input logic signed [CAP_W-1:0] room,
    output logic spec_fits,
    output logic [FL_IDX_W-1:0] spec_level,
    output logic spec_assured,
    output logic [SUM_W-1:0] spec_left,
    output logic [NUM_TERMS-1:0] spec_open,
    output logic [NUM_TERMS-1:0] spec_seen,
    output logic [ALLOCS_PER_PORT-1:0][SUM_W-1:0] spec_expected,  // words ahead of the cut
    output logic [NUM_TERMS-1:0] spec_funded,  // overhead ahead of the cut
    output logic signed [25:0] spec_total,
    output logic signed [2*MAX_FRAMES_LEFT:0][25:0] spec_ahead  // load ahead of every part
);

  localparam int unsigned NUM_PARTS = 2 * MAX_FRAMES_LEFT;
  localparam int unsigned PART_W = FL_IDX_W + 1;
  localparam int unsigned ACC_W = 26;

  // FIRST PART OF EVERY TERMINAL
  // Part 2b holds the first words of bin b and part 2b + 1 the rest. A
  // terminal's first part is the earliest part in which one of its rows has
  // words.
  logic [PART_W-1:0] term_part[NUM_TERMS];
  logic [PART_W-1:0] row_part;

  always_comb begin
    for (int t = 0; t < NUM_TERMS; t++) begin
      spec_seen[t] = 1'b0;
      term_part[t] = '0;
    end
    for (int i = 0; i < ALLOCS_PER_PORT; i++) begin
      row_part = (row_first[i] != '0) ? {row_bin[i], 1'b0} : {row_bin[i], 1'b1};
      if (row_guaranteed[i] != '0) begin
        if (!spec_seen[row_terminal[i]] || (row_part < term_part[row_terminal[i]])) begin
          term_part[row_terminal[i]] = row_part;
        end
        spec_seen[row_terminal[i]] = 1'b1;
      end
    end
  end

  // LOAD AHEAD OF EVERY PART
  // Summed row by row for each part on its own, in the same form as the
  // words ahead of the cut below.
  function automatic logic [SUM_W-1:0] words_ahead(input int i, input int p);
    words_ahead = '0;
    if ((2 * int'(row_bin[i])) < p) begin
      words_ahead = words_ahead + row_first[i];
    end
    if ((2 * int'(row_bin[i]) + 1) < p) begin
      words_ahead = words_ahead + (row_guaranteed[i] - row_first[i]);
    end
  endfunction

  function automatic logic signed [ACC_W-1:0] load_ahead(input int p);
    load_ahead = '0;
    for (int i = 0; i < ALLOCS_PER_PORT; i++) begin
      load_ahead = load_ahead + ACC_W'(words_ahead(i, p));
    end
    for (int t = 0; t < NUM_TERMS; t++) begin
      if (spec_seen[t] && (int'(term_part[t]) < p)) begin
        load_ahead = load_ahead + ACC_W'(overhead);
      end
    end
  endfunction

  // CUT
  // The first part whose load with the load ahead passes the room is cut,
  // with the room less the load ahead left to share, or nothing when that is
  // below zero.
  logic [PART_W-1:0] cut_part;
  logic [PART_W:0] served_parts;
  logic signed [ACC_W-1:0] left_raw;

  always_comb begin
    spec_fits = 1'b1;
    cut_part  = '0;
    for (int p = NUM_PARTS - 1; p >= 0; p--) begin
      if (load_ahead(p + 1) > ACC_W'(room)) begin
        spec_fits = 1'b0;
        cut_part  = PART_W'(p);
      end
    end
    served_parts = spec_fits ? (PART_W + 1)'(NUM_PARTS) : (PART_W + 1)'(cut_part);
    left_raw = spec_fits ? '0 : ACC_W'(room) - load_ahead(int'(cut_part));
    spec_level = cut_part[PART_W-1:1];
    spec_assured = cut_part[0];
    spec_left = (left_raw < 0) ? '0 : SUM_W'(left_raw);
    for (int t = 0; t < NUM_TERMS; t++) begin
      spec_open[t]   = spec_seen[t] && (term_part[t] < cut_part);
      spec_funded[t] = spec_seen[t] && ((PART_W + 1)'(term_part[t]) < served_parts);
    end
    for (int i = 0; i < ALLOCS_PER_PORT; i++) begin
      spec_expected[i] = words_ahead(i, int'(served_parts));
    end
  end

  assign spec_total = load_ahead(int'(served_parts)) + ACC_W'(spec_left);

  for (genvar p = 0; p <= NUM_PARTS; p++) begin : g_ahead
    assign spec_ahead[p] = load_ahead(p);
  end

endmodule
