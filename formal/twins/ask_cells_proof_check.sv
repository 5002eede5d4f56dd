// Concurrent twins of cell conservation, bound to the cell proof harness.
module ask_cells_proof_check #(
    parameter  int unsigned RETURN_BOUND = 64,
    localparam int unsigned AGE_W        = $clog2(RETURN_BOUND + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             handout_pick,
    input logic             pick_return,
    input logic             pick_release,
    input logic [      1:0] pick_state_q,
    input logic [AGE_W-1:0] pick_age_q,
    input logic             pick_listed_q,
    input logic             pick_queue_nonempty,
    input logic             pop_returns_pick,
    input logic             pop_first_is_pick_first
);

  localparam logic [1:0] SYM_FREE = 2'd0;
  localparam logic [1:0] SYM_RELEASED = 2'd2;

  // NEVER HANDED OUT TWICE
  assert property (@(posedge clk) disable iff (!rst_n) handout_pick |-> pick_state_q == SYM_FREE);

  // RETURNED ONCE, AND ONLY AFTER ITS FRAME IS GIVEN UP
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_return |-> pick_state_q == SYM_RELEASED || pick_release);

  // RETURNED WITHIN THE BOUND
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_state_q == SYM_RELEASED |-> pick_age_q < AGE_W'(RETURN_BOUND));

  // KEPT BY ITS QUEUE AND HANDED BACK IN TURN
  assert property (@(posedge clk) disable iff (!rst_n) pick_listed_q |-> pick_queue_nonempty);
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_returns_pick |-> pop_first_is_pick_first);

endmodule

bind ask_cells_proof ask_cells_proof_check #(
    .RETURN_BOUND(RETURN_BOUND)
) u_ask_cells_proof_check (
    .clk(clk),
    .rst_n(rst_n),
    .handout_pick(handout_pick),
    .pick_return(pick_return),
    .pick_release(pick_release),
    .pick_state_q(pick_state_q),
    .pick_age_q(pick_age_q),
    .pick_listed_q(pick_listed_q),
    .pick_queue_nonempty(u_list.nonempty_q[pick_queue_q]),
    .pop_returns_pick(qm_sch_pop_valid && pop_holds_pick_q),
    .pop_first_is_pick_first(qm_sch_pop_desc.first_cell == CELL_W'(pick_first_q))
);
