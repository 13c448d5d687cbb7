// DRAM port write issue checker

module iol_dram_wr_chk (
    input logic clk,
    input logic rst_n,
    input logic aw_issue,
    input logic wcam_full
);

  // Reserved room is never exceeded
  a_wcam_room :
  assert property (@(posedge clk) disable iff (!rst_n) aw_issue |-> !wcam_full);

endmodule

bind iol_dram_wr iol_dram_wr_chk u_iol_dram_wr_chk (.*);
