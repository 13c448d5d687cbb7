// Skid buffer checker

module iol_skid_chk #(
    parameter int WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  logic push;
  logic pop;
  int   held;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Track occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= 0;
    end else begin
      held <= held + (push ? 1 : 0) - (pop ? 1 : 0);
    end
  end

  // Nothing moves in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !in_ready && !out_valid);

  // Two entries at most
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) held <= 2 && (held == 2 -> !in_ready));
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (held != 0));

  // Ready follows free space one cycle late
  a_ready_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && held == 0 |-> in_ready);

  // Handshakes hold while stalled
  a_in_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_ready |=> in_valid && $stable(in_data));
  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(out_data));

  // Controls are known
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {in_valid, in_ready, out_valid, out_ready}
  ));

  c_skid_used :
  cover property (@(posedge clk) disable iff (!rst_n) held == 2);

endmodule

bind iol_skid iol_skid_chk #(.WIDTH(WIDTH)) u_iol_skid_chk (.*);
