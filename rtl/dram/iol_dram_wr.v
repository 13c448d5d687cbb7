// DRAM port write issue

module iol_dram_wr (
    clk,
    rst_n,
    // AXI4 write address, data and response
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
    b_valid,
    b_resp,
    // host queue head and write data
    hw_valid,
    hw_poison,
    hw_tag,
    hw_addr,
    drm_wbuf_rd_en,
    drm_wbuf_rd_tag,
    drm_wbuf_rd_beat,
    hst_wbuf_rd_data,
    hst_wbuf_rd_strb,
    // background heads and write data
    bh_valid,
    bh_write,
    bh_addr,
    bh_len,
    bh_tag,
    bg_wd_valid,
    bg_wd_ready,
    bg_wd_data,
    bg_wd_strb,
    // poison path
    pp_aw_req,
    pp_aw_map,
    pp_addr,
    pp_map_addr,
    pp_tag,
    pp_bits,
    pp_err,
    pmap_data,
    pmap_strb,
    wr_poison_done,
    wr_poison_err,
    wr_poison_bits,
    // grants
    sel_pp,
    sel_host,
    sel_bg,
    bg_wr_grant,
    // responses
    b_take,
    b_pp,
    b_source,
    drm_hwr_valid,
    drm_hwr_tag,
    drm_hwr_err,
    b_bg_q,
    b_bg_tag_q,
    // hazards with the read issue
    rcand_line_flat,
    rcand_last_flat,
    rcand_hazard,
    cand_valid,
    cand_page,
    cand_first,
    cand_last,
    read_hazard_q,
    // error responses
    drm_wr_err_valid,
    drm_wr_err_info
);

  parameter DRAM_ID_W = 8;

  `include "iol_defs.vh"
  `include "iol_dram_defs.vh"

  localparam WCAM_DEPTH = 16;
  localparam WCAM_PTR_W = 4;
  localparam JOB_DEPTH = 4;
  localparam JOB_COUNT_W = 3;
  localparam JOB_W = SRC_W + TAG_W + DLEN_W + 1 + 2;
  localparam BJOB_DEPTH = 16;
  localparam BJOB_COUNT_W = 5;
  localparam BJOB_W = SRC_W + TAG_W + 1;
  localparam AGE_LIMIT = 32;
  localparam AGE_W = 6;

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
  input b_valid;
  input [1:0] b_resp;

  input hw_valid;
  input hw_poison;
  input [WTAG_W-1:0] hw_tag;
  input [DRAM_ADDR_W-1:0] hw_addr;
  output drm_wbuf_rd_en;
  output [WTAG_W-1:0] drm_wbuf_rd_tag;
  output drm_wbuf_rd_beat;
  input [DATA_W-1:0] hst_wbuf_rd_data;
  input [STRB_W-1:0] hst_wbuf_rd_strb;

  input [NUM_BG-1:0] bh_valid;
  input [NUM_BG-1:0] bh_write;
  input [NUM_BG*DRAM_ADDR_W-1:0] bh_addr;
  input [NUM_BG*DLEN_W-1:0] bh_len;
  input [NUM_BG*TAG_W-1:0] bh_tag;
  input [NUM_BG-1:0] bg_wd_valid;
  output [NUM_BG-1:0] bg_wd_ready;
  input [NUM_BG*DATA_W-1:0] bg_wd_data;
  input [NUM_BG*STRB_W-1:0] bg_wd_strb;

  input pp_aw_req;
  input pp_aw_map;
  input [DRAM_ADDR_W-1:0] pp_addr;
  input [DRAM_ADDR_W-1:0] pp_map_addr;
  input [TAG_W-1:0] pp_tag;
  input [1:0] pp_bits;
  input pp_err;
  input [DATA_W-1:0] pmap_data;
  input [STRB_W-1:0] pmap_strb;
  output wr_poison_done;
  output wr_poison_err;
  output [1:0] wr_poison_bits;

  output sel_pp;
  output sel_host;
  output sel_bg;
  output [NUM_BG-1:0] bg_wr_grant;

  output b_take;
  output b_pp;
  output [SRC_W-1:0] b_source;
  output drm_hwr_valid;
  output [WTAG_W-1:0] drm_hwr_tag;
  output drm_hwr_err;
  output reg [NUM_BG-1:0] b_bg_q;
  output reg [TAG_W-1:0] b_bg_tag_q;

  input [NUM_RCAND*RCAND_LINE_W-1:0] rcand_line_flat;
  input [NUM_RCAND*LINE_W-1:0] rcand_last_flat;
  output reg [NUM_RCAND-1:0] rcand_hazard;
  output cand_valid;
  output [DPAGE_W-1:0] cand_page;
  output [LINE_W-1:0] cand_first;
  output [LINE_W-1:0] cand_last;
  input read_hazard_q;

  output reg drm_wr_err_valid;
  output reg [ERR_INFO_W-1:0] drm_wr_err_info;

  integer idx;

  // Split the background heads
  reg [DRAM_ADDR_W-1:0] bh_addr_of[0:NUM_BG-1];
  reg [DLEN_W-1:0] bh_len_of[0:NUM_BG-1];
  reg [TAG_W-1:0] bh_tag_of[0:NUM_BG-1];

  always @(*) begin
    for (idx = 0; idx < NUM_BG; idx = idx + 1) begin
      bh_addr_of[idx] = bh_addr[idx*DRAM_ADDR_W+:DRAM_ADDR_W];
      bh_len_of[idx]  = bh_len[idx*DLEN_W+:DLEN_W];
      bh_tag_of[idx]  = bh_tag[idx*TAG_W+:TAG_W];
    end
  end

  // Writes in flight, freed in order by B
  reg [WCAM_DEPTH-1:0] wcam_valid_q;
  reg [DPAGE_W-1:0] wcam_page_q[0:WCAM_DEPTH-1];
  reg [LINE_W-1:0] wcam_first_q[0:WCAM_DEPTH-1];
  reg [LINE_W-1:0] wcam_last_q[0:WCAM_DEPTH-1];
  reg [WCAM_DEPTH-1:0] wcam_beat_q;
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
  reg aw_checked_q;

  assign cand_valid = aw_cand_q;
  assign cand_page  = aw_cand_addr_q[DRAM_ADDR_W-1:12];
  assign cand_first = aw_cand_addr_q[11:6];
  assign cand_last  = last_line(aw_cand_addr_q[11:5], aw_cand_len_q);

  // Check each read candidate against writes in flight and the write candidate
  reg [RCAND_LINE_W-1:0] rcand_line;
  reg [LINE_W-1:0] rcand_last;
  integer cand;
  integer entry;

  always @(*) begin
    for (cand = 0; cand < NUM_RCAND; cand = cand + 1) begin
      rcand_line = rcand_line_flat[cand*RCAND_LINE_W+:RCAND_LINE_W];
      rcand_last = rcand_last_flat[cand*LINE_W+:LINE_W];
      rcand_hazard[cand] = aw_cand_q && overlap(
        rcand_line[RCAND_LINE_W-1:LINE_W],
        rcand_line[LINE_W-1:0],
        rcand_last,
        cand_page,
        cand_first,
        cand_last
      );
      for (entry = 0; entry < WCAM_DEPTH; entry = entry + 1) begin
        if (wcam_valid_q[entry] && overlap(
                rcand_line[RCAND_LINE_W-1:LINE_W],
                rcand_line[LINE_W-1:0],
                rcand_last,
                wcam_page_q[entry],
                wcam_first_q[entry],
                wcam_last_q[entry]
            )) begin
          rcand_hazard[cand] = 1'b1;
        end
      end
    end
  end

  // Write candidates: poison path, host, background with aging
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
  assign sel_pp   = aw_cand_free && pp_aw_req;
  assign sel_host = aw_cand_free && !pp_aw_req && hw_plain && !(aged && (|bg_wr_req));
  assign sel_bg   = aw_cand_free && !pp_aw_req && !sel_host && (|bg_wr_req);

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
        bg_wr_addr = bh_addr_of[idx];
        bg_wr_len = bh_len_of[idx];
        bg_wr_tag = bh_tag_of[idx];
        bg_wr_client = idx[SRC_W-1:0];
      end
    end
  end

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
          aw_cand_addr_q <= pp_aw_map ? pp_map_addr : pp_addr;
          aw_cand_len_q <= pp_aw_map ? BEAT_LEN : LINE_LEN;
          aw_cand_source_q <= pp_aw_map ? SRC_PMAP : SRC_HOST;
          aw_cand_tag_q <= pp_tag;
          aw_cand_pp_q <= 1'b1;
          aw_cand_bits_q <= pp_bits;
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
      if (b_valid) begin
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
      wcam_beat_q[wcam_tail_q]  <= aw_cand_addr_q[5];
    end
  end

  // Log a write burst with an error response, found at the head of the writes in flight
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drm_wr_err_valid <= 1'b0;
      drm_wr_err_info  <= {ERR_INFO_W{1'b0}};
    end else begin
      drm_wr_err_valid <= b_valid && (b_resp != AXI_OKAY);
      if (b_valid) begin
        drm_wr_err_info <= {
          wcam_page_q[wcam_head_q], wcam_first_q[wcam_head_q], wcam_beat_q[wcam_head_q], 3'd0
        };
      end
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
      .bg_wd_valid(bg_wd_valid),
      .bg_wd_ready(bg_wd_ready),
      .bg_wd_data(bg_wd_data),
      .bg_wd_strb(bg_wd_strb),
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
      .out_ready(b_valid),
      .out_data(bjob_data),
      .count(bjob_count)
  );

  wire [SRC_W-1:0] b_source = bjob_data[BJOB_W-1-:SRC_W];
  wire [TAG_W-1:0] b_tag = bjob_data[1+:TAG_W];
  wire b_pp = bjob_data[0];
  wire b_take = b_valid && bjob_valid;

  reg b_host_q;
  reg [WTAG_W-1:0] b_tag_q;
  reg b_err_q;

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
      b_err_q <= b_pp && pp_err;
      b_bg_q <= {NUM_BG{b_take && (b_source < NUM_BG[SRC_W-1:0])}} &
          ({{(NUM_BG - 1) {1'b0}}, 1'b1} << b_source);
      b_bg_tag_q <= b_tag;
    end
  end

  assign drm_hwr_valid = b_host_q;
  assign drm_hwr_tag   = b_tag_q;
  assign drm_hwr_err   = b_err_q;

  // Room is checked before every push
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_wr = &{1'b0, wjob_in_ready, bjob_in_ready};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
