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
    input logic hw_in_ready,
    input logic dir_drd_poison,
    input logic hr_valid,
    input logic ar_take_bypass,
    input logic pp_take_bypass,
    input logic r_host,
    input logic pp_r_map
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

  // A request from the directory goes to at most one place, and only past an empty queue
  a_bypass_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(ar_take_bypass && pp_take_bypass));
  a_poison_bypass :
  assert property (@(posedge clk) disable iff (!rst_n)
      pp_take_bypass |-> dir_drd_valid && dir_drd_poison && !hr_valid);

  // Only a beat with a host-class ID is taken for a read hit's map
  a_map_host :
  assert property (@(posedge clk) disable iff (!rst_n) pp_r_map |-> r_host);

endmodule

bind iol_dram iol_dram_chk u_iol_dram_chk (.*);

// DRAM port poison path checker

module iol_dram_poison_chk (
    input logic clk,
    input logic rst_n,
    input logic [2:0] pp_state_q,
    input logic r_pmap,
    input logic pp_r_map,
    input logic [6:0] r_tag,
    input logic [127:0] pp_map_wait_q,
    input logic [255:0] pp_line_bits_q,
    input logic pp_read_take,
    input logic [6:0] pp_read_tag,
    input logic [7:0] hr_match,
    input logic [7:0] bypass_match,
    input logic cache_flush,
    input logic cache_fill_q,
    input logic [7:0] cache_valid_q,
    input logic pp_take_read,
    input logic pp_take_bypass,
    input logic pp_hr_cached,
    input logic pp_bypass_cached
);

  localparam logic [2:0] PP_IDLE = 3'd0;

  // A write's map beat comes back only for an open access
  a_map_open :
  assert property (@(posedge clk) disable iff (!rst_n) r_pmap |-> pp_state_q != PP_IDLE);

  // A tag waits for one map at a time, and its line's bits are clear until the map arrives
  a_map_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      pp_read_take |-> !pp_map_wait_q[pp_read_tag] && pp_line_bits_q[2*pp_read_tag+:2] == 2'b00);
  a_bits_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      pp_r_map |-> pp_line_bits_q[2*r_tag+:2] == 2'b00);

  // A frame sits in at most one entry of the map cache
  a_cache_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(hr_match) && $onehot0(bypass_match));

  // A flush empties the cache, and the map beat that came with it fills nothing
  a_cache_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      cache_flush |=> cache_valid_q == 8'd0 && !cache_fill_q);

  // A read hit with a cached map never sends a map read
  a_cache_skips_map :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(pp_take_read && pp_hr_cached) && !(pp_take_bypass && pp_bypass_cached));

endmodule

bind iol_dram_poison iol_dram_poison_chk u_iol_dram_poison_chk (.*);
