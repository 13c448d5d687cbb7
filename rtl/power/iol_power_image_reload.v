// Drain image reload

module iol_power_image_reload (
    clk,
    rst_n,
    rcv_start,
    rcv_abort,
    list_valid,
    list_block,
    reg_base_cache,
    reg_base_poison,
    reg_base_seq,
    rcv_done,
    rcv_error,
    seq_max,
    release_valid,
    release_block,
    // frame buffer RAM
    ram_wr_en,
    ram_wr_addr,
    ram_wr_data,
    ram_rd_en,
    ram_rd_addr,
    ram_rd_data,
    // directory
    dop_valid,
    dop_ready,
    dop_code,
    dop_lfn,
    dop_way,
    dop_mask,
    dop_mask2,
    dop_flags,
    rsp_valid,
    rsp_code,
    rsp_way,
    rsp_vmask,
    rsp_dmask,
    rsp_flags,
    // DRAM
    dmq_valid,
    dmq_ready,
    dmq_write,
    dmq_addr,
    dmq_len,
    dmq_tag,
    dmw_valid,
    dmw_ready,
    dmw_data,
    dmw_strb,
    dmw_last,
    dmr_valid,
    dmr_data,
    dmb_valid,
    // mapping
    map_valid,
    map_ready,
    map_code,
    map_lfn,
    map_tag,
    map_rsp_valid,
    map_rsp_mapped,
    map_rsp_pfa,
    // NAND read
    nrd_valid,
    nrd_ready,
    nrd_pfa,
    nrd_fmask,
    nrd_tag,
    rd_valid,
    rd_data,
    rd_last,
    rd_user
);

  parameter NUM_DIES = 16;
  parameter NUM_SETS = 2048;
  parameter BLOCKS = 2048;
  parameter PAGES = 2048;

  `include "iol_defs.vh"
  `include "iol_nand.vh"
  `include "iol_functions.vh"

  localparam BASE_W = DRAM_ADDR_W - 12;
  localparam SET_IDX_W = $clog2(NUM_SETS);
  localparam CACHE_IDX_W = SET_IDX_W + WAY_W;
  localparam DIE_IDX_W = (NUM_DIES > 1) ? $clog2(NUM_DIES) : 1;
  localparam BLK_IDX_W = $clog2(BLOCKS);
  localparam PAGE_IDX_W = $clog2(PAGES);
  localparam BEAT_IDX_W = 7;
  localparam RAM_ADDR_W = FRAME_IDX_W + BEAT_IDX_W;
  localparam POS_W = 6;
  localparam HDR_FIRST_BEAT = 112;
  localparam integer LAST_PAGE_I = PAGES - 1;
  localparam integer LAST_DIE_I = NUM_DIES - 1;
  localparam [PAGE_IDX_W-1:0] LAST_PAGE = LAST_PAGE_I[PAGE_IDX_W-1:0];
  localparam [DIE_IDX_W-1:0] LAST_DIE = LAST_DIE_I[DIE_IDX_W-1:0];

  // Drain blocks remembered between the scan and the reload
  localparam LIST_MAX = 64;
  localparam LIST_W = 6;

  // Scan states per die
  localparam [1:0] WALK_BLOCK = 2'd1;
  localparam [1:0] WALK_DONE = 2'd2;

  // Main states
  localparam ST_W = 5;
  localparam [ST_W-1:0] ST_IDLE = 5'd0;
  localparam [ST_W-1:0] ST_SCAN = 5'd1;
  localparam [ST_W-1:0] ST_PAIR_REQ = 5'd2;
  localparam [ST_W-1:0] ST_PAIR_WAIT = 5'd3;
  localparam [ST_W-1:0] ST_FRAME = 5'd4;
  localparam [ST_W-1:0] ST_HDR_READ = 5'd5;
  localparam [ST_W-1:0] ST_HDR_TAKE = 5'd6;
  localparam [ST_W-1:0] ST_LOOKUP = 5'd7;
  localparam [ST_W-1:0] ST_LOOKUP_WAIT = 5'd8;
  localparam [ST_W-1:0] ST_HOME_REQ = 5'd9;
  localparam [ST_W-1:0] ST_HOME_WAIT = 5'd10;
  localparam [ST_W-1:0] ST_PROBE = 5'd11;
  localparam [ST_W-1:0] ST_PROBE_WAIT = 5'd12;
  localparam [ST_W-1:0] ST_RELOAD = 5'd13;
  localparam [ST_W-1:0] ST_RELOAD_WAIT = 5'd14;
  localparam [ST_W-1:0] ST_PMAP_READ = 5'd15;
  localparam [ST_W-1:0] ST_PMAP_WAIT = 5'd16;
  localparam [ST_W-1:0] ST_PMAP_WRITE = 5'd17;
  localparam [ST_W-1:0] ST_PMAP_DATA = 5'd18;
  localparam [ST_W-1:0] ST_LINE_REQ = 5'd19;
  localparam [ST_W-1:0] ST_LINE_READ = 5'd20;
  localparam [ST_W-1:0] ST_LINE_TAKE = 5'd21;
  localparam [ST_W-1:0] ST_UNIT_END = 5'd22;
  localparam [ST_W-1:0] ST_RELEASE = 5'd23;
  localparam [ST_W-1:0] ST_DRAIN_WRITES = 5'd24;
  localparam [ST_W-1:0] ST_FINISH = 5'd25;
  localparam [ST_W-1:0] ST_ABORT = 5'd26;
  localparam [ST_W-1:0] ST_LINE_SEND = 5'd27;
  localparam [ST_W-1:0] ST_HOME_CHECK = 5'd28;

  input clk;
  input rst_n;
  input rcv_start;
  input rcv_abort;
  input list_valid;
  input [BLOCK_ID_W-1:0] list_block;
  input [BASE_W-1:0] reg_base_cache;
  input [BASE_W-1:0] reg_base_poison;
  input [BASE_W-1:0] reg_base_seq;
  output rcv_done;
  output rcv_error;
  output [SEQ_W-1:0] seq_max;
  output release_valid;
  output [BLOCK_ID_W-1:0] release_block;

  output ram_wr_en;
  output [RAM_ADDR_W-1:0] ram_wr_addr;
  output [DATA_W-1:0] ram_wr_data;
  output ram_rd_en;
  output [RAM_ADDR_W-1:0] ram_rd_addr;
  input [DATA_W-1:0] ram_rd_data;

  output dop_valid;
  input dop_ready;
  output [DOP_W-1:0] dop_code;
  output [LFN_W-1:0] dop_lfn;
  output [WAY_W-1:0] dop_way;
  output [LINE_MASK_W-1:0] dop_mask;
  output [LINE_MASK_W-1:0] dop_mask2;
  output [DFLAG_W-1:0] dop_flags;
  input rsp_valid;
  input [DRSP_W-1:0] rsp_code;
  input [WAY_W-1:0] rsp_way;
  input [LINE_MASK_W-1:0] rsp_vmask;
  input [LINE_MASK_W-1:0] rsp_dmask;
  input [WFLAG_W-1:0] rsp_flags;

  output dmq_valid;
  input dmq_ready;
  output dmq_write;
  output [DRAM_ADDR_W-1:0] dmq_addr;
  output [DLEN_W-1:0] dmq_len;
  output [TAG_W-1:0] dmq_tag;
  output dmw_valid;
  input dmw_ready;
  output [DATA_W-1:0] dmw_data;
  output [STRB_W-1:0] dmw_strb;
  output dmw_last;
  input dmr_valid;
  input [DATA_W-1:0] dmr_data;
  input dmb_valid;

  output map_valid;
  input map_ready;
  output [MOP_W-1:0] map_code;
  output [LFN_W-1:0] map_lfn;
  output [TAG_W-1:0] map_tag;
  input map_rsp_valid;
  input map_rsp_mapped;
  input [PFA_W-1:0] map_rsp_pfa;

  output nrd_valid;
  input nrd_ready;
  output [PFA_W-1:0] nrd_pfa;
  output [FRAMES_PER_PAIR-1:0] nrd_fmask;
  output [NTAG_W-1:0] nrd_tag;
  input rd_valid;
  input [DATA_W-1:0] rd_data;
  input rd_last;
  input [NRD_USER_W-1:0] rd_user;

  integer i;

  // Compose a physical frame address
  function [PFA_W-1:0] make_pfa;
    input [DIE_IDX_W-1:0] die;
    input [BLK_IDX_W-1:0] block;
    input [PAGE_IDX_W-1:0] page;
    begin
      make_pfa = {PFA_W{1'b0}};
      make_pfa[PFA_DIE_LSB+:DIE_IDX_W] = die;
      make_pfa[PFA_BLK_LSB+:BLK_IDX_W] = block;
      make_pfa[PFA_PAGE_LSB+:PAGE_IDX_W] = page;
    end
  endfunction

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

  reg [ST_W-1:0] st_q;
  reg abort_q;
  reg error_q;
  reg [SEQ_W-1:0] seq_max_q;
  reg done_q;

  assign rcv_done  = done_q;
  assign rcv_error = error_q;
  assign seq_max   = seq_max_q;

  // ---------------------------------------------------------------------------
  // Read packets: sideband and spare beats

  wire [NTAG_W-1:0] rd_tag = rd_user[NRD_TAG_LSB+:NTAG_W];
  wire [FRAME_IDX_W-1:0] rd_frame = rd_user[NRD_FRAME_LSB+:FRAME_IDX_W];
  wire rd_uncorr = rd_user[NRD_UNCORR_BIT];
  reg [7:0] rd_beat_q;
  wire rd_first = rd_valid && (rd_beat_q == 8'd0);
  wire [SP0_TYPE_W-1:0] rd_type = rd_data[SP0_TYPE_LSB+:SP0_TYPE_W];
  wire [SEQ_W-1:0] rd_seq = rd_data[SP0_SEQ_LSB+:SEQ_W];
  wire rd_drain_type = !rd_uncorr && ((rd_type == PTYPE_IMAGE) || (rd_type == PTYPE_COMMIT));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_beat_q <= 8'd0;
    end else if (rd_valid) begin
      rd_beat_q <= rd_last ? 8'd0 : rd_beat_q + 8'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Walk the drain blocks named by the recovery scan for the newest commit record

  reg [1:0] walk_state_q[0:NUM_DIES-1];
  reg [BLK_IDX_W-1:0] walk_block_q[0:NUM_DIES-1];
  reg [PAGE_IDX_W-1:0] walk_page_q[0:NUM_DIES-1];
  reg walk_busy_q[0:NUM_DIES-1];
  reg [DIE_IDX_W-1:0] walk_turn_q;
  reg [LIST_W:0] list_count_q;
  reg list_over_q;
  reg [LIST_W:0] cursor_q;
  reg [BLOCK_ID_W-1:0] list_block_q[0:LIST_MAX-1];
  reg list_keep_q[0:LIST_MAX-1];
  reg commit_found_q;
  reg [SEQ_W-1:0] commit_seq_q;
  reg [SEQ_W-1:0] image_seq_q;
  reg [SP0_LFN_W-1:0] image_frames_q;
  reg [BLOCK_ID_W-1:0] commit_block_q;

  // Hand the next listed block to its die once that die is free
  wire [BLOCK_ID_W-1:0] cursor_block = list_block_q[cursor_q[LIST_W-1:0]];
  wire [DIE_IDX_W-1:0] cursor_die = cursor_block[BLK_W+:DIE_IDX_W];
  wire list_left = (cursor_q != list_count_q);
  wire walk_assign = (st_q == ST_SCAN) && list_left && (walk_state_q[cursor_die] == WALK_DONE) &&
      !walk_busy_q[cursor_die];

  // Pick the next die that can take a scan read
  reg walk_any;
  reg [DIE_IDX_W-1:0] walk_die;
  reg walk_all_done;
  always @(*) begin
    walk_any = 1'b0;
    walk_die = walk_turn_q;
    walk_all_done = !list_left;
    for (i = 0; i < NUM_DIES; i = i + 1) begin
      if (walk_state_q[i] != WALK_DONE) begin
        walk_all_done = 1'b0;
      end
      if (!walk_busy_q[i] && (walk_state_q[i] != WALK_DONE) && !walk_any) begin
        walk_any = 1'b1;
        walk_die = i[DIE_IDX_W-1:0];
      end
    end
  end

  // Keep the die of a scan read that waits for ready
  // After an abort only a read already offered is presented, until taken.
  reg scan_hold_q;
  reg [DIE_IDX_W-1:0] scan_hold_die_q;
  wire [DIE_IDX_W-1:0] scan_die = scan_hold_q ? scan_hold_die_q : walk_die;
  wire scan_issue = (st_q == ST_SCAN) && (scan_hold_q || (walk_any && !abort_q));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_hold_q <= 1'b0;
      scan_hold_die_q <= {DIE_IDX_W{1'b0}};
    end else begin
      scan_hold_q <= scan_issue && !nrd_ready;
      scan_hold_die_q <= scan_die;
    end
  end
  wire scan_back = (st_q == ST_SCAN) && rd_valid && rd_last;
  wire [DIE_IDX_W-1:0] back_die = rd_tag[DIE_IDX_W-1:0];

  // Capture the first beat of each scan packet
  reg scan_drain_q;
  reg [SP0_TYPE_W-1:0] scan_type_q;
  reg [SEQ_W-1:0] scan_seq_q;
  reg [SP0_LFN_W-1:0] scan_lfn_q;
  reg [LINE_MASK_W-1:0] scan_lmask_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_drain_q <= 1'b0;
      scan_type_q  <= PTYPE_EMPTY;
      scan_seq_q   <= {SEQ_W{1'b0}};
      scan_lfn_q   <= {SP0_LFN_W{1'b0}};
      scan_lmask_q <= {LINE_MASK_W{1'b0}};
    end else if (rd_first) begin
      scan_drain_q <= rd_drain_type;
      scan_type_q  <= rd_type;
      scan_seq_q   <= rd_seq;
      scan_lfn_q   <= rd_data[SP0_LFN_LSB+:SP0_LFN_W];
      scan_lmask_q <= rd_data[SP0_LMASK_LSB+:LINE_MASK_W];
    end
  end

  wire [ BLK_IDX_W-1:0] back_block = walk_block_q[back_die];
  wire [PAGE_IDX_W-1:0] back_page = walk_page_q[back_die];
  reg  [BLOCK_ID_W-1:0] back_block_id;
  always @(*) begin
    back_block_id = {BLOCK_ID_W{1'b0}};
    back_block_id[BLK_W+:DIE_IDX_W] = back_die;
    back_block_id[BLK_IDX_W-1:0] = back_block;
  end
  wire list_full = (list_count_q == LIST_MAX[LIST_W:0]);
  wire scan_commit = scan_back && scan_drain_q && (scan_type_q == PTYPE_COMMIT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_DIES; i = i + 1) begin
        walk_state_q[i] <= WALK_DONE;
        walk_block_q[i] <= {BLK_IDX_W{1'b0}};
        walk_page_q[i]  <= {PAGE_IDX_W{1'b0}};
        walk_busy_q[i]  <= 1'b0;
      end
      walk_turn_q  <= {DIE_IDX_W{1'b0}};
      list_count_q <= {(LIST_W + 1) {1'b0}};
      list_over_q  <= 1'b0;
      cursor_q     <= {(LIST_W + 1) {1'b0}};
      for (i = 0; i < LIST_MAX; i = i + 1) begin
        list_block_q[i] <= {BLOCK_ID_W{1'b0}};
      end
      commit_found_q <= 1'b0;
      commit_seq_q <= {SEQ_W{1'b0}};
      image_seq_q <= {SEQ_W{1'b0}};
      image_frames_q <= {SP0_LFN_W{1'b0}};
      commit_block_q <= {BLOCK_ID_W{1'b0}};
    end else begin
      // List the drain blocks as the recovery scan finds them
      if (list_valid) begin
        if (list_full) begin
          list_over_q <= 1'b1;
        end else begin
          list_block_q[list_count_q[LIST_W-1:0]] <= list_block;
          list_count_q <= list_count_q + 1'b1;
        end
      end
      if ((st_q == ST_IDLE) && rcv_start) begin
        cursor_q <= {(LIST_W + 1) {1'b0}};
        commit_found_q <= 1'b0;
      end

      // Start a die on its next drain block at page 0
      if (walk_assign) begin
        walk_state_q[cursor_die] <= WALK_BLOCK;
        walk_block_q[cursor_die] <= cursor_block[BLK_IDX_W-1:0];
        walk_page_q[cursor_die] <= {PAGE_IDX_W{1'b0}};
        cursor_q <= cursor_q + 1'b1;
      end
      if (scan_issue && nrd_ready) begin
        walk_busy_q[scan_die] <= 1'b1;
        walk_turn_q <= (scan_die == LAST_DIE) ? {DIE_IDX_W{1'b0}} : scan_die + 1'b1;
      end

      // Step the die whose packet ended, and stop at a page that holds neither image nor commit record
      if (scan_back) begin
        walk_busy_q[back_die] <= 1'b0;
        if (scan_drain_q && (back_page != LAST_PAGE)) begin
          walk_page_q[back_die] <= back_page + 1'b1;
        end else begin
          walk_state_q[back_die] <= WALK_DONE;
        end
        if (scan_commit && (!commit_found_q || (scan_seq_q > commit_seq_q))) begin
          commit_found_q <= 1'b1;
          commit_seq_q <= scan_seq_q;
          image_seq_q <= scan_lmask_q;
          image_frames_q <= scan_lfn_q;
          commit_block_q <= back_block_id;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reload: walk the drain blocks of the chosen image page by page

  reg [LIST_W:0] list_index_q;
  reg [PAGE_IDX_W-1:0] page_q;
  reg [3:0] packets_q;
  reg [FRAME_IDX_W-1:0] frame_q;
  reg [SP0_TYPE_W-1:0] fr_type_q[0:FRAMES_PER_PAIR-1];
  reg [SEQ_W-1:0] fr_seq_q[0:FRAMES_PER_PAIR-1];
  reg [SP0_LFN_W-1:0] fr_lfn_q[0:FRAMES_PER_PAIR-1];
  reg [LINE_MASK_W-1:0] fr_lmask_q[0:FRAMES_PER_PAIR-1];
  reg [POISON_W-1:0] fr_poison_q[0:FRAMES_PER_PAIR-1];
  reg fr_uncorr_q[0:FRAMES_PER_PAIR-1];
  reg [SP0_LFN_W-1:0] found_q;

  wire [BLOCK_ID_W-1:0] cur_block_id = list_block_q[list_index_q[LIST_W-1:0]];
  wire [DIE_IDX_W-1:0] cur_die = cur_block_id[BLK_W+:DIE_IDX_W];
  wire [BLK_IDX_W-1:0] cur_block = cur_block_id[BLK_IDX_W-1:0];
  wire list_end = (list_index_q == list_count_q);

  // Take the packets of a page pair into the RAM
  wire pair_beat = (st_q == ST_PAIR_WAIT) && rd_valid;
  wire pair_data = pair_beat && (rd_beat_q >= 8'd2);
  wire [BEAT_IDX_W-1:0] pair_data_beat = rd_beat_q[BEAT_IDX_W-1:0] - 7'd2;
  assign ram_wr_en   = pair_data;
  assign ram_wr_addr = {rd_frame, pair_data_beat};
  assign ram_wr_data = rd_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < FRAMES_PER_PAIR; i = i + 1) begin
        fr_type_q[i] <= PTYPE_EMPTY;
        fr_seq_q[i] <= {SEQ_W{1'b0}};
        fr_lfn_q[i] <= {SP0_LFN_W{1'b0}};
        fr_lmask_q[i] <= {LINE_MASK_W{1'b0}};
        fr_poison_q[i] <= {POISON_W{1'b0}};
        fr_uncorr_q[i] <= 1'b0;
      end
    end else if (pair_beat && (rd_beat_q == 8'd0)) begin
      fr_type_q[rd_frame] <= rd_type;
      fr_seq_q[rd_frame] <= rd_seq;
      fr_lfn_q[rd_frame] <= rd_data[SP0_LFN_LSB+:SP0_LFN_W];
      fr_lmask_q[rd_frame] <= rd_data[SP0_LMASK_LSB+:LINE_MASK_W];
      fr_uncorr_q[rd_frame] <= rd_uncorr;
    end else if (pair_beat && (rd_beat_q == 8'd1)) begin
      fr_poison_q[rd_frame] <= rd_data[SP1_POISON_LSB+:POISON_W];
    end
  end

  // The current image frame
  wire [SP0_TYPE_W-1:0] cur_type = fr_type_q[frame_q];
  wire cur_image = !fr_uncorr_q[frame_q] && (cur_type == PTYPE_IMAGE) && (fr_seq_q[frame_q] == image_seq_q);
  wire cur_packed = fr_lfn_q[frame_q][SP0_LFN_W-1];
  wire [LINE_MASK_W-1:0] cur_lmask = fr_lmask_q[frame_q];
  wire frame0_image = !fr_uncorr_q[0] && (fr_type_q[0] == PTYPE_IMAGE);

  // Units: a whole frame, or one packed line
  reg [POS_W:0] pos_q;
  reg [LFN_W-1:0] unit_lfn_q;
  reg [LINE_MASK_W-1:0] unit_lines_q;
  reg [LINE_W-1:0] unit_src_line_q;
  reg [POISON_W-1:0] unit_poison_q;
  reg [LINE_MASK_W-1:0] write_left_q;
  reg [LINE_W-1:0] write_line_q;
  reg lines_left_q;
  reg dec_valid_q;
  reg [LFN_W-1:0] dec_lfn_q;
  reg dec_install_q;
  reg [WAY_W-1:0] way_q;
  reg [LINE_MASK_W-1:0] old_vmask_q;
  reg [LINE_MASK_W-1:0] old_dmask_q;
  reg old_poison_q;
  reg [POISON_W-1:0] pmap_old_q;
  reg [DATA_W-1:0] line_beat_q;
  reg line_second_q;
  reg [5:0] writes_q;
  reg [LIST_W:0] release_index_q;

  wire [SET_IDX_W-1:0] unit_set = unit_lfn_q[SET_IDX_W-1:0];
  wire [CACHE_IDX_W-1:0] unit_frame = {unit_set, way_q};
  wire [DRAM_ADDR_W-1:0] unit_frame_addr = {reg_base_cache, 12'd0} +
      {{(DRAM_ADDR_W - CACHE_IDX_W - 12) {1'b0}}, unit_frame, 12'd0};
  wire [DRAM_ADDR_W-1:0] unit_pmap_addr = {reg_base_poison, 12'd0} +
      {{(DRAM_ADDR_W - CACHE_IDX_W - 4) {1'b0}}, unit_frame[CACHE_IDX_W-1:1], 5'd0};
  // The lowest line left and whether any is left are registered with the mask, because the line
  // goes straight to the DRAM request address
  wire [LINE_W-1:0] write_line = write_line_q;
  wire [LINE_W-1:0] write_src = cur_packed ? unit_src_line_q : write_line;
  wire unit_has_poison = (unit_poison_q != {POISON_W{1'b0}});
  wire [DRAM_ADDR_W-1:0] unit_seq_addr = {reg_base_seq, 12'd0} +
      {{(DRAM_ADDR_W - LFN_W - 3) {1'b0}}, unit_lfn_q[LFN_W-1:2], 5'd0};

  // Register the request addresses a cycle ahead
  // Their operands settle at least a cycle before each request state. Sums of their own keep the
  // adders behind registers, where synthesis would otherwise share one adder behind the state decode.
  reg [DRAM_ADDR_W-1:0] frame_addr_q;
  reg [DRAM_ADDR_W-1:0] pmap_addr_q;
  reg [DRAM_ADDR_W-1:0] seq_addr_q;

  always @(posedge clk) begin
    frame_addr_q <= unit_frame_addr;
    pmap_addr_q  <= unit_pmap_addr;
    seq_addr_q   <= unit_seq_addr;
  end

  // Ways handed out per set
  reg [WAY_W:0] set_fill_q[0:NUM_SETS-1];
  wire set_full = set_fill_q[unit_set][WAY_W];

  // Compare with the sequence number of the current home
  // The number is registered before the compare, to keep DRAM read data off the state.
  reg [SEQ_W-1:0] home_seq_q;
  wire [SEQ_W-1:0] home_seq = dmr_data[unit_lfn_q[1:0]*SEQ_W+:SEQ_W];
  wire home_older = (image_seq_q > home_seq_q);

  // Header of the current packed position
  wire [63:0] header = ram_rd_data[64*pos_q[1:0]+:64];

  // Requests offered last cycle and not taken
  reg nrd_held_q;
  reg map_held_q;
  reg dop_held_q;
  reg dmq_held_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nrd_held_q <= 1'b0;
      map_held_q <= 1'b0;
      dop_held_q <= 1'b0;
      dmq_held_q <= 1'b0;
    end else begin
      nrd_held_q <= nrd_valid && !nrd_ready;
      map_held_q <= map_valid && !map_ready;
      dop_held_q <= dop_valid && !dop_ready;
      dmq_held_q <= dmq_valid && !dmq_ready;
    end
  end

  // Channel outputs
  // A pending abort offers no new request, but one already offered stays with its fields until taken.
  assign nrd_valid = scan_issue || ((st_q == ST_PAIR_REQ) && !list_end && (!abort_q || nrd_held_q));
  assign nrd_pfa = (st_q == ST_SCAN) ? make_pfa(
      scan_die, walk_block_q[scan_die], walk_page_q[scan_die]
  ) : make_pfa(
      cur_die, cur_block, page_q
  );
  assign nrd_fmask = (st_q == ST_SCAN) ? 8'h01 : 8'hFF;
  reg [3:0] tag_die;
  always @(*) begin
    tag_die = 4'd0;
    tag_die[DIE_IDX_W-1:0] = (st_q == ST_SCAN) ? scan_die : cur_die;
  end
  assign nrd_tag = {NCLIENT_POWER, 1'b1, tag_die};

  wire decided = dec_valid_q && (dec_lfn_q == unit_lfn_q);
  assign map_valid = (st_q == ST_LOOKUP) && !decided && (!abort_q || map_held_q);
  assign map_code  = MOP_LOOKUP;
  assign map_lfn   = unit_lfn_q;
  assign map_tag   = {1'b1, {(TAG_W - 1) {1'b0}}};

  assign dop_valid = ((st_q == ST_PROBE) || (st_q == ST_RELOAD)) && (!abort_q || dop_held_q);
  assign dop_code  = (st_q == ST_PROBE) ? DOP_PROBE : DOP_RELOAD;
  assign dop_lfn   = unit_lfn_q;
  assign dop_way   = way_q;
  assign dop_mask  = old_vmask_q & ~old_dmask_q;
  assign dop_mask2 = old_dmask_q | unit_lines_q;
  assign dop_flags = (old_poison_q || unit_has_poison) ? (4'd1 << DFLAG_POISON) : {DFLAG_W{1'b0}};

  wire lines_left = lines_left_q;
  wire dmq_state = (st_q == ST_HOME_REQ) || (st_q == ST_PMAP_READ) || (st_q == ST_PMAP_WRITE) ||
      ((st_q == ST_LINE_REQ) && lines_left);
  assign dmq_valid = dmq_state && (!abort_q || dmq_held_q);
  assign dmq_write = (st_q != ST_PMAP_READ) && (st_q != ST_HOME_REQ);
  // A line sits inside its 4 KiB frame, so its offset is merged into the frame address, not added
  assign dmq_addr = (st_q == ST_LINE_REQ) ?
      frame_addr_q | {{(DRAM_ADDR_W - LINE_W - 6) {1'b0}}, write_line, 6'd0} :
      (st_q == ST_HOME_REQ) ? seq_addr_q : pmap_addr_q;
  assign dmq_len = (st_q == ST_LINE_REQ) ? 4'd1 : 4'd0;
  assign dmq_tag = {1'b1, {(TAG_W - 1) {1'b0}}};

  wire [POISON_W-1:0] pmap_new = pmap_old_q | unit_poison_q;
  assign dmw_valid = (st_q == ST_PMAP_DATA) || (st_q == ST_LINE_SEND);
  assign dmw_data = (st_q == ST_PMAP_DATA) ? {pmap_new, pmap_new} : line_beat_q;
  assign dmw_strb = (st_q == ST_PMAP_DATA) ? (unit_frame[0] ? 32'hFFFF_0000 : 32'h0000_FFFF) :
      {STRB_W{1'b1}};
  assign dmw_last = (st_q == ST_PMAP_DATA) || line_second_q;

  assign ram_rd_en = (st_q == ST_HDR_READ) || (st_q == ST_LINE_READ);
  assign ram_rd_addr = (st_q == ST_HDR_READ) ?
      {frame_q, HDR_FIRST_BEAT[BEAT_IDX_W-1:0] + {3'd0, pos_q[5:2]}} :
      {frame_q, write_src, line_second_q};

  // Space the releases, because the wrapper queues them without a ready
  reg [4:0] release_gap_q;
  wire release_slot = (release_gap_q == 5'd0);
  assign release_valid = (st_q == ST_RELEASE) && release_slot && !list_keep_q[release_index_q[LIST_W-1:0]] &&
      (release_index_q != list_count_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_gap_q <= 5'd0;
    end else if (release_valid) begin
      release_gap_q <= 5'd31;
    end else if (!release_slot) begin
      release_gap_q <= release_gap_q - 5'd1;
    end
  end
  assign release_block = list_block_q[release_index_q[LIST_W-1:0]];

  wire nrd_fire = nrd_valid && nrd_ready;
  wire map_fire = map_valid && map_ready;
  wire dop_fire = dop_valid && dop_ready;
  wire dmq_fire = dmq_valid && dmq_ready;
  wire dmw_fire = dmw_valid && dmw_ready;

  // Stop at an abort once no request is offered and every write has sent its last beat
  wire beats_owed = (st_q == ST_PMAP_DATA) || (st_q == ST_LINE_READ) || (st_q == ST_LINE_TAKE) ||
      (st_q == ST_LINE_SEND);
  wire abort_go = abort_q && (st_q != ST_IDLE) && !beats_owed && !nrd_valid && !map_valid && !dop_valid &&
      !dmq_valid;

  // Finish a unit and move to the next position or frame
  wire [POS_W:0] packed_count = {1'b0, pos_q[POS_W-1:0]} + 1'b1;
  wire packed_more = cur_packed && (cur_lmask[packed_count[POS_W-1:0]]) && !packed_count[POS_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_q <= ST_IDLE;
      abort_q <= 1'b0;
      error_q <= 1'b0;
      seq_max_q <= {SEQ_W{1'b0}};
      done_q <= 1'b0;
      list_index_q <= {(LIST_W + 1) {1'b0}};
      page_q <= {PAGE_IDX_W{1'b0}};
      packets_q <= 4'd0;
      frame_q <= {FRAME_IDX_W{1'b0}};
      found_q <= {SP0_LFN_W{1'b0}};
      pos_q <= {(POS_W + 1) {1'b0}};
      unit_lfn_q <= {LFN_W{1'b0}};
      unit_lines_q <= {LINE_MASK_W{1'b0}};
      unit_src_line_q <= {LINE_W{1'b0}};
      unit_poison_q <= {POISON_W{1'b0}};
      write_left_q <= {LINE_MASK_W{1'b0}};
      write_line_q <= {LINE_W{1'b0}};
      lines_left_q <= 1'b0;
      dec_valid_q <= 1'b0;
      dec_lfn_q <= {LFN_W{1'b0}};
      dec_install_q <= 1'b0;
      way_q <= {WAY_W{1'b0}};
      old_vmask_q <= {LINE_MASK_W{1'b0}};
      old_dmask_q <= {LINE_MASK_W{1'b0}};
      old_poison_q <= 1'b0;
      home_seq_q <= {SEQ_W{1'b0}};
      pmap_old_q <= {POISON_W{1'b0}};
      line_beat_q <= {DATA_W{1'b0}};
      line_second_q <= 1'b0;
      writes_q <= 6'd0;
      release_index_q <= {(LIST_W + 1) {1'b0}};
      for (i = 0; i < LIST_MAX; i = i + 1) begin
        list_keep_q[i] <= 1'b0;
      end
      for (i = 0; i < NUM_SETS; i = i + 1) begin
        set_fill_q[i] <= {(WAY_W + 1) {1'b0}};
      end
    end else begin
      done_q   <= 1'b0;
      writes_q <= writes_q + {5'd0, dmq_fire && dmq_write} - {5'd0, dmb_valid};

      // Track the largest sequence number seen
      if (scan_back && scan_drain_q && (scan_seq_q > seq_max_q)) begin
        seq_max_q <= scan_seq_q;
      end

      if (st_q == ST_IDLE) begin
        abort_q <= 1'b0;
      end else if (rcv_abort) begin
        abort_q <= 1'b1;
      end

      if (abort_go) begin
        st_q <= ST_ABORT;
      end else begin
        case (st_q)
          ST_IDLE: begin
            if (rcv_start) begin
              st_q <= ST_SCAN;
              error_q <= 1'b0;
              seq_max_q <= {SEQ_W{1'b0}};
              dec_valid_q <= 1'b0;
              found_q <= {SP0_LFN_W{1'b0}};
              for (i = 0; i < LIST_MAX; i = i + 1) begin
                list_keep_q[i] <= 1'b0;
              end
              for (i = 0; i < NUM_SETS; i = i + 1) begin
                set_fill_q[i] <= {(WAY_W + 1) {1'b0}};
              end
            end
          end

          // Scan until every die has walked its blocks
          ST_SCAN: begin
            if (walk_all_done && !scan_back) begin
              list_index_q <= {(LIST_W + 1) {1'b0}};
              page_q <= {PAGE_IDX_W{1'b0}};
              st_q <= commit_found_q ? ST_PAIR_REQ : ST_RELEASE;
              release_index_q <= {(LIST_W + 1) {1'b0}};
              if (list_over_q) begin
                error_q <= 1'b1;
              end
            end
          end

          // Read a whole page pair of a drain block
          ST_PAIR_REQ: begin
            if (list_end) begin
              st_q <= ST_DRAIN_WRITES;
              if (found_q != image_frames_q) begin
                error_q <= 1'b1;
              end
            end else if (nrd_fire) begin
              packets_q <= 4'd0;
              st_q <= ST_PAIR_WAIT;
            end
          end
          ST_PAIR_WAIT: begin
            if (rd_valid && rd_last) begin
              packets_q <= packets_q + 4'd1;
              if (packets_q == 4'd7) begin
                frame_q <= {FRAME_IDX_W{1'b0}};
                st_q <= ST_FRAME;
              end
            end
          end

          // Start the units of one frame
          ST_FRAME: begin
            if (frame_q == 3'd0 && !frame0_image) begin
              // The block ends at its first page pair that holds no image
              list_index_q <= list_index_q + 1'b1;
              page_q <= {PAGE_IDX_W{1'b0}};
              st_q <= ST_PAIR_REQ;
            end else if (!cur_image) begin
              st_q <= ST_UNIT_END;
              if ((cur_type == PTYPE_IMAGE) && fr_uncorr_q[frame_q]) begin
                error_q <= 1'b1;
              end
            end else begin
              list_keep_q[list_index_q[LIST_W-1:0]] <= 1'b1;
              found_q <= found_q + 1'b1;
              pos_q <= {(POS_W + 1) {1'b0}};
              if (cur_packed) begin
                st_q <= ST_HDR_READ;
              end else begin
                unit_lfn_q <= fr_lfn_q[frame_q][LFN_W-1:0];
                unit_lines_q <= cur_lmask;
                write_left_q <= cur_lmask;
                write_line_q <= lowest_line(cur_lmask);
                lines_left_q <= (cur_lmask != {LINE_MASK_W{1'b0}});
                unit_poison_q <= fr_poison_q[frame_q] & beat_mask(cur_lmask);
                st_q <= ST_LOOKUP;
              end
            end
          end
          ST_HDR_READ: begin
            st_q <= ST_HDR_TAKE;
          end
          ST_HDR_TAKE: begin
            unit_lfn_q <= header[LFN_W-1:0];
            unit_lines_q <= 64'd1 << header[32+:LINE_W];
            write_left_q <= 64'd1 << header[32+:LINE_W];
            write_line_q <= header[32+:LINE_W];
            lines_left_q <= 1'b1;
            unit_src_line_q <= pos_q[LINE_W-1:0];
            unit_poison_q <= {{(POISON_W - 2) {1'b0}}, fr_poison_q[frame_q][{pos_q[LINE_W-1:0], 1'b0}+:2]} <<
                {header[32+:LINE_W], 1'b0};
            st_q <= ST_LOOKUP;
          end

          // Decide once per frame: unmapped, or the image is newer than the home
          ST_LOOKUP: begin
            if (decided) begin
              st_q <= dec_install_q ? ST_PROBE : ST_UNIT_END;
            end else if (map_fire) begin
              st_q <= ST_LOOKUP_WAIT;
            end
          end
          ST_LOOKUP_WAIT: begin
            if (map_rsp_valid) begin
              if (map_rsp_mapped) begin
                st_q <= ST_HOME_REQ;
              end else begin
                dec_valid_q <= 1'b1;
                dec_lfn_q <= unit_lfn_q;
                dec_install_q <= 1'b1;
                st_q <= ST_PROBE;
              end
            end
          end

          // Read the home's entry in the sequence table
          ST_HOME_REQ: begin
            if (dmq_fire) begin
              st_q <= ST_HOME_WAIT;
            end
          end
          ST_HOME_WAIT: begin
            if (dmr_valid) begin
              home_seq_q <= home_seq;
              st_q <= ST_HOME_CHECK;
            end
          end
          ST_HOME_CHECK: begin
            st_q <= home_older ? ST_PROBE : ST_UNIT_END;
            dec_valid_q <= 1'b1;
            dec_lfn_q <= unit_lfn_q;
            dec_install_q <= home_older;
          end

          // Find or choose the way
          ST_PROBE: begin
            if (dop_fire) begin
              st_q <= ST_PROBE_WAIT;
            end
          end
          ST_PROBE_WAIT: begin
            if (rsp_valid) begin
              if (rsp_code == DRSP_REFUSED) begin
                st_q <= ST_PROBE;
              end else if (rsp_code == DRSP_DONE) begin
                way_q <= rsp_way;
                old_vmask_q <= rsp_vmask;
                old_dmask_q <= rsp_dmask;
                old_poison_q <= rsp_flags[WFLAG_POISON];
                st_q <= ST_RELOAD;
              end else if (set_full) begin
                error_q <= 1'b1;
                st_q <= ST_UNIT_END;
              end else begin
                way_q <= set_fill_q[unit_set][WAY_W-1:0];
                set_fill_q[unit_set] <= set_fill_q[unit_set] + 1'b1;
                old_vmask_q <= {LINE_MASK_W{1'b0}};
                old_dmask_q <= {LINE_MASK_W{1'b0}};
                old_poison_q <= 1'b0;
                st_q <= ST_RELOAD;
              end
            end
          end
          ST_RELOAD: begin
            if (dop_fire) begin
              st_q <= ST_RELOAD_WAIT;
            end
          end
          ST_RELOAD_WAIT: begin
            if (rsp_valid) begin
              pmap_old_q <= {POISON_W{1'b0}};
              if (rsp_code == DRSP_REFUSED) begin
                st_q <= ST_RELOAD;
              end else if (old_poison_q && unit_has_poison) begin
                st_q <= ST_PMAP_READ;
              end else if (unit_has_poison) begin
                st_q <= ST_PMAP_WRITE;
              end else begin
                st_q <= ST_LINE_REQ;
              end
            end
          end

          // Merge the poison map entry
          ST_PMAP_READ: begin
            if (dmq_fire) begin
              st_q <= ST_PMAP_WAIT;
            end
          end
          ST_PMAP_WAIT: begin
            if (dmr_valid) begin
              pmap_old_q <= unit_frame[0] ? dmr_data[POISON_W+:POISON_W] : dmr_data[0+:POISON_W];
              st_q <= ST_PMAP_WRITE;
            end
          end
          ST_PMAP_WRITE: begin
            if (dmq_fire) begin
              st_q <= ST_PMAP_DATA;
            end
          end
          ST_PMAP_DATA: begin
            if (dmw_fire) begin
              st_q <= ST_LINE_REQ;
            end
          end

          // Write the lines into the cache frame
          ST_LINE_REQ: begin
            if (!lines_left_q) begin
              st_q <= ST_UNIT_END;
            end else if (dmq_fire) begin
              line_second_q <= 1'b0;
              st_q <= ST_LINE_READ;
            end
          end
          ST_LINE_READ: begin
            st_q <= ST_LINE_TAKE;
          end
          ST_LINE_TAKE: begin
            line_beat_q <= ram_rd_data;
            st_q <= ST_LINE_SEND;
          end
          ST_LINE_SEND: begin
            if (dmw_fire) begin
              if (line_second_q) begin
                line_second_q <= 1'b0;
                write_left_q <= write_left_q & ~(64'd1 << write_line);
                write_line_q <= lowest_line(write_left_q & ~(64'd1 << write_line));
                lines_left_q <= ((write_left_q & ~(64'd1 << write_line)) != {LINE_MASK_W{1'b0}});
                st_q <= ST_LINE_REQ;
              end else begin
                line_second_q <= 1'b1;
                st_q <= ST_LINE_READ;
              end
            end
          end

          // Go to the next packed position, frame or page pair
          ST_UNIT_END: begin
            if (cur_image && packed_more) begin
              pos_q <= packed_count;
              st_q  <= ST_HDR_READ;
            end else if (frame_q != 3'd7) begin
              frame_q <= frame_q + 1'b1;
              st_q <= ST_FRAME;
            end else if (page_q == LAST_PAGE) begin
              list_index_q <= list_index_q + 1'b1;
              page_q <= {PAGE_IDX_W{1'b0}};
              st_q <= ST_PAIR_REQ;
            end else begin
              page_q <= page_q + 1'b1;
              st_q   <= ST_PAIR_REQ;
            end
          end

          // Let every DRAM write complete
          ST_DRAIN_WRITES: begin
            if (writes_q == 6'd0) begin
              release_index_q <= {(LIST_W + 1) {1'b0}};
              st_q <= ST_RELEASE;
            end
          end

          // Release the drain blocks of older or unfinished images
          ST_RELEASE: begin
            if (release_index_q == list_count_q) begin
              st_q <= ST_FINISH;
            end else if (release_slot) begin
              release_index_q <= release_index_q + 1'b1;
            end
          end
          ST_FINISH: begin
            done_q <= 1'b1;
            st_q   <= ST_IDLE;
          end
          default: begin
            st_q <= ST_ABORT;
          end
        endcase
      end

      // Keep the block of the newest commit record
      if ((st_q == ST_SCAN) && walk_all_done && !scan_back) begin
        for (i = 0; i < LIST_MAX; i = i + 1) begin
          if (commit_found_q && (list_block_q[i] == commit_block_q)) begin
            list_keep_q[i] <= 1'b1;
          end
        end
      end
    end
  end

  wire unused_reload = &{1'b0, map_rsp_pfa, cur_block_id, rd_tag[NTAG_W-1:4], pos_q[POS_W], header[63:38], header[31:LFN_W]};

endmodule
