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
    input logic [6:0] pp_ar_tag,
    input logic [127:0] rcam_host_valid_q,
    input logic ar_take_half,
    input logic half_valid_q,
    input logic [6:0] half_tag_q,
    input logic split_host,
    input logic split_bypass,
    input logic r_split_first,
    input logic r_host,
    input logic [6:0] r_tag,
    input logic [127:0] split_line_q
);

  // Background read data only for an ID in use
  a_bg_id_busy :
  assert property (@(posedge clk) disable iff (!rst_n) r_bg |-> bg_id_busy_q[r_bg_id]);

  // An error entry follows the last beat of a burst by two cycles
  a_rd_err_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) drm_rd_err_valid |-> $past(
      r_valid && r_last, 2
  ));

  // The beat-0 read of a split line skips the hazard check only while its line is held
  a_split_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_take_pp && pp_ar_held |-> rcam_host_valid_q[pp_ar_tag]);
  a_half_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_take_half |-> rcam_host_valid_q[half_tag_q] && split_line_q[half_tag_q]);

  // One split line waits for its beat-0 read at a time
  a_half_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      split_host || split_bypass |-> !half_valid_q);

  // A split line's beat-1 read is a single beat
  a_split_single :
  assert property (@(posedge clk) disable iff (!rst_n) r_split_first |-> r_last && r_host);

endmodule

bind iol_dram_rd iol_dram_rd_chk u_iol_dram_rd_chk (.*);
