// Garbage collector unit test

module tb_iol_gc;

  `include "iol_defs.vh"
  `include "iol_nand.vh"

  parameter int NUM_DIES = 4;
  parameter int PAGES = 4;
  parameter int VICTIMS = 4;
  parameter int PAIRS = 4;
  parameter int FRAMES = 32;
  parameter int LOGICAL_FRAMES = 8192;

  localparam int BASE_W = DRAM_ADDR_W - 12;
  localparam int WATCHDOG = 20000;
  localparam int BLOCKS_PER_DIE = 6;
  localparam logic [BASE_W-1:0] P2L_BASE = 22'h00_0200;
  localparam logic [LINE_MASK_W-1:0] ALL_LINES = '1;

  // Frame kinds set up in a victim
  localparam int K_EMPTY = 0;
  localparam int K_STALE = 1;
  localparam int K_RANGE = 2;
  localparam int K_UNMAPPED = 3;
  localparam int K_NAND = 4;
  localparam int K_CLEAN_FULL = 5;
  localparam int K_CLEAN_PART = 6;
  localparam int K_MERGE = 7;
  localparam int K_FULL_DIRTY = 8;
  localparam int K_BUSY = 9;
  localparam int K_UNCORR = 10;
  localparam int K_BAD_CRC = 11;
  localparam int K_RESIDENT_UNCORR = 12;
  localparam int KINDS = 13;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  // DUT ports
  logic reg_gc_enable;
  logic reg_gc_policy;
  logic [BASE_W-1:0] reg_base_p2l;
  logic pwr_stop;
  logic [NUM_DIES-1:0] blk_gc_need;
  logic gc_vic_valid;
  logic blk_gc_vic_ready;
  logic [DIE_W-1:0] gc_vic_die;
  logic gc_vic_policy;
  logic blk_gc_vic_rsp_valid;
  logic blk_gc_vic_rsp_ok;
  logic [PFA_W-1:0] blk_gc_vic_rsp_pfa;
  logic gc_vic_done_valid;
  logic [PFA_W-1:0] gc_vic_done_pfa;
  logic gc_dmq_valid;
  logic drm_gc_dmq_ready;
  logic gc_dmq_write;
  logic [DRAM_ADDR_W-1:0] gc_dmq_addr;
  logic [DLEN_W-1:0] gc_dmq_len;
  logic [TAG_W-1:0] gc_dmq_tag;
  logic gc_dmw_valid;
  logic drm_gc_dmw_ready;
  logic [DATA_W-1:0] gc_dmw_data;
  logic [STRB_W-1:0] gc_dmw_strb;
  logic gc_dmw_last;
  logic drm_gc_dmr_valid;
  logic [DATA_W-1:0] drm_gc_dmr_data;
  logic drm_gc_dmr_last;
  logic [TAG_W-1:0] drm_gc_dmr_tag;
  logic drm_gc_dmb_valid;
  logic [TAG_W-1:0] drm_gc_dmb_tag;
  logic gc_map_valid;
  logic map_gc_ready;
  logic [MOP_W-1:0] gc_map_code;
  logic [LFN_W-1:0] gc_map_lfn;
  logic [PFA_W-1:0] gc_map_pfa;
  logic [PFA_W-1:0] gc_map_old;
  logic gc_map_mapped;
  logic [SEQ_W-1:0] gc_map_seq;
  logic [TAG_W-1:0] gc_map_tag;
  logic map_gc_rsp_valid;
  logic [TAG_W-1:0] map_gc_rsp_tag;
  logic map_gc_rsp_mapped;
  logic [PFA_W-1:0] map_gc_rsp_pfa;
  logic map_gc_rsp_ok;
  logic gc_dop_valid;
  logic gc_dop_ready;
  logic [DOP_W-1:0] gc_dop_code;
  logic [LFN_W-1:0] gc_dop_lfn;
  logic [WAY_W-1:0] gc_dop_way;
  logic [LINE_MASK_W-1:0] gc_dop_mask;
  logic [LINE_MASK_W-1:0] gc_dop_mask2;
  logic [DFLAG_W-1:0] gc_dop_flags;
  logic dir_gc_rsp_valid;
  logic [DRSP_W-1:0] dir_gc_rsp_code;
  logic [WAY_W-1:0] dir_gc_rsp_way;
  logic [LFN_W-1:0] dir_gc_rsp_lfn;
  logic [LINE_MASK_W-1:0] dir_gc_rsp_vmask;
  logic [LINE_MASK_W-1:0] dir_gc_rsp_dmask;
  logic [WFLAG_W-1:0] dir_gc_rsp_flags;
  logic gc_job_valid;
  logic pgw_gc_job_ready;
  logic [LFN_W-1:0] gc_job_lfn;
  logic [WAY_W-1:0] gc_job_way;
  logic [LINE_MASK_W-1:0] gc_job_vmask;
  logic gc_job_clean;
  logic gc_job_poison;
  logic gc_job_src_valid;
  logic [PFA_W-1:0] gc_job_src_pfa;
  logic gc_job_seq_valid;
  logic [SEQ_W-1:0] gc_job_seq;
  logic [DIE_W-1:0] gc_job_die;
  logic pgw_gc_done_valid;
  logic [LFN_W-1:0] pgw_gc_done_lfn;
  logic pgw_gc_done_ok;
  logic gc_nrd_valid;
  logic sch_gc_nrd_ready;
  logic [PFA_W-1:0] gc_nrd_pfa;
  logic [FRAMES_PER_PAIR-1:0] gc_nrd_fmask;
  logic gc_nrd_host;
  logic [NTAG_W-1:0] gc_nrd_tag;
  logic sch_gc_rd_valid;
  logic gc_rd_ready;
  logic [DATA_W-1:0] sch_gc_rd_data;
  logic sch_gc_rd_last;
  logic [NRD_USER_W-1:0] sch_gc_rd_user;

  iol_gc #(
      .NUM_DIES(NUM_DIES),
      .PAGES(PAGES),
      .LOGICAL_FRAMES(LOGICAL_FRAMES),
      .VICTIMS(VICTIMS),
      .PAIRS(PAIRS),
      .FRAMES(FRAMES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .reg_gc_enable(reg_gc_enable),
      .reg_gc_policy(reg_gc_policy),
      .reg_base_p2l(reg_base_p2l),
      .pwr_stop(pwr_stop),
      .blk_gc_need(blk_gc_need),
      .blk_gc_room({NUM_DIES{1'b1}}),
      .blk_gc_slot({NUM_DIES{1'b1}}),
      .gc_vic_valid(gc_vic_valid),
      .blk_gc_vic_ready(blk_gc_vic_ready),
      .gc_vic_die(gc_vic_die),
      .gc_vic_policy(gc_vic_policy),
      .blk_gc_vic_rsp_valid(blk_gc_vic_rsp_valid),
      .blk_gc_vic_rsp_ok(blk_gc_vic_rsp_ok),
      .blk_gc_vic_rsp_pfa(blk_gc_vic_rsp_pfa),
      .gc_vic_done_valid(gc_vic_done_valid),
      .gc_vic_done_pfa(gc_vic_done_pfa),
      .gc_dmq_valid(gc_dmq_valid),
      .drm_gc_dmq_ready(drm_gc_dmq_ready),
      .gc_dmq_write(gc_dmq_write),
      .gc_dmq_addr(gc_dmq_addr),
      .gc_dmq_len(gc_dmq_len),
      .gc_dmq_tag(gc_dmq_tag),
      .gc_dmw_valid(gc_dmw_valid),
      .drm_gc_dmw_ready(drm_gc_dmw_ready),
      .gc_dmw_data(gc_dmw_data),
      .gc_dmw_strb(gc_dmw_strb),
      .gc_dmw_last(gc_dmw_last),
      .drm_gc_dmr_valid(drm_gc_dmr_valid),
      .drm_gc_dmr_data(drm_gc_dmr_data),
      .drm_gc_dmr_last(drm_gc_dmr_last),
      .drm_gc_dmr_tag(drm_gc_dmr_tag),
      .drm_gc_dmb_valid(drm_gc_dmb_valid),
      .drm_gc_dmb_tag(drm_gc_dmb_tag),
      .gc_map_valid(gc_map_valid),
      .map_gc_ready(map_gc_ready),
      .gc_map_code(gc_map_code),
      .gc_map_lfn(gc_map_lfn),
      .gc_map_pfa(gc_map_pfa),
      .gc_map_old(gc_map_old),
      .gc_map_mapped(gc_map_mapped),
      .gc_map_seq(gc_map_seq),
      .gc_map_tag(gc_map_tag),
      .map_gc_rsp_valid(map_gc_rsp_valid),
      .map_gc_rsp_tag(map_gc_rsp_tag),
      .map_gc_rsp_mapped(map_gc_rsp_mapped),
      .map_gc_rsp_pfa(map_gc_rsp_pfa),
      .map_gc_rsp_ok(map_gc_rsp_ok),
      .gc_dop_valid(gc_dop_valid),
      .gc_dop_ready(gc_dop_ready),
      .gc_dop_code(gc_dop_code),
      .gc_dop_lfn(gc_dop_lfn),
      .gc_dop_way(gc_dop_way),
      .gc_dop_mask(gc_dop_mask),
      .gc_dop_mask2(gc_dop_mask2),
      .gc_dop_flags(gc_dop_flags),
      .dir_gc_rsp_valid(dir_gc_rsp_valid),
      .dir_gc_rsp_code(dir_gc_rsp_code),
      .dir_gc_rsp_way(dir_gc_rsp_way),
      .dir_gc_rsp_lfn(dir_gc_rsp_lfn),
      .dir_gc_rsp_vmask(dir_gc_rsp_vmask),
      .dir_gc_rsp_dmask(dir_gc_rsp_dmask),
      .dir_gc_rsp_flags(dir_gc_rsp_flags),
      .gc_job_valid(gc_job_valid),
      .pgw_gc_job_ready(pgw_gc_job_ready),
      .gc_job_lfn(gc_job_lfn),
      .gc_job_way(gc_job_way),
      .gc_job_vmask(gc_job_vmask),
      .gc_job_clean(gc_job_clean),
      .gc_job_poison(gc_job_poison),
      .gc_job_src_valid(gc_job_src_valid),
      .gc_job_src_pfa(gc_job_src_pfa),
      .gc_job_seq_valid(gc_job_seq_valid),
      .gc_job_seq(gc_job_seq),
      .gc_job_die(gc_job_die),
      .pgw_gc_done_valid(pgw_gc_done_valid),
      .pgw_gc_done_lfn(pgw_gc_done_lfn),
      .pgw_gc_done_ok(pgw_gc_done_ok),
      .gc_nrd_valid(gc_nrd_valid),
      .sch_gc_nrd_ready(sch_gc_nrd_ready),
      .gc_nrd_pfa(gc_nrd_pfa),
      .gc_nrd_fmask(gc_nrd_fmask),
      .gc_nrd_host(gc_nrd_host),
      .gc_nrd_tag(gc_nrd_tag),
      .sch_gc_rd_valid(sch_gc_rd_valid),
      .gc_rd_ready(gc_rd_ready),
      .sch_gc_rd_data(sch_gc_rd_data),
      .sch_gc_rd_last(sch_gc_rd_last),
      .sch_gc_rd_user(sch_gc_rd_user)
  );

  // Bookkeeping
  int errors = 0;
  int checks = 0;
  longint unsigned cycle = 0;
  longint unsigned last_progress = 0;
  int seed = 1;
  int load_percent = 100;

  task automatic fail(input string what);
    errors++;
    $display("FAIL: %s (cycle %0d)", what, cycle);
    if (errors > 20) $fatal(1, "FAIL tb_iol_gc: too many errors");
  endtask

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) fail(what);
  endtask

  function automatic bit chance(input int percent);
    return ($urandom % 100) < percent;
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // Reference state: mapping, NAND spare beats, P2L beats, reader counts
  bit l2p_mapped[int];
  int unsigned l2p_pfa[int];
  int unsigned nand_lfn[int];
  longint unsigned nand_seq[int];
  bit nand_uncorr[int];
  bit nand_bad_crc[int];
  logic [DATA_W-1:0] p2l_beat[int];
  int readers[int];
  int next_dest_pfa = 0;

  function automatic int block_of(input int unsigned pfa);
    return int'(pfa >> PFA_BLK_LSB);
  endfunction

  // Reference directory, one entry per resident LFN
  typedef struct {
    logic [WAY_W-1:0] way;
    logic [LINE_MASK_W-1:0] vmask;
    logic [LINE_MASK_W-1:0] dmask;
    logic [WFLAG_W-1:0] flags;
    bit gc_cleaning;
  } dir_entry_t;
  dir_entry_t dir[int];

  // Frames of the victims and what the collector must do with each
  int frame_kind[int];
  int frame_src[int];
  bit frame_disturbed[int];
  int frame_jobs[int];
  bit frame_left[int];
  bit frame_done[int];
  bit frame_pinned_job[int];
  bit frame_fill_pending[int];
  bit frame_clean_job[int];
  logic [LINE_MASK_W-1:0] frame_job_vmask[int];
  int kind_count[KINDS];
  int stale_resident = 0;
  int dropped_pins = 0;

  // Victims handed out per die
  int unsigned victims_left[int][$];
  bit victim_open[int];
  int victims_done = 0;
  int victims_total = 0;
  int next_lfn = 16;

  function automatic int unsigned pfa_of(input int die, input int blk, input int page,
                                         input int slot);
    return (die << PFA_DIE_LSB) | (blk << PFA_BLK_LSB) | (page << PFA_PAGE_LSB) | slot;
  endfunction

  // Fill one victim block with frames of every kind
  task automatic build_victim(input int die, input int blk);
    int unsigned pfa;
    int kind;
    int lfn;
    logic [DATA_W-1:0] beat;
    for (int page = 0; page < PAGES; page++) begin
      beat = '0;
      for (int slot = 0; slot < FRAMES_PER_PAIR; slot++) begin
        pfa  = pfa_of(die, blk, page, slot);
        kind = $urandom % KINDS;
        lfn  = next_lfn++;
        kind_count[kind]++;
        case (kind)
          K_EMPTY: beat[slot*32+:32] = $urandom % LOGICAL_FRAMES;
          K_RANGE: beat[slot*32+:32] = LOGICAL_FRAMES + ($urandom % 1000);
          K_UNMAPPED: beat[slot*32+:32] = lfn;
          K_STALE: begin
            beat[slot*32+:32] = lfn;
            l2p_mapped[lfn] = 1'b1;
            l2p_pfa[lfn] = pfa_of(die, BLOCKS_PER_DIE + 1, page, slot);
          end
          default: begin
            beat[slot*32+:32] = lfn;
            l2p_mapped[lfn] = 1'b1;
            l2p_pfa[lfn] = pfa;
            nand_lfn[pfa] = lfn;
            nand_seq[pfa] = {$urandom, $urandom};
            nand_uncorr[pfa] = (kind == K_UNCORR) || (kind == K_RESIDENT_UNCORR);
            nand_bad_crc[pfa] = kind == K_BAD_CRC;
            frame_kind[lfn] = kind;
            frame_src[lfn] = pfa;
            frame_disturbed[lfn] = 1'b0;
            frame_jobs[lfn] = 0;
            frame_left[lfn] = 1'b0;
            frame_done[lfn] = 1'b0;
            if (kind >= K_CLEAN_FULL && kind <= K_BUSY || kind == K_RESIDENT_UNCORR) begin
              dir_entry_t entry;
              entry.way = $urandom;
              entry.vmask = ALL_LINES;
              entry.dmask = '0;
              entry.flags = '0;
              entry.gc_cleaning = 1'b0;
              case (kind)
                K_CLEAN_PART: entry.vmask = {$urandom, $urandom} | 64'h1;
                K_MERGE, K_RESIDENT_UNCORR: begin
                  entry.vmask = {$urandom, $urandom} & ~64'h1;
                  entry.dmask = entry.vmask & {$urandom, $urandom};
                  entry.dmask[40] = 1'b1;
                  entry.vmask[40] = 1'b1;
                end
                K_FULL_DIRTY: entry.dmask = ALL_LINES;
                K_BUSY: begin
                  entry.dmask = 64'h10;
                  frame_fill_pending[lfn] = $urandom % 2;
                  entry.flags[frame_fill_pending[lfn]?WFLAG_FILLQ : WFLAG_CLEANING] = 1'b1;
                end
                default: ;
              endcase
              if (chance(20)) entry.flags[WFLAG_POISON] = 1'b1;
              dir[lfn] = entry;
            end
          end
        endcase
      end
      p2l_beat[(die<<(DIE_W+BLK_W+PAGE_W-DIE_W))|(blk<<PAGE_W)|page] = beat;
    end
    victims_left[die].push_back(pfa_of(die, blk, 0, 0));
    victims_total++;
  endtask

  // Independent CRC-32C of a packet, bit by bit
  function automatic logic [31:0] crc32c_packet(input logic [DATA_W-1:0] beats[PACKET_BEATS]);
    logic [31:0] crc = 32'hFFFF_FFFF;
    for (int b = 0; b < PACKET_BEATS; b++) begin
      for (int i = 0; i < DATA_W; i++) begin
        logic bit_in = beats[b][i];
        if (crc[0] ^ bit_in) crc = (crc >> 1) ^ 32'h82F6_3B78;
        else crc = crc >> 1;
      end
    end
    return ~crc;
  endfunction

  // Block manager: victims and their release
  int vic_rsp_delay = -1;
  bit vic_rsp_ok_next;
  int unsigned vic_rsp_pfa_next;

  always @(posedge clk) begin
    if (!rst_n) begin
      blk_gc_vic_rsp_valid <= 1'b0;
      blk_gc_vic_ready <= 1'b0;
      vic_rsp_delay = -1;
    end else begin
      blk_gc_vic_rsp_valid <= 1'b0;
      blk_gc_vic_ready <= chance(60);
      for (int d = 0; d < NUM_DIES; d++) blk_gc_need[d] <= victims_left[d].size() != 0;
      if (gc_vic_valid && blk_gc_vic_ready) begin
        check(gc_vic_policy == reg_gc_policy, "victim request carries the policy register");
        check(gc_vic_die < NUM_DIES, "victim request names a die");
        vic_rsp_ok_next = victims_left[gc_vic_die].size() != 0 && chance(80);
        if (vic_rsp_ok_next) vic_rsp_pfa_next = victims_left[gc_vic_die].pop_front();
        vic_rsp_delay = 2;
      end
      if (vic_rsp_delay == 0) begin
        blk_gc_vic_rsp_valid <= 1'b1;
        blk_gc_vic_rsp_ok <= vic_rsp_ok_next;
        blk_gc_vic_rsp_pfa <= vic_rsp_ok_next ? vic_rsp_pfa_next : $urandom;
        if (vic_rsp_ok_next) begin
          victim_open[block_of(vic_rsp_pfa_next)] = 1'b1;
          last_progress = cycle;
        end
      end
      if (vic_rsp_delay >= 0) vic_rsp_delay--;
      if (gc_vic_done_valid) begin
        automatic int victim = block_of(gc_vic_done_pfa);
        check(victim_open.exists(victim) && victim_open[victim], "released victim was handed out");
        victim_open[victim] = 1'b0;
        victims_done++;
        last_progress = cycle;
        // Nothing may still map into the victim, and no reader may remain
        foreach (l2p_mapped[lfn]) begin
          if (l2p_mapped[lfn] && block_of(l2p_pfa[lfn]) == victim) begin
            fail($sformatf("victim %0h released while LFN %0d still maps into it", victim, lfn));
          end
        end
        check(!readers.exists(victim) || readers[victim] == 0,
              "victim released with a reader count");
      end
    end
  end

  // DRAM: P2L beats in request order
  typedef struct {
    longint unsigned due;
    logic [TAG_W-1:0] tag;
    int pair;
  } dram_read_t;
  dram_read_t dram_queue[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      drm_gc_dmr_valid <= 1'b0;
      drm_gc_dmq_ready <= 1'b0;
      dram_queue.delete();
    end else begin
      drm_gc_dmr_valid <= 1'b0;
      drm_gc_dmq_ready <= chance(70);
      if (gc_dmq_valid && drm_gc_dmq_ready) begin
        automatic dram_read_t read;
        automatic longint unsigned offset = gc_dmq_addr - {reg_base_p2l, 12'd0};
        check(!gc_dmq_write && gc_dmq_len == 0, "P2L request is a one-beat read");
        check(offset[4:0] == 0, "P2L request is beat aligned");
        read.pair = int'(offset >> 5);
        read.tag  = gc_dmq_tag;
        read.due  = cycle + 20 + ($urandom % 100);
        check(p2l_beat.exists(read.pair), "P2L read of a victim page pair");
        dram_queue.push_back(read);
      end
      if (dram_queue.size() != 0 && dram_queue[0].due <= cycle) begin
        automatic dram_read_t read = dram_queue.pop_front();
        drm_gc_dmr_valid <= 1'b1;
        drm_gc_dmr_data  <= p2l_beat.exists(read.pair) ? p2l_beat[read.pair] : '0;
        drm_gc_dmr_last  <= 1'b1;
        drm_gc_dmr_tag   <= read.tag;
      end
    end
  end

  // Mapping: in-order responses, reader counts per block
  typedef struct {
    longint unsigned due;
    logic [MOP_W-1:0] code;
    int lfn;
    int unsigned pfa;
    logic [TAG_W-1:0] tag;
  } map_op_t;
  map_op_t map_queue[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      map_gc_rsp_valid <= 1'b0;
      map_gc_ready <= 1'b0;
      map_queue.delete();
    end else begin
      map_gc_rsp_valid <= 1'b0;
      map_gc_ready <= chance(70) && map_queue.size() < 3;
      if (gc_map_valid && map_gc_ready) begin
        automatic map_op_t op;
        op.code = gc_map_code;
        op.lfn  = gc_map_lfn;
        op.pfa  = gc_map_pfa;
        op.tag  = gc_map_tag;
        op.due  = cycle + 2 + (chance(30) ? $urandom % 60 : 0);
        check(op.code == MOP_LOOKUP_READ || op.code == MOP_LOOKUP || op.code == MOP_RELEASE,
              "mapping operation is a lookup or a release");
        check(op.code != MOP_LOOKUP_READ || op.lfn < LOGICAL_FRAMES, "lookup of an LFN in range");
        map_queue.push_back(op);
      end
      if (map_queue.size() != 0 && map_queue[0].due <= cycle) begin
        automatic map_op_t op = map_queue.pop_front();
        automatic bit mapped = l2p_mapped.exists(op.lfn) && l2p_mapped[op.lfn];
        map_gc_rsp_valid <= 1'b1;
        map_gc_rsp_tag <= op.tag;
        map_gc_rsp_ok <= 1'b1;
        map_gc_rsp_mapped <= (op.code == MOP_RELEASE) ? 1'b0 : mapped;
        map_gc_rsp_pfa <= mapped ? l2p_pfa[op.lfn] : $urandom;
        if (op.code == MOP_LOOKUP_READ && mapped) readers[block_of(l2p_pfa[op.lfn])]++;
        if (op.code == MOP_RELEASE) begin
          automatic int blk = block_of(op.pfa);
          check(readers.exists(blk) && readers[blk] > 0, "release of a raised reader count");
          if (readers.exists(blk)) readers[blk]--;
        end
      end
    end
  end

  // Directory: responses exactly three cycles after the handshake
  typedef struct {
    logic valid;
    logic [DRSP_W-1:0] code;
    logic [WAY_W-1:0] way;
    logic [LINE_MASK_W-1:0] vmask;
    logic [LINE_MASK_W-1:0] dmask;
    logic [WFLAG_W-1:0] flags;
  } dir_rsp_t;
  dir_rsp_t dir_pipe[2];

  function automatic bit busy_flags(input logic [WFLAG_W-1:0] flags);
    logic [WFLAG_W-1:0] masked = flags;
    masked[WFLAG_POISON] = 1'b0;
    return |masked;
  endfunction

  task automatic dir_operation(output dir_rsp_t rsp);
    int lfn = gc_dop_lfn;
    bit present = dir.exists(lfn);
    rsp.valid = 1'b1;
    rsp.code  = DRSP_DONE;
    rsp.way   = present ? dir[lfn].way : '0;
    rsp.vmask = present ? dir[lfn].vmask : '0;
    rsp.dmask = present ? dir[lfn].dmask : '0;
    rsp.flags = present ? dir[lfn].flags : '0;
    check(gc_dop_mask == '0 && gc_dop_mask2 == '0, "collector sends no masks");
    if (chance(5) && gc_dop_code != DOP_CLEAN_START) begin
      rsp.code = DRSP_REFUSED;
      return;
    end
    case (gc_dop_code)
      DOP_PROBE: begin
        check(gc_dop_flags[DFLAG_PIN], "probe asks for a pin");
        if (!present) rsp.code = DRSP_ABSENT;
        else if (dir[lfn].dmask == 0 && !busy_flags(dir[lfn].flags)) begin
          dir[lfn].flags[WFLAG_PINNED] = 1'b1;
          rsp.flags = dir[lfn].flags;
        end else if ((dir[lfn].flags[WFLAG_FILLQ] || dir[lfn].flags[WFLAG_FILLING]) && chance(30)) begin
          // The pending fill closes after this answer and makes its lines valid
          dir[lfn].flags[WFLAG_FILLQ] = 1'b0;
          dir[lfn].flags[WFLAG_FILLING] = 1'b0;
          dir[lfn].vmask = dir[lfn].vmask | dir[lfn].dmask | {$urandom, $urandom};
        end
      end
      DOP_CLEAN_START: begin
        if (!present || dir[lfn].dmask == 0) rsp.code = DRSP_ABSENT;
        else if (busy_flags(dir[lfn].flags)) rsp.code = DRSP_REFUSED;
        else begin
          dir[lfn].flags[WFLAG_CLEANING] = 1'b1;
          dir[lfn].flags[WFLAG_REDIRTY] = 1'b0;
          dir[lfn].gc_cleaning = 1'b1;
          rsp.flags = dir[lfn].flags;
        end
      end
      DOP_CLEAN_DONE: begin
        check(present && dir[lfn].gc_cleaning, "collector ends only its own cleaning");
        check(gc_dop_flags[DFLAG_KEEP_DIRTY],
              "a frame left by the collector keeps its dirty lines");
        check(present && gc_dop_way == dir[lfn].way, "clean done names the cleaned way");
        if (present) begin
          dir[lfn].flags[WFLAG_CLEANING] = 1'b0;
          dir[lfn].flags[WFLAG_REDIRTY] = 1'b0;
          dir[lfn].gc_cleaning = 1'b0;
        end
        if (frame_kind.exists(lfn)) frame_left[lfn] = 1'b1;
      end
      DOP_UNPIN: begin
        check(present && dir[lfn].flags[WFLAG_PINNED], "unpin of a pinned way");
        check(present && gc_dop_way == dir[lfn].way, "unpin names the pinned way");
        if (frame_done.exists(lfn) && frame_done[lfn]) begin
          if (present) dir[lfn].flags[WFLAG_PINNED] = 1'b0;
        end else begin
          // A frame that moved before its pin is dropped without a job
          check(frame_jobs.exists(lfn) && frame_jobs[lfn] == 0, "pin held until the copy is done");
          check(!(l2p_mapped[lfn] && l2p_pfa[lfn] == frame_src[lfn]),
                "a pinned frame is dropped only when it has moved");
          if (present) dir[lfn].flags[WFLAG_PINNED] = 1'b0;
          frame_left[lfn] = 1'b1;
          dropped_pins++;
        end
      end
      default: fail($sformatf("unexpected directory operation %0d", gc_dop_code));
    endcase
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      dir_gc_rsp_valid <= 1'b0;
      gc_dop_ready <= 1'b0;
      for (int i = 0; i < 2; i++) dir_pipe[i].valid = 1'b0;
    end else begin
      automatic dir_rsp_t rsp;
      rsp.valid = 1'b0;
      gc_dop_ready <= chance(75);
      if (gc_dop_valid && gc_dop_ready) dir_operation(rsp);
      dir_gc_rsp_valid <= dir_pipe[1].valid;
      dir_gc_rsp_code  <= dir_pipe[1].code;
      dir_gc_rsp_way   <= dir_pipe[1].way;
      dir_gc_rsp_vmask <= dir_pipe[1].vmask;
      dir_gc_rsp_dmask <= dir_pipe[1].dmask;
      dir_gc_rsp_flags <= dir_pipe[1].flags;
      dir_gc_rsp_lfn   <= '0;
      dir_pipe[1] = dir_pipe[0];
      dir_pipe[0] = rsp;
    end
  end

  // NAND: packets of the requested frames, interleaved between reads
  typedef struct {
    longint unsigned due;
    int unsigned pfa;
    logic [FRAMES_PER_PAIR-1:0] fmask;
    logic [NTAG_W-1:0] tag;
  } nand_read_t;
  nand_read_t nand_reads[$];
  logic [DATA_W-1:0] packet[PACKET_BEATS];
  int packet_beat = -1;
  int packet_read;
  int packet_frame;

  task automatic build_packet(input int unsigned pfa);
    logic [DATA_W-1:0] spare0 = '0;
    logic [DATA_W-1:0] spare1 = '0;
    logic [31:0] crc;
    spare0[SP0_LFN_LSB+:SP0_LFN_W] = nand_lfn.exists(pfa) ? nand_lfn[pfa] : 32'hFFFF_FFFF;
    spare0[SP0_SEQ_LSB+:SEQ_W] = nand_seq.exists(pfa) ? nand_seq[pfa] : '1;
    spare0[SP0_TYPE_LSB+:SP0_TYPE_W] = nand_lfn.exists(pfa) ? PTYPE_DATA : PTYPE_ERASED;
    packet[0] = spare0;
    packet[1] = spare1;
    for (int b = 2; b < PACKET_BEATS; b++) packet[b] = {8{$urandom}};
    crc = crc32c_packet(packet);
    if (nand_bad_crc.exists(pfa) && nand_bad_crc[pfa]) crc = ~crc;
    packet[1][SP1_CRC_LSB+:CRC_W] = crc;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      sch_gc_rd_valid  <= 1'b0;
      sch_gc_nrd_ready <= 1'b0;
      nand_reads.delete();
      packet_beat = -1;
    end else begin
      sch_gc_rd_valid  <= 1'b0;
      sch_gc_nrd_ready <= chance(60);
      check(gc_rd_ready, "spare beats are always taken");
      if (gc_nrd_valid && sch_gc_nrd_ready) begin
        automatic nand_read_t read;
        read.pfa   = gc_nrd_pfa;
        read.fmask = gc_nrd_fmask;
        read.tag   = gc_nrd_tag;
        read.due   = cycle + 30 + ($urandom % 300);
        check(gc_nrd_tag[NTAG_W-1-:NCLIENT_W] == NCLIENT_GC, "read tag names the collector");
        check(!gc_nrd_host, "collector reads are background reads");
        check(gc_nrd_pfa[FRAME_IDX_W-1:0] == 0 && gc_nrd_fmask != 0,
              "read covers frames of one pair");
        for (int f = 0; f < FRAMES_PER_PAIR; f++) begin
          if (gc_nrd_fmask[f]) begin
            automatic int unsigned pfa = gc_nrd_pfa | f;
            check(nand_lfn.exists(pfa), "read only frames that map into the victim");
          end
        end
        nand_reads.push_back(read);
      end

      // Start a packet of a due read, any of them
      if (packet_beat < 0 && nand_reads.size() != 0 && chance(50)) begin
        automatic int pick = $urandom % nand_reads.size();
        if (nand_reads[pick].due <= cycle) begin
          for (int f = 0; f < FRAMES_PER_PAIR; f++) begin
            if (nand_reads[pick].fmask[f] && packet_beat < 0) begin
              packet_frame = f;
              packet_read  = pick;
              build_packet(nand_reads[pick].pfa | f);
              packet_beat = 0;
            end
          end
        end
      end

      if (packet_beat >= 0 && chance(85)) begin
        automatic int unsigned pfa = nand_reads[packet_read].pfa | packet_frame;
        sch_gc_rd_valid <= 1'b1;
        sch_gc_rd_data <= packet[packet_beat];
        sch_gc_rd_last <= packet_beat == PACKET_BEATS - 1;
        sch_gc_rd_user <= '0;
        sch_gc_rd_user[NRD_TAG_LSB+:NTAG_W] <= nand_reads[packet_read].tag;
        sch_gc_rd_user[NRD_FRAME_LSB+:FRAME_IDX_W] <= packet_frame;
        sch_gc_rd_user[NRD_UNCORR_BIT] <= nand_uncorr.exists(pfa) && nand_uncorr[pfa];
        if (packet_beat == PACKET_BEATS - 1) begin
          nand_reads[packet_read].fmask[packet_frame] = 1'b0;
          if (nand_reads[packet_read].fmask == 0) nand_reads.delete(packet_read);
          packet_beat = -1;
        end else begin
          packet_beat++;
        end
      end
    end
  end

  // Page writer: jobs complete out of order, each with its CAS
  typedef struct {
    longint unsigned due;
    int lfn;
    int unsigned src;
    bit clean;
    logic [WAY_W-1:0] way;
  } job_t;
  job_t jobs[$];
  longint unsigned recent_jobs[$];
  int busy_windows = 0;

  task automatic accept_job();
    int   lfn = gc_job_lfn;
    job_t job;
    check(frame_kind.exists(lfn), "job for a frame of a victim");
    if (!frame_kind.exists(lfn)) return;
    frame_jobs[lfn]++;
    check(frame_jobs[lfn] == 1, "one job per frame");
    check(gc_job_src_valid && gc_job_src_pfa == frame_src[lfn], "job names the victim address");
    check(gc_job_die == gc_job_src_pfa[PFA_DIE_LSB+:DIE_W], "job stays on the victim's die");
    frame_clean_job[lfn]  = gc_job_clean;
    frame_pinned_job[lfn] = !gc_job_clean && gc_job_vmask != '0;
    frame_job_vmask[lfn]  = gc_job_vmask;
    if (gc_job_clean) begin
      check(dir.exists(lfn) && dir[lfn].gc_cleaning, "merge holds CLEANING");
      check(!gc_job_seq_valid, "merge takes a fresh sequence number");
      check(dir.exists(lfn) && gc_job_way == dir[lfn].way, "merge names the cleaned way");
      check(dir.exists(lfn) && gc_job_poison == dir[lfn].flags[WFLAG_POISON],
            "merge passes the way's poison flag");
      check(l2p_mapped[lfn] && l2p_pfa[lfn] == frame_src[lfn], "merge rechecked the mapping");
    end else begin
      bit seq_known = !nand_uncorr[frame_src[lfn]] && !nand_bad_crc[frame_src[lfn]];
      bit from_cache = gc_job_vmask != '0;
      check(gc_job_seq_valid == (seq_known && !from_cache),
            "only a copy from NAND alone keeps a readable source number");
      check(!gc_job_seq_valid || gc_job_seq == nand_seq[frame_src[lfn]],
            "relocation carries its source number");
      if (gc_job_vmask != '0) begin
        check(dir.exists(lfn) && dir[lfn].flags[WFLAG_PINNED], "cache copy holds a pin");
        check(l2p_mapped[lfn] && l2p_pfa[lfn] == frame_src[lfn],
              "cache copy under the source number rechecked the mapping");
        check(dir.exists(lfn) && gc_job_way == dir[lfn].way, "cache copy names the pinned way");
        check(dir.exists(lfn) && (gc_job_vmask & ~dir[lfn].vmask) == '0,
              "cache copy takes only valid lines");
        check(dir.exists(lfn) && gc_job_poison == dir[lfn].flags[WFLAG_POISON],
              "cache copy passes the way's poison flag");
      end else begin
        check(!gc_job_poison, "a copy from NAND alone reads no poison map");
        check(!(dir.exists(lfn) && dir[lfn].flags[WFLAG_PINNED]), "a copy from NAND alone holds no pin");
      end
    end
    job.lfn   = lfn;
    job.src   = gc_job_src_pfa;
    job.clean = gc_job_clean;
    job.way   = gc_job_way;
    job.due   = cycle + 20 + ($urandom % 400);
    jobs.push_back(job);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      pgw_gc_job_ready  <= 1'b0;
      pgw_gc_done_valid <= 1'b0;
      jobs.delete();
    end else begin
      pgw_gc_done_valid <= 1'b0;
      pgw_gc_job_ready  <= chance(60) && jobs.size() < 40;
      if (gc_job_valid && pgw_gc_job_ready) begin
        accept_job();
        last_progress = cycle;
        recent_jobs.push_back(cycle);
        while (recent_jobs[0] + 4096 <= cycle) void'(recent_jobs.pop_front());
        if (recent_jobs.size() > 2 * FRAMES_PER_PAIR + 1) busy_windows++;
      end
      if (jobs.size() != 0) begin
        automatic int pick = $urandom % jobs.size();
        if (jobs[pick].due <= cycle) begin
          automatic job_t job = jobs[pick];
          automatic int   blk = block_of(job.src);
          automatic bit   ok = l2p_mapped[job.lfn] && l2p_pfa[job.lfn] == job.src;
          jobs.delete(pick);
          check(readers.exists(blk) && readers[blk] > 0, "job hands over a raised reader count");
          if (readers.exists(blk)) readers[blk]--;
          if (ok) begin
            l2p_pfa[job.lfn] = pfa_of(0, BLOCKS_PER_DIE + 4, 0, 0) + next_dest_pfa++;
          end
          if (job.clean) begin
            check(ok, "a merge never loses its CAS");
            if (dir.exists(job.lfn)) begin
              if (!dir[job.lfn].flags[WFLAG_REDIRTY] && ok) dir[job.lfn].dmask = '0;
              dir[job.lfn].flags[WFLAG_CLEANING] = 1'b0;
              dir[job.lfn].flags[WFLAG_REDIRTY] = 1'b0;
              dir[job.lfn].gc_cleaning = 1'b0;
            end
          end else if (dir.exists(job.lfn) && frame_pinned_job[job.lfn]) begin
            check(dir[job.lfn].flags[WFLAG_PINNED], "pin held through the program");
          end
          frame_done[job.lfn] = 1'b1;
          pgw_gc_done_valid <= 1'b1;
          pgw_gc_done_lfn <= job.lfn;
          pgw_gc_done_ok <= ok;
          last_progress = cycle;
        end
      end
    end
  end

  // Host and evictor acting on frames of the victims
  int disturb_percent = 2;

  task automatic disturb();
    int keys[$];
    int lfn;
    foreach (frame_kind[k]) keys.push_back(k);
    if (keys.size() == 0) return;
    lfn = keys[$urandom%keys.size()];
    if (!dir.exists(lfn)) return;
    case ($urandom % 4)
      0: begin
        // Host write of one valid line
        int line = $urandom % LINES_PER_FRAME;
        if (dir[lfn].flags[WFLAG_FILLQ] || dir[lfn].flags[WFLAG_FILLING]) return;
        dir[lfn].vmask[line] = 1'b1;
        dir[lfn].dmask[line] = 1'b1;
        if (dir[lfn].flags[WFLAG_CLEANING]) dir[lfn].flags[WFLAG_REDIRTY] = 1'b1;
      end
      1: begin
        // Evictor cleans the frame to a new home, and the host dirties it again
        if (dir[lfn].dmask == 0 || dir[lfn].flags != 0) return;
        l2p_pfa[lfn]   = pfa_of(1, BLOCKS_PER_DIE + 5, 0, 0) + next_dest_pfa++;
        dir[lfn].dmask = 64'h4;
      end
      2: begin
        // Evictor cleans the frame to a new home and leaves it clean and resident
        if (dir[lfn].dmask == 0 || dir[lfn].flags != 0) return;
        l2p_pfa[lfn]   = pfa_of(1, BLOCKS_PER_DIE + 5, 0, 0) + next_dest_pfa++;
        dir[lfn].dmask = '0;
        stale_resident++;
      end
      default: begin
        // Replacement of a clean frame
        if (dir[lfn].dmask != 0 || dir[lfn].flags != 0) return;
        dir.delete(lfn);
      end
    endcase
    frame_disturbed[lfn] = 1'b1;
  endtask

  always @(posedge clk) begin
    if (rst_n && chance(disturb_percent)) disturb();
  end

  // Stop on a stall
  always @(posedge clk) begin
    if (rst_n && cycle - last_progress > WATCHDOG) begin
      $fatal(1, "FAIL tb_iol_gc: watchdog, no progress for %0d cycles", WATCHDOG);
    end
  end

  // Final checks against the reference state
  task automatic final_checks();
    int jobs_seen[KINDS];
    foreach (frame_kind[lfn]) begin
      int kind = frame_kind[lfn];
      bit moved = frame_jobs[lfn] != 0;
      check(!(l2p_mapped[lfn] && block_of(l2p_pfa[lfn]) == block_of(frame_src[lfn])), $sformatf(
            "LFN %0d left in its victim", lfn));
      if (moved) jobs_seen[kind]++;
      if (dir.exists(lfn)) begin
        check(!dir[lfn].flags[WFLAG_PINNED], $sformatf("LFN %0d still pinned", lfn));
        check(!dir[lfn].gc_cleaning, $sformatf("LFN %0d still cleaning", lfn));
      end
      if (frame_disturbed[lfn]) continue;
      check(moved, $sformatf("undisturbed LFN %0d of kind %0d was not moved", lfn, kind));
      if (!moved) continue;
      case (kind)
        K_CLEAN_FULL:
        check(frame_pinned_job[lfn] && frame_job_vmask[lfn] == ALL_LINES, $sformatf(
              "clean resident LFN %0d copied from the cache", lfn));
        K_CLEAN_PART:
        check(frame_pinned_job[lfn] && frame_job_vmask[lfn] == dir[lfn].vmask, $sformatf(
              "partly valid clean LFN %0d copied over its valid lines", lfn));
        K_BUSY:
        if (frame_fill_pending[lfn]) begin
          check(frame_clean_job[lfn] && frame_job_vmask[lfn] == dir[lfn].vmask, $sformatf(
                "LFN %0d merged once its fill closed", lfn));
        end else begin
          check(!frame_clean_job[lfn] && frame_job_vmask[lfn] == '0, $sformatf(
                "LFN %0d cleaned by another agent relocated from NAND", lfn));
        end
        K_MERGE, K_RESIDENT_UNCORR:
        check(frame_clean_job[lfn] && frame_job_vmask[lfn] == dir[lfn].vmask, $sformatf(
              "partly dirty LFN %0d merged over its valid lines", lfn));
        K_FULL_DIRTY:
        check(frame_clean_job[lfn] && frame_job_vmask[lfn] == ALL_LINES, $sformatf(
              "fully dirty LFN %0d cleaned without its NAND copy", lfn));
        default:
        check(!frame_clean_job[lfn] && frame_job_vmask[lfn] == '0, $sformatf(
              "LFN %0d of kind %0d relocated from NAND", lfn, kind));
      endcase
    end
    foreach (readers[blk])
      check(readers[blk] == 0, $sformatf("block %0h keeps a reader count", blk));
    check(victims_done == victims_total, "every victim released");
    check(busy_windows > 0, "bursts followed each other without a gap");
    $display("  %0d jobs landed with more than two page pairs in the 4,096 cycles before them",
             busy_windows);
    $display(
        "  %0d frames cleaned to a new home and left resident, %0d pins dropped after a recheck",
        stale_resident, dropped_pins);
    for (int k = K_NAND; k < KINDS; k++) begin
      $display("  kind %0d: %0d set up, %0d moved", k, kind_count[k], jobs_seen[k]);
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if ($value$plusargs("disturb=%d", disturb_percent));
    reg_gc_enable = 1'b1;
    reg_gc_policy = $urandom % 2;
    reg_base_p2l = P2L_BASE;
    pwr_stop = 1'b0;
    blk_gc_need = '0;
    rst_n = 1'b0;

    // Victims on every die, several per die
    for (int d = 0; d < NUM_DIES; d++) begin
      for (int b = 0; b < BLOCKS_PER_DIE; b++) build_victim(d, b);
    end
    $display("tb_iol_gc: %0d victims of %0d page pairs, seed %0d", victims_total, PAGES, seed);

    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // Run until every victim is released
    while (victims_done < victims_total) begin
      @(posedge clk);
      if (cycle % 20000 == 0)
        $display(
            "tb_iol_gc: cycle %0d, %0d of %0d victims released", cycle, victims_done, victims_total
        );
    end

    // Let the last unpins land
    repeat (200) @(posedge clk);
    disturb_percent = 0;
    final_checks();
    if (errors == 0) $display("PASS tb_iol_gc: %0d checks, %0d cycles", checks, cycle);
    else $fatal(1, "FAIL tb_iol_gc: %0d errors", errors);
    $finish;
  end

endmodule
