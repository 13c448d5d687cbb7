// DRAM write data engine

module iol_dram_wdata (
    clk,
    rst_n,
    // write jobs in AW order
    job_valid,
    job_ready,
    job_source,
    job_tag,
    job_len,
    job_poison,
    job_poison_bits,
    // host write buffer
    drm_wbuf_rd_en,
    drm_wbuf_rd_tag,
    drm_wbuf_rd_beat,
    hst_wbuf_rd_data,
    hst_wbuf_rd_strb,
    // background write data
    bg_wd_valid,
    bg_wd_ready,
    bg_wd_data,
    bg_wd_strb,
    // poison map write-back data
    pmap_data,
    pmap_strb,
    // poison result of a host write
    wr_poison_done,
    wr_poison_err,
    wr_poison_bits,
    // AXI4 write data
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready
);

  parameter NUM_BG = 5;

  `include "iol_defs.vh"

  localparam SRC_W = 3;
  localparam [SRC_W-1:0] SRC_HOST = 3'd5;
  localparam [SRC_W-1:0] SRC_PMAP = 3'd6;
  localparam OUT_DEPTH = 4;
  localparam OUT_COUNT_W = 3;
  localparam OUT_W = DATA_W + STRB_W + 1;
  localparam BEAT_W = DLEN_W;
  localparam [STRB_W-1:0] FULL_STRB = {STRB_W{1'b1}};

  input clk;
  input rst_n;

  input job_valid;
  output job_ready;
  input [SRC_W-1:0] job_source;
  input [TAG_W-1:0] job_tag;
  input [DLEN_W-1:0] job_len;
  input job_poison;
  input [1:0] job_poison_bits;

  output drm_wbuf_rd_en;
  output [WTAG_W-1:0] drm_wbuf_rd_tag;
  output drm_wbuf_rd_beat;
  input [DATA_W-1:0] hst_wbuf_rd_data;
  input [STRB_W-1:0] hst_wbuf_rd_strb;

  input [NUM_BG-1:0] bg_wd_valid;
  output [NUM_BG-1:0] bg_wd_ready;
  input [NUM_BG*DATA_W-1:0] bg_wd_data;
  input [NUM_BG*STRB_W-1:0] bg_wd_strb;

  input [DATA_W-1:0] pmap_data;
  input [STRB_W-1:0] pmap_strb;

  output wr_poison_done;
  output wr_poison_err;
  output [1:0] wr_poison_bits;

  output [DATA_W-1:0] m_axi_wdata;
  output [STRB_W-1:0] m_axi_wstrb;
  output m_axi_wlast;
  output m_axi_wvalid;
  input m_axi_wready;

  // Output queue toward the W channel
  wire out_in_valid;
  wire out_in_ready;
  wire [OUT_W-1:0] out_in_data;
  wire [OUT_COUNT_W-1:0] out_count;

  iol_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(out_in_valid),
      .in_ready(out_in_ready),
      .in_data(out_in_data),
      .out_valid(m_axi_wvalid),
      .out_ready(m_axi_wready),
      .out_data({m_axi_wdata, m_axi_wstrb, m_axi_wlast}),
      .count(out_count)
  );

  // Current job
  reg active_q;
  reg [SRC_W-1:0] source_q;
  reg [TAG_W-1:0] tag_q;
  reg [BEAT_W-1:0] len_q;
  reg [BEAT_W-1:0] beat_q;
  reg poison_q;
  reg [1:0] poison_bits_q;

  // Host buffer read in flight, one cycle of RAM latency
  reg host_rd_q;
  reg host_last_q;
  reg host_beat_q;
  reg [1:0] new_bits_q;
  reg err_q;

  // Keep room for the beat still coming out of the host buffer
  wire room = out_count < (OUT_DEPTH[OUT_COUNT_W-1:0] - 3'd1 - {2'b00, host_rd_q});
  wire is_host = active_q && (source_q == SRC_HOST);
  wire is_pmap = active_q && (source_q == SRC_PMAP);
  wire is_bg = active_q && (source_q < NUM_BG[SRC_W-1:0]);
  wire last_beat = beat_q == len_q;

  // A host beat leaving the buffer owns the queue input this cycle
  wire host_issue = is_host && room;
  wire pmap_issue = is_pmap && room && !host_rd_q;
  reg bg_take;
  reg [DATA_W-1:0] bg_data;
  reg [STRB_W-1:0] bg_strb;
  integer client;

  always @(*) begin
    bg_take = 1'b0;
    bg_data = {DATA_W{1'b0}};
    bg_strb = {STRB_W{1'b0}};
    for (client = 0; client < NUM_BG; client = client + 1) begin
      if (is_bg && (source_q == client[SRC_W-1:0])) begin
        bg_take = bg_wd_valid[client] && room && !host_rd_q;
        bg_data = bg_wd_data[client*DATA_W+:DATA_W];
        bg_strb = bg_wd_strb[client*STRB_W+:STRB_W];
      end
    end
  end

  genvar bg;
  generate
    for (bg = 0; bg < NUM_BG; bg = bg + 1) begin : g_bg_ready
      assign bg_wd_ready[bg] = is_bg && (source_q == bg) && room && !host_rd_q;
    end
  endgenerate

  wire beat_issue = host_issue || pmap_issue || bg_take;
  wire job_done = beat_issue && last_beat;
  assign job_ready = !active_q || job_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      source_q <= {SRC_W{1'b0}};
      tag_q <= {TAG_W{1'b0}};
      len_q <= {BEAT_W{1'b0}};
      beat_q <= {BEAT_W{1'b0}};
      poison_q <= 1'b0;
      poison_bits_q <= 2'b00;
    end else begin
      if (job_valid && job_ready) begin
        active_q <= 1'b1;
        source_q <= job_source;
        tag_q <= job_tag;
        len_q <= job_len;
        beat_q <= {BEAT_W{1'b0}};
        poison_q <= job_poison;
        poison_bits_q <= job_poison_bits;
      end else if (job_done) begin
        active_q <= 1'b0;
      end else if (beat_issue) begin
        beat_q <= beat_q + 1'b1;
      end
    end
  end

  // Read the host buffer
  assign drm_wbuf_rd_en   = host_issue;
  assign drm_wbuf_rd_tag  = tag_q[WTAG_W-1:0];
  assign drm_wbuf_rd_beat = beat_q[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_rd_q   <= 1'b0;
      host_last_q <= 1'b0;
      host_beat_q <= 1'b0;
    end else begin
      host_rd_q   <= host_issue;
      host_last_q <= last_beat;
      host_beat_q <= beat_q[0];
    end
  end

  // Drop partial writes into poisoned beats; full beats clear poison
  // A beat with no strobe writes nothing, so it keeps its poison and is no error. The host writes
  // whole lines, and the other beat of a one-beat write reaches this point with no strobe.
  reg host_poison_q;
  reg [1:0] host_bits_q;
  wire beat_poisoned = host_poison_q && host_bits_q[host_beat_q];
  wire beat_full = hst_wbuf_rd_strb == FULL_STRB;
  wire beat_partial = !beat_full && (|hst_wbuf_rd_strb);
  wire beat_drop = beat_poisoned && beat_partial;
  wire [STRB_W-1:0] host_strb = beat_drop ? {STRB_W{1'b0}} : hst_wbuf_rd_strb;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_poison_q <= 1'b0;
      host_bits_q   <= 2'b00;
    end else if (host_issue) begin
      host_poison_q <= poison_q;
      host_bits_q   <= poison_bits_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      new_bits_q <= 2'b00;
      err_q <= 1'b0;
    end else if (host_rd_q && host_poison_q) begin
      if (!host_beat_q) begin
        new_bits_q <= {new_bits_q[1], host_bits_q[0] && !beat_full};
        err_q <= beat_drop;
      end else begin
        new_bits_q <= {host_bits_q[1] && !beat_full, new_bits_q[0]};
        err_q <= err_q || beat_drop;
      end
    end
  end

  assign wr_poison_done = host_rd_q && host_poison_q && host_last_q;
  assign wr_poison_err = err_q || beat_drop;
  assign wr_poison_bits = {host_bits_q[1] && !beat_full, new_bits_q[0]};

  // Merge the sources into the output queue
  assign out_in_valid = host_rd_q || pmap_issue || bg_take;
  assign out_in_data = host_rd_q ? {hst_wbuf_rd_data, host_strb, host_last_q} :
      pmap_issue ? {pmap_data, pmap_strb, 1'b1} : {bg_data, bg_strb, last_beat};

  // The room check keeps the queue from overflowing
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_out = &{1'b0, out_in_ready, tag_q[TAG_W-1:WTAG_W]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
