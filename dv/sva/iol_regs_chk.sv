// Register block checker

module iol_regs_chk (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pready,
    input logic pslverr,
    input logic [31:0] prdata
);

  // No wait states, and errors only in the access phase
  a_ready :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> pready);
  a_error_phase :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable);

  // Read data is stable through the access phase
  a_rdata_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable |-> $stable(prdata) || $past(psel && !penable));

endmodule

bind iol_regs iol_regs_chk u_iol_regs_chk (.*);
