// Concurrent twins of cell conservation, bound to the cell proof harness.
module ask_cells_proof_check #(
    parameter  int unsigned RETURN_BOUND = 64,
    parameter  int unsigned NUM_CELLS    = 4,
    parameter  int unsigned NUM_SOURCES  = 2,
    parameter  int unsigned NUM_QUEUES   = 2,
    localparam int unsigned AGE_W        = $clog2(RETURN_BOUND + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   handout_pick,
    input logic                   pick_return,
    input logic                   pick_release,
    input logic [            1:0] pick_state_q,
    input logic [      AGE_W-1:0] pick_open_age_q,
    input logic                   pick_listed_q,
    input logic                   pick_queue_nonempty,
    input logic                   pop_returns_pick,
    input logic                   pop_first_is_pick_first,
    input logic [  NUM_CELLS-1:0] cell_once,
    input logic [            1:0] free_tally,
    input logic [            1:0] free_pointers,
    input logic [NUM_SOURCES-1:0] source_pointers,
    input logic [NUM_SOURCES-1:0] source_sizes,
    input logic [ NUM_QUEUES-1:0] queue_state,
    input logic [ NUM_QUEUES-1:0] queue_sizes,
    input logic                   command_pointers,
    input logic                   command_sizes,
    input logic                   chain_list_sizes,
    input logic                   ingress_order,
    input logic                   decision_order,
    input logic                   scheduler_order,
    input logic                   pick_state_valid,
    input logic                   build_chain,
    input logic                   request_state,
    input logic                   answer_state,
    input logic                   decision_size,
    input logic                   push_size,
    input logic                   pop_size,
    input logic                   read_size,
    input logic                   reclaim_sizes,
    input logic                   chain_list_state,
    input logic                   walker_state,
    input logic                   reader_state,
    input logic                   pick_free_place,
    input logic                   pick_released_place,
    input logic                   pick_building,
    input logic                   pick_decision,
    input logic                   pick_push,
    input logic                   pick_listed,
    input logic                   pick_position,
    input logic                   pick_pop,
    input logic                   pick_read,
    input logic                   pick_first_building,
    input logic                   pick_first_queued,
    input logic                   pick_pulse_age,
    input logic                   pick_source_age,
    input logic                   pick_walk_age,
    input logic                   walk_hold_budget,
    input logic                   pop_pace,
    input logic                   out_state,
    input logic                   link_fetch,
    input logic                   turn_state,
    input logic                   open_age_order,
    input logic                   pick_read_age
);

  localparam logic [1:0] SYM_FREE = 2'd0;
  localparam logic [1:0] SYM_RELEASED = 2'd2;

  // NEVER HANDED OUT TWICE
  assert property (@(posedge clk) disable iff (!rst_n) handout_pick |-> pick_state_q == SYM_FREE);

  // RETURNED ONCE, AND ONLY AFTER ITS FRAME IS GIVEN UP
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_return |-> pick_state_q == SYM_RELEASED || pick_release);

  // RETURNED WITHIN THE BOUND OF OPEN CYCLES
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_state_q == SYM_RELEASED |-> pick_open_age_q < AGE_W'(RETURN_BOUND));

  // KEPT BY ITS QUEUE AND HANDED BACK IN TURN
  assert property (@(posedge clk) disable iff (!rst_n) pick_listed_q |-> pick_queue_nonempty);
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_returns_pick |-> pop_first_is_pick_first);

  // INDUCTION INVARIANTS
  for (genvar c = 0; c < NUM_CELLS; c++) begin : g_cell
    assert property (@(posedge clk) disable iff (!rst_n) cell_once[c]);
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    assert property (@(posedge clk) disable iff (!rst_n) free_tally[b]);
    assert property (@(posedge clk) disable iff (!rst_n) free_pointers[b]);
  end

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_source
    assert property (@(posedge clk) disable iff (!rst_n) source_pointers[s]);
    assert property (@(posedge clk) disable iff (!rst_n) source_sizes[s]);
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    assert property (@(posedge clk) disable iff (!rst_n) queue_state[q]);
    assert property (@(posedge clk) disable iff (!rst_n) queue_sizes[q]);
  end

  assert property (@(posedge clk) disable iff (!rst_n) command_pointers);
  assert property (@(posedge clk) disable iff (!rst_n) command_sizes);
  assert property (@(posedge clk) disable iff (!rst_n) chain_list_sizes);
  assert property (@(posedge clk) disable iff (!rst_n) ingress_order);
  assert property (@(posedge clk) disable iff (!rst_n) decision_order);
  assert property (@(posedge clk) disable iff (!rst_n) scheduler_order);
  assert property (@(posedge clk) disable iff (!rst_n) pick_state_valid);
  assert property (@(posedge clk) disable iff (!rst_n) build_chain);
  assert property (@(posedge clk) disable iff (!rst_n) request_state);
  assert property (@(posedge clk) disable iff (!rst_n) answer_state);
  assert property (@(posedge clk) disable iff (!rst_n) decision_size);
  assert property (@(posedge clk) disable iff (!rst_n) push_size);
  assert property (@(posedge clk) disable iff (!rst_n) pop_size);
  assert property (@(posedge clk) disable iff (!rst_n) read_size);
  assert property (@(posedge clk) disable iff (!rst_n) reclaim_sizes);
  assert property (@(posedge clk) disable iff (!rst_n) chain_list_state);
  assert property (@(posedge clk) disable iff (!rst_n) walker_state);
  assert property (@(posedge clk) disable iff (!rst_n) reader_state);
  assert property (@(posedge clk) disable iff (!rst_n) pick_free_place);
  assert property (@(posedge clk) disable iff (!rst_n) pick_released_place);
  assert property (@(posedge clk) disable iff (!rst_n) pick_building);
  assert property (@(posedge clk) disable iff (!rst_n) pick_decision);
  assert property (@(posedge clk) disable iff (!rst_n) pick_push);
  assert property (@(posedge clk) disable iff (!rst_n) pick_listed);
  assert property (@(posedge clk) disable iff (!rst_n) pick_position);
  assert property (@(posedge clk) disable iff (!rst_n) pick_pop);
  assert property (@(posedge clk) disable iff (!rst_n) pick_read);
  assert property (@(posedge clk) disable iff (!rst_n) pick_first_building);
  assert property (@(posedge clk) disable iff (!rst_n) pick_first_queued);

  // AGE OF A RELEASED PICKED CELL BY ITS PLACE
  assert property (@(posedge clk) disable iff (!rst_n) pick_pulse_age);
  assert property (@(posedge clk) disable iff (!rst_n) pick_source_age);
  assert property (@(posedge clk) disable iff (!rst_n) pick_walk_age);
  assert property (@(posedge clk) disable iff (!rst_n) walk_hold_budget);
  assert property (@(posedge clk) disable iff (!rst_n) pop_pace);
  assert property (@(posedge clk) disable iff (!rst_n) out_state);
  assert property (@(posedge clk) disable iff (!rst_n) link_fetch);
  assert property (@(posedge clk) disable iff (!rst_n) turn_state);
  assert property (@(posedge clk) disable iff (!rst_n) open_age_order);
  assert property (@(posedge clk) disable iff (!rst_n) pick_read_age);

