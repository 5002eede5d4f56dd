// Stand-in for the cut in the engine proof: any result, after any scan time, with the room of its start.
module ask_dba_cut
  import ask_pkg::*;
#(
    parameter int unsigned NUM_TERMS = TERMS_PER_PORT,
    parameter int unsigned MAX_FRAMES_LEFT = 64,
    localparam int unsigned FL_IDX_W = 6,
    localparam int unsigned SUM_W = 17,
    localparam int unsigned CAP_W = 19,
    localparam int unsigned OH_W = OVERHEAD_W + 2
) (
    input logic clk,
    input logic rst_n,
    input logic dba_cut_clear,
    input logic dba_cut_add_valid_s2,
    input logic [TERM_W-1:0] dba_cut_add_terminal_s2,
    input logic [FL_IDX_W-1:0] dba_cut_add_bin_s2,
    input logic [SUM_W-1:0] dba_cut_add_words_s2,
    input logic [SUM_W-1:0] dba_cut_add_first_s2,
    input logic [OH_W-1:0] dba_cut_overhead,
    input logic dba_cut_start,
    input logic [WORD_POS_W-1:0] dba_cut_frame_words,
    input logic [WORD_POS_W-1:0] dba_cut_quiet_words,
    output logic cut_dba_busy,
    output logic cut_dba_fits,
    output logic [FL_IDX_W-1:0] cut_dba_level,
    output logic cut_dba_assured,
    output logic [SUM_W-1:0] cut_dba_left,
    output logic signed [CAP_W-1:0] cut_dba_room,
    output logic [NUM_TERMS-1:0] cut_dba_open
);

  // SCAN
  // Busy from the cycle after the start until the harness ends the scan. The
  // results change only then, so they hold through the guaranteed sweep.
  logic busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      cut_dba_room <= '0;
      cut_dba_fits <= 1'b0;
      cut_dba_level <= '0;
      cut_dba_assured <= 1'b0;
      cut_dba_left <= '0;
      cut_dba_open <= '0;
    end else if (dba_cut_start) begin
      busy_q <= 1'b1;
      cut_dba_room <= $signed(CAP_W'(dba_cut_frame_words)) - $signed(CAP_W'(dba_cut_quiet_words));
    end else if (busy_q && ask_grant_engine_proof.env_cut_done) begin
      busy_q <= 1'b0;
      cut_dba_fits <= ask_grant_engine_proof.env_cut_fits;
      cut_dba_level <= FL_IDX_W'(ask_grant_engine_proof.env_cut_level);
      cut_dba_assured <= ask_grant_engine_proof.env_cut_assured;
      cut_dba_left <= SUM_W'(ask_grant_engine_proof.env_cut_left);
      cut_dba_open <= NUM_TERMS'(ask_grant_engine_proof.env_cut_open);
    end
  end

  assign cut_dba_busy = busy_q;

  logic inputs_unused;
  assign inputs_unused = ^{dba_cut_clear, dba_cut_add_valid_s2, dba_cut_add_terminal_s2, dba_cut_add_bin_s2,
                           dba_cut_add_words_s2, dba_cut_add_first_s2, dba_cut_overhead};

endmodule
