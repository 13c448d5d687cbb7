// Page writer

module iol_page_writer (
    clk,
    rst_n,
    // region bases
    reg_base_cache,
    reg_base_staging,
    reg_base_poison,
    // evictor jobs
    evc_job_valid,
    pgw_evc_job_ready,
    evc_job_lfn,
    evc_job_way,
    evc_job_vmask,
    evc_job_src_valid,
    evc_job_src_pfa,
    evc_job_seq_valid,
    evc_job_seq,
    evc_job_die,
    evc_job_poison,
    pgw_evc_done_valid,
    pgw_evc_done_lfn,
    pgw_evc_done_ok,
    // garbage collector jobs
    gc_job_valid,
    pgw_gc_job_ready,
    gc_job_lfn,
    gc_job_way,
    gc_job_vmask,
    gc_job_src_valid,
    gc_job_src_pfa,
    gc_job_seq_valid,
    gc_job_seq,
    gc_job_die,
    gc_job_clean,
    gc_job_poison,
    pgw_gc_done_valid,
    pgw_gc_done_lfn,
    pgw_gc_done_ok,
    // directory operations
    pgw_dop_valid,
    pgw_dop_ready,
    pgw_dop_code,
    pgw_dop_lfn,
    pgw_dop_way,
    pgw_dop_mask,
    pgw_dop_mask2,
    pgw_dop_flags,
    dir_pgw_rsp_valid,
    dir_pgw_rsp_code,
    dir_pgw_rsp_way,
    dir_pgw_rsp_lfn,
    dir_pgw_rsp_vmask,
    dir_pgw_rsp_dmask,
    dir_pgw_rsp_flags,
    // block manager
    pgw_alloc_valid,
    blk_pgw_alloc_ready,
    pgw_alloc_stream,
    pgw_alloc_die,
    blk_pgw_alloc_rsp_valid,
    blk_pgw_alloc_rsp_ok,
    blk_pgw_alloc_rsp_pfa,
    pgw_pres_valid,
    pgw_pres_pfa,
    pgw_pres_pass,
    pgw_host_busy,
    // mapping
    pgw_map_valid,
    map_pgw_ready,
    pgw_map_code,
    pgw_map_lfn,
    pgw_map_pfa,
    pgw_map_old,
    pgw_map_mapped,
    pgw_map_seq,
    pgw_map_tag,
    map_pgw_rsp_valid,
    map_pgw_rsp_tag,
    map_pgw_rsp_mapped,
    map_pgw_rsp_pfa,
    map_pgw_rsp_ok,
    // hole reads
    pgw_nrd_valid,
    sch_pgw_nrd_ready,
    pgw_nrd_pfa,
    pgw_nrd_fmask,
    pgw_nrd_host,
    pgw_nrd_tag,
    sch_pgw_rd_valid,
    pgw_rd_ready,
    sch_pgw_rd_data,
    sch_pgw_rd_last,
    sch_pgw_rd_user,
    // programs
    pgw_prg_valid,
    sch_pgw_prg_ready,
    pgw_prg_pfa,
    pgw_prg_tag,
    sch_pgw_pull_valid,
    sch_pgw_pull_tag,
    pgw_pull_ready,
    pgw_wd_valid,
    sch_pgw_wd_ready,
    pgw_wd_data,
    pgw_wd_last,
    sch_pgw_cpl_valid,
    sch_pgw_cpl_tag,
    sch_pgw_cpl_pass,
    // DRAM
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
    // sequence numbers and power fail
    pwr_seq_valid,
    pwr_seq_value,
    pwr_seq_limit,
    pgw_seq_next,
    pwr_stop,
    // error log
    pgw_err_valid,
    pgw_err_code,
    pgw_err_info
);

  parameter NUM_DIES = 16;
  parameter NUM_SETS = 2048;

  `include "iol_defs.vh"
  `include "iol_nand.vh"

  localparam BASE_W = DRAM_ADDR_W - 12;

  input clk;
  input rst_n;

  input [BASE_W-1:0] reg_base_cache;
  input [BASE_W-1:0] reg_base_staging;
  input [BASE_W-1:0] reg_base_poison;

  input evc_job_valid;
  output pgw_evc_job_ready;
  input [LFN_W-1:0] evc_job_lfn;
  input [WAY_W-1:0] evc_job_way;
  input [LINE_MASK_W-1:0] evc_job_vmask;
  input evc_job_src_valid;
  input [PFA_W-1:0] evc_job_src_pfa;
  input evc_job_seq_valid;
  input [SEQ_W-1:0] evc_job_seq;
  input [DIE_W-1:0] evc_job_die;
  input evc_job_poison;
  output pgw_evc_done_valid;
  output [LFN_W-1:0] pgw_evc_done_lfn;
  output pgw_evc_done_ok;

  input gc_job_valid;
  output pgw_gc_job_ready;
  input [LFN_W-1:0] gc_job_lfn;
  input [WAY_W-1:0] gc_job_way;
  input [LINE_MASK_W-1:0] gc_job_vmask;
  input gc_job_src_valid;
  input [PFA_W-1:0] gc_job_src_pfa;
  input gc_job_seq_valid;
  input [SEQ_W-1:0] gc_job_seq;
  input [DIE_W-1:0] gc_job_die;
  input gc_job_clean;
  input gc_job_poison;
  output pgw_gc_done_valid;
  output [LFN_W-1:0] pgw_gc_done_lfn;
  output pgw_gc_done_ok;

  output pgw_dop_valid;
  input pgw_dop_ready;
  output [DOP_W-1:0] pgw_dop_code;
  output [LFN_W-1:0] pgw_dop_lfn;
  output [WAY_W-1:0] pgw_dop_way;
  output [LINE_MASK_W-1:0] pgw_dop_mask;
  output [LINE_MASK_W-1:0] pgw_dop_mask2;
  output [DFLAG_W-1:0] pgw_dop_flags;
  input dir_pgw_rsp_valid;
  input [DRSP_W-1:0] dir_pgw_rsp_code;
  input [WAY_W-1:0] dir_pgw_rsp_way;
  input [LFN_W-1:0] dir_pgw_rsp_lfn;
  input [LINE_MASK_W-1:0] dir_pgw_rsp_vmask;
  input [LINE_MASK_W-1:0] dir_pgw_rsp_dmask;
  input [WFLAG_W-1:0] dir_pgw_rsp_flags;

  output pgw_alloc_valid;
  input blk_pgw_alloc_ready;
  output [STREAM_W-1:0] pgw_alloc_stream;
  output [DIE_W-1:0] pgw_alloc_die;
  input blk_pgw_alloc_rsp_valid;
  input blk_pgw_alloc_rsp_ok;
  input [PFA_W-1:0] blk_pgw_alloc_rsp_pfa;
  output pgw_pres_valid;
  output [PFA_W-1:0] pgw_pres_pfa;
  output pgw_pres_pass;
  output [NUM_DIES-1:0] pgw_host_busy;

  output pgw_map_valid;
  input map_pgw_ready;
  output [MOP_W-1:0] pgw_map_code;
  output [LFN_W-1:0] pgw_map_lfn;
  output [PFA_W-1:0] pgw_map_pfa;
  output [PFA_W-1:0] pgw_map_old;
  output pgw_map_mapped;
  output [SEQ_W-1:0] pgw_map_seq;
  output [TAG_W-1:0] pgw_map_tag;
  input map_pgw_rsp_valid;
  input [TAG_W-1:0] map_pgw_rsp_tag;
  input map_pgw_rsp_mapped;
  input [PFA_W-1:0] map_pgw_rsp_pfa;
  input map_pgw_rsp_ok;

  output pgw_nrd_valid;
  input sch_pgw_nrd_ready;
  output [PFA_W-1:0] pgw_nrd_pfa;
  output [FRAMES_PER_PAIR-1:0] pgw_nrd_fmask;
  output pgw_nrd_host;
  output [NTAG_W-1:0] pgw_nrd_tag;
  input sch_pgw_rd_valid;
  output pgw_rd_ready;
  input [DATA_W-1:0] sch_pgw_rd_data;
  input sch_pgw_rd_last;
  input [NRD_USER_W-1:0] sch_pgw_rd_user;

  output pgw_prg_valid;
  input sch_pgw_prg_ready;
  output [PFA_W-1:0] pgw_prg_pfa;
  output [NTAG_W-1:0] pgw_prg_tag;
  input sch_pgw_pull_valid;
  input [NTAG_W-1:0] sch_pgw_pull_tag;
  output pgw_pull_ready;
  output pgw_wd_valid;
  input sch_pgw_wd_ready;
  output [DATA_W-1:0] pgw_wd_data;
  output pgw_wd_last;
  input sch_pgw_cpl_valid;
  input [NTAG_W-1:0] sch_pgw_cpl_tag;
  input sch_pgw_cpl_pass;

  output pgw_dmq_valid;
  input drm_pgw_dmq_ready;
  output pgw_dmq_write;
  output [DRAM_ADDR_W-1:0] pgw_dmq_addr;
  output [DLEN_W-1:0] pgw_dmq_len;
  output [TAG_W-1:0] pgw_dmq_tag;
  output pgw_dmw_valid;
  input drm_pgw_dmw_ready;
  output [DATA_W-1:0] pgw_dmw_data;
  output [STRB_W-1:0] pgw_dmw_strb;
  output pgw_dmw_last;
  input drm_pgw_dmr_valid;
  input [DATA_W-1:0] drm_pgw_dmr_data;
  input drm_pgw_dmr_last;
  input [TAG_W-1:0] drm_pgw_dmr_tag;
  input drm_pgw_dmb_valid;
  input [TAG_W-1:0] drm_pgw_dmb_tag;

  input pwr_seq_valid;
  input [SEQ_W-1:0] pwr_seq_value;
  input [SEQ_W-1:0] pwr_seq_limit;
  output [SEQ_W-1:0] pgw_seq_next;
  input pwr_stop;

  output [PGW_ERR_LANES-1:0] pgw_err_valid;
  output [PGW_ERR_LANES*ERR_CODE_W-1:0] pgw_err_code;
  output [PGW_ERR_LANES*ERR_INFO_W-1:0] pgw_err_info;

  localparam SET_IDX_W = $clog2(NUM_SETS);
  localparam NUM_DESC = 16;
  localparam DESC_W = 4;
  localparam HOST_DESC_MAX = 12;
  localparam PSLOT_W = 3;
  localparam integer LAST_SLOT_INT = FRAMES_PER_PAIR - 1;
  localparam [PSLOT_W-1:0] LAST_SLOT = LAST_SLOT_INT[PSLOT_W-1:0];
  localparam SLOT_COUNT_W = 4;
  localparam REC_ADDR_W = DESC_W + PSLOT_W;
  localparam NUM_RECS = 1 << REC_ADDR_W;
  localparam REC_W = 2 + SP0_LFN_W + SEQ_W + LINE_MASK_W + FRAME_ID_W;
  localparam POIS_REC_W = 1 + POISON_W;
  localparam CPL_REC_W = LFN_W + WAY_W + 1 + 1 + 1 + PFA_W + SEQ_W;
  localparam IDLE_LIMIT = 2048;
  localparam IDLE_W = 12;
  localparam CQ_W = 5;

  // Descriptor states
  localparam [2:0] D_FREE = 3'd0;
  localparam [2:0] D_OPEN = 3'd1;
  localparam [2:0] D_CLOSING = 3'd2;
  localparam [2:0] D_WAIT = 3'd3;
  localparam [2:0] D_PROG_Q = 3'd4;
  localparam [2:0] D_PROG = 3'd5;
  localparam [2:0] D_CPL = 3'd6;
  localparam [2:0] D_REALLOC = 3'd7;

  // Allocation states
  localparam [1:0] AL_IDLE = 2'd0;
  localparam [1:0] AL_REQ = 2'd1;
  localparam [1:0] AL_WAIT = 2'd2;

  // Completion states
  localparam [2:0] CP_IDLE = 3'd0;
  localparam [2:0] CP_READ = 3'd1;
  localparam [2:0] CP_MAP = 3'd2;
  localparam [2:0] CP_MAP_WAIT = 3'd3;
  localparam [2:0] CP_DIR = 3'd4;
  localparam [2:0] CP_DIR_WAIT = 3'd5;
  localparam [2:0] CP_NEXT = 3'd6;
  localparam [2:0] CP_EMPTY = 3'd7;

  integer d;

  // Descriptors
  reg [2:0] dstate_q[0:NUM_DESC-1];
  reg [STREAM_W-1:0] dstream_q[0:NUM_DESC-1];
  reg [PFA_W-1:0] dpfa_q[0:NUM_DESC-1];
  reg [SLOT_COUNT_W-1:0] dused_q[0:NUM_DESC-1];
  reg [SLOT_COUNT_W-1:0] ddone_q[0:NUM_DESC-1];
  reg [SLOT_COUNT_W-1:0] dfill_q[0:NUM_DESC-1];
  reg [NUM_DESC-1:0] dlet_q;
  reg [NUM_DESC-1:0] ddrop_q;
  reg [NUM_DESC-1:0] dmove_q;

  // Open descriptor of each stream
  reg host_open_q;
  reg [DESC_W-1:0] host_desc_q;
  reg gc_open_q;
  reg [DESC_W-1:0] gc_desc_q;
  reg [DIE_W-1:0] gc_die_q;
  reg [IDLE_W-1:0] host_idle_q;
  reg [IDLE_W-1:0] gc_idle_q;
  reg [SEQ_W-1:0] seq_q;

  // Free descriptor, host share of staging, and the dies that hold a host page pair
  // A die is marked from the pair's allocation to its result, so that collection between
  // the watermarks takes only the program slots the host leaves idle.
  reg [DESC_W-1:0] free_desc;
  reg free_any;
  reg [DESC_W:0] host_busy;
  reg [NUM_DIES-1:0] host_busy_next;

  always @(*) begin
    free_any = 1'b0;
    free_desc = {DESC_W{1'b0}};
    host_busy = {(DESC_W + 1) {1'b0}};
    host_busy_next = {NUM_DIES{1'b0}};
    for (d = NUM_DESC - 1; d >= 0; d = d - 1) begin
      if (dstate_q[d] == D_FREE) begin
        free_any  = 1'b1;
        free_desc = d[DESC_W-1:0];
      end else if (dstream_q[d] == STREAM_HOST) begin
        host_busy = host_busy + 1'b1;
        host_busy_next[dpfa_q[d][PFA_DIE_LSB+:DIE_W]] = 1'b1;
      end
    end
  end

  // Job intake. Jobs keep coming in after pwr_stop, because the evictor and the
  // collector picked them before the stop. They are released at once, since no
  // page pair is commanded after the stop and the drain images their frames.
  wire frame_job_ready;
  wire drop_in_ready;
  wire gc_fits = gc_open_q && (gc_die_q == gc_job_die) && (dstate_q[gc_desc_q] == D_OPEN) &&
      (dused_q[gc_desc_q] != FRAMES_PER_PAIR[SLOT_COUNT_W-1:0]);
  wire host_fits = host_open_q && (dstate_q[host_desc_q] == D_OPEN) &&
      (dused_q[host_desc_q] != FRAMES_PER_PAIR[SLOT_COUNT_W-1:0]);
  // A frame with new data takes the next sequence number when its job is taken,
  // after every copy that it replaces has taken its own. A number taken when the
  // descriptor opened could be below that of a source written later.
  wire seq_room = seq_q < pwr_seq_limit;
  // Alternate between the streams when both have a job that fits. At the GC
  // reserve the collector offers jobs without a break, and strict priority
  // would keep host cleaning out of the frame contexts until it ran dry.
  reg host_turn_q;
  wire gc_can = gc_job_valid && gc_fits && frame_job_ready && !pwr_stop &&
      (gc_job_seq_valid || seq_room);
  wire evc_can = evc_job_valid && host_fits && frame_job_ready && !pwr_stop && seq_room;
  wire take_gc = gc_can && !(evc_can && host_turn_q);
  wire take_evc = !take_gc && evc_can;
  wire take_job = take_gc || take_evc;
  wire drop_gc = pwr_stop && gc_job_valid && drop_in_ready;
  wire drop_evc = pwr_stop && !drop_gc && evc_job_valid && drop_in_ready;
  wire [DESC_W-1:0] job_desc = take_gc ? gc_desc_q : host_desc_q;
  wire [SLOT_COUNT_W-1:0] job_used = dused_q[job_desc];
  wire [PSLOT_W-1:0] job_slot = job_used[PSLOT_W-1:0];
  wire [LFN_W-1:0] job_lfn = take_gc ? gc_job_lfn : evc_job_lfn;
  wire [WAY_W-1:0] job_way = take_gc ? gc_job_way : evc_job_way;
  wire [LINE_MASK_W-1:0] job_vmask = take_gc ? gc_job_vmask : evc_job_vmask;
  wire job_src_valid = take_gc && gc_job_src_valid;
  wire job_owns_way = !take_gc || gc_job_clean;
  wire job_poison = take_gc ? gc_job_poison : evc_job_poison;
  wire [PFA_W-1:0] job_src_pfa = gc_job_src_pfa;
  wire job_fresh = take_evc || (take_gc && !gc_job_seq_valid);
  wire [SEQ_W-1:0] job_seq = job_fresh ? seq_q : gc_job_seq;
  wire [SET_W-1:0] job_set = {{(SET_W - SET_IDX_W) {1'b0}}, job_lfn[SET_IDX_W-1:0]};

  assign pgw_gc_job_ready  = take_gc || drop_gc;
  assign pgw_evc_job_ready = take_evc || drop_evc;

  // Close an open descriptor when full, idle, or needed on another die. After
  // pwr_stop an open descriptor is released instead.
  wire host_close = host_open_q && (dstate_q[host_desc_q] == D_OPEN) && !take_evc && !pwr_stop &&
      ((dused_q[host_desc_q] == FRAMES_PER_PAIR[SLOT_COUNT_W-1:0]) ||
       (host_idle_q == IDLE_LIMIT[IDLE_W-1:0] && dused_q[host_desc_q] != 0));
  wire gc_close = gc_open_q && (dstate_q[gc_desc_q] == D_OPEN) && !take_gc && !pwr_stop &&
      ((dused_q[gc_desc_q] == FRAMES_PER_PAIR[SLOT_COUNT_W-1:0]) ||
       (gc_idle_q == IDLE_LIMIT[IDLE_W-1:0] && dused_q[gc_desc_q] != 0) ||
       (gc_job_valid && gc_job_die != gc_die_q));

  // Jobs released after pwr_stop
  localparam DROP_W = LFN_W + WAY_W + 2;
  wire drop_valid;
  wire drop_pop;
  wire [DROP_W-1:0] drop_entry;
  wire [1:0] drop_count;

  iol_fifo #(
      .WIDTH(DROP_W),
      .DEPTH(2)
  ) u_drop (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(drop_gc || drop_evc),
      .in_ready(drop_in_ready),
      .in_data(drop_gc ? {gc_job_lfn, gc_job_way, 1'b1, gc_job_clean} :
                         {evc_job_lfn, evc_job_way, 2'b01}),
      .out_valid(drop_valid),
      .out_ready(drop_pop),
      .out_data(drop_entry),
      .count(drop_count)
  );

  // Allocation of destination pages
  reg [1:0] al_state_q;
  reg al_realloc_q;
  reg [DESC_W-1:0] al_desc_q;
  reg [STREAM_W-1:0] al_stream_q;
  reg [DIE_W-1:0] al_die_q;
  reg [DIE_W-1:0] host_die_q;

  reg realloc_host_any;
  reg [DESC_W-1:0] realloc_host_desc;
  reg realloc_gc_any;
  reg [DESC_W-1:0] realloc_gc_desc;
  always @(*) begin
    realloc_host_any  = 1'b0;
    realloc_host_desc = {DESC_W{1'b0}};
    realloc_gc_any    = 1'b0;
    realloc_gc_desc   = {DESC_W{1'b0}};
    for (d = NUM_DESC - 1; d >= 0; d = d - 1) begin
      if (dstate_q[d] == D_REALLOC) begin
        if (dstream_q[d] == STREAM_HOST) begin
          realloc_host_any  = 1'b1;
          realloc_host_desc = d[DESC_W-1:0];
        end else begin
          realloc_gc_any  = 1'b1;
          realloc_gc_desc = d[DESC_W-1:0];
        end
      end
    end
  end

  wire want_host = evc_job_valid && !host_open_q && free_any && seq_room &&
      (host_busy < HOST_DESC_MAX[DESC_W:0]);
  // Serve the GC stream ahead of the host stream. A host page pair that must be
  // reprogrammed at the GC reserve is refused until collection frees a block, so
  // it must not hold the allocator from the GC page pairs that free one. After a
  // refused GC request the host stream goes first once, because a die without a
  // free block refuses the GC stream until an erase, and retrying it at once
  // would keep every host page pair out.
  reg gc_refused_q;
  wire host_asks = realloc_host_any || want_host;
  wire gc_turn = !gc_refused_q || !host_asks;
  wire want_gc = gc_job_valid && !gc_open_q && free_any && (gc_job_seq_valid || seq_room) &&
      gc_turn;
  wire realloc_gc_go = realloc_gc_any && gc_turn;
  wire realloc_any = realloc_gc_go || (!want_gc && realloc_host_any);
  wire [DESC_W-1:0] realloc_desc = realloc_gc_go ? realloc_gc_desc : realloc_host_desc;
  wire al_start = (al_state_q == AL_IDLE) && !pwr_stop && (realloc_any || want_gc || want_host);
  wire al_ok = (al_state_q == AL_WAIT) && blk_pgw_alloc_rsp_valid && blk_pgw_alloc_rsp_ok;
  wire al_fail = (al_state_q == AL_WAIT) && blk_pgw_alloc_rsp_valid && !blk_pgw_alloc_rsp_ok;
  wire al_open = al_ok && !al_realloc_q;

  assign pgw_alloc_valid = al_state_q == AL_REQ;
  assign pgw_alloc_stream = al_stream_q;
  assign pgw_alloc_die = al_die_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_state_q <= AL_IDLE;
      al_realloc_q <= 1'b0;
      al_desc_q <= {DESC_W{1'b0}};
      al_stream_q <= STREAM_HOST;
      al_die_q <= {DIE_W{1'b0}};
      host_die_q <= {DIE_W{1'b0}};
      gc_refused_q <= 1'b0;
    end else begin
      case (al_state_q)
        AL_IDLE: begin
          if (al_start) begin
            al_state_q   <= AL_REQ;
            al_realloc_q <= realloc_any;
            if (realloc_any) begin
              al_desc_q <= realloc_desc;
              al_stream_q <= dstream_q[realloc_desc];
              al_die_q <= (dstream_q[realloc_desc] == STREAM_HOST) ? host_die_q :
                  dpfa_q[realloc_desc][PFA_DIE_LSB+:DIE_W];
            end else if (want_gc) begin
              al_desc_q <= free_desc;
              al_stream_q <= STREAM_GC;
              al_die_q <= gc_job_die;
            end else begin
              al_desc_q <= free_desc;
              al_stream_q <= STREAM_HOST;
              al_die_q <= host_die_q;
            end
          end
        end
        AL_REQ: begin
          if (blk_pgw_alloc_ready) begin
            al_state_q <= AL_WAIT;
          end
        end
        AL_WAIT: begin
          if (blk_pgw_alloc_rsp_valid) begin
            al_state_q   <= AL_IDLE;
            gc_refused_q <= (al_stream_q == STREAM_GC) && !blk_pgw_alloc_rsp_ok;
            // Spread host page pairs over the dies
            if (al_stream_q == STREAM_HOST) begin
              host_die_q <= (host_die_q == NUM_DIES[DIE_W-1:0] - 1'b1) ? {DIE_W{1'b0}} :
                  host_die_q + 1'b1;
            end
          end
        end
        default: al_state_q <= AL_IDLE;
      endcase
    end
  end

  // Register the dies that hold a host page pair
  reg [NUM_DIES-1:0] host_busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_busy_q <= {NUM_DIES{1'b0}};
    end else begin
      host_busy_q <= host_busy_next;
    end
  end

  assign pgw_host_busy = host_busy_q;

  // Frame engine
  wire fdone_valid;
  wire [DESC_W-1:0] fdone_desc;
  wire [PSLOT_W-1:0] fdone_slot;
  wire [POISON_W-1:0] fdone_poison;
  wire fdone_zero;
  wire fm_map_valid;
  wire fm_map_ready;
  wire [MOP_W-1:0] fm_map_code;
  wire [LFN_W-1:0] fm_map_lfn;
  wire [PFA_W-1:0] fm_map_pfa;
  wire [TAG_W-1:0] fm_map_tag;
  wire fm_rsp_valid = map_pgw_rsp_valid && !map_pgw_rsp_tag[TAG_W-1];
  wire fr_dmq_valid;
  wire fr_dmq_ready;
  wire fr_dmq_write;
  wire [DRAM_ADDR_W-1:0] fr_dmq_addr;
  wire [DLEN_W-1:0] fr_dmq_len;
  wire [TAG_W-1:0] fr_dmq_tag;
  wire fr_err_valid;
  wire [ERR_CODE_W-1:0] fr_err_code;
  wire [ERR_INFO_W-1:0] fr_err_info;

  iol_pgw_frame #(
      .DESC_W(DESC_W)
  ) u_frame (
      .clk(clk),
      .rst_n(rst_n),
      .reg_base_staging(reg_base_staging),
      .job_valid(take_job),
      .job_ready(frame_job_ready),
      .job_lfn(job_lfn),
      .job_vmask(job_vmask),
      .job_desc(job_desc),
      .job_slot(job_slot),
      .job_src_valid(job_src_valid),
      .job_src_pfa(job_src_pfa),
      .fdone_valid(fdone_valid),
      .fdone_desc(fdone_desc),
      .fdone_slot(fdone_slot),
      .fdone_poison(fdone_poison),
      .fdone_zero(fdone_zero),
      .fm_map_valid(fm_map_valid),
      .fm_map_ready(fm_map_ready),
      .fm_map_code(fm_map_code),
      .fm_map_lfn(fm_map_lfn),
      .fm_map_pfa(fm_map_pfa),
      .fm_map_tag(fm_map_tag),
      .fm_rsp_valid(fm_rsp_valid),
      .fm_rsp_tag(map_pgw_rsp_tag),
      .fm_rsp_mapped(map_pgw_rsp_mapped),
      .fm_rsp_pfa(map_pgw_rsp_pfa),
      .pgw_nrd_valid(pgw_nrd_valid),
      .sch_pgw_nrd_ready(sch_pgw_nrd_ready),
      .pgw_nrd_pfa(pgw_nrd_pfa),
      .pgw_nrd_fmask(pgw_nrd_fmask),
      .pgw_nrd_host(pgw_nrd_host),
      .pgw_nrd_tag(pgw_nrd_tag),
      .sch_pgw_rd_valid(sch_pgw_rd_valid),
      .pgw_rd_ready(pgw_rd_ready),
      .sch_pgw_rd_data(sch_pgw_rd_data),
      .sch_pgw_rd_last(sch_pgw_rd_last),
      .sch_pgw_rd_user(sch_pgw_rd_user),
      .fr_dmq_valid(fr_dmq_valid),
      .fr_dmq_ready(fr_dmq_ready),
      .fr_dmq_write(fr_dmq_write),
      .fr_dmq_addr(fr_dmq_addr),
      .fr_dmq_len(fr_dmq_len),
      .fr_dmq_tag(fr_dmq_tag),
      .fr_dmw_valid(pgw_dmw_valid),
      .fr_dmw_ready(drm_pgw_dmw_ready),
      .fr_dmw_data(pgw_dmw_data),
      .fr_dmw_strb(pgw_dmw_strb),
      .fr_dmw_last(pgw_dmw_last),
      .fr_dmb_valid(drm_pgw_dmb_valid),
      .fr_dmb_tag(drm_pgw_dmb_tag),
      .fr_err_valid(fr_err_valid),
      .fr_err_code(fr_err_code),
      .fr_err_info(fr_err_info)
  );

  // Empty slots of a closing descriptor are written when the ports are free
  reg close_any;
  reg [DESC_W-1:0] close_desc;
  always @(*) begin
    close_any  = 1'b0;
    close_desc = {DESC_W{1'b0}};
    for (d = NUM_DESC - 1; d >= 0; d = d - 1) begin
      if (dstate_q[d] == D_CLOSING) begin
        close_any  = 1'b1;
        close_desc = d[DESC_W-1:0];
      end
    end
  end

  wire close_full = dfill_q[close_desc] == FRAMES_PER_PAIR[SLOT_COUNT_W-1:0];
  wire close_write = close_any && !close_full && !take_job && !fdone_valid;
  wire [PSLOT_W-1:0] close_slot = dfill_q[close_desc][PSLOT_W-1:0];

  // Frame records for the stream and for completion
  wire rec_wr_en = take_job || close_write;
  wire [REC_ADDR_W-1:0] rec_wr_addr = take_job ? {job_desc, job_slot} : {close_desc, close_slot};
  wire [REC_W-1:0] rec_wr_data = take_job ?
      {1'b0, job_poison, {(SP0_LFN_W - LFN_W) {1'b0}}, job_lfn, job_seq, job_vmask, job_set, job_way} :
      {1'b1, {(REC_W - 1) {1'b0}}};
  wire pois_wr_en = fdone_valid || close_write;
  wire [REC_ADDR_W-1:0] pois_wr_addr = fdone_valid ? {fdone_desc, fdone_slot} :
      {close_desc, close_slot};
  wire [POIS_REC_W-1:0] pois_wr_data = fdone_valid ? {fdone_zero, fdone_poison} :
      {1'b1, {POISON_W{1'b0}}};

  // Program stream
  wire st_prime_valid;
  wire [DESC_W-1:0] st_prime_desc;
  wire st_take_valid;
  wire [DESC_W-1:0] st_take_desc;
  wire st_flush_done;
  wire st_dmq_valid;
  wire st_dmq_ready;
  wire [DRAM_ADDR_W-1:0] st_dmq_addr;
  wire [DLEN_W-1:0] st_dmq_len;
  wire [TAG_W-1:0] st_dmq_tag;

  iol_pgw_stream #(
      .DESC_W(DESC_W)
  ) u_stream (
      .clk(clk),
      .rst_n(rst_n),
      .reg_base_cache(reg_base_cache),
      .reg_base_staging(reg_base_staging),
      .reg_base_poison(reg_base_poison),
      .prime_valid(st_prime_valid),
      .prime_desc(st_prime_desc),
      .take_valid(st_take_valid),
      .take_desc(st_take_desc),
      .flush_done(st_flush_done),
      .pull_valid(sch_pgw_pull_valid),
      .pull_desc(sch_pgw_pull_tag[DESC_W-1:0]),
      .pull_ready(pgw_pull_ready),
      .wd_valid(pgw_wd_valid),
      .wd_ready(sch_pgw_wd_ready),
      .wd_data(pgw_wd_data),
      .wd_last(pgw_wd_last),
      .rec_wr_en(rec_wr_en),
      .rec_wr_addr(rec_wr_addr),
      .rec_wr_data(rec_wr_data),
      .pois_wr_en(pois_wr_en),
      .pois_wr_addr(pois_wr_addr),
      .pois_wr_data(pois_wr_data),
      .st_dmq_valid(st_dmq_valid),
      .st_dmq_ready(st_dmq_ready),
      .st_dmq_addr(st_dmq_addr),
      .st_dmq_len(st_dmq_len),
      .st_dmq_tag(st_dmq_tag),
      .st_dmr_valid(drm_pgw_dmr_valid),
      .st_dmr_data(drm_pgw_dmr_data),
      .st_dmr_tag(drm_pgw_dmr_tag)
  );

  // DRAM requests: stream reads ahead of staging writes
  // A skid buffer holds each request stable until the DRAM port takes it
  localparam DMQ_W = 1 + DRAM_ADDR_W + DLEN_W + TAG_W;
  wire dmq_in_ready;
  reg dmq_hold_q;
  reg dmq_hold_fr_q;

  // Keep offering the source the buffer did not take, so the offer stays stable
  wire dmq_pick_fr = dmq_hold_q ? dmq_hold_fr_q : !st_dmq_valid;
  wire dmq_in_valid = dmq_pick_fr ? fr_dmq_valid : st_dmq_valid;
  wire [DMQ_W-1:0] dmq_in_data = dmq_pick_fr ? {fr_dmq_write, fr_dmq_addr, fr_dmq_len, fr_dmq_tag} :
      {1'b0, st_dmq_addr, st_dmq_len, st_dmq_tag};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dmq_hold_q <= 1'b0;
      dmq_hold_fr_q <= 1'b0;
    end else begin
      dmq_hold_q <= dmq_in_valid && !dmq_in_ready;
      dmq_hold_fr_q <= dmq_pick_fr;
    end
  end

  iol_skid #(
      .WIDTH(DMQ_W)
  ) u_dmq_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(dmq_in_valid),
      .in_ready(dmq_in_ready),
      .in_data(dmq_in_data),
      .out_valid(pgw_dmq_valid),
      .out_ready(drm_pgw_dmq_ready),
      .out_data({pgw_dmq_write, pgw_dmq_addr, pgw_dmq_len, pgw_dmq_tag})
  );

  assign st_dmq_ready = dmq_in_ready && !dmq_pick_fr;
  assign fr_dmq_ready = dmq_in_ready && dmq_pick_fr;

  // Completion records
  reg cp_rd_en;
  reg [REC_ADDR_W-1:0] cp_rd_addr;
  wire [CPL_REC_W-1:0] cp_rec;

  iol_ram_1r1w #(
      .DEPTH(NUM_RECS),
      .WIDTH(CPL_REC_W)
  ) u_cpl_records (
      .clk(clk),
      .rd_en(cp_rd_en),
      .rd_addr(cp_rd_addr),
      .rd_data(cp_rec),
      .wr_en(take_job),
      .wr_addr({job_desc, job_slot}),
      .wr_data({job_lfn, job_way, take_gc, job_owns_way, job_src_valid, job_src_pfa, job_seq})
  );

  // Age of each descriptor's page grant: older_q[i][j] is set when i was
  // granted before j. Programs of one stream on one die must go out in grant
  // order, because grants follow the page order of the stream's open block.
  reg [NUM_DESC-1:0] older_q[0:NUM_DESC-1];
  reg [NUM_DESC-1:0] prog_ready;
  reg [NUM_DESC-1:0] prog_blocked;
  reg [NUM_DESC-1:0] die_busy;
  reg [NUM_DESC-1:0] next_free;
  reg [NUM_DESC-1:0] next_ready;
  reg [NUM_DESC-1:0] offer_set;
  reg stream_busy;
  reg streaming_q;
  reg [DESC_W-1:0] stream_desc_q;
  reg [PSLOT_W-1:0] sent_q;
  reg [NUM_DESC-1:0] primed_q;
  reg [NUM_DESC-1:0] pulled_q;
  reg [NUM_DESC-1:0] offer_oldest;
  reg [NUM_DESC-1:0] prime_ready;
  reg [NUM_DESC-1:0] prime_oldest;
  reg prog_any;
  reg [DESC_W-1:0] prog_pick;
  reg [DESC_W-1:0] prog_desc;
  reg prog_hold_q;
  reg [DESC_W-1:0] prog_hold_desc_q;
  reg prime_any;
  reg [DESC_W-1:0] prime_pick;
  integer e;

  function automatic pending_program;
    input [2:0] state;
    begin
      pending_program = (state == D_OPEN) || (state == D_CLOSING) || (state == D_WAIT) ||
          (state == D_PROG_Q) || (state == D_REALLOC);
    end
  endfunction

  // Command a page pair only while its die has no unfinished program of this unit and
  // no other page pair of this unit is between its command and the end of its
  // stream. At pwr_stop the kept page pairs are then those in the arrays and at
  // most one that still needs the data path.
  always @(*) begin
    stream_busy = streaming_q;
    for (d = 0; d < NUM_DESC; d = d + 1) begin
      if ((dstate_q[d] == D_PROG) && !pulled_q[d]) begin
        stream_busy = 1'b1;
      end
    end
    for (d = 0; d < NUM_DESC; d = d + 1) begin
      prog_blocked[d] = 1'b0;
      die_busy[d] = 1'b0;
      for (e = 0; e < NUM_DESC; e = e + 1) begin
        if (older_q[e][d] && pending_program(
                dstate_q[e]
            ) && (dstream_q[e] == dstream_q[d]) &&
                (dpfa_q[e][PFA_DIE_LSB+:DIE_W] == dpfa_q[d][PFA_DIE_LSB+:DIE_W])) begin
          prog_blocked[d] = 1'b1;
        end
        if ((dstate_q[e] == D_PROG) &&
            (dpfa_q[e][PFA_DIE_LSB+:DIE_W] == dpfa_q[d][PFA_DIE_LSB+:DIE_W])) begin
          die_busy[d] = 1'b1;
        end
      end
      next_free[d]  = (dstate_q[d] == D_PROG_Q) && !dmove_q[d] && !prog_blocked[d] && !die_busy[d];
      next_ready[d] = next_free[d] && !pwr_stop;
      prog_ready[d] = next_free[d] && !stream_busy;
    end
  end

  // Prefetch the commanded page pair that waits for its pull, or else the page pair
  // to be commanded next, so that its first frame is ready when the stream before
  // it ends
  always @(*) begin
    for (d = 0; d < NUM_DESC; d = d + 1) begin
      prime_ready[d] = (dstate_q[d] == D_PROG) && !pulled_q[d] && !primed_q[d];
    end
    if (prime_ready == {NUM_DESC{1'b0}}) begin
      prime_ready = next_ready & ~primed_q;
    end
    offer_set = ((prog_ready & primed_q) != {NUM_DESC{1'b0}}) ? (prog_ready & primed_q) : prog_ready;
  end

  // Offer the prefetched page pair, else the oldest staged one, and keep offering
  // it until the scheduler takes it
  always @(*) begin
    for (d = 0; d < NUM_DESC; d = d + 1) begin
      offer_oldest[d] = offer_set[d];
      prime_oldest[d] = prime_ready[d];
      for (e = 0; e < NUM_DESC; e = e + 1) begin
        if (offer_set[e] && older_q[e][d]) begin
          offer_oldest[d] = 1'b0;
        end
        if (prime_ready[e] && older_q[e][d]) begin
          prime_oldest[d] = 1'b0;
        end
      end
    end
    prog_any   = prog_hold_q || (!pwr_stop && (|prog_ready));
    prog_pick  = prog_hold_desc_q;
    prime_any  = |prime_ready;
    prime_pick = {DESC_W{1'b0}};
    for (d = NUM_DESC - 1; d >= 0; d = d - 1) begin
      if (!prog_hold_q && offer_oldest[d]) begin
        prog_pick = d[DESC_W-1:0];
      end
      if (prime_oldest[d]) begin
        prime_pick = d[DESC_W-1:0];
      end
    end
  end

  // Apply pwr_stop after the pick, so that it only chooses between two page addresses on its
  // way to the port. Under pwr_stop only a held offer stays.
  always @(*) begin
    prog_desc = pwr_stop ? prog_hold_desc_q : prog_pick;
  end

  // Select the offered page address straight from the one-hot oldest offer, without encoding
  // and decoding its index. Grants order every pair of granted descriptors, so at most one
  // offer is the oldest.
  reg [PFA_W-1:0] offer_pfa;
  always @(*) begin
    offer_pfa = {PFA_W{1'b0}};
    for (d = 0; d < NUM_DESC; d = d + 1) begin
      offer_pfa = offer_pfa | (dpfa_q[d] & {PFA_W{offer_oldest[d]}});
    end
  end

  wire offer_held = pwr_stop || prog_hold_q || (offer_set == {NUM_DESC{1'b0}});

  assign pgw_prg_valid = prog_any;
  assign pgw_prg_pfa   = offer_held ? dpfa_q[prog_hold_desc_q] : offer_pfa;
  assign pgw_prg_tag   = {NCLIENT_PROGRAM, {(NTAG_W - NCLIENT_W - DESC_W) {1'b0}}, prog_desc};
  wire prog_issue = prog_any && sch_pgw_prg_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prog_hold_q <= 1'b0;
      prog_hold_desc_q <= {DESC_W{1'b0}};
    end else begin
      prog_hold_q <= prog_any && !sch_pgw_prg_ready;
      prog_hold_desc_q <= prog_desc;
    end
  end

  // A pull for another page pair than the prefetched one costs a refetch
  assign st_prime_valid = prime_any;
  assign st_prime_desc  = prime_pick;
  wire [DESC_W-1:0] pull_desc = sch_pgw_pull_tag[DESC_W-1:0];
  wire pull_take = sch_pgw_pull_valid && pgw_pull_ready;
  wire frame_sent = pgw_wd_valid && sch_pgw_wd_ready && pgw_wd_last;

  // Follow the pulled page pair to its last beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      streaming_q <= 1'b0;
      stream_desc_q <= {DESC_W{1'b0}};
      sent_q <= {PSLOT_W{1'b0}};
    end else if (pull_take) begin
      streaming_q <= 1'b1;
      stream_desc_q <= pull_desc;
      sent_q <= {PSLOT_W{1'b0}};
    end else if (frame_sent) begin
      sent_q <= sent_q + 1'b1;
      if (sent_q == LAST_SLOT) begin
        streaming_q <= 1'b0;
      end
    end
  end

  // A page grant starts a new use of the descriptor
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      primed_q <= {NUM_DESC{1'b0}};
      pulled_q <= {NUM_DESC{1'b0}};
    end else begin
      for (d = 0; d < NUM_DESC; d = d + 1) begin
        if (al_ok && al_desc_q == d[DESC_W-1:0]) begin
          primed_q[d] <= 1'b0;
          pulled_q[d] <= 1'b0;
        end else begin
          if (st_flush_done) begin
            primed_q[d] <= 1'b0;
          end else if (st_take_valid && st_take_desc == d[DESC_W-1:0]) begin
            primed_q[d] <= 1'b1;
          end
          if (pull_take && pull_desc == d[DESC_W-1:0]) begin
            pulled_q[d] <= 1'b1;
          end
        end
      end
    end
  end

  // A grant makes its descriptor the youngest
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (d = 0; d < NUM_DESC; d = d + 1) begin
        older_q[d] <= {NUM_DESC{1'b0}};
      end
    end else if (al_ok) begin
      for (d = 0; d < NUM_DESC; d = d + 1) begin
        older_q[d][al_desc_q] <= d[DESC_W-1:0] != al_desc_q;
      end
      older_q[al_desc_q] <= {NUM_DESC{1'b0}};
    end
  end

  // Program results go to the block manager: a failure at once, a success only
  // after the mapping has answered every update of the page pair, so that the
  // block is never seen idle while its new frames are still being counted.
  wire [DESC_W-1:0] cpl_desc = sch_pgw_cpl_tag[DESC_W-1:0];
  wire cq_valid;
  wire [DESC_W-1:0] cq_desc;
  wire cq_pop;
  wire cpl_fail = sch_pgw_cpl_valid && !sch_pgw_cpl_pass;
  reg pres_valid_q;
  reg [PFA_W-1:0] pres_pfa_q;
  reg pres_pass_q;
  reg pass_pending_q;
  reg [PFA_W-1:0] pass_pfa_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pres_valid_q   <= 1'b0;
      pres_pfa_q     <= {PFA_W{1'b0}};
      pres_pass_q    <= 1'b0;
      pass_pending_q <= 1'b0;
      pass_pfa_q     <= {PFA_W{1'b0}};
    end else begin
      pres_valid_q <= cpl_fail || pass_pending_q;
      pres_pass_q  <= !cpl_fail;
      pres_pfa_q   <= cpl_fail ? dpfa_q[cpl_desc] : pass_pfa_q;
      if (cq_pop) begin
        pass_pending_q <= 1'b1;
        pass_pfa_q     <= dpfa_q[cq_desc];
      end else if (pass_pending_q && !cpl_fail) begin
        pass_pending_q <= 1'b0;
      end
    end
  end

  assign pgw_pres_valid = pres_valid_q;
  assign pgw_pres_pfa   = pres_pfa_q;
  assign pgw_pres_pass  = pres_pass_q;

  // A block whose program failed takes no further program. Page pairs already
  // granted on it move to a new page once staged. A grant in flight when the
  // failure is reported can still land on the block, because the block manager
  // holds only later requests of the die until it has taken the result.
  localparam BLOCK_KEY_W = PFA_W - PFA_BLK_LSB;
  wire fail_seen = pres_valid_q && !pres_pass_q;
  wire [BLOCK_KEY_W-1:0] fail_block = pres_pfa_q[PFA_W-1:PFA_BLK_LSB];
  reg al_check_q;
  reg [BLOCK_KEY_W-1:0] al_check_block_q;
  reg [NUM_DESC-1:0] fail_match;

  always @(*) begin
    for (d = 0; d < NUM_DESC; d = d + 1) begin
      fail_match[d] = fail_seen && pending_program(dstate_q[d]) && (dstate_q[d] != D_REALLOC) &&
          (dpfa_q[d][PFA_W-1:PFA_BLK_LSB] == fail_block);
    end
  end

  // Check the grant of a request that was in flight at the failure
  wire al_check = al_check_q || fail_seen;
  wire [BLOCK_KEY_W-1:0] al_check_block = al_check_q ? al_check_block_q : fail_block;
  wire al_stale = al_ok && al_check &&
      (blk_pgw_alloc_rsp_pfa[PFA_W-1:PFA_BLK_LSB] == al_check_block);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_check_q <= 1'b0;
      al_check_block_q <= {BLOCK_KEY_W{1'b0}};
    end else if ((al_state_q == AL_WAIT) && blk_pgw_alloc_rsp_valid) begin
      al_check_q <= 1'b0;
    end else if (fail_seen && (al_state_q != AL_IDLE) &&
                 (fail_block[BLOCK_KEY_W-1-:DIE_W] == al_die_q)) begin
      al_check_q <= 1'b1;
      al_check_block_q <= fail_block;
    end
  end

  // Completion queue of programmed descriptors
  wire cq_in_ready;
  wire [CQ_W-1:0] cq_count;

  iol_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(NUM_DESC)
  ) u_cq (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(sch_pgw_cpl_valid && sch_pgw_cpl_pass),
      .in_ready(cq_in_ready),
      .in_data(cpl_desc),
      .out_valid(cq_valid),
      .out_ready(cq_pop),
      .out_data(cq_desc),
      .count(cq_count)
  );

  // Frame passes: map, then clean, each frame of a programmed page pair. After
  // pwr_stop the same engine lets go of the frames of every page pair at once, and
  // reports the frames of a released pair done once its staging jobs have ended.
  localparam [1:0] PASS_PROGRAMMED = 2'd0;
  localparam [1:0] PASS_KEEP = 2'd1;
  localparam [1:0] PASS_RELEASE = 2'd2;
  localparam [1:0] PASS_JOB = 2'd3;

  reg [2:0] cp_state_q;
  reg [1:0] cp_pass_q;
  reg [DESC_W-1:0] cp_desc_q;
  reg cp_dir_q;
  reg [PSLOT_W-1:0] cp_slot_q;
  reg [CPL_REC_W-1:0] cp_rec_q;
  reg cp_ok_q;
  reg cp_rec_valid_q;
  wire [LFN_W-1:0] cp_lfn = cp_rec_q[CPL_REC_W-1-:LFN_W];
  wire [WAY_W-1:0] cp_way = cp_rec_q[CPL_REC_W-1-LFN_W-:WAY_W];
  wire cp_gc = cp_rec_q[SEQ_W+PFA_W+2];
  wire cp_owns_way = cp_rec_q[SEQ_W+PFA_W+1];
  wire cp_cas = cp_rec_q[SEQ_W+PFA_W];
  wire [PFA_W-1:0] cp_old = cp_rec_q[SEQ_W+:PFA_W];
  wire [SEQ_W-1:0] cp_seq = cp_rec_q[SEQ_W-1:0];
  wire [PFA_W-1:0] cp_pfa = {dpfa_q[cp_desc_q][PFA_W-1:FRAME_IDX_W], cp_slot_q};
  wire cp_last = (cp_pass_q == PASS_JOB) || ({1'b0, cp_slot_q} == dused_q[cp_desc_q] - 1'b1);
  wire cp_map_ready;
  wire cp_rsp_valid = map_pgw_rsp_valid && map_pgw_rsp_tag[TAG_W-1];
  wire cp_dir_frame = cp_dir_q && cp_owns_way;
  wire cp_end = ((cp_state_q == CP_NEXT) && cp_last) || (cp_state_q == CP_EMPTY);
  wire [CPL_REC_W-1:0] drop_rec = {
    drop_entry[DROP_W-1-:LFN_W+WAY_W], drop_entry[1:0], 1'b0, {PFA_W{1'b0}}, {SEQ_W{1'b0}}
  };

  // Page pairs to let go after pwr_stop, and released ones to report, except one
  // that waits for a page grant. An offer held across the stop may still be taken,
  // so its page pair is neither let go nor reported while it is offered. A kept
  // page pair streams its valid lines from the cache frames, so its frames keep
  // CLEANING until its last beat has left. Released earlier, a frame could be
  // imaged, turn clean and lose its way to a fill still in flight, and the page
  // pair would then program the fill's data under the frame's LFN.
  reg let_any;
  reg [DESC_W-1:0] let_desc;
  reg let_offered;
  reg let_streamed;
  always @(*) begin
    let_any  = 1'b0;
    let_desc = {DESC_W{1'b0}};
    for (d = NUM_DESC - 1; d >= 0; d = d - 1) begin
      let_offered = prog_hold_q && (prog_hold_desc_q == d[DESC_W-1:0]);
      let_streamed = (dstate_q[d] == D_PROG) && pulled_q[d] &&
          !(streaming_q && (stream_desc_q == d[DESC_W-1:0]));
      if (pwr_stop && !((al_state_q != AL_IDLE) && (al_desc_q == d[DESC_W-1:0])) &&
          (((let_streamed || (pending_program(
              dstate_q[d]
          ) && !let_offered)) && !dlet_q[d]) || (pending_program(
              dstate_q[d]
          ) && !ddrop_q[d] && (ddone_q[d] == dused_q[d]) && !let_offered))) begin
        let_any  = 1'b1;
        let_desc = d[DESC_W-1:0];
      end
    end
  end

  wire start_programmed = (cp_state_q == CP_IDLE) && cq_valid;
  wire start_let = (cp_state_q == CP_IDLE) && !cq_valid && let_any;
  wire start_job = (cp_state_q == CP_IDLE) && !cq_valid && !let_any && drop_valid;
  assign drop_pop = start_job;

  always @(*) begin
    cp_rd_en   = cp_state_q == CP_READ;
    cp_rd_addr = {cp_desc_q, cp_slot_q};
  end

  assign cq_pop = cp_end && (cp_pass_q == PASS_PROGRAMMED);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_state_q <= CP_IDLE;
      cp_pass_q <= PASS_PROGRAMMED;
      cp_desc_q <= {DESC_W{1'b0}};
      cp_dir_q <= 1'b0;
      cp_slot_q <= {PSLOT_W{1'b0}};
      cp_ok_q <= 1'b0;
    end else begin
      case (cp_state_q)
        CP_IDLE: begin
          cp_slot_q <= {PSLOT_W{1'b0}};
          cp_ok_q   <= 1'b0;
          if (start_programmed) begin
            cp_state_q <= CP_READ;
            cp_pass_q  <= PASS_PROGRAMMED;
            cp_desc_q  <= cq_desc;
            cp_dir_q   <= !dlet_q[cq_desc];
          end else if (start_let) begin
            cp_state_q <= (dused_q[let_desc] == {SLOT_COUNT_W{1'b0}}) ? CP_EMPTY : CP_READ;
            cp_pass_q  <= dlet_q[let_desc] ? PASS_RELEASE : PASS_KEEP;
            cp_desc_q  <= let_desc;
            cp_dir_q   <= !dlet_q[let_desc];
          end else if (start_job) begin
            cp_state_q <= CP_MAP;
            cp_pass_q  <= PASS_JOB;
            cp_dir_q   <= 1'b1;
          end
        end
        CP_READ: cp_state_q <= CP_MAP;
        CP_MAP: begin
          if (cp_pass_q == PASS_PROGRAMMED) begin
            if (cp_map_ready) begin
              cp_state_q <= CP_MAP_WAIT;
            end
          end else if (!cp_rec_valid_q) begin
            cp_state_q <= cp_dir_frame ? CP_DIR : CP_NEXT;
          end
        end
        CP_MAP_WAIT: begin
          if (cp_rsp_valid) begin
            cp_ok_q <= !cp_cas || map_pgw_rsp_ok;
            cp_state_q <= cp_dir_frame ? CP_DIR : CP_NEXT;
          end
        end
        CP_DIR: begin
          if (pgw_dop_ready) begin
            cp_state_q <= CP_DIR_WAIT;
          end
        end
        CP_DIR_WAIT: begin
          if (dir_pgw_rsp_valid) begin
            cp_state_q <= CP_NEXT;
          end
        end
        CP_NEXT: begin
          cp_slot_q  <= cp_slot_q + 1'b1;
          cp_state_q <= cp_last ? CP_IDLE : CP_READ;
        end
        default: cp_state_q <= CP_IDLE;
      endcase
    end
  end

  // Latch the record the cycle after its read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_rec_valid_q <= 1'b0;
    end else begin
      cp_rec_valid_q <= cp_state_q == CP_READ;
    end
  end

  always @(posedge clk) begin
    if (cp_rec_valid_q) begin
      cp_rec_q <= cp_rec;
    end else if (start_job) begin
      cp_rec_q <= drop_rec;
    end
  end

  // Mapping port: completion updates, then frame engine lookups. A lookup carries
  // no old address or sequence, so that its offer stays stable while the
  // completion path loads its next record.
  wire cp_map_want = (cp_state_q == CP_MAP) && !cp_rec_valid_q && (cp_pass_q == PASS_PROGRAMMED);
  localparam MAPQ_W = MOP_W + LFN_W + 2 * PFA_W + SEQ_W + TAG_W;
  wire mapq_in_ready;
  reg mapq_hold_q;
  reg mapq_hold_cp_q;
  wire mapq_pick_cp = mapq_hold_q ? mapq_hold_cp_q : cp_map_want;
  wire mapq_in_valid = mapq_pick_cp ? cp_map_want : fm_map_valid;
  wire [MAPQ_W-1:0] mapq_in_data = mapq_pick_cp ?
      {(cp_cas ? MOP_CAS : MOP_UPDATE), cp_lfn, cp_pfa, cp_old, cp_seq, {1'b1, {(TAG_W - 1) {1'b0}}}} :
      {fm_map_code, fm_map_lfn, fm_map_pfa, {PFA_W{1'b0}}, {SEQ_W{1'b0}}, fm_map_tag};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mapq_hold_q <= 1'b0;
      mapq_hold_cp_q <= 1'b0;
    end else begin
      mapq_hold_q <= mapq_in_valid && !mapq_in_ready;
      mapq_hold_cp_q <= mapq_pick_cp;
    end
  end

  iol_skid #(
      .WIDTH(MAPQ_W)
  ) u_map_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(mapq_in_valid),
      .in_ready(mapq_in_ready),
      .in_data(mapq_in_data),
      .out_valid(pgw_map_valid),
      .out_ready(map_pgw_ready),
      .out_data({pgw_map_code, pgw_map_lfn, pgw_map_pfa, pgw_map_old, pgw_map_seq, pgw_map_tag})
  );

  assign pgw_map_mapped = 1'b1;
  assign cp_map_ready = mapq_pick_cp && mapq_in_ready;
  assign fm_map_ready = !mapq_pick_cp && mapq_in_ready;

  // Clean done, keeping the dirty lines when a relocation lost its race or the frame
  // is let go after pwr_stop
  assign pgw_dop_valid = cp_state_q == CP_DIR;
  assign pgw_dop_code = DOP_CLEAN_DONE;
  assign pgw_dop_lfn = cp_lfn;
  assign pgw_dop_way = cp_way;
  assign pgw_dop_mask = {LINE_MASK_W{1'b0}};
  assign pgw_dop_mask2 = {LINE_MASK_W{1'b0}};
  assign pgw_dop_flags = (cp_ok_q && (cp_pass_q == PASS_PROGRAMMED)) ? {DFLAG_W{1'b0}} :
      ({{(DFLAG_W - 1) {1'b0}}, 1'b1} << DFLAG_KEEP_DIRTY);

  // Report each finished frame to its source. A relocation that owns no way
  // finishes with its mapping answer, because the collector unpins the way itself.
  // A pass that only lets go of frames reports nothing.
  wire cp_done = (cp_pass_q != PASS_KEEP) && (((cp_state_q == CP_DIR_WAIT) && dir_pgw_rsp_valid) ||
      ((cp_state_q == CP_NEXT) && !cp_dir_frame));
  assign pgw_evc_done_valid = cp_done && !cp_gc;
  assign pgw_evc_done_lfn = cp_lfn;
  assign pgw_evc_done_ok = cp_ok_q;
  assign pgw_gc_done_valid = cp_done && cp_gc;
  assign pgw_gc_done_lfn = cp_lfn;
  assign pgw_gc_done_ok = cp_ok_q;

  // Descriptor state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (d = 0; d < NUM_DESC; d = d + 1) begin
        dstate_q[d]  <= D_FREE;
        dstream_q[d] <= STREAM_HOST;
        dused_q[d]   <= {SLOT_COUNT_W{1'b0}};
        ddone_q[d]   <= {SLOT_COUNT_W{1'b0}};
        dfill_q[d]   <= {SLOT_COUNT_W{1'b0}};
      end
      dlet_q <= {NUM_DESC{1'b0}};
      ddrop_q <= {NUM_DESC{1'b0}};
      dmove_q <= {NUM_DESC{1'b0}};
      host_open_q <= 1'b0;
      host_desc_q <= {DESC_W{1'b0}};
      gc_open_q <= 1'b0;
      gc_desc_q <= {DESC_W{1'b0}};
      gc_die_q <= {DIE_W{1'b0}};
      host_idle_q <= {IDLE_W{1'b0}};
      gc_idle_q <= {IDLE_W{1'b0}};
      seq_q <= {{(SEQ_W - 1) {1'b0}}, 1'b1};
      host_turn_q <= 1'b0;
    end else begin
      if (take_gc) begin
        host_turn_q <= 1'b1;
      end else if (take_evc) begin
        host_turn_q <= 1'b0;
      end

      // Number each frame with new data as its job is taken
      if (pwr_seq_valid) begin
        seq_q <= pwr_seq_value;
      end else if (job_fresh) begin
        seq_q <= seq_q + 1'b1;
      end

      // Open a descriptor on a granted page
      if (al_open) begin
        dstate_q[al_desc_q] <= D_OPEN;
        dstream_q[al_desc_q] <= al_stream_q;
        dused_q[al_desc_q] <= {SLOT_COUNT_W{1'b0}};
        ddone_q[al_desc_q] <= {SLOT_COUNT_W{1'b0}};
        dlet_q[al_desc_q] <= 1'b0;
        ddrop_q[al_desc_q] <= 1'b0;
        if (al_stream_q == STREAM_GC) begin
          gc_open_q <= 1'b1;
          gc_desc_q <= al_desc_q;
          gc_die_q  <= al_die_q;
          gc_idle_q <= {IDLE_W{1'b0}};
        end else begin
          host_open_q <= 1'b1;
          host_desc_q <= al_desc_q;
          host_idle_q <= {IDLE_W{1'b0}};
        end
      end
      if (al_ok && al_realloc_q) begin
        dstate_q[al_desc_q] <= D_PROG_Q;
      end

      // Mark page pairs on a block whose program failed
      dmove_q <= dmove_q | fail_match;
      if (al_ok) begin
        dmove_q[al_desc_q] <= al_stale;
      end

      // Fill slots
      if (take_job) begin
        dused_q[job_desc] <= job_used + 1'b1;
      end
      // A job that waits for a frame context keeps its descriptor from timing out
      if (take_evc || (evc_job_valid && host_fits)) begin
        host_idle_q <= {IDLE_W{1'b0}};
      end else if (host_open_q && host_idle_q != IDLE_LIMIT[IDLE_W-1:0]) begin
        host_idle_q <= host_idle_q + 1'b1;
      end
      if (take_gc || (gc_job_valid && gc_fits)) begin
        gc_idle_q <= {IDLE_W{1'b0}};
      end else if (gc_open_q && gc_idle_q != IDLE_LIMIT[IDLE_W-1:0]) begin
        gc_idle_q <= gc_idle_q + 1'b1;
      end
      if (fdone_valid) begin
        ddone_q[fdone_desc] <= ddone_q[fdone_desc] + 1'b1;
      end

      // Close
      if (host_close) begin
        host_open_q <= 1'b0;
        dstate_q[host_desc_q] <= D_CLOSING;
        dfill_q[host_desc_q] <= dused_q[host_desc_q];
      end
      if (gc_close) begin
        gc_open_q <= 1'b0;
        dstate_q[gc_desc_q] <= D_CLOSING;
        dfill_q[gc_desc_q] <= dused_q[gc_desc_q];
      end
      if (close_any && close_full) begin
        dstate_q[close_desc] <= D_WAIT;
      end else if (close_write) begin
        dfill_q[close_desc] <= dfill_q[close_desc] + 1'b1;
      end

      // Program once every frame is staged, or free a released page pair
      for (d = 0; d < NUM_DESC; d = d + 1) begin
        if (dstate_q[d] == D_WAIT && ddone_q[d] == dused_q[d]) begin
          dstate_q[d] <= ddrop_q[d] ? D_FREE : D_PROG_Q;
        end
      end
      if (prog_issue) begin
        dstate_q[prog_desc] <= D_PROG;
      end

      // Ask for a new page for a staged page pair on a failed block
      for (d = 0; d < NUM_DESC; d = d + 1) begin
        if ((dstate_q[d] == D_PROG_Q) && dmove_q[d]) begin
          dstate_q[d] <= D_REALLOC;
        end
      end

      // Program results
      if (sch_pgw_cpl_valid) begin
        dstate_q[cpl_desc] <= sch_pgw_cpl_pass ? D_CPL : D_REALLOC;
      end
      if (cq_pop) begin
        dstate_q[cq_desc] <= D_FREE;
      end

      // Let go of page pairs after pwr_stop. A released pair waits for its staging
      // jobs to end before it is freed.
      if (start_let) begin
        dlet_q[let_desc] <= 1'b1;
      end
      if (cp_end && (cp_pass_q == PASS_RELEASE)) begin
        dstate_q[cp_desc_q] <= D_WAIT;
        ddrop_q[cp_desc_q]  <= 1'b1;
      end
      if (pwr_stop) begin
        host_open_q <= 1'b0;
        gc_open_q   <= 1'b0;
      end
    end
  end

  // A new page for a page pair whose program failed
  always @(posedge clk) begin
    if (al_ok) begin
      dpfa_q[al_desc_q] <= blk_pgw_alloc_rsp_pfa;
    end
  end

  // Errors: program failures on lane 0, lost or damaged hole data on lane 1
  reg [PGW_ERR_LANES-1:0] err_valid_q;
  reg [ERR_INFO_W-1:0] err_pfa_q;
  reg [ERR_CODE_W-1:0] err_frame_code_q;
  reg [ERR_INFO_W-1:0] err_frame_info_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= {PGW_ERR_LANES{1'b0}};
      err_pfa_q <= {ERR_INFO_W{1'b0}};
      err_frame_code_q <= {ERR_CODE_W{1'b0}};
      err_frame_info_q <= {ERR_INFO_W{1'b0}};
    end else begin
      err_valid_q <= {fr_err_valid, sch_pgw_cpl_valid && !sch_pgw_cpl_pass};
      if (sch_pgw_cpl_valid && !sch_pgw_cpl_pass) begin
        err_pfa_q <= {{(ERR_INFO_W - PFA_W) {1'b0}}, dpfa_q[cpl_desc]};
      end
      if (fr_err_valid) begin
        err_frame_code_q <= fr_err_code;
        err_frame_info_q <= fr_err_info;
      end
    end
  end

  assign pgw_err_valid = err_valid_q;
  assign pgw_err_code  = {err_frame_code_q, ERR_PROGRAM_FAIL};
  assign pgw_err_info  = {err_frame_info_q, err_pfa_q};
  assign pgw_seq_next  = seq_q;

  // Fields the page writer does not use
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_pgw = &{1'b0, dir_pgw_rsp_code, dir_pgw_rsp_way, dir_pgw_rsp_lfn, dir_pgw_rsp_vmask,
      dir_pgw_rsp_dmask, dir_pgw_rsp_flags, evc_job_src_valid, evc_job_src_pfa,
      evc_job_seq_valid, evc_job_seq, evc_job_die, drm_pgw_dmr_last, drm_pgw_dmb_tag,
      sch_pgw_pull_tag, sch_pgw_cpl_tag, cq_in_ready, cq_count, reg_base_cache, al_fail, drop_count};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
