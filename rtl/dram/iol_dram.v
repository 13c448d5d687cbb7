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
    drm_pwr_dmb_tag,
    // error responses
    drm_rd_err_valid,
    drm_rd_err_info,
    drm_wr_err_valid,
    drm_wr_err_info
);

  parameter DRAM_ID_W = 8;

  `include "iol_defs.vh"
  `include "iol_dram_defs.vh"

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
  output [DATA_W-1:0] drm_hrd_data;
  output [(1 << RTAG_W)-1:0] drm_rline_map;
  output [(1 << RTAG_W)-1:0] drm_rline_beat;
  output [(1 << RTAG_W)-1:0] drm_rline_poison;
  output drm_hwr_valid;
  output [WTAG_W-1:0] drm_hwr_tag;
  output drm_hwr_err;
  output drm_wbuf_rd_en;
  output [WTAG_W-1:0] drm_wbuf_rd_tag;
  output drm_wbuf_rd_beat;
  input [DATA_W-1:0] hst_wbuf_rd_data;
  input [STRB_W-1:0] hst_wbuf_rd_strb;
  input [(1 << RTAG_W)-1:0] hst_rline_beat;
  input [(1 << RTAG_W)-1:0] hst_rline_one;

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

  output drm_rd_err_valid;
  output [ERR_INFO_W-1:0] drm_rd_err_info;
  output drm_wr_err_valid;
  output [ERR_INFO_W-1:0] drm_wr_err_info;

  localparam BG_REQ_W = 1 + DRAM_ADDR_W + DLEN_W + TAG_W;
  localparam HOST_DEPTH = 8;
  localparam HOST_COUNT_W = 4;
  localparam HOST_RD_W = 1 + RTAG_W + FRAME_ID_W + DRAM_ADDR_W;
  localparam HOST_WR_W = 1 + WTAG_W + FRAME_ID_W + DRAM_ADDR_W;

  integer idx;

  // Take responses only out of reset, as a handshake
  reg live_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  wire r_fire = m_axi_rvalid && live_q;
  wire b_fire = m_axi_bvalid && live_q;

  assign m_axi_rready = live_q;
  assign m_axi_bready = live_q;

  // Keep local copies of the region bases
  // The bases are fixed from reset on and the port is idle for many cycles after reset, so a
  // copy taken every cycle holds the same value wherever it is used.
  reg [BASE_W-1:0] base_cache_q;
  reg [BASE_W-1:0] base_poison_q;

  always @(posedge clk) begin
    base_cache_q  <= reg_base_cache;
    base_poison_q <= reg_base_poison;
  end

  // Address of a cache line
  function [DRAM_ADDR_W-1:0] cache_addr;
    input [BASE_W-1:0] base;
    input [FRAME_ID_W-1:0] frame;
    input [LINE_W-1:0] line;
    begin
      cache_addr = {base + {{(BASE_W - FRAME_ID_W) {1'b0}}, frame}, line, 6'd0};
    end
  endfunction

  // Background client ports, index 0 miss, 1 page writer, 2 mapping, 3 GC, 4 power
  wire [NUM_BG-1:0] bq_valid = {
    pwr_dmq_valid, gc_dmq_valid, map_dmq_valid, pgw_dmq_valid, mis_dmq_valid
  };
  wire [NUM_BG*BG_REQ_W-1:0] bq_data = {
    {pwr_dmq_write, pwr_dmq_addr, pwr_dmq_len, pwr_dmq_tag},
    {gc_dmq_write, gc_dmq_addr, gc_dmq_len, gc_dmq_tag},
    {map_dmq_write, map_dmq_addr, map_dmq_len, map_dmq_tag},
    {pgw_dmq_write, pgw_dmq_addr, pgw_dmq_len, pgw_dmq_tag},
    {mis_dmq_write, mis_dmq_addr, mis_dmq_len, mis_dmq_tag}
  };
  wire [NUM_BG-1:0] bq_ready;
  wire [NUM_BG-1:0] bh_valid;
  wire [NUM_BG-1:0] bh_pop;
  wire [NUM_BG*BG_REQ_W-1:0] bh_data;

  assign {drm_pwr_dmq_ready, drm_gc_dmq_ready, drm_map_dmq_ready, drm_pgw_dmq_ready,
      drm_mis_dmq_ready} = bq_ready;

  genvar client;
  generate
    for (client = 0; client < NUM_BG; client = client + 1) begin : g_bg_queue
      /* verilator lint_off UNUSEDSIGNAL */
      wire [1:0] count;
      /* verilator lint_on UNUSEDSIGNAL */
      iol_fifo #(
          .WIDTH(BG_REQ_W),
          .DEPTH(2)
      ) u_queue (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(bq_valid[client]),
          .in_ready(bq_ready[client]),
          .in_data(bq_data[client*BG_REQ_W+:BG_REQ_W]),
          .out_valid(bh_valid[client]),
          .out_ready(bh_pop[client]),
          .out_data(bh_data[client*BG_REQ_W+:BG_REQ_W]),
          .count(count)
      );
    end
  endgenerate

  // Unpack the background heads
  reg [NUM_BG-1:0] bh_write;
  reg [NUM_BG*DRAM_ADDR_W-1:0] bh_addr;
  reg [NUM_BG*DLEN_W-1:0] bh_len;
  reg [NUM_BG*TAG_W-1:0] bh_tag;

  always @(*) begin
    for (idx = 0; idx < NUM_BG; idx = idx + 1) begin
      {bh_write[idx], bh_addr[idx*DRAM_ADDR_W+:DRAM_ADDR_W], bh_len[idx*DLEN_W+:DLEN_W],
          bh_tag[idx*TAG_W+:TAG_W]} = bh_data[idx*BG_REQ_W+:BG_REQ_W];
    end
  end

  // Host request queues
  wire hr_in_valid;
  wire hr_in_ready;
  wire hr_valid;
  wire hr_pop;
  wire [HOST_RD_W-1:0] hr_data;
  wire [HOST_COUNT_W-1:0] hr_count;
  wire [DRAM_ADDR_W-1:0] drd_addr = cache_addr(base_cache_q, dir_drd_frame, dir_drd_line);

  iol_fifo #(
      .WIDTH(HOST_RD_W),
      .DEPTH(HOST_DEPTH)
  ) u_host_rd (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(hr_in_valid),
      .in_ready(hr_in_ready),
      .in_data({dir_drd_poison, dir_drd_tag, dir_drd_frame, drd_addr}),
      .out_valid(hr_valid),
      .out_ready(hr_pop),
      .out_data(hr_data),
      .count(hr_count)
  );

  wire hr_poison = hr_data[HOST_RD_W-1];
  wire [RTAG_W-1:0] hr_tag = hr_data[DRAM_ADDR_W+FRAME_ID_W+:RTAG_W];
  wire [FRAME_ID_W-1:0] hr_frame = hr_data[DRAM_ADDR_W+:FRAME_ID_W];
  wire [DRAM_ADDR_W-1:0] hr_addr = hr_data[DRAM_ADDR_W-1:0];

  // Keep room for four requests already in the directory pipeline
  assign drm_drd_ready = hr_count < (HOST_DEPTH[HOST_COUNT_W-1:0] - 4'd4);

  wire hw_valid;
  wire hw_pop;
  wire hw_in_ready;
  wire [HOST_WR_W-1:0] hw_data;
  wire [HOST_COUNT_W-1:0] hw_count;
  wire [DRAM_ADDR_W-1:0] dwr_addr = cache_addr(base_cache_q, dir_dwr_frame, dir_dwr_line);

  iol_fifo #(
      .WIDTH(HOST_WR_W),
      .DEPTH(HOST_DEPTH)
  ) u_host_wr (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(dir_dwr_valid),
      .in_ready(hw_in_ready),
      .in_data({dir_dwr_poison, dir_dwr_tag, dir_dwr_frame, dwr_addr}),
      .out_valid(hw_valid),
      .out_ready(hw_pop),
      .out_data(hw_data),
      .count(hw_count)
  );

  assign drm_dwr_ready = hw_count < (HOST_DEPTH[HOST_COUNT_W-1:0] - 4'd4);

  wire hw_poison = hw_data[HOST_WR_W-1];
  wire [WTAG_W-1:0] hw_tag = hw_data[DRAM_ADDR_W+FRAME_ID_W+:WTAG_W];
  wire [FRAME_ID_W-1:0] hw_frame = hw_data[DRAM_ADDR_W+:FRAME_ID_W];
  wire [DRAM_ADDR_W-1:0] hw_addr = hw_data[DRAM_ADDR_W-1:0];

  // Poison path
  wire pp_take_read;
  wire pp_take_bypass;
  wire pp_take_write;
  wire pp_ar_req;
  wire pp_ar_map;
  wire [DRAM_ADDR_W-1:0] pp_ar_addr;
  wire [DLEN_W-1:0] pp_ar_len;
  wire pp_ar_held;
  wire pp_aw_req;
  wire pp_aw_map;
  wire [DRAM_ADDR_W-1:0] pp_addr_q;
  wire [DRAM_ADDR_W-1:0] pp_map_addr_q;
  wire [TAG_W-1:0] pp_tag_q;
  wire [1:0] pp_bits_q;
  wire pp_err_q;
  wire pp_ar_host;
  wire [RTAG_W-1:0] pp_ar_tag;
  wire pp_r_map;
  wire [RTAG_W-1:0] rerr_tag;
  wire [DRAM_ADDR_W-6:0] pp_err_map_beat;
  wire [(1 << RTAG_W)-1:0] pp_rline_map;
  wire [(1 << RTAG_W)-1:0] pp_rline_poison;
  wire pp_cand_hazard;
  wire [DATA_W-1:0] pmap_data;
  wire [STRB_W-1:0] pmap_strb;
  wire wr_poison_done;
  wire wr_poison_err;
  wire [1:0] wr_poison_bits;

  // Read issue
  wire ar_take_pp;
  wire ar_take_host;
  wire ar_take_bypass;
  wire ar_take_bg;
  wire [NUM_BG-1:0] bg_rd_grant;
  wire r_host;
  wire r_pmap;
  wire [RTAG_W-1:0] r_tag;
  wire r_line_end;
  wire [(1 << RTAG_W)-1:0] line_next_beat;
  wire pp_hr_cached;
  wire pp_bypass_cached;
  wire [NUM_BG-1:0] r_to;
  wire [TAG_W-1:0] r_client_tag;
  wire [NUM_RCAND*RCAND_LINE_W-1:0] rcand_line_flat;
  wire [NUM_RCAND*LINE_W-1:0] rcand_last_flat;
  wire [NUM_RCAND-1:0] rcand_hazard;
  wire cand_valid;
  wire [DPAGE_W-1:0] cand_page;
  wire [LINE_W-1:0] cand_first;
  wire [LINE_W-1:0] cand_last;
  wire read_hazard_q;

  // Write issue
  wire sel_pp;
  wire sel_host;
  wire sel_bg;
  wire [NUM_BG-1:0] bg_wr_grant;
  wire b_take;
  wire b_pp;
  wire [SRC_W-1:0] b_source;
  wire [NUM_BG-1:0] b_bg_q;
  wire [TAG_W-1:0] b_bg_tag_q;
  wire [NUM_BG-1:0] bg_wd_ready;

  iol_dram_poison u_poison (
      .clk(clk),
      .rst_n(rst_n),
      .reg_base_poison(base_poison_q),
      .hr_valid(hr_valid),
      .hr_poison(hr_poison),
      .hr_tag(hr_tag),
      .hr_addr(hr_addr),
      .hr_frame(hr_frame),
      .hw_valid(hw_valid),
      .hw_poison(hw_poison),
      .hw_tag(hw_tag),
      .hw_addr(hw_addr),
      .hw_frame(hw_frame),
      .dir_drd_valid(dir_drd_valid),
      .dir_drd_poison(dir_drd_poison),
      .dir_drd_tag(dir_drd_tag),
      .dir_drd_frame(dir_drd_frame),
      .drd_addr(drd_addr),
      .hst_rline_beat(hst_rline_beat),
      .hst_rline_one(hst_rline_one),
      .cand_valid(cand_valid),
      .cand_page(cand_page),
      .pp_cand_hazard(pp_cand_hazard),
      .pp_take_read(pp_take_read),
      .pp_take_bypass(pp_take_bypass),
      .pp_take_write(pp_take_write),
      .pp_hr_cached(pp_hr_cached),
      .pp_bypass_cached(pp_bypass_cached),
      .ar_take_host(ar_take_host),
      .ar_take_bypass(ar_take_bypass),
      .pp_ar_req(pp_ar_req),
      .pp_ar_map(pp_ar_map),
      .pp_ar_addr(pp_ar_addr),
      .pp_ar_len(pp_ar_len),
      .pp_ar_held(pp_ar_held),
      .pp_ar_host(pp_ar_host),
      .pp_ar_tag(pp_ar_tag),
      .ar_take_pp(ar_take_pp),
      .pp_aw_req(pp_aw_req),
      .pp_aw_map(pp_aw_map),
      .pp_addr_q(pp_addr_q),
      .pp_map_addr_q(pp_map_addr_q),
      .pp_tag_q(pp_tag_q),
      .pp_bits_q(pp_bits_q),
      .pp_err_q(pp_err_q),
      .sel_pp(sel_pp),
      .r_host(r_host),
      .r_pmap(r_pmap),
      .r_tag(r_tag),
      .line_next_beat(line_next_beat),
      .r_line_end(r_line_end),
      .r_resp(m_axi_rresp),
      .r_data(m_axi_rdata),
      .pp_r_map(pp_r_map),
      .rerr_tag(rerr_tag),
      .pp_err_map_beat(pp_err_map_beat),
      .pp_rline_map(pp_rline_map),
      .pp_rline_poison(pp_rline_poison),
      .pmap_data(pmap_data),
      .pmap_strb(pmap_strb),
      .wr_poison_done(wr_poison_done),
      .wr_poison_err(wr_poison_err),
      .wr_poison_bits(wr_poison_bits),
      .b_take(b_take),
      .b_pp(b_pp),
      .b_source(b_source)
  );

  iol_dram_rd #(
      .DRAM_ID_W(DRAM_ID_W)
  ) u_rd (
      .clk(clk),
      .rst_n(rst_n),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .r_valid(r_fire),
      .r_id(m_axi_rid),
      .r_last(m_axi_rlast),
      .r_resp(m_axi_rresp),
      .r_host(r_host),
      .r_pmap(r_pmap),
      .r_tag(r_tag),
      .r_line_end(r_line_end),
      .line_next_beat(line_next_beat),
      .r_to(r_to),
      .r_client_tag(r_client_tag),
      .hr_valid(hr_valid),
      .hr_poison(hr_poison),
      .hr_tag(hr_tag),
      .hr_addr(hr_addr),
      .dir_drd_valid(dir_drd_valid),
      .dir_drd_poison(dir_drd_poison),
      .dir_drd_tag(dir_drd_tag),
      .drd_addr(drd_addr),
      .hst_rline_beat(hst_rline_beat),
      .hst_rline_one(hst_rline_one),
      .pp_hr_cached(pp_hr_cached),
      .pp_bypass_cached(pp_bypass_cached),
      .bh_valid(bh_valid),
      .bh_write(bh_write),
      .bh_addr(bh_addr),
      .bh_len(bh_len),
      .bh_tag(bh_tag),
      .pp_ar_req(pp_ar_req),
      .pp_ar_map(pp_ar_map),
      .pp_ar_addr(pp_ar_addr),
      .pp_ar_len(pp_ar_len),
      .pp_ar_held(pp_ar_held),
      .pp_ar_host(pp_ar_host),
      .pp_ar_tag(pp_ar_tag),
      .pp_r_map(pp_r_map),
      .rerr_tag(rerr_tag),
      .pp_err_map_beat(pp_err_map_beat),
      .ar_take_pp(ar_take_pp),
      .ar_take_host(ar_take_host),
      .ar_take_bypass(ar_take_bypass),
      .ar_take_bg(ar_take_bg),
      .bg_rd_grant(bg_rd_grant),
      .rcand_line_flat(rcand_line_flat),
      .rcand_last_flat(rcand_last_flat),
      .rcand_hazard(rcand_hazard),
      .cand_page(cand_page),
      .cand_first(cand_first),
      .cand_last(cand_last),
      .pp_cand_hazard(pp_cand_hazard),
      .read_hazard_q(read_hazard_q),
      .drm_rd_err_valid(drm_rd_err_valid),
      .drm_rd_err_info(drm_rd_err_info)
  );

  iol_dram_wr #(
      .DRAM_ID_W(DRAM_ID_W)
  ) u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .b_valid(b_fire),
      .b_resp(m_axi_bresp),
      .hw_valid(hw_valid),
      .hw_poison(hw_poison),
      .hw_tag(hw_tag),
      .hw_addr(hw_addr),
      .drm_wbuf_rd_en(drm_wbuf_rd_en),
      .drm_wbuf_rd_tag(drm_wbuf_rd_tag),
      .drm_wbuf_rd_beat(drm_wbuf_rd_beat),
      .hst_wbuf_rd_data(hst_wbuf_rd_data),
      .hst_wbuf_rd_strb(hst_wbuf_rd_strb),
      .bh_valid(bh_valid),
      .bh_write(bh_write),
      .bh_addr(bh_addr),
      .bh_len(bh_len),
      .bh_tag(bh_tag),
      .bg_wd_valid({pwr_dmw_valid, gc_dmw_valid, map_dmw_valid, pgw_dmw_valid, mis_dmw_valid}),
      .bg_wd_ready(bg_wd_ready),
      .bg_wd_data({pwr_dmw_data, gc_dmw_data, map_dmw_data, pgw_dmw_data, mis_dmw_data}),
      .bg_wd_strb({pwr_dmw_strb, gc_dmw_strb, map_dmw_strb, pgw_dmw_strb, mis_dmw_strb}),
      .pp_aw_req(pp_aw_req),
      .pp_aw_map(pp_aw_map),
      .pp_addr(pp_addr_q),
      .pp_map_addr(pp_map_addr_q),
      .pp_tag(pp_tag_q),
      .pp_bits(pp_bits_q),
      .pp_err(pp_err_q),
      .pmap_data(pmap_data),
      .pmap_strb(pmap_strb),
      .wr_poison_done(wr_poison_done),
      .wr_poison_err(wr_poison_err),
      .wr_poison_bits(wr_poison_bits),
      .sel_pp(sel_pp),
      .sel_host(sel_host),
      .sel_bg(sel_bg),
      .bg_wr_grant(bg_wr_grant),
      .b_take(b_take),
      .b_pp(b_pp),
      .b_source(b_source),
      .drm_hwr_valid(drm_hwr_valid),
      .drm_hwr_tag(drm_hwr_tag),
      .drm_hwr_err(drm_hwr_err),
      .b_bg_q(b_bg_q),
      .b_bg_tag_q(b_bg_tag_q),
      .rcand_line_flat(rcand_line_flat),
      .rcand_last_flat(rcand_last_flat),
      .rcand_hazard(rcand_hazard),
      .cand_valid(cand_valid),
      .cand_page(cand_page),
      .cand_first(cand_first),
      .cand_last(cand_last),
      .read_hazard_q(read_hazard_q),
      .drm_wr_err_valid(drm_wr_err_valid),
      .drm_wr_err_info(drm_wr_err_info)
  );

  // Pop the queue heads that were granted
  assign hr_in_valid = dir_drd_valid && !ar_take_bypass && !pp_take_bypass;
  assign hr_pop = ar_take_host || pp_take_read;
  assign hw_pop = sel_host || pp_take_write;
  assign bh_pop = (bg_rd_grant & {NUM_BG{ar_take_bg}}) | (bg_wr_grant & {NUM_BG{sel_bg}});

  // Pass host beats on in the cycle they arrive, map beats included
  // The read hit budget has no cycle to spare here. The host looks up by tag, on its way into
  // its first register, whether a beat is a map beat, its index and its poison. A lookup by the
  // R ID here would not fit between the port delays.
  // Leave ready out of the host's valid, to keep it off the tag tables' load on the port's own
  // valid. Ready rises a cycle after reset, before the first read can be sent, so no beat comes
  // while it is low.
  assign drm_hrd_valid = m_axi_rvalid && !m_axi_rid[DRAM_ID_W-1];
  assign drm_hrd_tag = r_tag;
  assign drm_hrd_data = m_axi_rdata;
  assign drm_rline_map = pp_rline_map;
  assign drm_rline_beat = line_next_beat;
  assign drm_rline_poison = pp_rline_poison;

  // Register background read data, whose client and tag are looked up by ID
  reg [NUM_BG-1:0] dmr_valid_q;
  reg [DATA_W-1:0] dmr_data_q;
  reg dmr_last_q;
  reg [TAG_W-1:0] dmr_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dmr_valid_q <= {NUM_BG{1'b0}};
    end else begin
      dmr_valid_q <= r_to;
    end
  end

  always @(posedge clk) begin
    if (|r_to) begin
      dmr_data_q <= m_axi_rdata;
      dmr_last_q <= m_axi_rlast;
      dmr_tag_q  <= r_client_tag;
    end
  end

  assign {drm_pwr_dmr_valid, drm_gc_dmr_valid, drm_map_dmr_valid, drm_pgw_dmr_valid,
      drm_mis_dmr_valid} = dmr_valid_q;
  assign drm_mis_dmr_data = dmr_data_q;
  assign drm_pgw_dmr_data = dmr_data_q;
  assign drm_map_dmr_data = dmr_data_q;
  assign drm_gc_dmr_data = dmr_data_q;
  assign drm_pwr_dmr_data = dmr_data_q;
  assign drm_mis_dmr_last = dmr_last_q;
  assign drm_pgw_dmr_last = dmr_last_q;
  assign drm_map_dmr_last = dmr_last_q;
  assign drm_gc_dmr_last = dmr_last_q;
  assign drm_pwr_dmr_last = dmr_last_q;
  assign drm_mis_dmr_tag = dmr_tag_q;
  assign drm_pgw_dmr_tag = dmr_tag_q;
  assign drm_map_dmr_tag = dmr_tag_q;
  assign drm_gc_dmr_tag = dmr_tag_q;
  assign drm_pwr_dmr_tag = dmr_tag_q;

  // Write data ready and write responses
  assign {drm_pwr_dmw_ready, drm_gc_dmw_ready, drm_map_dmw_ready, drm_pgw_dmw_ready,
      drm_mis_dmw_ready} = bg_wd_ready;
  assign {drm_pwr_dmb_valid, drm_gc_dmb_valid, drm_map_dmb_valid, drm_pgw_dmb_valid,
      drm_mis_dmb_valid} = b_bg_q;
  assign drm_mis_dmb_tag = b_bg_tag_q;
  assign drm_pgw_dmb_tag = b_bg_tag_q;
  assign drm_map_dmb_tag = b_bg_tag_q;
  assign drm_gc_dmb_tag = b_bg_tag_q;
  assign drm_pwr_dmb_tag = b_bg_tag_q;

  // Room is checked before every push, and writes all use one ID
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_dram = &{1'b0, hw_in_ready, hr_in_ready, m_axi_bid, mis_dmw_last, pgw_dmw_last,
      map_dmw_last, gc_dmw_last, pwr_dmw_last};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
