// Assertions on the charge intake, the held charges and the read-modify-write of one ask_stat_grant bank.
module ask_stat_grant_check
  import ask_pkg::*;
#(
    parameter int unsigned ALLOCS_PER_PORT = 512,
    parameter int unsigned ROW_W = 9
) (
    input logic               clk,
    input logic               rst_n,
    input logic               tl_grant_charge_valid,
    input logic [ALLOC_W-1:0] tl_grant_charge_alloc,
    input logic               cmd_grant_valid,
    input logic               grant_cmd_done,
    input logic               grant_init_done,
    input logic               charge_counted,
    input logic               charge_held,
    input logic               charge_issue,
    input logic               command_issue,
    input logic               command_waiting,
    input logic               command_issued_q,
    input logic [  ROW_W-1:0] op_s0_row,
    input logic               ram_wen,
    input logic [  ROW_W-1:0] ram_waddr,
    input logic               valid_s1,
    input logic               valid_s3,
    input logic [  ROW_W-1:0] op_s1_row,
    input logic [  ROW_W-1:0] op_s3_row,
    input logic               written_q,
    input logic [  ROW_W-1:0] written_row_q
);

  logic in_reset;
  assign in_reset = !rst_n;

  // PAST VALUES
  // The issued rows of the last three cycles are kept in local registers in place of $past, which
  // costs the simulator far more. They only sample, so they have no reset.
  logic [2:0][ROW_W-1:0] op_row_history_q;

  always_ff @(posedge clk) begin
    op_row_history_q <= {op_row_history_q[1:0], op_s0_row};
  end

  // NO LOST CHARGE
  assert property (@(posedge clk) disable iff (in_reset)
      charge_counted |-> charge_issue != charge_held);
  assert property (@(posedge clk) disable iff (in_reset) charge_held |-> command_waiting);
  assert property (@(posedge clk) disable iff (in_reset) !(charge_issue && command_issue));
  assert property (@(posedge clk) disable iff (in_reset)
      tl_grant_charge_valid |-> 32'(tl_grant_charge_alloc) < ALLOCS_PER_PORT);

  // Every issued op writes its row three cycles later.
  assert property (@(posedge clk) disable iff (in_reset)
      charge_issue || command_issue |-> ##3 ram_wen && (ram_waddr == op_row_history_q[2]));

  // COMMAND
  assert property (@(posedge clk) disable iff (in_reset)
      command_issue |-> !command_issued_q && cmd_grant_valid && grant_init_done);
  assert property (@(posedge clk) disable iff (in_reset) command_issue |-> ##3 grant_cmd_done);
  assert property (@(posedge clk) disable iff (in_reset) grant_cmd_done |-> command_issued_q);
  assert property (@(posedge clk) disable iff (in_reset) grant_cmd_done |=> !cmd_grant_valid);

  // COVER POINTS
  cover_charge_held :
  cover property (@(posedge clk) disable iff (in_reset) charge_held);
  cover_command_blocked :
  cover property (@(posedge clk) disable iff (in_reset) command_waiting && charge_issue);
  cover_forward_from_write :
  cover property (@(posedge clk) disable iff (in_reset)
      valid_s1 && valid_s3 && (op_s3_row == op_s1_row));
  cover_forward_from_last_write :
  cover property (@(posedge clk) disable iff (in_reset)
      valid_s1 && written_q && (written_row_q == op_s1_row));
  cover_charge_at_command :
  cover property (@(posedge clk) disable iff (in_reset) command_issue && charge_held);

endmodule

bind ask_stat_grant ask_stat_grant_check #(
    .ALLOCS_PER_PORT(ALLOCS_PER_PORT),
    .ROW_W          (ROW_W)
) u_ask_stat_grant_check (
    .clk                  (clk),
    .rst_n                (rst_n),
    .tl_grant_charge_valid(tl_grant_charge_valid),
    .tl_grant_charge_alloc(tl_grant_charge_alloc),
    .cmd_grant_valid      (cmd_grant_valid),
    .grant_cmd_done       (grant_cmd_done),
    .grant_init_done      (grant_init_done),
    .charge_counted       (charge_counted),
    .charge_held          (charge_held),
    .charge_issue         (charge_issue),
    .command_issue        (command_issue),
    .command_waiting      (command_waiting),
    .command_issued_q     (command_issued_q),
    .op_s0_row            (op_s0.row),
    .ram_wen              (ram_wen),
    .ram_waddr            (ram_waddr),
    .valid_s1             (valid_s1),
    .valid_s3             (valid_s3),
    .op_s1_row            (op_s1.row),
    .op_s3_row            (row_s3),
    .written_q            (written_q),
    .written_row_q        (written_row_q)
);
