// DRAM port checker

module iol_dram_chk (
    input logic clk,
    input logic rst_n,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [33:0] m_axi_araddr,
    input logic [7:0] m_axi_arlen,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic [33:0] m_axi_awaddr,
    input logic [7:0] m_axi_awlen,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic m_axi_wlast,
    input logic dir_drd_valid,
    input logic hr_in_ready,
    input logic dir_dwr_valid,
    input logic hw_in_ready
);

  // AXI requests hold until accepted
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(m_axi_araddr) &&
      $stable(m_axi_arlen));
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(m_axi_awaddr) &&
      $stable(m_axi_awlen));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(m_axi_wlast));

  // Bursts stay inside one 4 KiB page
  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> (m_axi_araddr[11:5] + m_axi_arlen) < 128);
  a_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> (m_axi_awaddr[11:5] + m_axi_awlen) < 128);

  // Reserved room is never exceeded
  a_host_rd_room :
  assert property (@(posedge clk) disable iff (!rst_n) dir_drd_valid |-> hr_in_ready);
  a_host_wr_room :
  assert property (@(posedge clk) disable iff (!rst_n) dir_dwr_valid |-> hw_in_ready);

endmodule

bind iol_dram iol_dram_chk u_iol_dram_chk (.*);
