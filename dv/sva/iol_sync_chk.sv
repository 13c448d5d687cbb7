// Synchronizer checker

module iol_sync_chk #(
    parameter int WIDTH  = 1,
    parameter int STAGES = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic [WIDTH-1:0] d,
    input logic [WIDTH-1:0] q
);

  int cycles_out_of_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_out_of_reset <= 0;
    end else if (cycles_out_of_reset < STAGES) begin
      cycles_out_of_reset <= cycles_out_of_reset + 1;
    end
  end

  // Output is zero in reset
  a_zero_in_reset :
  assert property (@(posedge clk) !rst_n |-> q == '0);

  // Output is the input delayed by the stage count
  a_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      cycles_out_of_reset >= STAGES |-> q == $past(d, STAGES));

  initial begin
    a_stages :
    assert (STAGES >= 2)
    else $error("iol_sync needs at least two stages");
  end

endmodule

bind iol_sync iol_sync_chk #(
    .WIDTH (WIDTH),
    .STAGES(STAGES)
) u_iol_sync_chk (.*);
