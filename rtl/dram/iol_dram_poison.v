// DRAM port poison path

module iol_dram_poison (
    clk,
    rst_n,
    reg_base_poison,
    // host queue heads
    hr_valid,
    hr_poison,
    hr_tag,
    hr_addr,
    hr_frame,
    hw_valid,
    hw_poison,
    hw_tag,
    hw_addr,
    hw_frame,
    dir_drd_valid,
    dir_drd_poison,
    dir_drd_tag,
    dir_drd_frame,
    drd_addr,
    hst_rline_beat,
    hst_rline_one,
    cand_valid,
    cand_page,
    pp_cand_hazard,
    pp_take_read,
    pp_take_bypass,
    pp_take_write,
    pp_hr_cached,
    pp_bypass_cached,
    ar_take_host,
    ar_take_bypass,
    // read issue
    pp_ar_req,
    pp_ar_map,
    pp_ar_addr,
    pp_ar_len,
    pp_ar_held,
    pp_ar_host,
    pp_ar_tag,
    ar_take_pp,
    // write issue
    pp_aw_req,
    pp_aw_map,
    pp_addr_q,
    pp_map_addr_q,
    pp_tag_q,
    pp_bits_q,
    pp_err_q,
    sel_pp,
    // read data
    r_host,
    r_pmap,
    r_tag,
    line_next_beat,
    r_line_end,
    r_resp,
    r_data,
    pp_r_map,
    rerr_tag,
    pp_err_map_beat,
    pp_rline_map,
    pp_rline_poison,
    // write data and responses
    pmap_data,
    pmap_strb,
    wr_poison_done,
    wr_poison_err,
    wr_poison_bits,
    b_take,
    b_pp,
    b_source
);

  `include "iol_defs.vh"
  `include "iol_dram_defs.vh"

  localparam BASE_W = DRAM_ADDR_W - 12;
  localparam HOST_TAGS = 1 << RTAG_W;
  localparam SEL_W = FRAME_ID_W + LINE_W;
  localparam [BASE_W-1:0] MAP_PAGES = 1 << (FRAME_ID_W - 8);
  localparam FRAME_BITS = DATA_W / 2;
  localparam CACHE_ENTRIES = 8;
  localparam CACHE_IDX_W = 3;

  // Poison path states
  localparam [2:0] PP_IDLE = 3'd0;
  localparam [2:0] PP_MAP_AR = 3'd1;
  localparam [2:0] PP_MAP_R = 3'd2;
  localparam [2:0] PP_LINE_AR = 3'd3;
  localparam [2:0] PP_LINE_R = 3'd4;
  localparam [2:0] PP_LINE_AW = 3'd5;
  localparam [2:0] PP_LINE_W = 3'd6;
  localparam [2:0] PP_MAP_AW = 3'd7;

  input clk;
  input rst_n;
  input [BASE_W-1:0] reg_base_poison;

  input hr_valid;
  input hr_poison;
  input [RTAG_W-1:0] hr_tag;
  input [DRAM_ADDR_W-1:0] hr_addr;
  input [FRAME_ID_W-1:0] hr_frame;
  input hw_valid;
  input hw_poison;
  input [WTAG_W-1:0] hw_tag;
  input [DRAM_ADDR_W-1:0] hw_addr;
  input [FRAME_ID_W-1:0] hw_frame;
  input dir_drd_valid;
  input dir_drd_poison;
  input [RTAG_W-1:0] dir_drd_tag;
  input [FRAME_ID_W-1:0] dir_drd_frame;
  input [DRAM_ADDR_W-1:0] drd_addr;
  input [(1 << RTAG_W)-1:0] hst_rline_beat;
  input [(1 << RTAG_W)-1:0] hst_rline_one;
  input cand_valid;
  input [BASE_W-1:0] cand_page;
  output pp_cand_hazard;
  output pp_take_read;
  output pp_take_bypass;
  output pp_take_write;
  output pp_hr_cached;
  output pp_bypass_cached;
  input ar_take_host;
  input ar_take_bypass;

  output pp_ar_req;
  output pp_ar_map;
  output [DRAM_ADDR_W-1:0] pp_ar_addr;
  output [DLEN_W-1:0] pp_ar_len;
  output pp_ar_held;
  output pp_ar_host;
  output [RTAG_W-1:0] pp_ar_tag;
  input ar_take_pp;

  output pp_aw_req;
  output pp_aw_map;
  output reg [DRAM_ADDR_W-1:0] pp_addr_q;
  output reg [DRAM_ADDR_W-1:0] pp_map_addr_q;
  output reg [TAG_W-1:0] pp_tag_q;
  output reg [1:0] pp_bits_q;
  output reg pp_err_q;
  input sel_pp;

  input r_host;
  input r_pmap;
  input [RTAG_W-1:0] r_tag;
  input [HOST_TAGS-1:0] line_next_beat;
  input r_line_end;
  input [1:0] r_resp;
  input [DATA_W-1:0] r_data;
  output pp_r_map;
  input [RTAG_W-1:0] rerr_tag;
  output [DRAM_ADDR_W-6:0] pp_err_map_beat;
  output [HOST_TAGS-1:0] pp_rline_map;
  output [HOST_TAGS-1:0] pp_rline_poison;

  output [DATA_W-1:0] pmap_data;
  output [STRB_W-1:0] pmap_strb;
  input wr_poison_done;
  input wr_poison_err;
  input [1:0] wr_poison_bits;
  input b_take;
  input b_pp;
  input [SRC_W-1:0] b_source;

  // Map beat of a frame, two frames to a beat
  function [DRAM_ADDR_W-6:0] map_beat;
    input [BASE_W-1:0] base;
    input [FRAME_ID_W-2:0] frame_pair;
    begin
      map_beat = {base, 7'd0} + {{(DRAM_ADDR_W - FRAME_ID_W - 4) {1'b0}}, frame_pair};
    end
  endfunction

  // Poison path state
  reg [2:0] pp_state_q;
  reg [1:0] pp_pending_q;
  wire pp_idle = (pp_state_q == PP_IDLE) && (pp_pending_q == 2'd0);
  reg pp_prefer_write_q;
  reg pp_write_q;
  reg pp_half_q;
  reg [LINE_W-1:0] pp_line_q;
  reg [DATA_W-1:0] pp_map_q;
  reg pp_split_q;
  reg pp_single_q;
  reg pp_beat_q;
  reg pp_map_write_q;
  wire [7:0] pp_bit_index = {pp_half_q, pp_line_q, 1'b0};

  // Pick a poisoned access, a read from the queue head or straight from the directory
  // A read sends its map read in the cycle it is taken and its line read right after, both with
  // the hit's ID, so the map returns first and the hit meets its latency. Its access ends when
  // the line reads are sent, and the map is matched by tag when it returns. A write needs the map
  // before its data, so its accesses stay in turn, and its map read takes the map's own ID. A read
  // whose frame's map is cached is left to the read issue as a plain read. The read's request
  // fields are chosen before the cache lookup, to keep the lookup off the path through the
  // read hazard check.
  wire read_from_queue = hr_valid && hr_poison;
  wire read_bypass = !hr_valid && dir_drd_valid && dir_drd_poison;
  wire read_cached = read_from_queue ? pp_hr_cached : pp_bypass_cached;
  wire pp_write_want = hw_valid && hw_poison;
  wire pp_read_next = pp_idle && (read_from_queue || read_bypass) &&
      !(pp_prefer_write_q && pp_write_want) && !pp_map_write_q;
  wire pp_read_pick = pp_read_next && !read_cached;
  wire pp_read_take = pp_read_pick && ar_take_pp;
  assign pp_take_read   = pp_read_take && read_from_queue;
  assign pp_take_bypass = pp_read_take && read_bypass;
  assign pp_take_write  = pp_idle && pp_write_want && !pp_read_pick;

  // Fields of the access being taken
  wire [FRAME_ID_W-1:0] pp_read_frame = read_from_queue ? hr_frame : dir_drd_frame;
  wire [FRAME_ID_W-1:0] pp_frame = pp_read_pick ? pp_read_frame : hw_frame;
  wire [RTAG_W-1:0] pp_read_tag = read_from_queue ? hr_tag : dir_drd_tag;
  wire [DRAM_ADDR_W-1:0] pp_read_addr = read_from_queue ? hr_addr : drd_addr;
  wire pp_read_beat = hst_rline_beat[pp_read_tag];
  wire pp_read_single = hst_rline_one[pp_read_tag] || pp_read_beat;
  wire pp_read_split = !hst_rline_one[pp_read_tag] && pp_read_beat;
  wire [DRAM_ADDR_W-1:0] pp_read_map_addr = {
    map_beat(reg_base_poison, pp_read_frame[FRAME_ID_W-1:1]), 5'd0
  };
  wire [DRAM_ADDR_W-1:0] pp_map_addr = {map_beat(reg_base_poison, pp_frame[FRAME_ID_W-1:1]), 5'd0};

  // Raise the requests of the read and write issue
  // The line reads take the shape of the beats the host wants. A line wanted whole from beat 1
  // is read as two single-beat reads, beat 1 right after the map read and beat 0 behind it with
  // the same ID, so that the wanted beat arrives as early as in a plain hit.
  wire pp_line_first = pp_state_q == PP_LINE_AR;
  wire pp_line_second = pp_state_q == PP_LINE_R;
  wire pp_ar_beat = pp_beat_q && pp_line_first;
  wire [DRAM_ADDR_W-1:0] pp_line_addr = {pp_addr_q[DRAM_ADDR_W-1:6], pp_ar_beat, 5'd0};
  assign pp_ar_req = pp_read_pick || (pp_state_q == PP_MAP_AR) || pp_line_first || pp_line_second;
  assign pp_ar_map = pp_read_next || (pp_state_q == PP_MAP_AR);
  assign pp_ar_addr = pp_read_next ? pp_read_map_addr :
      (pp_state_q == PP_MAP_AR) ? pp_map_addr_q : pp_line_addr;
  assign pp_ar_len = (pp_ar_map || pp_single_q || pp_line_second) ? BEAT_LEN : LINE_LEN;
  assign pp_ar_held = pp_line_second;
  assign pp_ar_host = pp_state_q != PP_MAP_AR;
  assign pp_ar_tag = pp_read_next ? pp_read_tag : pp_tag_q[RTAG_W-1:0];
  assign pp_aw_req = (pp_state_q == PP_LINE_AW) || (pp_state_q == PP_MAP_AW);
  assign pp_aw_map = pp_state_q == PP_MAP_AW;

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

  // Read hits waiting for their map beat, by tag, with their frame and line
  // Bursts of one ID return in order, so a tag's first beat back is its map. The map beat's half
  // for the frame is registered with its tag, and the line's bits, the cache fill and the map
  // beat's address in an error entry are taken from there a cycle later. The tag's frame and line
  // cannot change meanwhile, because the tag is still in flight.
  reg [HOST_TAGS-1:0] pp_map_wait_q;
  reg [SEL_W-1:0] pp_map_sel_q[0:HOST_TAGS-1];
  assign pp_r_map = r_host && pp_map_wait_q[r_tag];
  wire [LINE_W:0] r_map_pair = pp_map_sel_q[r_tag][LINE_W:0];
  wire [FRAME_ID_W-2:0] rerr_map_pair = pp_map_sel_q[rerr_tag][SEL_W-1:LINE_W+1];
  assign pp_err_map_beat = map_beat(reg_base_poison, rerr_map_pair);

  reg map_beat_q;
  reg [RTAG_W-1:0] map_tag_q;
  reg [LINE_W-1:0] map_line_q;
  reg [FRAME_BITS-1:0] map_half_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_beat_q <= 1'b0;
    end else begin
      map_beat_q <= pp_r_map;
    end
  end

  always @(posedge clk) begin
    if (pp_r_map) begin
      map_tag_q  <= r_tag;
      map_line_q <= r_map_pair[LINE_W-1:0];
      map_half_q <= r_map_pair[LINE_W] ? r_data[DATA_W-1:FRAME_BITS] : r_data[FRAME_BITS-1:0];
    end
  end

  wire [1:0] map_line_bits = map_half_q[2*map_line_q+:2];

  // Poison map cache
  // Eight frames of 128 bits, tagged by frame index, hold the maps of the last frames whose map
  // beats came back for read hits. Poisoned frames are few, and eight covers the reads that the
  // port keeps outstanding on distinct frames. Every write to the map region empties it, because
  // map writes are rare, and so does a poisoned write taken by this path, whose host response
  // comes before its map write. A map read in flight across either does not fill it.
  reg [CACHE_ENTRIES-1:0] cache_valid_q;
  reg [FRAME_ID_W-1:0] cache_frame_q[0:CACHE_ENTRIES-1];
  reg [FRAME_BITS-1:0] cache_bits_q[0:CACHE_ENTRIES-1];
  reg [CACHE_IDX_W-1:0] cache_victim_q;
  reg [HOST_TAGS-1:0] cache_fill_ok_q;
  reg cache_fill_q;
  wire cache_flush;

  // Look up the queue head and the bypass by frame index
  // The entry being filled this cycle is left out, because its bits are read a cycle later.
  reg [CACHE_ENTRIES-1:0] hr_match;
  reg [CACHE_ENTRIES-1:0] bypass_match;
  reg [CACHE_ENTRIES-1:0] cache_usable;
  integer entry;

  always @(*) begin
    for (entry = 0; entry < CACHE_ENTRIES; entry = entry + 1) begin
      cache_usable[entry] = cache_valid_q[entry] &&
          !(cache_fill_q && (cache_victim_q == entry[CACHE_IDX_W-1:0]));
      hr_match[entry] = cache_usable[entry] && (cache_frame_q[entry] == hr_frame);
      bypass_match[entry] = cache_usable[entry] && (cache_frame_q[entry] == dir_drd_frame);
    end
  end

  assign pp_hr_cached = |hr_match;
  assign pp_bypass_cached = |bypass_match;

  // Note a cached hit taken by the read issue, and select its bits a cycle later
  reg [CACHE_IDX_W-1:0] hr_entry;
  reg [CACHE_IDX_W-1:0] bypass_entry;

  always @(*) begin
    hr_entry = {CACHE_IDX_W{1'b0}};
    bypass_entry = {CACHE_IDX_W{1'b0}};
    for (entry = 0; entry < CACHE_ENTRIES; entry = entry + 1) begin
      if (hr_match[entry]) begin
        hr_entry = entry[CACHE_IDX_W-1:0];
      end
      if (bypass_match[entry]) begin
        bypass_entry = entry[CACHE_IDX_W-1:0];
      end
    end
  end

  reg cache_use_q;
  reg [RTAG_W-1:0] cache_use_tag_q;
  reg [CACHE_IDX_W-1:0] cache_use_entry_q;
  reg [LINE_W-1:0] cache_use_line_q;
  wire cache_take_host = ar_take_host && hr_poison;
  wire cache_take_bypass = ar_take_bypass && dir_drd_poison;
  wire [FRAME_BITS-1:0] cache_use_bits = cache_bits_q[cache_use_entry_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cache_use_q <= 1'b0;
    end else begin
      cache_use_q <= cache_take_host || cache_take_bypass;
    end
  end

  always @(posedge clk) begin
    if (cache_take_host) begin
      cache_use_tag_q   <= hr_tag;
      cache_use_entry_q <= hr_entry;
      cache_use_line_q  <= hr_addr[11:6];
    end else if (cache_take_bypass) begin
      cache_use_tag_q   <= dir_drd_tag;
      cache_use_entry_q <= bypass_entry;
      cache_use_line_q  <= drd_addr[11:6];
    end
  end

  // Fill from a read hit's map beat, a cycle after it arrives
  wire cache_fill = pp_r_map && cache_fill_ok_q[r_tag] && (r_resp == AXI_OKAY) && !cache_flush;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cache_fill_q <= 1'b0;
      cache_fill_ok_q <= {HOST_TAGS{1'b0}};
    end else begin
      cache_fill_q <= cache_fill;
      if (pp_read_take) begin
        cache_fill_ok_q[pp_read_tag] <= 1'b1;
      end
      if (cache_flush) begin
        cache_fill_ok_q <= {HOST_TAGS{1'b0}};
      end
    end
  end

  wire [FRAME_ID_W-1:0] cache_fill_frame = pp_map_sel_q[map_tag_q][SEL_W-1:LINE_W];

  // Write the victim entry and drop any older entry of the same frame
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cache_valid_q  <= {CACHE_ENTRIES{1'b0}};
      cache_victim_q <= {CACHE_IDX_W{1'b0}};
    end else if (cache_flush) begin
      cache_valid_q <= {CACHE_ENTRIES{1'b0}};
    end else if (cache_fill_q) begin
      for (entry = 0; entry < CACHE_ENTRIES; entry = entry + 1) begin
        if (cache_victim_q == entry[CACHE_IDX_W-1:0]) begin
          cache_valid_q[entry] <= 1'b1;
        end else if (cache_frame_q[entry] == cache_fill_frame) begin
          cache_valid_q[entry] <= 1'b0;
        end
      end
      cache_victim_q <= cache_victim_q + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (cache_fill_q) begin
      cache_frame_q[cache_victim_q] <= cache_fill_frame;
      cache_bits_q[cache_victim_q]  <= map_half_q;
    end
  end

  // Poison bits of the host lines in flight, by tag, from the map beat or the cache to the
  // line's last read
  reg [2*HOST_TAGS-1:0] pp_line_bits_q;

  // Poison of each tag's next line beat, for the host to look up by tag
  // The bits of a map beat that came in the last cycle are not in the table yet.
  reg [HOST_TAGS-1:0] next_poison;
  reg [1:0] next_bits;
  integer tag;

  always @(*) begin
    for (tag = 0; tag < HOST_TAGS; tag = tag + 1) begin
      next_bits = (map_beat_q && (map_tag_q == tag[RTAG_W-1:0])) ? map_line_bits :
          pp_line_bits_q[2*tag+:2];
      next_poison[tag] = line_next_beat[tag] ? next_bits[1] : next_bits[0];
    end
  end

  assign pp_rline_map = pp_map_wait_q;
  assign pp_rline_poison = next_poison;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pp_map_wait_q  <= {HOST_TAGS{1'b0}};
      pp_line_bits_q <= {(2 * HOST_TAGS) {1'b0}};
    end else begin
      if (pp_r_map) begin
        pp_map_wait_q[r_tag] <= 1'b0;
      end
      if (map_beat_q) begin
        pp_line_bits_q[2*map_tag_q+:2] <= map_line_bits;
      end
      if (r_line_end) begin
        pp_line_bits_q[2*r_tag+:2] <= 2'b00;
      end
      if (cache_use_q) begin
        pp_line_bits_q[2*cache_use_tag_q+:2] <= cache_use_bits[2*cache_use_line_q+:2];
      end
      if (pp_read_take) begin
        pp_map_wait_q[pp_read_tag] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (pp_read_take) begin
      pp_map_sel_q[pp_read_tag] <= {pp_frame, pp_read_addr[11:6]};
    end
  end

  // Hold writes to the poison map while read hits wait for map beats
  // The map reads of read hits are not in the port's table of reads in flight, so a write to
  // any part of the map waits for all of them. New read hits wait in turn while such a write
  // is the candidate, so that it cannot starve.
  wire [BASE_W-1:0] cand_map_page = cand_page - reg_base_poison;
  wire cand_in_map = cand_map_page < MAP_PAGES;
  assign pp_cand_hazard = (|pp_map_wait_q) && cand_in_map;
  assign cache_flush = (cand_valid && cand_in_map) || pp_take_write;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pp_map_write_q <= 1'b0;
    end else begin
      pp_map_write_q <= cand_valid && cand_in_map;
    end
  end

  // One poisoned host access at a time
  wire pp_b_line = b_take && b_pp && (b_source == SRC_HOST);
  wire pp_b_map = b_take && (b_source == SRC_PMAP);

  assign pmap_data = pp_map_q;
  assign pmap_strb = pp_half_q ? {{(STRB_W / 2) {1'b1}}, {(STRB_W / 2) {1'b0}}} :
      {{(STRB_W / 2) {1'b0}}, {(STRB_W / 2) {1'b1}}};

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
      pp_split_q <= 1'b0;
      pp_single_q <= 1'b0;
      pp_beat_q <= 1'b0;
    end else begin
      // Alternate reads and writes so that neither starves
      if (pp_read_take || pp_take_write) begin
        pp_prefer_write_q <= pp_read_take;
      end
      pp_pending_q <= pp_pending_q + ((sel_pp) ? 2'd1 : 2'd0) -
          ((pp_b_line || pp_b_map) ? 2'd1 : 2'd0);

      // Take a write's poison bits from its map beat
      if (r_pmap) begin
        pp_bits_q <= pp_map_pair[{pp_half_q, pp_line_q}];
      end

      case (pp_state_q)
        PP_IDLE: begin
          if (pp_read_take || pp_take_write) begin
            pp_state_q <= pp_read_take ? PP_LINE_AR : PP_MAP_AR;
            pp_write_q <= pp_take_write;
            pp_tag_q <= pp_read_take ? {{(TAG_W - RTAG_W) {1'b0}}, pp_read_tag} :
                {{(TAG_W - WTAG_W) {1'b0}}, hw_tag};
            pp_addr_q <= pp_read_take ? pp_read_addr : hw_addr;
            pp_map_addr_q <= pp_map_addr;
            pp_half_q <= pp_frame[0];
            pp_line_q <= pp_read_take ? pp_read_addr[11:6] : hw_addr[11:6];
            pp_err_q <= 1'b0;
            pp_split_q <= pp_read_take && pp_read_split;
            pp_single_q <= pp_read_take && pp_read_single;
            pp_beat_q <= pp_read_take && pp_read_beat;
          end
        end
        PP_MAP_AR: begin
          if (ar_take_pp) begin
            pp_state_q <= PP_MAP_R;
          end
        end
        PP_MAP_R: begin
          if (r_pmap) begin
            pp_state_q <= PP_LINE_AW;
          end
        end
        PP_LINE_AR: begin
          if (ar_take_pp) begin
            pp_state_q <= pp_split_q ? PP_LINE_R : PP_IDLE;
          end
        end
        PP_LINE_R: begin
          if (ar_take_pp) begin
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
    if (r_pmap && pp_write_q) begin
      pp_map_q <= r_data;
    end else if (pp_state_q == PP_LINE_W && wr_poison_done) begin
      pp_map_q <= (pp_map_q & ~pp_new_mask) | pp_new_bits;
    end
  end

endmodule
