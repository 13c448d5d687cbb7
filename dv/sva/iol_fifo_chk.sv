// FIFO checker

module iol_fifo_chk #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       in_valid,
    input logic                       in_ready,
    input logic [          WIDTH-1:0] in_data,
    input logic                       out_valid,
    input logic                       out_ready,
    input logic [          WIDTH-1:0] out_data,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Nothing moves in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !in_ready && !out_valid);

  // Occupancy bounds
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= DEPTH);
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready |-> int'(count) < DEPTH);
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (count != 0));
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      ##1 count == $past(count) + (($past(push) && !$past(pop)) ? 1 : 0)
                                - (($past(pop) && !$past(push)) ? 1 : 0));

  // Handshakes hold while stalled
  a_in_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_ready |=> in_valid && $stable(in_data));
  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(out_data));

  // Controls are known
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({in_valid, in_ready, out_valid, out_ready, count}));

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) int'(count) == DEPTH);
  c_push_pop_full :
  cover property (@(posedge clk) disable iff (!rst_n) int'(count) == DEPTH && pop);

endmodule

bind iol_fifo iol_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_iol_fifo_chk (.*);
