// DRAM port read issue checker

module iol_dram_rd_chk (
    input logic clk,
    input logic rst_n,
    input logic [31:0] bg_id_busy_q,
    input logic r_bg,
    input logic [4:0] r_bg_id,
    input logic r_valid,
    input logic r_last,
    input logic drm_rd_err_valid,
    input logic ar_take_pp,
    input logic pp_ar_held,
    input logic [6:0] pp_tag,
    input logic [127:0] rcam_host_valid_q
);

  // Background read data only for an ID in use
  a_bg_id_busy :
  assert property (@(posedge clk) disable iff (!rst_n) r_bg |-> bg_id_busy_q[r_bg_id]);

  // An error entry follows the last beat of a burst by two cycles
  a_rd_err_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) drm_rd_err_valid |-> $past(
      r_valid && r_last, 2
  ));

  // The beat-0 read of a split poisoned line skips the hazard check only while its line is held
  a_split_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_take_pp && pp_ar_held |-> rcam_host_valid_q[pp_tag]);

endmodule

bind iol_dram_rd iol_dram_rd_chk u_iol_dram_rd_chk (.*);
