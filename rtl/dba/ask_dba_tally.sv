// Class reservations, request sums and weight sums of each port, formed during its first half.
module ask_dba_tally
  import ask_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned NUM_TERMS = TERMS_PER_PORT,
    localparam int unsigned TALLY_W = 17,
    localparam int unsigned OH_W = OVERHEAD_W + 2
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     dba_tally_clear,
    input  logic                     dba_tally_open_valid_g3,
    input  logic [       TERM_W-1:0] dba_tally_open_terminal_g3,
    input  logic                     dba_tally_open_granted_g3,      // g above zero
    input  logic                     dba_tally_open_non_assured_g3,  // N above zero
    input  logic                     dba_tally_open_best_effort_g3,  // B above zero
    input  logic                     dba_tally_add_valid_s2,
    input  logic [GRANT_WORDS_W-1:0] dba_tally_add_non_assured_s2,
    input  logic [GRANT_WORDS_W-1:0] dba_tally_add_best_effort_s2,
    input  logic [     WEIGHT_W-1:0] dba_tally_add_weight_s2,
    input  logic [         OH_W-1:0] dba_tally_overhead,
    input  logic                     dba_tally_store,
    input  logic [       PORT_W-1:0] dba_tally_store_port,
    input  logic [       PORT_W-1:0] dba_tally_read_port,
    output logic [      TALLY_W-1:0] tally_dba_reserve_na,
    output logic [      TALLY_W-1:0] tally_dba_reserve_be,
    output logic [      TALLY_W-1:0] tally_dba_sum_na,
    output logic [      TALLY_W-1:0] tally_dba_sum_be,
    output logic [      TALLY_W-1:0] tally_dba_weight_na,
    output logic [      TALLY_W-1:0] tally_dba_weight_be
);

  localparam logic [TALLY_W-1:0] TALLY_MAX = '1;

  typedef struct packed {
    logic [TALLY_W-1:0] reserve_na;
    logic [TALLY_W-1:0] reserve_be;
    logic [TALLY_W-1:0] sum_na;
    logic [TALLY_W-1:0] sum_be;
    logic [TALLY_W-1:0] weight_na;
    logic [TALLY_W-1:0] weight_be;
  } tally_t;

  // FIRST APPEARANCE PER TERMINAL
  // Each terminal is counted once in each of three nested sets (g, g or N,
  // any class), and a class reservation is the difference of two of them.
  // This stays right when a terminal shows its g after its N. The sets are
  // formed from the guaranteed sweep, so a terminal whose guaranteed words
  // were all cut is reserved in its class.
  logic [NUM_TERMS-1:0] seen_g_q;
  logic [NUM_TERMS-1:0] seen_gn_q;
  logic [NUM_TERMS-1:0] seen_gnb_q;
  logic [TALLY_W-1:0] reserve_g_q;
  logic [TALLY_W-1:0] reserve_gn_q;
  logic [TALLY_W-1:0] reserve_gnb_q;
  logic has_gn;
  logic has_gnb;
  logic new_g;
  logic new_gn;
  logic new_gnb;

  assign has_gn = dba_tally_open_granted_g3 || dba_tally_open_non_assured_g3;
  assign has_gnb = has_gn || dba_tally_open_best_effort_g3;
  assign new_g = dba_tally_open_valid_g3 && dba_tally_open_granted_g3 &&
      !seen_g_q[dba_tally_open_terminal_g3];
  assign new_gn = dba_tally_open_valid_g3 && has_gn && !seen_gn_q[dba_tally_open_terminal_g3];
  assign new_gnb = dba_tally_open_valid_g3 && has_gnb && !seen_gnb_q[dba_tally_open_terminal_g3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_g_q <= '0;
      seen_gn_q <= '0;
      seen_gnb_q <= '0;
      reserve_g_q <= '0;
      reserve_gn_q <= '0;
      reserve_gnb_q <= '0;
    end else if (dba_tally_clear) begin
      seen_g_q <= '0;
      seen_gn_q <= '0;
      seen_gnb_q <= '0;
      reserve_g_q <= '0;
      reserve_gn_q <= '0;
      reserve_gnb_q <= '0;
    end else begin
      if (new_g) begin
        seen_g_q[dba_tally_open_terminal_g3] <= 1'b1;
        reserve_g_q <= reserve_g_q + TALLY_W'(dba_tally_overhead);
      end
      if (new_gn) begin
        seen_gn_q[dba_tally_open_terminal_g3] <= 1'b1;
        reserve_gn_q <= reserve_gn_q + TALLY_W'(dba_tally_overhead);
      end
      if (new_gnb) begin
        seen_gnb_q[dba_tally_open_terminal_g3] <= 1'b1;
        reserve_gnb_q <= reserve_gnb_q + TALLY_W'(dba_tally_overhead);
      end
    end
  end

  // REQUEST AND WEIGHT SUMS
  // Request sums saturate above any frame, so the fit test stays exact.
  logic [TALLY_W-1:0] sum_na_q;
  logic [TALLY_W-1:0] sum_be_q;
  logic [TALLY_W-1:0] weight_na_q;
  logic [TALLY_W-1:0] weight_be_q;
  logic [  TALLY_W:0] sum_na_add;
  logic [  TALLY_W:0] sum_be_add;

  assign sum_na_add = {1'b0, sum_na_q} + (TALLY_W + 1)'(dba_tally_add_non_assured_s2);
  assign sum_be_add = {1'b0, sum_be_q} + (TALLY_W + 1)'(dba_tally_add_best_effort_s2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_na_q <= '0;
      sum_be_q <= '0;
      weight_na_q <= '0;
      weight_be_q <= '0;
    end else if (dba_tally_clear) begin
      sum_na_q <= '0;
      sum_be_q <= '0;
      weight_na_q <= '0;
      weight_be_q <= '0;
    end else if (dba_tally_add_valid_s2) begin
      sum_na_q <= sum_na_add[TALLY_W] ? TALLY_MAX : sum_na_add[TALLY_W-1:0];
      sum_be_q <= sum_be_add[TALLY_W] ? TALLY_MAX : sum_be_add[TALLY_W-1:0];
      if (dba_tally_add_non_assured_s2 != '0) begin
        weight_na_q <= weight_na_q + TALLY_W'(dba_tally_add_weight_s2);
      end
      if (dba_tally_add_best_effort_s2 != '0) begin
        weight_be_q <= weight_be_q + TALLY_W'(dba_tally_add_weight_s2);
      end
    end
  end

  // RESULTS PER PORT
  tally_t port_tally_q[NUM_PORTS];
  tally_t read_tally;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        port_tally_q[p] <= '0;
      end
    end else if (dba_tally_store) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (dba_tally_store_port == PORT_W'(p)) begin
          port_tally_q[p] <= '{
              reserve_na: reserve_gn_q - reserve_g_q,
              reserve_be: reserve_gnb_q - reserve_gn_q,
              sum_na: sum_na_q,
              sum_be: sum_be_q,
              weight_na: weight_na_q,
              weight_be: weight_be_q
          };
        end
      end
    end
  end

  always_comb begin
    read_tally = port_tally_q[0];
    for (int p = 1; p < NUM_PORTS; p++) begin
      if (dba_tally_read_port == PORT_W'(p)) begin
        read_tally = port_tally_q[p];
      end
    end
  end

  // The read is registered, so it lags a change of port by one cycle. The
  // class steps start two cycles after the port changes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tally_dba_reserve_na <= '0;
      tally_dba_reserve_be <= '0;
      tally_dba_sum_na <= '0;
      tally_dba_sum_be <= '0;
      tally_dba_weight_na <= '0;
      tally_dba_weight_be <= '0;
    end else begin
      tally_dba_reserve_na <= read_tally.reserve_na;
      tally_dba_reserve_be <= read_tally.reserve_be;
      tally_dba_sum_na <= read_tally.sum_na;
      tally_dba_sum_be <= read_tally.sum_be;
      tally_dba_weight_na <= read_tally.weight_na;
      tally_dba_weight_be <= read_tally.weight_be;
    end
  end

endmodule
