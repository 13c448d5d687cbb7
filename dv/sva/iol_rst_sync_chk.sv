// Reset synchronizer checker

module iol_rst_sync_chk (
    input logic clk,
    input logic rst_n_in,
    input logic rst_n_out
);

  // Assertion passes straight through, checked just after the edge
  always @(negedge rst_n_in) begin
    #1;
    a_async_assert :
    assert (!rst_n_out)
    else $error("reset output did not follow the reset input");
  end

  a_held_in_reset :
  assert property (@(posedge clk) !rst_n_in |-> !rst_n_out);

  // Release waits two edges
  a_release_late :
  assert property (@(posedge clk) $rose(rst_n_out) |-> $past(rst_n_in, 1) && $past(rst_n_in, 2));

endmodule

bind iol_rst_sync iol_rst_sync_chk u_iol_rst_sync_chk (.*);
