// Host interface

module iol_host (
    clk,
    rst_n,
    // AXI4 slave
    s_axi_awid,
    s_axi_awaddr,
    s_axi_awlen,
    s_axi_awsize,
    s_axi_awburst,
    s_axi_awvalid,
    s_axi_awready,
    s_axi_wdata,
    s_axi_wstrb,
    s_axi_wlast,
    s_axi_wvalid,
    s_axi_wready,
    s_axi_bid,
    s_axi_bresp,
    s_axi_bvalid,
    s_axi_bready,
    s_axi_arid,
    s_axi_araddr,
    s_axi_arlen,
    s_axi_arsize,
    s_axi_arburst,
    s_axi_arvalid,
    s_axi_arready,
    s_axi_rid,
    s_axi_rdata,
    s_axi_rresp,
    s_axi_rlast,
    s_axi_rvalid,
    s_axi_rready,
    // port gate
    hst_open,
    // directory operations
    hst_dop_valid,
    hst_dop_ready,
    hst_dop_write,
    hst_dop_lfn,
    hst_dop_line,
    hst_dop_tag,
    hst_dop_bmask,
    dir_hst_rsp_valid,
    dir_hst_rsp_code,
    dir_hst_rsp_tag,
    // DRAM port data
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
    // miss handler replay and read-around data
    mis_hst_replay_valid,
    mis_hst_replay_tag,
    mis_hrd_valid,
    mis_hrd_ready,
    mis_hrd_tag,
    mis_hrd_beat,
    mis_hrd_data,
    mis_hrd_err,
    // error log
    hst_err_valid,
    hst_err_code,
    hst_err_info
);

  parameter HOST_ID_W = 8;
  parameter LOGICAL_FRAMES = 472446402;

  `include "iol_defs.vh"

  input clk;
  input rst_n;

  input [HOST_ID_W-1:0] s_axi_awid;
  input [HOST_ADDR_W-1:0] s_axi_awaddr;
  input [7:0] s_axi_awlen;
  input [2:0] s_axi_awsize;
  input [1:0] s_axi_awburst;
  input s_axi_awvalid;
  output s_axi_awready;
  input [DATA_W-1:0] s_axi_wdata;
  input [STRB_W-1:0] s_axi_wstrb;
  input s_axi_wlast;
  input s_axi_wvalid;
  output s_axi_wready;
  output [HOST_ID_W-1:0] s_axi_bid;
  output [1:0] s_axi_bresp;
  output s_axi_bvalid;
  input s_axi_bready;
  input [HOST_ID_W-1:0] s_axi_arid;
  input [HOST_ADDR_W-1:0] s_axi_araddr;
  input [7:0] s_axi_arlen;
  input [2:0] s_axi_arsize;
  input [1:0] s_axi_arburst;
  input s_axi_arvalid;
  output s_axi_arready;
  output [HOST_ID_W-1:0] s_axi_rid;
  output [DATA_W-1:0] s_axi_rdata;
  output [1:0] s_axi_rresp;
  output s_axi_rlast;
  output s_axi_rvalid;
  input s_axi_rready;

  input hst_open;

  output hst_dop_valid;
  input hst_dop_ready;
  output hst_dop_write;
  output [LFN_W-1:0] hst_dop_lfn;
  output [LINE_W-1:0] hst_dop_line;
  output [TAG_W-1:0] hst_dop_tag;
  output [BYTE_MASK_W-1:0] hst_dop_bmask;
  input dir_hst_rsp_valid;
  input [DRSP_W-1:0] dir_hst_rsp_code;
  input [TAG_W-1:0] dir_hst_rsp_tag;

  input drm_hrd_valid;
  input [RTAG_W-1:0] drm_hrd_tag;
  input drm_hrd_beat;
  input [DATA_W-1:0] drm_hrd_data;
  input drm_hrd_poison;
  input drm_hwr_valid;
  input [WTAG_W-1:0] drm_hwr_tag;
  input drm_hwr_err;
  input drm_wbuf_rd_en;
  input [WTAG_W-1:0] drm_wbuf_rd_tag;
  input drm_wbuf_rd_beat;
  output [DATA_W-1:0] hst_wbuf_rd_data;
  output [STRB_W-1:0] hst_wbuf_rd_strb;

  input mis_hst_replay_valid;
  input [RTAG_W-1:0] mis_hst_replay_tag;
  input mis_hrd_valid;
  output mis_hrd_ready;
  input [RTAG_W-1:0] mis_hrd_tag;
  input mis_hrd_beat;
  input [DATA_W-1:0] mis_hrd_data;
  input mis_hrd_err;

  output hst_err_valid;
  output [ERR_CODE_W-1:0] hst_err_code;
  output [ERR_INFO_W-1:0] hst_err_info;

endmodule
