// DRAM port

module iol_dram (
    clk,
    rst_n,
    // AXI4 master
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    // region bases
    reg_base_cache,
    reg_base_poison,
    // host hits from the directory
    dir_drd_valid,
    drm_drd_ready,
    dir_drd_frame,
    dir_drd_line,
    dir_drd_tag,
    dir_drd_poison,
    dir_dwr_valid,
    drm_dwr_ready,
    dir_dwr_frame,
    dir_dwr_line,
    dir_dwr_tag,
    dir_dwr_poison,
    // host data
    drm_hrd_valid,
    drm_hrd_tag,
    drm_hrd_beat,
    drm_hrd_data,
    drm_hrd_poison,
    drm_hwr_valid,
    drm_hwr_tag,
    drm_hwr_err,
    drm_wbuf_rd_en,
    drm_wbuf_rd_tag,
    drm_wbuf_rd_beat,
    hst_wbuf_rd_data,
    hst_wbuf_rd_strb,
    // background clients
    mis_dmq_valid,
    drm_mis_dmq_ready,
    mis_dmq_write,
    mis_dmq_addr,
    mis_dmq_len,
    mis_dmq_tag,
    mis_dmw_valid,
    drm_mis_dmw_ready,
    mis_dmw_data,
    mis_dmw_strb,
    mis_dmw_last,
    drm_mis_dmr_valid,
    drm_mis_dmr_data,
    drm_mis_dmr_last,
    drm_mis_dmr_tag,
    drm_mis_dmb_valid,
    drm_mis_dmb_tag,
    pgw_dmq_valid,
    drm_pgw_dmq_ready,
    pgw_dmq_write,
    pgw_dmq_addr,
    pgw_dmq_len,
    pgw_dmq_tag,
    pgw_dmw_valid,
    drm_pgw_dmw_ready,
    pgw_dmw_data,
    pgw_dmw_strb,
    pgw_dmw_last,
    drm_pgw_dmr_valid,
    drm_pgw_dmr_data,
    drm_pgw_dmr_last,
    drm_pgw_dmr_tag,
    drm_pgw_dmb_valid,
    drm_pgw_dmb_tag,
    map_dmq_valid,
    drm_map_dmq_ready,
    map_dmq_write,
    map_dmq_addr,
    map_dmq_len,
    map_dmq_tag,
    map_dmw_valid,
    drm_map_dmw_ready,
    map_dmw_data,
    map_dmw_strb,
    map_dmw_last,
    drm_map_dmr_valid,
    drm_map_dmr_data,
    drm_map_dmr_last,
    drm_map_dmr_tag,
    drm_map_dmb_valid,
    drm_map_dmb_tag,
    gc_dmq_valid,
    drm_gc_dmq_ready,
    gc_dmq_write,
    gc_dmq_addr,
    gc_dmq_len,
    gc_dmq_tag,
    gc_dmw_valid,
    drm_gc_dmw_ready,
    gc_dmw_data,
    gc_dmw_strb,
    gc_dmw_last,
    drm_gc_dmr_valid,
    drm_gc_dmr_data,
    drm_gc_dmr_last,
    drm_gc_dmr_tag,
    drm_gc_dmb_valid,
    drm_gc_dmb_tag,
    pwr_dmq_valid,
    drm_pwr_dmq_ready,
    pwr_dmq_write,
    pwr_dmq_addr,
    pwr_dmq_len,
    pwr_dmq_tag,
    pwr_dmw_valid,
    drm_pwr_dmw_ready,
    pwr_dmw_data,
    pwr_dmw_strb,
    pwr_dmw_last,
    drm_pwr_dmr_valid,
    drm_pwr_dmr_data,
    drm_pwr_dmr_last,
    drm_pwr_dmr_tag,
    drm_pwr_dmb_valid,
    drm_pwr_dmb_tag
);

  parameter DRAM_ID_W = 8;

  `include "iol_defs.vh"

  localparam BASE_W = DRAM_ADDR_W - 12;

  input clk;
  input rst_n;

  output [DRAM_ID_W-1:0] m_axi_awid;
  output [DRAM_ADDR_W-1:0] m_axi_awaddr;
  output [7:0] m_axi_awlen;
  output [2:0] m_axi_awsize;
  output [1:0] m_axi_awburst;
  output m_axi_awvalid;
  input m_axi_awready;
  output [DATA_W-1:0] m_axi_wdata;
  output [STRB_W-1:0] m_axi_wstrb;
  output m_axi_wlast;
  output m_axi_wvalid;
  input m_axi_wready;
  input [DRAM_ID_W-1:0] m_axi_bid;
  input [1:0] m_axi_bresp;
  input m_axi_bvalid;
  output m_axi_bready;
  output [DRAM_ID_W-1:0] m_axi_arid;
  output [DRAM_ADDR_W-1:0] m_axi_araddr;
  output [7:0] m_axi_arlen;
  output [2:0] m_axi_arsize;
  output [1:0] m_axi_arburst;
  output m_axi_arvalid;
  input m_axi_arready;
  input [DRAM_ID_W-1:0] m_axi_rid;
  input [DATA_W-1:0] m_axi_rdata;
  input [1:0] m_axi_rresp;
  input m_axi_rlast;
  input m_axi_rvalid;
  output m_axi_rready;

  input [BASE_W-1:0] reg_base_cache;
  input [BASE_W-1:0] reg_base_poison;

  input dir_drd_valid;
  output drm_drd_ready;
  input [FRAME_ID_W-1:0] dir_drd_frame;
  input [LINE_W-1:0] dir_drd_line;
  input [RTAG_W-1:0] dir_drd_tag;
  input dir_drd_poison;
  input dir_dwr_valid;
  output drm_dwr_ready;
  input [FRAME_ID_W-1:0] dir_dwr_frame;
  input [LINE_W-1:0] dir_dwr_line;
  input [WTAG_W-1:0] dir_dwr_tag;
  input dir_dwr_poison;

  output drm_hrd_valid;
  output [RTAG_W-1:0] drm_hrd_tag;
  output drm_hrd_beat;
  output [DATA_W-1:0] drm_hrd_data;
  output drm_hrd_poison;
  output drm_hwr_valid;
  output [WTAG_W-1:0] drm_hwr_tag;
  output drm_hwr_err;
  output drm_wbuf_rd_en;
  output [WTAG_W-1:0] drm_wbuf_rd_tag;
  output drm_wbuf_rd_beat;
  input [DATA_W-1:0] hst_wbuf_rd_data;
  input [STRB_W-1:0] hst_wbuf_rd_strb;

  input mis_dmq_valid;
  output drm_mis_dmq_ready;
  input mis_dmq_write;
  input [DRAM_ADDR_W-1:0] mis_dmq_addr;
  input [DLEN_W-1:0] mis_dmq_len;
  input [TAG_W-1:0] mis_dmq_tag;
  input mis_dmw_valid;
  output drm_mis_dmw_ready;
  input [DATA_W-1:0] mis_dmw_data;
  input [STRB_W-1:0] mis_dmw_strb;
  input mis_dmw_last;
  output drm_mis_dmr_valid;
  output [DATA_W-1:0] drm_mis_dmr_data;
  output drm_mis_dmr_last;
  output [TAG_W-1:0] drm_mis_dmr_tag;
  output drm_mis_dmb_valid;
  output [TAG_W-1:0] drm_mis_dmb_tag;

  input pgw_dmq_valid;
  output drm_pgw_dmq_ready;
  input pgw_dmq_write;
  input [DRAM_ADDR_W-1:0] pgw_dmq_addr;
  input [DLEN_W-1:0] pgw_dmq_len;
  input [TAG_W-1:0] pgw_dmq_tag;
  input pgw_dmw_valid;
  output drm_pgw_dmw_ready;
  input [DATA_W-1:0] pgw_dmw_data;
  input [STRB_W-1:0] pgw_dmw_strb;
  input pgw_dmw_last;
  output drm_pgw_dmr_valid;
  output [DATA_W-1:0] drm_pgw_dmr_data;
  output drm_pgw_dmr_last;
  output [TAG_W-1:0] drm_pgw_dmr_tag;
  output drm_pgw_dmb_valid;
  output [TAG_W-1:0] drm_pgw_dmb_tag;

  input map_dmq_valid;
  output drm_map_dmq_ready;
  input map_dmq_write;
  input [DRAM_ADDR_W-1:0] map_dmq_addr;
  input [DLEN_W-1:0] map_dmq_len;
  input [TAG_W-1:0] map_dmq_tag;
  input map_dmw_valid;
  output drm_map_dmw_ready;
  input [DATA_W-1:0] map_dmw_data;
  input [STRB_W-1:0] map_dmw_strb;
  input map_dmw_last;
  output drm_map_dmr_valid;
  output [DATA_W-1:0] drm_map_dmr_data;
  output drm_map_dmr_last;
  output [TAG_W-1:0] drm_map_dmr_tag;
  output drm_map_dmb_valid;
  output [TAG_W-1:0] drm_map_dmb_tag;

  input gc_dmq_valid;
  output drm_gc_dmq_ready;
  input gc_dmq_write;
  input [DRAM_ADDR_W-1:0] gc_dmq_addr;
  input [DLEN_W-1:0] gc_dmq_len;
  input [TAG_W-1:0] gc_dmq_tag;
  input gc_dmw_valid;
  output drm_gc_dmw_ready;
  input [DATA_W-1:0] gc_dmw_data;
  input [STRB_W-1:0] gc_dmw_strb;
  input gc_dmw_last;
  output drm_gc_dmr_valid;
  output [DATA_W-1:0] drm_gc_dmr_data;
  output drm_gc_dmr_last;
  output [TAG_W-1:0] drm_gc_dmr_tag;
  output drm_gc_dmb_valid;
  output [TAG_W-1:0] drm_gc_dmb_tag;

  input pwr_dmq_valid;
  output drm_pwr_dmq_ready;
  input pwr_dmq_write;
  input [DRAM_ADDR_W-1:0] pwr_dmq_addr;
  input [DLEN_W-1:0] pwr_dmq_len;
  input [TAG_W-1:0] pwr_dmq_tag;
  input pwr_dmw_valid;
  output drm_pwr_dmw_ready;
  input [DATA_W-1:0] pwr_dmw_data;
  input [STRB_W-1:0] pwr_dmw_strb;
  input pwr_dmw_last;
  output drm_pwr_dmr_valid;
  output [DATA_W-1:0] drm_pwr_dmr_data;
  output drm_pwr_dmr_last;
  output [TAG_W-1:0] drm_pwr_dmr_tag;
  output drm_pwr_dmb_valid;
  output [TAG_W-1:0] drm_pwr_dmb_tag;

endmodule
