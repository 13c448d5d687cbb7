// Block manager

module iol_block (
    clk,
    rst_n,
    // watermarks
    reg_gc_low,
    reg_gc_high,
    reg_gc_reserve,
    reg_wear_delta,
    reg_wear_enable,
    reg_gc_enable,
    // page writer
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
    // power-loss unit
    pwr_alloc_valid,
    blk_pwr_alloc_ready,
    pwr_alloc_stream,
    pwr_alloc_die,
    blk_pwr_alloc_rsp_valid,
    blk_pwr_alloc_rsp_ok,
    blk_pwr_alloc_rsp_pfa,
    pwr_pres_valid,
    pwr_pres_pfa,
    pwr_pres_pass,
    // valid counts
    map_blk_vc_valid,
    map_blk_vc_block,
    map_blk_vc_count,
    map_blk_vc_idle,
    blk_map_vc_ready,
    // erases
    blk_ers_valid,
    sch_ers_ready,
    blk_ers_pfa,
    blk_ers_tag,
    sch_blk_cpl_valid,
    sch_blk_cpl_tag,
    sch_blk_cpl_pass,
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
    // recovery
    blk_table_ready,
    pwr_blk_go,
    pwr_mark_valid,
    blk_pwr_mark_ready,
    pwr_mark_block,
    pwr_mark_kind,
    pwr_mark_entry,
    // block table copies
    pwr_tab_rd_valid,
    blk_tab_rd_ready,
    pwr_tab_rd_block,
    blk_tab_rsp_valid,
    blk_tab_rsp_entry,
    blk_tab_change,
    blk_erase_busy,
    // status
    blk_gc_need,
    blk_gc_room,
    blk_gc_slot,
    blk_free_blocks,
    blk_reserve_low,
    blk_ready,
    reg_query_block,
    blk_query_state,
    blk_query_ecount,
    // error log
    blk_err_valid,
    blk_err_code,
    blk_err_info
);

  parameter NUM_DIES = 16;
  parameter BLOCKS = 2048;
  parameter PAGES = 2048;
  parameter ECOUNT_W = 16;

  `include "iol_defs.vh"
  `include "iol_nand.vh"

  input clk;
  input rst_n;

  input [BLK_W:0] reg_gc_low;
  input [BLK_W:0] reg_gc_high;
  input [BLK_W:0] reg_gc_reserve;
  input [15:0] reg_wear_delta;
  input reg_wear_enable;
  input reg_gc_enable;

  input pgw_alloc_valid;
  output blk_pgw_alloc_ready;
  input [STREAM_W-1:0] pgw_alloc_stream;
  input [DIE_W-1:0] pgw_alloc_die;
  output blk_pgw_alloc_rsp_valid;
  output blk_pgw_alloc_rsp_ok;
  output [PFA_W-1:0] blk_pgw_alloc_rsp_pfa;
  input pgw_pres_valid;
  input [PFA_W-1:0] pgw_pres_pfa;
  input pgw_pres_pass;
  input [NUM_DIES-1:0] pgw_host_busy;

  input pwr_alloc_valid;
  output blk_pwr_alloc_ready;
  input [STREAM_W-1:0] pwr_alloc_stream;
  input [DIE_W-1:0] pwr_alloc_die;
  output blk_pwr_alloc_rsp_valid;
  output blk_pwr_alloc_rsp_ok;
  output [PFA_W-1:0] blk_pwr_alloc_rsp_pfa;
  input pwr_pres_valid;
  input [PFA_W-1:0] pwr_pres_pfa;
  input pwr_pres_pass;

  input map_blk_vc_valid;
  input [BLOCK_ID_W-1:0] map_blk_vc_block;
  input [VCOUNT_W-1:0] map_blk_vc_count;
  input map_blk_vc_idle;
  output blk_map_vc_ready;

  output blk_ers_valid;
  input sch_ers_ready;
  output [PFA_W-1:0] blk_ers_pfa;
  output [NTAG_W-1:0] blk_ers_tag;
  input sch_blk_cpl_valid;
  input [NTAG_W-1:0] sch_blk_cpl_tag;
  input sch_blk_cpl_pass;

  input gc_vic_valid;
  output blk_gc_vic_ready;
  input [DIE_W-1:0] gc_vic_die;
  input gc_vic_policy;
  output blk_gc_vic_rsp_valid;
  output blk_gc_vic_rsp_ok;
  output [PFA_W-1:0] blk_gc_vic_rsp_pfa;
  input gc_vic_done_valid;
  input [PFA_W-1:0] gc_vic_done_pfa;

  output blk_table_ready;
  input pwr_blk_go;
  input pwr_mark_valid;
  output blk_pwr_mark_ready;
  input [BLOCK_ID_W-1:0] pwr_mark_block;
  input [MARK_W-1:0] pwr_mark_kind;
  input [TAB_ENTRY_W-1:0] pwr_mark_entry;

  input pwr_tab_rd_valid;
  output blk_tab_rd_ready;
  input [BLOCK_ID_W-1:0] pwr_tab_rd_block;
  output blk_tab_rsp_valid;
  output [TAB_ENTRY_W-1:0] blk_tab_rsp_entry;
  output [NUM_DIES-1:0] blk_tab_change;
  output [NUM_DIES-1:0] blk_erase_busy;

  output [NUM_DIES-1:0] blk_gc_need;
  output [NUM_DIES-1:0] blk_gc_room;
  output [NUM_DIES-1:0] blk_gc_slot;
  output [BLOCK_ID_W:0] blk_free_blocks;
  output blk_reserve_low;
  output blk_ready;
  input [BLOCK_ID_W-1:0] reg_query_block;
  output [3:0] blk_query_state;
  output [11:0] blk_query_ecount;

  output blk_err_valid;
  output [ERR_CODE_W-1:0] blk_err_code;
  output [ERR_INFO_W-1:0] blk_err_info;

  // Geometry
  localparam BLK_IDX_W = $clog2(BLOCKS);
  localparam PAGE_IDX_W = $clog2(PAGES);
  localparam DIE_IDX_W = (NUM_DIES > 1) ? $clog2(NUM_DIES) : 1;
  localparam TBL_ADDR_W = DIE_IDX_W + BLK_IDX_W;
  localparam TBL_DEPTH = NUM_DIES * BLOCKS;
  localparam FREE_CNT_W = BLK_IDX_W + 1;
  localparam NSTREAMS = 4;
  localparam [PAGE_IDX_W-1:0] LAST_PAGE = {PAGE_IDX_W{1'b1}};
  localparam [31:0] ALL_BLOCKS_WIDE = BLOCKS;
  localparam [FREE_CNT_W-1:0] ALL_BLOCKS = ALL_BLOCKS_WIDE[FREE_CNT_W-1:0];
  localparam [TBL_ADDR_W-1:0] LAST_TBL_ADDR = {TBL_ADDR_W{1'b1}};
  localparam [31:0] LAST_DIE_WIDE = NUM_DIES - 1;
  localparam [DIE_W-1:0] LAST_DIE = LAST_DIE_WIDE[DIE_W-1:0];

  // Block states as shown in BLOCK_INFO
  localparam ST_W = 3;
  localparam [ST_W-1:0] ST_FREE = 3'd0;
  localparam [ST_W-1:0] ST_OPEN = 3'd1;
  localparam [ST_W-1:0] ST_CLOSED = 3'd2;
  localparam [ST_W-1:0] ST_ERASING = 3'd3;
  localparam [ST_W-1:0] ST_RETIRING = 3'd4;
  localparam [ST_W-1:0] ST_BAD = 3'd5;
  localparam [ST_W-1:0] ST_UNKNOWN = 3'd6;
  localparam [ST_W-1:0] ST_DRAIN = 3'd7;

  // Block lists per die: valid-count bins, erase candidates, retiring blocks
  localparam NBINS = 8;
  localparam BIN_W = 3;
  localparam [31:0] LAST_BIN_WIDE = NBINS - 1;
  localparam [BIN_W-1:0] LAST_BIN = LAST_BIN_WIDE[BIN_W-1:0];
  localparam NLISTS = NBINS + 2;
  localparam LIST_W = 4;
  localparam [LIST_W-1:0] LIST_ERASE = NBINS;
  localparam [LIST_W-1:0] LIST_RETIRE = NBINS + 1;
  localparam [LIST_W-1:0] LIST_NONE = 4'd15;
  localparam [LIST_W-1:0] LIST_BINS = NBINS;
  localparam STAMP_W = 16;
  localparam STAMP_SHIFT = 10;

  // Block table word
  localparam TW_W = ST_W + LIST_W + 1 + 1 + VCOUNT_W;
  localparam TW_VCOUNT_LSB = 0;
  localparam TW_IDLE_BIT = VCOUNT_W;
  localparam TW_HELD_BIT = VCOUNT_W + 1;
  localparam TW_LIST_LSB = VCOUNT_W + 2;
  localparam TW_STATE_LSB = TW_LIST_LSB + LIST_W;
  localparam ENTRY_W = ECOUNT_W + BLK_IDX_W;

  // Pipeline operations
  localparam OPC_W = 4;
  localparam [OPC_W-1:0] OPC_VC = 4'd0;
  localparam [OPC_W-1:0] OPC_PRES = 4'd1;
  localparam [OPC_W-1:0] OPC_ALLOC = 4'd2;
  localparam [OPC_W-1:0] OPC_ERASE_START = 4'd3;
  localparam [OPC_W-1:0] OPC_ERASE_DONE = 4'd4;
  localparam [OPC_W-1:0] OPC_VIC_PICK = 4'd5;
  localparam [OPC_W-1:0] OPC_VIC_DONE = 4'd6;
  localparam [OPC_W-1:0] OPC_INSERT = 4'd7;
  localparam [OPC_W-1:0] OPC_RESERVE = 4'd8;
  localparam [OPC_W-1:0] OPC_QUERY = 4'd9;
  localparam [OPC_W-1:0] OPC_MARK = 4'd10;
  localparam [OPC_W-1:0] OPC_DUMP = 4'd11;

  // Queue entry widths
  localparam VC_W = BLOCK_ID_W + VCOUNT_W + 1;
  localparam VC_DEPTH = 16;
  localparam PRES_W = PFA_W + 1;
  localparam CPL_W = NTAG_W + 1;
  localparam ALLOC_W = STREAM_W + DIE_W;
  localparam VIC_W = DIE_W + 1;
  localparam ERS_W = PFA_W + NTAG_W;

  // Valid-count bin of a closed block
  function [LIST_W-1:0] bin_of;
    input [VCOUNT_W-1:0] count;
    begin
      if (count[PAGE_IDX_W+3]) begin
        bin_of = NBINS - 1;
      end else begin
        bin_of = {1'b0, count[PAGE_IDX_W+2:PAGE_IDX_W]};
      end
    end
  endfunction

  // Closed blocks in a valid-count bin are the candidates for static wear leveling
  function in_bin;
    input [LIST_W-1:0] list;
    begin
      in_bin = (list < LIST_BINS);
    end
  endfunction

  // List a block belongs in, given its state and counts
  function [LIST_W-1:0] list_for;
    input [ST_W-1:0] state;
    input idle;
    input [VCOUNT_W-1:0] count;
    begin
      if (state == ST_CLOSED) begin
        list_for = idle ? LIST_ERASE : bin_of(count);
      end else if (state == ST_RETIRING) begin
        list_for = idle ? LIST_NONE : LIST_RETIRE;
      end else begin
        list_for = LIST_NONE;
      end
    end
  endfunction

  // Table initialization
  reg init_busy_q;
  reg [TBL_ADDR_W-1:0] init_addr_q;
  wire ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy_q <= 1'b1;
      init_addr_q <= {TBL_ADDR_W{1'b0}};
    end else if (init_busy_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (init_addr_q == LAST_TBL_ADDR) begin
        init_busy_q <= 1'b0;
      end
    end
  end

  // Coarse time for block ages
  reg [STAMP_SHIFT-1:0] tick_q;
  reg [STAMP_W-1:0] now_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_q <= {STAMP_SHIFT{1'b0}};
      now_q  <= {STAMP_W{1'b0}};
    end else begin
      tick_q <= tick_q + 1'b1;
      if (tick_q == {STAMP_SHIFT{1'b1}}) begin
        now_q <= now_q + 1'b1;
      end
    end
  end

  // Input queues
  wire vc_valid;
  wire [VC_W-1:0] vc_data;
  wire vc_pop;
  wire [$clog2(VC_DEPTH+1)-1:0] unused_vc_level;
  wire pres_pgw_valid;
  wire [PRES_W-1:0] pres_pgw_data;
  wire pres_pgw_pop;
  wire unused_pres_pgw_in_ready;
  wire pres_pwr_valid;
  wire [PRES_W-1:0] pres_pwr_data;
  wire pres_pwr_pop;
  wire unused_pres_pwr_in_ready;
  wire cpl_valid;
  wire [CPL_W-1:0] cpl_data;
  wire cpl_pop;
  wire unused_cpl_in_ready;
  wire vdone_valid;
  wire [PFA_W-1:0] vdone_data;
  wire vdone_pop;
  wire unused_vdone_in_ready;
  wire alloc_pgw_valid;
  wire [ALLOC_W-1:0] alloc_pgw_data;
  wire alloc_pgw_pop;
  wire alloc_pwr_valid;
  wire [ALLOC_W-1:0] alloc_pwr_data;
  wire alloc_pwr_pop;
  wire vic_valid;
  wire [VIC_W-1:0] vic_data;
  wire vic_pop;

  iol_block_inputs #(
      .NUM_DIES(NUM_DIES),
      .PAGES   (PAGES)
  ) u_inputs (
      .clk(clk),
      .rst_n(rst_n),
      .ready(ready_q),
      .map_blk_vc_valid(map_blk_vc_valid),
      .map_blk_vc_block(map_blk_vc_block),
      .map_blk_vc_count(map_blk_vc_count),
      .map_blk_vc_idle(map_blk_vc_idle),
      .pgw_pres_valid(pgw_pres_valid),
      .pgw_pres_pfa(pgw_pres_pfa),
      .pgw_pres_pass(pgw_pres_pass),
      .pwr_pres_valid(pwr_pres_valid),
      .pwr_pres_pfa(pwr_pres_pfa),
      .pwr_pres_pass(pwr_pres_pass),
      .sch_blk_cpl_valid(sch_blk_cpl_valid),
      .sch_blk_cpl_tag(sch_blk_cpl_tag),
      .sch_blk_cpl_pass(sch_blk_cpl_pass),
      .gc_vic_done_valid(gc_vic_done_valid),
      .gc_vic_done_pfa(gc_vic_done_pfa),
      .pgw_alloc_valid(pgw_alloc_valid),
      .blk_pgw_alloc_ready(blk_pgw_alloc_ready),
      .pgw_alloc_stream(pgw_alloc_stream),
      .pgw_alloc_die(pgw_alloc_die),
      .pwr_alloc_valid(pwr_alloc_valid),
      .blk_pwr_alloc_ready(blk_pwr_alloc_ready),
      .pwr_alloc_stream(pwr_alloc_stream),
      .pwr_alloc_die(pwr_alloc_die),
      .gc_vic_valid(gc_vic_valid),
      .blk_gc_vic_ready(blk_gc_vic_ready),
      .gc_vic_die(gc_vic_die),
      .gc_vic_policy(gc_vic_policy),
      .vc_valid(vc_valid),
      .vc_data(vc_data),
      .vc_pop(vc_pop),
      .vc_room(blk_map_vc_ready),
      .vc_level(unused_vc_level),
      .pres_pgw_valid(pres_pgw_valid),
      .pres_pgw_data(pres_pgw_data),
      .pres_pgw_pop(pres_pgw_pop),
      .pres_pgw_room(unused_pres_pgw_in_ready),
      .pres_pwr_valid(pres_pwr_valid),
      .pres_pwr_data(pres_pwr_data),
      .pres_pwr_pop(pres_pwr_pop),
      .pres_pwr_room(unused_pres_pwr_in_ready),
      .cpl_valid(cpl_valid),
      .cpl_data(cpl_data),
      .cpl_pop(cpl_pop),
      .cpl_room(unused_cpl_in_ready),
      .vdone_valid(vdone_valid),
      .vdone_data(vdone_data),
      .vdone_pop(vdone_pop),
      .vdone_room(unused_vdone_in_ready),
      .alloc_pgw_valid(alloc_pgw_valid),
      .alloc_pgw_data(alloc_pgw_data),
      .alloc_pgw_pop(alloc_pgw_pop),
      .alloc_pwr_valid(alloc_pwr_valid),
      .alloc_pwr_data(alloc_pwr_data),
      .alloc_pwr_pop(alloc_pwr_pop),
      .vic_valid(vic_valid),
      .vic_data(vic_data),
      .vic_pop(vic_pop)
  );

  assign blk_table_ready = !init_busy_q;

  // Per-die state
  reg [NUM_DIES-1:0] erasing_q;
  reg [BLK_IDX_W-1:0] erasing_blk_q[0:NUM_DIES-1];
  reg [FREE_CNT_W-1:0] init_ptr_q[0:NUM_DIES-1];
  reg [FREE_CNT_W-1:0] blank_ptr_q[0:NUM_DIES-1];
  reg [NUM_DIES-1:0] blank_left_q;
  reg [NUM_DIES*NSTREAMS-1:0] open_valid_q;
  reg [BLK_IDX_W-1:0] open_blk_q[0:NUM_DIES*NSTREAMS-1];
  reg [PAGE_IDX_W-1:0] open_page_q[0:NUM_DIES*NSTREAMS-1];
  wire [NUM_DIES*NLISTS-1:0] list_nonempty;
  wire [NUM_DIES*NLISTS*STAMP_W-1:0] list_stamp;
  wire [BLK_IDX_W-1:0] pick_head;
  wire [BLK_IDX_W-1:0] erase_head;
  wire erase_nonempty;
  wire [BLK_IDX_W-1:0] sel_head;
  wire check_nonempty;

  // Victim choice
  localparam VIC_IDLE = 2'd0;
  localparam VIC_CHOOSE = 2'd1;
  localparam VIC_PICK = 2'd2;
  localparam VIC_WAIT = 2'd3;
  reg [1:0] vic_state_q;
  reg [DIE_W-1:0] vic_die_q;
  reg [LIST_W-1:0] vic_list_q;
  reg vic_cold_q;
  reg [BLK_IDX_W-1:0] vic_cold_blk_q;
  wire chooser_done;
  wire [DIE_W-1:0] chooser_die;
  wire [LIST_W-1:0] chooser_list;

  assign vic_pop = vic_valid && (vic_state_q == VIC_IDLE);

  iol_block_victim #(
      .NUM_DIES(NUM_DIES)
  ) u_victim (
      .clk(clk),
      .rst_n(rst_n),
      .start(vic_pop),
      .start_die(vic_data[VIC_W-1:1]),
      .start_policy(vic_data[0]),
      .list_nonempty(list_nonempty),
      .list_stamp(list_stamp),
      .now(now_q),
      .done(chooser_done),
      .done_die(chooser_die),
      .done_list(chooser_list)
  );

  // Stage 1 registers
  reg p1_valid_q;
  reg [OPC_W-1:0] p1_code_q;
  reg [DIE_W-1:0] p1_die_q;
  reg [BLK_IDX_W-1:0] p1_blk_q;
  reg [PAGE_IDX_W-1:0] p1_page_q;
  reg p1_flag_q;
  reg [STREAM_W-1:0] p1_stream_q;
  reg [VCOUNT_W-1:0] p1_count_q;
  reg [LIST_W-1:0] p1_list_q;
  reg [FREE_CNT_W-1:0] p1_tries_q;

  // Reinjected list insert, which must directly follow its removal
  reg reinsert_q;
  reg [DIE_W-1:0] reinsert_die_q;
  reg [BLK_IDX_W-1:0] reinsert_blk_q;
  reg [LIST_W-1:0] reinsert_list_q;

  // Allocation retried after its worn block went to the back of the pool
  reg retry_q;
  reg [DIE_W-1:0] retry_die_q;
  reg [STREAM_W-1:0] retry_stream_q;
  reg retry_pwr_q;
  reg [FREE_CNT_W-1:0] retry_tries_q;
  reg retry_spare_q;

  // Rotating candidates for erases and drain reserves
  reg [DIE_W-1:0] erase_die_q;
  reg [DIE_W-1:0] reserve_die_q;

  // Blank blocks are erased only once recovery has marked the used ones
  // Blocks not yet erased are erased only while their die has fewer than GC_HIGH free blocks,
  // so that a reset does not queue every blank block of the NAND ahead of host reads
  wire erase_from_init = pwr_blk_go && (init_ptr_q[erase_die_q] != ALL_BLOCKS);
  wire [FREE_CNT_W-1:0] erase_die_free;
  wire [BLK_W:0] erase_die_free_wide = {{(BLK_W + 1 - FREE_CNT_W) {1'b0}}, erase_die_free};
  wire erase_die_wants = (erase_die_free_wide < reg_gc_high) || !ready_q;
  wire erase_from_blank = pwr_blk_go && !erase_from_init && !erase_nonempty &&
      blank_left_q[erase_die_q] && erase_die_wants;
  wire erase_candidate = !init_busy_q && !erasing_q[erase_die_q] && pwr_blk_go &&
      (erase_from_init || erase_from_blank || erase_nonempty);
  wire reserve_needed;
  wire [NUM_DIES-1:0] water_need;
  wire reserve_candidate = !init_busy_q && reserve_needed;

  wire erase_fresh = erase_from_init || erase_from_blank;
  reg [BLK_IDX_W-1:0] erase_blk;

  always @(*) begin
    if (erase_from_init) begin
      erase_blk = init_ptr_q[erase_die_q][BLK_IDX_W-1:0];
    end else if (erase_from_blank) begin
      erase_blk = blank_ptr_q[erase_die_q][BLK_IDX_W-1:0];
    end else begin
      erase_blk = erase_head;
    end
  end

  // Stage 0: select the operation and its block
  wire p0_valid;
  wire [OPC_W-1:0] p0_code;
  wire [DIE_W-1:0] p0_die;
  wire [BLK_IDX_W-1:0] p0_blk;
  wire [PAGE_IDX_W-1:0] p0_page;
  wire p0_flag;
  wire [STREAM_W-1:0] p0_stream;
  wire [VCOUNT_W-1:0] p0_count;
  wire [LIST_W-1:0] p0_list;
  wire [FREE_CNT_W-1:0] p0_tries;
  wire take_retry;
  wire take_alloc_pgw;
  wire take_alloc_pwr;
  wire take_vpick;
  wire pool_read;
  wire [DIE_W-1:0] pool_die;
  wire unused_alloc_takes = take_alloc_pgw | take_alloc_pwr;

  iol_block_issue #(
      .BLOCKS(BLOCKS),
      .PAGES   (PAGES)
  ) u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .init_busy(init_busy_q),
      .pwr_mark_valid(pwr_mark_valid),
      .blk_pwr_mark_ready(blk_pwr_mark_ready),
      .pwr_mark_block(pwr_mark_block),
      .pwr_mark_kind(pwr_mark_kind),
      .reg_query_block(reg_query_block),
      .tab_dump_valid(pwr_tab_rd_valid),
      .tab_dump_block(pwr_tab_rd_block),
      .tab_dump_take(blk_tab_rd_ready),
      .p1_valid(p1_valid_q),
      .p1_code(p1_code_q),
      .p1_die(p1_die_q),
      .p1_blk(p1_blk_q),
      .cpl_valid(cpl_valid),
      .cpl_data(cpl_data),
      .cpl_blk(erasing_blk_q[cpl_data[DIE_W:1]]),
      .cpl_pop(cpl_pop),
      .vc_valid(vc_valid),
      .vc_data(vc_data),
      .vc_pop(vc_pop),
      .pres_pgw_valid(pres_pgw_valid),
      .pres_pgw_data(pres_pgw_data),
      .pres_pgw_pop(pres_pgw_pop),
      .pres_pwr_valid(pres_pwr_valid),
      .pres_pwr_data(pres_pwr_data),
      .pres_pwr_pop(pres_pwr_pop),
      .vdone_valid(vdone_valid),
      .vdone_data(vdone_data),
      .vdone_pop(vdone_pop),
      .alloc_pgw_valid(alloc_pgw_valid),
      .alloc_pgw_data(alloc_pgw_data),
      .alloc_pgw_pop(alloc_pgw_pop),
      .alloc_pwr_valid(alloc_pwr_valid),
      .alloc_pwr_data(alloc_pwr_data),
      .alloc_pwr_pop(alloc_pwr_pop),
      .reinsert_valid(reinsert_q),
      .reinsert_die(reinsert_die_q),
      .reinsert_blk(reinsert_blk_q),
      .reinsert_list(reinsert_list_q),
      .retry_valid(retry_q),
      .retry_die(retry_die_q),
      .retry_stream(retry_stream_q),
      .retry_pwr(retry_pwr_q),
      .retry_tries(retry_tries_q),
      .vic_pick_valid(vic_state_q == VIC_PICK),
      .vic_die(vic_die_q),
      .vic_list(vic_list_q),
      .vic_cold(vic_cold_q),
      .vic_cold_blk(vic_cold_blk_q),
      .pick_head(pick_head),
      .erase_candidate(erase_candidate),
      .erase_die(erase_die_q),
      .erase_fresh(erase_fresh),
      .erase_blank(erase_from_blank),
      .erase_blk(erase_blk),
      .reserve_candidate(reserve_candidate),
      .reserve_die(reserve_die_q),
      .take_retry(take_retry),
      .take_alloc_pgw(take_alloc_pgw),
      .take_alloc_pwr(take_alloc_pwr),
      .take_vpick(take_vpick),
      .pool_read(pool_read),
      .pool_die(pool_die),
      .p0_valid(p0_valid),
      .p0_code(p0_code),
      .p0_die(p0_die),
      .p0_blk(p0_blk),
      .p0_page(p0_page),
      .p0_flag(p0_flag),
      .p0_stream(p0_stream),
      .p0_count(p0_count),
      .p0_list(p0_list),
      .p0_tries(p0_tries)
  );

  // Block storage
  wire [TBL_ADDR_W-1:0] rd_addr = {p0_die[DIE_IDX_W-1:0], p0_blk};
  wire [TW_W-1:0] tbl_rd;
  wire [ENTRY_W-1:0] free_rd;
  wire [ECOUNT_W-1:0] ecount_rd;
  wire [ECOUNT_W-1:0] ecount_next = (&ecount_rd) ? ecount_rd : ecount_rd + 1'b1;
  wire [31:0] ecount_wide = {{(32 - ECOUNT_W) {1'b0}}, ecount_rd};

  reg tbl_we;
  reg [TBL_ADDR_W-1:0] tbl_wa;
  reg [TW_W-1:0] tbl_wd;
  reg free_we;
  reg ecount_we;
  reg ecount_restore;
  wire [ECOUNT_W-1:0] restore_count;
  wire [TAB_STATE_W-1:0] restore_state;

  wire [TBL_ADDR_W-1:0] p1_addr = {p1_die_q[DIE_IDX_W-1:0], p1_blk_q};

  iol_ram_1r1w #(
      .DEPTH(TBL_DEPTH),
      .WIDTH(TW_W)
  ) u_table_ram (
      .clk(clk),
      .rd_en(p0_valid),
      .rd_addr(rd_addr),
      .rd_data(tbl_rd),
      .wr_en(tbl_we || init_busy_q),
      .wr_addr(init_busy_q ? init_addr_q : tbl_wa),
      .wr_data(init_busy_q ? {ST_UNKNOWN, LIST_NONE, 2'b01, {VCOUNT_W{1'b0}}} : tbl_wd)
  );

  iol_ram_1r1w #(
      .DEPTH(TBL_DEPTH),
      .WIDTH(ECOUNT_W)
  ) u_ecount_ram (
      .clk(clk),
      .rd_en(p0_valid),
      .rd_addr(rd_addr),
      .rd_data(ecount_rd),
      .wr_en(ecount_we || init_busy_q),
      .wr_addr(init_busy_q ? init_addr_q : p1_addr),
      .wr_data(init_busy_q ? {ECOUNT_W{1'b0}} : (ecount_restore ? restore_count : ecount_next))
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= p0_valid;
    end
  end

  always @(posedge clk) begin
    p1_code_q   <= p0_code;
    p1_die_q    <= p0_die;
    p1_blk_q    <= p0_blk;
    p1_page_q   <= p0_page;
    p1_flag_q   <= p0_flag;
    p1_stream_q <= p0_stream;
    p1_count_q  <= p0_count;
    p1_list_q   <= p0_list;
    p1_tries_q  <= p0_tries;
  end

  // Stage 1: act on the block
  wire [ST_W-1:0] t_state = tbl_rd[TW_STATE_LSB+:ST_W];
  wire [LIST_W-1:0] t_list = tbl_rd[TW_LIST_LSB+:LIST_W];
  wire t_held = tbl_rd[TW_HELD_BIT];
  wire t_idle = tbl_rd[TW_IDLE_BIT];
  wire [VCOUNT_W-1:0] t_vcount = tbl_rd[TW_VCOUNT_LSB+:VCOUNT_W];
  wire [STREAM_W-1:0] p1_stream = p1_stream_q;
  wire [DIE_W-1:0] d1 = p1_die_q;
  wire [BLK_IDX_W-1:0] b1 = p1_blk_q;
  wire [TW_W-1:0] fresh_word = {ST_FREE, LIST_NONE, 2'b01, {VCOUNT_W{1'b0}}};

  // List edit: one list per operation
  reg list_remove;
  reg list_insert;
  reg list_pop;
  reg [LIST_W-1:0] list_sel;
  reg [BLK_IDX_W-1:0] list_blk;

  // Other actions
  reg alloc_rsp;
  reg alloc_ok;
  reg [BLK_IDX_W-1:0] alloc_blk;
  reg [PAGE_IDX_W-1:0] alloc_page;
  reg alloc_open;
  reg alloc_from_reserve;
  reg alloc_from_pool;
  reg alloc_advance;
  reg pool_rotate;
  reg vic_rsp;
  reg vic_ok;
  reg erase_issue;
  reg init_skip;
  reg blank_skip;
  reg blank_found;
  reg erase_done;
  reg erase_fail;
  reg reserve_fill;
  reg retire_streams;
  reg reinsert_set;
  reg [LIST_W-1:0] reinsert_list;
  reg [LIST_W-1:0] target;
  reg [ST_W-1:0] new_state;

  wire [DIE_W+STREAM_W-1:0] stream_slot = {d1, p1_stream};
  wire open_index_valid = open_valid_q[stream_slot];
  wire [BLK_IDX_W-1:0] open_blk = open_blk_q[stream_slot];
  wire [PAGE_IDX_W-1:0] open_page = open_page_q[stream_slot];
  wire [FREE_CNT_W-1:0] die_free;
  wire die_reserve_valid;
  wire [ENTRY_W-1:0] die_reserve_entry;
  wire [BLK_IDX_W-1:0] die_reserve_blk = die_reserve_entry[BLK_IDX_W-1:0];
  wire [BLK_IDX_W-1:0] free_blk = free_rd[BLK_IDX_W-1:0];
  wire [ECOUNT_W-1:0] free_count = free_rd[ENTRY_W-1:BLK_IDX_W];
  wire free_worn;
  wire [FREE_CNT_W-1:0] next_tries = p1_tries_q + 1'b1;
  wire die_two_free;
  wire pool_spare = (p1_tries_q == {FREE_CNT_W{1'b0}}) ? die_two_free : retry_spare_q;
  wire [BLK_W:0] die_free_wide = {{(BLK_W + 1 - FREE_CNT_W) {1'b0}}, die_free};
  wire die_host_room;
  wire die_any_free;
  wire [NUM_DIES-1:0] host_hold;
  wire host_held = (p1_stream == STREAM_HOST) && host_hold[d1];
  wire pool_allowed = (p1_stream == STREAM_HOST) ? die_host_room : die_any_free;
  wire die_wants = (die_free_wide < reg_gc_high) || !ready_q;
  wire vic_fits;
  wire blank_pass = p1_list_q[0];

  always @(*) begin
    tbl_we = 1'b0;
    tbl_wa = p1_addr;
    tbl_wd = tbl_rd;
    ecount_we = 1'b0;
    ecount_restore = 1'b0;
    free_we = 1'b0;
    list_remove = 1'b0;
    list_insert = 1'b0;
    list_pop = 1'b0;
    list_sel = p1_list_q;
    list_blk = b1;
    alloc_rsp = 1'b0;
    alloc_ok = 1'b0;
    alloc_blk = open_blk;
    alloc_page = open_page;
    alloc_open = 1'b0;
    alloc_from_reserve = 1'b0;
    alloc_from_pool = 1'b0;
    alloc_advance = 1'b0;
    pool_rotate = 1'b0;
    vic_rsp = 1'b0;
    vic_ok = 1'b0;
    erase_issue = 1'b0;
    init_skip = 1'b0;
    blank_skip = 1'b0;
    blank_found = 1'b0;
    erase_done = 1'b0;
    erase_fail = 1'b0;
    reserve_fill = 1'b0;
    retire_streams = 1'b0;
    reinsert_set = 1'b0;
    reinsert_list = LIST_NONE;
    target = t_list;
    new_state = t_state;
    if (p1_valid_q) begin
      case (p1_code_q)
        OPC_VC: begin
          if (!t_held) begin
            target = list_for(t_state, p1_flag_q, p1_count_q);
            if ((t_state == ST_RETIRING) && p1_flag_q) begin
              new_state = ST_BAD;
            end
          end
          tbl_we = 1'b1;
          tbl_wd = {new_state, target, t_held, p1_flag_q, p1_count_q};
          if (target != t_list) begin
            list_remove = (t_list != LIST_NONE);
            list_sel = t_list;
            reinsert_set = (target != LIST_NONE);
            reinsert_list = target;
          end
        end
        OPC_PRES: begin
          if (t_state == ST_OPEN) begin
            if (!p1_flag_q) begin
              new_state = ST_RETIRING;
              retire_streams = 1'b1;
            end else if (p1_page_q == LAST_PAGE) begin
              new_state = ST_CLOSED;
            end
            // Close into a bin even when idle, because count events of the last page can trail the result
            target = (new_state == ST_RETIRING) ? LIST_RETIRE : bin_of(t_vcount);
            tbl_we = (new_state != t_state);
            tbl_wd = {new_state, target, 1'b0, t_idle, t_vcount};
            list_insert = (new_state != t_state);
            list_sel = target;
          end
        end
        OPC_VIC_DONE: begin
          if (t_held) begin
            target = list_for(t_state, t_idle, t_vcount);
            if ((t_state == ST_RETIRING) && t_idle) begin
              new_state = ST_BAD;
            end
            tbl_we = 1'b1;
            tbl_wd = {new_state, target, 1'b0, t_idle, t_vcount};
            list_insert = (target != LIST_NONE);
            list_sel = target;
          end
        end
        OPC_INSERT: begin
          list_insert = 1'b1;
        end
        OPC_VIC_PICK: begin
          vic_rsp = 1'b1;
          if (!vic_fits) begin
            vic_ok = 1'b0;
          end else if (p1_flag_q) begin
            // Take the cold block out of the middle of its bin
            if ((t_state == ST_CLOSED) && !t_held && in_bin(t_list)) begin
              vic_ok = 1'b1;
              list_remove = 1'b1;
              list_sel = t_list;
              tbl_we = 1'b1;
              tbl_wd = {t_state, LIST_NONE, 1'b1, t_idle, t_vcount};
            end
          end else if ((p1_list_q != LIST_NONE) && check_nonempty) begin
            vic_ok   = 1'b1;
            list_pop = 1'b1;
            tbl_we   = 1'b1;
            tbl_wd   = {t_state, LIST_NONE, 1'b1, t_idle, t_vcount};
          end
        end
        OPC_ERASE_START: begin
          if (!p1_flag_q || ((t_state == ST_UNKNOWN) && (blank_pass || die_wants))) begin
            erase_issue = 1'b1;
            list_pop = !p1_flag_q;
            list_sel = LIST_ERASE;
            tbl_we = 1'b1;
            tbl_wd = {ST_ERASING, LIST_NONE, 2'b01, {VCOUNT_W{1'b0}}};
          end else if (blank_pass) begin
            blank_skip = 1'b1;
          end else begin
            // A block that holds data joins its list instead of being erased
            init_skip = 1'b1;
            blank_found = (t_state == ST_UNKNOWN);
            if ((t_state == ST_CLOSED) && t_held) begin
              target = list_for(ST_CLOSED, t_idle, t_vcount);
              tbl_we = 1'b1;
              tbl_wd = {ST_CLOSED, target, 1'b0, t_idle, t_vcount};
              list_insert = (target != LIST_NONE);
              list_sel = target;
            end else if ((t_state == ST_RETIRING) && t_held) begin
              // A block restored as retiring becomes bad once its data has gone
              target = list_for(ST_RETIRING, t_idle, t_vcount);
              new_state = t_idle ? ST_BAD : ST_RETIRING;
              tbl_we = 1'b1;
              tbl_wd = {new_state, target, 1'b0, t_idle, t_vcount};
              list_insert = (target != LIST_NONE);
              list_sel = target;
            end
          end
        end
        OPC_MARK: begin
          if ((p1_list_q[MARK_W-1:0] == MARK_RELEASE) && (t_state == ST_DRAIN)) begin
            target = list_for(ST_CLOSED, t_idle, t_vcount);
            tbl_we = 1'b1;
            tbl_wd = {ST_CLOSED, target, 1'b0, t_idle, t_vcount};
            list_insert = (target != LIST_NONE);
            list_sel = target;
          end else if ((p1_list_q[MARK_W-1:0] == MARK_DATA) && (t_state == ST_UNKNOWN)) begin
            tbl_we = 1'b1;
            tbl_wd = {ST_CLOSED, LIST_NONE, 1'b1, t_idle, t_vcount};
          end else if ((p1_list_q[MARK_W-1:0] == MARK_DRAIN) && (t_state == ST_UNKNOWN)) begin
            tbl_we = 1'b1;
            tbl_wd = {ST_DRAIN, LIST_NONE, 1'b0, t_idle, t_vcount};
          end else if ((p1_list_q[MARK_W-1:0] == MARK_KEEP) && (t_state == ST_CLOSED) && t_held) begin
            // The newest block table copy of the die is never erased before a newer one exists
            tbl_we = 1'b1;
            tbl_wd = {ST_DRAIN, LIST_NONE, 1'b0, t_idle, t_vcount};
          end else if (p1_list_q[MARK_W-1:0] == MARK_RESTORE) begin
            ecount_we = 1'b1;
            ecount_restore = 1'b1;
            // A bad or retiring block that holds data retires again, so its data moves first
            if ((restore_state != TAB_GOOD) && (t_state == ST_UNKNOWN)) begin
              tbl_we = 1'b1;
              tbl_wd = {ST_BAD, LIST_NONE, 2'b01, {VCOUNT_W{1'b0}}};
            end else if ((restore_state != TAB_GOOD) && (t_state == ST_CLOSED) && t_held) begin
              tbl_we = 1'b1;
              tbl_wd = {ST_RETIRING, LIST_NONE, 1'b1, t_idle, t_vcount};
            end
          end
        end
        OPC_ERASE_DONE: begin
          erase_done = 1'b1;
          erase_fail = !p1_flag_q;
          ecount_we = 1'b1;
          free_we = p1_flag_q;
          tbl_we = 1'b1;
          tbl_wd = p1_flag_q ? fresh_word : {ST_BAD, LIST_NONE, 2'b01, {VCOUNT_W{1'b0}}};
        end
        OPC_ALLOC: begin
          alloc_rsp = 1'b1;
          if (host_held) begin
            alloc_ok = 1'b0;
          end else if (open_index_valid) begin
            alloc_ok = 1'b1;
            alloc_advance = 1'b1;
          end else if ((p1_stream == STREAM_DRAIN) && die_reserve_valid) begin
            alloc_ok = 1'b1;
            alloc_open = 1'b1;
            alloc_from_reserve = 1'b1;
            alloc_blk = die_reserve_blk;
          end else if (pool_allowed && free_worn && pool_spare) begin
            // Send a worn block to the back of the pool and try again
            alloc_rsp   = 1'b0;
            pool_rotate = 1'b1;
          end else if (pool_allowed) begin
            alloc_ok = 1'b1;
            alloc_open = 1'b1;
            alloc_from_pool = 1'b1;
            alloc_blk = free_blk;
          end
          if (alloc_open) begin
            alloc_page = {PAGE_IDX_W{1'b0}};
            tbl_we = 1'b1;
            tbl_wa = {d1[DIE_IDX_W-1:0], alloc_blk};
            tbl_wd = {ST_OPEN, LIST_NONE, 2'b01, {VCOUNT_W{1'b0}}};
          end
        end
        OPC_RESERVE: begin
          reserve_fill = !die_reserve_valid && (die_free != {FREE_CNT_W{1'b0}});
        end
        default: begin
        end
      endcase
    end
  end

  // Keep the block lists

  iol_block_lists #(
      .NUM_DIES(NUM_DIES),
      .BLOCKS  (BLOCKS)
  ) u_lists (
      .clk(clk),
      .rst_n(rst_n),
      .now(now_q),
      .read_en(p0_valid),
      .read_addr(rd_addr),
      .pick_die(vic_die_q),
      .pick_list(vic_list_q),
      .pick_head(pick_head),
      .erase_die(erase_die_q),
      .erase_head(erase_head),
      .erase_nonempty(erase_nonempty),
      .check_die(d1),
      .check_list(p1_list_q),
      .check_nonempty(check_nonempty),
      .edit_die(d1),
      .edit_list(list_sel),
      .edit_blk(list_blk),
      .edit_remove(list_remove),
      .edit_insert(list_insert),
      .edit_pop(list_pop),
      .edit_head(sel_head),
      .list_nonempty(list_nonempty),
      .list_stamp(list_stamp)
  );

  // Update lists, streams and pools
  integer die_index;
  integer stream_index;
  wire [BLK_IDX_W-1:0] p1_erase_blk = p1_flag_q ? b1 : sel_head;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_valid_q <= {NUM_DIES * NSTREAMS{1'b0}};
      erasing_q <= {NUM_DIES{1'b0}};
      reinsert_q <= 1'b0;
      retry_q <= 1'b0;
      erase_die_q <= {DIE_W{1'b0}};
      reserve_die_q <= {DIE_W{1'b0}};
      blank_left_q <= {NUM_DIES{1'b0}};
      for (die_index = 0; die_index < NUM_DIES; die_index = die_index + 1) begin
        init_ptr_q[die_index]  <= {FREE_CNT_W{1'b0}};
        blank_ptr_q[die_index] <= {FREE_CNT_W{1'b0}};
      end
    end else begin
      reinsert_q <= reinsert_set;
      if (pool_rotate) begin
        retry_q <= 1'b1;
      end else if (take_retry) begin
        retry_q <= 1'b0;
      end
      erase_die_q <= (erase_die_q == LAST_DIE) ? {DIE_W{1'b0}} : erase_die_q + 1'b1;
      reserve_die_q <= (reserve_die_q == LAST_DIE) ? {DIE_W{1'b0}} : reserve_die_q + 1'b1;

      // Stream pointers
      if (alloc_advance) begin
        if (open_page == LAST_PAGE) begin
          open_valid_q[stream_slot] <= 1'b0;
        end
      end
      if (alloc_open) begin
        open_valid_q[stream_slot] <= (PAGES > 1);
      end
      if (retire_streams) begin
        for (stream_index = 0; stream_index < NSTREAMS; stream_index = stream_index + 1) begin
          if (open_blk_q[{d1, stream_index[STREAM_W-1:0]}] == b1) begin
            open_valid_q[{d1, stream_index[STREAM_W-1:0]}] <= 1'b0;
          end
        end
      end

      // Erases
      if (erase_issue) begin
        erasing_q[d1] <= 1'b1;
      end
      if ((erase_issue && p1_flag_q && !blank_pass) || init_skip) begin
        init_ptr_q[d1] <= init_ptr_q[d1] + 1'b1;
      end
      if (blank_found) begin
        blank_left_q[d1] <= 1'b1;
      end

      // The blank pass ends once it has passed every block, each blank one by erasing it
      if ((erase_issue && p1_flag_q && blank_pass) || blank_skip) begin
        if (blank_ptr_q[d1] == ALL_BLOCKS - 1'b1) begin
          blank_ptr_q[d1]  <= {FREE_CNT_W{1'b0}};
          blank_left_q[d1] <= 1'b0;
        end else begin
          blank_ptr_q[d1] <= blank_ptr_q[d1] + 1'b1;
        end
      end
      if (erase_done) begin
        erasing_q[d1] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (pool_rotate) begin
      retry_die_q    <= d1;
      retry_stream_q <= p1_stream;
      retry_pwr_q    <= p1_flag_q;
      retry_tries_q  <= next_tries;
    end
    if (reinsert_set) begin
      reinsert_die_q  <= d1;
      reinsert_blk_q  <= b1;
      reinsert_list_q <= reinsert_list;
    end
    if (alloc_advance) begin
      open_page_q[stream_slot] <= open_page + 1'b1;
    end
    if (alloc_open) begin
      open_blk_q[stream_slot]  <= alloc_blk;
      open_page_q[stream_slot] <= {{(PAGE_IDX_W - 1) {1'b0}}, 1'b1};
    end
    if (erase_issue) begin
      erasing_blk_q[d1] <= p1_erase_blk;
    end
  end

  // Victim request sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vic_state_q <= VIC_IDLE;
    end else begin
      case (vic_state_q)
        VIC_IDLE: begin
          if (vic_pop) begin
            vic_state_q <= VIC_CHOOSE;
          end
        end
        VIC_CHOOSE: begin
          if (chooser_done) begin
            vic_state_q <= VIC_PICK;
          end
        end
        VIC_PICK: begin
          if (take_vpick) begin
            vic_state_q <= VIC_WAIT;
          end
        end
        default: begin
          if (vic_rsp) begin
            vic_state_q <= VIC_IDLE;
          end
        end
      endcase
    end
  end

  // A die due for static wear leveling gets its cold block, unless a retiring block waits
  wire [NUM_DIES-1:0] wear_need;
  wire [BLK_IDX_W-1:0] cold_blk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vic_cold_q <= 1'b0;
    end else if (chooser_done) begin
      vic_cold_q <= wear_need[chooser_die] && (chooser_list != LIST_RETIRE);
    end
  end

  always @(posedge clk) begin
    if (chooser_done) begin
      vic_die_q      <= chooser_die;
      vic_list_q     <= chooser_list;
      vic_cold_blk_q <= cold_blk;
    end
  end

  // Responses
  reg pgw_rsp_valid_q;
  reg pwr_rsp_valid_q;
  reg alloc_ok_q;
  reg [PFA_W-1:0] alloc_pfa_q;
  reg vic_rsp_valid_q;
  reg vic_ok_q;
  reg [PFA_W-1:0] vic_pfa_q;
  reg err_valid_q;
  reg [ERR_INFO_W-1:0] err_info_q;
  reg [ST_W-1:0] query_state_q;
  reg [11:0] query_ecount_q;

  function [PFA_W-1:0] block_pfa;
    input [DIE_W-1:0] die;
    input [BLK_IDX_W-1:0] blk;
    input [PAGE_IDX_W-1:0] page;
    begin
      block_pfa = {
        die,
        {(BLK_W - BLK_IDX_W) {1'b0}},
        blk,
        {(PAGE_W - PAGE_IDX_W) {1'b0}},
        page,
        {(PLANE_W + SLOT_W) {1'b0}}
      };
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pgw_rsp_valid_q <= 1'b0;
      pwr_rsp_valid_q <= 1'b0;
      vic_rsp_valid_q <= 1'b0;
      err_valid_q <= 1'b0;
      query_state_q <= ST_UNKNOWN;
      query_ecount_q <= 12'd0;
      alloc_ok_q <= 1'b0;
      vic_ok_q <= 1'b0;
    end else begin
      alloc_ok_q <= alloc_ok;
      vic_ok_q <= vic_ok;
      pgw_rsp_valid_q <= alloc_rsp && !p1_flag_q;
      pwr_rsp_valid_q <= alloc_rsp && p1_flag_q;
      vic_rsp_valid_q <= vic_rsp;
      err_valid_q <= erase_fail;
      if (p1_valid_q && (p1_code_q == OPC_QUERY)) begin
        // A held drain block shows as closed
        query_state_q <= (t_state == ST_DRAIN) ? ST_CLOSED : t_state;
        query_ecount_q <= (ecount_wide > 32'hfff) ? 12'hfff : ecount_wide[11:0];
      end
    end
  end

  always @(posedge clk) begin
    alloc_pfa_q <= block_pfa(d1, alloc_blk, alloc_page);
    vic_pfa_q   <= block_pfa(d1, p1_flag_q ? b1 : sel_head, {PAGE_IDX_W{1'b0}});
    err_info_q  <= {{(ERR_INFO_W - PFA_W) {1'b0}}, block_pfa(d1, b1, {PAGE_IDX_W{1'b0}})};
  end

  assign blk_pgw_alloc_rsp_valid = pgw_rsp_valid_q;
  assign blk_pgw_alloc_rsp_ok = alloc_ok_q;
  assign blk_pgw_alloc_rsp_pfa = alloc_pfa_q;
  assign blk_pwr_alloc_rsp_valid = pwr_rsp_valid_q;
  assign blk_pwr_alloc_rsp_ok = alloc_ok_q;
  assign blk_pwr_alloc_rsp_pfa = alloc_pfa_q;
  assign blk_gc_vic_rsp_valid = vic_rsp_valid_q;
  assign blk_gc_vic_rsp_ok = vic_ok_q;
  assign blk_gc_vic_rsp_pfa = vic_pfa_q;
  assign blk_err_valid = err_valid_q;
  assign blk_err_code = ERR_ERASE_FAIL;
  assign blk_err_info = err_info_q;
  assign blk_query_state = {1'b0, query_state_q};
  assign blk_query_ecount = query_ecount_q;

  // Erase commands to the scheduler, at most one per die in flight
  wire unused_ers_in_ready;
  wire [$clog2(NUM_DIES+1)-1:0] unused_ers_count;
  wire [ERS_W-1:0] ers_data;
  wire [NTAG_W-1:0] erase_tag = {NCLIENT_ERASE, {(NTAG_W - NCLIENT_W - DIE_W) {1'b0}}, d1};

  iol_fifo #(
      .WIDTH(ERS_W),
      .DEPTH(NUM_DIES)
  ) u_ers_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(erase_issue),
      .in_ready(unused_ers_in_ready),
      .in_data({block_pfa(d1, p1_erase_blk, {PAGE_IDX_W{1'b0}}), erase_tag}),
      .out_valid(blk_ers_valid),
      .out_ready(sch_ers_ready),
      .out_data(ers_data),
      .count(unused_ers_count)
  );

  assign blk_ers_pfa = ers_data[ERS_W-1:NTAG_W];
  assign blk_ers_tag = ers_data[NTAG_W-1:0];

  // Free pools, drain reserves, readiness and GC demand
  wire [NUM_DIES*FREE_CNT_W-1:0] free_counts;

  // Find the dies that have walked every block and have no erase left
  wire [NUM_DIES-1:0] die_settled;
  genvar settled_die;

  generate
    for (settled_die = 0; settled_die < NUM_DIES; settled_die = settled_die + 1) begin : g_settled
      assign die_settled[settled_die] = (init_ptr_q[settled_die] == ALL_BLOCKS) && !blank_left_q[settled_die] &&
          !erasing_q[settled_die] && !list_nonempty[settled_die*NLISTS+NBINS];
    end
  endgenerate

  iol_block_pool #(
      .NUM_DIES(NUM_DIES),
      .BLOCKS  (BLOCKS),
      .ECOUNT_W(ECOUNT_W)
  ) u_pool (
      .clk(clk),
      .rst_n(rst_n),
      .reg_gc_low(reg_gc_low),
      .reg_gc_high(reg_gc_high),
      .reg_gc_reserve(reg_gc_reserve),
      .read_en(pool_read),
      .read_die(pool_die),
      .die(d1),
      .pop(alloc_from_pool || reserve_fill || pool_rotate),
      .push(free_we || pool_rotate),
      .push_entry(pool_rotate ? free_rd : {ecount_next, b1}),
      .reserve_fill(reserve_fill),
      .reserve_take(alloc_from_reserve),
      .pop_entry(free_rd),
      .die_free(die_free),
      .die_host_room(die_host_room),
      .die_any_free(die_any_free),
      .die_two_free(die_two_free),
      .free_counts(free_counts),
      .die_reserve_valid(die_reserve_valid),
      .die_reserve_entry(die_reserve_entry),
      .candidate_die(reserve_die_q),
      .erase_die(erase_die_q),
      .erase_die_free(erase_die_free),
      .die_settled(die_settled),
      .candidate_needs_reserve(reserve_needed),
      .blk_free_blocks(blk_free_blocks),
      .blk_reserve_low(blk_reserve_low),
      .blk_ready(ready_q),
      .blk_gc_need(water_need)
  );

  assign blk_ready = ready_q;

  // Compare a waiting retry with its die's pool a cycle ahead
  reg [FREE_CNT_W-1:0] retry_die_free;
  integer retry_index;

  always @(*) begin
    retry_die_free = {FREE_CNT_W{1'b0}};
    for (retry_index = 0; retry_index < NUM_DIES; retry_index = retry_index + 1) begin
      if (retry_die_q == retry_index[DIE_W-1:0]) begin
        retry_die_free = free_counts[retry_index*FREE_CNT_W+:FREE_CNT_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_spare_q <= 1'b0;
    end else begin
      retry_spare_q <= ((retry_tries_q + 1'b1) < retry_die_free);
    end
  end

  // Hold host page pairs on a die whose GC falls behind its deficit
  wire alloc_in_stage1 = p1_valid_q && (p1_code_q == OPC_ALLOC);
  reg [NUM_DIES-1:0] gc_open;
  reg [NUM_DIES*PAGE_IDX_W-1:0] gc_open_page;
  wire [NUM_DIES*NBINS-1:0] gc_fit;
  integer open_index;

  always @(*) begin
    for (open_index = 0; open_index < NUM_DIES; open_index = open_index + 1) begin
      gc_open[open_index] = open_valid_q[{open_index[DIE_W-1:0], STREAM_GC}];
      gc_open_page[open_index*PAGE_IDX_W+:PAGE_IDX_W] = open_page_q[{
        open_index[DIE_W-1:0], STREAM_GC
      }];
    end
  end

  iol_block_pace #(
      .NUM_DIES(NUM_DIES),
      .BLOCKS  (BLOCKS),
      .PAGES   (PAGES),
      .NBINS   (NBINS)
  ) u_pace (
      .clk(clk),
      .rst_n(rst_n),
      .reg_gc_enable(reg_gc_enable),
      .reg_gc_low(reg_gc_low),
      .reg_gc_reserve(reg_gc_reserve),
      .die(d1),
      .gc_grant(alloc_in_stage1 && alloc_ok && (p1_stream == STREAM_GC)),
      .host_grant(alloc_in_stage1 && alloc_ok && (p1_stream == STREAM_HOST)),
      .victim_start(vic_ok),
      .victim_cold(p1_flag_q),
      .victim_end(p1_valid_q && (p1_code_q == OPC_VIC_DONE) && t_held),
      .free_counts(free_counts),
      .gc_open(gc_open),
      .gc_open_page(gc_open_page),
      .wear_due(wear_need),
      .host_busy(pgw_host_busy),
      .host_hold(host_hold),
      .gc_room(blk_gc_room),
      .gc_slot(blk_gc_slot),
      .gc_fit(gc_fit)
  );

  // Select the victim start rule's bit, with a retiring or cold victim counted as a full block
  wire vic_whole = p1_flag_q || !in_bin(p1_list_q);
  wire [BIN_W-1:0] vic_bin = vic_whole ? LAST_BIN : p1_list_q[BIN_W-1:0];
  assign vic_fits = gc_fit[{d1[DIE_IDX_W-1:0], vic_bin}];

  assign blk_gc_need = water_need | (wear_need & {NUM_DIES{ready_q}});

  // Read and restore the block table for its copies in NAND
  // A die below GC_HIGH with blocks not yet erased will erase one of them without listing it
  wire [NUM_DIES-1:0] erase_listed;
  wire [NUM_DIES-1:0] blank_due;
  genvar listed_die;

  generate
    for (listed_die = 0; listed_die < NUM_DIES; listed_die = listed_die + 1) begin : g_listed
      wire [FREE_CNT_W-1:0] listed_free = free_counts[listed_die*FREE_CNT_W+:FREE_CNT_W];
      wire [BLK_W:0] listed_free_wide = {{(BLK_W + 1 - FREE_CNT_W) {1'b0}}, listed_free};
      assign erase_listed[listed_die] = list_nonempty[listed_die*NLISTS+NBINS];
      assign blank_due[listed_die] = pwr_blk_go && (listed_free_wide < reg_gc_high) &&
          ((init_ptr_q[listed_die] != ALL_BLOCKS) || blank_left_q[listed_die]);
    end
  endgenerate

  wire [TAB_STATE_W-1:0] t_table_state = (t_state == ST_RETIRING) ? TAB_RETIRING :
      (t_state == ST_BAD) ? TAB_BAD : TAB_GOOD;

  iol_block_table #(
      .NUM_DIES(NUM_DIES),
      .ECOUNT_W(ECOUNT_W)
  ) u_table (
      .clk(clk),
      .rst_n(rst_n),
      .mark_accept(pwr_mark_valid && blk_pwr_mark_ready),
      .mark_entry(pwr_mark_entry),
      .restore_count(restore_count),
      .restore_state(restore_state),
      .read_valid(p1_valid_q && (p1_code_q == OPC_DUMP)),
      .read_state(t_table_state),
      .read_count(ecount_rd),
      .blk_tab_rsp_valid(blk_tab_rsp_valid),
      .blk_tab_rsp_entry(blk_tab_rsp_entry),
      .change_valid(retire_streams || erase_fail),
      .change_die(d1),
      .blk_tab_change(blk_tab_change),
      .erasing(erasing_q),
      .erase_listed(erase_listed | blank_due),
      .blk_erase_busy(blk_erase_busy)
  );

  // Erase-count changes: pool entries and departures, and closed blocks entering or leaving a bin
  wire old_in_bin = (t_state == ST_CLOSED) && in_bin(t_list);
  wire new_in_bin = (tbl_wd[TW_STATE_LSB+:ST_W] == ST_CLOSED) && in_bin(tbl_wd[TW_LIST_LSB+:LIST_W]);
  wire table_same_block = p1_valid_q && tbl_we && (tbl_wa == p1_addr);
  wire wear_enter = table_same_block && !old_in_bin && new_in_bin;
  wire wear_leave = table_same_block && old_in_bin && !new_in_bin;
  wire wear_pop = alloc_from_pool || alloc_from_reserve;
  reg [ECOUNT_W-1:0] wear_count;

  always @(*) begin
    if (alloc_from_reserve) begin
      wear_count = die_reserve_entry[ENTRY_W-1:BLK_IDX_W];
    end else if (alloc_from_pool) begin
      wear_count = free_count;
    end else if (free_we) begin
      wear_count = ecount_next;
    end else begin
      wear_count = ecount_rd;
    end
  end

  iol_block_wear #(
      .NUM_DIES(NUM_DIES),
      .BLOCKS  (BLOCKS),
      .ECOUNT_W(ECOUNT_W)
  ) u_wear (
      .clk(clk),
      .rst_n(rst_n),
      .reg_wear_delta(reg_wear_delta),
      .reg_wear_enable(reg_wear_enable),
      .init_busy(init_busy_q),
      .init_addr(init_addr_q),
      .event_die(d1),
      .event_blk(wear_pop ? alloc_blk : b1),
      .event_count(wear_count),
      .event_push(free_we),
      .event_pop(wear_pop),
      .event_enter(wear_enter),
      .event_leave(wear_leave),
      .worn_die(d1),
      .worn_count(free_count),
      .worn(free_worn),
      .cold_die(chooser_die),
      .cold_blk(cold_blk),
      .wear_need(wear_need)
  );

endmodule
