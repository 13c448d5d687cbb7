// DRAM port read issue checker

module iol_dram_rd_chk (
    input logic clk,
    input logic rst_n,
    input logic [63:0] bg_id_busy_q,
    input logic r_bg,
    input logic [5:0] r_bg_id,
    input logic r_valid,
    input logic r_last,
    input logic drm_rd_err_valid,
    input logic ar_take_pp,
    input logic pp_ar_held,
    input logic [6:0] pp_ar_tag,
    input logic [127:0] rcam_host_valid_q,
    input logic ar_take_half,
    input logic half_valid,
    input logic [6:0] half_tag,
    input logic half_push,
    input logic half_room,
    input logic [2:0] half_wait_q,
    input logic r_line,
    input logic r_line_end,
    input logic r_host,
    input logic [6:0] r_tag,
    input logic [127:0] line_single_q,
    input logic [127:0] line_more_q,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [7:0] m_axi_arlen,
    input logic [7:0] m_axi_arid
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
      ar_take_half |-> rcam_host_valid_q[half_tag] && line_single_q[half_tag]);

  // A split line is taken only with room for its beat-0 read, which waits a bounded time
  a_half_room :
  assert property (@(posedge clk) disable iff (!rst_n) half_push |-> half_room);
  a_half_wait :
  assert property (@(posedge clk) disable iff (!rst_n) half_wait_q <= 3'd4);

  // A line read as single beats gets exactly one beat per read, and only its last ends it
  a_single_last :
  assert property (@(posedge clk) disable iff (!rst_n) r_line && line_single_q[r_tag] |-> r_last);
  a_more_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_more_q[r_tag] && r_line |-> line_single_q[r_tag] && !r_line_end);

  // Host line reads are one or two beats
  a_host_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arid[7] |-> m_axi_arlen <= 8'd1);

endmodule

bind iol_dram_rd iol_dram_rd_chk u_iol_dram_rd_chk (.*);
