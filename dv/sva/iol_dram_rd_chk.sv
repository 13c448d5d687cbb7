// DRAM port read issue checker

module iol_dram_rd_chk (
    input logic clk,
    input logic rst_n,
    input logic [31:0] bg_id_busy_q,
    input logic r_bg,
    input logic [4:0] r_bg_id,
    input logic r_valid,
    input logic r_last,
    input logic drm_rd_err_valid
);

  // Background read data only for an ID in use
  a_bg_id_busy :
  assert property (@(posedge clk) disable iff (!rst_n) r_bg |-> bg_id_busy_q[r_bg_id]);

  // An error entry follows the last beat of a burst by two cycles
  a_rd_err_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) drm_rd_err_valid |-> $past(
      r_valid && r_last, 2
  ));

endmodule

bind iol_dram_rd iol_dram_rd_chk u_iol_dram_rd_chk (.*);
