// Drain image writer

module iol_power_image_drain (
    clk,
    rst_n,
    drain_start,
    reg_base_cache,
    reg_base_poison,
    seq_base,
    tail_req,
    tail_done,
    drain_done,
    // frame buffer RAMs
    ram_wr_en,
    ram_wr_addr,
    ram_wr_data,
    crc_rd_en,
    crc_rd_addr,
    crc_rd_data,
    send_rd_en,
    send_rd_addr,
    send_rd_data,
    // directory
    dop_valid,
    dop_ready,
    dop_code,
    dop_lfn,
    dop_way,
    rsp_valid,
    rsp_code,
    rsp_way,
    rsp_lfn,
    rsp_dmask,
    rsp_flags,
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
    // pages
    alloc_valid,
    alloc_ready,
    alloc_die,
    alloc_rsp_valid,
    alloc_rsp_ok,
    alloc_rsp_pfa,
    pres_valid,
    pres_pfa,
    pres_pass,
    // program
    prg_valid,
    prg_ready,
    prg_pfa,
    prg_tag,
    pull_valid,
    pull_tag,
    pull_ready,
    wd_valid,
    wd_ready,
    wd_data,
    wd_last,
    cpl_valid,
    cpl_tag,
    cpl_pass
);

  parameter NUM_DIES = 16;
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
  localparam HDR_FIRST_BEAT = 112;
  localparam HDR_BEATS = 14;
  localparam HDR_W = 35;
  localparam HDR_BIT_W = $clog2(NUM_BUFS * PACK_LINES * HDR_W);
  localparam RUN_MAX = 8;
  localparam [SP0_LFN_W-1:0] PACKED_LFN = 32'h8000_0000;

  // Read slots and directory credits
  localparam NUM_RSLOTS = 32;
  localparam RSLOT_W = 5;
  localparam PICK_DEPTH = 8;
  localparam PICK_CNT_W = 4;
  localparam SCAN_MAX = 4;
  localparam INFLIGHT_DEPTH = 8;

  // Program tags
  localparam NUM_PTAGS = 16;
  localparam PTAG_W = 4;

  // Buffer states
  localparam BST_W = 3;
  localparam [BST_W-1:0] BST_FREE = 3'd0;
  localparam [BST_W-1:0] BST_FILL = 3'd1;
  localparam [BST_W-1:0] BST_CLOSED = 3'd2;
  localparam [BST_W-1:0] BST_CRC = 3'd3;
  localparam [BST_W-1:0] BST_READY = 3'd4;

  // CRC jobs
  localparam JOB_W = 2;
  localparam [JOB_W-1:0] JOB_BUF = 2'd0;
  localparam [JOB_W-1:0] JOB_EMPTY = 2'd1;
  localparam [JOB_W-1:0] JOB_COMMIT = 2'd2;

  // Emitter states
  localparam EST_W = 2;
  localparam [EST_W-1:0] EST_IDLE = 2'd0;
  localparam [EST_W-1:0] EST_POISON_REQ = 2'd1;
  localparam [EST_W-1:0] EST_POISON_WAIT = 2'd2;
  localparam [EST_W-1:0] EST_LINES = 2'd3;

  // Program engine states
  localparam IST_W = 3;
  localparam [IST_W-1:0] IST_IDLE = 3'd0;
  localparam [IST_W-1:0] IST_ALLOC = 3'd1;
  localparam [IST_W-1:0] IST_ALLOC_WAIT = 3'd2;
  localparam [IST_W-1:0] IST_CMD = 3'd3;
  localparam [IST_W-1:0] IST_ISSUED = 3'd4;

  // Stream engine states
  localparam SST_W = 2;
  localparam [SST_W-1:0] SST_IDLE = 2'd0;
  localparam [SST_W-1:0] SST_PULL = 2'd1;
  localparam [SST_W-1:0] SST_STREAM = 2'd2;

  input clk;
  input rst_n;
  input drain_start;
  input [BASE_W-1:0] reg_base_cache;
  input [BASE_W-1:0] reg_base_poison;
  input [SEQ_W-1:0] seq_base;
  output tail_req;
  input tail_done;
  output drain_done;

  output ram_wr_en;
  output [RAM_ADDR_W-1:0] ram_wr_addr;
  output [DATA_W-1:0] ram_wr_data;
  output crc_rd_en;
  output [RAM_ADDR_W-1:0] crc_rd_addr;
  input [DATA_W-1:0] crc_rd_data;
  output send_rd_en;
  output [RAM_ADDR_W-1:0] send_rd_addr;
  input [DATA_W-1:0] send_rd_data;

  output dop_valid;
  input dop_ready;
  output [DOP_W-1:0] dop_code;
  output [LFN_W-1:0] dop_lfn;
  output [WAY_W-1:0] dop_way;
  input rsp_valid;
  input [DRSP_W-1:0] rsp_code;
  input [WAY_W-1:0] rsp_way;
  input [LFN_W-1:0] rsp_lfn;
  input [LINE_MASK_W-1:0] rsp_dmask;
  input [WFLAG_W-1:0] rsp_flags;

  output dmq_valid;
  input dmq_ready;
  output [DRAM_ADDR_W-1:0] dmq_addr;
  output [DLEN_W-1:0] dmq_len;
  output [TAG_W-1:0] dmq_tag;
  input dmr_valid;
  input [DATA_W-1:0] dmr_data;
  input dmr_last;
  input [TAG_W-1:0] dmr_tag;

  output alloc_valid;
  input alloc_ready;
  output [DIE_W-1:0] alloc_die;
  input alloc_rsp_valid;
  input alloc_rsp_ok;
  input [PFA_W-1:0] alloc_rsp_pfa;
  output pres_valid;
  output [PFA_W-1:0] pres_pfa;
  output pres_pass;

  output prg_valid;
  input prg_ready;
  output [PFA_W-1:0] prg_pfa;
  output [NTAG_W-1:0] prg_tag;
  input pull_valid;
  input [NTAG_W-1:0] pull_tag;
  output pull_ready;
  output wd_valid;
  input wd_ready;
  output [DATA_W-1:0] wd_data;
  output wd_last;
  input cpl_valid;
  input [NTAG_W-1:0] cpl_tag;
  input cpl_pass;

  integer i;
  integer b;

  // Declared ahead of their first use
  wire clean_room;
  wire crc_finish;
  wire gen_slot_end;

  // Unused FIFO status
  wire [3:0] inflight_count;
  wire again_in_ready;
  wire [3:0] again_count;
  wire picks_in_ready;
  wire [2:0] clean_count;
  wire crcq_in_ready;
  wire [3:0] crcq_count;
  wire sendq_in_ready;
  wire [2:0] sendq_count;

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

  // Build spare beat 0
  function [DATA_W-1:0] spare0;
    input [SP0_LFN_W-1:0] lfn;
    input [SEQ_W-1:0] seq;
    input [SP0_TYPE_W-1:0] ptype;
    input [LINE_MASK_W-1:0] lmask;
    begin
      spare0 = {DATA_W{1'b0}};
      spare0[SP0_LFN_LSB+:SP0_LFN_W] = lfn;
      spare0[SP0_SEQ_LSB+:SEQ_W] = seq;
      spare0[SP0_TYPE_LSB+:SP0_TYPE_W] = ptype;
      spare0[SP0_LMASK_LSB+:LINE_MASK_W] = lmask;
    end
  endfunction

  // Build spare beat 1
  function [DATA_W-1:0] spare1;
    input [POISON_W-1:0] poison;
    input [CRC_W-1:0] crc;
    begin
      spare1 = {DATA_W{1'b0}};
      spare1[SP1_POISON_LSB+:POISON_W] = poison;
      spare1[SP1_CRC_LSB+:CRC_W] = crc;
    end
  endfunction

  localparam [CRC_W-1:0] CRC_INIT = 32'hFFFF_FFFF;

  // Drain control
  reg active_q;
  reg [SEQ_W-1:0] seq_q;
  reg sweep_done_q;
  reg image_done_q;
  reg commit_queued_q;
  reg commit_ready_q;
  reg commit_sent_q;
  reg done_q;
  reg error_q;
  reg [31:0] frame_total_q;

  wire start_pulse = drain_start && !active_q && !done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      seq_q <= {SEQ_W{1'b0}};
    end else if (start_pulse) begin
      active_q <= 1'b1;
      seq_q <= seq_base;
    end
  end

  assign tail_req   = active_q;
  assign drain_done = done_q;

  // ---------------------------------------------------------------------------
  // Sweep the directory

  reg [SET_IDX_W:0] cursor_q;
  reg declined_q;
  reg [2:0] scan_count_q;

  wire [PICK_CNT_W-1:0] pick_count;
  wire again_valid;
  wire [SET_IDX_W-1:0] again_set;
  wire again_pop;
  wire again_push;
  wire [SET_IDX_W-1:0] again_push_set;
  wire clean_valid;
  wire [CACHE_IDX_W-1:0] clean_frame;
  wire clean_pop;
  wire inflight_valid;
  wire [SET_IDX_W:0] inflight_entry;
  wire inflight_in_ready;

  wire cursor_live = active_q && !sweep_done_q && (cursor_q != NUM_SETS[SET_IDX_W:0]);
  wire scan_room = (scan_count_q < SCAN_MAX[2:0]) &&
      ({1'b0, pick_count} + {2'b0, scan_count_q} < PICK_DEPTH[PICK_CNT_W:0]);
  wire fresh_clean = clean_valid && inflight_in_ready;
  wire fresh_again = !fresh_clean && again_valid && scan_room && inflight_in_ready;
  wire fresh_cursor = !fresh_clean && !again_valid && cursor_live && scan_room && inflight_in_ready;

  // Keep the choice while the directory holds ready low
  reg dop_hold_q;
  reg [2:0] dop_choice_q;
  wire issue_clean = dop_hold_q ? dop_choice_q[2] : fresh_clean;
  wire issue_again = dop_hold_q ? dop_choice_q[1] : fresh_again;
  wire issue_cursor = dop_hold_q ? dop_choice_q[0] : fresh_cursor;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dop_hold_q   <= 1'b0;
      dop_choice_q <= 3'd0;
    end else begin
      dop_hold_q   <= dop_valid && !dop_ready;
      dop_choice_q <= {issue_clean, issue_again, issue_cursor};
    end
  end

  assign dop_valid = issue_clean || issue_again || issue_cursor;
  assign dop_code = issue_clean ? DOP_CLEAN_DONE : DOP_FLUSH_SCAN;
  assign dop_lfn = issue_clean ? {{(LFN_W - SET_IDX_W) {1'b0}}, clean_frame[WAY_W+:SET_IDX_W]} :
      issue_again ? {{(LFN_W - SET_IDX_W) {1'b0}}, again_set} :
      {{(LFN_W - SET_IDX_W) {1'b0}}, cursor_q[SET_IDX_W-1:0]};
  assign dop_way = issue_clean ? clean_frame[WAY_W-1:0] : {WAY_W{1'b0}};

  wire dop_fire = dop_valid && dop_ready;
  wire scan_fire = dop_fire && !issue_clean;
  assign again_pop = dop_fire && issue_again;
  assign clean_pop = dop_fire && issue_clean;

  // Remember each operation until its response
  iol_fifo #(
      .WIDTH(SET_IDX_W + 1),
      .DEPTH(INFLIGHT_DEPTH)
  ) u_inflight (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(dop_fire),
      .in_ready(inflight_in_ready),
      .in_data({issue_clean, dop_lfn[SET_IDX_W-1:0]}),
      .out_valid(inflight_valid),
      .out_ready(rsp_valid),
      .out_data(inflight_entry),
      .count(inflight_count)
  );

  wire rsp_scan = rsp_valid && inflight_valid && !inflight_entry[SET_IDX_W];
  wire [SET_IDX_W-1:0] rsp_set = inflight_entry[SET_IDX_W-1:0];
  wire rsp_pick = rsp_scan && (rsp_code == DRSP_DONE);
  assign again_push = rsp_scan && ((rsp_code == DRSP_DONE) || (rsp_code == DRSP_REFUSED));
  assign again_push_set = rsp_set;

  iol_fifo #(
      .WIDTH(SET_IDX_W),
      .DEPTH(INFLIGHT_DEPTH)
  ) u_again (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(again_push),
      .in_ready(again_in_ready),
      .in_data(again_push_set),
      .out_valid(again_valid),
      .out_ready(again_pop),
      .out_data(again_set),
      .count(again_count)
  );

  // Step the cursor and repeat the pass while sets declined
  wire pass_end = cursor_live == 1'b0 && active_q && !sweep_done_q && !again_valid &&
      (scan_count_q == 3'd0) && !again_push;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cursor_q <= {(SET_IDX_W + 1) {1'b0}};
      declined_q <= 1'b0;
      scan_count_q <= 3'd0;
      sweep_done_q <= 1'b0;
    end else begin
      scan_count_q <= scan_count_q + {2'b0, scan_fire} - {2'b0, rsp_scan};
      if (dop_fire && issue_cursor) begin
        cursor_q <= cursor_q + 1'b1;
      end
      if (rsp_scan && (rsp_code == DRSP_DECLINED)) begin
        declined_q <= 1'b1;
      end
      if (pass_end) begin
        if (declined_q) begin
          cursor_q   <= {(SET_IDX_W + 1) {1'b0}};
          declined_q <= 1'b0;
        end else begin
          sweep_done_q <= 1'b1;
        end
      end
    end
  end

  // Queue picked frames
  wire pick_valid;
  wire pick_pop;
  wire [LFN_W-1:0] pick_lfn;
  wire [WAY_W-1:0] pick_way;
  wire [LINE_MASK_W-1:0] pick_dmask;
  wire pick_poison;

  iol_fifo #(
      .WIDTH(LFN_W + WAY_W + LINE_MASK_W + 1),
      .DEPTH(PICK_DEPTH)
  ) u_picks (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rsp_pick),
      .in_ready(picks_in_ready),
      .in_data({rsp_lfn, rsp_way, rsp_dmask, rsp_flags[WFLAG_POISON]}),
      .out_valid(pick_valid),
      .out_ready(pick_pop),
      .out_data({pick_lfn, pick_way, pick_dmask, pick_poison}),
      .count(pick_count)
  );

  // ---------------------------------------------------------------------------
  // Buffer bookkeeping

  reg [BST_W-1:0] buf_state_q[0:NUM_BUFS-1];
  reg buf_packed_q[0:NUM_BUFS-1];
  reg [LFN_W-1:0] buf_lfn_q[0:NUM_BUFS-1];
  reg [LINE_MASK_W-1:0] buf_lmask_q[0:NUM_BUFS-1];
  reg [POISON_W-1:0] buf_poison_q[0:NUM_BUFS-1];
  reg [POS_W-1:0] buf_count_q[0:NUM_BUFS-1];
  reg [RSLOT_W:0] buf_pending_q[0:NUM_BUFS-1];
  reg [CRC_W-1:0] buf_crc_q[0:NUM_BUFS-1];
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

  // Hand each finished frame back to the directory
  iol_fifo #(
      .WIDTH(CACHE_IDX_W),
      .DEPTH(4)
  ) u_clean (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(frame_end),
      .in_ready(clean_room),
      .in_data(cur_frame),
      .out_valid(clean_valid),
      .out_ready(clean_pop),
      .out_data(clean_frame),
      .count(clean_count)
  );

  // Close the packed buffer when the stream would otherwise wait for it
  wire emitter_idle = (est_q == EST_IDLE) && !pick_valid;
  wire stream_starved;
  assign force_close = pack_open_q && (est_q == EST_IDLE) &&
      (stream_starved || (sweep_done_q && !pick_valid));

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

  // ---------------------------------------------------------------------------
  // CRC pass

  wire crcq_valid;
  wire [JOB_W+BUF_W-1:0] crcq_entry;
  wire crcq_pop;
  reg empty_job_q;
  wire commit_job;
  wire crcq_push = complete_any || empty_job_q || commit_job;
  wire commit_taken = commit_job && !complete_any && !empty_job_q;
  wire [JOB_W+BUF_W-1:0] crcq_in = complete_any ? {JOB_BUF, complete_buf} :
      empty_job_q ? {JOB_EMPTY, {BUF_W{1'b0}}} : {JOB_COMMIT, {BUF_W{1'b0}}};

  iol_fifo #(
      .WIDTH(JOB_W + BUF_W),
      .DEPTH(NUM_BUFS + 2)
  ) u_crcq (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(crcq_push),
      .in_ready(crcq_in_ready),
      .in_data(crcq_in),
      .out_valid(crcq_valid),
      .out_ready(crcq_pop),
      .out_data(crcq_entry),
      .count(crcq_count)
  );

  reg crc_busy_q;
  reg [JOB_W-1:0] crc_job_q;
  reg [BUF_W-1:0] crc_buf_q;
  reg [7:0] crc_step_q;
  reg [CRC_W-1:0] crc_q;
  reg [CRC_W-1:0] empty_crc_q;
  reg empty_crc_valid_q;
  reg [CRC_W-1:0] commit_crc_q;

  assign crcq_pop = crcq_valid && (!crc_busy_q || crc_finish);

  // Describe a frame by its job
  function [DATA_W-1:0] job_spare0;
    input [JOB_W-1:0] job;
    input packed_frame;
    input [LFN_W-1:0] lfn;
    input [LINE_MASK_W-1:0] lmask;
    input [POS_W-1:0] count;
    input [SEQ_W-1:0] seq;
    input [31:0] frames;
    begin
      case (job)
        JOB_EMPTY:
        job_spare0 = spare0({SP0_LFN_W{1'b1}}, {SEQ_W{1'b0}}, PTYPE_EMPTY, {LINE_MASK_W{1'b0}});
        JOB_COMMIT: job_spare0 = spare0(frames, seq + 1'b1, PTYPE_COMMIT, seq);
        default: begin
          if (packed_frame) begin
            job_spare0 = spare0(PACKED_LFN, seq, PTYPE_IMAGE, (64'd1 << count) - 64'd1);
          end else begin
            job_spare0 = spare0({{(SP0_LFN_W - LFN_W) {1'b0}}, lfn}, seq, PTYPE_IMAGE, lmask);
          end
        end
      endcase
    end
  endfunction

  // Gather one header beat of a packed buffer
  function [DATA_W-1:0] header_beat;
    input [4*HDR_W-1:0] headers;
    input [POS_W-1:0] count;
    input [3:0] index;
    integer k;
    reg [POS_W:0] pos;
    begin
      header_beat = {DATA_W{1'b0}};
      for (k = 0; k < 4; k = k + 1) begin
        pos = {index, 2'b00} + k[POS_W:0];
        if (pos < {1'b0, count}) begin
          header_beat[64*k+:LFN_W] = headers[HDR_W*k+:LFN_W];
          header_beat[64*k+32+:LINE_W] = headers[HDR_W*k+LFN_W+:LINE_W];
          header_beat[64*k+63] = 1'b1;
        end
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

  // Decide whether the line of a data beat is carried
  function beat_carried;
    input [JOB_W-1:0] job;
    input packed_frame;
    input [LINE_MASK_W-1:0] lmask;
    input [POS_W-1:0] count;
    input [LINE_W-1:0] line;
    begin
      if (job != JOB_BUF) begin
        beat_carried = 1'b0;
      end else if (packed_frame) begin
        beat_carried = (line < count);
      end else begin
        beat_carried = lmask[line];
      end
    end
  endfunction

  wire [BEAT_IDX_W-1:0] crc_beat_idx = crc_step_q[BEAT_IDX_W-1:0] - 7'd2;
  wire crc_is_header = (crc_job_q == JOB_BUF) && buf_packed_q[crc_buf_q] &&
      (crc_beat_idx >= HDR_FIRST_BEAT[BEAT_IDX_W-1:0]) &&
      (crc_beat_idx < HDR_FIRST_BEAT[BEAT_IDX_W-1:0] + HDR_BEATS[BEAT_IDX_W-1:0]);
  wire [BEAT_IDX_W-1:0] crc_hdr_offset = crc_beat_idx - HDR_FIRST_BEAT[BEAT_IDX_W-1:0];
  wire [3:0] crc_hdr_index = crc_hdr_offset[3:0];
  wire [4*HDR_W-1:0] crc_headers = headers_of(hdr_flat, crc_buf_q, crc_hdr_index);

  assign crc_rd_en   = crc_busy_q && (crc_step_q >= 8'd1) && (crc_step_q <= 8'd128);
  assign crc_rd_addr = {crc_buf_q, crc_step_q[BEAT_IDX_W-1:0] - 7'd1};

  reg [DATA_W-1:0] crc_beat;
  reg [ CRC_W-1:0] crc_in;
  always @(*) begin
    crc_in = (crc_step_q == 8'd0) ? CRC_INIT : crc_q;
    if (crc_step_q == 8'd0) begin
      crc_beat = job_spare0(
        crc_job_q,
        buf_packed_q[crc_buf_q],
        buf_lfn_q[crc_buf_q],
        buf_lmask_q[crc_buf_q],
        buf_count_q[crc_buf_q],
        seq_q,
        frame_total_q
      );
    end else if (crc_step_q == 8'd1) begin
      crc_beat = spare1((crc_job_q == JOB_BUF) ? buf_poison_q[crc_buf_q] : {POISON_W{1'b0}},
                        {CRC_W{1'b0}});
    end else if (crc_is_header) begin
      crc_beat = header_beat(crc_headers, buf_count_q[crc_buf_q], crc_hdr_index);
    end else if (beat_carried(
            crc_job_q,
            buf_packed_q[crc_buf_q],
            buf_lmask_q[crc_buf_q],
            buf_count_q[crc_buf_q],
            crc_beat_idx[BEAT_IDX_W-1:1]
        )) begin
      crc_beat = crc_rd_data;
    end else begin
      crc_beat = {DATA_W{1'b0}};
    end
  end

  wire [CRC_W-1:0] crc_next;
  iol_crc32c_256 u_crc (
      .crc_in(crc_in),
      .data(crc_beat),
      .crc_out(crc_next)
  );

  assign crc_finish = crc_busy_q && (crc_step_q == PACKET_BEATS[7:0] - 8'd1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_busy_q <= 1'b0;
      crc_job_q <= JOB_BUF;
      crc_buf_q <= {BUF_W{1'b0}};
      crc_step_q <= 8'd0;
      crc_q <= CRC_INIT;
      empty_crc_q <= {CRC_W{1'b0}};
      empty_crc_valid_q <= 1'b0;
      commit_crc_q <= {CRC_W{1'b0}};
    end else begin
      if (crc_busy_q) begin
        crc_q <= crc_next;
        crc_step_q <= crc_step_q + 8'd1;
      end
      if (crc_finish) begin
        crc_busy_q <= 1'b0;
        if (crc_job_q == JOB_EMPTY) begin
          empty_crc_q <= ~crc_next;
          empty_crc_valid_q <= 1'b1;
        end else if (crc_job_q == JOB_COMMIT) begin
          commit_crc_q <= ~crc_next;
        end
      end

      // Start the next job in the cycle the last one finishes
      if (crcq_pop) begin
        crc_busy_q <= 1'b1;
        crc_job_q  <= crcq_entry[BUF_W+:JOB_W];
        crc_buf_q  <= crcq_entry[BUF_W-1:0];
        crc_step_q <= 8'd0;
      end
    end
  end

  wire crc_buf_done = crc_finish && (crc_job_q == JOB_BUF);

  // Send queue in CRC completion order
  wire sendq_valid;
  wire [BUF_W-1:0] sendq_buf;
  wire sendq_pop;

  iol_fifo #(
      .WIDTH(BUF_W),
      .DEPTH(NUM_BUFS)
  ) u_sendq (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(crc_buf_done),
      .in_ready(sendq_in_ready),
      .in_data(crc_buf_q),
      .out_valid(sendq_valid),
      .out_ready(sendq_pop),
      .out_data(sendq_buf),
      .count(sendq_count)
  );

  // ---------------------------------------------------------------------------
  // Allocate, program and stream page pairs

  reg [IST_W-1:0] iss_q;
  reg [SST_W-1:0] str_q;
  reg iss_commit_q;
  reg str_commit_q;
  reg commit_issued_q;
  reg [PTAG_W-1:0] str_tag_q;
  reg [DIE_W-1:0] die_q;
  reg [PFA_W-1:0] pair_pfa_q;
  reg [PTAG_W-1:0] ptag_q;
  reg ptag_busy_q[0:NUM_PTAGS-1];
  reg [PFA_W-1:0] ptag_pfa_q[0:NUM_PTAGS-1];
  reg [4:0] ptag_count_q;

  // Beat generator
  reg [2:0] gen_slot_q;
  reg [3:0] gen_next_q;
  reg [7:0] gen_beat_q;
  reg gen_have_q;
  reg [JOB_W-1:0] gen_job_q;
  reg [BUF_W-1:0] gen_buf_q;
  reg gen_done_q;

  wire last_die = (die_q == NUM_DIES[DIE_W-1:0] - 1'b1);
  wire [NTAG_W-1:0] my_ptag = {NCLIENT_POWER, 1'b1, ptag_q};
  wire [NTAG_W-1:0] stream_ptag = {NCLIENT_POWER, 1'b1, str_tag_q};
  wire pipeline_empty = !pick_valid && (est_q == EST_IDLE) && !pack_open_q && !filling_any &&
      !crc_busy_q && !crcq_valid;
  wire image_idle = sweep_done_q && pipeline_empty;

  assign alloc_valid = (iss_q == IST_ALLOC);
  assign alloc_die   = die_q;
  // Take any free tag, because programs complete out of order when a die was still busy
  reg tag_free_any;
  reg [PTAG_W-1:0] tag_free;
  always @(*) begin
    tag_free_any = 1'b0;
    tag_free = {PTAG_W{1'b0}};
    for (i = NUM_PTAGS - 1; i >= 0; i = i - 1) begin
      if (!ptag_busy_q[i]) begin
        tag_free_any = 1'b1;
        tag_free = i[PTAG_W-1:0];
      end
    end
  end
  reg tag_ok_q;

  assign prg_valid = (iss_q == IST_CMD) && tag_ok_q;
  assign prg_pfa = pair_pfa_q;
  assign prg_tag = my_ptag;
  assign pull_ready = (str_q == SST_PULL) && pull_valid && (pull_tag == stream_ptag);

  // Output skid: beats are read one cycle ahead
  wire out_in_ready;
  wire [2:0] out_count;
  localparam OUT_DEPTH = 4;
  reg gen_rd_q;
  reg [DATA_W-1:0] gen_fixed_q;
  reg gen_use_ram_q;
  reg gen_last_q;

  // Decide the source of the next slot
  wire slot_start = (str_q == SST_STREAM) && !gen_next_q[3] && (!gen_have_q || gen_slot_end);
  wire slot_from_buf = slot_start && !str_commit_q && sendq_valid;
  wire slot_empty = slot_start && (str_commit_q ? (gen_next_q != 4'd0) :
      (!sendq_valid && pipeline_empty));
  wire slot_commit = slot_start && str_commit_q && (gen_next_q == 4'd0);
  assign sendq_pop = slot_from_buf;
  assign stream_starved = slot_start && !str_commit_q && !sendq_valid && !filling_any &&
      !crc_busy_q && !crcq_valid;

  // Generate one beat per cycle while the skid has room
  wire gen_step = gen_have_q && (out_count + {2'b0, gen_rd_q} < 3'd3);
  wire [BEAT_IDX_W-1:0] gen_data_beat = gen_beat_q[BEAT_IDX_W-1:0] - 7'd2;
  assign gen_slot_end = gen_step && (gen_beat_q == PACKET_BEATS[7:0] - 8'd1);
  wire gen_is_header = (gen_job_q == JOB_BUF) && buf_packed_q[gen_buf_q] &&
      (gen_data_beat >= HDR_FIRST_BEAT[BEAT_IDX_W-1:0]) &&
      (gen_data_beat < HDR_FIRST_BEAT[BEAT_IDX_W-1:0] + HDR_BEATS[BEAT_IDX_W-1:0]);
  wire [BEAT_IDX_W-1:0] gen_hdr_offset = gen_data_beat - HDR_FIRST_BEAT[BEAT_IDX_W-1:0];
  wire [3:0] gen_hdr_index = gen_hdr_offset[3:0];
  wire [4*HDR_W-1:0] gen_headers = headers_of(hdr_flat, gen_buf_q, gen_hdr_index);
  wire gen_carried = (gen_beat_q >= 8'd2) && beat_carried(
      gen_job_q,
      buf_packed_q[gen_buf_q],
      buf_lmask_q[gen_buf_q],
      buf_count_q[gen_buf_q],
      gen_data_beat[BEAT_IDX_W-1:1]
  );
  wire [CRC_W-1:0] gen_crc = (gen_job_q == JOB_BUF) ? buf_crc_q[gen_buf_q] :
      (gen_job_q == JOB_COMMIT) ? commit_crc_q : empty_crc_q;

  reg [DATA_W-1:0] gen_fixed;
  always @(*) begin
    if (gen_beat_q == 8'd0) begin
      gen_fixed = job_spare0(
        gen_job_q,
        buf_packed_q[gen_buf_q],
        buf_lfn_q[gen_buf_q],
        buf_lmask_q[gen_buf_q],
        buf_count_q[gen_buf_q],
        seq_q,
        frame_total_q
      );
    end else if (gen_beat_q == 8'd1) begin
      gen_fixed =
          spare1((gen_job_q == JOB_BUF) ? buf_poison_q[gen_buf_q] : {POISON_W{1'b0}}, gen_crc);
    end else if (gen_is_header) begin
      gen_fixed = header_beat(gen_headers, buf_count_q[gen_buf_q], gen_hdr_index);
    end else begin
      gen_fixed = {DATA_W{1'b0}};
    end
  end

  assign send_rd_en   = gen_step && gen_carried;
  assign send_rd_addr = {gen_buf_q, gen_data_beat};

  wire [DATA_W-1:0] out_beat = gen_use_ram_q ? send_rd_data : gen_fixed_q;

  iol_fifo #(
      .WIDTH(DATA_W + 1),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(gen_rd_q),
      .in_ready(out_in_ready),
      .in_data({out_beat, gen_last_q}),
      .out_valid(wd_valid),
      .out_ready(wd_ready),
      .out_data({wd_data, wd_last}),
      .count(out_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_rd_q <= 1'b0;
      gen_fixed_q <= {DATA_W{1'b0}};
      gen_use_ram_q <= 1'b0;
      gen_last_q <= 1'b0;
    end else begin
      gen_rd_q <= gen_step;
      gen_fixed_q <= gen_fixed;
      gen_use_ram_q <= gen_carried && !gen_is_header;
      gen_last_q <= gen_slot_end;
    end
  end

  wire alloc_ok = (iss_q == IST_ALLOC_WAIT) && alloc_rsp_valid && alloc_rsp_ok;
  wire alloc_fail = (iss_q == IST_ALLOC_WAIT) && alloc_rsp_valid && !alloc_rsp_ok;
  wire prg_fire = prg_valid && prg_ready;

  // Issue the next command while slot 7 of the current pair streams, so that its pull follows at once
  wire slot7_bound = (str_q == SST_STREAM) && !str_commit_q && (gen_slot_q == 3'd7) && gen_have_q;
  wire issue_image = active_q && empty_crc_valid_q && sendq_valid && ((str_q == SST_IDLE) || slot7_bound);
  wire issue_commit = image_done_q && commit_ready_q && !commit_issued_q && tail_done && (str_q == SST_IDLE);
  wire handoff = (iss_q == IST_ISSUED) && (str_q == SST_IDLE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_q <= IST_IDLE;
      str_q <= SST_IDLE;
      die_q <= {DIE_W{1'b0}};
      pair_pfa_q <= {PFA_W{1'b0}};
      iss_commit_q <= 1'b0;
      str_commit_q <= 1'b0;
      commit_issued_q <= 1'b0;
      ptag_q <= {PTAG_W{1'b0}};
      tag_ok_q <= 1'b0;
      str_tag_q <= {PTAG_W{1'b0}};
      gen_slot_q <= 3'd0;
      gen_next_q <= 4'd0;
      gen_beat_q <= 8'd0;
      gen_have_q <= 1'b0;
      gen_job_q <= JOB_BUF;
      gen_buf_q <= {BUF_W{1'b0}};
      gen_done_q <= 1'b0;
      commit_sent_q <= 1'b0;
    end else begin
      // Allocate and command page pairs
      case (iss_q)
        IST_IDLE: begin
          if (issue_image || issue_commit) begin
            iss_commit_q <= !issue_image;
            commit_issued_q <= commit_issued_q || !issue_image;
            iss_q <= IST_ALLOC;
          end
        end
        IST_ALLOC: begin
          if (alloc_ready) begin
            iss_q <= IST_ALLOC_WAIT;
          end
        end
        IST_ALLOC_WAIT: begin
          if (alloc_ok) begin
            pair_pfa_q <= alloc_rsp_pfa;
            iss_q <= IST_CMD;
          end else if (alloc_fail) begin
            die_q <= last_die ? {DIE_W{1'b0}} : die_q + 1'b1;
            iss_q <= IST_ALLOC;
          end
        end
        IST_CMD: begin
          if (!tag_ok_q) begin
            ptag_q   <= tag_free;
            tag_ok_q <= tag_free_any;
          end
          if (prg_fire) begin
            tag_ok_q <= 1'b0;
            die_q <= last_die ? {DIE_W{1'b0}} : die_q + 1'b1;
            iss_q <= IST_ISSUED;
          end
        end
        default: begin
          if (handoff) begin
            iss_q <= IST_IDLE;
          end
        end
      endcase

      // Stream the commanded pair
      case (str_q)
        SST_IDLE: begin
          if (handoff) begin
            str_q <= SST_PULL;
            str_tag_q <= ptag_q;
            str_commit_q <= iss_commit_q;
          end
        end
        SST_PULL: begin
          if (pull_ready) begin
            str_q <= SST_STREAM;
            gen_next_q <= 4'd0;
            gen_done_q <= 1'b0;
          end
        end
        default: begin
          if (gen_done_q && !gen_rd_q && (out_count == 3'd0)) begin
            str_q <= SST_IDLE;
            if (str_commit_q) begin
              commit_sent_q <= 1'b1;
            end
          end
        end
      endcase

      // Bind a source to each slot, back to back with the slot before
      if (slot_from_buf || slot_empty || slot_commit) begin
        gen_have_q <= 1'b1;
        gen_job_q  <= slot_from_buf ? JOB_BUF : slot_commit ? JOB_COMMIT : JOB_EMPTY;
        gen_buf_q  <= sendq_buf;
        gen_beat_q <= 8'd0;
        gen_slot_q <= gen_next_q[2:0];
        gen_next_q <= gen_next_q + 4'd1;
      end else if (gen_step) begin
        gen_beat_q <= gen_beat_q + 8'd1;
        if (gen_slot_end) begin
          gen_have_q <= 1'b0;
          if (gen_next_q[3]) begin
            gen_done_q <= 1'b1;
          end
        end
      end
    end
  end

  // Count image frames and hand the commit record to the CRC pass
  assign commit_job = image_done_q && !commit_queued_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_total_q <= 32'd0;
      image_done_q <= 1'b0;
      commit_queued_q <= 1'b0;
      commit_ready_q <= 1'b0;
      empty_job_q <= 1'b0;
    end else begin
      empty_job_q <= start_pulse;
      if (slot_from_buf) begin
        frame_total_q <= frame_total_q + 32'd1;
      end
      if (image_idle && !sendq_valid && (iss_q == IST_IDLE) && (str_q == SST_IDLE) && active_q &&
          !image_done_q) begin
        image_done_q <= 1'b1;
      end
      if (commit_taken) begin
        commit_queued_q <= 1'b1;
      end
      if (crc_finish && (crc_job_q == JOB_COMMIT)) begin
        commit_ready_q <= 1'b1;
      end
    end
  end

  // Program results
  wire [PTAG_W-1:0] cpl_index = cpl_tag[PTAG_W-1:0];
  reg pres_valid_q;
  reg [PFA_W-1:0] pres_pfa_q;
  reg pres_pass_q;

  assign pres_valid = pres_valid_q;
  assign pres_pfa   = pres_pfa_q;
  assign pres_pass  = pres_pass_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_PTAGS; i = i + 1) begin
        ptag_busy_q[i] <= 1'b0;
        ptag_pfa_q[i]  <= {PFA_W{1'b0}};
      end
      ptag_count_q <= 5'd0;
      pres_valid_q <= 1'b0;
      pres_pfa_q <= {PFA_W{1'b0}};
      pres_pass_q <= 1'b0;
      error_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      pres_valid_q <= cpl_valid;
      pres_pfa_q   <= ptag_pfa_q[cpl_index];
      pres_pass_q  <= cpl_pass;
      ptag_count_q <= ptag_count_q + {4'd0, prg_fire} - {4'd0, cpl_valid};
      if (cpl_valid) begin
        ptag_busy_q[cpl_index] <= 1'b0;
        if (!cpl_pass) begin
          error_q <= 1'b1;
        end
      end
      if (prg_fire) begin
        ptag_busy_q[ptag_q] <= 1'b1;
        ptag_pfa_q[ptag_q]  <= pair_pfa_q;
      end
      if (commit_sent_q && (ptag_count_q == 5'd0) && (str_q == SST_IDLE)) begin
        done_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Buffer state updates

  wire [BUF_W-1:0] back_buf = slot_buf_q[back_slot];
  wire back_data_last = slot_data_back && dmr_last;
  wire gen_release = gen_slot_end && (gen_job_q == JOB_BUF);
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
        buf_crc_q[b] <= {CRC_W{1'b0}};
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
      if (crc_buf_done) begin
        buf_state_q[crc_buf_q] <= BST_READY;
        buf_crc_q[crc_buf_q]   <= ~crc_next;
      end
      if (gen_release) begin
        buf_state_q[gen_buf_q] <= BST_FREE;
      end
    end
  end

  wire unused_drain = &{1'b0, inflight_count, again_in_ready, again_count, picks_in_ready, clean_count,
      crcq_in_ready, crcq_count, sendq_in_ready, sendq_count, out_in_ready, error_q, emitter_idle,
      dmr_tag[TAG_W-1:RSLOT_W], cpl_tag[NTAG_W-1:PTAG_W], crc_hdr_offset[BEAT_IDX_W-1:4],
      gen_hdr_offset[BEAT_IDX_W-1:4]};

endmodule
