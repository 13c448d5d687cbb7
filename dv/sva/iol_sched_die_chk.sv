// Scheduler die checker

module iol_sched_die_chk (
    input logic clk,
    input logic rst_n,
    input logic issue_valid,
    input logic [2:0] issue_kind,
    input logic erase_running,
    input logic program_issue,
    input logic program_seen,
    input logic [1:0] unsent_q
);

  localparam logic [2:0] KIND_SUSPEND = 3'd0;

  // A program is suspended only once every program command of the die is on the channel
  a_suspend_after_program_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid && issue_kind == KIND_SUSPEND && !erase_running |-> unsent_q == 2'd0);

  // At most two programs are held, and no command is seen that was not issued
  a_unsent_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) program_issue && !program_seen |-> unsent_q != 2'd2);
  a_unsent_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) program_seen && !program_issue |-> unsent_q != 2'd0);

  c_suspend_held_for_command :
  cover property (@(posedge clk) disable iff (!rst_n) unsent_q != 2'd0 ##1 unsent_q == 2'd0);

endmodule

bind iol_sched_die iol_sched_die_chk u_iol_sched_die_chk (.*);
