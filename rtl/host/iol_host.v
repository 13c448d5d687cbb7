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
    drm_hrd_data,
    drm_rline_map,
    drm_rline_beat,
    drm_rline_poison,
    drm_hwr_valid,
    drm_hwr_tag,
    drm_hwr_err,
    drm_wbuf_rd_en,
    drm_wbuf_rd_tag,
    drm_wbuf_rd_beat,
    hst_wbuf_rd_data,
    hst_wbuf_rd_strb,
    hst_rline_beat,
    hst_rline_one,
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
    hst_err_info,
    // latency events
    hst_lat_valid,
    hst_lat_path,
    hst_lat_cycles
);

  parameter HOST_ID_W = 8;
  parameter LOGICAL_FRAMES = 472446402;

  `include "iol_defs.vh"
  `include "iol_regmap.vh"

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
  input [DATA_W-1:0] drm_hrd_data;
  input [(1 << RTAG_W)-1:0] drm_rline_map;
  input [(1 << RTAG_W)-1:0] drm_rline_beat;
  input [(1 << RTAG_W)-1:0] drm_rline_poison;
  input drm_hwr_valid;
  input [WTAG_W-1:0] drm_hwr_tag;
  input drm_hwr_err;
  input drm_wbuf_rd_en;
  input [WTAG_W-1:0] drm_wbuf_rd_tag;
  input drm_wbuf_rd_beat;
  output [DATA_W-1:0] hst_wbuf_rd_data;
  output [STRB_W-1:0] hst_wbuf_rd_strb;
  output [(1 << RTAG_W)-1:0] hst_rline_beat;
  output [(1 << RTAG_W)-1:0] hst_rline_one;

  input mis_hst_replay_valid;
  input [RTAG_W-1:0] mis_hst_replay_tag;
  input mis_hrd_valid;
  output mis_hrd_ready;
  input [RTAG_W-1:0] mis_hrd_tag;
  input mis_hrd_beat;
  input [DATA_W-1:0] mis_hrd_data;
  input mis_hrd_err;

  output [HOST_ERR_LANES-1:0] hst_err_valid;
  output [HOST_ERR_LANES*ERR_CODE_W-1:0] hst_err_code;
  output [HOST_ERR_LANES*ERR_INFO_W-1:0] hst_err_info;

  output hst_lat_valid;
  output [HIST_PATH_W-1:0] hst_lat_path;
  output [HIST_LAT_W-1:0] hst_lat_cycles;

  localparam BURST_IDX_W = 6;
  localparam BURSTS = 64;
  localparam POS_W = BURST_IDX_W + 1;
  localparam RLINES = 128;
  localparam WLINES = 64;
  localparam LADDR_W = LFN_W + LINE_W;
  localparam WSEQ_W = 9;
  localparam NLINES_W = 9;

  // Burst acceptance and line split, one splitter per direction
  wire hst_rd_free_valid;
  wire [BURST_IDX_W-1:0] hst_rd_free_idx;
  wire hst_wr_free_valid;
  wire [BURST_IDX_W-1:0] hst_wr_free_idx;
  wire hst_ar_acc;
  wire hst_aw_acc;
  wire [RLINES-1:0] hst_rline_busy;
  wire [WLINES-1:0] hst_wline_busy;
  wire hst_rlop_valid;
  wire [LADDR_W-1:0] hst_rlop_addr;
  wire [RTAG_W-1:0] hst_rlop_buf;
  wire [BURST_IDX_W-1:0] hst_rlop_burst;
  wire hst_rlop_beat;
  wire hst_rlop_one;
  wire [WSEQ_W-1:0] hst_ralloc_seq;
  wire hst_wlop_valid;
  wire [LADDR_W-1:0] hst_wlop_addr;
  wire [WTAG_W-1:0] hst_wlop_buf;
  wire [BURST_IDX_W-1:0] hst_wlop_burst;
  wire hst_wlop_beat;
  wire hst_wlop_one;
  wire [WSEQ_W-1:0] hst_walloc_seq;
  wire hst_rinfo_valid;
  wire [BURST_IDX_W-1:0] hst_rinfo_idx;
  wire [1:0] hst_rinfo_resp;
  wire hst_rinfo_beat;
  wire [7:0] hst_rinfo_len;
  wire [7:0] hst_rinfo_kmask;
  wire [NLINES_W-1:0] hst_rinfo_nlines;
  wire hst_winfo_valid;
  wire [BURST_IDX_W-1:0] hst_winfo_idx;
  wire [1:0] hst_winfo_resp;
  wire hst_winfo_beat;
  wire [7:0] hst_winfo_len;
  wire [7:0] hst_winfo_kmask;
  wire [NLINES_W-1:0] hst_winfo_nlines;
  wire hst_rsplit_err_valid;
  wire [ERR_CODE_W-1:0] hst_rsplit_err_code;
  wire [ERR_INFO_W-1:0] hst_rsplit_err_info;
  wire hst_wsplit_err_valid;
  wire [ERR_CODE_W-1:0] hst_wsplit_err_code;
  wire [ERR_INFO_W-1:0] hst_wsplit_err_info;
  wire [BURSTS-1:0] hst_rpend;
  wire [BURSTS*LADDR_W-1:0] hst_rpend_first;
  wire [BURSTS*LADDR_W-1:0] hst_rpend_last;
  wire [POS_W-1:0] hst_racc_ptr;
  wire [POS_W-1:0] hst_rdone_ptr;
  wire hst_rsplit_done;
  wire [BURSTS-1:0] hst_wpend;
  wire [BURSTS*LADDR_W-1:0] hst_wpend_first;
  wire [BURSTS*LADDR_W-1:0] hst_wpend_last;
  wire [POS_W-1:0] hst_wacc_ptr;
  wire [POS_W-1:0] hst_wdone_ptr;
  wire hst_wsplit_done;

  iol_host_split #(
      .LOGICAL_FRAMES(LOGICAL_FRAMES),
      .BUF_LINES     (RLINES),
      .BUF_IDX_W     (RTAG_W),
      .ACCEPT_PROBE  (1),
      .FIRST_AHEAD   (1)
  ) u_rsplit (
      .clk                (clk),
      .rst_n              (rst_n),
      .hst_open           (hst_open),
      .s_axi_axaddr       (s_axi_araddr),
      .s_axi_axlen        (s_axi_arlen),
      .s_axi_axsize       (s_axi_arsize),
      .s_axi_axburst      (s_axi_arburst),
      .s_axi_axvalid      (s_axi_arvalid),
      .s_axi_axready      (s_axi_arready),
      .hst_free_valid     (hst_rd_free_valid),
      .hst_free_idx       (hst_rd_free_idx),
      .hst_acc            (hst_ar_acc),
      .hst_line_busy      (hst_rline_busy),
      .hst_lop_valid      (hst_rlop_valid),
      .hst_lop_addr       (hst_rlop_addr),
      .hst_lop_buf        (hst_rlop_buf),
      .hst_lop_burst      (hst_rlop_burst),
      .hst_lop_beat       (hst_rlop_beat),
      .hst_lop_one        (hst_rlop_one),
      .hst_alloc_seq      (hst_ralloc_seq),
      .hst_info_valid     (hst_rinfo_valid),
      .hst_info_idx       (hst_rinfo_idx),
      .hst_info_resp      (hst_rinfo_resp),
      .hst_info_beat      (hst_rinfo_beat),
      .hst_info_len       (hst_rinfo_len),
      .hst_info_kmask     (hst_rinfo_kmask),
      .hst_info_nlines    (hst_rinfo_nlines),
      .hst_split_err_valid(hst_rsplit_err_valid),
      .hst_split_err_code (hst_rsplit_err_code),
      .hst_split_err_info (hst_rsplit_err_info),
      .hst_pend           (hst_rpend),
      .hst_pend_first     (hst_rpend_first),
      .hst_pend_last      (hst_rpend_last),
      .hst_acc_ptr        (hst_racc_ptr),
      .hst_done_ptr       (hst_rdone_ptr),
      .hst_done_valid     (hst_rsplit_done),
      .hst_peer_pend      (hst_wpend),
      .hst_peer_first     (hst_wpend_first),
      .hst_peer_last      (hst_wpend_last),
      .hst_peer_acc_ptr   (hst_wacc_ptr),
      .hst_peer_done_ptr  (hst_wdone_ptr),
      .hst_peer_done_valid(hst_wsplit_done)
  );

  iol_host_split #(
      .LOGICAL_FRAMES(LOGICAL_FRAMES),
      .BUF_LINES     (WLINES),
      .BUF_IDX_W     (WTAG_W),
      .ACCEPT_PROBE  (0),
      .FIRST_AHEAD   (0)
  ) u_wsplit (
      .clk                (clk),
      .rst_n              (rst_n),
      .hst_open           (hst_open),
      .s_axi_axaddr       (s_axi_awaddr),
      .s_axi_axlen        (s_axi_awlen),
      .s_axi_axsize       (s_axi_awsize),
      .s_axi_axburst      (s_axi_awburst),
      .s_axi_axvalid      (s_axi_awvalid),
      .s_axi_axready      (s_axi_awready),
      .hst_free_valid     (hst_wr_free_valid),
      .hst_free_idx       (hst_wr_free_idx),
      .hst_acc            (hst_aw_acc),
      .hst_line_busy      (hst_wline_busy),
      .hst_lop_valid      (hst_wlop_valid),
      .hst_lop_addr       (hst_wlop_addr),
      .hst_lop_buf        (hst_wlop_buf),
      .hst_lop_burst      (hst_wlop_burst),
      .hst_lop_beat       (hst_wlop_beat),
      .hst_lop_one        (hst_wlop_one),
      .hst_alloc_seq      (hst_walloc_seq),
      .hst_info_valid     (hst_winfo_valid),
      .hst_info_idx       (hst_winfo_idx),
      .hst_info_resp      (hst_winfo_resp),
      .hst_info_beat      (hst_winfo_beat),
      .hst_info_len       (hst_winfo_len),
      .hst_info_kmask     (hst_winfo_kmask),
      .hst_info_nlines    (hst_winfo_nlines),
      .hst_split_err_valid(hst_wsplit_err_valid),
      .hst_split_err_code (hst_wsplit_err_code),
      .hst_split_err_info (hst_wsplit_err_info),
      .hst_pend           (hst_wpend),
      .hst_pend_first     (hst_wpend_first),
      .hst_pend_last      (hst_wpend_last),
      .hst_acc_ptr        (hst_wacc_ptr),
      .hst_done_ptr       (hst_wdone_ptr),
      .hst_done_valid     (hst_wsplit_done),
      .hst_peer_pend      (hst_rpend),
      .hst_peer_first     (hst_rpend_first),
      .hst_peer_last      (hst_rpend_last),
      .hst_peer_acc_ptr   (hst_racc_ptr),
      .hst_peer_done_ptr  (hst_rdone_ptr),
      .hst_peer_done_valid(hst_rsplit_done)
  );

  // The read side counts beats, its buffer index is the low part of the sequence, and writes
  // need no first beat and take whole lines
  wire unused_host = &{
    1'b0, hst_ralloc_seq[WSEQ_W-1:RTAG_W], hst_rinfo_nlines, hst_wlop_beat, hst_wlop_one
  };

  // Latency time base
  localparam LAT_W = HIST_LAT_W;
  reg [LAT_W-1:0] time_q;
  wire time_wrap = &time_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_q <= {LAT_W{1'b0}};
    end else begin
      time_q <= time_q + 1'b1;
    end
  end

  // Line table and directory operations
  wire hst_rdone_valid;
  wire [RTAG_W-1:0] hst_rdone_idx;
  wire hst_wfull_valid;
  wire [WTAG_W-1:0] hst_wfull_idx;
  wire hst_bm_rd_en;
  wire [WTAG_W-1:0] hst_bm_rd_idx;
  wire [BYTE_MASK_W-1:0] hst_bm_rd_data;
  wire hst_cpl0_valid;
  wire [BURST_IDX_W-1:0] hst_cpl0_burst;
  wire hst_cpl0_err;
  wire [LFN_W-1:0] hst_cpl0_lfn;
  wire hst_cpl1_valid;
  wire [BURST_IDX_W-1:0] hst_cpl1_burst;
  wire hst_cpl1_err;
  wire [LFN_W-1:0] hst_cpl1_lfn;

  iol_host_table u_table (
      .clk                 (clk),
      .rst_n               (rst_n),
      .hst_rlop_valid      (hst_rlop_valid),
      .hst_rlop_addr       (hst_rlop_addr),
      .hst_rlop_buf        (hst_rlop_buf),
      .hst_ralloc_ptr      (hst_ralloc_seq[RTAG_W-1:0]),
      .hst_wlop_valid      (hst_wlop_valid),
      .hst_wlop_addr       (hst_wlop_addr),
      .hst_wlop_buf        (hst_wlop_buf),
      .hst_wlop_burst      (hst_wlop_burst),
      .hst_walloc_ptr      (hst_walloc_seq[WTAG_W-1:0]),
      .hst_wline_busy      (hst_wline_busy),
      .hst_rdone_valid     (hst_rdone_valid),
      .hst_rdone_idx       (hst_rdone_idx),
      .hst_wfull_valid     (hst_wfull_valid),
      .hst_wfull_idx       (hst_wfull_idx),
      .hst_bm_rd_en        (hst_bm_rd_en),
      .hst_bm_rd_idx       (hst_bm_rd_idx),
      .hst_bm_rd_data      (hst_bm_rd_data),
      .hst_dop_valid       (hst_dop_valid),
      .hst_dop_ready       (hst_dop_ready),
      .hst_dop_write       (hst_dop_write),
      .hst_dop_lfn         (hst_dop_lfn),
      .hst_dop_line        (hst_dop_line),
      .hst_dop_tag         (hst_dop_tag),
      .hst_dop_bmask       (hst_dop_bmask),
      .dir_hst_rsp_valid   (dir_hst_rsp_valid),
      .dir_hst_rsp_code    (dir_hst_rsp_code),
      .dir_hst_rsp_tag     (dir_hst_rsp_tag),
      .drm_hwr_valid       (drm_hwr_valid),
      .drm_hwr_tag         (drm_hwr_tag),
      .drm_hwr_err         (drm_hwr_err),
      .mis_hst_replay_valid(mis_hst_replay_valid),
      .mis_hst_replay_tag  (mis_hst_replay_tag),
      .hst_cpl0_valid      (hst_cpl0_valid),
      .hst_cpl0_burst      (hst_cpl0_burst),
      .hst_cpl0_err        (hst_cpl0_err),
      .hst_cpl0_lfn        (hst_cpl0_lfn),
      .hst_cpl1_valid      (hst_cpl1_valid),
      .hst_cpl1_burst      (hst_cpl1_burst),
      .hst_cpl1_err        (hst_cpl1_err),
      .hst_cpl1_lfn        (hst_cpl1_lfn)
  );

  // Read side
  wire hst_rlat_valid;
  wire hst_rlat_miss;
  wire [LAT_W-1:0] hst_rlat_cycles;

  iol_host_rd #(
      .HOST_ID_W(HOST_ID_W)
  ) u_rd (
      .clk                 (clk),
      .rst_n               (rst_n),
      .hst_ar_acc          (hst_ar_acc),
      .s_axi_arid          (s_axi_arid),
      .hst_rd_free_valid   (hst_rd_free_valid),
      .hst_rd_free_idx     (hst_rd_free_idx),
      .hst_info_valid      (hst_rinfo_valid),
      .hst_info_idx        (hst_rinfo_idx),
      .hst_info_resp       (hst_rinfo_resp),
      .hst_info_beat       (hst_rinfo_beat),
      .hst_info_len        (hst_rinfo_len),
      .hst_info_kmask      (hst_rinfo_kmask),
      .hst_ralloc_valid    (hst_rlop_valid),
      .hst_ralloc_burst    (hst_rlop_burst),
      .hst_ralloc_line     (hst_rlop_buf),
      .hst_ralloc_beat     (hst_rlop_beat),
      .hst_ralloc_one      (hst_rlop_one),
      .hst_rline_busy      (hst_rline_busy),
      .hst_rline_beat      (hst_rline_beat),
      .hst_rline_one       (hst_rline_one),
      .hst_rdone_valid     (hst_rdone_valid),
      .hst_rdone_idx       (hst_rdone_idx),
      .hst_time            (time_q),
      .hst_time_wrap       (time_wrap),
      .hst_rlat_valid      (hst_rlat_valid),
      .hst_rlat_miss       (hst_rlat_miss),
      .hst_rlat_cycles     (hst_rlat_cycles),
      .mis_hst_replay_valid(mis_hst_replay_valid),
      .mis_hst_replay_tag  (mis_hst_replay_tag),
      .drm_hrd_valid       (drm_hrd_valid),
      .drm_hrd_tag         (drm_hrd_tag),
      .drm_hrd_data        (drm_hrd_data),
      .drm_rline_map       (drm_rline_map),
      .drm_rline_beat      (drm_rline_beat),
      .drm_rline_poison    (drm_rline_poison),
      .mis_hrd_valid       (mis_hrd_valid),
      .mis_hrd_ready       (mis_hrd_ready),
      .mis_hrd_tag         (mis_hrd_tag),
      .mis_hrd_beat        (mis_hrd_beat),
      .mis_hrd_data        (mis_hrd_data),
      .mis_hrd_err         (mis_hrd_err),
      .s_axi_rid           (s_axi_rid),
      .s_axi_rdata         (s_axi_rdata),
      .s_axi_rresp         (s_axi_rresp),
      .s_axi_rlast         (s_axi_rlast),
      .s_axi_rvalid        (s_axi_rvalid),
      .s_axi_rready        (s_axi_rready)
  );

  // Write side
  wire hst_wlat_valid;
  wire [LAT_W-1:0] hst_wlat_cycles;

  iol_host_wr #(
      .HOST_ID_W(HOST_ID_W)
  ) u_wr (
      .clk              (clk),
      .rst_n            (rst_n),
      .hst_open         (hst_open),
      .hst_aw_acc       (hst_aw_acc),
      .s_axi_awid       (s_axi_awid),
      .hst_wr_free_valid(hst_wr_free_valid),
      .hst_wr_free_idx  (hst_wr_free_idx),
      .hst_info_valid   (hst_winfo_valid),
      .hst_info_idx     (hst_winfo_idx),
      .hst_info_resp    (hst_winfo_resp),
      .hst_info_beat    (hst_winfo_beat),
      .hst_info_len     (hst_winfo_len),
      .hst_info_kmask   (hst_winfo_kmask),
      .hst_info_nlines  (hst_winfo_nlines),
      .hst_walloc_valid (hst_wlop_valid),
      .hst_walloc_seq   (hst_walloc_seq),
      .s_axi_wdata      (s_axi_wdata),
      .s_axi_wstrb      (s_axi_wstrb),
      .s_axi_wlast      (s_axi_wlast),
      .s_axi_wvalid     (s_axi_wvalid),
      .s_axi_wready     (s_axi_wready),
      .hst_wfull_valid  (hst_wfull_valid),
      .hst_wfull_idx    (hst_wfull_idx),
      .hst_bm_rd_en     (hst_bm_rd_en),
      .hst_bm_rd_idx    (hst_bm_rd_idx),
      .hst_bm_rd_data   (hst_bm_rd_data),
      .drm_wbuf_rd_en   (drm_wbuf_rd_en),
      .drm_wbuf_rd_tag  (drm_wbuf_rd_tag),
      .drm_wbuf_rd_beat (drm_wbuf_rd_beat),
      .hst_wbuf_rd_data (hst_wbuf_rd_data),
      .hst_wbuf_rd_strb (hst_wbuf_rd_strb),
      .hst_cpl0_valid   (hst_cpl0_valid),
      .hst_cpl0_burst   (hst_cpl0_burst),
      .hst_cpl0_err     (hst_cpl0_err),
      .hst_cpl1_valid   (hst_cpl1_valid),
      .hst_cpl1_burst   (hst_cpl1_burst),
      .hst_cpl1_err     (hst_cpl1_err),
      .s_axi_bid        (s_axi_bid),
      .s_axi_bresp      (s_axi_bresp),
      .s_axi_bvalid     (s_axi_bvalid),
      .s_axi_bready     (s_axi_bready),
      .hst_time         (time_q),
      .hst_time_wrap    (time_wrap),
      .hst_wlat_valid   (hst_wlat_valid),
      .hst_wlat_cycles  (hst_wlat_cycles)
  );

  // Error log events, one lane each
  wire [HOST_ERR_LANES-1:0] err_event = {
    hst_cpl1_valid && hst_cpl1_err,
    hst_cpl0_valid && hst_cpl0_err,
    hst_wsplit_err_valid,
    hst_rsplit_err_valid
  };
  wire [ERR_CODE_W+ERR_INFO_W-1:0] err_new[0:HOST_ERR_LANES-1];

  assign err_new[0] = {hst_rsplit_err_code, hst_rsplit_err_info};
  assign err_new[1] = {hst_wsplit_err_code, hst_wsplit_err_info};
  assign err_new[2] = {ERR_HOST_SLVERR, {(ERR_INFO_W - LFN_W) {1'b0}}, hst_cpl0_lfn};
  assign err_new[3] = {ERR_HOST_SLVERR, {(ERR_INFO_W - LFN_W) {1'b0}}, hst_cpl1_lfn};

  // Register every event on its own lane, so that two in one cycle are both logged
  reg [HOST_ERR_LANES-1:0] err_valid_q;
  reg [ERR_CODE_W+ERR_INFO_W-1:0] err_lane_q[0:HOST_ERR_LANES-1];
  integer slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= {HOST_ERR_LANES{1'b0}};
    end else begin
      err_valid_q <= err_event;
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < HOST_ERR_LANES; slot = slot + 1) begin
      if (err_event[slot]) begin
        err_lane_q[slot] <= err_new[slot];
      end
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < HOST_ERR_LANES; lane = lane + 1) begin : g_err_lane
      assign hst_err_code[lane*ERR_CODE_W+:ERR_CODE_W] = err_lane_q[lane][ERR_INFO_W+:ERR_CODE_W];
      assign hst_err_info[lane*ERR_INFO_W+:ERR_INFO_W] = err_lane_q[lane][ERR_INFO_W-1:0];
    end
  endgenerate

  assign hst_err_valid = err_valid_q;

  // Latency events, write events queued behind read events
  // A write event that finds the queue full is dropped. The queue fills only while reads and
  // writes both complete a burst in nearly every cycle.
  localparam LAT_QUEUE_DEPTH = 4;
  localparam LAT_COUNT_W = 3;

  wire wlat_room;
  wire wlat_out_valid;
  wire [LAT_W-1:0] wlat_out_cycles;
  wire [LAT_COUNT_W-1:0] wlat_count;

  iol_fifo #(
      .WIDTH(LAT_W),
      .DEPTH(LAT_QUEUE_DEPTH)
  ) u_wlat (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (hst_wlat_valid && wlat_room),
      .in_ready (wlat_room),
      .in_data  (hst_wlat_cycles),
      .out_valid(wlat_out_valid),
      .out_ready(!hst_rlat_valid),
      .out_data (wlat_out_cycles),
      .count    (wlat_count)
  );

  wire unused_wlat = &{1'b0, wlat_count};

  reg lat_valid_q;
  reg [HIST_PATH_W-1:0] lat_path_q;
  reg [LAT_W-1:0] lat_cycles_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lat_valid_q  <= 1'b0;
      lat_path_q   <= LAT_READ_HIT;
      lat_cycles_q <= {LAT_W{1'b0}};
    end else begin
      lat_valid_q <= hst_rlat_valid || wlat_out_valid;
      if (hst_rlat_valid) begin
        lat_path_q   <= hst_rlat_miss ? LAT_READ_MISS : LAT_READ_HIT;
        lat_cycles_q <= hst_rlat_cycles;
      end else if (wlat_out_valid) begin
        lat_path_q   <= LAT_WRITE;
        lat_cycles_q <= wlat_out_cycles;
      end
    end
  end

  assign hst_lat_valid  = lat_valid_q;
  assign hst_lat_path   = lat_path_q;
  assign hst_lat_cycles = lat_cycles_q;

endmodule
