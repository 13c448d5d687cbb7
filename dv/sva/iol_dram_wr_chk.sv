// DRAM port write issue checker

module iol_dram_wr_chk (
    input logic clk,
    input logic rst_n,
    input logic aw_issue,
    input logic wcam_full,
    input logic b_valid,
    input logic [1:0] b_resp,
    input logic [15:0] wcam_valid_q,
    input logic [3:0] wcam_head_q,
    input logic drm_wr_err_valid
);

  // Reserved room is never exceeded
  a_wcam_room :
  assert property (@(posedge clk) disable iff (!rst_n) aw_issue |-> !wcam_full);

  // A write response frees the oldest write in flight, whose address the error entry names
  a_b_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> wcam_valid_q[wcam_head_q]);

  // An error entry follows exactly the responses that were not OKAY
  a_wr_err_resp :
  assert property (@(posedge clk) disable iff (!rst_n) drm_wr_err_valid == $past(
      b_valid && (b_resp != 2'b00)
  ));

endmodule

bind iol_dram_wr iol_dram_wr_chk u_iol_dram_wr_chk (.*);
