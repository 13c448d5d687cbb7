// DRAM port read issue

module iol_dram_rd (
    clk,
    rst_n,
    // AXI4 read address
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arvalid,
    m_axi_arready,
    // read data
    r_valid,
    r_id,
    r_last,
    r_resp,
    r_host,
    r_pmap,
    r_tag,
    r_line_end,
    line_next_beat,
    r_to,
    r_client_tag,
    // host queue head and bypass
    hr_valid,
    hr_poison,
    hr_tag,
    hr_addr,
    dir_drd_valid,
    dir_drd_poison,
    dir_drd_tag,
    drd_addr,
    hst_rline_beat,
    hst_rline_one,
    pp_hr_cached,
    pp_bypass_cached,
    // background heads
    bh_valid,
    bh_write,
    bh_addr,
    bh_len,
    bh_tag,
    // poison path
    pp_ar_req,
    pp_ar_map,
    pp_ar_addr,
    pp_ar_len,
    pp_ar_held,
    pp_ar_host,
    pp_ar_tag,
    pp_r_map,
    rerr_tag,
    pp_err_map_beat,
    // grants
    ar_take_pp,
    ar_take_host,
    ar_take_bypass,
    ar_take_bg,
    bg_rd_grant,
    // hazards with the write issue
    rcand_line_flat,
    rcand_last_flat,
    rcand_hazard,
    cand_page,
    cand_first,
    cand_last,
    pp_cand_hazard,
    read_hazard_q,
    // error responses
    drm_rd_err_valid,
    drm_rd_err_info
);

  parameter DRAM_ID_W = 8;

  `include "iol_defs.vh"
  `include "iol_dram_defs.vh"

  localparam HOST_TAGS = 128;
  localparam CREDIT_W = 5;
  localparam [CREDIT_W-1:0] CREDIT_MAX = 5'd16;
  localparam CREDIT_PERIOD = 10;
  localparam PERIOD_W = 4;
  localparam HALF_DEPTH = 4;
  localparam HALF_COUNT_W = 3;
  localparam HALF_W = RTAG_W + DRAM_ADDR_W - 6;
  localparam WAIT_W = 3;
  localparam [WAIT_W-1:0] HALF_WAIT_MAX = 3'd4;

  input clk;
  input rst_n;

  output [DRAM_ID_W-1:0] m_axi_arid;
  output [DRAM_ADDR_W-1:0] m_axi_araddr;
  output [7:0] m_axi_arlen;
  output [2:0] m_axi_arsize;
  output [1:0] m_axi_arburst;
  output m_axi_arvalid;
  input m_axi_arready;

  input r_valid;
  input [DRAM_ID_W-1:0] r_id;
  input r_last;
  input [1:0] r_resp;
  output r_host;
  output r_pmap;
  output [RTAG_W-1:0] r_tag;
  output r_line_end;
  output [HOST_TAGS-1:0] line_next_beat;
  output [NUM_BG-1:0] r_to;
  output [TAG_W-1:0] r_client_tag;

  input hr_valid;
  input hr_poison;
  input [RTAG_W-1:0] hr_tag;
  input [DRAM_ADDR_W-1:0] hr_addr;
  input dir_drd_valid;
  input dir_drd_poison;
  input [RTAG_W-1:0] dir_drd_tag;
  input [DRAM_ADDR_W-1:0] drd_addr;
  input [HOST_TAGS-1:0] hst_rline_beat;
  input [HOST_TAGS-1:0] hst_rline_one;
  input pp_hr_cached;
  input pp_bypass_cached;

  input [NUM_BG-1:0] bh_valid;
  input [NUM_BG-1:0] bh_write;
  input [NUM_BG*DRAM_ADDR_W-1:0] bh_addr;
  input [NUM_BG*DLEN_W-1:0] bh_len;
  input [NUM_BG*TAG_W-1:0] bh_tag;

  input pp_ar_req;
  input pp_ar_map;
  input [DRAM_ADDR_W-1:0] pp_ar_addr;
  input [DLEN_W-1:0] pp_ar_len;
  input pp_ar_held;
  input pp_ar_host;
  input [RTAG_W-1:0] pp_ar_tag;
  input pp_r_map;
  output [RTAG_W-1:0] rerr_tag;
  input [DRAM_ADDR_W-6:0] pp_err_map_beat;

  output ar_take_pp;
  output ar_take_host;
  output ar_take_bypass;
  output ar_take_bg;
  output [NUM_BG-1:0] bg_rd_grant;

  output reg [NUM_RCAND*RCAND_LINE_W-1:0] rcand_line_flat;
  output reg [NUM_RCAND*LINE_W-1:0] rcand_last_flat;
  input [NUM_RCAND-1:0] rcand_hazard;
  input [DPAGE_W-1:0] cand_page;
  input [LINE_W-1:0] cand_first;
  input [LINE_W-1:0] cand_last;
  input pp_cand_hazard;
  output reg read_hazard_q;

  output reg drm_rd_err_valid;
  output reg [ERR_INFO_W-1:0] drm_rd_err_info;

  integer idx;

  // Split the background heads and find the last line of each
  reg [DRAM_ADDR_W-1:0] bh_addr_of[0:NUM_BG-1];
  reg [DLEN_W-1:0] bh_len_of[0:NUM_BG-1];
  reg [TAG_W-1:0] bh_tag_of[0:NUM_BG-1];
  reg [LINE_W-1:0] bh_last_of[0:NUM_BG-1];

  always @(*) begin
    for (idx = 0; idx < NUM_BG; idx = idx + 1) begin
      bh_addr_of[idx] = bh_addr[idx*DRAM_ADDR_W+:DRAM_ADDR_W];
      bh_len_of[idx]  = bh_len[idx*DLEN_W+:DLEN_W];
      bh_tag_of[idx]  = bh_tag[idx*TAG_W+:TAG_W];
      bh_last_of[idx] = last_line(bh_addr_of[idx][11:5], bh_len_of[idx]);
    end
  end

  // Reads in flight: host reads by tag, background reads by ID
  reg [HOST_TAGS-1:0] rcam_host_valid_q;
  reg [DRAM_ADDR_W-7:0] rcam_host_line_q[0:HOST_TAGS-1];
  reg [BG_IDS-1:0] rcam_bg_valid_q;
  reg [DPAGE_W-1:0] rcam_bg_page_q[0:BG_IDS-1];
  reg [LINE_W-1:0] rcam_bg_first_q[0:BG_IDS-1];
  reg [LINE_W-1:0] rcam_bg_last_q[0:BG_IDS-1];
  reg [BG_IDS-1:0] rcam_bg_beat_q;
  reg [NUM_BG-1:0] bg_route_q[0:BG_IDS-1];
  reg [TAG_W-1:0] bg_tag_q[0:BG_IDS-1];

  // Check the write candidate against reads in flight
  reg read_hazard;

  always @(*) begin
    read_hazard = pp_cand_hazard;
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
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_hazard_q <= 1'b0;
    end else begin
      read_hazard_q <= read_hazard;
    end
  end

  // AR output register
  reg ar_valid_q;
  reg [DRAM_ID_W-1:0] ar_id_q;
  reg [DRAM_ADDR_W-1:0] ar_addr_q;
  reg [DLEN_W-1:0] ar_len_q;
  wire ar_free = !ar_valid_q || m_axi_arready;

  // Allocate background read IDs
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

  // Beat-0 reads of split host lines, sent behind their beat-1 reads
  wire half_valid;
  wire half_room;
  wire [HALF_W-1:0] half_data;
  wire [HALF_COUNT_W-1:0] half_count;
  wire [RTAG_W-1:0] half_tag = half_data[HALF_W-1-:RTAG_W];
  wire [DRAM_ADDR_W-7:0] half_line = half_data[DRAM_ADDR_W-7:0];
  reg [WAIT_W-1:0] half_wait_q;
  wire half_due = half_valid && (half_wait_q == HALF_WAIT_MAX);

  // Read-data credit of the other clients while host reads wait
  reg [CREDIT_W-1:0] credit_q;
  reg [PERIOD_W-1:0] period_q;
  wire host_rd_waiting = hr_valid || dir_drd_valid || half_valid;

  // Gather the line range of each read candidate
  always @(*) begin
    rcand_line_flat[RC_PP*RCAND_LINE_W+:RCAND_LINE_W] = pp_ar_addr[DRAM_ADDR_W-1:6];
    rcand_last_flat[RC_PP*LINE_W+:LINE_W] = last_line(pp_ar_addr[11:5], pp_ar_len);
    rcand_line_flat[RC_HOST*RCAND_LINE_W+:RCAND_LINE_W] = hr_addr[DRAM_ADDR_W-1:6];
    rcand_last_flat[RC_HOST*LINE_W+:LINE_W] = last_line(hr_addr[11:5], LINE_LEN);
    rcand_line_flat[RC_BYPASS*RCAND_LINE_W+:RCAND_LINE_W] = drd_addr[DRAM_ADDR_W-1:6];
    rcand_last_flat[RC_BYPASS*LINE_W+:LINE_W] = last_line(drd_addr[11:5], LINE_LEN);
    for (idx = 0; idx < NUM_BG; idx = idx + 1) begin
      rcand_line_flat[(RC_BG+idx)*RCAND_LINE_W+:RCAND_LINE_W] = bh_addr_of[idx][DRAM_ADDR_W-1:6];
      rcand_last_flat[(RC_BG+idx)*LINE_W+:LINE_W] = bh_last_of[idx];
    end
  end

  // The beat-0 read of a split line skips the hazard check. Its line is held against writes from
  // the beat-1 read on, and a write candidate of that line would otherwise wait for it forever.
  wire pp_ar_ok = pp_ar_req && (pp_ar_held || !rcand_hazard[RC_PP]);

  // Shape the line reads by the beats the host wants
  // A line wanted whole from beat 1 is read as two single-beat reads with one ID, beat 1 first,
  // so that a DRAM that interleaves bursts cannot put a gap before the wanted beat.
  wire hr_beat = hst_rline_beat[hr_tag];
  wire hr_single = hst_rline_one[hr_tag] || hr_beat;
  wire hr_split = !hst_rline_one[hr_tag] && hr_beat;
  wire bypass_beat = hst_rline_beat[dir_drd_tag];
  wire bypass_single = hst_rline_one[dir_drd_tag] || bypass_beat;
  wire bypass_split = !hst_rline_one[dir_drd_tag] && bypass_beat;

  // Send a read hit on a poisoned frame whose map is cached as a plain read
  wire hr_plain = hr_valid && (!hr_poison || pp_hr_cached);
  wire hr_ok = hr_plain && !rcand_hazard[RC_HOST] && (!hr_split || half_room);
  wire bypass_ok = !hr_valid && dir_drd_valid && (!dir_drd_poison || pp_bypass_cached) &&
      !rcand_hazard[RC_BYPASS] && (!bypass_split || half_room);

  // A mapping read with the host-class tag bit serves a host miss: it goes
  // ahead of the other background reads and takes no read-data credit.
  wire map_host_class = bh_valid[MAP_CLIENT] && !bh_write[MAP_CLIENT] &&
      bh_tag_of[MAP_CLIENT][TAG_W-1] && map_id_avail && !rcand_hazard[RC_BG+MAP_CLIENT];
  reg [NUM_BG-1:0] bg_rd_req;
  always @(*) begin
    for (idx = 0; idx < NUM_BG; idx = idx + 1) begin
      bg_rd_req[idx] = bh_valid[idx] && !bh_write[idx] && bg_id_avail &&
          !((idx == MAP_CLIENT) && bh_tag_of[idx][TAG_W-1]) &&
          (!host_rd_waiting || credit_q > {1'b0, bh_len_of[idx]}) &&
          !rcand_hazard[RC_BG+idx];
    end
    if (map_host_class) begin
      bg_rd_req = {{(NUM_BG - 1) {1'b0}}, 1'b1} << MAP_CLIENT;
    end
  end

  wire [BG_ID_W-1:0] rd_bg_id = map_host_class ? map_free_id : bg_free_id;

  // Grant a beat-0 read that has waited its limit, then the poison path, the host queue, the
  // bypass, the other beat-0 reads and the background
  wire ar_open = ar_free && !half_due && !pp_ar_ok;
  wire host_line_ok = hr_ok || bypass_ok;
  wire ar_take_half = ar_free && half_valid && (half_due || (!pp_ar_ok && !host_line_ok));
  assign ar_take_pp = ar_free && !half_due && pp_ar_ok;
  assign ar_take_host = ar_open && hr_ok;
  assign ar_take_bypass = ar_open && bypass_ok;
  assign ar_take_bg = ar_open && !host_line_ok && !half_valid && (|bg_rd_req);
  wire split_host = ar_take_host && hr_split;
  wire split_bypass = ar_take_bypass && bypass_split;

  iol_rr_arb #(
      .N(NUM_BG)
  ) u_rd_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(bg_rd_req),
      .advance(ar_take_bg),
      .grant(bg_rd_grant)
  );

  // Take the granted head's fields and its last line, which was found before the grant
  reg [DRAM_ADDR_W-1:0] bg_rd_addr;
  reg [DLEN_W-1:0] bg_rd_len;
  reg [LINE_W-1:0] bg_rd_last;
  reg [TAG_W-1:0] bg_rd_tag;

  always @(*) begin
    bg_rd_addr = {DRAM_ADDR_W{1'b0}};
    bg_rd_len  = {DLEN_W{1'b0}};
    bg_rd_last = {LINE_W{1'b0}};
    bg_rd_tag  = {TAG_W{1'b0}};
    for (idx = 0; idx < NUM_BG; idx = idx + 1) begin
      if (bg_rd_grant[idx]) begin
        bg_rd_addr = bh_addr_of[idx];
        bg_rd_len  = bh_len_of[idx];
        bg_rd_last = bh_last_of[idx];
        bg_rd_tag  = bh_tag_of[idx];
      end
    end
  end

  // Load the AR register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      ar_id_q <= {DRAM_ID_W{1'b0}};
      ar_addr_q <= {DRAM_ADDR_W{1'b0}};
      ar_len_q <= {DLEN_W{1'b0}};
    end else if (ar_free) begin
      ar_valid_q <= ar_take_pp || ar_take_half || ar_take_host || ar_take_bypass || ar_take_bg;
      if (ar_take_pp) begin
        ar_id_q <= pp_ar_host ? {{(DRAM_ID_W - RTAG_W) {1'b0}}, pp_ar_tag} :
            {{(DRAM_ID_W - BG_ID_W) {1'b0}}, PMAP_ID} | {1'b1, {(DRAM_ID_W - 1) {1'b0}}};
        ar_addr_q <= pp_ar_addr;
        ar_len_q <= pp_ar_len;
      end else if (ar_take_half) begin
        ar_id_q   <= {{(DRAM_ID_W - RTAG_W) {1'b0}}, half_tag};
        ar_addr_q <= {half_line, 6'd0};
        ar_len_q  <= BEAT_LEN;
      end else if (ar_take_host) begin
        ar_id_q   <= {{(DRAM_ID_W - RTAG_W) {1'b0}}, hr_tag};
        ar_addr_q <= {hr_addr[DRAM_ADDR_W-1:6], hr_beat, 5'd0};
        ar_len_q  <= hr_single ? BEAT_LEN : LINE_LEN;
      end else if (ar_take_bypass) begin
        ar_id_q   <= {{(DRAM_ID_W - RTAG_W) {1'b0}}, dir_drd_tag};
        ar_addr_q <= {drd_addr[DRAM_ADDR_W-1:6], bypass_beat, 5'd0};
        ar_len_q  <= bypass_single ? BEAT_LEN : LINE_LEN;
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

  // Queue the beat-0 reads of split lines
  // Host line reads go ahead of them, and the oldest one goes first once it has waited
  // HALF_WAIT_MAX cycles with AR free. A split line is taken only while the queue has room.
  wire half_push = split_host || split_bypass;
  wire [HALF_W-1:0] half_in = split_host ? {hr_tag, hr_addr[DRAM_ADDR_W-1:6]} :
      {dir_drd_tag, drd_addr[DRAM_ADDR_W-1:6]};
  wire half_in_ready;

  iol_fifo #(
      .WIDTH(HALF_W),
      .DEPTH(HALF_DEPTH)
  ) u_half (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(half_push),
      .in_ready(half_in_ready),
      .in_data(half_in),
      .out_valid(half_valid),
      .out_ready(ar_take_half),
      .out_data(half_data),
      .count(half_count)
  );

  assign half_room = half_count < HALF_DEPTH[HALF_COUNT_W-1:0];

  // Age the oldest beat-0 read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_wait_q <= {WAIT_W{1'b0}};
    end else if (!half_valid || ar_take_half) begin
      half_wait_q <= {WAIT_W{1'b0}};
    end else if (ar_free && !half_due) begin
      half_wait_q <= half_wait_q + 1'b1;
    end
  end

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

  // Route read data by ID
  // Each background ID keeps its client as a one-hot mask, empty for the poison map.
  wire r_bg = r_valid && r_id[DRAM_ID_W-1];
  wire [BG_ID_W-1:0] r_bg_id = r_id[BG_ID_W-1:0];

  assign r_host = r_valid && !r_id[DRAM_ID_W-1];
  assign r_pmap = r_bg && (r_bg_id == PMAP_ID);
  assign r_tag = r_id[RTAG_W-1:0];
  assign r_client_tag = bg_tag_q[r_bg_id];
  assign r_to = {NUM_BG{r_bg}} & bg_route_q[r_bg_id];

  // Beat index of the next beat of each host line read, by tag
  // A line read as single beats returns the beat of its next read; a 2-beat read returns beat
  // 0 then beat 1. A read hit's poison map beat comes with the hit's ID ahead of the line and
  // is left out. The index is kept ready in a register for the host, which looks it up by tag.
  reg [HOST_TAGS-1:0] line_single_q;
  reg [HOST_TAGS-1:0] line_beat_q;
  reg [HOST_TAGS-1:0] line_more_q;
  wire r_line = r_host && !pp_r_map;
  wire r_single = line_single_q[r_tag];
  wire r_more = r_single && line_more_q[r_tag];
  assign line_next_beat = line_beat_q;
  assign r_line_end = r_line && r_last && !r_more;
  wire pp_line_open = ar_take_pp && pp_ar_host && !pp_ar_map && !pp_ar_held;
  wire pp_single = pp_ar_len == BEAT_LEN;
  wire pp_split = pp_ar_addr[5] && !hst_rline_one[pp_ar_tag];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_single_q <= {HOST_TAGS{1'b0}};
      line_beat_q   <= {HOST_TAGS{1'b0}};
      line_more_q   <= {HOST_TAGS{1'b0}};
    end else begin
      // Step to the other beat after each beat of a line
      if (r_line) begin
        line_beat_q[r_tag] <= !line_beat_q[r_tag];
      end
      if (r_line && r_more) begin
        line_more_q[r_tag] <= 1'b0;
      end
      if (ar_take_host) begin
        line_single_q[hr_tag] <= hr_single;
        line_beat_q[hr_tag]   <= hr_beat;
        line_more_q[hr_tag]   <= hr_split;
      end
      if (ar_take_bypass) begin
        line_single_q[dir_drd_tag] <= bypass_single;
        line_beat_q[dir_drd_tag]   <= bypass_beat;
        line_more_q[dir_drd_tag]   <= bypass_split;
      end
      if (pp_line_open) begin
        line_single_q[pp_ar_tag] <= pp_single;
        line_beat_q[pp_ar_tag]   <= pp_ar_addr[5];
        line_more_q[pp_ar_tag]   <= pp_single && pp_split;
      end
    end
  end

  // Track reads in flight
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcam_host_valid_q <= {HOST_TAGS{1'b0}};
      rcam_bg_valid_q <= {BG_IDS{1'b0}};
      bg_id_busy_q <= {BG_IDS{1'b0}};
    end else begin
      // A split line stays in flight until its beat-0 read ends
      if (r_line_end) begin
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
      if (ar_take_pp && !pp_ar_map) begin
        rcam_host_valid_q[pp_ar_tag] <= 1'b1;
      end
      if (ar_take_pp && pp_ar_map && !pp_ar_host) begin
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
    if (ar_take_pp && !pp_ar_map) begin
      rcam_host_line_q[pp_ar_tag] <= pp_ar_addr[DRAM_ADDR_W-1:6];
    end
    if (ar_take_pp && pp_ar_map && !pp_ar_host) begin
      rcam_bg_page_q[PMAP_ID] <= pp_ar_addr[DRAM_ADDR_W-1:12];
      rcam_bg_first_q[PMAP_ID] <= pp_ar_addr[11:6];
      rcam_bg_last_q[PMAP_ID] <= pp_ar_addr[11:6];
      rcam_bg_beat_q[PMAP_ID] <= pp_ar_addr[5];
      bg_route_q[PMAP_ID] <= {NUM_BG{1'b0}};
      bg_tag_q[PMAP_ID] <= {TAG_W{1'b0}};
    end
    if (ar_take_bg) begin
      rcam_bg_page_q[rd_bg_id] <= bg_rd_addr[DRAM_ADDR_W-1:12];
      rcam_bg_first_q[rd_bg_id] <= bg_rd_addr[11:6];
      rcam_bg_last_q[rd_bg_id] <= bg_rd_last;
      rcam_bg_beat_q[rd_bg_id] <= bg_rd_addr[5];
      bg_route_q[rd_bg_id] <= bg_rd_grant;
      bg_tag_q[rd_bg_id] <= bg_rd_tag;
    end
  end

  // Error responses, one entry per burst
  // Beats of different IDs interleave, so each ID keeps whether a beat of its burst failed. The
  // entry leaves two cycles after the last beat. The burst's table entry still holds its address
  // then, because a freed background ID is given out again one cycle after the last beat at the
  // earliest and written a cycle later. A map beat's address comes from the poison path by the
  // registered tag.
  reg [HOST_TAGS-1:0] rerr_host_q;
  reg [BG_IDS-1:0] rerr_bg_q;
  reg rerr_end_q;
  reg rerr_end_host_q;
  reg rerr_end_beat_q;
  reg [RTAG_W-1:0] rerr_end_id_q;
  reg rerr_end_map_q;
  wire r_beat_err = r_valid && (r_resp != AXI_OKAY);

  assign rerr_tag = rerr_end_id_q;
  wire r_burst_err = r_beat_err || (r_host ? rerr_host_q[r_tag] : rerr_bg_q[r_bg_id]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rerr_host_q <= {HOST_TAGS{1'b0}};
      rerr_bg_q <= {BG_IDS{1'b0}};
      rerr_end_q <= 1'b0;
      rerr_end_host_q <= 1'b0;
      rerr_end_beat_q <= 1'b0;
      rerr_end_id_q <= {RTAG_W{1'b0}};
      rerr_end_map_q <= 1'b0;
      drm_rd_err_valid <= 1'b0;
      drm_rd_err_info <= {ERR_INFO_W{1'b0}};
    end else begin
      // Gather the beats of each burst
      if (r_host) begin
        rerr_host_q[r_tag] <= r_burst_err && !r_last;
      end
      if (r_bg) begin
        rerr_bg_q[r_bg_id] <= r_burst_err && !r_last;
      end

      // Note the burst that ended with an error
      rerr_end_q <= r_valid && r_last && r_burst_err;
      if (r_valid && r_last) begin
        rerr_end_host_q <= r_line;
        rerr_end_beat_q <= r_single && line_beat_q[r_tag];
        rerr_end_id_q   <= r_tag;
        rerr_end_map_q  <= pp_r_map;
      end

      // Look up its address
      drm_rd_err_valid <= rerr_end_q;
      if (rerr_end_q) begin
        drm_rd_err_info <= rerr_end_map_q ? {pp_err_map_beat, 3'd0} : rerr_end_host_q ?
            {rcam_host_line_q[rerr_end_id_q], rerr_end_beat_q, 3'd0} : {
          rcam_bg_page_q[rerr_end_id_q[BG_ID_W-1:0]],
          rcam_bg_first_q[rerr_end_id_q[BG_ID_W-1:0]],
          rcam_bg_beat_q[rerr_end_id_q[BG_ID_W-1:0]],
          3'd0
        };
      end
    end
  end

  // Room is checked before every push, and host line reads start at a beat boundary
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_rd = &{1'b0, half_in_ready, hr_addr[4:0], drd_addr[4:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
