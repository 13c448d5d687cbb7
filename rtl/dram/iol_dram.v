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

  localparam NUM_BG = 5;
  localparam BG_ID_W = 5;
  localparam BG_IDS = 32;
  localparam [BG_ID_W-1:0] PMAP_ID = 5'd15;
  localparam MAP_CLIENT = 2;
  localparam FIRST_MAP_ID = 16;
  localparam BG_REQ_W = 1 + DRAM_ADDR_W + DLEN_W + TAG_W;
  localparam HOST_DEPTH = 8;
  localparam HOST_COUNT_W = 4;
  localparam HOST_RD_W = 1 + RTAG_W + FRAME_ID_W + DRAM_ADDR_W;
  localparam HOST_WR_W = 1 + WTAG_W + FRAME_ID_W + DRAM_ADDR_W;
  localparam WCAM_DEPTH = 16;
  localparam WCAM_PTR_W = 4;
  localparam HOST_TAGS = 128;
  localparam DPAGE_W = DRAM_ADDR_W - 12;
  localparam SRC_W = 3;
  localparam [SRC_W-1:0] SRC_HOST = 3'd5;
  localparam [SRC_W-1:0] SRC_PMAP = 3'd6;
  localparam JOB_DEPTH = 4;
  localparam JOB_COUNT_W = 3;
  localparam JOB_W = SRC_W + TAG_W + DLEN_W + 1 + 2;
  localparam BJOB_DEPTH = 16;
  localparam BJOB_COUNT_W = 5;
  localparam BJOB_W = SRC_W + TAG_W + 1;
  localparam CREDIT_W = 5;
  localparam [CREDIT_W-1:0] CREDIT_MAX = 5'd16;
  localparam CREDIT_PERIOD = 10;
  localparam PERIOD_W = 4;
  localparam AGE_LIMIT = 32;
  localparam AGE_W = 6;
  localparam [DLEN_W-1:0] LINE_LEN = 4'd1;
  localparam [DLEN_W-1:0] BEAT_LEN = 4'd0;
  localparam [2:0] AXI_SIZE_32 = 3'd5;
  localparam [1:0] AXI_INCR = 2'b01;

  // Poison path states
  localparam [2:0] PP_IDLE = 3'd0;
  localparam [2:0] PP_MAP_AR = 3'd1;
  localparam [2:0] PP_MAP_R = 3'd2;
  localparam [2:0] PP_LINE_AR = 3'd3;
  localparam [2:0] PP_LINE_R = 3'd4;
  localparam [2:0] PP_LINE_AW = 3'd5;
  localparam [2:0] PP_LINE_W = 3'd6;
  localparam [2:0] PP_MAP_AW = 3'd7;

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

  // Address of a cache line
  function [DRAM_ADDR_W-1:0] cache_addr;
    input [BASE_W-1:0] base;
    input [FRAME_ID_W-1:0] frame;
    input [LINE_W-1:0] line;
    begin
      cache_addr = {base + {{(BASE_W - FRAME_ID_W) {1'b0}}, frame}, line, 6'd0};
    end
  endfunction

  // Last line of a burst within its 4 KiB page
  /* verilator lint_off UNUSEDSIGNAL */
  function [LINE_W-1:0] last_line;
    input [6:0] beat;
    input [DLEN_W-1:0] len;
    reg [6:0] beat_end;
    begin
      beat_end  = beat + {3'd0, len};
      last_line = beat_end[6:1];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Overlap of two line ranges in one page
  function overlap;
    input [DPAGE_W-1:0] a_page;
    input [LINE_W-1:0] a_first;
    input [LINE_W-1:0] a_last;
    input [DPAGE_W-1:0] b_page;
    input [LINE_W-1:0] b_first;
    input [LINE_W-1:0] b_last;
    begin
      overlap = (a_page == b_page) && !(a_last < b_first) && !(b_last < a_first);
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
  reg [DRAM_ADDR_W-1:0] bh_addr[0:NUM_BG-1];
  reg [DLEN_W-1:0] bh_len[0:NUM_BG-1];
  reg [TAG_W-1:0] bh_tag[0:NUM_BG-1];

  always @(*) begin
    for (idx = 0; idx < NUM_BG; idx = idx + 1) begin
      {bh_write[idx], bh_addr[idx], bh_len[idx], bh_tag[idx]} = bh_data[idx*BG_REQ_W+:BG_REQ_W];
    end
  end

  // Host request queues
  wire hr_in_valid;
  wire hr_in_ready;
  wire hr_valid;
  wire hr_pop;
  wire [HOST_RD_W-1:0] hr_data;
  wire [HOST_COUNT_W-1:0] hr_count;
  wire [DRAM_ADDR_W-1:0] drd_addr = cache_addr(reg_base_cache, dir_drd_frame, dir_drd_line);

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
  wire [DRAM_ADDR_W-1:0] dwr_addr = cache_addr(reg_base_cache, dir_dwr_frame, dir_dwr_line);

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

  // Writes in flight, freed in order by B
  reg [WCAM_DEPTH-1:0] wcam_valid_q;
  reg [DPAGE_W-1:0] wcam_page_q[0:WCAM_DEPTH-1];
  reg [LINE_W-1:0] wcam_first_q[0:WCAM_DEPTH-1];
  reg [LINE_W-1:0] wcam_last_q[0:WCAM_DEPTH-1];
  reg [WCAM_PTR_W-1:0] wcam_head_q;
  reg [WCAM_PTR_W-1:0] wcam_tail_q;
  wire wcam_full = wcam_valid_q[wcam_tail_q];

  // Write candidate between selection and issue
  reg aw_cand_q;
  reg [DRAM_ADDR_W-1:0] aw_cand_addr_q;
  reg [DLEN_W-1:0] aw_cand_len_q;
  reg [SRC_W-1:0] aw_cand_source_q;
  reg [TAG_W-1:0] aw_cand_tag_q;
  reg aw_cand_pp_q;
  reg [1:0] aw_cand_bits_q;

  // Read candidates: poison path, host queue head, host bypass, background heads
  localparam NUM_RCAND = 3 + NUM_BG;
  localparam RC_PP = 0;
  localparam RC_HOST = 1;
  localparam RC_BYPASS = 2;
  localparam RC_BG = 3;
  reg [DRAM_ADDR_W-1:5] rcand_addr[0:NUM_RCAND-1];
  reg [DLEN_W-1:0] rcand_len[0:NUM_RCAND-1];
  reg [NUM_RCAND-1:0] rcand_hazard;
  integer cand;
  integer bg_cand;
  integer entry;

  // Check each read candidate against writes in flight and the write candidate
  always @(*) begin
    for (cand = 0; cand < NUM_RCAND; cand = cand + 1) begin
      rcand_hazard[cand] = aw_cand_q && overlap(
        rcand_addr[cand][DRAM_ADDR_W-1:12],
        rcand_addr[cand][11:6],
        last_line(
          rcand_addr[cand][11:5], rcand_len[cand]
        ),
        aw_cand_addr_q[DRAM_ADDR_W-1:12],
        aw_cand_addr_q[11:6],
        last_line(
          aw_cand_addr_q[11:5], aw_cand_len_q)
      );
      for (entry = 0; entry < WCAM_DEPTH; entry = entry + 1) begin
        if (wcam_valid_q[entry] && overlap(
                rcand_addr[cand][DRAM_ADDR_W-1:12],
                rcand_addr[cand][11:6],
                last_line(
                    rcand_addr[cand][11:5], rcand_len[cand]
                ),
                wcam_page_q[entry],
                wcam_first_q[entry],
                wcam_last_q[entry]
            )) begin
          rcand_hazard[cand] = 1'b1;
        end
      end
    end
  end

  // Reads in flight: host reads by tag, background reads by ID
  reg [HOST_TAGS-1:0] rcam_host_valid_q;
  reg [DRAM_ADDR_W-7:0] rcam_host_line_q[0:HOST_TAGS-1];
  reg [BG_IDS-1:0] rcam_bg_valid_q;
  reg [DPAGE_W-1:0] rcam_bg_page_q[0:BG_IDS-1];
  reg [LINE_W-1:0] rcam_bg_first_q[0:BG_IDS-1];
  reg [LINE_W-1:0] rcam_bg_last_q[0:BG_IDS-1];
  reg [SRC_W-1:0] bg_client_q[0:BG_IDS-1];
  reg [TAG_W-1:0] bg_tag_q[0:BG_IDS-1];

  reg read_hazard_q;
  reg read_hazard;
  wire [DPAGE_W-1:0] cand_page = aw_cand_addr_q[DRAM_ADDR_W-1:12];
  wire [LINE_W-1:0] cand_first = aw_cand_addr_q[11:6];
  wire [LINE_W-1:0] cand_last = last_line(aw_cand_addr_q[11:5], aw_cand_len_q);

  always @(*) begin
    read_hazard = 1'b0;
    for (idx = 0; idx < HOST_TAGS; idx = idx + 1) begin
      if (rcam_host_valid_q[idx] && overlap(
              cand_page,
              cand_first,
              cand_last,
              rcam_host_line_q[idx][DRAM_ADDR_W-7:LINE_W],
              rcam_host_line_q[idx][LINE_W-1:0],
              rcam_host_line_q[idx][LINE_W-1:0]
          )) begin
        read_hazard = 1'b1;
      end
    end
    for (idx = 0; idx < BG_IDS; idx = idx + 1) begin
      if (rcam_bg_valid_q[idx] && overlap(
              cand_page,
              cand_first,
              cand_last,
              rcam_bg_page_q[idx],
              rcam_bg_first_q[idx],
              rcam_bg_last_q[idx]
          )) begin
        read_hazard = 1'b1;
      end
    end
  end

  // Register the read hazard for timing. A read that overlaps the candidate
  // cannot issue meanwhile, because reads check the candidate as a write.
  reg aw_checked_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_hazard_q <= 1'b0;
    end else begin
      read_hazard_q <= read_hazard;
    end
  end

  // Poison path state
  reg [2:0] pp_state_q;
  reg [1:0] pp_pending_q;
  wire pp_idle = (pp_state_q == PP_IDLE) && (pp_pending_q == 2'd0);
  reg pp_prefer_write_q;
  wire pp_read_want = hr_valid && hr_poison;
  wire pp_write_want = hw_valid && hw_poison;
  wire pp_take_read = pp_idle && pp_read_want && !(pp_prefer_write_q && pp_write_want);
  wire pp_take_write = pp_idle && pp_write_want && !pp_take_read;
  reg pp_write_q;
  reg [TAG_W-1:0] pp_tag_q;
  reg [DRAM_ADDR_W-1:0] pp_addr_q;
  reg [DRAM_ADDR_W-1:0] pp_map_addr_q;
  reg pp_half_q;
  reg [LINE_W-1:0] pp_line_q;
  reg [DATA_W-1:0] pp_map_q;
  reg [1:0] pp_bits_q;
  reg pp_err_q;

  wire wr_poison_done;
  wire wr_poison_err;
  wire [1:0] wr_poison_bits;
  wire [7:0] pp_bit_index = {pp_half_q, pp_line_q, 1'b0};

  // AR output register
  reg ar_valid_q;
  reg [DRAM_ID_W-1:0] ar_id_q;
  reg [DRAM_ADDR_W-1:0] ar_addr_q;
  reg [DLEN_W-1:0] ar_len_q;
  wire ar_free = !ar_valid_q || m_axi_arready;

  // Background read IDs below the poison map's, host-class mapping reads above it
  reg [BG_IDS-1:0] bg_id_busy_q;
  reg [BG_ID_W-1:0] bg_free_id;
  reg bg_id_avail;
  reg [BG_ID_W-1:0] map_free_id;
  reg map_id_avail;

  always @(*) begin
    bg_id_avail = 1'b0;
    bg_free_id  = {BG_ID_W{1'b0}};
    for (idx = FIRST_MAP_ID - 2; idx >= 0; idx = idx - 1) begin
      if (!bg_id_busy_q[idx]) begin
        bg_id_avail = 1'b1;
        bg_free_id  = idx[BG_ID_W-1:0];
      end
    end
    map_id_avail = 1'b0;
    map_free_id  = {BG_ID_W{1'b0}};
    for (idx = BG_IDS - 1; idx >= FIRST_MAP_ID; idx = idx - 1) begin
      if (!bg_id_busy_q[idx]) begin
        map_id_avail = 1'b1;
        map_free_id  = idx[BG_ID_W-1:0];
      end
    end
  end

  // Read-data credit of the other clients while host reads wait
  reg [CREDIT_W-1:0] credit_q;
  reg [PERIOD_W-1:0] period_q;
  wire host_rd_waiting = hr_valid || dir_drd_valid;

  // Read candidates
  wire pp_ar_req = (pp_state_q == PP_MAP_AR) || (pp_state_q == PP_LINE_AR);
  wire [DRAM_ADDR_W-1:0] pp_ar_addr = (pp_state_q == PP_MAP_AR) ? pp_map_addr_q : pp_addr_q;
  wire [DLEN_W-1:0] pp_ar_len = (pp_state_q == PP_MAP_AR) ? BEAT_LEN : LINE_LEN;
  wire pp_ar_ok = pp_ar_req && !rcand_hazard[RC_PP];

  always @(*) begin
    rcand_addr[RC_PP] = pp_ar_addr[DRAM_ADDR_W-1:5];
    rcand_len[RC_PP] = pp_ar_len;
    rcand_addr[RC_HOST] = hr_addr[DRAM_ADDR_W-1:5];
    rcand_len[RC_HOST] = LINE_LEN;
    rcand_addr[RC_BYPASS] = drd_addr[DRAM_ADDR_W-1:5];
    rcand_len[RC_BYPASS] = LINE_LEN;
    for (bg_cand = 0; bg_cand < NUM_BG; bg_cand = bg_cand + 1) begin
      rcand_addr[RC_BG+bg_cand] = bh_addr[bg_cand][DRAM_ADDR_W-1:5];
      rcand_len[RC_BG+bg_cand]  = bh_len[bg_cand];
    end
  end

  wire hr_plain = hr_valid && !hr_poison;
  wire hr_ok = hr_plain && !rcand_hazard[RC_HOST];
  wire bypass_ok = !hr_valid && dir_drd_valid && !dir_drd_poison && !rcand_hazard[RC_BYPASS];

  // A mapping read with the host-class tag bit serves a host miss: it goes
  // ahead of the other background reads and takes no read-data credit.
  wire map_host_class = bh_valid[MAP_CLIENT] && !bh_write[MAP_CLIENT] &&
      bh_tag[MAP_CLIENT][TAG_W-1] && map_id_avail && !rcand_hazard[RC_BG+MAP_CLIENT];
  reg [NUM_BG-1:0] bg_rd_req;
  always @(*) begin
    for (idx = 0; idx < NUM_BG; idx = idx + 1) begin
      bg_rd_req[idx] = bh_valid[idx] && !bh_write[idx] && bg_id_avail &&
          !((idx == MAP_CLIENT) && bh_tag[idx][TAG_W-1]) &&
          (!host_rd_waiting || credit_q > {1'b0, bh_len[idx]}) &&
          !rcand_hazard[RC_BG+idx];
    end
    if (map_host_class) begin
      bg_rd_req = {{(NUM_BG - 1) {1'b0}}, 1'b1} << MAP_CLIENT;
    end
  end

  wire [BG_ID_W-1:0] rd_bg_id = map_host_class ? map_free_id : bg_free_id;

  wire [NUM_BG-1:0] bg_rd_grant;
  wire ar_take_pp = ar_free && pp_ar_ok;
  wire ar_take_host = ar_free && !pp_ar_ok && hr_ok;
  wire ar_take_bypass = ar_free && !pp_ar_ok && !hr_valid && bypass_ok;
  wire ar_take_bg = ar_free && !pp_ar_ok && !hr_ok && !bypass_ok && (|bg_rd_req);

  iol_rr_arb #(
      .N(NUM_BG)
  ) u_rd_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(bg_rd_req),
      .advance(ar_take_bg),
      .grant(bg_rd_grant)
  );

  reg [DRAM_ADDR_W-1:0] bg_rd_addr;
  reg [DLEN_W-1:0] bg_rd_len;
  reg [TAG_W-1:0] bg_rd_tag;
  reg [SRC_W-1:0] bg_rd_client;

  always @(*) begin
    bg_rd_addr = {DRAM_ADDR_W{1'b0}};
    bg_rd_len = {DLEN_W{1'b0}};
    bg_rd_tag = {TAG_W{1'b0}};
    bg_rd_client = {SRC_W{1'b0}};
    for (idx = 0; idx < NUM_BG; idx = idx + 1) begin
      if (bg_rd_grant[idx]) begin
        bg_rd_addr = bh_addr[idx];
        bg_rd_len = bh_len[idx];
        bg_rd_tag = bh_tag[idx];
        bg_rd_client = idx[SRC_W-1:0];
      end
    end
  end

  assign hr_in_valid = dir_drd_valid && !ar_take_bypass;
  assign hr_pop = ar_take_host || pp_take_read;

  // Load the AR register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      ar_id_q <= {DRAM_ID_W{1'b0}};
      ar_addr_q <= {DRAM_ADDR_W{1'b0}};
      ar_len_q <= {DLEN_W{1'b0}};
    end else if (ar_free) begin
      ar_valid_q <= ar_take_pp || ar_take_host || ar_take_bypass || ar_take_bg;
      if (ar_take_pp) begin
        ar_id_q <= (pp_state_q == PP_MAP_AR) ?
            {{(DRAM_ID_W - BG_ID_W) {1'b0}}, PMAP_ID} | {1'b1, {(DRAM_ID_W - 1) {1'b0}}} :
            {{(DRAM_ID_W - RTAG_W) {1'b0}}, pp_tag_q[RTAG_W-1:0]};
        ar_addr_q <= pp_ar_addr;
        ar_len_q <= pp_ar_len;
      end else if (ar_take_host) begin
        ar_id_q   <= {{(DRAM_ID_W - RTAG_W) {1'b0}}, hr_tag};
        ar_addr_q <= hr_addr;
        ar_len_q  <= LINE_LEN;
      end else if (ar_take_bypass) begin
        ar_id_q   <= {{(DRAM_ID_W - RTAG_W) {1'b0}}, dir_drd_tag};
        ar_addr_q <= drd_addr;
        ar_len_q  <= LINE_LEN;
      end else if (ar_take_bg) begin
        ar_id_q   <= {1'b1, {(DRAM_ID_W - 1 - BG_ID_W) {1'b0}}, rd_bg_id};
        ar_addr_q <= bg_rd_addr;
        ar_len_q  <= bg_rd_len;
      end
    end
  end

  assign m_axi_arvalid = ar_valid_q;
  assign m_axi_arid = ar_id_q;
  assign m_axi_araddr = ar_addr_q;
  assign m_axi_arlen = {{(8 - DLEN_W) {1'b0}}, ar_len_q};
  assign m_axi_arsize = AXI_SIZE_32;
  assign m_axi_arburst = AXI_INCR;

  // Credit refills at one beat per period
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= CREDIT_MAX;
      period_q <= {PERIOD_W{1'b0}};
    end else begin
      if (period_q == CREDIT_PERIOD[PERIOD_W-1:0] - 1'b1) begin
        period_q <= {PERIOD_W{1'b0}};
      end else begin
        period_q <= period_q + 1'b1;
      end
      if (ar_take_bg && host_rd_waiting && !map_host_class) begin
        credit_q <= credit_q - {1'b0, bg_rd_len} - 1'b1 +
            ((period_q == 0 && credit_q != CREDIT_MAX) ? 5'd1 : 5'd0);
      end else if (period_q == 0 && credit_q != CREDIT_MAX) begin
        credit_q <= credit_q + 1'b1;
      end
    end
  end

  // Read data goes on to its client in the cycle it arrives; every client
  // registers it, and the host's read hit budget has no cycle to spare here.
  wire r_valid = r_fire;
  wire [DRAM_ID_W-1:0] r_id = m_axi_rid;
  wire [DATA_W-1:0] r_data = m_axi_rdata;
  wire r_last = m_axi_rlast;
  wire r_err = m_axi_rresp[1];

  assign m_axi_rready = live_q;

  // Poison bits of the line being served, two per line
  wire [1:0] pp_map_pair[0:DATA_W/2-1];
  genvar pair;
  generate
    for (pair = 0; pair < DATA_W / 2; pair = pair + 1) begin : g_pair
      assign pp_map_pair[pair] = r_data[2*pair+:2];
    end
  endgenerate
  wire [DATA_W-1:0] pp_new_mask = {{(DATA_W - 2) {1'b0}}, 2'b11} << pp_bit_index;
  wire [DATA_W-1:0] pp_new_bits = {{(DATA_W - 2) {1'b0}}, wr_poison_bits} << pp_bit_index;

  wire r_host = r_valid && !r_id[DRAM_ID_W-1];
  wire r_bg = r_valid && r_id[DRAM_ID_W-1];
  wire [BG_ID_W-1:0] r_bg_id = r_id[BG_ID_W-1:0];
  wire r_pmap = r_bg && (r_bg_id == PMAP_ID);
  wire [RTAG_W-1:0] r_tag = r_id[RTAG_W-1:0];
  wire r_pp_line = r_host && (pp_state_q == PP_LINE_R) && (r_tag == pp_tag_q[RTAG_W-1:0]);

  // Host read data
  assign drm_hrd_valid = r_host;
  assign drm_hrd_tag = r_tag;
  assign drm_hrd_beat = r_last;
  assign drm_hrd_data = r_data;
  assign drm_hrd_poison = r_pp_line && pp_bits_q[r_last];

  // Background read data
  wire [ SRC_W-1:0] r_client = bg_client_q[r_bg_id];
  wire [ TAG_W-1:0] r_client_tag = bg_tag_q[r_bg_id];
  wire [NUM_BG-1:0] r_to = {NUM_BG{r_bg && !r_pmap}} & ({{(NUM_BG - 1) {1'b0}}, 1'b1} << r_client);

  assign {drm_pwr_dmr_valid, drm_gc_dmr_valid, drm_map_dmr_valid, drm_pgw_dmr_valid,
      drm_mis_dmr_valid} = r_to;
  assign drm_mis_dmr_data = r_data;
  assign drm_pgw_dmr_data = r_data;
  assign drm_map_dmr_data = r_data;
  assign drm_gc_dmr_data = r_data;
  assign drm_pwr_dmr_data = r_data;
  assign drm_mis_dmr_last = r_last;
  assign drm_pgw_dmr_last = r_last;
  assign drm_map_dmr_last = r_last;
  assign drm_gc_dmr_last = r_last;
  assign drm_pwr_dmr_last = r_last;
  assign drm_mis_dmr_tag = r_client_tag;
  assign drm_pgw_dmr_tag = r_client_tag;
  assign drm_map_dmr_tag = r_client_tag;
  assign drm_gc_dmr_tag = r_client_tag;
  assign drm_pwr_dmr_tag = r_client_tag;

  // Track reads in flight
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcam_host_valid_q <= {HOST_TAGS{1'b0}};
      rcam_bg_valid_q <= {BG_IDS{1'b0}};
      bg_id_busy_q <= {BG_IDS{1'b0}};
    end else begin
      if (r_host && r_last) begin
        rcam_host_valid_q[r_tag] <= 1'b0;
      end
      if (r_bg && r_last) begin
        rcam_bg_valid_q[r_bg_id] <= 1'b0;
        bg_id_busy_q[r_bg_id] <= 1'b0;
      end
      if (ar_take_host) begin
        rcam_host_valid_q[hr_tag] <= 1'b1;
      end
      if (ar_take_bypass) begin
        rcam_host_valid_q[dir_drd_tag] <= 1'b1;
      end
      if (ar_take_pp && pp_state_q == PP_LINE_AR) begin
        rcam_host_valid_q[pp_tag_q[RTAG_W-1:0]] <= 1'b1;
      end
      if (ar_take_pp && pp_state_q == PP_MAP_AR) begin
        rcam_bg_valid_q[PMAP_ID] <= 1'b1;
        bg_id_busy_q[PMAP_ID] <= 1'b1;
      end
      if (ar_take_bg) begin
        rcam_bg_valid_q[rd_bg_id] <= 1'b1;
        bg_id_busy_q[rd_bg_id] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (ar_take_host) begin
      rcam_host_line_q[hr_tag] <= hr_addr[DRAM_ADDR_W-1:6];
    end
    if (ar_take_bypass) begin
      rcam_host_line_q[dir_drd_tag] <= drd_addr[DRAM_ADDR_W-1:6];
    end
    if (ar_take_pp && pp_state_q == PP_LINE_AR) begin
      rcam_host_line_q[pp_tag_q[RTAG_W-1:0]] <= pp_addr_q[DRAM_ADDR_W-1:6];
    end
    if (ar_take_pp && pp_state_q == PP_MAP_AR) begin
      rcam_bg_page_q[PMAP_ID] <= pp_map_addr_q[DRAM_ADDR_W-1:12];
      rcam_bg_first_q[PMAP_ID] <= pp_map_addr_q[11:6];
      rcam_bg_last_q[PMAP_ID] <= pp_map_addr_q[11:6];
      bg_client_q[PMAP_ID] <= SRC_PMAP;
      bg_tag_q[PMAP_ID] <= {TAG_W{1'b0}};
    end
    if (ar_take_bg) begin
      rcam_bg_page_q[rd_bg_id] <= bg_rd_addr[DRAM_ADDR_W-1:12];
      rcam_bg_first_q[rd_bg_id] <= bg_rd_addr[11:6];
      rcam_bg_last_q[rd_bg_id] <= last_line(bg_rd_addr[11:5], bg_rd_len);
      bg_client_q[rd_bg_id] <= bg_rd_client;
      bg_tag_q[rd_bg_id] <= bg_rd_tag;
    end
  end

  // Write candidates: poison path, host, background with aging
  wire pp_aw_req = (pp_state_q == PP_LINE_AW) || (pp_state_q == PP_MAP_AW);
  wire hw_plain = hw_valid && !hw_poison;
  reg [NUM_BG-1:0] bg_wr_req;
  reg [AGE_W-1:0] age_q;
  wire aged = age_q == AGE_LIMIT[AGE_W-1:0];

  always @(*) begin
    for (idx = 0; idx < NUM_BG; idx = idx + 1) begin
      bg_wr_req[idx] = bh_valid[idx] && bh_write[idx];
    end
  end

  wire aw_issue;
  wire aw_cand_free = !aw_cand_q || aw_issue;
  wire sel_pp = aw_cand_free && pp_aw_req;
  wire sel_host = aw_cand_free && !pp_aw_req && hw_plain && !(aged && (|bg_wr_req));
  wire sel_bg = aw_cand_free && !pp_aw_req && !sel_host && (|bg_wr_req);
  wire [NUM_BG-1:0] bg_wr_grant;

  iol_rr_arb #(
      .N(NUM_BG)
  ) u_wr_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(bg_wr_req),
      .advance(sel_bg),
      .grant(bg_wr_grant)
  );

  reg [DRAM_ADDR_W-1:0] bg_wr_addr;
  reg [DLEN_W-1:0] bg_wr_len;
  reg [TAG_W-1:0] bg_wr_tag;
  reg [SRC_W-1:0] bg_wr_client;

  always @(*) begin
    bg_wr_addr = {DRAM_ADDR_W{1'b0}};
    bg_wr_len = {DLEN_W{1'b0}};
    bg_wr_tag = {TAG_W{1'b0}};
    bg_wr_client = {SRC_W{1'b0}};
    for (idx = 0; idx < NUM_BG; idx = idx + 1) begin
      if (bg_wr_grant[idx]) begin
        bg_wr_addr = bh_addr[idx];
        bg_wr_len = bh_len[idx];
        bg_wr_tag = bh_tag[idx];
        bg_wr_client = idx[SRC_W-1:0];
      end
    end
  end

  assign bh_pop = (bg_rd_grant & {NUM_BG{ar_take_bg}}) | (bg_wr_grant & {NUM_BG{sel_bg}});
  assign hw_pop = sel_host || pp_take_write;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= {AGE_W{1'b0}};
    end else if (sel_bg || !(|bg_wr_req)) begin
      age_q <= {AGE_W{1'b0}};
    end else if (!aged) begin
      age_q <= age_q + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_cand_q <= 1'b0;
      aw_checked_q <= 1'b0;
      aw_cand_addr_q <= {DRAM_ADDR_W{1'b0}};
      aw_cand_len_q <= {DLEN_W{1'b0}};
      aw_cand_source_q <= {SRC_W{1'b0}};
      aw_cand_tag_q <= {TAG_W{1'b0}};
      aw_cand_pp_q <= 1'b0;
      aw_cand_bits_q <= 2'b00;
    end else begin
      aw_checked_q <= aw_cand_q && !aw_issue;
      if (aw_cand_free) begin
        aw_cand_q <= sel_pp || sel_host || sel_bg;
        aw_checked_q <= 1'b0;
        if (sel_pp) begin
          aw_cand_addr_q <= (pp_state_q == PP_MAP_AW) ? pp_map_addr_q : pp_addr_q;
          aw_cand_len_q <= (pp_state_q == PP_MAP_AW) ? BEAT_LEN : LINE_LEN;
          aw_cand_source_q <= (pp_state_q == PP_MAP_AW) ? SRC_PMAP : SRC_HOST;
          aw_cand_tag_q <= pp_tag_q;
          aw_cand_pp_q <= 1'b1;
          aw_cand_bits_q <= pp_bits_q;
        end else if (sel_host) begin
          aw_cand_addr_q <= hw_addr;
          aw_cand_len_q <= LINE_LEN;
          aw_cand_source_q <= SRC_HOST;
          aw_cand_tag_q <= {{(TAG_W - WTAG_W) {1'b0}}, hw_tag};
          aw_cand_pp_q <= 1'b0;
          aw_cand_bits_q <= 2'b00;
        end else begin
          aw_cand_addr_q <= bg_wr_addr;
          aw_cand_len_q <= bg_wr_len;
          aw_cand_source_q <= bg_wr_client;
          aw_cand_tag_q <= bg_wr_tag;
          aw_cand_pp_q <= 1'b0;
          aw_cand_bits_q <= 2'b00;
        end
      end
    end
  end

  // Issue the candidate once its read hazard has settled
  reg aw_valid_q;
  reg [DRAM_ADDR_W-1:0] aw_addr_q;
  reg [DLEN_W-1:0] aw_len_q;
  wire aw_free = !aw_valid_q || m_axi_awready;
  wire wjob_ready;
  wire [JOB_COUNT_W-1:0] wjob_count;
  wire [BJOB_COUNT_W-1:0] bjob_count;
  wire bjob_in_ready;
  assign aw_issue = aw_cand_q && aw_checked_q && !read_hazard_q && aw_free &&
      !wcam_full && (wjob_count < JOB_DEPTH[JOB_COUNT_W-1:0]) &&
      (bjob_count < BJOB_DEPTH[BJOB_COUNT_W-1:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      aw_addr_q  <= {DRAM_ADDR_W{1'b0}};
      aw_len_q   <= {DLEN_W{1'b0}};
    end else if (aw_free) begin
      aw_valid_q <= aw_issue;
      if (aw_issue) begin
        aw_addr_q <= aw_cand_addr_q;
        aw_len_q  <= aw_cand_len_q;
      end
    end
  end

  assign m_axi_awvalid = aw_valid_q;
  assign m_axi_awid = {DRAM_ID_W{1'b0}};
  assign m_axi_awaddr = aw_addr_q;
  assign m_axi_awlen = {{(8 - DLEN_W) {1'b0}}, aw_len_q};
  assign m_axi_awsize = AXI_SIZE_32;
  assign m_axi_awburst = AXI_INCR;

  // Allocate and free write CAM entries
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wcam_valid_q <= {WCAM_DEPTH{1'b0}};
      wcam_head_q  <= {WCAM_PTR_W{1'b0}};
      wcam_tail_q  <= {WCAM_PTR_W{1'b0}};
    end else begin
      if (b_fire) begin
        wcam_valid_q[wcam_head_q] <= 1'b0;
        wcam_head_q <= wcam_head_q + 1'b1;
      end
      if (aw_issue) begin
        wcam_valid_q[wcam_tail_q] <= 1'b1;
        wcam_tail_q <= wcam_tail_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (aw_issue) begin
      wcam_page_q[wcam_tail_q]  <= cand_page;
      wcam_first_q[wcam_tail_q] <= cand_first;
      wcam_last_q[wcam_tail_q]  <= cand_last;
    end
  end

  // Write data jobs
  wire wjob_valid;
  wire [JOB_W-1:0] wjob_data;
  wire wjob_in_ready;

  iol_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(JOB_DEPTH)
  ) u_wjob (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(aw_issue),
      .in_ready(wjob_in_ready),
      .in_data({aw_cand_source_q, aw_cand_tag_q, aw_cand_len_q, aw_cand_pp_q, aw_cand_bits_q}),
      .out_valid(wjob_valid),
      .out_ready(wjob_ready),
      .out_data(wjob_data),
      .count(wjob_count)
  );

  wire [DATA_W-1:0] pmap_data;
  wire [STRB_W-1:0] pmap_strb = pp_half_q ? {{(STRB_W / 2) {1'b1}}, {(STRB_W / 2) {1'b0}}} :
      {{(STRB_W / 2) {1'b0}}, {(STRB_W / 2) {1'b1}}};
  wire [NUM_BG-1:0] bg_wd_ready;

  iol_dram_wdata #(
      .NUM_BG(NUM_BG)
  ) u_wdata (
      .clk(clk),
      .rst_n(rst_n),
      .job_valid(wjob_valid),
      .job_ready(wjob_ready),
      .job_source(wjob_data[JOB_W-1-:SRC_W]),
      .job_tag(wjob_data[DLEN_W+3+:TAG_W]),
      .job_len(wjob_data[3+:DLEN_W]),
      .job_poison(wjob_data[2]),
      .job_poison_bits(wjob_data[1:0]),
      .drm_wbuf_rd_en(drm_wbuf_rd_en),
      .drm_wbuf_rd_tag(drm_wbuf_rd_tag),
      .drm_wbuf_rd_beat(drm_wbuf_rd_beat),
      .hst_wbuf_rd_data(hst_wbuf_rd_data),
      .hst_wbuf_rd_strb(hst_wbuf_rd_strb),
      .bg_wd_valid({pwr_dmw_valid, gc_dmw_valid, map_dmw_valid, pgw_dmw_valid, mis_dmw_valid}),
      .bg_wd_ready(bg_wd_ready),
      .bg_wd_data({pwr_dmw_data, gc_dmw_data, map_dmw_data, pgw_dmw_data, mis_dmw_data}),
      .bg_wd_strb({pwr_dmw_strb, gc_dmw_strb, map_dmw_strb, pgw_dmw_strb, mis_dmw_strb}),
      .pmap_data(pmap_data),
      .pmap_strb(pmap_strb),
      .wr_poison_done(wr_poison_done),
      .wr_poison_err(wr_poison_err),
      .wr_poison_bits(wr_poison_bits),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready)
  );

  assign {drm_pwr_dmw_ready, drm_gc_dmw_ready, drm_map_dmw_ready, drm_pgw_dmw_ready,
      drm_mis_dmw_ready} = bg_wd_ready;

  // Write responses, in AW order
  wire bjob_valid;
  wire [BJOB_W-1:0] bjob_data;

  iol_fifo #(
      .WIDTH(BJOB_W),
      .DEPTH(BJOB_DEPTH)
  ) u_bjob (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(aw_issue),
      .in_ready(bjob_in_ready),
      .in_data({aw_cand_source_q, aw_cand_tag_q, aw_cand_pp_q}),
      .out_valid(bjob_valid),
      .out_ready(b_fire),
      .out_data(bjob_data),
      .count(bjob_count)
  );

  assign m_axi_bready = live_q;

  wire [SRC_W-1:0] b_source = bjob_data[BJOB_W-1-:SRC_W];
  wire [TAG_W-1:0] b_tag = bjob_data[1+:TAG_W];
  wire b_pp = bjob_data[0];
  wire b_take = b_fire && bjob_valid;

  reg b_host_q;
  reg [WTAG_W-1:0] b_tag_q;
  reg b_err_q;
  reg [NUM_BG-1:0] b_bg_q;
  reg [TAG_W-1:0] b_bg_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_host_q <= 1'b0;
      b_tag_q <= {WTAG_W{1'b0}};
      b_err_q <= 1'b0;
      b_bg_q <= {NUM_BG{1'b0}};
      b_bg_tag_q <= {TAG_W{1'b0}};
    end else begin
      b_host_q <= b_take && (b_source == SRC_HOST);
      b_tag_q <= b_tag[WTAG_W-1:0];
      b_err_q <= b_pp && pp_err_q;
      b_bg_q <= {NUM_BG{b_take && (b_source < NUM_BG[SRC_W-1:0])}} &
          ({{(NUM_BG - 1) {1'b0}}, 1'b1} << b_source);
      b_bg_tag_q <= b_tag;
    end
  end

  assign drm_hwr_valid = b_host_q;
  assign drm_hwr_tag = b_tag_q;
  assign drm_hwr_err = b_err_q;
  assign {drm_pwr_dmb_valid, drm_gc_dmb_valid, drm_map_dmb_valid, drm_pgw_dmb_valid,
      drm_mis_dmb_valid} = b_bg_q;
  assign drm_mis_dmb_tag = b_bg_tag_q;
  assign drm_pgw_dmb_tag = b_bg_tag_q;
  assign drm_map_dmb_tag = b_bg_tag_q;
  assign drm_gc_dmb_tag = b_bg_tag_q;
  assign drm_pwr_dmb_tag = b_bg_tag_q;

  // Poison path, one poisoned host access at a time

  wire [FRAME_ID_W-1:0] pp_frame = pp_take_read ? hr_frame : hw_frame;
  wire [DRAM_ADDR_W-1:0] pp_map_addr = {reg_base_poison, 12'd0} +
      {{(DRAM_ADDR_W - FRAME_ID_W - 4) {1'b0}}, pp_frame[FRAME_ID_W-1:1], 5'd0};
  wire pp_b_line = b_take && b_pp && (b_source == SRC_HOST);
  wire pp_b_map = b_take && (b_source == SRC_PMAP);

  assign pmap_data = pp_map_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pp_state_q <= PP_IDLE;
      pp_prefer_write_q <= 1'b0;
      pp_write_q <= 1'b0;
      pp_tag_q <= {TAG_W{1'b0}};
      pp_addr_q <= {DRAM_ADDR_W{1'b0}};
      pp_map_addr_q <= {DRAM_ADDR_W{1'b0}};
      pp_half_q <= 1'b0;
      pp_line_q <= {LINE_W{1'b0}};
      pp_bits_q <= 2'b00;
      pp_err_q <= 1'b0;
      pp_pending_q <= 2'd0;
    end else begin
      // Alternate reads and writes so that neither starves
      if (pp_take_read || pp_take_write) begin
        pp_prefer_write_q <= pp_take_read;
      end
      pp_pending_q <= pp_pending_q + ((sel_pp) ? 2'd1 : 2'd0) -
          ((pp_b_line || pp_b_map) ? 2'd1 : 2'd0);
      case (pp_state_q)
        PP_IDLE: begin
          if (pp_take_read || pp_take_write) begin
            pp_state_q <= PP_MAP_AR;
            pp_write_q <= pp_take_write;
            pp_tag_q <= pp_take_read ? {{(TAG_W - RTAG_W) {1'b0}}, hr_tag} :
                {{(TAG_W - WTAG_W) {1'b0}}, hw_tag};
            pp_addr_q <= pp_take_read ? hr_addr : hw_addr;
            pp_map_addr_q <= pp_map_addr;
            pp_half_q <= pp_frame[0];
            pp_line_q <= pp_take_read ? hr_addr[11:6] : hw_addr[11:6];
            pp_err_q <= 1'b0;
          end
        end
        PP_MAP_AR: begin
          if (ar_take_pp) begin
            pp_state_q <= PP_MAP_R;
          end
        end
        PP_MAP_R: begin
          if (r_pmap) begin
            pp_state_q <= pp_write_q ? PP_LINE_AW : PP_LINE_AR;
            pp_bits_q  <= pp_map_pair[{pp_half_q, pp_line_q}];
          end
        end
        PP_LINE_AR: begin
          if (ar_take_pp) begin
            pp_state_q <= PP_LINE_R;
          end
        end
        PP_LINE_R: begin
          if (r_pp_line && r_last) begin
            pp_state_q <= PP_IDLE;
          end
        end
        PP_LINE_AW: begin
          if (sel_pp) begin
            pp_state_q <= PP_LINE_W;
          end
        end
        PP_LINE_W: begin
          if (wr_poison_done) begin
            pp_err_q   <= wr_poison_err;
            pp_bits_q  <= wr_poison_bits;
            pp_state_q <= (wr_poison_bits != pp_bits_q) ? PP_MAP_AW : PP_IDLE;
          end
        end
        PP_MAP_AW: begin
          if (sel_pp) begin
            pp_state_q <= PP_IDLE;
          end
        end
        default: pp_state_q <= PP_IDLE;
      endcase
    end
  end

  // Keep the map beat for the write-back, with the line's new bits
  always @(posedge clk) begin
    if (r_pmap && pp_state_q == PP_MAP_R) begin
      pp_map_q <= r_data;
    end else if (pp_state_q == PP_LINE_W && wr_poison_done) begin
      pp_map_q <= (pp_map_q & ~pp_new_mask) | pp_new_bits;
    end
  end

  // Room is checked before every push, and a DRAM error response is taken as data
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_dram = &{1'b0, hw_in_ready, hr_in_ready, wjob_in_ready, bjob_in_ready, m_axi_bid,
      m_axi_bresp, r_err, hw_frame[0], m_axi_rresp[0], mis_dmw_last, pgw_dmw_last, map_dmw_last,
      gc_dmw_last, pwr_dmw_last};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
