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

  input hst_err_valid;
  input [ERR_CODE_W-1:0] hst_err_code;
  input [ERR_INFO_W-1:0] hst_err_info;
  input mis_err_valid;
  input [ERR_CODE_W-1:0] mis_err_code;
  input [ERR_INFO_W-1:0] mis_err_info;
  input sch_err_valid;
  input [ERR_CODE_W-1:0] sch_err_code;
  input [ERR_INFO_W-1:0] sch_err_info;
  input pgw_err_valid;
  input [ERR_CODE_W-1:0] pgw_err_code;
  input [ERR_INFO_W-1:0] pgw_err_info;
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

  localparam LOG_DEPTH = 16;
  localparam LOG_COUNT_W = 5;
  localparam NUM_SOURCES = 6;
  localparam SOURCE_W = 4;
  localparam ENTRY_W = SOURCE_W + ERR_CODE_W + ERR_INFO_W;
  localparam LINE_BUDGET_W = FRAME_ID_W + LINE_W + 1;
  localparam FRAME_BUDGET_W = FRAME_ID_W + 1;
  localparam LOG2_BLOCKS = $clog2(BLOCKS);
  localparam LOG2_PAGES = $clog2(PAGES);
  localparam LOG2_SETS = $clog2(NUM_SETS);
  localparam COUNT_W = 32;
  localparam [31:0] IRQ_MASK = (32'd1 << IRQ_W) - 1;
  localparam [31:0] HIST_CTRL_MASK = 32'd1 << HIST_CTRL_FREEZE;

  // APB phases
  wire setup = psel && !penable;
  wire access = psel && penable;
  wire wr_access = access && pwrite;
  wire [REG_ADDR_W-1:0] addr = {paddr[REG_ADDR_W-1:2], 2'b00};

  // Sources not yet logged
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_sources = &{1'b0, drm_rd_err_valid, drm_rd_err_info, drm_wr_err_valid, drm_wr_err_info,
      pwr_err_valid, pwr_err_code, pwr_err_info};
  /* verilator lint_on UNUSEDSIGNAL */

  // Ignore protection and the byte offset
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_apb = &{1'b0, pprot, paddr[1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  // Byte-strobed write data
  reg [31:0] wmask;
  always @(*) begin
    wmask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  end

  function [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [31:0] mask;
    begin
      merge = (old_value & ~mask) | (new_value & mask);
    end
  endfunction

  // Configuration registers
  reg [31:0] ctrl_q;
  reg [31:0] irq_enable_q;
  reg [31:0] frame_budget_q;
  reg [31:0] frame_high_q;
  reg [31:0] line_budget_q;
  reg [31:0] line_high_q;
  reg [31:0] gc_low_q;
  reg [31:0] gc_high_q;
  reg [31:0] gc_reserve_q;
  reg [31:0] wear_delta_q;
  reg [31:0] min_run_q;
  reg [31:0] retry_limit_q;
  reg [31:0] ckpt_rate_q;
  reg [31:0] base_l2p_q;
  reg [31:0] base_p2l_q;
  reg [31:0] base_cache_q;
  reg [31:0] base_staging_q;
  reg [31:0] base_journal_q;
  reg [31:0] base_poison_q;
  reg [31:0] base_seq_q;
  reg [31:0] block_select_q;
  reg [31:0] hist_ctrl_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q <= RST_CTRL;
      irq_enable_q <= 32'd0;
      frame_budget_q <= RST_FRAME_BUDGET;
      frame_high_q <= RST_FRAME_HIGH;
      line_budget_q <= RST_LINE_BUDGET;
      line_high_q <= RST_LINE_HIGH;
      gc_low_q <= RST_GC_LOW;
      gc_high_q <= RST_GC_HIGH;
      gc_reserve_q <= RST_GC_RESERVE;
      wear_delta_q <= RST_WEAR_DELTA;
      min_run_q <= RST_MIN_RUN;
      retry_limit_q <= RST_RETRY_LIMIT;
      ckpt_rate_q <= RST_CKPT_RATE;
      base_l2p_q <= RST_BASE_L2P;
      base_p2l_q <= RST_BASE_P2L;
      base_cache_q <= RST_BASE_CACHE;
      base_staging_q <= RST_BASE_STAGING;
      base_journal_q <= RST_BASE_JOURNAL;
      base_poison_q <= RST_BASE_POISON;
      base_seq_q <= RST_BASE_SEQ;
      block_select_q <= 32'd0;
      hist_ctrl_q <= 32'd0;
    end else if (wr_access) begin
      case (addr)
        REG_CTRL: ctrl_q <= merge(ctrl_q, pwdata, wmask & 32'h0000_0007);
        REG_IRQ_ENABLE: irq_enable_q <= merge(irq_enable_q, pwdata, wmask & IRQ_MASK);
        REG_FRAME_BUDGET: frame_budget_q <= merge(frame_budget_q, pwdata, wmask);
        REG_FRAME_HIGH: frame_high_q <= merge(frame_high_q, pwdata, wmask);
        REG_LINE_BUDGET: line_budget_q <= merge(line_budget_q, pwdata, wmask);
        REG_LINE_HIGH: line_high_q <= merge(line_high_q, pwdata, wmask);
        REG_GC_LOW: gc_low_q <= merge(gc_low_q, pwdata, wmask);
        REG_GC_HIGH: gc_high_q <= merge(gc_high_q, pwdata, wmask);
        REG_GC_RESERVE: gc_reserve_q <= merge(gc_reserve_q, pwdata, wmask);
        REG_WEAR_DELTA: wear_delta_q <= merge(wear_delta_q, pwdata, wmask);
        REG_MIN_RUN: min_run_q <= merge(min_run_q, pwdata, wmask);
        REG_RETRY_LIMIT: retry_limit_q <= merge(retry_limit_q, pwdata, wmask & 32'h0000_0007);
        REG_CKPT_RATE: ckpt_rate_q <= merge(ckpt_rate_q, pwdata, wmask);
        REG_BASE_L2P: base_l2p_q <= merge(base_l2p_q, pwdata, wmask);
        REG_BASE_P2L: base_p2l_q <= merge(base_p2l_q, pwdata, wmask);
        REG_BASE_CACHE: base_cache_q <= merge(base_cache_q, pwdata, wmask);
        REG_BASE_STAGING: base_staging_q <= merge(base_staging_q, pwdata, wmask);
        REG_BASE_JOURNAL: base_journal_q <= merge(base_journal_q, pwdata, wmask);
        REG_BASE_POISON: base_poison_q <= merge(base_poison_q, pwdata, wmask);
        REG_BASE_SEQ: base_seq_q <= merge(base_seq_q, pwdata, wmask);
        REG_BLOCK_SELECT: block_select_q <= merge(block_select_q, pwdata, wmask);
        REG_HIST_CTRL: hist_ctrl_q <= merge(hist_ctrl_q, pwdata, wmask & HIST_CTRL_MASK);
        default: ;
      endcase
    end
  end

  // Drive unit configuration
  assign reg_gc_enable = ctrl_q[0];
  assign reg_gc_policy = ctrl_q[1];
  assign reg_wear_enable = ctrl_q[2];
  assign reg_frame_budget = frame_budget_q[FRAME_BUDGET_W-1:0];
  assign reg_frame_high = frame_high_q[FRAME_BUDGET_W-1:0];
  assign reg_line_budget = line_budget_q[LINE_BUDGET_W-1:0];
  assign reg_line_high = line_high_q[LINE_BUDGET_W-1:0];
  assign reg_gc_low = gc_low_q[BLK_W:0];
  assign reg_gc_high = gc_high_q[BLK_W:0];
  assign reg_gc_reserve = gc_reserve_q[BLK_W:0];
  assign reg_wear_delta = wear_delta_q[15:0];
  assign reg_min_run = min_run_q[15:0];
  assign reg_retry_limit = retry_limit_q[NCMD_RETRY_W-1:0];
  assign reg_ckpt_rate = ckpt_rate_q[15:0];
  assign reg_base_l2p = base_l2p_q[BASE_W-1:0];
  assign reg_base_p2l = base_p2l_q[BASE_W-1:0];
  assign reg_base_cache = base_cache_q[BASE_W-1:0];
  assign reg_base_staging = base_staging_q[BASE_W-1:0];
  assign reg_base_journal = base_journal_q[BASE_W-1:0];
  assign reg_base_poison = base_poison_q[BASE_W-1:0];
  assign reg_base_seq = base_seq_q[BASE_W-1:0];
  assign reg_query_block = block_select_q[BLOCK_ID_W-1:0];

  // Error log sources
  wire [NUM_SOURCES-1:0] source_valid = {
    map_err_valid, blk_err_valid, pgw_err_valid, sch_err_valid, mis_err_valid, hst_err_valid
  };
  wire [ERR_CODE_W+ERR_INFO_W-1:0] source_entry[0:NUM_SOURCES-1];
  assign source_entry[0] = {hst_err_code, hst_err_info};
  assign source_entry[1] = {mis_err_code, mis_err_info};
  assign source_entry[2] = {sch_err_code, sch_err_info};
  assign source_entry[3] = {pgw_err_code, pgw_err_info};
  assign source_entry[4] = {blk_err_code, blk_err_info};
  assign source_entry[5] = {map_err_code, map_err_info};

  // Hold one entry per source until the log takes it
  reg [NUM_SOURCES-1:0] held_q;
  reg [ERR_CODE_W+ERR_INFO_W-1:0] held_entry_q[0:NUM_SOURCES-1];
  wire [NUM_SOURCES-1:0] log_grant;
  wire log_in_ready;
  wire log_push = |held_q && log_in_ready;
  reg [NUM_SOURCES-1:0] held_drop;
  reg [SOURCE_W-1:0] grant_source;
  reg [ERR_CODE_W+ERR_INFO_W-1:0] grant_entry;
  integer source;

  iol_rr_arb #(
      .N(NUM_SOURCES)
  ) u_log_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(held_q),
      .advance(log_push),
      .grant(log_grant)
  );

  always @(*) begin
    grant_source = {SOURCE_W{1'b0}};
    grant_entry  = {(ERR_CODE_W + ERR_INFO_W) {1'b0}};
    for (source = 0; source < NUM_SOURCES; source = source + 1) begin
      if (log_grant[source]) begin
        grant_source = source[SOURCE_W-1:0] + 1'b1;
        grant_entry  = held_entry_q[source];
      end
    end
  end

  // Drop a new entry that finds its holding slot still busy
  always @(*) begin
    held_drop = source_valid & held_q & ~(log_grant &{NUM_SOURCES{log_push}});
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= {NUM_SOURCES{1'b0}};
    end else begin
      held_q <= (held_q & ~(log_grant &{NUM_SOURCES{log_push}})) | source_valid;
    end
  end

  always @(posedge clk) begin
    for (source = 0; source < NUM_SOURCES; source = source + 1) begin
      if (source_valid[source] && !held_drop[source]) begin
        held_entry_q[source] <= source_entry[source];
      end
    end
  end

  // Error log FIFO
  wire log_out_valid;
  wire [ENTRY_W-1:0] log_out_entry;
  wire [LOG_COUNT_W-1:0] log_count;
  wire log_pop = wr_access && (addr == REG_ERRLOG_POP);

  iol_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(LOG_DEPTH)
  ) u_log (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(log_push),
      .in_ready(log_in_ready),
      .in_data({grant_source, grant_entry}),
      .out_valid(log_out_valid),
      .out_ready(log_pop),
      .out_data(log_out_entry),
      .count(log_count)
  );

  // Interrupt events
  reg [IRQ_W-1:0] irq_status_q;
  reg flush_ack_q;
  reg [REC_STATE_W-1:0] rec_state_q;
  reg [NUM_SOURCES-1:0] source_uncorr;
  reg [NUM_SOURCES-1:0] source_program_fail;
  integer code_source;
  wire log_overflow = (|held_drop) || (|held_q && !log_in_ready && |source_valid);
  wire rec_failed = (pwr_rec_state == REC_ERROR) && (rec_state_q != REC_ERROR);
  wire flush_done = flush_ack && !flush_ack_q;
  wire irq_clear_write = wr_access && (addr == REG_IRQ_STATUS);
  wire [IRQ_W-1:0] irq_clear = irq_clear_write ? (pwdata[IRQ_W-1:0] & wmask[IRQ_W-1:0]) :
      {IRQ_W{1'b0}};
  reg [IRQ_W-1:0] irq_event;

  always @(*) begin
    for (code_source = 0; code_source < NUM_SOURCES; code_source = code_source + 1) begin
      source_uncorr[code_source] = source_valid[code_source] &&
          (source_entry[code_source][ERR_INFO_W+:ERR_CODE_W] == ERR_UNCORRECTABLE);
      source_program_fail[code_source] = source_valid[code_source] &&
          (source_entry[code_source][ERR_INFO_W+:ERR_CODE_W] == ERR_PROGRAM_FAIL);
    end
  end

  always @(*) begin
    irq_event = {IRQ_W{1'b0}};
    irq_event[IRQ_ERRLOG_OVERFLOW] = log_overflow;
    irq_event[IRQ_DRAIN_DONE] = pwr_drain_done;
    irq_event[IRQ_BLOCK_RETIRED] = |source_program_fail;
    irq_event[IRQ_POWER_ERROR] = (pwr_drain_done && pwr_drain_error) || rec_failed;
    irq_event[IRQ_UNCORRECTABLE] = |source_uncorr;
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

  assign irq = |(irq_status_q & irq_enable_q[IRQ_W-1:0]);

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

  // Latency histograms. The snapshot is decoded in the setup phase like the read data, so
  // that the access phase only gates it onto the bins.
  reg snapshot_armed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshot_armed_q <= 1'b0;
    end else if (setup) begin
      snapshot_armed_q <= pwrite && (addr == REG_HIST_CTRL) && pstrb[0] &&
          pwdata[HIST_CTRL_SNAPSHOT];
    end
  end

  wire hist_snapshot = access && snapshot_armed_q;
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
      .hist_freeze(hist_ctrl_q[HIST_CTRL_FREEZE]),
      .hist_snapshot(hist_snapshot),
      .hist_rd_addr(addr),
      .hist_rd_hit(hist_rd_hit),
      .hist_rd_data(hist_rd_data)
  );

  // Read data, decoded in the setup phase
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
      REG_CTRL: read_value = ctrl_q;
      REG_STATUS: read_value = {28'd0, flush_ack, pwr_stop, map_ready, hst_open};
      REG_IRQ_STATUS: read_value = {{(32 - IRQ_W) {1'b0}}, irq_status_q};
      REG_IRQ_ENABLE: read_value = irq_enable_q;
      REG_FRAME_BUDGET: read_value = frame_budget_q;
      REG_FRAME_HIGH: read_value = frame_high_q;
      REG_LINE_BUDGET: read_value = line_budget_q;
      REG_LINE_HIGH: read_value = line_high_q;
      REG_GC_LOW: read_value = gc_low_q;
      REG_GC_HIGH: read_value = gc_high_q;
      REG_GC_RESERVE: read_value = gc_reserve_q;
      REG_WEAR_DELTA: read_value = wear_delta_q;
      REG_MIN_RUN: read_value = min_run_q;
      REG_RETRY_LIMIT: read_value = retry_limit_q;
      REG_CKPT_RATE: read_value = ckpt_rate_q;
      REG_BASE_L2P: read_value = base_l2p_q;
      REG_BASE_P2L: read_value = base_p2l_q;
      REG_BASE_CACHE: read_value = base_cache_q;
      REG_BASE_STAGING: read_value = base_staging_q;
      REG_BASE_JOURNAL: read_value = base_journal_q;
      REG_BASE_POISON: read_value = base_poison_q;
      REG_BASE_SEQ: read_value = base_seq_q;
      REG_DIRTY_FRAMES: read_value = {{(32 - FRAME_BUDGET_W) {1'b0}}, dir_dirty_frames};
      REG_DIRTY_LINES: read_value = {{(32 - LINE_BUDGET_W) {1'b0}}, dir_dirty_lines};
      REG_FREE_BLOCKS: read_value = {{(32 - BLOCK_ID_W - 1) {1'b0}}, blk_free_blocks};
      REG_LOGICAL_FRAMES: read_value = LOGICAL_FRAMES;
      REG_GEOMETRY:
      read_value = {
        4'd0, LOG2_PAGES[3:0], 4'd0, LOG2_BLOCKS[3:0], 4'd0, NUM_CH[3:0], NUM_DIES[7:0]
      };
      REG_CACHE_GEOMETRY: read_value = {8'd0, MISS_ENTRIES[7:0], NUM_WAYS[7:0], LOG2_SETS[7:0]};
      REG_BLOCK_SELECT: read_value = block_select_q;
      REG_BLOCK_INFO:
      read_value = {
        blk_query_ecount, blk_query_state, {(16 - VCOUNT_W) {1'b0}}, map_query_vcount
      };
      REG_RECOVERY_STATUS: read_value = {{(32 - REC_STATE_W) {1'b0}}, pwr_rec_state};
      REG_RECOVERY_CYCLES: read_value = rec_cycles_q;
      REG_GC_BLOCKS: read_value = gc_blocks_q;
      REG_GC_FRAMES: read_value = gc_frames_q;
      REG_HOST_FRAMES: read_value = host_frames_q;
      REG_ERRLOG_STATUS: read_value = {23'd0, irq_status_q[IRQ_ERRLOG_OVERFLOW], 3'd0, log_count};
      REG_ERRLOG_ENTRY:
      read_value = log_out_valid ?
          {24'd0, log_out_entry[ENTRY_W-1-:SOURCE_W], log_out_entry[ERR_INFO_W+:ERR_CODE_W]} :
          32'd0;
      REG_ERRLOG_INFO: read_value = log_out_valid ? log_out_entry[ERR_INFO_W-1:0] : 32'd0;
      REG_ERRLOG_POP: read_value = 32'd0;
      REG_HIST_CTRL: read_value = hist_ctrl_q;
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
    end else if (setup) begin
      prdata_q  <= read_value;
      pslverr_q <= !read_hit;
    end
  end

  // Answer accesses only out of reset
  reg live_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign pready  = live_q;
  assign prdata  = prdata_q;
  assign pslverr = access && pslverr_q;

endmodule
