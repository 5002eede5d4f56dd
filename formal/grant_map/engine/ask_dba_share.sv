// Stand-in for the class and fill steps in the engine proof: any reads and grants while busy.
module ask_dba_share
  import ask_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned ALLOCS_PER_PORT = 512,
    parameter int unsigned NUM_TERMS = TERMS_PER_PORT,
    localparam int unsigned ALLOC_IDX_W = $clog2(ALLOCS_PER_PORT),
    localparam int unsigned TALLY_W = 17,
    localparam int unsigned ROOM_W = 19,
    localparam int unsigned OH_W = OVERHEAD_W + 2
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic        [       PORT_W-1:0] dba_share_port,
    input  logic        [  ALLOC_IDX_W-1:0] dba_share_rotate,
    input  logic        [         OH_W-1:0] dba_share_overhead,
    input  logic        [   WORD_POS_W-1:0] dba_share_frame_words,
    input  logic        [   WORD_POS_W-1:0] dba_share_quiet_words,
    input  logic                            dba_share_clear,
    input  logic signed [       ROOM_W-1:0] dba_share_room,
    input  logic                            dba_share_clipped,
    input  logic                            dba_share_guaranteed_valid_g3,
    input  logic        [  ALLOC_IDX_W-1:0] dba_share_guaranteed_alloc_g3,
    input  logic        [       TERM_W-1:0] dba_share_guaranteed_terminal_g3,
    input  logic        [GRANT_WORDS_W-1:0] dba_share_guaranteed_words_g3,
    input  logic                            dba_share_guaranteed_done,
    input  logic        [      TALLY_W-1:0] dba_share_reserve_na,
    input  logic        [      TALLY_W-1:0] dba_share_reserve_be,
    input  logic        [      TALLY_W-1:0] dba_share_sum_na,
    input  logic        [      TALLY_W-1:0] dba_share_sum_be,
    input  logic        [      TALLY_W-1:0] dba_share_weight_na,
    input  logic        [      TALLY_W-1:0] dba_share_weight_be,
    input  logic                            dba_share_start,
    input  logic                            dba_share_place_idle,
    output logic                            share_dba_busy,
    output logic                            share_dba_read_valid,
    output logic        [  ALLOC_IDX_W-1:0] share_dba_read_alloc,
    input  logic        [       TERM_W-1:0] dba_share_terminal_p1,
    input  logic                            dba_share_report_req_p1,
    input  logic        [      TALLY_W-1:0] dba_share_guaranteed_p1,
    input  logic        [GRANT_WORDS_W-1:0] dba_share_non_assured_p1,
    input  logic        [GRANT_WORDS_W-1:0] dba_share_best_effort_p1,
    input  logic        [     WEIGHT_W-1:0] dba_share_weight_p1,
    input  logic        [GRANT_WORDS_W-1:0] dba_share_maximum_p1,
    output logic                            share_dba_grant_valid,
    output logic        [  ALLOC_IDX_W-1:0] share_dba_grant_alloc,
    output logic        [       TERM_W-1:0] share_dba_grant_terminal,
    output logic                            share_dba_grant_report_req,
    output logic        [GRANT_WORDS_W-1:0] share_dba_grant_size,
    output logic                            share_dba_grant_extend,
    output logic        [GRANT_WORDS_W-1:0] share_dba_grant_extra
);

  // BUSY FROM THE START UNTIL THE HARNESS ENDS IT
  // Grants go to placement, and the share ends, only once placement has been
  // idle after the start, because the fill waits for the end of its clear
  // walk.
  logic busy_q;
  logic place_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      place_ready_q <= 1'b0;
    end else if (dba_share_start) begin
      busy_q <= 1'b1;
      place_ready_q <= 1'b0;
    end else begin
      if (place_ready_q && ask_grant_engine_proof.env_share_done) begin
        busy_q <= 1'b0;
      end
      if (busy_q && dba_share_place_idle) begin
        place_ready_q <= 1'b1;
      end
    end
  end

  assign share_dba_busy = busy_q;

  // READS AND GRANTS
  assign share_dba_read_valid = busy_q && ask_grant_engine_proof.env_share_read;
  assign share_dba_read_alloc = ALLOC_IDX_W'(ask_grant_engine_proof.env_share_read_alloc);
  assign share_dba_grant_valid = busy_q && place_ready_q && ask_grant_engine_proof.env_share_grant;
  assign share_dba_grant_alloc = ALLOC_IDX_W'(ask_grant_engine_proof.env_share_grant_alloc);
  assign share_dba_grant_terminal = TERM_W'(ask_grant_engine_proof.env_share_grant_terminal);
  assign share_dba_grant_report_req = ask_grant_engine_proof.env_share_grant_report_req;
  assign share_dba_grant_size = GRANT_WORDS_W'(ask_grant_engine_proof.env_share_grant_size);
  assign share_dba_grant_extend = ask_grant_engine_proof.env_share_grant_extend;
  assign share_dba_grant_extra = GRANT_WORDS_W'(ask_grant_engine_proof.env_share_grant_extra);

  logic inputs_unused;
  assign inputs_unused = ^{dba_share_port, dba_share_rotate, dba_share_overhead, dba_share_frame_words,
                           dba_share_quiet_words, dba_share_clear, dba_share_room, dba_share_clipped,
                           dba_share_guaranteed_valid_g3, dba_share_guaranteed_alloc_g3,
                           dba_share_guaranteed_terminal_g3, dba_share_guaranteed_words_g3,
                           dba_share_guaranteed_done, dba_share_reserve_na, dba_share_reserve_be,
                           dba_share_sum_na, dba_share_sum_be, dba_share_weight_na, dba_share_weight_be,
                           dba_share_terminal_p1, dba_share_report_req_p1,
                           dba_share_guaranteed_p1, dba_share_non_assured_p1, dba_share_best_effort_p1,
                           dba_share_weight_p1, dba_share_maximum_p1};

endmodule
