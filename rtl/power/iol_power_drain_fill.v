// Drain frame buffer fill

module iol_power_drain_fill (
    clk,
    rst_n,
    reg_base_cache,
    reg_base_poison,
    sweep_done,
    stream_starved,
    // picked frames
    pick_valid,
    pick_pop,
    pick_lfn,
    pick_way,
    pick_dmask,
    pick_poison,
    // frames whose reads are issued
    frame_end,
    frame_id,
    clean_room,
    // DRAM reads
    dmq_valid,
    dmq_ready,
    dmq_addr,
    dmq_len,
    dmq_tag,
    dmr_valid,
    dmr_data,
    dmr_last,
    dmr_tag,
    // frame buffer RAM writes
    ram_wr_en,
    ram_wr_addr,
    ram_wr_data,
    // buffer hand-over
    fill_idle,
    filling_any,
    complete_any,
    complete_buf,
    crc_done,
    crc_buf,
    crc_hdr_index,
    crc_packed,
    crc_lfn,
    crc_lmask,
    crc_poison,
    crc_count,
    crc_headers,
    gen_release,
    gen_buf,
    gen_hdr_index,
    gen_packed,
    gen_lfn,
    gen_lmask,
    gen_poison,
    gen_count,
    gen_headers
);

  parameter NUM_SETS = 2048;

  `include "iol_defs.vh"
  `include "iol_nand.vh"
  `include "iol_functions.vh"

  localparam BASE_W = DRAM_ADDR_W - 12;
  localparam SET_IDX_W = $clog2(NUM_SETS);
  localparam CACHE_IDX_W = SET_IDX_W + WAY_W;

  // Frame buffers and packing
  localparam NUM_BUFS = 6;
  localparam BUF_W = 3;
  localparam BEAT_IDX_W = 7;
  localparam RAM_ADDR_W = BUF_W + BEAT_IDX_W;
  localparam PACK_LINES = 56;
  localparam WHOLE_MIN = 56;
  localparam POS_W = 6;
  localparam HDR_W = 35;
  localparam HDR_BIT_W = $clog2(NUM_BUFS * PACK_LINES * HDR_W);
  localparam RUN_MAX = 8;

  // Read slots
  localparam NUM_RSLOTS = 32;
  localparam RSLOT_W = 5;

  // Buffer states
  localparam BST_W = 3;
  localparam [BST_W-1:0] BST_FREE = 3'd0;
  localparam [BST_W-1:0] BST_FILL = 3'd1;
  localparam [BST_W-1:0] BST_CLOSED = 3'd2;
  localparam [BST_W-1:0] BST_CRC = 3'd3;
  localparam [BST_W-1:0] BST_READY = 3'd4;

  // Emitter states
  localparam EST_W = 2;
  localparam [EST_W-1:0] EST_IDLE = 2'd0;
  localparam [EST_W-1:0] EST_POISON_REQ = 2'd1;
  localparam [EST_W-1:0] EST_POISON_WAIT = 2'd2;
  localparam [EST_W-1:0] EST_LINES = 2'd3;

  input clk;
  input rst_n;
  input [BASE_W-1:0] reg_base_cache;
  input [BASE_W-1:0] reg_base_poison;
  input sweep_done;
  input stream_starved;

  input pick_valid;
  output pick_pop;
  input [LFN_W-1:0] pick_lfn;
  input [WAY_W-1:0] pick_way;
  input [LINE_MASK_W-1:0] pick_dmask;
  input pick_poison;

  output frame_end;
  output [CACHE_IDX_W-1:0] frame_id;
  input clean_room;

  output dmq_valid;
  input dmq_ready;
  output [DRAM_ADDR_W-1:0] dmq_addr;
  output [DLEN_W-1:0] dmq_len;
  output [TAG_W-1:0] dmq_tag;
  input dmr_valid;
  input [DATA_W-1:0] dmr_data;
  input dmr_last;
  input [TAG_W-1:0] dmr_tag;

  output ram_wr_en;
  output [RAM_ADDR_W-1:0] ram_wr_addr;
  output [DATA_W-1:0] ram_wr_data;

  output fill_idle;
  output filling_any;
  output complete_any;
  output [BUF_W-1:0] complete_buf;
  input crc_done;
  input [BUF_W-1:0] crc_buf;
  input [3:0] crc_hdr_index;
  output crc_packed;
  output [LFN_W-1:0] crc_lfn;
  output [LINE_MASK_W-1:0] crc_lmask;
  output [POISON_W-1:0] crc_poison;
  output [POS_W-1:0] crc_count;
  output [4*HDR_W-1:0] crc_headers;
  input gen_release;
  input [BUF_W-1:0] gen_buf;
  input [3:0] gen_hdr_index;
  output gen_packed;
  output [LFN_W-1:0] gen_lfn;
  output [LINE_MASK_W-1:0] gen_lmask;
  output [POISON_W-1:0] gen_poison;
  output [POS_W-1:0] gen_count;
  output [4*HDR_W-1:0] gen_headers;

  integer i;
  integer b;

  // Find the lowest set bit of a line mask
  function [LINE_W-1:0] lowest_line;
    input [LINE_MASK_W-1:0] mask;
    integer k;
    begin
      lowest_line = {LINE_W{1'b0}};
      for (k = LINE_MASK_W - 1; k >= 0; k = k - 1) begin
        if (mask[k]) begin
          lowest_line = k[LINE_W-1:0];
        end
      end
    end
  endfunction

  // Count the lines of a mask
  function [LINE_W:0] line_count;
    input [LINE_MASK_W-1:0] mask;
    integer k;
    begin
      line_count = {(LINE_W + 1) {1'b0}};
      for (k = 0; k < LINE_MASK_W; k = k + 1) begin
        line_count = line_count + {{LINE_W{1'b0}}, mask[k]};
      end
    end
  endfunction

  // Read the four headers of one header beat
  function [4*HDR_W-1:0] headers_of;
    input [NUM_BUFS*PACK_LINES*HDR_W-1:0] table_bits;
    input [BUF_W-1:0] buffer;
    input [3:0] index;
    integer k;
    reg [6:0] pos;
    reg [HDR_BIT_W-1:0] entry;
    begin
      headers_of = {4 * HDR_W{1'b0}};
      for (k = 0; k < 4; k = k + 1) begin
        pos   = {1'b0, index, 2'b00} + k[6:0];
        entry = buffer * PACK_LINES[HDR_BIT_W-1:0] + {{(HDR_BIT_W - 7) {1'b0}}, pos};
        if (pos < PACK_LINES[6:0]) begin
          headers_of[HDR_W*k+:HDR_W] = table_bits[entry*HDR_W[HDR_BIT_W-1:0]+:HDR_W];
        end
      end
    end
  endfunction

  // Buffer bookkeeping

  reg [BST_W-1:0] buf_state_q[0:NUM_BUFS-1];
  reg buf_packed_q[0:NUM_BUFS-1];
  reg [LFN_W-1:0] buf_lfn_q[0:NUM_BUFS-1];
  reg [LINE_MASK_W-1:0] buf_lmask_q[0:NUM_BUFS-1];
  reg [POISON_W-1:0] buf_poison_q[0:NUM_BUFS-1];
  reg [POS_W-1:0] buf_count_q[0:NUM_BUFS-1];
  reg [RSLOT_W:0] buf_pending_q[0:NUM_BUFS-1];
  reg [HDR_W-1:0] hdr_q[0:NUM_BUFS*PACK_LINES-1];
  reg [NUM_BUFS*PACK_LINES*HDR_W-1:0] hdr_flat;
  always @(*) begin
    for (i = 0; i < NUM_BUFS * PACK_LINES; i = i + 1) begin
      hdr_flat[i*HDR_W+:HDR_W] = hdr_q[i];
    end
  end

  // Find a free buffer
  reg free_any;
  reg [BUF_W-1:0] free_buf;
  always @(*) begin
    free_any = 1'b0;
    free_buf = {BUF_W{1'b0}};
    for (b = NUM_BUFS - 1; b >= 0; b = b - 1) begin
      if (buf_state_q[b] == BST_FREE) begin
        free_any = 1'b1;
        free_buf = b[BUF_W-1:0];
      end
    end
  end

  // Find a closed buffer whose reads are all back
  reg complete_any;
  reg [BUF_W-1:0] complete_buf;
  always @(*) begin
    complete_any = 1'b0;
    complete_buf = {BUF_W{1'b0}};
    for (b = NUM_BUFS - 1; b >= 0; b = b - 1) begin
      if ((buf_state_q[b] == BST_CLOSED) && (buf_pending_q[b] == {(RSLOT_W + 1) {1'b0}})) begin
        complete_any = 1'b1;
        complete_buf = b[BUF_W-1:0];
      end
    end
  end

  // Count buffers still on their way to the send queue
  reg filling_any;
  always @(*) begin
    filling_any = 1'b0;
    for (b = 0; b < NUM_BUFS; b = b + 1) begin
      if ((buf_state_q[b] == BST_CLOSED) || (buf_state_q[b] == BST_CRC)) begin
        filling_any = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read slots

  reg slot_busy_q[0:NUM_RSLOTS-1];
  reg slot_poison_q[0:NUM_RSLOTS-1];
  reg [BUF_W-1:0] slot_buf_q[0:NUM_RSLOTS-1];
  reg [BEAT_IDX_W-1:0] slot_beat_q[0:NUM_RSLOTS-1];

  reg slot_free_any;
  reg [RSLOT_W-1:0] slot_free;
  reg req_hold_q;
  reg [RSLOT_W-1:0] req_hold_slot_q;
  wire [RSLOT_W-1:0] req_slot;
  always @(*) begin
    slot_free_any = 1'b0;
    slot_free = {RSLOT_W{1'b0}};
    for (i = NUM_RSLOTS - 1; i >= 0; i = i - 1) begin
      if (!slot_busy_q[i]) begin
        slot_free_any = 1'b1;
        slot_free = i[RSLOT_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Emit line reads

  reg [EST_W-1:0] est_q;
  reg [LFN_W-1:0] cur_lfn_q;
  reg [WAY_W-1:0] cur_way_q;
  reg [LINE_MASK_W-1:0] cur_mask_q;
  reg cur_whole_q;
  reg [BUF_W-1:0] cur_buf_q;
  reg [POISON_W-1:0] frame_poison_q;
  reg pack_open_q;
  reg [BUF_W-1:0] pack_buf_q;
  wire force_close;

  wire [SET_IDX_W-1:0] cur_set = cur_lfn_q[SET_IDX_W-1:0];
  wire [CACHE_IDX_W-1:0] cur_frame = {cur_set, cur_way_q};
  wire [DRAM_ADDR_W-1:0] cur_frame_addr = {reg_base_cache, 12'd0} +
      {{(DRAM_ADDR_W - CACHE_IDX_W - 12) {1'b0}}, cur_frame, 12'd0};
  wire [DRAM_ADDR_W-1:0] cur_poison_addr = {reg_base_poison, 12'd0} +
      {{(DRAM_ADDR_W - CACHE_IDX_W - 4) {1'b0}}, cur_frame[CACHE_IDX_W-1:1], 5'd0};

  // Pick the next run of dirty lines
  wire [LINE_W-1:0] run_line = lowest_line(cur_mask_q);
  wire [LINE_MASK_W-1:0] run_shifted = cur_mask_q >> run_line;
  reg [3:0] run_len;
  always @(*) begin
    run_len = 4'd1;
    if (cur_whole_q) begin
      for (i = 1; i < RUN_MAX; i = i + 1) begin
        if ((run_shifted & ((64'd1 << (i + 1)) - 64'd1)) == ((64'd1 << (i + 1)) - 64'd1)) begin
          run_len = i[3:0] + 4'd1;
        end
      end
    end
  end
  wire [LINE_MASK_W-1:0] run_mask = ((64'd1 << run_len) - 64'd1) << run_line;
  wire [LINE_MASK_W-1:0] mask_after = cur_mask_q & ~run_mask;
  wire last_run = (mask_after == {LINE_MASK_W{1'b0}});

  // Take a pick once the buffer it needs is there
  wire pick_whole = (line_count(pick_dmask) >= WHOLE_MIN[LINE_W:0]);
  wire start_frame = (est_q == EST_IDLE) && pick_valid && (!pick_whole || free_any) && !force_close;
  assign pick_pop = start_frame;

  // Open a packed buffer when a packed line needs one
  wire no_lines = (cur_mask_q == {LINE_MASK_W{1'b0}});
  wire need_pack = (est_q == EST_LINES) && !cur_whole_q && !pack_open_q && !no_lines;
  wire open_pack = need_pack && free_any;

  wire [BUF_W-1:0] line_buf = cur_whole_q ? cur_buf_q : pack_buf_q;
  wire line_ready = (est_q == EST_LINES) && (cur_whole_q || pack_open_q) && !no_lines;
  wire skip_frame = (est_q == EST_LINES) && no_lines && clean_room;
  wire issue_lines = line_ready && slot_free_any && (!last_run || clean_room);
  wire issue_poison = (est_q == EST_POISON_REQ) && slot_free_any;
  wire req_valid = issue_lines || issue_poison;
  wire req_ready;
  wire [DRAM_ADDR_W-1:0] req_addr = issue_poison ? cur_poison_addr :
      cur_frame_addr + {{(DRAM_ADDR_W - LINE_W - 6) {1'b0}}, run_line, 6'd0};
  wire [DLEN_W-1:0] req_len = issue_poison ? {DLEN_W{1'b0}} : {run_len[2:0] - 3'd1, 1'b1};
  wire [TAG_W-1:0] req_tag = {1'b1, {(TAG_W - 1 - RSLOT_W) {1'b0}}, req_slot};
  wire req_fire = req_valid && req_ready;
  wire lines_fire = req_fire && issue_lines;

  // Register the request, because the mask search and the address adder
  // leave too little of the cycle for the DRAM port's queue
  iol_skid #(
      .WIDTH(DRAM_ADDR_W + DLEN_W + TAG_W)
  ) u_dmq_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(req_valid),
      .in_ready(req_ready),
      .in_data({req_addr, req_len, req_tag}),
      .out_valid(dmq_valid),
      .out_ready(dmq_ready),
      .out_data({dmq_addr, dmq_len, dmq_tag})
  );

  wire [POS_W-1:0] pack_pos = buf_count_q[pack_buf_q];
  wire [BEAT_IDX_W-1:0] line_dest = cur_whole_q ? {run_line, 1'b0} : {pack_pos, 1'b0};
  wire pack_full = !cur_whole_q && (pack_pos == PACK_LINES[POS_W-1:0] - 1'b1);
  wire frame_end = (lines_fire && last_run) || skip_frame;

  // Close the packed buffer when the stream would otherwise wait for it
  assign force_close = pack_open_q && (est_q == EST_IDLE) &&
      (stream_starved || (sweep_done && !pick_valid));

  // Poison entry of the frame being emitted
  wire poison_back = dmr_valid && slot_poison_q[dmr_tag[RSLOT_W-1:0]];
  wire [POISON_W-1:0] poison_half = cur_frame[0] ? dmr_data[POISON_W+:POISON_W] :
      dmr_data[0+:POISON_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_q <= EST_IDLE;
      cur_lfn_q <= {LFN_W{1'b0}};
      cur_way_q <= {WAY_W{1'b0}};
      cur_mask_q <= {LINE_MASK_W{1'b0}};
      cur_whole_q <= 1'b0;
      cur_buf_q <= {BUF_W{1'b0}};
      frame_poison_q <= {POISON_W{1'b0}};
      pack_open_q <= 1'b0;
      pack_buf_q <= {BUF_W{1'b0}};
    end else begin
      case (est_q)
        EST_IDLE: begin
          if (start_frame) begin
            cur_lfn_q <= pick_lfn;
            cur_way_q <= pick_way;
            cur_mask_q <= pick_dmask;
            cur_whole_q <= pick_whole;
            cur_buf_q <= free_buf;
            frame_poison_q <= {POISON_W{1'b0}};
            est_q <= pick_poison ? EST_POISON_REQ : EST_LINES;
          end
        end
        EST_POISON_REQ: begin
          if (req_fire) begin
            est_q <= EST_POISON_WAIT;
          end
        end
        EST_POISON_WAIT: begin
          if (poison_back) begin
            frame_poison_q <= poison_half;
            est_q <= EST_LINES;
          end
        end
        default: begin
          if (lines_fire) begin
            cur_mask_q <= mask_after;
          end
          if (frame_end) begin
            est_q <= EST_IDLE;
          end
        end
      endcase
      if (open_pack) begin
        pack_open_q <= 1'b1;
        pack_buf_q  <= free_buf;
      end else if ((lines_fire && pack_full) || force_close) begin
        pack_open_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Frame buffer RAMs: one copy for the CRC pass, one for the stream

  wire slot_data_back = dmr_valid && !slot_poison_q[dmr_tag[RSLOT_W-1:0]];
  wire [RSLOT_W-1:0] back_slot = dmr_tag[RSLOT_W-1:0];
  wire [RAM_ADDR_W-1:0] ram_wr_addr_c = {slot_buf_q[back_slot], slot_beat_q[back_slot]};

  assign ram_wr_en = slot_data_back;
  assign ram_wr_addr = ram_wr_addr_c;
  assign ram_wr_data = dmr_data;

  // Keep the slot of a request that waits for ready
  assign req_slot = req_hold_q ? req_hold_slot_q : slot_free;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_hold_q <= 1'b0;
      req_hold_slot_q <= {RSLOT_W{1'b0}};
    end else begin
      req_hold_q <= req_valid && !req_ready;
      req_hold_slot_q <= req_slot;
    end
  end

  // Track read slots
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_RSLOTS; i = i + 1) begin
        slot_busy_q[i] <= 1'b0;
        slot_poison_q[i] <= 1'b0;
        slot_buf_q[i] <= {BUF_W{1'b0}};
        slot_beat_q[i] <= {BEAT_IDX_W{1'b0}};
      end
    end else begin
      if (dmr_valid) begin
        slot_beat_q[back_slot] <= slot_beat_q[back_slot] + 1'b1;
        if (dmr_last) begin
          slot_busy_q[back_slot] <= 1'b0;
        end
      end
      if (req_fire) begin
        slot_busy_q[req_slot] <= 1'b1;
        slot_poison_q[req_slot] <= issue_poison;
        slot_buf_q[req_slot] <= line_buf;
        slot_beat_q[req_slot] <= line_dest;
      end
    end
  end


  // Buffer state updates
  wire [BUF_W-1:0] back_buf = slot_buf_q[back_slot];
  wire back_data_last = slot_data_back && dmr_last;
  wire [POISON_W-1:0] line_poison = {{(POISON_W - 2) {1'b0}}, frame_poison_q[{run_line, 1'b0}+:2]} <<
      {pack_pos, 1'b0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (b = 0; b < NUM_BUFS; b = b + 1) begin
        buf_state_q[b] <= BST_FREE;
        buf_packed_q[b] <= 1'b0;
        buf_lfn_q[b] <= {LFN_W{1'b0}};
        buf_lmask_q[b] <= {LINE_MASK_W{1'b0}};
        buf_poison_q[b] <= {POISON_W{1'b0}};
        buf_count_q[b] <= {POS_W{1'b0}};
        buf_pending_q[b] <= {(RSLOT_W + 1) {1'b0}};
      end
      for (i = 0; i < NUM_BUFS * PACK_LINES; i = i + 1) begin
        hdr_q[i] <= {HDR_W{1'b0}};
      end
    end else begin
      // Open a whole buffer
      if (start_frame && pick_whole) begin
        buf_state_q[free_buf] <= BST_FILL;
        buf_packed_q[free_buf] <= 1'b0;
        buf_lfn_q[free_buf] <= pick_lfn;
        buf_lmask_q[free_buf] <= pick_dmask;
        buf_poison_q[free_buf] <= {POISON_W{1'b0}};
        buf_count_q[free_buf] <= {POS_W{1'b0}};
      end

      // Open a packed buffer
      if (open_pack) begin
        buf_state_q[free_buf]  <= BST_FILL;
        buf_packed_q[free_buf] <= 1'b1;
        buf_lmask_q[free_buf]  <= {LINE_MASK_W{1'b0}};
        buf_poison_q[free_buf] <= {POISON_W{1'b0}};
        buf_count_q[free_buf]  <= {POS_W{1'b0}};
      end

      // Copy the poison of a whole frame
      if ((est_q == EST_POISON_WAIT) && poison_back && cur_whole_q) begin
        buf_poison_q[cur_buf_q] <= poison_half & beat_mask(buf_lmask_q[cur_buf_q]);
      end

      // Issue a run
      if (lines_fire && !cur_whole_q) begin
        buf_count_q[pack_buf_q] <= pack_pos + 1'b1;
        buf_poison_q[pack_buf_q] <= buf_poison_q[pack_buf_q] | line_poison;
        hdr_q[pack_buf_q*PACK_LINES+pack_pos] <= {run_line, cur_lfn_q};
        if (pack_full) begin
          buf_state_q[pack_buf_q] <= BST_CLOSED;
        end
      end
      if (lines_fire && cur_whole_q && last_run) begin
        buf_state_q[cur_buf_q] <= BST_CLOSED;
      end
      if (force_close) begin
        buf_state_q[pack_buf_q] <= BST_CLOSED;
      end

      // Count reads in flight per buffer
      for (b = 0; b < NUM_BUFS; b = b + 1) begin
        buf_pending_q[b] <= buf_pending_q[b] +
            {{RSLOT_W{1'b0}}, lines_fire && (line_buf == b[BUF_W-1:0])} -
            {{RSLOT_W{1'b0}}, back_data_last && (back_buf == b[BUF_W-1:0])};
      end

      // Move through the CRC pass and the stream
      if (complete_any) begin
        buf_state_q[complete_buf] <= BST_CRC;
      end
      if (crc_done) begin
        buf_state_q[crc_buf] <= BST_READY;
      end
      if (gen_release) begin
        buf_state_q[gen_buf] <= BST_FREE;
      end
    end
  end

  // Fields of the buffers in the CRC pass and the stream
  assign crc_packed = buf_packed_q[crc_buf];
  assign crc_lfn = buf_lfn_q[crc_buf];
  assign crc_lmask = buf_lmask_q[crc_buf];
  assign crc_poison = buf_poison_q[crc_buf];
  assign crc_count = buf_count_q[crc_buf];
  assign crc_headers = headers_of(hdr_flat, crc_buf, crc_hdr_index);
  assign gen_packed = buf_packed_q[gen_buf];
  assign gen_lfn = buf_lfn_q[gen_buf];
  assign gen_lmask = buf_lmask_q[gen_buf];
  assign gen_poison = buf_poison_q[gen_buf];
  assign gen_count = buf_count_q[gen_buf];
  assign gen_headers = headers_of(hdr_flat, gen_buf, gen_hdr_index);

  assign fill_idle = !pick_valid && (est_q == EST_IDLE) && !pack_open_q;
  assign frame_id = cur_frame;

  wire unused_fill = &{1'b0, dmr_tag[TAG_W-1:RSLOT_W]};

endmodule
