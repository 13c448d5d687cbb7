// Registers

module iol_regs (
    clk,
    rst_n,
    // APB4 slave
    psel,
    penable,
    paddr,
    pwrite,
    pwdata,
    pstrb,
    pprot,
    pready,
    prdata,
    pslverr,
    // configuration
    reg_frame_budget,
    reg_frame_high,
    reg_line_budget,
    reg_line_high,
    reg_gc_low,
    reg_gc_high,
    reg_gc_reserve,
    reg_wear_delta,
    reg_wear_enable,
    reg_gc_enable,
    reg_gc_policy,
    reg_min_run,
    reg_retry_limit,
    reg_ckpt_rate,
    reg_base_l2p,
    reg_base_p2l,
    reg_base_cache,
    reg_base_staging,
    reg_base_journal,
    reg_base_poison,
    reg_base_seq,
    // status
    dir_dirty_frames,
    dir_dirty_lines,
    blk_free_blocks,
    map_ready,
    hst_open,
    pwr_stop,
    flush_ack,
    reg_query_block,
    map_query_vcount,
    blk_query_state,
    blk_query_ecount,
    // error log sources
    hst_err_valid,
    hst_err_code,
    hst_err_info,
    mis_err_valid,
    mis_err_code,
    mis_err_info,
    sch_err_valid,
    sch_err_code,
    sch_err_info,
    pgw_err_valid,
    pgw_err_code,
    pgw_err_info,
    blk_err_valid,
    blk_err_code,
    blk_err_info,
    map_err_valid,
    map_err_code,
    map_err_info,
    drm_rd_err_valid,
    drm_rd_err_info,
    drm_wr_err_valid,
    drm_wr_err_info,
    pwr_err_valid,
    pwr_err_code,
    pwr_err_info,
    // interrupt sources
    blk_reserve_low,
    pwr_drain_done,
    pwr_drain_error,
    pwr_rec_state,
    // counters
    gc_vic_done_valid,
    pgw_gc_done_valid,
    pgw_evc_done_valid,
    pgw_evc_done_ok,
    // latency events
    hst_lat_valid,
    hst_lat_path,
    hst_lat_cycles,
    sch_lat_valid,
    sch_lat_cycles,
    // interrupt
    irq
);

  parameter NUM_DIES = 16;
  parameter NUM_CH = 4;
  parameter BLOCKS = 2048;
  parameter PAGES = 2048;
  parameter NUM_SETS = 2048;
  parameter MISS_ENTRIES = 32;
  parameter LOGICAL_FRAMES = 472446402;

  `include "iol_defs.vh"
  `include "iol_nand.vh"
  `include "iol_regmap.vh"

  localparam BASE_W = DRAM_ADDR_W - 12;

  input clk;
  input rst_n;

  input psel;
  input penable;
  input [REG_ADDR_W-1:0] paddr;
  input pwrite;
  input [31:0] pwdata;
  input [3:0] pstrb;
  input [2:0] pprot;
  output pready;
  output [31:0] prdata;
  output pslverr;

  output [FRAME_ID_W:0] reg_frame_budget;
  output [FRAME_ID_W:0] reg_frame_high;
  output [FRAME_ID_W+LINE_W:0] reg_line_budget;
  output [FRAME_ID_W+LINE_W:0] reg_line_high;
  output [BLK_W:0] reg_gc_low;
  output [BLK_W:0] reg_gc_high;
  output [BLK_W:0] reg_gc_reserve;
  output [15:0] reg_wear_delta;
  output reg_wear_enable;
  output reg_gc_enable;
  output reg_gc_policy;
  output [15:0] reg_min_run;
  output [NCMD_RETRY_W-1:0] reg_retry_limit;
  output [15:0] reg_ckpt_rate;
  output [BASE_W-1:0] reg_base_l2p;
  output [BASE_W-1:0] reg_base_p2l;
  output [BASE_W-1:0] reg_base_cache;
  output [BASE_W-1:0] reg_base_staging;
  output [BASE_W-1:0] reg_base_journal;
  output [BASE_W-1:0] reg_base_poison;
  output [BASE_W-1:0] reg_base_seq;

  input [FRAME_ID_W:0] dir_dirty_frames;
  input [FRAME_ID_W+LINE_W:0] dir_dirty_lines;
  input [BLOCK_ID_W:0] blk_free_blocks;
  input map_ready;
  input hst_open;
  input pwr_stop;
  input flush_ack;
  output [BLOCK_ID_W-1:0] reg_query_block;
  input [VCOUNT_W-1:0] map_query_vcount;
  input [3:0] blk_query_state;
  input [11:0] blk_query_ecount;

  input [HOST_ERR_LANES-1:0] hst_err_valid;
  input [HOST_ERR_LANES*ERR_CODE_W-1:0] hst_err_code;
  input [HOST_ERR_LANES*ERR_INFO_W-1:0] hst_err_info;
  input mis_err_valid;
  input [ERR_CODE_W-1:0] mis_err_code;
  input [ERR_INFO_W-1:0] mis_err_info;
  input sch_err_valid;
  input [ERR_CODE_W-1:0] sch_err_code;
  input [ERR_INFO_W-1:0] sch_err_info;
  input [PGW_ERR_LANES-1:0] pgw_err_valid;
  input [PGW_ERR_LANES*ERR_CODE_W-1:0] pgw_err_code;
  input [PGW_ERR_LANES*ERR_INFO_W-1:0] pgw_err_info;
  input blk_err_valid;
  input [ERR_CODE_W-1:0] blk_err_code;
  input [ERR_INFO_W-1:0] blk_err_info;
  input map_err_valid;
  input [ERR_CODE_W-1:0] map_err_code;
  input [ERR_INFO_W-1:0] map_err_info;
  input drm_rd_err_valid;
  input [ERR_INFO_W-1:0] drm_rd_err_info;
  input drm_wr_err_valid;
  input [ERR_INFO_W-1:0] drm_wr_err_info;
  input pwr_err_valid;
  input [ERR_CODE_W-1:0] pwr_err_code;
  input [ERR_INFO_W-1:0] pwr_err_info;

  input blk_reserve_low;
  input pwr_drain_done;
  input pwr_drain_error;
  input [REC_STATE_W-1:0] pwr_rec_state;

  input gc_vic_done_valid;
  input pgw_gc_done_valid;
  input pgw_evc_done_valid;
  input pgw_evc_done_ok;

  input hst_lat_valid;
  input [HIST_PATH_W-1:0] hst_lat_path;
  input [HIST_LAT_W-1:0] hst_lat_cycles;
  input sch_lat_valid;
  input [HIST_LAT_W-1:0] sch_lat_cycles;

  output irq;

  localparam CTRL_W = 3;
  localparam FRAME_BUDGET_W = FRAME_ID_W + 1;
  localparam LINE_BUDGET_W = FRAME_ID_W + LINE_W + 1;
  localparam GC_W = BLK_W + 1;
  localparam WEAR_DELTA_W = 16;
  localparam MIN_RUN_W = 16;
  localparam RETRY_LIMIT_W = NCMD_RETRY_W;
  localparam CKPT_RATE_W = 16;
  localparam LOG_LANES = HOST_ERR_LANES + PGW_ERR_LANES + 7;
  localparam LOG_COUNT_W = 5;
  localparam ENTRY_W = ERR_SOURCE_W + ERR_CODE_W + ERR_INFO_W;
  localparam LOG2_BLOCKS = $clog2(BLOCKS);
  localparam LOG2_PAGES = $clog2(PAGES);
  localparam LOG2_SETS = $clog2(NUM_SETS);
  localparam COUNT_W = 32;

  // Region bases are fixed at their reset values
  localparam [BASE_W-1:0] BASE_L2P = RST_BASE_L2P[BASE_W-1:0];
  localparam [BASE_W-1:0] BASE_P2L = RST_BASE_P2L[BASE_W-1:0];
  localparam [BASE_W-1:0] BASE_CACHE = RST_BASE_CACHE[BASE_W-1:0];
  localparam [BASE_W-1:0] BASE_STAGING = RST_BASE_STAGING[BASE_W-1:0];
  localparam [BASE_W-1:0] BASE_JOURNAL = RST_BASE_JOURNAL[BASE_W-1:0];
  localparam [BASE_W-1:0] BASE_POISON = RST_BASE_POISON[BASE_W-1:0];
  localparam [BASE_W-1:0] BASE_SEQ = RST_BASE_SEQ[BASE_W-1:0];

  // APB phases
  wire setup = psel && !penable;
  wire access = psel && penable;
  wire [REG_ADDR_W-1:0] addr = {paddr[REG_ADDR_W-1:2], 2'b00};

  // Ignore protection and the byte offset
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_apb = &{1'b0, pprot, paddr[1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  // Capture the access in its setup phase. An access set up while the block was in reset is
  // captured in its first access cycle out of reset instead, and completes in the next cycle.
  reg setup_seen_q;
  wire capture = setup || (access && !setup_seen_q);
  wire write_commit = access && pwrite && setup_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_seen_q <= 1'b0;
    end else begin
      setup_seen_q <= capture;
    end
  end

  // Byte-strobed write data
  reg [31:0] wmask;
  always @(*) begin
    wmask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  end

  wire [31:0] wdata = pwdata & wmask;

  // Configuration registers, field bits only
  reg [CTRL_W-1:0] ctrl_q;
  reg [IRQ_W-1:0] irq_enable_q;
  reg [FRAME_BUDGET_W-1:0] frame_budget_q;
  reg [FRAME_BUDGET_W-1:0] frame_high_q;
  reg [LINE_BUDGET_W-1:0] line_budget_q;
  reg [LINE_BUDGET_W-1:0] line_high_q;
  reg [GC_W-1:0] gc_low_q;
  reg [GC_W-1:0] gc_high_q;
  reg [GC_W-1:0] gc_reserve_q;
  reg [WEAR_DELTA_W-1:0] wear_delta_q;
  reg [MIN_RUN_W-1:0] min_run_q;
  reg [RETRY_LIMIT_W-1:0] retry_limit_q;
  reg [CKPT_RATE_W-1:0] ckpt_rate_q;
  reg [BLOCK_ID_W-1:0] block_select_q;
  reg hist_freeze_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q <= RST_CTRL[CTRL_W-1:0];
      irq_enable_q <= {IRQ_W{1'b0}};
      frame_budget_q <= RST_FRAME_BUDGET[FRAME_BUDGET_W-1:0];
      frame_high_q <= RST_FRAME_HIGH[FRAME_BUDGET_W-1:0];
      line_budget_q <= RST_LINE_BUDGET[LINE_BUDGET_W-1:0];
      line_high_q <= RST_LINE_HIGH[LINE_BUDGET_W-1:0];
      gc_low_q <= RST_GC_LOW[GC_W-1:0];
      gc_high_q <= RST_GC_HIGH[GC_W-1:0];
      gc_reserve_q <= RST_GC_RESERVE[GC_W-1:0];
      wear_delta_q <= RST_WEAR_DELTA[WEAR_DELTA_W-1:0];
      min_run_q <= RST_MIN_RUN[MIN_RUN_W-1:0];
      retry_limit_q <= RST_RETRY_LIMIT[RETRY_LIMIT_W-1:0];
      ckpt_rate_q <= RST_CKPT_RATE[CKPT_RATE_W-1:0];
      block_select_q <= {BLOCK_ID_W{1'b0}};
      hist_freeze_q <= 1'b0;
    end else if (write_commit) begin
      case (addr)
        REG_CTRL: ctrl_q <= (ctrl_q & ~wmask[CTRL_W-1:0]) | wdata[CTRL_W-1:0];
        REG_IRQ_ENABLE: irq_enable_q <= (irq_enable_q & ~wmask[IRQ_W-1:0]) | wdata[IRQ_W-1:0];
        REG_FRAME_BUDGET:
        frame_budget_q <= (frame_budget_q & ~wmask[FRAME_BUDGET_W-1:0]) | wdata[FRAME_BUDGET_W-1:0];
        REG_FRAME_HIGH:
        frame_high_q <= (frame_high_q & ~wmask[FRAME_BUDGET_W-1:0]) | wdata[FRAME_BUDGET_W-1:0];
        REG_LINE_BUDGET:
        line_budget_q <= (line_budget_q & ~wmask[LINE_BUDGET_W-1:0]) | wdata[LINE_BUDGET_W-1:0];
        REG_LINE_HIGH:
        line_high_q <= (line_high_q & ~wmask[LINE_BUDGET_W-1:0]) | wdata[LINE_BUDGET_W-1:0];
        REG_GC_LOW: gc_low_q <= (gc_low_q & ~wmask[GC_W-1:0]) | wdata[GC_W-1:0];
        REG_GC_HIGH: gc_high_q <= (gc_high_q & ~wmask[GC_W-1:0]) | wdata[GC_W-1:0];
        REG_GC_RESERVE: gc_reserve_q <= (gc_reserve_q & ~wmask[GC_W-1:0]) | wdata[GC_W-1:0];
        REG_WEAR_DELTA:
        wear_delta_q <= (wear_delta_q & ~wmask[WEAR_DELTA_W-1:0]) | wdata[WEAR_DELTA_W-1:0];
        REG_MIN_RUN: min_run_q <= (min_run_q & ~wmask[MIN_RUN_W-1:0]) | wdata[MIN_RUN_W-1:0];
        REG_RETRY_LIMIT:
        retry_limit_q <= (retry_limit_q & ~wmask[RETRY_LIMIT_W-1:0]) | wdata[RETRY_LIMIT_W-1:0];
        REG_CKPT_RATE:
        ckpt_rate_q <= (ckpt_rate_q & ~wmask[CKPT_RATE_W-1:0]) | wdata[CKPT_RATE_W-1:0];
        REG_BLOCK_SELECT:
        block_select_q <= (block_select_q & ~wmask[BLOCK_ID_W-1:0]) | wdata[BLOCK_ID_W-1:0];
        REG_HIST_CTRL:
        hist_freeze_q <= wmask[HIST_CTRL_FREEZE] ? pwdata[HIST_CTRL_FREEZE] : hist_freeze_q;
        default: ;
      endcase
    end
  end

  // Drive unit configuration
  assign reg_gc_enable = ctrl_q[0];
  assign reg_gc_policy = ctrl_q[1];
  assign reg_wear_enable = ctrl_q[2];
  assign reg_frame_budget = frame_budget_q;
  assign reg_frame_high = frame_high_q;
  assign reg_line_budget = line_budget_q;
  assign reg_line_high = line_high_q;
  assign reg_gc_low = gc_low_q;
  assign reg_gc_high = gc_high_q;
  assign reg_gc_reserve = gc_reserve_q;
  assign reg_wear_delta = wear_delta_q;
  assign reg_min_run = min_run_q;
  assign reg_retry_limit = retry_limit_q;
  assign reg_ckpt_rate = ckpt_rate_q;
  assign reg_base_l2p = BASE_L2P;
  assign reg_base_p2l = BASE_P2L;
  assign reg_base_cache = BASE_CACHE;
  assign reg_base_staging = BASE_STAGING;
  assign reg_base_journal = BASE_JOURNAL;
  assign reg_base_poison = BASE_POISON;
  assign reg_base_seq = BASE_SEQ;
  assign reg_query_block = block_select_q;

  // Error log lanes in source order, the DRAM read lane ahead of its write lane
  wire [LOG_LANES-1:0] lane_valid = {
    pwr_err_valid,
    drm_wr_err_valid,
    drm_rd_err_valid,
    map_err_valid,
    blk_err_valid,
    pgw_err_valid,
    sch_err_valid,
    mis_err_valid,
    hst_err_valid
  };
  wire [HOST_ERR_LANES*ENTRY_W-1:0] host_entries;
  wire [PGW_ERR_LANES*ENTRY_W-1:0] pgw_entries;
  genvar unit_lane;

  generate
    for (unit_lane = 0; unit_lane < HOST_ERR_LANES; unit_lane = unit_lane + 1) begin : g_host_lane
      assign host_entries[unit_lane*ENTRY_W+:ENTRY_W] = {
        ERR_SRC_HOST,
        hst_err_code[unit_lane*ERR_CODE_W+:ERR_CODE_W],
        hst_err_info[unit_lane*ERR_INFO_W+:ERR_INFO_W]
      };
    end
    for (unit_lane = 0; unit_lane < PGW_ERR_LANES; unit_lane = unit_lane + 1) begin : g_pgw_lane
      assign pgw_entries[unit_lane*ENTRY_W+:ENTRY_W] = {
        ERR_SRC_PGW,
        pgw_err_code[unit_lane*ERR_CODE_W+:ERR_CODE_W],
        pgw_err_info[unit_lane*ERR_INFO_W+:ERR_INFO_W]
      };
    end
  endgenerate

  wire [LOG_LANES*ENTRY_W-1:0] lane_entry = {
    ERR_SRC_POWER,
    pwr_err_code,
    pwr_err_info,
    ERR_SRC_DRAM,
    ERR_DRAM_RESP,
    drm_wr_err_info,
    ERR_SRC_DRAM,
    ERR_DRAM_RESP,
    drm_rd_err_info,
    ERR_SRC_MAP,
    map_err_code,
    map_err_info,
    ERR_SRC_BLOCK,
    blk_err_code,
    blk_err_info,
    pgw_entries,
    ERR_SRC_SCHED,
    sch_err_code,
    sch_err_info,
    ERR_SRC_MISS,
    mis_err_code,
    mis_err_info,
    host_entries
  };

  // Error log FIFO
  wire [LOG_LANES-1:0] lane_accept;
  wire [LOG_COUNT_W-1:0] log_count;
  wire [ENTRY_W-1:0] log_head;
  wire log_out_valid = log_count != {LOG_COUNT_W{1'b0}};
  wire log_pop = write_commit && (addr == REG_ERRLOG_POP) && log_out_valid;
  wire [LOG_LANES-1:0] lane_drop = lane_valid & ~lane_accept;

  iol_regs_log #(
      .LANES  (LOG_LANES),
      .ENTRY_W(ENTRY_W)
  ) u_log (
      .clk(clk),
      .rst_n(rst_n),
      .lane_valid(lane_valid),
      .lane_entry(lane_entry),
      .pop(log_pop),
      .lane_accept(lane_accept),
      .count(log_count),
      .head_entry(log_head)
  );

  // Flag codes on every lane, logged or dropped
  reg [LOG_LANES-1:0] lane_uncorr;
  reg [LOG_LANES-1:0] lane_program_fail;
  integer lane;

  always @(*) begin
    for (lane = 0; lane < LOG_LANES; lane = lane + 1) begin
      lane_uncorr[lane] = lane_valid[lane] &&
          (lane_entry[lane*ENTRY_W+ERR_INFO_W+:ERR_CODE_W] == ERR_UNCORRECTABLE);
      lane_program_fail[lane] = lane_valid[lane] &&
          (lane_entry[lane*ENTRY_W+ERR_INFO_W+:ERR_CODE_W] == ERR_PROGRAM_FAIL);
    end
  end

  // Interrupt events
  reg [IRQ_W-1:0] irq_status_q;
  reg flush_ack_q;
  reg [REC_STATE_W-1:0] rec_state_q;
  wire log_overflow = |lane_drop;
  wire rec_failed = (pwr_rec_state == REC_ERROR) && (rec_state_q != REC_ERROR);
  wire flush_done = flush_ack && !flush_ack_q;
  wire irq_clear_write = write_commit && (addr == REG_IRQ_STATUS);
  wire [IRQ_W-1:0] irq_clear = irq_clear_write ? wdata[IRQ_W-1:0] : {IRQ_W{1'b0}};
  reg [IRQ_W-1:0] irq_event;

  always @(*) begin
    irq_event = {IRQ_W{1'b0}};
    irq_event[IRQ_ERRLOG_OVERFLOW] = log_overflow;
    irq_event[IRQ_DRAIN_DONE] = pwr_drain_done;
    irq_event[IRQ_BLOCK_RETIRED] = |lane_program_fail;
    irq_event[IRQ_POWER_ERROR] = (pwr_drain_done && pwr_drain_error) || rec_failed;
    irq_event[IRQ_UNCORRECTABLE] = |lane_uncorr;
    irq_event[IRQ_FLUSH_DONE] = flush_done;
  end

  // Level bits follow their condition, event bits stick until cleared
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= {IRQ_W{1'b0}};
      flush_ack_q  <= 1'b0;
      rec_state_q  <= REC_NONE;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_event;
      irq_status_q[IRQ_ERRLOG] <= log_out_valid;
      irq_status_q[IRQ_RESERVE] <= blk_reserve_low;
      flush_ack_q <= flush_ack;
      rec_state_q <= pwr_rec_state;
    end
  end

  assign irq = |(irq_status_q & irq_enable_q);

  // Recovery time
  reg [COUNT_W-1:0] rec_cycles_q;
  wire rec_running = pwr_rec_state == REC_RUNNING;
  wire rec_started = rec_running && (rec_state_q != REC_RUNNING);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_cycles_q <= {COUNT_W{1'b0}};
    end else if (rec_started) begin
      rec_cycles_q <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
    end else if (rec_running && !(&rec_cycles_q)) begin
      rec_cycles_q <= rec_cycles_q + 1'b1;
    end
  end

  // Program counters
  reg [COUNT_W-1:0] gc_blocks_q;
  reg [COUNT_W-1:0] gc_frames_q;
  reg [COUNT_W-1:0] host_frames_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gc_blocks_q   <= {COUNT_W{1'b0}};
      gc_frames_q   <= {COUNT_W{1'b0}};
      host_frames_q <= {COUNT_W{1'b0}};
    end else begin
      if (gc_vic_done_valid) begin
        gc_blocks_q <= gc_blocks_q + 1'b1;
      end
      if (pgw_gc_done_valid) begin
        gc_frames_q <= gc_frames_q + 1'b1;
      end
      if (pgw_evc_done_valid && pgw_evc_done_ok) begin
        host_frames_q <= host_frames_q + 1'b1;
      end
    end
  end

  // Latency histograms. The snapshot is decoded when the access is captured, like the read
  // data, so that the committing cycle only gates it onto the bins.
  reg snapshot_armed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshot_armed_q <= 1'b0;
    end else if (capture) begin
      snapshot_armed_q <= pwrite && (addr == REG_HIST_CTRL) && wdata[HIST_CTRL_SNAPSHOT];
    end
  end

  wire hist_snapshot = write_commit && snapshot_armed_q;
  wire hist_rd_hit;
  wire [31:0] hist_rd_data;

  iol_regs_hist u_hist (
      .clk(clk),
      .rst_n(rst_n),
      .hst_lat_valid(hst_lat_valid),
      .hst_lat_path(hst_lat_path),
      .hst_lat_cycles(hst_lat_cycles),
      .sch_lat_valid(sch_lat_valid),
      .sch_lat_cycles(sch_lat_cycles),
      .hist_freeze(hist_freeze_q),
      .hist_snapshot(hist_snapshot),
      .hist_rd_addr(addr),
      .hist_rd_hit(hist_rd_hit),
      .hist_rd_data(hist_rd_data)
  );

  // Read data, decoded when the access is captured
  reg [31:0] read_value;
  reg read_hit;
  reg [31:0] prdata_q;
  reg pslverr_q;

  always @(*) begin
    read_hit   = 1'b1;
    read_value = 32'd0;
    case (addr)
      REG_ID: read_value = RST_ID;
      REG_VERSION: read_value = RST_VERSION;
      REG_CTRL: read_value = {{(32 - CTRL_W) {1'b0}}, ctrl_q};
      REG_STATUS: read_value = {28'd0, flush_ack, pwr_stop, map_ready, hst_open};
      REG_IRQ_STATUS: read_value = {{(32 - IRQ_W) {1'b0}}, irq_status_q};
      REG_IRQ_ENABLE: read_value = {{(32 - IRQ_W) {1'b0}}, irq_enable_q};
      REG_FRAME_BUDGET: read_value = {{(32 - FRAME_BUDGET_W) {1'b0}}, frame_budget_q};
      REG_FRAME_HIGH: read_value = {{(32 - FRAME_BUDGET_W) {1'b0}}, frame_high_q};
      REG_LINE_BUDGET: read_value = {{(32 - LINE_BUDGET_W) {1'b0}}, line_budget_q};
      REG_LINE_HIGH: read_value = {{(32 - LINE_BUDGET_W) {1'b0}}, line_high_q};
      REG_GC_LOW: read_value = {{(32 - GC_W) {1'b0}}, gc_low_q};
      REG_GC_HIGH: read_value = {{(32 - GC_W) {1'b0}}, gc_high_q};
      REG_GC_RESERVE: read_value = {{(32 - GC_W) {1'b0}}, gc_reserve_q};
      REG_WEAR_DELTA: read_value = {{(32 - WEAR_DELTA_W) {1'b0}}, wear_delta_q};
      REG_MIN_RUN: read_value = {{(32 - MIN_RUN_W) {1'b0}}, min_run_q};
      REG_RETRY_LIMIT: read_value = {{(32 - RETRY_LIMIT_W) {1'b0}}, retry_limit_q};
      REG_CKPT_RATE: read_value = {{(32 - CKPT_RATE_W) {1'b0}}, ckpt_rate_q};
      REG_BASE_L2P: read_value = {{(32 - BASE_W) {1'b0}}, BASE_L2P};
      REG_BASE_P2L: read_value = {{(32 - BASE_W) {1'b0}}, BASE_P2L};
      REG_BASE_CACHE: read_value = {{(32 - BASE_W) {1'b0}}, BASE_CACHE};
      REG_BASE_STAGING: read_value = {{(32 - BASE_W) {1'b0}}, BASE_STAGING};
      REG_BASE_JOURNAL: read_value = {{(32 - BASE_W) {1'b0}}, BASE_JOURNAL};
      REG_BASE_POISON: read_value = {{(32 - BASE_W) {1'b0}}, BASE_POISON};
      REG_BASE_SEQ: read_value = {{(32 - BASE_W) {1'b0}}, BASE_SEQ};
      REG_DIRTY_FRAMES: read_value = {{(32 - FRAME_BUDGET_W) {1'b0}}, dir_dirty_frames};
      REG_DIRTY_LINES: read_value = {{(32 - LINE_BUDGET_W) {1'b0}}, dir_dirty_lines};
      REG_FREE_BLOCKS: read_value = {{(32 - BLOCK_ID_W - 1) {1'b0}}, blk_free_blocks};
      REG_LOGICAL_FRAMES: read_value = LOGICAL_FRAMES;
      REG_GEOMETRY:
      read_value = {
        4'd0, LOG2_PAGES[3:0], 4'd0, LOG2_BLOCKS[3:0], 4'd0, NUM_CH[3:0], NUM_DIES[7:0]
      };
      REG_CACHE_GEOMETRY: read_value = {8'd0, MISS_ENTRIES[7:0], NUM_WAYS[7:0], LOG2_SETS[7:0]};
      REG_BLOCK_SELECT: read_value = {{(32 - BLOCK_ID_W) {1'b0}}, block_select_q};
      REG_BLOCK_INFO:
      read_value = {blk_query_ecount, blk_query_state, {(16 - VCOUNT_W) {1'b0}}, map_query_vcount};
      REG_RECOVERY_STATUS: read_value = {{(32 - REC_STATE_W) {1'b0}}, pwr_rec_state};
      REG_RECOVERY_CYCLES: read_value = rec_cycles_q;
      REG_GC_BLOCKS: read_value = gc_blocks_q;
      REG_GC_FRAMES: read_value = gc_frames_q;
      REG_HOST_FRAMES: read_value = host_frames_q;
      REG_ERRLOG_STATUS: read_value = {23'd0, irq_status_q[IRQ_ERRLOG_OVERFLOW], 3'd0, log_count};
      REG_ERRLOG_ENTRY:
      read_value = log_out_valid ?
          {24'd0, log_head[ENTRY_W-1-:ERR_SOURCE_W], log_head[ERR_INFO_W+:ERR_CODE_W]} : 32'd0;
      REG_ERRLOG_INFO: read_value = log_out_valid ? log_head[ERR_INFO_W-1:0] : 32'd0;
      REG_ERRLOG_POP: read_value = 32'd0;
      REG_HIST_CTRL: read_value[HIST_CTRL_FREEZE] = hist_freeze_q;
      default: begin
        // Unlisted histogram addresses read as zero without an error
        read_hit   = (addr >= REG_HIST_CTRL) && (addr <= REG_HIST_END);
        read_value = hist_rd_hit ? hist_rd_data : 32'd0;
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prdata_q  <= 32'd0;
      pslverr_q <= 1'b0;
    end else if (capture) begin
      prdata_q  <= read_value;
      pslverr_q <= !read_hit;
    end
  end

  // Complete an access once it is captured, never in reset
  assign pready  = setup_seen_q;
  assign prdata  = prdata_q;
  assign pslverr = access && setup_seen_q && pslverr_q;

endmodule
