// Register block unit test

module tb_iol_regs;

  parameter int NUM_DIES = 16;
  parameter int NUM_CH = 4;
  parameter int BLOCKS = 2048;
  parameter int PAGES = 2048;
  parameter int NUM_SETS = 2048;
  parameter int MISS_ENTRIES = 32;
  parameter int LOGICAL_FRAMES = 472446402;

  `include "iol_defs.vh"
  `include "iol_nand.vh"

  // Register map and reset values of the specification
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_VERSION = 12'h004;
  localparam logic [11:0] A_CTRL = 12'h008;
  localparam logic [11:0] A_STATUS = 12'h00C;
  localparam logic [11:0] A_IRQ_STATUS = 12'h010;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] A_FRAME_BUDGET = 12'h020;
  localparam logic [11:0] A_FRAME_HIGH = 12'h024;
  localparam logic [11:0] A_LINE_BUDGET = 12'h028;
  localparam logic [11:0] A_LINE_HIGH = 12'h02C;
  localparam logic [11:0] A_GC_LOW = 12'h040;
  localparam logic [11:0] A_GC_HIGH = 12'h044;
  localparam logic [11:0] A_GC_RESERVE = 12'h048;
  localparam logic [11:0] A_WEAR_DELTA = 12'h04C;
  localparam logic [11:0] A_MIN_RUN = 12'h050;
  localparam logic [11:0] A_RETRY_LIMIT = 12'h054;
  localparam logic [11:0] A_CKPT_RATE = 12'h058;
  localparam logic [11:0] A_BASE_L2P = 12'h060;
  localparam logic [11:0] A_BASE_SEQ = 12'h078;
  localparam logic [11:0] A_DIRTY_FRAMES = 12'h080;
  localparam logic [11:0] A_DIRTY_LINES = 12'h084;
  localparam logic [11:0] A_FREE_BLOCKS = 12'h088;
  localparam logic [11:0] A_LOGICAL_FRAMES = 12'h08C;
  localparam logic [11:0] A_GEOMETRY = 12'h090;
  localparam logic [11:0] A_CACHE_GEOMETRY = 12'h094;
  localparam logic [11:0] A_BLOCK_SELECT = 12'h098;
  localparam logic [11:0] A_BLOCK_INFO = 12'h09C;
  localparam logic [11:0] A_RECOVERY_STATUS = 12'h0B0;
  localparam logic [11:0] A_RECOVERY_CYCLES = 12'h0B4;
  localparam logic [11:0] A_GC_BLOCKS = 12'h0C0;
  localparam logic [11:0] A_GC_FRAMES = 12'h0C4;
  localparam logic [11:0] A_HOST_FRAMES = 12'h0C8;
  localparam logic [11:0] A_ERRLOG_STATUS = 12'h100;
  localparam logic [11:0] A_ERRLOG_ENTRY = 12'h104;
  localparam logic [11:0] A_ERRLOG_INFO = 12'h108;
  localparam logic [11:0] A_ERRLOG_POP = 12'h10C;
  localparam logic [11:0] A_HIST_CTRL = 12'h200;
  localparam logic [11:0] A_HIST_MAX = 12'h210;
  localparam logic [11:0] A_HIST_BASE = 12'h400;
  localparam logic [11:0] A_HIST_END = 12'h7FC;

  localparam logic [31:0] ID_VALUE = 32'h494F_4C31;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [7:0] EVENT_BITS = 8'b1101_1110;
  localparam int LOG_DEPTH = 16;
  localparam int LANES = 9;
  localparam int DRAM_RD_LANE = 6;
  localparam int DRAM_WR_LANE = 7;
  localparam int POWER_LANE = 8;
  localparam int CODE_UNCORRECTABLE = 1;
  localparam int CODE_PROGRAM_FAIL = 3;
  localparam int CODE_DRAM_RESP = 9;
  localparam int WATCHDOG_CYCLES = 2000;

  // Interrupt bits
  localparam int IRQ_ERRLOG = 0;
  localparam int IRQ_OVERFLOW = 1;
  localparam int IRQ_DRAIN_DONE = 2;
  localparam int IRQ_BLOCK_RETIRED = 3;
  localparam int IRQ_POWER_ERROR = 4;
  localparam int IRQ_RESERVE = 5;
  localparam int IRQ_UNCORRECTABLE = 6;
  localparam int IRQ_FLUSH_DONE = 7;

  // Read-write registers: address, field mask, reset value
  typedef struct {
    logic [11:0] addr;
    logic [31:0] mask;
    logic [31:0] reset;
    string name;
  } field_t;

  localparam int RW_COUNT = 14;
  field_t rw_fields[RW_COUNT] = '{
      '{A_CTRL, 32'h0000_0007, 32'd1, "CTRL"},
      '{A_IRQ_ENABLE, 32'h0000_00FF, 32'd0, "IRQ_ENABLE"},
      '{A_FRAME_BUDGET, 32'h0000_FFFF, 32'd4096, "FRAME_BUDGET"},
      '{A_FRAME_HIGH, 32'h0000_FFFF, 32'd3584, "FRAME_HIGH"},
      '{A_LINE_BUDGET, 32'h003F_FFFF, 32'd163840, "LINE_BUDGET"},
      '{A_LINE_HIGH, 32'h003F_FFFF, 32'd143360, "LINE_HIGH"},
      '{A_GC_LOW, 32'h0000_0FFF, 32'd8, "GC_LOW"},
      '{A_GC_HIGH, 32'h0000_0FFF, 32'd16, "GC_HIGH"},
      '{A_GC_RESERVE, 32'h0000_0FFF, 32'd4, "GC_RESERVE"},
      '{A_WEAR_DELTA, 32'h0000_FFFF, 32'd256, "WEAR_DELTA"},
      '{A_MIN_RUN, 32'h0000_FFFF, 32'd3000, "MIN_RUN"},
      '{A_RETRY_LIMIT, 32'h0000_0007, 32'd7, "RETRY_LIMIT"},
      '{A_CKPT_RATE, 32'h0000_FFFF, 32'd1024, "CKPT_RATE"},
      '{A_BLOCK_SELECT, 32'h0000_7FFF, 32'd0, "BLOCK_SELECT"}
  };

  localparam int BASE_COUNT = 7;
  logic [31:0] base_values[BASE_COUNT] = '{
      32'h0000_0000,
      32'h0008_0000,
      32'h0010_0000,
      32'h0010_8000,
      32'h0010_8200,
      32'h0010_8400,
      32'h0020_0000
  };

  logic clk = 1'b0;
  logic rst_n;
  logic core_rst_n;

  // APB port
  logic psel;
  logic penable;
  logic [11:0] paddr;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;

  // Configuration outputs
  logic [FRAME_ID_W:0] reg_frame_budget;
  logic [FRAME_ID_W:0] reg_frame_high;
  logic [FRAME_ID_W+LINE_W:0] reg_line_budget;
  logic [FRAME_ID_W+LINE_W:0] reg_line_high;
  logic [BLK_W:0] reg_gc_low;
  logic [BLK_W:0] reg_gc_high;
  logic [BLK_W:0] reg_gc_reserve;
  logic [15:0] reg_wear_delta;
  logic reg_wear_enable;
  logic reg_gc_enable;
  logic reg_gc_policy;
  logic [15:0] reg_min_run;
  logic [NCMD_RETRY_W-1:0] reg_retry_limit;
  logic [15:0] reg_ckpt_rate;
  logic [DRAM_ADDR_W-13:0] reg_base[BASE_COUNT];
  logic [BLOCK_ID_W-1:0] reg_query_block;

  // Status inputs
  logic [FRAME_ID_W:0] dir_dirty_frames;
  logic [FRAME_ID_W+LINE_W:0] dir_dirty_lines;
  logic [BLOCK_ID_W:0] blk_free_blocks;
  logic map_ready;
  logic hst_open;
  logic pwr_stop;
  logic flush_ack;
  logic [VCOUNT_W-1:0] map_query_vcount;
  logic [3:0] blk_query_state;
  logic [11:0] blk_query_ecount;

  // Error log lanes in source order
  logic [LANES-1:0] lane_valid;
  logic [ERR_CODE_W-1:0] lane_code[LANES];
  logic [ERR_INFO_W-1:0] lane_info[LANES];

  // Interrupt sources, counters and latencies
  logic blk_reserve_low;
  logic pwr_drain_done;
  logic pwr_drain_error;
  logic [2:0] pwr_rec_state;
  logic gc_vic_done_valid;
  logic pgw_gc_done_valid;
  logic pgw_evc_done_valid;
  logic pgw_evc_done_ok;
  logic hst_lat_valid;
  logic [1:0] hst_lat_path;
  logic [23:0] hst_lat_cycles;
  logic sch_lat_valid;
  logic [23:0] sch_lat_cycles;
  logic irq;

  iol_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n_in(rst_n),
      .rst_n_out(core_rst_n)
  );

  iol_regs #(
      .NUM_DIES(NUM_DIES),
      .NUM_CH(NUM_CH),
      .BLOCKS(BLOCKS),
      .PAGES(PAGES),
      .NUM_SETS(NUM_SETS),
      .MISS_ENTRIES(MISS_ENTRIES),
      .LOGICAL_FRAMES(LOGICAL_FRAMES)
  ) dut (
      .clk(clk),
      .rst_n(core_rst_n),
      .psel(psel),
      .penable(penable),
      .paddr(paddr),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .reg_frame_budget(reg_frame_budget),
      .reg_frame_high(reg_frame_high),
      .reg_line_budget(reg_line_budget),
      .reg_line_high(reg_line_high),
      .reg_gc_low(reg_gc_low),
      .reg_gc_high(reg_gc_high),
      .reg_gc_reserve(reg_gc_reserve),
      .reg_wear_delta(reg_wear_delta),
      .reg_wear_enable(reg_wear_enable),
      .reg_gc_enable(reg_gc_enable),
      .reg_gc_policy(reg_gc_policy),
      .reg_min_run(reg_min_run),
      .reg_retry_limit(reg_retry_limit),
      .reg_ckpt_rate(reg_ckpt_rate),
      .reg_base_l2p(reg_base[0]),
      .reg_base_p2l(reg_base[1]),
      .reg_base_cache(reg_base[2]),
      .reg_base_staging(reg_base[3]),
      .reg_base_journal(reg_base[4]),
      .reg_base_poison(reg_base[5]),
      .reg_base_seq(reg_base[6]),
      .dir_dirty_frames(dir_dirty_frames),
      .dir_dirty_lines(dir_dirty_lines),
      .blk_free_blocks(blk_free_blocks),
      .map_ready(map_ready),
      .hst_open(hst_open),
      .pwr_stop(pwr_stop),
      .flush_ack(flush_ack),
      .reg_query_block(reg_query_block),
      .map_query_vcount(map_query_vcount),
      .blk_query_state(blk_query_state),
      .blk_query_ecount(blk_query_ecount),
      .hst_err_valid(lane_valid[0]),
      .hst_err_code(lane_code[0]),
      .hst_err_info(lane_info[0]),
      .mis_err_valid(lane_valid[1]),
      .mis_err_code(lane_code[1]),
      .mis_err_info(lane_info[1]),
      .sch_err_valid(lane_valid[2]),
      .sch_err_code(lane_code[2]),
      .sch_err_info(lane_info[2]),
      .pgw_err_valid(lane_valid[3]),
      .pgw_err_code(lane_code[3]),
      .pgw_err_info(lane_info[3]),
      .blk_err_valid(lane_valid[4]),
      .blk_err_code(lane_code[4]),
      .blk_err_info(lane_info[4]),
      .map_err_valid(lane_valid[5]),
      .map_err_code(lane_code[5]),
      .map_err_info(lane_info[5]),
      .drm_rd_err_valid(lane_valid[DRAM_RD_LANE]),
      .drm_rd_err_info(lane_info[DRAM_RD_LANE]),
      .drm_wr_err_valid(lane_valid[DRAM_WR_LANE]),
      .drm_wr_err_info(lane_info[DRAM_WR_LANE]),
      .pwr_err_valid(lane_valid[POWER_LANE]),
      .pwr_err_code(lane_code[POWER_LANE]),
      .pwr_err_info(lane_info[POWER_LANE]),
      .blk_reserve_low(blk_reserve_low),
      .pwr_drain_done(pwr_drain_done),
      .pwr_drain_error(pwr_drain_error),
      .pwr_rec_state(pwr_rec_state),
      .gc_vic_done_valid(gc_vic_done_valid),
      .pgw_gc_done_valid(pgw_gc_done_valid),
      .pgw_evc_done_valid(pgw_evc_done_valid),
      .pgw_evc_done_ok(pgw_evc_done_ok),
      .hst_lat_valid(hst_lat_valid),
      .hst_lat_path(hst_lat_path),
      .hst_lat_cycles(hst_lat_cycles),
      .sch_lat_valid(sch_lat_valid),
      .sch_lat_cycles(sch_lat_cycles),
      .irq(irq)
  );

  int seed;
  int cycles;
  int cycle = 0;
  int errors = 0;
  int checks = 0;
  int max_errors;
  string only;
  int cases_run = 0;

  // Report a mismatch
  function automatic void fail(input string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
    if (errors >= max_errors) $fatal(1, "FAIL tb_iol_regs: too many errors");
  endfunction

  function automatic void expect_equal(input logic [31:0] seen, input logic [31:0] want,
                                       input string what);
    checks++;
    if (seen !== want) fail($sformatf("%s: %08h, expected %08h", what, seen, want));
  endfunction

  // Clock
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  logic [31:0] m_rw[logic [11:0]];
  logic [39:0] m_log[$];
  logic [7:0] m_irq_status;
  logic m_freeze;
  logic m_flush_prev;
  logic [2:0] m_rec_prev;
  logic [31:0] m_rec_cycles;
  logic [31:0] m_gc_blocks;
  logic [31:0] m_gc_frames;
  logic [31:0] m_host_frames;
  logic [31:0] m_live_bins[4][16];
  logic [31:0] m_snap_bins[4][16];
  logic [23:0] m_live_max[4];
  logic [23:0] m_snap_max[4];

  // Model statistics
  int n_pushed = 0;
  int n_dropped = 0;
  int n_popped = 0;
  int n_reads = 0;
  int n_writes = 0;
  int n_errors_seen = 0;
  int n_waited = 0;
  int n_resets = 0;
  int n_full_cycles = 0;
  int n_multi_lane = 0;

  function automatic void model_reset();
    for (int i = 0; i < RW_COUNT; i++) m_rw[rw_fields[i].addr] = rw_fields[i].reset;
    m_log.delete();
    m_irq_status = '0;
    m_freeze = 1'b0;
    m_flush_prev = 1'b0;
    m_rec_prev = 3'd0;
    m_rec_cycles = '0;
    m_gc_blocks = '0;
    m_gc_frames = '0;
    m_host_frames = '0;
    for (int p = 0; p < 4; p++) begin
      m_live_max[p] = '0;
      m_snap_max[p] = '0;
      for (int b = 0; b < 16; b++) begin
        m_live_bins[p][b] = '0;
        m_snap_bins[p][b] = '0;
      end
    end
  endfunction

  function automatic int hist_bin(input logic [23:0] latency);
    int bin = 0;
    while (bin < 15 && latency >= (24'd16 << bin)) bin++;
    return bin;
  endfunction

  function automatic logic [31:0] byte_mask(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // Value of an address as the specification defines it, and whether it answers PSLVERR
  function automatic void model_read(input logic [11:0] address, output logic [31:0] value,
                                     output bit error);
    logic [11:0] a = {address[11:2], 2'b00};
    value = '0;
    error = 1'b0;
    if (m_rw.exists(a)) begin
      value = m_rw[a];
      return;
    end
    if (a >= A_BASE_L2P && a <= A_BASE_SEQ) begin
      value = base_values[(int'(a)-int'(A_BASE_L2P))/4];
      return;
    end
    case (a)
      A_ID: value = ID_VALUE;
      A_VERSION: value = VERSION_VALUE;
      A_STATUS: value = {28'd0, flush_ack, pwr_stop, map_ready, hst_open};
      A_IRQ_STATUS: value = {24'd0, m_irq_status};
      A_DIRTY_FRAMES: value = 32'(dir_dirty_frames);
      A_DIRTY_LINES: value = 32'(dir_dirty_lines);
      A_FREE_BLOCKS: value = 32'(blk_free_blocks);
      A_LOGICAL_FRAMES: value = 32'(LOGICAL_FRAMES);
      A_GEOMETRY:
      value = 32'(NUM_DIES) | (32'(NUM_CH) << 8) | (32'($clog2(BLOCKS)) << 16) |
          (32'($clog2(PAGES)) << 24);
      A_CACHE_GEOMETRY: value = 32'($clog2(NUM_SETS)) | (32'd16 << 8) | (32'(MISS_ENTRIES) << 16);
      A_BLOCK_INFO:
      value = 32'(map_query_vcount) | (32'(blk_query_state) << 16) | (32'(blk_query_ecount) << 20);
      A_RECOVERY_STATUS: value = 32'(pwr_rec_state);
      A_RECOVERY_CYCLES: value = m_rec_cycles;
      A_GC_BLOCKS: value = m_gc_blocks;
      A_GC_FRAMES: value = m_gc_frames;
      A_HOST_FRAMES: value = m_host_frames;
      A_ERRLOG_STATUS: value = 32'(m_log.size()) | (32'(m_irq_status[IRQ_OVERFLOW]) << 8);
      A_ERRLOG_ENTRY: value = m_log.size() != 0 ? 32'(m_log[0][39:32]) : 32'd0;
      A_ERRLOG_INFO: value = m_log.size() != 0 ? m_log[0][31:0] : 32'd0;
      A_ERRLOG_POP: value = '0;
      A_HIST_CTRL: value = {30'd0, m_freeze, 1'b0};
      default: begin
        if (a >= A_HIST_MAX && a < A_HIST_MAX + 16)
          value = 32'(m_snap_max[(int'(a)-int'(A_HIST_MAX))/4]);
        else if (a >= A_HIST_BASE && a < A_HIST_BASE + 256)
          value = m_snap_bins[(int'(a)-int'(A_HIST_BASE))/64][(int'(a)-int'(A_HIST_BASE))/4%16];
        else if (a < A_HIST_CTRL || a > A_HIST_END) error = 1'b1;
      end
    endcase
  endfunction

  // One clock edge of the model, with the write that completes at this edge
  function automatic void model_step(input bit commit, input logic [11:0] address,
                                     input logic [31:0] data, input logic [3:0] strb);
    logic [11:0] a = {address[11:2], 2'b00};
    logic [31:0] mask = byte_mask(strb);
    logic [7:0] events = '0;
    logic [7:0] clear = '0;
    int room = LOG_DEPTH - m_log.size();
    bit had_entries = m_log.size() != 0;
    int arrivals = 0;

    // Pop the oldest entry; the room freed counts from the next edge
    if (commit && a == A_ERRLOG_POP && had_entries) begin
      void'(m_log.pop_front());
      n_popped++;
    end

    // Take lanes in source order while the log has room
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_valid[lane]) begin
        logic [3:0] source;
        logic [3:0] code;
        source = lane == DRAM_WR_LANE ? 4'd7 : (lane == POWER_LANE ? 4'd8 : 4'(lane + 1));
        code = (lane == DRAM_RD_LANE || lane == DRAM_WR_LANE) ? 4'(CODE_DRAM_RESP) :
            lane_code[lane];
        arrivals++;
        if (arrivals <= room) begin
          m_log.push_back({source, code, lane_info[lane]});
          n_pushed++;
        end else begin
          events[IRQ_OVERFLOW] = 1'b1;
          n_dropped++;
        end
        if (code == 4'(CODE_UNCORRECTABLE)) events[IRQ_UNCORRECTABLE] = 1'b1;
        if (code == 4'(CODE_PROGRAM_FAIL)) events[IRQ_BLOCK_RETIRED] = 1'b1;
      end
    end
    if (arrivals > 1) n_multi_lane++;
    if (arrivals > room) n_full_cycles++;

    // Other events
    events[IRQ_DRAIN_DONE] = pwr_drain_done;
    events[IRQ_POWER_ERROR] = (pwr_drain_done && pwr_drain_error) ||
        (pwr_rec_state == 3'd4 && m_rec_prev != 3'd4);
    events[IRQ_FLUSH_DONE] = flush_ack && !m_flush_prev;
    if (commit && a == A_IRQ_STATUS) clear = data[7:0] & mask[7:0] & EVENT_BITS;
    m_irq_status = ((m_irq_status & ~clear) | events) & EVENT_BITS;
    m_irq_status[IRQ_ERRLOG] = had_entries;
    m_irq_status[IRQ_RESERVE] = blk_reserve_low;
    m_flush_prev = flush_ack;

    // Recovery time
    if (pwr_rec_state == 3'd1) begin
      if (m_rec_prev != 3'd1) m_rec_cycles = 32'd1;
      else if (m_rec_cycles != 32'hFFFF_FFFF) m_rec_cycles++;
    end
    m_rec_prev = pwr_rec_state;

    // Counters
    if (gc_vic_done_valid) m_gc_blocks++;
    if (pgw_gc_done_valid) m_gc_frames++;
    if (pgw_evc_done_valid && pgw_evc_done_ok) m_host_frames++;

    // Latencies, counted at once; the stimulus keeps them away from snapshots
    if (!m_freeze) begin
      if (hst_lat_valid) hist_count(int'(hst_lat_path), hst_lat_cycles);
      if (sch_lat_valid) hist_count(3, sch_lat_cycles);
    end

    // Register writes
    if (commit) begin
      if (m_rw.exists(a)) begin
        logic [31:0] field = mask;
        for (int i = 0; i < RW_COUNT; i++) if (rw_fields[i].addr == a) field &= rw_fields[i].mask;
        m_rw[a] = (m_rw[a] & ~field) | (data & field);
      end
      if (a == A_HIST_CTRL && strb[0]) begin
        if (data[0]) begin
          m_snap_bins = m_live_bins;
          m_snap_max  = m_live_max;
          for (int p = 0; p < 4; p++) begin
            m_live_max[p] = '0;
            for (int b = 0; b < 16; b++) m_live_bins[p][b] = '0;
          end
        end
        m_freeze = data[1];
      end
    end
  endfunction

  function automatic void hist_count(input int path, input logic [23:0] latency);
    int bin = hist_bin(latency);
    if (m_live_bins[path][bin] != 32'hFFFF_FFFF) m_live_bins[path][bin]++;
    if (latency > m_live_max[path]) m_live_max[path] = latency;
  endfunction

  // ---------------------------------------------------------------------------
  // Monitor: checks the port against the model at every edge, then steps the model
  // ---------------------------------------------------------------------------

  bit apb_captured = 1'b0;
  logic [31:0] apb_value;
  bit apb_error;

  always @(posedge clk) begin
    bit commit;
    cycle++;
    commit = 1'b0;
    if (!core_rst_n) begin
      // A reset low from time zero reaches the flops only at the first edge
      checks++;
      if (pready && cycle > 1) fail("pready high while the block is in reset");
      model_reset();
      apb_captured = 1'b0;
    end else begin
      check_outputs();

      // Access completes in its first cycle once the setup was seen, else after one wait
      if (psel && !penable) begin
        model_read(paddr, apb_value, apb_error);
        apb_captured = 1'b1;
        if (pslverr) fail("pslverr in the setup phase");
      end else if (psel && penable) begin
        checks++;
        if (apb_captured) begin
          if (!pready) begin
            fail($sformatf("pready low in an access to %03h whose setup was seen", paddr));
          end else begin
            commit = pwrite;
            if (pwrite) n_writes++;
            else n_reads++;
            if (!pwrite && prdata !== apb_value)
              fail($sformatf("read of %03h returned %08h, expected %08h", paddr, prdata, apb_value
                   ));
            if (pslverr !== apb_error)
              fail($sformatf(
                   "%s of %03h: pslverr %b, expected %b",
                   pwrite ? "write" : "read",
                   paddr,
                   pslverr,
                   apb_error
                   ));
            if (apb_error) n_errors_seen++;
          end
          apb_captured = 1'b0;
        end else begin
          if (pready)
            fail($sformatf("pready high in the first access cycle to %03h after reset", paddr));
          if (pslverr) fail("pslverr in a wait cycle");
          model_read(paddr, apb_value, apb_error);
          apb_captured = 1'b1;
          n_waited++;
        end
      end else begin
        if (pslverr) fail("pslverr outside the access phase");
      end
      model_step(commit, paddr, pwdata, pstrb);
    end
  end

  // Compare the outputs with the model before the edge
  function automatic void check_outputs();
    checks++;
    if (irq !== |(m_irq_status & m_rw[A_IRQ_ENABLE][7:0]))
      fail($sformatf(
           "irq %b with IRQ_STATUS %02h and IRQ_ENABLE %02h",
           irq,
           m_irq_status,
           m_rw[A_IRQ_ENABLE][7:0]
           ));
    if ({reg_wear_enable, reg_gc_policy, reg_gc_enable} !== m_rw[A_CTRL][2:0])
      fail("CTRL outputs differ from the register");
    if (32'(reg_frame_budget) !== m_rw[A_FRAME_BUDGET]) fail("reg_frame_budget");
    if (32'(reg_frame_high) !== m_rw[A_FRAME_HIGH]) fail("reg_frame_high");
    if (32'(reg_line_budget) !== m_rw[A_LINE_BUDGET]) fail("reg_line_budget");
    if (32'(reg_line_high) !== m_rw[A_LINE_HIGH]) fail("reg_line_high");
    if (32'(reg_gc_low) !== m_rw[A_GC_LOW]) fail("reg_gc_low");
    if (32'(reg_gc_high) !== m_rw[A_GC_HIGH]) fail("reg_gc_high");
    if (32'(reg_gc_reserve) !== m_rw[A_GC_RESERVE]) fail("reg_gc_reserve");
    if (32'(reg_wear_delta) !== m_rw[A_WEAR_DELTA]) fail("reg_wear_delta");
    if (32'(reg_min_run) !== m_rw[A_MIN_RUN]) fail("reg_min_run");
    if (32'(reg_retry_limit) !== m_rw[A_RETRY_LIMIT]) fail("reg_retry_limit");
    if (32'(reg_ckpt_rate) !== m_rw[A_CKPT_RATE]) fail("reg_ckpt_rate");
    if (32'(reg_query_block) !== m_rw[A_BLOCK_SELECT]) fail("reg_query_block");
    for (int i = 0; i < BASE_COUNT; i++)
    if (32'(reg_base[i]) !== base_values[i])
      fail($sformatf("region base %0d drives %08h, expected %08h", i, reg_base[i], base_values[i]));
  endfunction

  // ---------------------------------------------------------------------------
  // APB master: transfers run back to back while queued
  // ---------------------------------------------------------------------------

  typedef struct {
    int id;
    bit write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
    logic [31:0] rdata;
    bit error;
    int waits;
    int live_waits;
  } transfer_t;

  typedef enum {
    BUS_IDLE,
    BUS_SETUP,
    BUS_ACCESS
  } bus_t;

  transfer_t queued[$];
  transfer_t current;
  transfer_t finished[int];
  bus_t bus = BUS_IDLE;
  int next_id = 0;
  int done_id = 0;
  event transfer_done;
  int stuck_cycles = 0;

  always @(negedge clk) begin
    if (bus == BUS_SETUP) begin
      penable <= 1'b1;
      bus = BUS_ACCESS;
    end else if (bus == BUS_IDLE) begin
      if (queued.size() != 0) begin
        current = queued.pop_front();
        psel <= 1'b1;
        penable <= 1'b0;
        pwrite <= current.write;
        paddr <= current.addr;
        pwdata <= current.write ? current.data : $urandom();
        pstrb <= current.write ? current.strb : 4'd0;
        pprot <= 3'($urandom());
        bus = BUS_SETUP;
      end else begin
        psel <= 1'b0;
        penable <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (bus == BUS_ACCESS) begin
      if (pready) begin
        current.rdata = prdata;
        current.error = pslverr;
        finished[current.id] = current;
        done_id = current.id;
        ->transfer_done;
        bus = BUS_IDLE;
        stuck_cycles = 0;
      end else begin
        current.waits++;
        if (core_rst_n) current.live_waits++;
        if (++stuck_cycles > WATCHDOG_CYCLES)
          $fatal(1, "FAIL tb_iol_regs: APB access to %03h never completed", current.addr);
      end
    end
  end

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output transfer_t result);
    transfer_t request;
    request.id = ++next_id;
    request.write = write;
    request.addr = addr;
    request.data = data;
    request.strb = strb;
    request.waits = 0;
    request.live_waits = 0;
    queued.push_back(request);
    while (done_id < request.id) @(transfer_done);
    result = finished[request.id];
    finished.delete(request.id);
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    transfer_t result;
    apb(1'b0, addr, '0, 4'h0, result);
    data = result.rdata;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF);
    transfer_t result;
    apb(1'b1, addr, data, strb, result);
  endtask

  // Read and compare with a value worked out by the test
  task automatic read_expect(input logic [11:0] addr, input logic [31:0] want, input string what);
    logic [31:0] value;
    apb_read(addr, value);
    expect_equal(value, want, what);
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus of the other units
  // ---------------------------------------------------------------------------

  bit random_lanes = 1'b0;
  bit random_status = 1'b0;
  bit random_latency = 1'b0;
  // Lane valid rate in thousandths
  int lane_rate = 5;

  function automatic void clear_lanes();
    lane_valid = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      lane_code[lane] = '0;
      lane_info[lane] = '0;
    end
  endfunction

  function automatic logic [3:0] random_code(input int lane);
    if (lane == POWER_LANE) return $urandom_range(0, 3) != 0 ? 4'd3 : 4'($urandom_range(1, 8));
    return 4'($urandom_range(1, 8));
  endfunction

  always @(negedge clk) begin
    bit drain_done;
    if (random_lanes) begin
      for (int lane = 0; lane < LANES; lane++) begin
        lane_valid[lane] <= $urandom_range(0, 999) < lane_rate;
        lane_code[lane]  <= random_code(lane);
        lane_info[lane]  <= $urandom();
      end
    end
    if (random_status) begin
      if ($urandom_range(0, 99) < 3) flush_ack <= !flush_ack;
      if ($urandom_range(0, 99) < 2) map_ready <= !map_ready;
      if ($urandom_range(0, 99) < 2) hst_open <= !hst_open;
      if ($urandom_range(0, 99) < 1) pwr_stop <= !pwr_stop;
      if ($urandom_range(0, 99) < 3) blk_reserve_low <= !blk_reserve_low;
      if ($urandom_range(0, 199) == 0) pwr_rec_state <= 3'($urandom_range(0, 4));
      dir_dirty_frames <= (FRAME_ID_W + 1)'($urandom());
      dir_dirty_lines  <= (FRAME_ID_W + LINE_W + 1)'($urandom());
      blk_free_blocks  <= (BLOCK_ID_W + 1)'($urandom());
      map_query_vcount <= (VCOUNT_W)'($urandom());
      blk_query_state  <= (4)'($urandom());
      blk_query_ecount <= (12)'($urandom());
      drain_done = $urandom_range(0, 99) < 2;
      pwr_drain_done <= drain_done;
      pwr_drain_error <= drain_done && $urandom_range(0, 2) == 0;
      gc_vic_done_valid <= $urandom_range(0, 9) == 0;
      pgw_gc_done_valid <= $urandom_range(0, 3) == 0;
      pgw_evc_done_valid <= $urandom_range(0, 3) == 0;
      pgw_evc_done_ok <= $urandom_range(0, 7) != 0;
    end
    if (random_latency) begin
      hst_lat_valid  <= $urandom_range(0, 2) != 0;
      hst_lat_path   <= 2'($urandom_range(0, 2));
      hst_lat_cycles <= random_latency_value();
      sch_lat_valid  <= $urandom_range(0, 3) == 0;
      sch_lat_cycles <= random_latency_value();
    end else begin
      hst_lat_valid <= 1'b0;
      sch_lat_valid <= 1'b0;
    end
  end

  function automatic logic [23:0] random_latency_value();
    int shift = $urandom_range(0, 24);
    return 24'(($urandom() & ((33'd1 << shift) - 1)));
  endfunction

  // Drive one cycle of lanes at the next falling edge
  task automatic pulse_lanes(input logic [LANES-1:0] valid, input logic [3:0] code[LANES],
                             input logic [31:0] info[LANES]);
    @(negedge clk);
    for (int lane = 0; lane < LANES; lane++) begin
      lane_valid[lane] = valid[lane];
      lane_code[lane]  = code[lane];
      lane_info[lane]  = info[lane];
    end
    @(negedge clk);
    clear_lanes();
  endtask

  // ---------------------------------------------------------------------------
  // Reset: rst_n passes the two-flop synchronizer as at the top level
  // ---------------------------------------------------------------------------

  task automatic assert_reset(input int low_cycles);
    @(negedge clk);
    rst_n = 1'b0;
    n_resets++;
    repeat (low_cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Edges from the release of rst_n to the first edge the block sees out of reset
  task automatic wait_block_live();
    while (!core_rst_n) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------

  logic [ 3:0] codes[LANES];
  logic [31:0] infos[LANES];

  function automatic void set_lane(input int lane, input int code, input logic [31:0] info);
    codes[lane] = 4'(code);
    infos[lane] = info;
  endfunction

  // Read ID, CTRL and VERSION with the setup in the first cycle out of reset: no wait state
  task automatic first_cycle_reads();
    transfer_t result;
    assert_reset(3);
    @(posedge clk);
    @(posedge clk);
    apb(1'b0, A_ID, '0, 4'h0, result);
    expect_equal(result.rdata, ID_VALUE, "ID read set up in the first cycle out of reset");
    expect_equal(32'(result.waits), 0, "wait states of the first access out of reset");
    apb(1'b0, A_CTRL, '0, 4'h0, result);
    expect_equal(result.rdata, 32'd1, "CTRL read right after");
    expect_equal(32'(result.waits), 0, "wait states of the CTRL read");
    apb(1'b0, A_VERSION, '0, 4'h0, result);
    expect_equal(result.rdata, VERSION_VALUE, "VERSION read right after");
    expect_equal(32'(result.waits), 0, "wait states of the VERSION read");
  endtask

  // Read with the setup in the last cycle of reset: one wait state, then the value
  task automatic reset_setup_reads();
    transfer_t result;
    assert_reset(3);
    @(posedge clk);
    apb(1'b0, A_ID, '0, 4'h0, result);
    expect_equal(result.rdata, ID_VALUE, "ID read set up while the block was in reset");
    expect_equal(32'(result.live_waits), 1, "wait states after reset of an access set up in reset");
    assert_reset(2);
    @(posedge clk);
    apb(1'b0, A_CTRL, '0, 4'h0, result);
    expect_equal(result.rdata, 32'd1, "CTRL read set up while the block was in reset");
    expect_equal(32'(result.live_waits), 1, "wait states of the CTRL read");
    assert_reset(4);
    @(posedge clk);
    apb(1'b0, A_VERSION, '0, 4'h0, result);
    expect_equal(result.rdata, VERSION_VALUE, "VERSION read set up while the block was in reset");
    expect_equal(32'(result.live_waits), 1, "wait states of the VERSION read");

    // Setup long before the release: the access waits through reset, then once more
    @(negedge clk);
    rst_n = 1'b0;
    n_resets++;
    fork
      apb(1'b0, A_ID, '0, 4'h0, result);
      begin
        repeat (6) @(negedge clk);
        rst_n = 1'b1;
      end
    join
    expect_equal(result.rdata, ID_VALUE, "ID read waiting through reset");
    expect_equal(32'(result.live_waits), 1, "wait states after reset of a read waiting through it");
  endtask

  // A write set up in reset acts once, in its completing cycle, with its own data
  task automatic reset_setup_write();
    transfer_t result;
    assert_reset(3);
    @(posedge clk);
    apb(1'b1, A_CTRL, 32'h0000_0006, 4'hF, result);
    expect_equal(32'(result.live_waits), 1, "wait states of a write set up in reset");
    expect_equal(32'(result.error), 0, "pslverr of a write set up in reset");
    read_expect(A_CTRL, 32'h6, "CTRL after a write set up in reset");
    checks++;
    if (reg_gc_enable || !reg_gc_policy || !reg_wear_enable)
      fail("CTRL outputs after a write set up in reset");
    apb_write(A_CTRL, 32'h1);
  endtask

  // A pop that meets the wait state removes exactly one entry
  task automatic pop_after_reset();
    transfer_t result;
    logic [31:0] value;
    for (int lane = 0; lane < LANES; lane++) set_lane(lane, 2, 32'h5000_0000 + lane);
    assert_reset(3);
    @(posedge clk);

    // Setup in reset, wait cycle in the first cycle out of reset, with four lanes arriving then
    fork
      apb(1'b1, A_ERRLOG_POP, 32'h0, 4'hF, result);
      begin
        @(negedge clk);
        pulse_lanes(9'b1_0100_0101, codes, infos);
      end
    join
    expect_equal(32'(result.live_waits), 1, "wait states of the pop set up in reset");
    apb_read(A_ERRLOG_STATUS, value);
    expect_equal(value, 32'd3, "entries after a wait-stated pop of four");
    read_expect(A_ERRLOG_ENTRY, {24'd0, 4'd3, 4'd2}, "oldest entry after the pop");
    read_expect(A_ERRLOG_INFO, 32'h5000_0002, "oldest information word after the pop");
    empty_log();
  endtask

  // Every read-write register keeps only its field bits
  task automatic reserved_bits();
    logic [31:0] value;
    foreach (rw_fields[i]) begin
      logic [11:0] a = rw_fields[i].addr;
      apb_write(a, 32'hFFFF_FFFF);
      read_expect(a, rw_fields[i].mask, {rw_fields[i].name, " after writing FFFFFFFFh"});
      apb_write(a, ~rw_fields[i].mask);
      read_expect(a, 32'd0, {rw_fields[i].name, " after writing its reserved bits only"});
      apb_write(a, 32'hA5A5_A5A5);
      read_expect(a, 32'hA5A5_A5A5 & rw_fields[i].mask, {rw_fields[i].name, " after A5A5A5A5h"});
      apb_write(a, 32'h0000_0000, 4'b0001);
      read_expect(a, 32'hA5A5_A500 & rw_fields[i].mask, {rw_fields[i].name, " after a byte write"});
      apb_write(a, rw_fields[i].reset);
      read_expect(a, rw_fields[i].reset, {rw_fields[i].name, " restored"});
    end

    // HIST_CTRL keeps bit 1, and bit 0 reads zero
    apb_write(A_HIST_CTRL, 32'hFFFF_FFFE);
    read_expect(A_HIST_CTRL, 32'h2, "HIST_CTRL after writing FFFFFFFEh");
    apb_write(A_HIST_CTRL, 32'hFFFF_FFFD);
    read_expect(A_HIST_CTRL, 32'h0, "HIST_CTRL after writing its reserved bits only");

  endtask

  // MIN_RUN of 70,000 keeps its low 16 bits
  task automatic min_run_field();
    apb_write(A_MIN_RUN, 32'd70000);
    read_expect(A_MIN_RUN, 32'h0000_1170, "MIN_RUN after writing 70,000");
    @(posedge clk);
    expect_equal(32'(reg_min_run), 32'd4464, "reg_min_run after writing 70,000");
    apb_write(A_MIN_RUN, 32'd3000);
  endtask

  // Region bases read their reset values whatever is written
  task automatic bases_read_only();
    transfer_t result;
    for (int i = 0; i < BASE_COUNT; i++) begin
      logic [11:0] a = A_BASE_L2P + 12'(4 * i);
      apb(1'b1, a, 32'hFFFF_FFFF, 4'hF, result);
      expect_equal(32'(result.error), 0, $sformatf("pslverr of a write to base %03h", a));
      read_expect(a, base_values[i], $sformatf("base %03h after writing FFFFFFFFh", a));
      apb(1'b1, a, 32'h0012_3456, 4'b0101, result);
      read_expect(a, base_values[i], $sformatf("base %03h after a strobed write", a));
      checks++;
      if (32'(reg_base[i]) !== base_values[i]) fail($sformatf("base output %0d changed", i));
    end
  endtask

  // Pop and read until the log is empty, as the model says
  task automatic empty_log();
    logic [31:0] value;
    apb_read(A_ERRLOG_STATUS, value);
    while (value[4:0] != 0) begin
      apb_write(A_ERRLOG_POP, $urandom());
      apb_read(A_ERRLOG_STATUS, value);
    end
  endtask

  // A full log drops entries in source order, with overflow from the first drop
  task automatic full_log();
    logic [31:0] value;
    empty_log();
    apb_write(A_IRQ_STATUS, 32'hFF);

    // Fill 15 entries, three lanes a cycle
    for (int lane = 0; lane < LANES; lane++) set_lane(lane, 5, 32'h1000_0000 + lane);
    pulse_lanes(9'b0_0000_0111, codes, infos);
    pulse_lanes(9'b0_0011_1000, codes, infos);
    pulse_lanes(9'b0_1100_0001, codes, infos);
    pulse_lanes(9'b1_0000_0011, codes, infos);
    pulse_lanes(9'b0_0001_0101, codes, infos);
    repeat (2) @(posedge clk);
    read_expect(A_ERRLOG_STATUS, 32'd15, "ERRLOG_STATUS with 15 entries");
    read_expect(A_IRQ_STATUS, 32'h01, "IRQ_STATUS with 15 entries and no drop");

    // Four lanes meet one free place: the lowest source enters, three are dropped
    for (int lane = 0; lane < LANES; lane++) set_lane(lane, 4, 32'h2000_0000 + lane);
    set_lane(POWER_LANE, CODE_PROGRAM_FAIL, 32'h2000_0008);
    set_lane(3, CODE_UNCORRECTABLE, 32'h2000_0003);
    apb_write(A_IRQ_ENABLE, 32'h02);
    @(negedge clk);
    checks++;
    if (irq) fail("overflow set before any entry was dropped");
    pulse_lanes(9'b1_0100_1010, codes, infos);
    checks++;
    if (!irq) fail("overflow not set by the first dropped entry");
    apb_write(A_IRQ_ENABLE, 32'h00);
    read_expect(A_ERRLOG_STATUS, 32'h110, "ERRLOG_STATUS full with overflow");
    read_expect(A_IRQ_STATUS, 32'h4B,
                "IRQ_STATUS after drops of code 3 and code 1 entries from a full log");

    // A pop frees room only from the next cycle
    apb_write(A_IRQ_STATUS, 32'hFF);
    for (int lane = 0; lane < LANES; lane++) set_lane(lane, 6, 32'h3000_0000 + lane);
    fork
      apb_write(A_ERRLOG_POP, 32'h0);
      begin
        @(negedge clk);
        pulse_lanes(9'b0_0000_0001, codes, infos);
      end
    join
    read_expect(A_ERRLOG_STATUS, 32'h10F, "entry arriving with the pop of a full log is dropped");
    pulse_lanes(9'b0_0000_0100, codes, infos);
    repeat (2) @(posedge clk);
    read_expect(A_ERRLOG_STATUS, 32'h110, "entry arriving after the pop enters");

    // Sixteen pops empty the log; the model checks every entry read on the way
    for (int i = 0; i < LOG_DEPTH; i++) begin
      apb_read(A_ERRLOG_ENTRY, value);
      apb_read(A_ERRLOG_INFO, value);
      apb_write(A_ERRLOG_POP, 32'h0);
    end
    read_expect(A_ERRLOG_STATUS, 32'h100, "ERRLOG_STATUS after sixteen pops");
    read_expect(A_ERRLOG_ENTRY, 32'h0, "ERRLOG_ENTRY of the empty log");
    read_expect(A_ERRLOG_INFO, 32'h0, "ERRLOG_INFO of the empty log");
    apb_write(A_ERRLOG_POP, 32'h0);
    read_expect(A_ERRLOG_STATUS, 32'h100, "pop of the empty log");
    apb_write(A_IRQ_STATUS, 32'h02);
    read_expect(A_ERRLOG_STATUS, 32'h0, "overflow cleared through IRQ_STATUS bit 1");
    read_expect(A_IRQ_STATUS, 32'h0, "IRQ_STATUS of the empty log");
  endtask

  // Both DRAM lanes and the power lane in one cycle
  task automatic dram_and_power_lanes();
    logic [31:0] value;
    empty_log();
    apb_write(A_IRQ_STATUS, 32'hFF);
    clear_lanes();
    set_lane(DRAM_RD_LANE, 0, 32'hCAFE_0001);
    set_lane(DRAM_WR_LANE, 0, 32'hCAFE_0002);
    set_lane(POWER_LANE, CODE_PROGRAM_FAIL, 32'h0123_4560);
    set_lane(4, 4, 32'h0000_0044);
    pulse_lanes(9'b1_1101_0000, codes, infos);
    repeat (2) @(posedge clk);
    read_expect(A_ERRLOG_STATUS, 32'd4, "entries after four lanes in one cycle");
    read_expect(A_IRQ_STATUS, 32'h09, "IRQ_STATUS after a power-lane program failure");
    read_expect(A_ERRLOG_ENTRY, 32'h54, "block manager entry first");
    apb_write(A_ERRLOG_POP, 32'h0);
    read_expect(A_ERRLOG_ENTRY, 32'h79, "DRAM read lane entry second");
    read_expect(A_ERRLOG_INFO, 32'hCAFE_0001, "DRAM read lane information word");
    apb_write(A_ERRLOG_POP, 32'h0);
    read_expect(A_ERRLOG_ENTRY, 32'h79, "DRAM write lane entry third");
    read_expect(A_ERRLOG_INFO, 32'hCAFE_0002, "DRAM write lane information word");
    apb_write(A_ERRLOG_POP, 32'h0);
    read_expect(A_ERRLOG_ENTRY, 32'h83, "power-loss unit entry last");
    read_expect(A_ERRLOG_INFO, 32'h0123_4560, "power-loss unit information word");
    apb_write(A_ERRLOG_POP, 32'h0);
    apb_write(A_IRQ_STATUS, 32'h08);
    apb_read(A_IRQ_STATUS, value);
    expect_equal(value & 32'h08, 32'h0, "BLOCK_RETIRED cleared");
  endtask

  // STATUS bit 3 and FLUSH_DONE follow flush_ack
  task automatic flush_ack_status();
    @(negedge clk);
    flush_ack = 1'b0;
    apb_write(A_IRQ_STATUS, 32'hFF);
    read_expect(A_STATUS, {28'd0, 1'b0, pwr_stop, map_ready, hst_open}, "STATUS, flush_ack low");
    read_expect(A_IRQ_STATUS, 32'h0, "IRQ_STATUS before flush_ack");
    @(negedge clk);
    flush_ack = 1'b1;
    repeat (2) @(posedge clk);
    read_expect(A_STATUS, {28'd0, 1'b1, pwr_stop, map_ready, hst_open}, "STATUS, flush_ack high");
    read_expect(A_IRQ_STATUS, 32'h80, "FLUSH_DONE after flush_ack rose");
    apb_write(A_IRQ_STATUS, 32'h80);
    repeat (3) @(posedge clk);
    read_expect(A_IRQ_STATUS, 32'h0, "FLUSH_DONE stays clear while flush_ack stays high");
    @(negedge clk);
    flush_ack = 1'b0;
    repeat (2) @(posedge clk);
    read_expect(A_STATUS, {28'd0, 1'b0, pwr_stop, map_ready, hst_open},
                "STATUS after flush_ack fell");
    read_expect(A_IRQ_STATUS, 32'h0, "no FLUSH_DONE when flush_ack falls");
    @(negedge clk);
    flush_ack = 1'b1;
    repeat (2) @(posedge clk);
    read_expect(A_IRQ_STATUS, 32'h80, "FLUSH_DONE after flush_ack rose again");
    @(negedge clk);
    flush_ack = 1'b0;
    apb_write(A_IRQ_STATUS, 32'h80);
  endtask

  // Histogram bins and maxima against the model, with a quiet time before each snapshot
  task automatic histograms();
    logic [31:0] value;
    apb_write(A_HIST_CTRL, 32'h1);
    random_latency = 1'b1;
    repeat (3000) @(posedge clk);
    random_latency = 1'b0;
    repeat (10) @(posedge clk);
    apb_write(A_HIST_CTRL, 32'h1);
    for (int a = int'(A_HIST_MAX); a < int'(A_HIST_MAX) + 16; a += 4) apb_read(12'(a), value);
    for (int a = int'(A_HIST_BASE); a < int'(A_HIST_BASE) + 256; a += 4) apb_read(12'(a), value);
    checks++;
    if (m_snap_bins[0][0] == 0 || m_snap_bins[3][15] == 0 || m_snap_max[2] == 0)
      fail("latency stimulus left a path or bin unused");

    // Nothing counts while frozen
    apb_write(A_HIST_CTRL, 32'h2);
    random_latency = 1'b1;
    repeat (500) @(posedge clk);
    random_latency = 1'b0;
    repeat (10) @(posedge clk);
    apb_write(A_HIST_CTRL, 32'h3);
    for (int a = int'(A_HIST_BASE); a < int'(A_HIST_BASE) + 256; a += 16) apb_read(12'(a), value);
    read_expect(A_HIST_MAX + 4, 32'h0, "read-miss maximum after a frozen interval");
    apb_write(A_HIST_CTRL, 32'h0);
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic with resets in mid-traffic
  // ---------------------------------------------------------------------------

  function automatic logic [11:0] random_address();
    int pick = $urandom_range(0, 99);
    if (pick < 25) return rw_fields[$urandom_range(0, RW_COUNT-1)].addr;
    if (pick < 40) return A_ERRLOG_STATUS + 12'(4 * $urandom_range(0, 3));
    if (pick < 50) return A_IRQ_STATUS;
    if (pick < 55) return A_BASE_L2P + 12'(4 * $urandom_range(0, BASE_COUNT - 1));
    if (pick < 62) return A_HIST_CTRL + 12'(4 * $urandom_range(0, 511));
    if (pick < 66) return 12'($urandom_range(0, 4095)) & 12'hFFC;
    if (pick < 70) return 12'($urandom_range(0, 4095));
    return 12'(4 * $urandom_range(0, 50));
  endfunction

  task automatic random_traffic(input int length);
    int stop = cycle + length;
    int next_reset = cycle + $urandom_range(500, 4000);
    random_lanes  = 1'b1;
    random_status = 1'b1;
    fork
      begin
        while (cycle < stop) begin
          transfer_t result;
          logic [11:0] a = random_address();
          bit write = $urandom_range(0, 99) < 45;
          logic [31:0] data = $urandom_range(0, 3) == 0 ? 32'hFFFF_FFFF : $urandom();
          logic [3:0] strb = $urandom_range(0, 2) == 0 ? 4'($urandom()) : 4'hF;
          if (a == A_HIST_CTRL) data[0] = 1'b0;
          if (write && $urandom_range(0, 3) == 0) a = A_ERRLOG_POP;
          apb(write, a, data, strb, result);
          if ($urandom_range(0, 2) == 0) repeat ($urandom_range(1, 4)) @(posedge clk);
        end
      end
      begin
        while (cycle < stop) begin
          @(posedge clk);
          if (cycle % 50000 == 0)
            $display(
                "tb_iol_regs: cycle %0d, %0d entries logged, %0d dropped, %0d resets",
                cycle,
                n_pushed,
                n_dropped,
                n_resets
            );
          if (cycle % 2000 == 0) begin
            int pick = $urandom_range(0, 3);
            lane_rate = pick == 0 ? 200 : (pick == 1 ? 30 : $urandom_range(1, 10));
          end
          if (cycle >= next_reset) begin
            assert_reset($urandom_range(1, 8));
            next_reset = cycle + $urandom_range(500, 4000);
          end
        end
      end
    join
    random_lanes  = 1'b0;
    random_status = 1'b0;
    @(negedge clk);
    clear_lanes();
  endtask

  // Run one case from a fresh reset and report its errors
  task automatic run_case(input string name, input string title);
    int errors_before = errors;
    if (only != "" && only != name) return;
    cases_run++;
    $display("tb_iol_regs: %s", title);
    assert_reset(3);
    wait_block_live();
    repeat (4) @(posedge clk);
    case (name)
      "first_cycle_reads": first_cycle_reads();
      "reset_setup_reads": reset_setup_reads();
      "reset_setup_write": reset_setup_write();
      "pop_after_reset": pop_after_reset();
      "reserved_bits": reserved_bits();
      "min_run_field": min_run_field();
      "bases_read_only": bases_read_only();
      "full_log": full_log();
      "dram_power_lanes": dram_and_power_lanes();
      "flush_ack_status": flush_ack_status();
      "histograms": histograms();
      "random": random_traffic(cycles);
      default: fail($sformatf("no case named %s", name));
    endcase
    $display("tb_iol_regs: case %s %s", name, errors == errors_before ? "passed" : $sformatf
             ("failed with %0d errors", errors - errors_before));
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 100000;
    if (!$value$plusargs("max_errors=%d", max_errors)) max_errors = 20;
    if (!$value$plusargs("only=%s", only)) only = "";
    process::self().srandom(seed);
    $display("tb_iol_regs: seed %0d, %0d random cycles", seed, cycles);

    // Give the synchronizer a falling edge whatever the initial state
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    paddr = '0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    clear_lanes();
    dir_dirty_frames = '0;
    dir_dirty_lines = '0;
    blk_free_blocks = '0;
    map_ready = 1'b0;
    hst_open = 1'b0;
    pwr_stop = 1'b0;
    flush_ack = 1'b0;
    map_query_vcount = '0;
    blk_query_state = '0;
    blk_query_ecount = '0;
    blk_reserve_low = 1'b0;
    pwr_drain_done = 1'b0;
    pwr_drain_error = 1'b0;
    pwr_rec_state = 3'd0;
    gc_vic_done_valid = 1'b0;
    pgw_gc_done_valid = 1'b0;
    pgw_evc_done_valid = 1'b0;
    pgw_evc_done_ok = 1'b0;
    hst_lat_valid = 1'b0;
    hst_lat_path = '0;
    hst_lat_cycles = '0;
    sch_lat_valid = 1'b0;
    sch_lat_cycles = '0;
    model_reset();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    wait_block_live();
    repeat (4) @(posedge clk);

    run_case("first_cycle_reads", "reads set up in the first cycle out of reset");
    run_case("reset_setup_reads", "reads set up while the block is in reset");
    run_case("reset_setup_write", "write set up while the block is in reset");
    run_case("pop_after_reset", "wait-stated pop with entries arriving in its wait cycle");
    run_case("reserved_bits", "field and reserved bits of every read-write register");
    run_case("min_run_field", "MIN_RUN of 70,000");
    run_case("bases_read_only", "region bases are read-only");
    run_case("full_log", "full log, drops in one cycle, and sixteen pops");
    run_case("dram_power_lanes", "DRAM error responses on both lanes and power-loss failures");
    run_case("flush_ack_status", "STATUS bit 3 and FLUSH_DONE from flush_ack");
    run_case("histograms", "latency histograms");
    run_case("random", $sformatf("random traffic for %0d cycles with resets", cycles));

    // Every stimulus class must have been exercised
    checks++;
    if (cases_run == 0) fail($sformatf("no case named %s", only));
    if (only == "" && (n_dropped == 0 || n_popped < 100 || n_full_cycles == 0 ||
        n_multi_lane < 100 || n_resets < 10 || n_waited < 10 || n_errors_seen == 0 ||
        n_writes < 1000 || n_reads < 1000))
      fail("a stimulus class was never exercised");
    $display("tb_iol_regs: %0d reads, %0d writes, %0d PSLVERR, %0d wait cycles, %0d resets",
             n_reads, n_writes, n_errors_seen, n_waited, n_resets);
    $display("tb_iol_regs: %0d entries logged, %0d dropped, %0d popped, %0d cycles with drops",
             n_pushed, n_dropped, n_popped, n_full_cycles);
    if (errors == 0) $display("PASS tb_iol_regs: %0d checks", checks);
    else $fatal(1, "FAIL tb_iol_regs: %0d errors", errors);
    $finish;
  end

endmodule
