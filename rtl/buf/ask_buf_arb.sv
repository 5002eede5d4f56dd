// Round-robin arbiter with a one-hot grant and a pointer that moves past each accepted winner.
module ask_buf_arb #(
    parameter int unsigned NUM_REQ = 4
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [NUM_REQ-1:0] req,
    input  logic               advance,  // the granted request was taken
    output logic [NUM_REQ-1:0] grant
);

  logic [NUM_REQ-1:0] above_mask;  // requests after the last winner
  logic [NUM_REQ-1:0] req_above;
  logic [NUM_REQ-1:0] pick_from;
  logic [NUM_REQ-1:0] upto_grant;

  // LOWEST REQUEST AFTER THE POINTER, ELSE LOWEST OVERALL
  assign req_above = req & above_mask;
  assign pick_from = (req_above != '0) ? req_above : req;

  always_comb begin
    grant = '0;
    for (int i = NUM_REQ - 1; i >= 0; i--) begin
      if (pick_from[i]) begin
        grant = '0;
        grant[i] = 1'b1;
      end
    end
  end

  // POINTER
  assign upto_grant = grant | (grant - NUM_REQ'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_mask <= '1;
    end else if (advance && (grant != '0)) begin
      above_mask <= ~upto_grant;
    end
  end

endmodule
