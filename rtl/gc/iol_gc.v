// Garbage collector

module iol_gc (
    clk,
    rst_n,
    // control
    reg_gc_enable,
    reg_gc_policy,
    reg_base_p2l,
    pwr_stop,
    blk_gc_need,
    blk_gc_room,
    blk_gc_slot,
    // victims
    gc_vic_valid,
    blk_gc_vic_ready,
    gc_vic_die,
    gc_vic_policy,
    blk_gc_vic_rsp_valid,
    blk_gc_vic_rsp_ok,
    blk_gc_vic_rsp_pfa,
    gc_vic_done_valid,
    gc_vic_done_pfa,
    // DRAM client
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
    // mapping
    gc_map_valid,
    map_gc_ready,
    gc_map_code,
    gc_map_lfn,
    gc_map_pfa,
    gc_map_old,
    gc_map_mapped,
    gc_map_seq,
    gc_map_tag,
    map_gc_rsp_valid,
    map_gc_rsp_tag,
    map_gc_rsp_mapped,
    map_gc_rsp_pfa,
    map_gc_rsp_ok,
    // directory
    gc_dop_valid,
    gc_dop_ready,
    gc_dop_code,
    gc_dop_lfn,
    gc_dop_way,
    gc_dop_mask,
    gc_dop_mask2,
    gc_dop_flags,
    dir_gc_rsp_valid,
    dir_gc_rsp_code,
    dir_gc_rsp_way,
    dir_gc_rsp_lfn,
    dir_gc_rsp_vmask,
    dir_gc_rsp_dmask,
    dir_gc_rsp_flags,
    // page writer
    gc_job_valid,
    pgw_gc_job_ready,
    gc_job_lfn,
    gc_job_way,
    gc_job_vmask,
    gc_job_clean,
    gc_job_poison,
    gc_job_src_valid,
    gc_job_src_pfa,
    gc_job_seq_valid,
    gc_job_seq,
    gc_job_die,
    pgw_gc_done_valid,
    pgw_gc_done_lfn,
    pgw_gc_done_ok,
    // NAND reads
    gc_nrd_valid,
    sch_gc_nrd_ready,
    gc_nrd_pfa,
    gc_nrd_fmask,
    gc_nrd_host,
    gc_nrd_tag,
    sch_gc_rd_valid,
    gc_rd_ready,
    sch_gc_rd_data,
    sch_gc_rd_last,
    sch_gc_rd_user
);

  parameter NUM_DIES = 16;
  parameter PAGES = 2048;
  parameter LOGICAL_FRAMES = 472446402;
  parameter VICTIMS = 4;
  parameter PAIRS = 4;
  parameter FRAMES = 32;

  `include "iol_defs.vh"
  `include "iol_nand.vh"

  localparam BASE_W = DRAM_ADDR_W - 12;

  input clk;
  input rst_n;

  input reg_gc_enable;
  input reg_gc_policy;
  input [BASE_W-1:0] reg_base_p2l;
  input pwr_stop;
  input [NUM_DIES-1:0] blk_gc_need;
  input [NUM_DIES-1:0] blk_gc_room;
  input [NUM_DIES-1:0] blk_gc_slot;

  output gc_vic_valid;
  input blk_gc_vic_ready;
  output [DIE_W-1:0] gc_vic_die;
  output gc_vic_policy;
  input blk_gc_vic_rsp_valid;
  input blk_gc_vic_rsp_ok;
  input [PFA_W-1:0] blk_gc_vic_rsp_pfa;
  output gc_vic_done_valid;
  output [PFA_W-1:0] gc_vic_done_pfa;

  output gc_dmq_valid;
  input drm_gc_dmq_ready;
  output gc_dmq_write;
  output [DRAM_ADDR_W-1:0] gc_dmq_addr;
  output [DLEN_W-1:0] gc_dmq_len;
  output [TAG_W-1:0] gc_dmq_tag;
  output gc_dmw_valid;
  input drm_gc_dmw_ready;
  output [DATA_W-1:0] gc_dmw_data;
  output [STRB_W-1:0] gc_dmw_strb;
  output gc_dmw_last;
  input drm_gc_dmr_valid;
  input [DATA_W-1:0] drm_gc_dmr_data;
  input drm_gc_dmr_last;
  input [TAG_W-1:0] drm_gc_dmr_tag;
  input drm_gc_dmb_valid;
  input [TAG_W-1:0] drm_gc_dmb_tag;

  output gc_map_valid;
  input map_gc_ready;
  output [MOP_W-1:0] gc_map_code;
  output [LFN_W-1:0] gc_map_lfn;
  output [PFA_W-1:0] gc_map_pfa;
  output [PFA_W-1:0] gc_map_old;
  output gc_map_mapped;
  output [SEQ_W-1:0] gc_map_seq;
  output [TAG_W-1:0] gc_map_tag;
  input map_gc_rsp_valid;
  input [TAG_W-1:0] map_gc_rsp_tag;
  input map_gc_rsp_mapped;
  input [PFA_W-1:0] map_gc_rsp_pfa;
  input map_gc_rsp_ok;

  output gc_dop_valid;
  input gc_dop_ready;
  output [DOP_W-1:0] gc_dop_code;
  output [LFN_W-1:0] gc_dop_lfn;
  output [WAY_W-1:0] gc_dop_way;
  output [LINE_MASK_W-1:0] gc_dop_mask;
  output [LINE_MASK_W-1:0] gc_dop_mask2;
  output [DFLAG_W-1:0] gc_dop_flags;
  input dir_gc_rsp_valid;
  input [DRSP_W-1:0] dir_gc_rsp_code;
  input [WAY_W-1:0] dir_gc_rsp_way;
  input [LFN_W-1:0] dir_gc_rsp_lfn;
  input [LINE_MASK_W-1:0] dir_gc_rsp_vmask;
  input [LINE_MASK_W-1:0] dir_gc_rsp_dmask;
  input [WFLAG_W-1:0] dir_gc_rsp_flags;

  output gc_job_valid;
  input pgw_gc_job_ready;
  output [LFN_W-1:0] gc_job_lfn;
  output [WAY_W-1:0] gc_job_way;
  output [LINE_MASK_W-1:0] gc_job_vmask;
  output gc_job_clean;
  output gc_job_poison;
  output gc_job_src_valid;
  output [PFA_W-1:0] gc_job_src_pfa;
  output gc_job_seq_valid;
  output [SEQ_W-1:0] gc_job_seq;
  output [DIE_W-1:0] gc_job_die;
  input pgw_gc_done_valid;
  input [LFN_W-1:0] pgw_gc_done_lfn;
  input pgw_gc_done_ok;

  output gc_nrd_valid;
  input sch_gc_nrd_ready;
  output [PFA_W-1:0] gc_nrd_pfa;
  output [FRAMES_PER_PAIR-1:0] gc_nrd_fmask;
  output gc_nrd_host;
  output [NTAG_W-1:0] gc_nrd_tag;
  input sch_gc_rd_valid;
  output gc_rd_ready;
  input [DATA_W-1:0] sch_gc_rd_data;
  input sch_gc_rd_last;
  input [NRD_USER_W-1:0] sch_gc_rd_user;

  localparam VICTIM_W = (VICTIMS > 1) ? $clog2(VICTIMS) : 1;
  localparam PAIR_W = (PAIRS > 1) ? $clog2(PAIRS) : 1;
  localparam FRAME_W = (FRAMES > 1) ? $clog2(FRAMES) : 1;
  localparam MAP_CLIENTS = PAIRS + FRAMES;
  localparam MAP_CLIENT_W = $clog2(MAP_CLIENTS);
  localparam PKT_IDX_W = 8;
  localparam [CRC_W-1:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam DOP_QUEUE_DEPTH = 4;

  integer p;
  integer k;
  genvar gp;
  genvar gf;

  // Pair and frame context signals
  wire [PAIRS-1:0] pair_busy;
  wire [VICTIM_W-1:0] pair_victim[0:PAIRS-1];
  wire [PFA_W-1:0] pair_pfa[0:PAIRS-1];
  wire [PAIRS-1:0] pair_dmq_req;
  wire [PAIRS-1:0] pair_map_req;
  wire [MOP_W-1:0] pair_map_code[0:PAIRS-1];
  wire [LFN_W-1:0] pair_map_lfn[0:PAIRS-1];
  wire [PFA_W-1:0] pair_map_pfa[0:PAIRS-1];
  wire [PAIRS-1:0] pair_nrd_req;
  wire [FRAMES_PER_PAIR-1:0] pair_nrd_fmask[0:PAIRS-1];
  wire [PAIRS-1:0] pair_emit_req;
  wire [LFN_W-1:0] pair_emit_lfn[0:PAIRS-1];
  wire [PFA_W-1:0] pair_emit_pfa[0:PAIRS-1];
  wire [SEQ_W-1:0] pair_emit_seq[0:PAIRS-1];
  wire [PAIRS-1:0] pair_emit_seq_good;

  wire [FRAMES-1:0] frame_busy;
  wire [FRAMES-1:0] frame_early;
  wire [VICTIM_W-1:0] frame_victim[0:FRAMES-1];
  wire [LFN_W-1:0] frame_lfn[0:FRAMES-1];
  wire [FRAMES-1:0] frame_dop_req;
  wire [DOP_W-1:0] frame_dop_code[0:FRAMES-1];
  wire [WAY_W-1:0] frame_dop_way[0:FRAMES-1];
  wire [DFLAG_W-1:0] frame_dop_flags[0:FRAMES-1];
  wire [FRAMES-1:0] frame_map_req;
  wire [MOP_W-1:0] frame_map_code[0:FRAMES-1];
  wire [PFA_W-1:0] frame_map_pfa[0:FRAMES-1];
  wire [FRAMES-1:0] frame_job_req;
  wire [WAY_W-1:0] frame_job_way[0:FRAMES-1];
  wire [LINE_MASK_W-1:0] frame_job_vmask[0:FRAMES-1];
  wire [FRAMES-1:0] frame_job_clean;
  wire [FRAMES-1:0] frame_job_poison;
  wire [FRAMES-1:0] frame_job_seq_valid;
  wire [SEQ_W-1:0] frame_job_seq[0:FRAMES-1];
  wire [PFA_W-1:0] frame_job_src_pfa[0:FRAMES-1];

  // Collect what each victim still has in flight
  reg [VICTIMS-1:0] victim_in_flight;

  always @(*) begin
    victim_in_flight = {VICTIMS{1'b0}};
    for (p = 0; p < PAIRS; p = p + 1) begin
      if (pair_busy[p]) begin
        victim_in_flight[pair_victim[p]] = 1'b1;
      end
    end
    for (k = 0; k < FRAMES; k = k + 1) begin
      if (frame_busy[k]) begin
        victim_in_flight[frame_victim[k]] = 1'b1;
      end
    end
  end

  // Hand each page pair of a scanning victim to a free pair context
  reg pair_free_any;
  reg [PAIR_W-1:0] pair_free;

  always @(*) begin
    pair_free_any = 1'b0;
    pair_free = {PAIR_W{1'b0}};
    for (p = PAIRS - 1; p >= 0; p = p - 1) begin
      if (!pair_busy[p]) begin
        pair_free_any = 1'b1;
        pair_free = p[PAIR_W-1:0];
      end
    end
  end

  wire scan_start;
  wire [VICTIMS-1:0] victim_scanning;
  wire [VICTIMS-1:0] victim_room;
  wire [VICTIM_W-1:0] scan_victim;
  wire [PFA_W-1:0] scan_pfa;

  iol_gc_victim #(
      .NUM_DIES(NUM_DIES),
      .PAGES(PAGES),
      .VICTIMS(VICTIMS)
  ) u_victim (
      .clk(clk),
      .rst_n(rst_n),
      .reg_gc_enable(reg_gc_enable),
      .reg_gc_policy(reg_gc_policy),
      .pwr_stop(pwr_stop),
      .blk_gc_need(blk_gc_need),
      .blk_gc_room(blk_gc_room),
      .blk_gc_slot(blk_gc_slot),
      .gc_vic_valid(gc_vic_valid),
      .blk_gc_vic_ready(blk_gc_vic_ready),
      .gc_vic_die(gc_vic_die),
      .gc_vic_policy(gc_vic_policy),
      .blk_gc_vic_rsp_valid(blk_gc_vic_rsp_valid),
      .blk_gc_vic_rsp_ok(blk_gc_vic_rsp_ok),
      .blk_gc_vic_rsp_pfa(blk_gc_vic_rsp_pfa),
      .gc_vic_done_valid(gc_vic_done_valid),
      .gc_vic_done_pfa(gc_vic_done_pfa),
      .victim_in_flight(victim_in_flight),
      .victim_scanning(victim_scanning),
      .victim_room(victim_room),
      .pair_free_any(pair_free_any),
      .scan_start(scan_start),
      .scan_victim(scan_victim),
      .scan_pfa(scan_pfa)
  );

  // Hand emitted frames to free frame contexts, one LFN at a time
  wire [PAIRS-1:0] emit_pick;
  reg [PAIR_W-1:0] emit_pair;
  reg frame_free_any;
  reg [FRAME_W-1:0] frame_free;
  reg emit_duplicate;

  always @(*) begin
    emit_pair = {PAIR_W{1'b0}};
    for (p = 0; p < PAIRS; p = p + 1) begin
      if (emit_pick[p]) begin
        emit_pair = p[PAIR_W-1:0];
      end
    end
  end

  always @(*) begin
    frame_free_any = 1'b0;
    frame_free = {FRAME_W{1'b0}};
    emit_duplicate = 1'b0;
    for (k = FRAMES - 1; k >= 0; k = k - 1) begin
      if (!frame_busy[k]) begin
        frame_free_any = 1'b1;
        frame_free = k[FRAME_W-1:0];
      end else if (frame_lfn[k] == pair_emit_lfn[emit_pair]) begin
        emit_duplicate = 1'b1;
      end
    end
  end

  wire emit_go = (|pair_emit_req) && frame_free_any && !emit_duplicate;
  wire [PAIRS-1:0] pair_emit_grant = emit_pick & {PAIRS{emit_go}};

  iol_rr_arb #(
      .N(PAIRS)
  ) u_emit_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(pair_emit_req),
      .advance(emit_go),
      .grant(emit_pick)
  );

  // DRAM reads of P2L beats
  wire [PAIRS-1:0] dmq_pick;
  reg dmq_valid_q;
  reg [DRAM_ADDR_W-1:0] dmq_addr_q;
  reg [PAIR_W-1:0] dmq_pair_q;
  wire dmq_load = (|pair_dmq_req) && (!dmq_valid_q || drm_gc_dmq_ready);
  wire [PAIRS-1:0] pair_dmq_grant = dmq_pick & {PAIRS{dmq_load}};
  reg [PAIR_W-1:0] dmq_pair;

  iol_rr_arb #(
      .N(PAIRS)
  ) u_dmq_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(pair_dmq_req),
      .advance(dmq_load),
      .grant(dmq_pick)
  );

  always @(*) begin
    dmq_pair = {PAIR_W{1'b0}};
    for (p = 0; p < PAIRS; p = p + 1) begin
      if (dmq_pick[p]) begin
        dmq_pair = p[PAIR_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dmq_valid_q <= 1'b0;
    end else if (!dmq_valid_q || drm_gc_dmq_ready) begin
      dmq_valid_q <= |pair_dmq_req;
    end
  end

  // Add the P2L base as the request is loaded. The base is fixed from reset on, so taking
  // it a cycle early changes no address.
  always @(posedge clk) begin
    if (dmq_load) begin
      dmq_addr_q <= {reg_base_p2l, 12'd0} +
          {{(DRAM_ADDR_W - PFA_W - 2) {1'b0}}, pair_pfa[dmq_pair][PFA_W-1:FRAME_IDX_W], 5'd0};
      dmq_pair_q <= dmq_pair;
    end
  end

  assign gc_dmq_valid = dmq_valid_q;
  assign gc_dmq_write = 1'b0;
  assign gc_dmq_addr  = dmq_addr_q;
  assign gc_dmq_len   = {DLEN_W{1'b0}};
  assign gc_dmq_tag   = {{(TAG_W - PAIR_W) {1'b0}}, dmq_pair_q};

  // The collector only reads DRAM
  assign gc_dmw_valid = 1'b0;
  assign gc_dmw_data  = {DATA_W{1'b0}};
  assign gc_dmw_strb  = {STRB_W{1'b0}};
  assign gc_dmw_last  = 1'b0;

  // Mapping port, pairs first in the tag space, then frames
  wire [MAP_CLIENTS-1:0] map_request = {frame_map_req, pair_map_req};
  wire [MAP_CLIENTS-1:0] map_pick;
  reg map_valid_q;
  reg [MOP_W-1:0] map_code_q;
  reg [LFN_W-1:0] map_lfn_q;
  reg [PFA_W-1:0] map_pfa_q;
  reg [TAG_W-1:0] map_tag_q;
  wire map_load = (|map_request) && (!map_valid_q || map_gc_ready);
  wire [MAP_CLIENTS-1:0] map_grant = map_pick & {MAP_CLIENTS{map_load}};
  reg [MOP_W-1:0] map_code_pick;
  reg [LFN_W-1:0] map_lfn_pick;
  reg [PFA_W-1:0] map_pfa_pick;
  reg [MAP_CLIENT_W-1:0] map_client_pick;

  iol_rr_arb #(
      .N(MAP_CLIENTS)
  ) u_map_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(map_request),
      .advance(map_load),
      .grant(map_pick)
  );

  always @(*) begin
    map_code_pick = {MOP_W{1'b0}};
    map_lfn_pick = {LFN_W{1'b0}};
    map_pfa_pick = {PFA_W{1'b0}};
    map_client_pick = {MAP_CLIENT_W{1'b0}};
    for (p = 0; p < PAIRS; p = p + 1) begin
      if (map_pick[p]) begin
        map_code_pick = pair_map_code[p];
        map_lfn_pick = pair_map_lfn[p];
        map_pfa_pick = pair_map_pfa[p];
        map_client_pick = p[MAP_CLIENT_W-1:0];
      end
    end
    for (k = 0; k < FRAMES; k = k + 1) begin
      if (map_pick[PAIRS+k]) begin
        map_code_pick = frame_map_code[k];
        map_lfn_pick = frame_lfn[k];
        map_pfa_pick = frame_map_pfa[k];
        map_client_pick = PAIRS[MAP_CLIENT_W-1:0] + k[MAP_CLIENT_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_valid_q <= 1'b0;
    end else if (!map_valid_q || map_gc_ready) begin
      map_valid_q <= |map_request;
    end
  end

  always @(posedge clk) begin
    if (map_load) begin
      map_code_q <= map_code_pick;
      map_lfn_q  <= map_lfn_pick;
      map_pfa_q  <= map_pfa_pick;
      map_tag_q  <= {{(TAG_W - MAP_CLIENT_W) {1'b0}}, map_client_pick};
    end
  end

  assign gc_map_valid = map_valid_q;
  assign gc_map_code = map_code_q;
  assign gc_map_lfn = map_lfn_q;
  assign gc_map_pfa = map_pfa_q;
  assign gc_map_old = {PFA_W{1'b0}};
  assign gc_map_mapped = 1'b0;
  assign gc_map_seq = {SEQ_W{1'b0}};
  assign gc_map_tag = map_tag_q;

  // Directory port, with the requester of each response kept in order
  wire [FRAMES-1:0] dop_pick;
  reg dop_valid_q;
  reg [DOP_W-1:0] dop_code_q;
  reg [LFN_W-1:0] dop_lfn_q;
  reg [WAY_W-1:0] dop_way_q;
  reg [DFLAG_W-1:0] dop_flags_q;
  reg [FRAME_W-1:0] dop_frame_q;
  wire dop_queue_ready;
  wire dop_queue_valid;
  wire [FRAME_W-1:0] dop_queue_frame;
  wire [$clog2(DOP_QUEUE_DEPTH+1)-1:0] dop_queue_count;
  // Keep room in the requester queue for the operation held in the output register
  wire dop_room = dop_queue_count < DOP_QUEUE_DEPTH - 1;
  wire dop_load = (|frame_dop_req) && dop_room && (!dop_valid_q || gc_dop_ready);
  wire [FRAMES-1:0] frame_dop_grant = dop_pick & {FRAMES{dop_load}};
  reg [FRAME_W-1:0] dop_frame;

  iol_rr_arb #(
      .N(FRAMES)
  ) u_dop_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(frame_dop_req),
      .advance(dop_load),
      .grant(dop_pick)
  );

  always @(*) begin
    dop_frame = {FRAME_W{1'b0}};
    for (k = 0; k < FRAMES; k = k + 1) begin
      if (dop_pick[k]) begin
        dop_frame = k[FRAME_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dop_valid_q <= 1'b0;
    end else if (!dop_valid_q || gc_dop_ready) begin
      dop_valid_q <= (|frame_dop_req) && dop_room;
    end
  end

  always @(posedge clk) begin
    if (dop_load) begin
      dop_code_q  <= frame_dop_code[dop_frame];
      dop_lfn_q   <= frame_lfn[dop_frame];
      dop_way_q   <= frame_dop_way[dop_frame];
      dop_flags_q <= frame_dop_flags[dop_frame];
      dop_frame_q <= dop_frame;
    end
  end

  assign gc_dop_valid = dop_valid_q;
  assign gc_dop_code  = dop_code_q;
  assign gc_dop_lfn   = dop_lfn_q;
  assign gc_dop_way   = dop_way_q;
  assign gc_dop_mask  = {LINE_MASK_W{1'b0}};
  assign gc_dop_mask2 = {LINE_MASK_W{1'b0}};
  assign gc_dop_flags = dop_flags_q;

  iol_fifo #(
      .WIDTH(FRAME_W),
      .DEPTH(DOP_QUEUE_DEPTH)
  ) u_dop_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(gc_dop_valid && gc_dop_ready),
      .in_ready(dop_queue_ready),
      .in_data(dop_frame_q),
      .out_valid(dop_queue_valid),
      .out_ready(dir_gc_rsp_valid),
      .out_data(dop_queue_frame),
      .count(dop_queue_count)
  );

  // Page writer jobs go out in bursts of one page pair per victim, because the
  // page writer closes its GC page pair when a job for another die arrives
  localparam BURST_W = FRAME_IDX_W + 1;
  localparam COUNT_W = (FRAME_W + 1 > FRAME_IDX_W + 1) ? FRAME_W + 1 : FRAME_IDX_W + 1;
  localparam GROUPS = (FRAMES + FRAMES_PER_PAIR - 1) / FRAMES_PER_PAIR;

  // Count ready frames per victim in groups of eight, registered, so that no
  // adder chain runs across all frame contexts in one cycle
  reg [COUNT_W-1:0] group_count[0:VICTIMS*GROUPS-1];
  reg [COUNT_W-1:0] group_count_q[0:VICTIMS*GROUPS-1];
  reg [COUNT_W-1:0] victim_ready_count[0:VICTIMS-1];
  reg [VICTIMS-1:0] victim_pending;
  reg [VICTIMS-1:0] victim_full;
  reg [VICTIMS-1:0] victim_eligible;
  integer v;
  integer g;

  always @(*) begin
    for (v = 0; v < VICTIMS; v = v + 1) begin
      for (g = 0; g < GROUPS; g = g + 1) begin
        group_count[v*GROUPS+g] = {COUNT_W{1'b0}};
        for (k = g * FRAMES_PER_PAIR; k < (g + 1) * FRAMES_PER_PAIR && k < FRAMES; k = k + 1) begin
          if (frame_job_req[k] && (frame_victim[k] == v[VICTIM_W-1:0])) begin
            group_count[v*GROUPS+g] = group_count[v*GROUPS+g] + 1'b1;
          end
        end
      end
    end
  end

  // Note when every frame context waits to send its job, the one case in which
  // no victim may ever gather a whole page pair
  reg contexts_stuck_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (g = 0; g < VICTIMS * GROUPS; g = g + 1) begin
        group_count_q[g] <= {COUNT_W{1'b0}};
      end
      contexts_stuck_q <= 1'b0;
    end else begin
      for (g = 0; g < VICTIMS * GROUPS; g = g + 1) begin
        group_count_q[g] <= group_count[g];
      end
      contexts_stuck_q <= &frame_job_req;
    end
  end

  // Start a burst at eight ready frames, or fewer when no more are coming or every context
  // waits to send its job. A partial page pair at any other time would take pages that the
  // victim start rule of the block manager did not count. Only a victim whose die has room
  // for a GC page pair starts a burst.
  always @(*) begin
    for (v = 0; v < VICTIMS; v = v + 1) begin
      victim_ready_count[v] = {COUNT_W{1'b0}};
      for (g = 0; g < GROUPS; g = g + 1) begin
        victim_ready_count[v] = victim_ready_count[v] + group_count_q[v*GROUPS+g];
      end
      victim_pending[v] = victim_scanning[v];
    end
    for (k = 0; k < FRAMES; k = k + 1) begin
      if (frame_early[k]) begin
        victim_pending[frame_victim[k]] = 1'b1;
      end
    end
    for (p = 0; p < PAIRS; p = p + 1) begin
      if (pair_busy[p]) begin
        victim_pending[pair_victim[p]] = 1'b1;
      end
    end
    // Send a partial group at once after pwr_stop, whatever the room. The victim's scan has
    // stopped, so the group would never fill, and its frames would keep the drain from the dirty
    // ways they pin or clean. The page writer releases every job then.
    for (v = 0; v < VICTIMS; v = v + 1) begin
      victim_full[v] = victim_ready_count[v] >= FRAMES_PER_PAIR[COUNT_W-1:0];
      victim_eligible[v] = ((victim_ready_count[v] != {COUNT_W{1'b0}}) && pwr_stop) ||
          (victim_room[v] && (victim_full[v] || ((victim_ready_count[v] != {COUNT_W{1'b0}}) &&
          (!victim_pending[v] || contexts_stuck_q))));
    end
  end

  reg burst_active_q;
  reg [VICTIM_W-1:0] burst_victim_q;
  reg [BURST_W-1:0] burst_sent_q;
  reg [VICTIM_W-1:0] burst_next;

  // The ready counts are a cycle late, so a burst does not open in the cycle after one ends
  reg burst_ended_q;
  wire burst_open = !burst_active_q && !burst_ended_q && (|victim_eligible);

  // Serve the lowest victim context first, so that one victim empties and
  // frees its block before the others instead of all of them finishing late.
  // A victim with a whole page pair ready goes ahead of partial groups, because
  // a partial group still costs the program of a whole page pair. The
  // victim of the previous burst goes last, so that two dies share the reads
  // and programs of consecutive bursts.
  wire [VICTIMS-1:0] full_eligible = victim_full & victim_eligible;
  wire [VICTIMS-1:0] burst_candidates = (|full_eligible) ? full_eligible : victim_eligible;
  wire [VICTIMS-1:0] burst_others = burst_candidates &
      ~({{(VICTIMS - 1) {1'b0}}, 1'b1} << burst_victim_q);
  wire [VICTIMS-1:0] burst_choice = (|burst_others) ? burst_others : burst_candidates;
  wire [VICTIMS-1:0] burst_pick = burst_choice & (~burst_choice + 1'b1);

  always @(*) begin
    burst_next = {VICTIM_W{1'b0}};
    for (v = 0; v < VICTIMS; v = v + 1) begin
      if (burst_pick[v]) begin
        burst_next = v[VICTIM_W-1:0];
      end
    end
  end

  reg [FRAMES-1:0] job_request;
  always @(*) begin
    for (k = 0; k < FRAMES; k = k + 1) begin
      job_request[k] = burst_active_q && frame_job_req[k] && (frame_victim[k] == burst_victim_q);
    end
  end

  wire [FRAMES-1:0] job_pick;
  reg job_valid_q;
  reg [LFN_W-1:0] job_lfn_q;
  reg [WAY_W-1:0] job_way_q;
  reg [LINE_MASK_W-1:0] job_vmask_q;
  reg job_clean_q;
  reg job_poison_q;
  reg job_seq_valid_q;
  reg [SEQ_W-1:0] job_seq_q;
  reg [PFA_W-1:0] job_src_pfa_q;
  wire job_load = (|job_request) && (!job_valid_q || pgw_gc_job_ready);
  wire burst_end = burst_active_q &&
      ((job_load && (burst_sent_q == FRAMES_PER_PAIR[BURST_W-1:0] - 1'b1)) || !(|job_request));
  wire [FRAMES-1:0] frame_job_grant = job_pick & {FRAMES{job_load}};
  reg [FRAME_W-1:0] job_frame;

  iol_rr_arb #(
      .N(FRAMES)
  ) u_job_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(job_request),
      .advance(job_load),
      .grant(job_pick)
  );

  always @(*) begin
    job_frame = {FRAME_W{1'b0}};
    for (k = 0; k < FRAMES; k = k + 1) begin
      if (job_pick[k]) begin
        job_frame = k[FRAME_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_q <= 1'b0;
      burst_active_q <= 1'b0;
      burst_victim_q <= {VICTIM_W{1'b0}};
      burst_sent_q <= {BURST_W{1'b0}};
      burst_ended_q <= 1'b0;
    end else begin
      burst_ended_q <= burst_end;
      if (!job_valid_q || pgw_gc_job_ready) begin
        job_valid_q <= |job_request;
      end

      // Open a burst, count its jobs, and end it after a page pair or when its frames run out
      if (burst_open) begin
        burst_active_q <= 1'b1;
        burst_victim_q <= burst_next;
        burst_sent_q   <= {BURST_W{1'b0}};
      end else if (burst_active_q) begin
        if (job_load) begin
          burst_sent_q <= burst_sent_q + 1'b1;
        end
        if (burst_end) begin
          burst_active_q <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (job_load) begin
      job_lfn_q <= frame_lfn[job_frame];
      job_way_q <= frame_job_way[job_frame];
      job_vmask_q <= frame_job_vmask[job_frame];
      job_clean_q <= frame_job_clean[job_frame];
      job_poison_q <= frame_job_poison[job_frame];
      job_seq_valid_q <= frame_job_seq_valid[job_frame];
      job_seq_q <= frame_job_seq[job_frame];
      job_src_pfa_q <= frame_job_src_pfa[job_frame];
    end
  end

  // Every job hands its reader count on the source to the page writer
  assign gc_job_valid = job_valid_q;
  assign gc_job_lfn = job_lfn_q;
  assign gc_job_way = job_way_q;
  assign gc_job_vmask = job_vmask_q;
  assign gc_job_clean = job_clean_q;
  assign gc_job_poison = job_poison_q;
  assign gc_job_src_valid = 1'b1;
  assign gc_job_src_pfa = job_src_pfa_q;
  assign gc_job_seq_valid = job_seq_valid_q;
  assign gc_job_seq = job_seq_q;
  assign gc_job_die = job_src_pfa_q[PFA_DIE_LSB+:DIE_W];

  // NAND reads of the valid frames of a pair, for their spare beats
  wire [PAIRS-1:0] nrd_pick;
  reg nrd_valid_q;
  reg [PFA_W-1:0] nrd_pfa_q;
  reg [FRAMES_PER_PAIR-1:0] nrd_fmask_q;
  reg [PAIR_W-1:0] nrd_pair_q;
  wire nrd_load = (|pair_nrd_req) && (!nrd_valid_q || sch_gc_nrd_ready);
  wire [PAIRS-1:0] pair_nrd_grant = nrd_pick & {PAIRS{nrd_load}};
  reg [PAIR_W-1:0] nrd_pair;

  iol_rr_arb #(
      .N(PAIRS)
  ) u_nrd_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(pair_nrd_req),
      .advance(nrd_load),
      .grant(nrd_pick)
  );

  always @(*) begin
    nrd_pair = {PAIR_W{1'b0}};
    for (p = 0; p < PAIRS; p = p + 1) begin
      if (nrd_pick[p]) begin
        nrd_pair = p[PAIR_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nrd_valid_q <= 1'b0;
    end else if (!nrd_valid_q || sch_gc_nrd_ready) begin
      nrd_valid_q <= |pair_nrd_req;
    end
  end

  always @(posedge clk) begin
    if (nrd_load) begin
      nrd_pfa_q   <= pair_pfa[nrd_pair];
      nrd_fmask_q <= pair_nrd_fmask[nrd_pair];
      nrd_pair_q  <= nrd_pair;
    end
  end

  assign gc_nrd_valid = nrd_valid_q;
  assign gc_nrd_pfa   = nrd_pfa_q;
  assign gc_nrd_fmask = nrd_fmask_q;
  assign gc_nrd_host  = 1'b0;
  assign gc_nrd_tag   = {NCLIENT_GC, {(NTAG_W - NCLIENT_W - PAIR_W) {1'b0}}, nrd_pair_q};

  // Spare beats of each returned packet, checked by page type, uncorrectable flag and CRC
  reg [PKT_IDX_W-1:0] pkt_beat_q;
  reg [SP0_LFN_W-1:0] pkt_lfn_q;
  reg [SEQ_W-1:0] pkt_seq_q;
  reg pkt_type_ok_q;
  reg pkt_uncorr_q;
  reg [CRC_W-1:0] pkt_crc_q;
  reg [CRC_W-1:0] pkt_crc_field_q;
  reg [DATA_W-1:0] crc_beat;
  wire [CRC_W-1:0] crc_next;
  wire pkt_first = pkt_beat_q == {PKT_IDX_W{1'b0}};
  wire pkt_take = sch_gc_rd_valid;
  wire pkt_end = pkt_take && sch_gc_rd_last;
  wire [PAIR_W-1:0] pkt_pair = sch_gc_rd_user[NRD_TAG_LSB+:PAIR_W];
  wire [FRAME_IDX_W-1:0] pkt_frame = sch_gc_rd_user[NRD_FRAME_LSB+:FRAME_IDX_W];
  wire pkt_good = !pkt_uncorr_q && pkt_type_ok_q && (~crc_next == pkt_crc_field_q);

  assign gc_rd_ready = 1'b1;

  always @(*) begin
    crc_beat = sch_gc_rd_data;
    if (pkt_beat_q == 1) begin
      crc_beat[SP1_CRC_LSB+:CRC_W] = {CRC_W{1'b0}};
    end
  end

  iol_crc32c_256 u_crc (
      .crc_in(pkt_first ? CRC_INIT : pkt_crc_q),
      .data(crc_beat),
      .crc_out(crc_next)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_beat_q <= {PKT_IDX_W{1'b0}};
      pkt_crc_q  <= CRC_INIT;
    end else if (pkt_take) begin
      pkt_beat_q <= sch_gc_rd_last ? {PKT_IDX_W{1'b0}} : pkt_beat_q + 1'b1;
      pkt_crc_q  <= crc_next;
    end
  end

  always @(posedge clk) begin
    if (pkt_take && pkt_first) begin
      pkt_lfn_q <= sch_gc_rd_data[SP0_LFN_LSB+:SP0_LFN_W];
      pkt_seq_q <= sch_gc_rd_data[SP0_SEQ_LSB+:SEQ_W];
      pkt_type_ok_q <= sch_gc_rd_data[SP0_TYPE_LSB+:SP0_TYPE_W] == PTYPE_DATA;
      pkt_uncorr_q <= sch_gc_rd_user[NRD_UNCORR_BIT];
    end
    if (pkt_take && (pkt_beat_q == 1)) begin
      pkt_crc_field_q <= sch_gc_rd_data[SP1_CRC_LSB+:CRC_W];
    end
  end

  // Pair contexts
  generate
    for (gp = 0; gp < PAIRS; gp = gp + 1) begin : g_pair
      localparam [TAG_W-1:0] PAIR_TAG = gp;
      localparam [PAIR_W-1:0] PAIR_INDEX = gp;

      iol_gc_pair #(
          .LOGICAL_FRAMES(LOGICAL_FRAMES),
          .VICTIM_W(VICTIM_W)
      ) u_pair (
          .clk(clk),
          .rst_n(rst_n),
          .start(scan_start && (pair_free == PAIR_INDEX)),
          .start_victim(scan_victim),
          .start_pfa(scan_pfa),
          .pair_busy(pair_busy[gp]),
          .pair_victim(pair_victim[gp]),
          .pair_pfa(pair_pfa[gp]),
          .dmq_req(pair_dmq_req[gp]),
          .dmq_grant(pair_dmq_grant[gp]),
          .dmr_valid(drm_gc_dmr_valid && (drm_gc_dmr_tag == PAIR_TAG)),
          .dmr_data(drm_gc_dmr_data),
          .map_req(pair_map_req[gp]),
          .map_code(pair_map_code[gp]),
          .map_lfn(pair_map_lfn[gp]),
          .map_pfa(pair_map_pfa[gp]),
          .map_grant(map_grant[gp]),
          .map_rsp_valid(map_gc_rsp_valid && (map_gc_rsp_tag == PAIR_TAG)),
          .map_rsp_mapped(map_gc_rsp_mapped),
          .map_rsp_pfa(map_gc_rsp_pfa),
          .nrd_req(pair_nrd_req[gp]),
          .nrd_fmask(pair_nrd_fmask[gp]),
          .nrd_grant(pair_nrd_grant[gp]),
          .pkt_valid(pkt_end && (pkt_pair == PAIR_INDEX)),
          .pkt_frame(pkt_frame),
          .pkt_lfn(pkt_lfn_q),
          .pkt_seq(pkt_seq_q),
          .pkt_good(pkt_good),
          .emit_req(pair_emit_req[gp]),
          .emit_lfn(pair_emit_lfn[gp]),
          .emit_pfa(pair_emit_pfa[gp]),
          .emit_seq(pair_emit_seq[gp]),
          .emit_seq_good(pair_emit_seq_good[gp]),
          .emit_grant(pair_emit_grant[gp])
      );
    end
  endgenerate

  // Frame contexts
  generate
    for (gf = 0; gf < FRAMES; gf = gf + 1) begin : g_frame
      localparam integer FRAME_CLIENT = PAIRS + gf;
      localparam [TAG_W-1:0] FRAME_TAG = FRAME_CLIENT[TAG_W-1:0];
      localparam [FRAME_W-1:0] FRAME_INDEX = gf;

      iol_gc_frame #(
          .VICTIM_W(VICTIM_W)
      ) u_frame (
          .clk(clk),
          .rst_n(rst_n),
          .start(emit_go && (frame_free == FRAME_INDEX)),
          .start_victim(pair_victim[emit_pair]),
          .start_pfa(pair_emit_pfa[emit_pair]),
          .start_lfn(pair_emit_lfn[emit_pair]),
          .start_seq(pair_emit_seq[emit_pair]),
          .start_seq_good(pair_emit_seq_good[emit_pair]),
          .frame_busy(frame_busy[gf]),
          .frame_early(frame_early[gf]),
          .frame_victim(frame_victim[gf]),
          .frame_lfn(frame_lfn[gf]),
          .dop_req(frame_dop_req[gf]),
          .dop_code(frame_dop_code[gf]),
          .dop_way(frame_dop_way[gf]),
          .dop_flags(frame_dop_flags[gf]),
          .dop_grant(frame_dop_grant[gf]),
          .dop_rsp_valid(dir_gc_rsp_valid && (dop_queue_frame == FRAME_INDEX)),
          .dop_rsp_code(dir_gc_rsp_code),
          .dop_rsp_way(dir_gc_rsp_way),
          .dop_rsp_vmask(dir_gc_rsp_vmask),
          .dop_rsp_dmask(dir_gc_rsp_dmask),
          .dop_rsp_flags(dir_gc_rsp_flags),
          .map_req(frame_map_req[gf]),
          .map_code(frame_map_code[gf]),
          .map_pfa(frame_map_pfa[gf]),
          .map_grant(map_grant[PAIRS+gf]),
          .map_rsp_valid(map_gc_rsp_valid && (map_gc_rsp_tag == FRAME_TAG)),
          .map_rsp_mapped(map_gc_rsp_mapped),
          .map_rsp_pfa(map_gc_rsp_pfa),
          .job_req(frame_job_req[gf]),
          .job_way(frame_job_way[gf]),
          .job_vmask(frame_job_vmask[gf]),
          .job_clean(frame_job_clean[gf]),
          .job_poison(frame_job_poison[gf]),
          .job_seq_valid(frame_job_seq_valid[gf]),
          .job_seq(frame_job_seq[gf]),
          .job_src_pfa(frame_job_src_pfa[gf]),
          .job_grant(frame_job_grant[gf]),
          .done_valid(pgw_gc_done_valid),
          .done_lfn(pgw_gc_done_lfn)
      );
    end
  endgenerate

  // Responses the collector does not need
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_gc = &{
    1'b0,
    drm_gc_dmw_ready,
    drm_gc_dmr_last,
    drm_gc_dmb_valid,
    drm_gc_dmb_tag,
    map_gc_rsp_ok,
    dir_gc_rsp_lfn,
    pgw_gc_done_ok,
    dop_queue_ready,
    dop_queue_valid,
    sch_gc_rd_user
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