endmodule

bind ask_cells_proof ask_cells_proof_check #(
    .RETURN_BOUND(RETURN_BOUND),
    .NUM_CELLS(NUM_CELLS),
    .NUM_SOURCES(NUM_SOURCES),
    .NUM_QUEUES(NUM_QUEUES)
) u_ask_cells_proof_check (
    .clk(clk),
    .rst_n(rst_n),
    .handout_pick(handout_pick),
    .pick_return(pick_return),
    .pick_release(pick_release),
    .pick_state_q(pick_state_q),
    .pick_open_age_q(pick_open_age_q),
    .pick_listed_q(pick_listed_q),
    .pick_queue_nonempty(u_list.nonempty_q[pick_queue_q]),
    .pop_returns_pick(qm_sch_pop_valid && pop_holds_pick_q),
    .pop_first_is_pick_first(qm_sch_pop_desc.first_cell == CELL_W'(pick_first_q)),
    .cell_once(cell_once),
    .free_tally(free_tally),
    .free_pointers(free_pointers),
    .source_pointers(source_pointers),
    .source_sizes(source_sizes),
    .queue_state(queue_state),
    .queue_sizes(queue_sizes),
    .command_pointers(command_pointers),
    .command_sizes(command_sizes),
    .chain_list_sizes(chain_list_sizes),
    .ingress_order(ingress_order),
    .decision_order(decision_order),
    .scheduler_order(scheduler_order),
    .pick_state_valid(pick_state_valid),
    .build_chain(build_chain),
    .request_state(request_state),
    .answer_state(answer_state),
    .decision_size(decision_size),
    .push_size(push_size),
    .pop_size(pop_size),
    .read_size(read_size),
    .reclaim_sizes(reclaim_sizes),
    .chain_list_state(chain_list_state),
    .walker_state(walker_state),
    .reader_state(reader_state),
    .pick_free_place(pick_free_place),
    .pick_released_place(pick_released_place),
    .pick_building(pick_building),
    .pick_decision(pick_decision),
    .pick_push(pick_push),
    .pick_listed(pick_listed),
    .pick_position(pick_position),
    .pick_pop(pick_pop),
    .pick_read(pick_read),
    .pick_first_building(pick_first_building),
    .pick_first_queued(pick_first_queued),
    .pick_pulse_age(pick_pulse_age),
    .pick_source_age(pick_source_age),
    .pick_walk_age(pick_walk_age),
    .walk_hold_budget(walk_hold_budget),
    .pop_pace(pop_pace),
    .out_state(out_state),
    .link_fetch(link_fetch),
    .turn_state(turn_state),
    .open_age_order(open_age_order),
    .pick_read_age(pick_read_age)
);
