// Page writer unit test

module tb_iol_page_writer;

  `include "iol_defs.vh"
  `include "iol_nand.vh"

  localparam int NUM_DIES = 16;
  localparam int NUM_SETS = 64;
  localparam int SET_BITS = 6;
  localparam int BASE_W = DRAM_ADDR_W - 12;
  localparam logic [BASE_W-1:0] CACHE_BASE = 22'h10_0000;
  localparam logic [BASE_W-1:0] STAGING_BASE = 22'h10_8000;
  localparam logic [BASE_W-1:0] POISON_BASE = 22'h10_8400;
  localparam longint STAGING_BYTES = 64 * 32768;
  localparam int NUM_FRAMES = 512;
  localparam int PAIR_BEATS = FRAMES_PER_PAIR * PACKET_BEATS;
  localparam int WATCHDOG = 30000;
  localparam int LATENCY_LIMIT = 50000;
  localparam int RATE_DRAM_LATENCY = 40;
  localparam int RATE_PAIRS = 24;
  localparam int RATE_LIMIT = PAIR_BEATS * 11 / 10;
  localparam int HOST_DESC_LIMIT = 12;
  localparam int TOTAL_DESC = 16;
  localparam logic [SEQ_W-1:0] SEQ_START = 64'h0000_0001_2345_0000;

  // Preloaded, stale and foreign copies sit below the blocks the block manager hands out
  localparam int BLK_PRELOAD = 1;
  localparam int BLK_DECOY = 2;
  localparam int BLK_FOREIGN = 3;
  localparam int BLK_FIRST_FREE = 4;
  localparam int PAGES = 32;

  typedef logic [DATA_W-1:0] beat_t;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  // DUT ports
  logic [BASE_W-1:0] reg_base_cache;
  logic [BASE_W-1:0] reg_base_staging;
  logic [BASE_W-1:0] reg_base_poison;
  logic evc_job_poison;
  logic gc_job_poison;
  logic evc_job_valid;
  logic pgw_evc_job_ready;
  logic [LFN_W-1:0] evc_job_lfn;
  logic [WAY_W-1:0] evc_job_way;
  logic [LINE_MASK_W-1:0] evc_job_vmask;
  logic evc_job_src_valid;
  logic [PFA_W-1:0] evc_job_src_pfa;
  logic evc_job_seq_valid;
  logic [SEQ_W-1:0] evc_job_seq;
  logic [DIE_W-1:0] evc_job_die;
  logic pgw_evc_done_valid;
  logic [LFN_W-1:0] pgw_evc_done_lfn;
  logic pgw_evc_done_ok;
  logic gc_job_valid;
  logic pgw_gc_job_ready;
  logic [LFN_W-1:0] gc_job_lfn;
  logic [WAY_W-1:0] gc_job_way;
  logic [LINE_MASK_W-1:0] gc_job_vmask;
  logic gc_job_src_valid;
  logic [PFA_W-1:0] gc_job_src_pfa;
  logic gc_job_seq_valid;
  logic [SEQ_W-1:0] gc_job_seq;
  logic [DIE_W-1:0] gc_job_die;
  logic gc_job_clean;
  logic pgw_gc_done_valid;
  logic [LFN_W-1:0] pgw_gc_done_lfn;
  logic pgw_gc_done_ok;
  logic pgw_dop_valid;
  logic pgw_dop_ready;
  logic [DOP_W-1:0] pgw_dop_code;
  logic [LFN_W-1:0] pgw_dop_lfn;
  logic [WAY_W-1:0] pgw_dop_way;
  logic [LINE_MASK_W-1:0] pgw_dop_mask;
  logic [LINE_MASK_W-1:0] pgw_dop_mask2;
  logic [DFLAG_W-1:0] pgw_dop_flags;
  logic dir_pgw_rsp_valid;
  logic [DRSP_W-1:0] dir_pgw_rsp_code;
  logic [WAY_W-1:0] dir_pgw_rsp_way;
  logic [LFN_W-1:0] dir_pgw_rsp_lfn;
  logic [LINE_MASK_W-1:0] dir_pgw_rsp_vmask;
  logic [LINE_MASK_W-1:0] dir_pgw_rsp_dmask;
  logic [WFLAG_W-1:0] dir_pgw_rsp_flags;
  logic pgw_alloc_valid;
  logic blk_pgw_alloc_ready;
  logic [STREAM_W-1:0] pgw_alloc_stream;
  logic [DIE_W-1:0] pgw_alloc_die;
  logic blk_pgw_alloc_rsp_valid;
  logic blk_pgw_alloc_rsp_ok;
  logic [PFA_W-1:0] blk_pgw_alloc_rsp_pfa;
  logic pgw_pres_valid;
  logic [PFA_W-1:0] pgw_pres_pfa;
  logic pgw_pres_pass;
  logic [NUM_DIES-1:0] pgw_host_busy;
  logic pgw_map_valid;
  logic map_pgw_ready;
  logic [MOP_W-1:0] pgw_map_code;
  logic [LFN_W-1:0] pgw_map_lfn;
  logic [PFA_W-1:0] pgw_map_pfa;
  logic [PFA_W-1:0] pgw_map_old;
  logic pgw_map_mapped;
  logic [SEQ_W-1:0] pgw_map_seq;
  logic [TAG_W-1:0] pgw_map_tag;
  logic map_pgw_rsp_valid;
  logic [TAG_W-1:0] map_pgw_rsp_tag;
  logic map_pgw_rsp_mapped;
  logic [PFA_W-1:0] map_pgw_rsp_pfa;
  logic map_pgw_rsp_ok;
  logic pgw_nrd_valid;
  logic sch_pgw_nrd_ready;
  logic [PFA_W-1:0] pgw_nrd_pfa;
  logic [FRAMES_PER_PAIR-1:0] pgw_nrd_fmask;
  logic pgw_nrd_host;
  logic [NTAG_W-1:0] pgw_nrd_tag;
  logic sch_pgw_rd_valid;
  logic pgw_rd_ready;
  logic [DATA_W-1:0] sch_pgw_rd_data;
  logic sch_pgw_rd_last;
  logic [NRD_USER_W-1:0] sch_pgw_rd_user;
  logic pgw_prg_valid;
  logic sch_pgw_prg_ready;
  logic [PFA_W-1:0] pgw_prg_pfa;
  logic [NTAG_W-1:0] pgw_prg_tag;
  logic sch_pgw_pull_valid;
  logic [NTAG_W-1:0] sch_pgw_pull_tag;
  logic pgw_pull_ready;
  logic pgw_wd_valid;
  logic sch_pgw_wd_ready;
  logic [DATA_W-1:0] pgw_wd_data;
  logic pgw_wd_last;
  logic sch_pgw_cpl_valid;
  logic [NTAG_W-1:0] sch_pgw_cpl_tag;
  logic sch_pgw_cpl_pass;
  logic pgw_dmq_valid;
  logic drm_pgw_dmq_ready;
  logic pgw_dmq_write;
  logic [DRAM_ADDR_W-1:0] pgw_dmq_addr;
  logic [DLEN_W-1:0] pgw_dmq_len;
  logic [TAG_W-1:0] pgw_dmq_tag;
  logic pgw_dmw_valid;
  logic drm_pgw_dmw_ready;
  logic [DATA_W-1:0] pgw_dmw_data;
  logic [STRB_W-1:0] pgw_dmw_strb;
  logic pgw_dmw_last;
  logic drm_pgw_dmr_valid;
  logic [DATA_W-1:0] drm_pgw_dmr_data;
  logic drm_pgw_dmr_last;
  logic [TAG_W-1:0] drm_pgw_dmr_tag;
  logic drm_pgw_dmb_valid;
  logic [TAG_W-1:0] drm_pgw_dmb_tag;
  logic pwr_seq_valid;
  logic [SEQ_W-1:0] pwr_seq_value;
  logic [SEQ_W-1:0] pwr_seq_limit;
  logic [SEQ_W-1:0] pgw_seq_next;
  logic pwr_stop;
  logic [PGW_ERR_LANES-1:0] pgw_err_valid;
  logic [PGW_ERR_LANES*ERR_CODE_W-1:0] pgw_err_code;
  logic [PGW_ERR_LANES*ERR_INFO_W-1:0] pgw_err_info;

  iol_page_writer #(
      .NUM_DIES(NUM_DIES),
      .NUM_SETS(NUM_SETS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .reg_base_cache(reg_base_cache),
      .reg_base_staging(reg_base_staging),
      .reg_base_poison(reg_base_poison),
      .evc_job_valid(evc_job_valid),
      .pgw_evc_job_ready(pgw_evc_job_ready),
      .evc_job_lfn(evc_job_lfn),
      .evc_job_way(evc_job_way),
      .evc_job_vmask(evc_job_vmask),
      .evc_job_src_valid(evc_job_src_valid),
      .evc_job_src_pfa(evc_job_src_pfa),
      .evc_job_seq_valid(evc_job_seq_valid),
      .evc_job_seq(evc_job_seq),
      .evc_job_die(evc_job_die),
      .evc_job_poison(evc_job_poison),
      .pgw_evc_done_valid(pgw_evc_done_valid),
      .pgw_evc_done_lfn(pgw_evc_done_lfn),
      .pgw_evc_done_ok(pgw_evc_done_ok),
      .gc_job_valid(gc_job_valid),
      .pgw_gc_job_ready(pgw_gc_job_ready),
      .gc_job_lfn(gc_job_lfn),
      .gc_job_way(gc_job_way),
      .gc_job_vmask(gc_job_vmask),
      .gc_job_src_valid(gc_job_src_valid),
      .gc_job_src_pfa(gc_job_src_pfa),
      .gc_job_seq_valid(gc_job_seq_valid),
      .gc_job_seq(gc_job_seq),
      .gc_job_die(gc_job_die),
      .gc_job_clean(gc_job_clean),
      .gc_job_poison(gc_job_poison),
      .pgw_gc_done_valid(pgw_gc_done_valid),
      .pgw_gc_done_lfn(pgw_gc_done_lfn),
      .pgw_gc_done_ok(pgw_gc_done_ok),
      .pgw_dop_valid(pgw_dop_valid),
      .pgw_dop_ready(pgw_dop_ready),
      .pgw_dop_code(pgw_dop_code),
      .pgw_dop_lfn(pgw_dop_lfn),
      .pgw_dop_way(pgw_dop_way),
      .pgw_dop_mask(pgw_dop_mask),
      .pgw_dop_mask2(pgw_dop_mask2),
      .pgw_dop_flags(pgw_dop_flags),
      .dir_pgw_rsp_valid(dir_pgw_rsp_valid),
      .dir_pgw_rsp_code(dir_pgw_rsp_code),
      .dir_pgw_rsp_way(dir_pgw_rsp_way),
      .dir_pgw_rsp_lfn(dir_pgw_rsp_lfn),
      .dir_pgw_rsp_vmask(dir_pgw_rsp_vmask),
      .dir_pgw_rsp_dmask(dir_pgw_rsp_dmask),
      .dir_pgw_rsp_flags(dir_pgw_rsp_flags),
      .pgw_alloc_valid(pgw_alloc_valid),
      .blk_pgw_alloc_ready(blk_pgw_alloc_ready),
      .pgw_alloc_stream(pgw_alloc_stream),
      .pgw_alloc_die(pgw_alloc_die),
      .blk_pgw_alloc_rsp_valid(blk_pgw_alloc_rsp_valid),
      .blk_pgw_alloc_rsp_ok(blk_pgw_alloc_rsp_ok),
      .blk_pgw_alloc_rsp_pfa(blk_pgw_alloc_rsp_pfa),
      .pgw_pres_valid(pgw_pres_valid),
      .pgw_pres_pfa(pgw_pres_pfa),
      .pgw_pres_pass(pgw_pres_pass),
      .pgw_host_busy(pgw_host_busy),
      .pgw_map_valid(pgw_map_valid),
      .map_pgw_ready(map_pgw_ready),
      .pgw_map_code(pgw_map_code),
      .pgw_map_lfn(pgw_map_lfn),
      .pgw_map_pfa(pgw_map_pfa),
      .pgw_map_old(pgw_map_old),
      .pgw_map_mapped(pgw_map_mapped),
      .pgw_map_seq(pgw_map_seq),
      .pgw_map_tag(pgw_map_tag),
      .map_pgw_rsp_valid(map_pgw_rsp_valid),
      .map_pgw_rsp_tag(map_pgw_rsp_tag),
      .map_pgw_rsp_mapped(map_pgw_rsp_mapped),
      .map_pgw_rsp_pfa(map_pgw_rsp_pfa),
      .map_pgw_rsp_ok(map_pgw_rsp_ok),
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
      .pgw_prg_valid(pgw_prg_valid),
      .sch_pgw_prg_ready(sch_pgw_prg_ready),
      .pgw_prg_pfa(pgw_prg_pfa),
      .pgw_prg_tag(pgw_prg_tag),
      .sch_pgw_pull_valid(sch_pgw_pull_valid),
      .sch_pgw_pull_tag(sch_pgw_pull_tag),
      .pgw_pull_ready(pgw_pull_ready),
      .pgw_wd_valid(pgw_wd_valid),
      .sch_pgw_wd_ready(sch_pgw_wd_ready),
      .pgw_wd_data(pgw_wd_data),
      .pgw_wd_last(pgw_wd_last),
      .sch_pgw_cpl_valid(sch_pgw_cpl_valid),
      .sch_pgw_cpl_tag(sch_pgw_cpl_tag),
      .sch_pgw_cpl_pass(sch_pgw_cpl_pass),
      .pgw_dmq_valid(pgw_dmq_valid),
      .drm_pgw_dmq_ready(drm_pgw_dmq_ready),
      .pgw_dmq_write(pgw_dmq_write),
      .pgw_dmq_addr(pgw_dmq_addr),
      .pgw_dmq_len(pgw_dmq_len),
      .pgw_dmq_tag(pgw_dmq_tag),
      .pgw_dmw_valid(pgw_dmw_valid),
      .drm_pgw_dmw_ready(drm_pgw_dmw_ready),
      .pgw_dmw_data(pgw_dmw_data),
      .pgw_dmw_strb(pgw_dmw_strb),
      .pgw_dmw_last(pgw_dmw_last),
      .drm_pgw_dmr_valid(drm_pgw_dmr_valid),
      .drm_pgw_dmr_data(drm_pgw_dmr_data),
      .drm_pgw_dmr_last(drm_pgw_dmr_last),
      .drm_pgw_dmr_tag(drm_pgw_dmr_tag),
      .drm_pgw_dmb_valid(drm_pgw_dmb_valid),
      .drm_pgw_dmb_tag(drm_pgw_dmb_tag),
      .pwr_seq_valid(pwr_seq_valid),
      .pwr_seq_value(pwr_seq_value),
      .pwr_seq_limit(pwr_seq_limit),
      .pgw_seq_next(pgw_seq_next),
      .pwr_stop(pwr_stop),
      .pgw_err_valid(pgw_err_valid),
      .pgw_err_code(pgw_err_code),
      .pgw_err_info(pgw_err_info)
  );

  int errors = 0;
  int max_errors = 20;
  int cycle = 0;
  int last_progress = 0;
  int checks = 0;

  function automatic void fail(input string what);
    errors++;
    $display("FAIL: %s (cycle %0d)", what, cycle);
    if (errors > max_errors) $fatal(1, "FAIL tb_iol_page_writer: too many errors");
  endfunction

  // CRC-32C over a packet with the CRC field taken as zero
  logic [31:0] crc_table[256];
  function automatic void build_crc_table();
    for (int n = 0; n < 256; n++) begin
      logic [31:0] c;
      c = 32'(n);
      for (int k = 0; k < 8; k++) c = c[0] ? (c >> 1) ^ 32'h82F6_3B78 : c >> 1;
      crc_table[n] = c;
    end
  endfunction
  function automatic logic [31:0] crc_packet(input beat_t pkt[PACKET_BEATS]);
    logic [31:0] crc;
    beat_t value;
    crc = 32'hFFFF_FFFF;
    for (int b = 0; b < PACKET_BEATS; b++) begin
      value = pkt[b];
      if (b == 1) value[SP1_CRC_LSB+:CRC_W] = '0;
      for (int k = 0; k < STRB_W; k++) crc = crc_table[crc[7:0]^value[k*8+:8]] ^ (crc >> 8);
    end
    return ~crc;
  endfunction

  function automatic beat_t random_beat();
    beat_t value;
    for (int i = 0; i < 8; i++) value[i*32+:32] = $urandom();
    return value;
  endfunction

  function automatic int make_pfa(int die, int blk, int page, int fidx);
    return (die << PFA_DIE_LSB) | (blk << PFA_BLK_LSB) | (page << PFA_PAGE_LSB) | fidx;
  endfunction

  // NAND contents by frame PFA
  beat_t nand_mem[longint];
  bit nand_has[int];
  function automatic longint nand_key(int pfa, int beat);
    return longint'(pfa) * PACKET_BEATS + longint'(beat);
  endfunction
  function automatic void nand_store(int pfa, logic [31:0] lfn, logic [63:0] seq, logic [7:0] ptype,
                                     logic [127:0] poison);
    beat_t pkt[PACKET_BEATS];
    pkt[0] = '0;
    pkt[0][SP0_LFN_LSB+:32] = lfn;
    pkt[0][SP0_SEQ_LSB+:64] = seq;
    pkt[0][SP0_TYPE_LSB+:8] = ptype;
    pkt[1] = '0;
    pkt[1][SP1_POISON_LSB+:128] = poison;
    for (int b = SPARE_BEATS; b < PACKET_BEATS; b++) pkt[b] = random_beat();
    pkt[1][SP1_CRC_LSB+:CRC_W] = crc_packet(pkt);
    for (int b = 0; b < PACKET_BEATS; b++) nand_mem[nand_key(pfa, b)] = pkt[b];
    nand_has[pfa] = 1;
  endfunction

  // Cache frames: frame f sits in set f % 64, way 2 x (f / 64) + 1
  int frame_lfn[NUM_FRAMES];
  int frame_of_lfn[int];
  bit l2p_mapped[NUM_FRAMES];
  int l2p_pfa[NUM_FRAMES];
  function automatic int frame_set(int f);
    return f % NUM_SETS;
  endfunction
  function automatic int frame_way(int f);
    return (f / NUM_SETS) * 2 + 1;
  endfunction
  function automatic int frame_of_set_way(int set, int way);
    if (way % 2 == 0) return -1;
    return ((way - 1) / 2) * NUM_SETS + set;
  endfunction

  // DRAM contents by beat index
  beat_t dram[longint];
  function automatic longint cache_beat(int f, int beat);
    return ((longint'(CACHE_BASE) << 12) + longint'(frame_set(f) * NUM_WAYS) * 4096 +
            longint'(frame_way(f)) * 4096) / 32 + longint'(beat);
  endfunction
  // Poison map entry of a cache frame: 16 bytes, two frames per beat
  function automatic longint pmap_beat(int f);
    return ((longint'(POISON_BASE) << 12) + longint'(frame_set(f) * NUM_WAYS + frame_way(f)) * 16) /
        32;
  endfunction
  function automatic int pmap_half(int f);
    return (frame_set(f) * NUM_WAYS + frame_way(f)) % 2;
  endfunction

  function automatic beat_t dram_read(longint index);
    if (dram.exists(index)) return dram[index];
    return {8{32'hBAD0_0000 ^ 32'(index)}};
  endfunction

  // Jobs by frame
  typedef enum int {
    J_WAIT,
    J_PLACED,
    J_FAILED,
    J_PASSED,
    J_MAPPED,
    J_CLEANED
  } jstate_t;
  typedef struct {
    bit gc;
    logic [63:0] vmask;
    bit old_mapped;
    int old_pfa;
    bit old_uncorr;
    logic [63:0] src_seq;
    bit fresh;
    logic [63:0] floor;
    bit cas_fail;
    bit cas_failed;
    jstate_t state;
    int prog;
    int slot;
    int new_pfa;
    logic [63:0] seq;
    bit mutate;
    bit read_started;
    bit stale_given;
    int accept_cycle;
    bit clean;
    bit let_go;
    bit poisoned;
    logic [127:0] cache_poison;
  } job_t;
  job_t jobs[int];

  // Reader counts by frame and PFA
  int readers[longint];
  function automatic longint reader_key(int f, int pfa);
    return (longint'(f) << 32) | longint'(pfa);
  endfunction

  // Statistics
  int n_evc_issued = 0, n_gc_issued = 0, n_evc_done = 0, n_gc_done = 0;
  int n_failed_block_grants = 0, n_moved_grants = 0;
  bit moved_grant[int];
  int n_programs = 0, n_prog_fail = 0, n_reissue = 0, n_empty_slots = 0, n_frames_ok = 0;
  int n_stale = 0, n_uncorr = 0, n_cas_fail = 0, n_mutations = 0, n_refusals = 0;
  int n_updates = 0, n_cas = 0, n_clean_done = 0, n_lookups = 0, n_releases = 0;
  int n_err_prog_fail = 0, n_err_other = 0, n_hole_reads = 0, n_cache_reads = 0;
  int n_staging_writes = 0, n_full_lfn = 0, n_gc_ok = 0, n_gc_not_ok = 0;

  // A die whose pool refuses every GC-stream page pair for a while
  localparam int REFUSE_DIE = 0;
  bit refuse_gc = 0;
  int gc_refused = 0;
  int host_past_refusal = 0;

  int max_latency = 0;
  int n_gc_full = 0;
  int n_relocate_only = 0;
  int n_pmap_reads = 0;
  int n_pull_reorder = 0;
  int pull_index = 0;

  // Program stream rate: full frames, every neighbour ready, fixed DRAM latency
  bit rate_mode = 0;
  int rate_pull_cycle = 0;
  int rate_pairs = 0;
  int rate_first_end = -1;
  int rate_last_end = -1;
  int rate_worst = 0;
  longint rate_sum = 0;
  longint stream_busy = 0;
  int stream_pairs = 0;

  function automatic logic [63:0] random_vmask();
    if (rate_mode) return '1;
    case ($urandom_range(
        0, 9
    ))
      0: return '1;
      1: return '0;
      2: return 64'(1) << $urandom_range(0, 63);
      3: return ~(64'(1) << $urandom_range(0, 63));
      default: return {$urandom(), $urandom()};
    endcase
  endfunction

  function automatic int pick_free_frame(bit need_mapped);
    for (int tries = 0; tries < 64; tries++) begin
      automatic int f = $urandom_range(0, NUM_FRAMES - 1);
      if (!jobs.exists(f) && (!need_mapped || l2p_mapped[f])) return f;
    end
    return -1;
  endfunction

  // Create a job and write its cache frame: new data in valid lines, junk in the rest
  function automatic void prepare_job(int f, bit gc);
    job_t j;
    j.gc = gc;
    j.vmask = random_vmask();
    j.old_mapped = l2p_mapped[f];
    j.old_pfa = l2p_pfa[f];
    j.old_uncorr = 0;
    j.src_seq = gc ? nand_mem[nand_key(l2p_pfa[f], 0)][SP0_SEQ_LSB+:64] : '0;
    // A copy that takes lines from the cache carries new data and a fresh number
    j.fresh = !gc || (j.vmask != '0);
    j.floor = '0;
    j.cas_fail = gc && ($urandom_range(0, 2) == 0);
    j.cas_failed = 0;
    j.state = J_WAIT;
    j.prog = -1;
    j.slot = -1;
    j.new_pfa = 0;
    j.seq = '0;
    j.mutate = ($urandom_range(0, 3) == 0);
    j.read_started = 0;
    j.stale_given = 0;
    j.accept_cycle = -1;
    // A relocation owns its way only when the collector set CLEANING on it
    j.clean = !gc || ($urandom_range(0, 1) == 0);
    // A quarter of the frames have poisoned beats; the others have junk in their map entry,
    // which the page writer must not read
    j.poisoned = !rate_mode && ($urandom_range(0, 3) == 0);
    j.cache_poison = {$urandom(), $urandom(), $urandom(), $urandom()} &
        {$urandom(), $urandom(), $urandom(), $urandom()};
    begin
      automatic beat_t entry = dram_read(pmap_beat(f));
      entry[pmap_half(f)*128+:128] = j.cache_poison;
      dram[pmap_beat(f)] = entry;
    end
    for (int b = 0; b < BEATS_PER_FRAME; b++) dram[cache_beat(f, b)] = random_beat();
    jobs[f] = j;

    // The collector looked the source up with a reader count, which the page writer releases
    if (gc) readers[reader_key(f, l2p_pfa[f])]++;
    if (gc && j.vmask == '1) n_gc_full++;
  endfunction

  // Host writes to valid lines after the job is taken and before the page writer reads the frame
  typedef struct {
    int frame;
    int due;
  } mutation_t;
  mutation_t mutations[$];
  function automatic void apply_mutations();
    for (int i = mutations.size() - 1; i >= 0; i--) begin
      automatic int f = mutations[i].frame;
      if (mutations[i].due > cycle) continue;
      if (jobs.exists(f) && !jobs[f].read_started && jobs[f].state == J_WAIT) begin
        for (int b = 0; b < BEATS_PER_FRAME; b++)
        if (jobs[f].vmask[b/2] && $urandom_range(0, 1) == 1) dram[cache_beat(f, b)] = random_beat();
        n_mutations++;
      end
      mutations.delete(i);
    end
  endfunction

  // Block manager state: open block and next page per stream and die
  int open_block[int];
  int open_page[int];
  int next_block[NUM_DIES];
  bit bad_block[int];
  int grant_stream[int];
  bit programmed[int];
  int last_page[int];
  int host_held = 0, total_held = 0, host_held_max = 0;
  int host_on_die[NUM_DIES];
  int host_since[NUM_DIES];
  int host_busy_checks = 0;
  bit pres_expect[int];
  bit pres_pass  [int];
  typedef struct {
    int due;
    bit ok;
    int pfa;
  } alloc_rsp_t;
  alloc_rsp_t alloc_q[$];
  int alloc_last_due = 0;

  function automatic int block_key(int pfa);
    return pfa >> PFA_BLK_LSB;
  endfunction

  function automatic int grant_page(int stream, int die);
    automatic int key = stream * NUM_DIES + die;
    if (!open_block.exists(
            key
        ) || open_page[key] >= PAGES || bad_block.exists(
            (die << BLK_W) | open_block[key]
        )) begin
      open_block[key] = next_block[die];
      next_block[die]++;
      open_page[key] = 0;
    end
    open_page[key]++;
    return make_pfa(die, open_block[key], open_page[key] - 1, 0);
  endfunction

  // Mapping stand-in
  typedef struct {
    int due;
    logic [TAG_W-1:0] tag;
    bit mapped;
    int pfa;
    bit ok;
    int frame;
    bit finishes;
  } map_rsp_t;
  map_rsp_t map_q[$];
  int map_last_due = 0;
  int decoy_next = 0;
  int foreign_next = 0;
  bit release_rsp;
  bit trace;
  logic prg_valid_seen = 0;
  logic evc_ready_seen = 0;

  // Directory stand-in
  typedef struct {
    int due;
    logic [LFN_W-1:0] lfn;
    logic [WAY_W-1:0] way;
  } dir_rsp_t;
  dir_rsp_t dir_q[$];
  int dir_last_due = 0;

  // Hole reads: packets queued per requested frame
  typedef struct {
    int due;
    int pfa;
    int fidx;
    logic [NTAG_W-1:0] tag;
  } hole_t;
  hole_t hole_q[$];
  beat_t rd_pkt[PACKET_BEATS];
  bit rd_active = 0;
  int rd_beat = 0;
  logic [NRD_USER_W-1:0] rd_user;

  // Programs
  typedef struct {
    int pfa;
    logic [NTAG_W-1:0] tag;
    int stream;
  } prog_t;
  int prg_q[$];
  prog_t prog_rec[int];
  int prog_count = 0;
  bit pulling = 0;
  bit collecting = 0;
  int collect_id = 0;
  int collect_count = 0;
  int pull_due = 0;
  beat_t prog_buf[PAIR_BEATS];
  beat_t prog_store[longint];
  bit prog_failed_pending[int];
  bit failed_before_stop[int];

  // Power stop: frames let go, released jobs, kept programs
  bit prg_valid_prev = 0;
  bit alloc_valid_prev = 0;
  bit stop_prev = 0;
  int n_let_go = 0;
  int n_released = 0;
  int n_kept_done = 0;
  int n_stop_fail = 0;
  int n_kept_programs = 0;
  int stop_cycle = 0;
  bit failed_pfa[int];
  typedef struct {
    int due;
    int id;
    bit pass;
  } cpl_t;
  cpl_t cpl_q[$];

  bit stop_phase = 0;

  function automatic bit passing_in_array();
    foreach (cpl_q[i]) if (cpl_q[i].pass && cpl_q[i].due > cycle + 20) return 1;
    return 0;
  endfunction
  bit hold_host = 0;
  int hold_end = 0;
  logic [63:0] max_seq = '0;

  // Largest sequence number of any copy of each frame's LFN in NAND. A fresh number
  // must be above the value seen when its job was taken, because every such copy
  // holds older data.
  logic [63:0] newest_seq[int];
  int n_fresh_checked = 0, n_fresh_gc = 0, n_fresh_rewritten = 0;
  function automatic void note_copy(int f, logic [63:0] seq);
    if (!newest_seq.exists(f) || seq > newest_seq[f]) newest_seq[f] = seq;
  endfunction

  // DRAM stand-in
  typedef struct {
    longint beat;
    int len;
    logic [TAG_W-1:0] tag;
    int due;
    int done;
  } dreq_t;
  dreq_t drd_q[$];
  dreq_t dwr_q[$];
  beat_t wbuf_data[$];
  logic [STRB_W-1:0] wbuf_strb[$];
  bit wbuf_last[$];
  dreq_t dmb_q[$];
  dreq_t drd_cur;
  bit drd_active = 0;
  int dmb_last_due = 0;

  function automatic bit write_pending(longint beat, int len);
    foreach (dwr_q[i])
    if (!(dwr_q[i].beat + longint'(dwr_q[i].len) <= beat || beat + longint'(len) <= dwr_q[i].beat))
      return 1;
    return 0;
  endfunction

  // Check one programmed page pair against the model
  function automatic void check_program(int id);
    automatic int pp = prog_rec[id].pfa;
    automatic int stream = prog_rec[id].stream;
    automatic bit have_seq = 0;
    logic [63:0] fresh_seqs[$];
    automatic int reissue_of = -1;
    beat_t pkt[PACKET_BEATS];
    for (int i = 0; i < FRAMES_PER_PAIR; i++) begin
      automatic logic [31:0] lfn;
      automatic logic [7:0] ptype;
      automatic int f;
      for (int b = 0; b < PACKET_BEATS; b++) pkt[b] = prog_buf[i*PACKET_BEATS+b];
      lfn   = pkt[0][SP0_LFN_LSB+:32];
      ptype = pkt[0][SP0_TYPE_LSB+:8];
      if (trace)
        $display(
            "%0d program %h slot %0d spare %h %h data %h .. %h",
            cycle,
            pp,
            i,
            pkt[0],
            pkt[1],
            pkt[2],
            pkt[PACKET_BEATS-1]
        );
      checks++;
      if (crc_packet(pkt) != pkt[1][SP1_CRC_LSB+:CRC_W])
        fail($sformatf(
             "program %h frame %0d: CRC %h, expected %h",
             pp,
             i,
             pkt[1][SP1_CRC_LSB+:CRC_W],
             crc_packet(
                 pkt
             )
             ));
      if (ptype == PTYPE_EMPTY) begin
        if (lfn != 32'hFFFF_FFFF)
          fail($sformatf("program %h frame %0d: empty slot with LFN %h", pp, i, lfn));
        n_empty_slots++;
        continue;
      end
      if (ptype != PTYPE_DATA) begin
        fail($sformatf("program %h frame %0d: page type %h", pp, i, ptype));
        continue;
      end
      if (!frame_of_lfn.exists(int'(lfn))) begin
        fail($sformatf("program %h frame %0d: unknown LFN %h", pp, i, lfn));
        continue;
      end
      f = frame_of_lfn[int'(lfn)];
      if (!jobs.exists(f)) begin
        fail($sformatf("program %h frame %0d: LFN %h has no job", pp, i, lfn));
        continue;
      end
      // A kept page pair reads its valid lines from the cache, so its frames must keep
      // CLEANING until it has streamed
      if (jobs[f].let_go)
        fail($sformatf("program %h streams LFN %h after its frame was let go", pp, lfn));
      if (jobs[f].gc != (stream == int'(STREAM_GC)))
        fail($sformatf(
             "program %h: LFN %h of the %s port in a %0d stream page",
             pp,
             lfn,
             jobs[f].gc ? "GC" : "evictor",
             stream
             ));
      if (jobs[f].state == J_FAILED) begin
        if (reissue_of < 0) reissue_of = jobs[f].prog;
        else if (reissue_of != jobs[f].prog)
          fail($sformatf("program %h mixes frames of two failed programs", pp));
      end else if (jobs[f].state != J_WAIT) begin
        fail($sformatf("program %h: LFN %h programmed twice", pp, lfn));
        continue;
      end
      jobs[f].state = J_PLACED;
      jobs[f].prog  = id;
      prog_of_frame[f] = id;
      jobs[f].slot  = i;
      if (trace)
        $display(
            "%0d program %h slot %0d LFN %h placed, state %s",
            cycle,
            pp,
            i,
            lfn,
            jobs[f].state.name()
        );

      // Spare beats
      if (pkt[0][255:168] != '0 || pkt[1][223:128] != '0)
        fail($sformatf("program %h LFN %h: reserved spare bits set", pp, lfn));
      if (!jobs[f].fresh) begin
        if (pkt[0][SP0_SEQ_LSB+:64] != jobs[f].src_seq)
          fail($sformatf(
               "relocated LFN %h: sequence %h, source %h",
               lfn,
               pkt[0][SP0_SEQ_LSB+:64],
               jobs[f].src_seq
               ));
      end else begin
        have_seq = 1;
        fresh_seqs.push_back(pkt[0][SP0_SEQ_LSB+:64]);
        n_fresh_checked++;
        if (jobs[f].gc) n_fresh_gc++;
        if (jobs[f].floor >= SEQ_START) n_fresh_rewritten++;
        if (pkt[0][SP0_SEQ_LSB+:64] <= jobs[f].floor)
          fail($sformatf(
               "program %h %s LFN %h: sequence %h not above %h, the newest copy in NAND when its job was taken",
               pp,
               jobs[f].gc ? "GC" : "cleaned",
               lfn,
               pkt[0][SP0_SEQ_LSB+:64],
               jobs[f].floor
               ));
      end
      jobs[f].seq = pkt[0][SP0_SEQ_LSB+:64];

      // Data and poison
      for (int b = 0; b < BEATS_PER_FRAME; b++) begin
        automatic bit got_poison = pkt[1][SP1_POISON_LSB+b];
        automatic bit exp_poison = 0;
        automatic bit check_data = 1;
        automatic beat_t expected = '0;
        automatic string source = "zero";
        if (jobs[f].vmask[b/2]) begin
          expected = dram_read(cache_beat(f, b));
          source = "cache";
          exp_poison = jobs[f].poisoned && jobs[f].cache_poison[b];
          check_data = !exp_poison;
        end else if (jobs[f].old_mapped) begin
          source = "old copy";
          if (jobs[f].old_uncorr) begin
            exp_poison = 1;
            check_data = 0;
          end else begin
            exp_poison = nand_mem[nand_key(jobs[f].old_pfa, 1)][SP1_POISON_LSB+b];
            check_data = !exp_poison;
            expected   = nand_mem[nand_key(jobs[f].old_pfa, SPARE_BEATS+b)];
          end
        end
        checks++;
        if (got_poison != exp_poison) begin
          fail($sformatf(
               "LFN %h beat %0d (%s): poison %0d, expected %0d",
               lfn,
               b,
               source,
               got_poison,
               exp_poison
               ));
          break;
        end
        if (check_data && pkt[SPARE_BEATS+b] != expected) begin
          fail($sformatf(
               "LFN %h beat %0d (%s, vmask %h, old %0d/%h): data %h, expected %h",
               lfn,
               b,
               source,
               jobs[f].vmask,
               jobs[f].old_mapped,
               jobs[f].old_pfa,
               pkt[SPARE_BEATS+b],
               expected
               ));
          break;
        end
      end
      n_frames_ok++;
    end

    // A program equal to a failed one is its reissue, even when every slot is empty
    if (reissue_of < 0)
      foreach (prog_failed_pending[k]) begin
        automatic bit same = (prog_rec[k].stream == stream);
        for (int b = 0; b < PAIR_BEATS && same; b++)
        if (prog_store[longint'(k)*PAIR_BEATS+longint'(b)] != prog_buf[b]) same = 0;
        if (same) begin
          reissue_of = k;
          break;
        end
      end

    // Sequence numbers and reissues
    if (reissue_of >= 0) begin
      n_reissue++;
      if (!prog_failed_pending.exists(reissue_of))
        fail($sformatf("program %h reissues a program twice", pp));
      else begin
        prog_failed_pending.delete(reissue_of);
        if (prog_rec[reissue_of].stream != stream)
          fail($sformatf("program %h reissued on another stream", pp));
        for (int b = 0; b < PAIR_BEATS; b++)
        if (prog_store[longint'(reissue_of)*PAIR_BEATS+longint'(b)] != prog_buf[b]) begin
          fail($sformatf(
               "program %h: beat %0d differs from the failed program %h",
               pp,
               b,
               prog_rec[reissue_of].pfa
               ));
          break;
        end
        for (int b = 0; b < PAIR_BEATS; b++)
        prog_store.delete(longint'(reissue_of) * PAIR_BEATS + longint'(b));
      end
    end else if (have_seq) begin
      foreach (fresh_seqs[k]) begin
        if (fresh_seqs[k] < SEQ_START)
          fail($sformatf(
               "program %h: sequence %h below the loaded counter %h", pp, fresh_seqs[k], SEQ_START));
        if (fresh_seqs[k] > max_seq) max_seq = fresh_seqs[k];
      end
    end
  endfunction

  // Apply a program completion to the model
  // A die holds one unfinished program at most, so a die with a program in flight
  // takes no other
  function automatic bit die_programming(int die);
    foreach (prg_q[i]) if ((prog_rec[prg_q[i]].pfa >> PFA_DIE_LSB) % NUM_DIES == die) return 1;
    foreach (cpl_q[i]) if ((prog_rec[cpl_q[i].id].pfa >> PFA_DIE_LSB) % NUM_DIES == die) return 1;
    if (collecting && (prog_rec[collect_id].pfa >> PFA_DIE_LSB) % NUM_DIES == die) return 1;
    return 0;
  endfunction

  function automatic void complete_program(int id, bit pass);
    automatic int pp = prog_rec[id].pfa;
    if (pwr_stop) n_kept_programs++;
    pres_expect[pp] = 1;
    pres_pass[pp]   = pass;
    if (prog_rec[id].stream == int'(STREAM_HOST)) begin
      host_held--;
      host_on_die[(pp >> PFA_DIE_LSB) % NUM_DIES]--;
    end
    total_held--;
    foreach (jobs[f]) begin
      if (jobs[f].prog != id || jobs[f].state != J_PLACED) continue;
      if (pass) begin
        jobs[f].state   = J_PASSED;
        jobs[f].new_pfa = pp + jobs[f].slot;
        note_copy(f, jobs[f].seq);
      end else jobs[f].state = J_FAILED;
    end
    if (pass) begin
      for (int i = 0; i < FRAMES_PER_PAIR; i++)
      for (int b = 0; b < PACKET_BEATS; b++) begin
        automatic
        longint
        index = longint'(id) * PAIR_BEATS + longint'(i * PACKET_BEATS) + longint'(b);
        nand_mem[nand_key(pp+i, b)] = prog_store[index];
      end
      for (int i = 0; i < FRAMES_PER_PAIR; i++) nand_has[pp+i] = 1;
      for (int b = 0; b < PAIR_BEATS; b++)
      prog_store.delete(longint'(id) * PAIR_BEATS + longint'(b));
    end else begin
      n_prog_fail++;
      failed_pfa[pp] = 1;
      // The other pages granted on the block are never programmed, because the
      // page writer moves their page pairs to new pages
      foreach (grant_stream[g])
      if (block_key(g) == block_key(pp) && g != pp && !programmed.exists(g) &&
          !moved_grant.exists(g)) begin
        moved_grant[g] = 1;
        n_moved_grants++;
        total_held--;
        if (grant_stream[g] == int'(STREAM_HOST)) begin
          host_held--;
          host_on_die[(g >> PFA_DIE_LSB) % NUM_DIES]--;
        end
      end
      if (pwr_stop) n_stop_fail++;
      else prog_failed_pending[id] = 1;
      bad_block[block_key(pp)] = 1;
    end
  endfunction

  // Pick a due hole packet; packets of one request leave in frame order
  function automatic int pick_hole();
    automatic int count = 0;
    automatic int pick = -1;
    for (int i = 0; i < hole_q.size(); i++) begin
      automatic bit first = 1;
      if (hole_q[i].due > cycle) continue;
      for (int k = 0; k < i; k++) if (hole_q[k].tag == hole_q[i].tag) first = 0;
      if (!first) continue;
      count++;
      if ($urandom_range(1, count) == 1) pick = i;
    end
    return pick;
  endfunction

  // Build the packet of one requested frame, sometimes uncorrectable
  function automatic void build_hole_packet(hole_t h);
    automatic bit uncorr = 0;
    if (nand_has.exists(h.pfa)) begin
      automatic int lfn = int'(nand_mem[nand_key(h.pfa, 0)][SP0_LFN_LSB+:32]);
      uncorr = ($urandom_range(0, 9) == 0);
      for (int b = 0; b < PACKET_BEATS; b++)
      rd_pkt[b] = uncorr ? random_beat() : nand_mem[nand_key(h.pfa, b)];
      if (frame_of_lfn.exists(lfn)) begin
        automatic int f = frame_of_lfn[lfn];
        if (jobs.exists(f) && jobs[f].old_mapped && jobs[f].old_pfa == h.pfa) begin
          jobs[f].old_uncorr = uncorr;
          if (uncorr) n_uncorr++;
        end
      end
    end else begin
      for (int b = 0; b < PACKET_BEATS; b++) rd_pkt[b] = '1;
    end
    rd_user = '0;
    rd_user[NRD_TAG_LSB+:NTAG_W] = h.tag;
    rd_user[NRD_FRAME_LSB+:FRAME_IDX_W] = 3'(h.fidx);
    rd_user[NRD_UNCORR_BIT] = uncorr;
  endfunction

  // Pick a due DRAM read that no write in flight overlaps
  function automatic int pick_dram_read();
    automatic int count = 0;
    automatic int pick = -1;
    for (int i = 0; i < drd_q.size(); i++) begin
      if (drd_q[i].due > cycle || write_pending(drd_q[i].beat, drd_q[i].len)) continue;
      count++;
      if ($urandom_range(1, count) == 1) pick = i;
    end
    return pick;
  endfunction

  function automatic beat_t merge(beat_t old_value, beat_t new_value, logic [STRB_W-1:0] strb);
    for (int i = 0; i < STRB_W; i++) if (strb[i]) old_value[i*8+:8] = new_value[i*8+:8];
    return old_value;
  endfunction

  // Job ports
  bit evc_enable = 0;
  bit gc_enable = 0;
  int evc_cap = 40;
  int gc_budget = -1;
  int gc_rate = 3999;
  int gc_burst = 0;
  int gc_burst_die = 0;
  int evc_frame = 0;
  int gc_frame = 0;
  int active_evc = 0;
  int active_gc = 0;

  // Relocations given one by one on a chosen die, with or without lines from the cache
  typedef struct {
    int frame;
    bit fresh;
  } forced_t;
  forced_t forced_gc[$];
  int forced_die = 0;
  bit late_watch = 0;
  int late_since = 0;
  int late_frames[$];
  int prog_of_frame[int];

  task automatic handle_done(logic [LFN_W-1:0] lfn, bit ok, bit gc);
    automatic int f = frame_of_lfn.exists(int'(lfn)) ? frame_of_lfn[int'(lfn)] : -1;
    checks++;
    if (f < 0 || !jobs.exists(f)) begin
      fail($sformatf("%s done for LFN %h with no job", gc ? "GC" : "evictor", lfn));
      return;
    end
    if (jobs[f].gc != gc) fail($sformatf("done for LFN %h on the wrong port", lfn));
    if (pwr_stop && jobs[f].state != J_MAPPED && jobs[f].state != J_CLEANED) begin
      // Released after the stop: no mapping update, the way let go first, ok low
      n_released++;
      if (jobs[f].clean && !jobs[f].let_go)
        fail($sformatf("released LFN %h done before its CLEAN_DONE", lfn));
      if (ok) fail($sformatf("released LFN %h done with ok high", lfn));
      // A relocation taken after the stop never reaches staging, and its source's
      // reader count is left for the reset to clear
      if (gc && jobs[f].accept_cycle > stop_cycle) begin
        automatic longint key = reader_key(f, l2p_pfa[f]);
        if (readers.exists(key) && readers[key] > 0) readers[key]--;
      end
    end else begin
      if (jobs[f].state != (jobs[f].clean && !jobs[f].let_go ? J_CLEANED : J_MAPPED))
        fail($sformatf(
             "done for LFN %h in state %s, before its CLEAN_DONE", lfn, jobs[f].state.name()));
      if (jobs[f].let_go) n_kept_done++;
      if (!gc && !ok) fail($sformatf("evictor job LFN %h done with ok low", lfn));
    end
    if (!jobs[f].clean) n_relocate_only++;
    if (late_watch && !gc && ok && jobs[f].accept_cycle >= late_since) late_frames.push_back(f);
    if (cycle - jobs[f].accept_cycle > max_latency) max_latency = cycle - jobs[f].accept_cycle;
    if (cycle - jobs[f].accept_cycle > LATENCY_LIMIT && !hold_host &&
        jobs[f].accept_cycle > hold_end)
      fail($sformatf(
           "%s job LFN %h done %0d cycles after it was taken",
           gc ? "GC" : "evictor",
           lfn,
           cycle - jobs[f].accept_cycle
           ));
    if (gc) begin
      if (ok) n_gc_ok++;
      else n_gc_not_ok++;
      n_gc_done++;
      active_gc--;
    end else begin
      n_evc_done++;
      active_evc--;
    end
    jobs.delete(f);
    last_progress = cycle;
  endtask

  // Print what the stand-ins still hold
  function automatic void dump_state();
    $display("state: %0d jobs, hole packets %0d (active %0d), programs queued %0d, pulling %0d",
             jobs.size(), hole_q.size(), rd_active, prg_q.size(), pulling);
    $display("state: collecting %0d (%0d beats), completions %0d", collecting, collect_count,
             cpl_q.size());
    $display("state: DRAM reads %0d (active %0d), writes %0d, write beats %0d, map answers %0d",
             drd_q.size(), drd_active, dwr_q.size(), wbuf_data.size(), map_q.size());
    $display("state: dir answers %0d, allocations %0d", dir_q.size(), alloc_q.size());
    $display(
        "state: evictor valid %0d, GC valid %0d, held %0d host %0d, failed programs pending %0d",
        evc_job_valid, gc_job_valid, total_held, host_held, prog_failed_pending.size());
    foreach (jobs[f])
    $display(
        "state: LFN %h %s %s vmask %h old %0d/%h prog %0d",
        frame_lfn[f],
        jobs[f].gc ? "GC" : "evictor",
        jobs[f].state.name(),
        jobs[f].vmask,
        jobs[f].old_mapped,
        jobs[f].old_pfa,
        jobs[f].prog
    );
  endfunction

  // Offer frame f to the page writer as a GC job on the given die
  task automatic offer_gc_job(int f, int die);
    gc_frame = f;
    gc_job_valid <= 1;
    gc_job_lfn <= LFN_W'(frame_lfn[f]);
    gc_job_way <= WAY_W'(frame_way(f));
    gc_job_vmask <= jobs[f].vmask;
    gc_job_src_valid <= 1;
    gc_job_src_pfa <= PFA_W'(jobs[f].old_pfa);
    gc_job_seq_valid <= !jobs[f].fresh;
    gc_job_seq <= jobs[f].fresh ? '0 : jobs[f].src_seq;
    gc_job_die <= DIE_W'(die);
    gc_job_clean <= jobs[f].clean;
    gc_job_poison <= jobs[f].poisoned;
  endtask

  // Stand-ins for every neighbour
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && cycle - last_progress > WATCHDOG) begin
      dump_state();
      $fatal(1, "FAIL tb_iol_page_writer: watchdog, no progress for %0d cycles (cycle %0d)",
             WATCHDOG, cycle);
    end
    if (!rst_n) begin
      evc_job_valid <= 0;
      gc_job_valid <= 0;
      pgw_dop_ready <= 0;
      dir_pgw_rsp_valid <= 0;
      blk_pgw_alloc_ready <= 0;
      blk_pgw_alloc_rsp_valid <= 0;
      map_pgw_ready <= 0;
      map_pgw_rsp_valid <= 0;
      sch_pgw_nrd_ready <= 0;
      sch_pgw_rd_valid <= 0;
      sch_pgw_prg_ready <= 0;
      sch_pgw_pull_valid <= 0;
      sch_pgw_wd_ready <= 0;
      sch_pgw_cpl_valid <= 0;
      drm_pgw_dmq_ready <= 0;
      drm_pgw_dmw_ready <= 0;
      drm_pgw_dmr_valid <= 0;
      drm_pgw_dmb_valid <= 0;
      last_progress <= cycle;
    end else begin
      apply_mutations();

      // Evictor jobs
      if (evc_job_valid && pgw_evc_job_ready) begin
        evc_job_valid <= 0;
        n_evc_issued++;
        jobs[evc_frame].accept_cycle = cycle;
        if (newest_seq.exists(evc_frame)) jobs[evc_frame].floor = newest_seq[evc_frame];
        if (jobs[evc_frame].mutate)
          mutations.push_back('{frame: evc_frame, due: cycle + $urandom_range(0, 300)});
      end
      if ((!evc_job_valid || pgw_evc_job_ready) && evc_enable && active_evc < evc_cap &&
          $urandom_range(
              0, 2
          ) == 0) begin
        automatic int f = pick_free_frame(0);
        if (f >= 0) begin
          prepare_job(f, 0);
          active_evc++;
          evc_frame = f;
          evc_job_valid <= 1;
          evc_job_lfn <= LFN_W'(frame_lfn[f]);
          evc_job_way <= WAY_W'(frame_way(f));
          evc_job_vmask <= jobs[f].vmask;
          evc_job_src_valid <= 0;
          evc_job_src_pfa <= '0;
          evc_job_seq_valid <= 0;
          evc_job_seq <= '0;
          evc_job_die <= DIE_W'($urandom_range(0, NUM_DIES - 1));
          evc_job_poison <= jobs[f].poisoned;
        end
      end

      // Relocation jobs
      if (gc_job_valid && pgw_gc_job_ready) begin
        gc_job_valid <= 0;
        n_gc_issued++;
        jobs[gc_frame].accept_cycle = cycle;
        if (newest_seq.exists(gc_frame)) jobs[gc_frame].floor = newest_seq[gc_frame];
        if (jobs[gc_frame].mutate)
          mutations.push_back('{frame: gc_frame, due: cycle + $urandom_range(0, 300)});
      end
      if ((!gc_job_valid || pgw_gc_job_ready) && forced_gc.size() != 0) begin
        automatic forced_t job = forced_gc.pop_front();
        automatic int f = job.frame;
        prepare_job(f, 1);
        jobs[f].vmask = !job.fresh ? '0 : (jobs[f].vmask == '0) ? '1 : jobs[f].vmask;
        jobs[f].fresh = job.fresh;
        active_gc++;
        offer_gc_job(f, forced_die);
      end else if ((!gc_job_valid || pgw_gc_job_ready) && gc_enable && gc_budget != 0 &&
          (gc_burst > 0 || $urandom_range(
              0, gc_rate
          ) == 0)) begin
        automatic int f = pick_free_frame(1);
        if (f >= 0) begin
          prepare_job(f, 1);
          active_gc++;
          // Relocations come in small bursts, as from one victim block, so a burst
          // stays on one die. Held host programs occupy the lower dies, and a die takes
          // no program while it holds one, so relocations go to the upper dies meanwhile.
          if (gc_burst == 0) begin
            gc_burst_die = hold_host ? $urandom_range(NUM_DIES / 2, NUM_DIES - 1) :
                $urandom_range(0, NUM_DIES - 1);
            // A held host page pair can also sit on an upper die, so take a die without one
            if (hold_host)
              for (int k = 0; k < NUM_DIES && host_on_die[gc_burst_die] != 0; k++)
                gc_burst_die = (gc_burst_die + 1) % NUM_DIES;
          end
          gc_burst = gc_burst > 0 ? gc_burst - 1 : $urandom_range(0, 4);
          if (gc_budget > 0) gc_budget--;
          offer_gc_job(f, gc_burst_die);
        end
      end

      // Done reports
      if (pgw_evc_done_valid) handle_done(pgw_evc_done_lfn, pgw_evc_done_ok, 0);
      if (pgw_gc_done_valid) handle_done(pgw_gc_done_lfn, pgw_gc_done_ok, 1);

      // Directory
      pgw_dop_ready <= ($urandom_range(0, 3) != 0);
      if (pgw_dop_valid && pgw_dop_ready) begin
        automatic int f = frame_of_set_way(int'(pgw_dop_lfn[SET_BITS-1:0]), int'(pgw_dop_way));
        automatic int due = (dir_last_due > cycle ? dir_last_due : cycle) + $urandom_range(1, 20);
        checks++;
        if (pgw_dop_code != DOP_CLEAN_DONE)
          fail($sformatf("unexpected directory operation %0d", pgw_dop_code));
        else if (f < 0 || !jobs.exists(f))
          fail($sformatf(
               "CLEAN_DONE for set %0d way %0d with no job", pgw_dop_lfn[SET_BITS-1:0], pgw_dop_way
               ));
        else if (!jobs[f].clean)
          fail($sformatf("CLEAN_DONE for LFN %h, a relocation that owns no way", frame_lfn[f]));
        else if (jobs[f].let_go)
          fail($sformatf("second CLEAN_DONE for LFN %h after it was let go", frame_lfn[f]));
        else if (jobs[f].state != J_MAPPED && pwr_stop) begin
          // Let go after the stop: CLEANING drops and the dirty lines stay
          if (!pgw_dop_flags[DFLAG_KEEP_DIRTY])
            fail($sformatf("LFN %h let go without KEEP_DIRTY", frame_lfn[f]));
          jobs[f].let_go = 1;
          n_let_go++;
        end else if (jobs[f].state != J_MAPPED)
          fail($sformatf(
               "CLEAN_DONE for LFN %h in state %s, before its mapping answer",
               frame_lfn[f],
               jobs[f].state.name()
               ));
        else begin
          n_clean_done++;
          if (pgw_dop_flags[DFLAG_KEEP_DIRTY] != jobs[f].cas_failed)
            fail($sformatf(
                 "CLEAN_DONE for LFN %h: KEEP_DIRTY %0d, CAS failed %0d",
                 frame_lfn[f],
                 pgw_dop_flags[DFLAG_KEEP_DIRTY],
                 jobs[f].cas_failed
                 ));
          if (pgw_dop_lfn == LFN_W'(frame_lfn[f])) n_full_lfn++;
          jobs[f].state = J_CLEANED;
        end
        dir_last_due = due;
        dir_q.push_back('{due: due, lfn: pgw_dop_lfn, way: pgw_dop_way});
      end
      dir_pgw_rsp_valid <= 0;
      if (dir_q.size() != 0 && dir_q[0].due <= cycle) begin
        automatic dir_rsp_t rsp = dir_q.pop_front();
        dir_pgw_rsp_valid <= 1;
        dir_pgw_rsp_code  <= DRSP_DONE;
        dir_pgw_rsp_lfn   <= rsp.lfn;
        dir_pgw_rsp_way   <= rsp.way;
        dir_pgw_rsp_vmask <= '0;
        dir_pgw_rsp_dmask <= '0;
        dir_pgw_rsp_flags <= '0;
      end

      // Mapping
      map_pgw_ready <= ($urandom_range(0, 3) != 0);
      if (pgw_map_valid && map_pgw_ready) begin
        automatic
        int
        f = frame_of_lfn.exists(
            int'(pgw_map_lfn)
        ) ? frame_of_lfn[int'(pgw_map_lfn)] : -1;
        automatic map_rsp_t rsp;
        automatic bit respond = (pgw_map_code != MOP_RELEASE) || release_rsp;
        automatic bit lost = 0;
        rsp.tag = pgw_map_tag;
        rsp.mapped = 0;
        rsp.pfa = 0;
        rsp.ok = 1;
        rsp.frame = f;
        rsp.finishes = 0;
        checks++;
        if (f < 0 || !jobs.exists(f))
          fail($sformatf("mapping operation %0d for LFN %h with no job", pgw_map_code, pgw_map_lfn
               ));
        else begin
          case (pgw_map_code)
            MOP_LOOKUP, MOP_LOOKUP_READ: begin
              n_lookups++;
              if (pgw_map_code == MOP_LOOKUP_READ && l2p_mapped[f] && !jobs[f].stale_given &&
                  jobs[f].state == J_WAIT && $urandom_range(
                      0, 5
                  ) == 0) begin
                // Answer a stale address whose page now holds another LFN or is erased
                automatic
                int
                decoy = make_pfa(
                    decoy_next % NUM_DIES,
                    BLK_DECOY,
                    (decoy_next / NUM_DIES / 8) % PAGES,
                    (decoy_next / NUM_DIES) % 8
                );
                decoy_next++;
                if ($urandom_range(0, 1) == 1)
                  nand_store(decoy, frame_lfn[f] ^ 32'h0010_0000, 64'(cycle), PTYPE_DATA, '0);
                jobs[f].stale_given = 1;
                n_stale++;
                rsp.mapped = 1;
                rsp.pfa = decoy;
              end else begin
                rsp.mapped = l2p_mapped[f];
                rsp.pfa = l2p_mapped[f] ? l2p_pfa[f] : 0;
              end
              if (pgw_map_code == MOP_LOOKUP_READ && rsp.mapped) readers[reader_key(f, rsp.pfa)]++;
            end
            MOP_RELEASE: begin
              automatic longint key = reader_key(f, int'(pgw_map_pfa));
              n_releases++;
              if (!readers.exists(key) || readers[key] == 0)
                fail($sformatf("release of LFN %h at %h with no reader", pgw_map_lfn, pgw_map_pfa));
              else readers[key]--;
              rsp.mapped = 1;
              rsp.pfa = int'(pgw_map_pfa);
            end
            MOP_UPDATE: begin
              n_updates++;
              if (jobs[f].gc) fail($sformatf("MOP_UPDATE for relocated LFN %h", pgw_map_lfn));
              if (jobs[f].state != J_PASSED) begin
                fail($sformatf(
                     "MOP_UPDATE for LFN %h to %h in state %s; NAND there holds LFN %h",
                     pgw_map_lfn,
                     pgw_map_pfa,
                     jobs[f].state.name(),
                     nand_has.exists(
                         int'(pgw_map_pfa)
                     ) ? nand_mem[nand_key(
                         int'(pgw_map_pfa), 0
                     )][31:0] : 32'hFFFF_FFFF
                     ));
                jobs[f].state = J_PASSED;
                lost = 1;
              end else begin
                if (pgw_map_pfa != PFA_W'(jobs[f].new_pfa))
                  fail($sformatf(
                       "MOP_UPDATE LFN %h: PFA %h, expected %h",
                       pgw_map_lfn,
                       pgw_map_pfa,
                       jobs[f].new_pfa
                       ));
                if (pgw_map_seq != jobs[f].seq)
                  fail($sformatf(
                       "MOP_UPDATE LFN %h: sequence %h, expected %h",
                       pgw_map_lfn,
                       pgw_map_seq,
                       jobs[f].seq
                       ));
                if (!pgw_map_mapped) fail($sformatf("MOP_UPDATE LFN %h: mapped low", pgw_map_lfn));
              end
              // Keep the old mapping when the frame never reached NAND
              if (!lost) begin
                l2p_mapped[f] = pgw_map_mapped;
                l2p_pfa[f] = int'(pgw_map_pfa);
              end
              rsp.mapped = 1;
              rsp.pfa = int'(pgw_map_pfa);
              rsp.finishes = 1;
            end
            MOP_CAS: begin
              n_cas++;
              if (!jobs[f].gc) fail($sformatf("MOP_CAS for cleaned LFN %h", pgw_map_lfn));
              if (jobs[f].state != J_PASSED) begin
                fail($sformatf(
                     "MOP_CAS for LFN %h to %h in state %s; NAND there holds LFN %h",
                     pgw_map_lfn,
                     pgw_map_pfa,
                     jobs[f].state.name(),
                     nand_has.exists(
                         int'(pgw_map_pfa)
                     ) ? nand_mem[nand_key(
                         int'(pgw_map_pfa), 0
                     )][31:0] : 32'hFFFF_FFFF
                     ));
                jobs[f].state = J_PASSED;
                lost = 1;
              end else begin
                if (pgw_map_pfa != PFA_W'(jobs[f].new_pfa))
                  fail($sformatf(
                       "MOP_CAS LFN %h: PFA %h, expected %h",
                       pgw_map_lfn,
                       pgw_map_pfa,
                       jobs[f].new_pfa
                       ));
                if (pgw_map_old != PFA_W'(jobs[f].old_pfa))
                  fail($sformatf(
                       "MOP_CAS LFN %h: old %h, expected the source %h",
                       pgw_map_lfn,
                       pgw_map_old,
                       jobs[f].old_pfa
                       ));
                if (pgw_map_seq != (jobs[f].fresh ? jobs[f].seq : jobs[f].src_seq))
                  fail($sformatf(
                       "MOP_CAS LFN %h: sequence %h, expected %h",
                       pgw_map_lfn,
                       pgw_map_seq,
                       jobs[f].fresh ? jobs[f].seq : jobs[f].src_seq
                       ));
              end
              if (jobs[f].cas_fail && !lost) begin
                // Another writer moved the frame after the copy was made
                automatic
                int
                foreign = make_pfa(
                    foreign_next % NUM_DIES,
                    BLK_FOREIGN,
                    (foreign_next / NUM_DIES / 8) % PAGES,
                    (foreign_next / NUM_DIES) % 8
                );
                foreign_next++;
                nand_store(foreign, frame_lfn[f], (jobs[f].fresh ? jobs[f].seq : jobs[f].src_seq) + 1,
                           PTYPE_DATA, '0);
                note_copy(f, (jobs[f].fresh ? jobs[f].seq : jobs[f].src_seq) + 1);
                l2p_mapped[f] = 1;
                l2p_pfa[f] = foreign;
              end
              rsp.ok = l2p_mapped[f] && l2p_pfa[f] == int'(pgw_map_old);
              if (lost) begin
                // Answer success but keep the old mapping
              end else if (rsp.ok) begin
                l2p_mapped[f] = 1;
                l2p_pfa[f] = int'(pgw_map_pfa);
              end else begin
                jobs[f].cas_failed = 1;
                n_cas_fail++;
              end
              rsp.mapped = 1;
              rsp.pfa = int'(pgw_map_pfa);
              rsp.finishes = 1;
            end
            default: fail($sformatf("unexpected mapping operation %0d", pgw_map_code));
          endcase
        end
        if (respond) begin
          rsp.due = (map_last_due > cycle ? map_last_due : cycle) + $urandom_range(1, 12);
          map_last_due = rsp.due;
          map_q.push_back(rsp);
        end
      end
      map_pgw_rsp_valid <= 0;
      if (map_q.size() != 0 && map_q[0].due <= cycle) begin
        automatic map_rsp_t rsp = map_q.pop_front();
        map_pgw_rsp_valid <= 1;
        map_pgw_rsp_tag <= rsp.tag;
        map_pgw_rsp_mapped <= rsp.mapped;
        map_pgw_rsp_pfa <= PFA_W'(rsp.pfa);
        map_pgw_rsp_ok <= rsp.ok;
        if (rsp.finishes && jobs.exists(rsp.frame) && jobs[rsp.frame].state == J_PASSED)
          jobs[rsp.frame].state = J_MAPPED;
      end

      // Block manager
      blk_pgw_alloc_ready <= ($urandom_range(0, 3) != 0);
      if (pgw_alloc_valid && blk_pgw_alloc_ready) begin
        automatic alloc_rsp_t rsp;
        automatic bit late_fail = 0;
        checks++;
        if (pgw_alloc_stream != STREAM_HOST && pgw_alloc_stream != STREAM_GC)
          fail($sformatf("allocation for stream %0d", pgw_alloc_stream));
        rsp.ok = ($urandom_range(0, 7) != 0);
        if (refuse_gc && pgw_alloc_stream == STREAM_GC && int'(pgw_alloc_die) == REFUSE_DIE) begin
          rsp.ok = 0;
          gc_refused++;
        end
        rsp.pfa = 0;
        if (rsp.ok && refuse_gc && gc_refused != 0 && pgw_alloc_stream == STREAM_HOST)
          host_past_refusal++;
        if (rsp.ok) begin
          rsp.pfa = grant_page(int'(pgw_alloc_stream), int'(pgw_alloc_die));
          grant_stream[rsp.pfa] = int'(pgw_alloc_stream);
          // Fail a program in the array on the granted block while the grant is on its
          // way, as when the block manager took the request ahead of the result
          if (!rate_mode && !stop_phase)
            foreach (cpl_q[i])
            if (block_key(prog_rec[cpl_q[i].id].pfa) == block_key(rsp.pfa)) begin
              cpl_q[i].due  = cycle;
              cpl_q[i].pass = 0;
              late_fail = 1;
            end
        end else n_refusals++;
        rsp.due = (alloc_last_due > cycle ? alloc_last_due : cycle) + $urandom_range(1, 30) +
            (late_fail ? 8 : 0);
        alloc_last_due = rsp.due;
        alloc_q.push_back(rsp);
      end
      blk_pgw_alloc_rsp_valid <= 0;
      if (alloc_q.size() != 0 && alloc_q[0].due <= cycle) begin
        automatic alloc_rsp_t rsp = alloc_q.pop_front();
        // Count grants that reach a block whose program failed after the request
        if (rsp.ok && bad_block.exists(block_key(rsp.pfa))) n_failed_block_grants++;
        blk_pgw_alloc_rsp_valid <= 1;
        blk_pgw_alloc_rsp_ok <= rsp.ok;
        blk_pgw_alloc_rsp_pfa <= PFA_W'(rsp.pfa);
        if (rsp.ok) begin
          total_held++;
          if (grant_stream[rsp.pfa] == int'(STREAM_HOST)) begin
            host_held++;
            host_on_die[(rsp.pfa >> PFA_DIE_LSB) % NUM_DIES]++;
            host_since[(rsp.pfa >> PFA_DIE_LSB) % NUM_DIES] = cycle;
          end
          if (host_held > host_held_max) host_held_max = host_held;
          if (host_held > HOST_DESC_LIMIT)
            fail($sformatf("host stream holds %0d page pairs, limit %0d", host_held, HOST_DESC_LIMIT
                 ));
          if (total_held > TOTAL_DESC)
            fail($sformatf("%0d page pairs held, %0d descriptors", total_held, TOTAL_DESC));
        end
      end
      // A die with a host page pair granted and not yet completed shows in pgw_host_busy
      if (!pwr_stop)
        for (int d = 0; d < NUM_DIES; d++)
        if (host_on_die[d] > 0 && cycle - host_since[d] >= 3) begin
          host_busy_checks++;
          if (!pgw_host_busy[d])
            fail($sformatf("die %0d holds %0d host page pairs, but pgw_host_busy is clear", d,
                           host_on_die[d]));
        end

      if (pgw_pres_valid) begin
        checks++;
        if (!pres_expect.exists(int'(pgw_pres_pfa)))
          fail($sformatf("program result for %h not expected", pgw_pres_pfa));
        else begin
          if (pgw_pres_pass != pres_pass[int'(pgw_pres_pfa)])
            fail($sformatf(
                 "program result for %h: pass %0d, expected %0d",
                 pgw_pres_pfa,
                 pgw_pres_pass,
                 pres_pass[int'(pgw_pres_pfa)]
                 ));
          pres_expect.delete(int'(pgw_pres_pfa));
        end
      end

      // Hole reads
      sch_pgw_nrd_ready <= ($urandom_range(0, 3) != 0);
      if (pgw_nrd_valid && sch_pgw_nrd_ready) begin
        n_hole_reads++;
        checks++;
        if (pgw_nrd_tag[NTAG_W-1-:NCLIENT_W] != NCLIENT_HOLE)
          fail($sformatf(
               "hole read tag %h has client %0d", pgw_nrd_tag, pgw_nrd_tag[NTAG_W-1-:NCLIENT_W]));
        if (pgw_nrd_host) fail("hole read marked host class");
        if (pgw_nrd_fmask == '0) fail("hole read with an empty frame mask");
        for (int i = 0; i < FRAMES_PER_PAIR; i++)
        if (pgw_nrd_fmask[i])
          hole_q.push_back('{due: cycle + $urandom_range(20, 300),
                           pfa: (int'(pgw_nrd_pfa) & ~7) | i, fidx: i, tag: pgw_nrd_tag});
      end
      if (rd_active && sch_pgw_rd_valid && pgw_rd_ready) begin
        rd_beat++;
        if (rd_beat == PACKET_BEATS) rd_active = 0;
      end
      if (!rd_active) begin
        automatic int i = pick_hole();
        if (i >= 0) begin
          build_hole_packet(hole_q[i]);
          hole_q.delete(i);
          rd_active = 1;
          rd_beat   = 0;
        end
      end
      sch_pgw_rd_valid <= rd_active;
      if (rd_active) begin
        sch_pgw_rd_data <= rd_pkt[rd_beat];
        sch_pgw_rd_last <= (rd_beat == PACKET_BEATS - 1);
        sch_pgw_rd_user <= rd_user;
      end

      // Nothing new is offered or allocated after the stop
      if (pwr_stop && pgw_prg_valid && !prg_valid_prev) fail("program offered after pwr_stop");
      // A page request registered in the cycle of the stop still goes out
      if (stop_prev && pgw_alloc_valid && !alloc_valid_prev) fail("page requested after pwr_stop");
      stop_prev <= pwr_stop;
      prg_valid_prev <= pgw_prg_valid && !sch_pgw_prg_ready;
      alloc_valid_prev <= pgw_alloc_valid && !blk_pgw_alloc_ready;

      // Program commands
      if (pgw_prg_valid && sch_pgw_prg_ready) begin
        automatic prog_t p;
        automatic int pp = int'(pgw_prg_pfa);
        automatic int bk = block_key(pp);
        automatic int page = (pp >> PFA_PAGE_LSB) & ((1 << PAGE_W) - 1);
        sch_pgw_prg_ready <= 0;
        checks++;
        if (pp % FRAMES_PER_PAIR != 0) fail($sformatf("program PFA %h not a page pair", pp));
        if (!grant_stream.exists(pp))
          fail($sformatf("program of page %h that was not granted", pp));
        if (programmed.exists(pp)) fail($sformatf("page %h programmed twice", pp));
        if (bad_block.exists(bk))
          fail($sformatf("program of page %h on a block whose program failed", pp));
        if (last_page.exists(bk) && page <= last_page[bk])
          fail($sformatf("program of page %0d after page %0d of the same block", page, last_page[bk]
               ));
        if (die_programming((pp >> PFA_DIE_LSB) % NUM_DIES))
          fail($sformatf("program of page %h while its die has a program in flight", pp));
        if (prg_q.size() != 0 || collecting)
          fail($sformatf("program of page %h while another page pair waits for its pull or streams", pp));
        if (pgw_prg_tag[NTAG_W-1-:NCLIENT_W] != NCLIENT_PROGRAM)
          fail($sformatf(
               "program tag %h has client %0d", pgw_prg_tag, pgw_prg_tag[NTAG_W-1-:NCLIENT_W]));
        foreach (prg_q[i])
        if (prog_rec[prg_q[i]].tag == pgw_prg_tag) fail("program tag reused while in flight");
        last_page[bk] = page;
        programmed[pp] = 1;
        p.pfa = pp;
        p.tag = pgw_prg_tag;
        p.stream = grant_stream.exists(pp) ? grant_stream[pp] : -1;
        prog_rec[prog_count] = p;
        prg_q.push_back(prog_count);
        prog_count++;
        n_programs++;
      end else begin
        sch_pgw_prg_ready <= (rate_mode || $urandom_range(0, 3) != 0) && prg_q.size() < 4;
      end

      // Pull program data as a scheduler issues the commands: in order per die, and now and then
      // a younger program of an idle die first
      if (sch_pgw_pull_valid && pgw_pull_ready) begin
        sch_pgw_pull_valid <= 0;
        pulling = 0;
        collecting = 1;
        collect_id = prg_q[pull_index];
        prg_q.delete(pull_index);
        collect_count   = 0;
        rate_pull_cycle = cycle;
        if (pull_index != 0) n_pull_reorder++;
      end else if (!pulling && !collecting && prg_q.size() != 0 && cycle >= pull_due) begin
        pull_index = 0;
        if (!rate_mode && $urandom_range(0, 3) == 0) begin
          automatic int pick = $urandom_range(0, prg_q.size() - 1);
          automatic int die = (prog_rec[prg_q[pick]].pfa >> PFA_DIE_LSB) % NUM_DIES;
          automatic bit older_same_die = 0;
          for (int i = 0; i < pick; i++)
          if ((prog_rec[prg_q[i]].pfa >> PFA_DIE_LSB) % NUM_DIES == die) older_same_die = 1;
          if (!older_same_die) pull_index = pick;
        end
        pulling = 1;
        sch_pgw_pull_valid <= 1;
        sch_pgw_pull_tag   <= prog_rec[prg_q[pull_index]].tag;
      end
      sch_pgw_wd_ready <= rate_mode || ($urandom_range(0, 7) != 0);
      if (pgw_wd_valid && sch_pgw_wd_ready) begin
        if (!collecting) fail("program data without a pull");
        else begin
          if (pgw_wd_last != (collect_count % PACKET_BEATS == PACKET_BEATS - 1))
            fail($sformatf("program data beat %0d: last %0d", collect_count, pgw_wd_last));
          prog_buf[collect_count] = pgw_wd_data;
          collect_count++;
          if (collect_count == PAIR_BEATS) begin
            automatic bit pass = rate_mode || ($urandom_range(0, 7) != 0);
            collecting = 0;
            stream_busy += cycle - rate_pull_cycle + 1;
            stream_pairs++;
            if (rate_mode) begin
              automatic int took = cycle - rate_pull_cycle + 1;
              rate_pairs++;
              rate_sum += took;
              if (took > rate_worst) rate_worst = took;
              if (rate_first_end < 0) rate_first_end = cycle;
              rate_last_end = cycle;
            end
            check_program(collect_id);
            for (int b = 0; b < PAIR_BEATS; b++)
            prog_store[longint'(collect_id)*PAIR_BEATS+longint'(b)] = prog_buf[b];
            cpl_q.push_back('{due: cycle + $urandom_range(50, 800), id: collect_id, pass: pass});
            pull_due = rate_mode ? cycle : cycle + $urandom_range(0, 40);
            last_progress = cycle;
          end
        end
      end

      // Program completions in any order
      sch_pgw_cpl_valid <= 0;
      begin
        automatic int pick = -1;
        automatic int count = 0;
        for (int i = 0; i < cpl_q.size(); i++)
        if (cpl_q[i].due <= cycle &&
              !(hold_host && prog_rec[cpl_q[i].id].stream == int'(STREAM_HOST) &&
                (prog_rec[cpl_q[i].id].pfa >> PFA_DIE_LSB) % NUM_DIES < NUM_DIES / 2)) begin
          count++;
          if ($urandom_range(1, count) == 1) pick = i;
        end
        if (pick >= 0) begin
          sch_pgw_cpl_valid <= 1;
          sch_pgw_cpl_tag   <= prog_rec[cpl_q[pick].id].tag;
          sch_pgw_cpl_pass  <= cpl_q[pick].pass;
          complete_program(cpl_q[pick].id, cpl_q[pick].pass);
          cpl_q.delete(pick);
        end
      end

      // DRAM requests
      drm_pgw_dmq_ready <= rate_mode || ($urandom_range(0, 3) != 0);
      if (pgw_dmq_valid && drm_pgw_dmq_ready) begin
        automatic longint addr = longint'(pgw_dmq_addr);
        automatic int len = int'(pgw_dmq_len) + 1;
        automatic longint cache_low = longint'(CACHE_BASE) << 12;
        automatic longint staging_low = longint'(STAGING_BASE) << 12;
        automatic longint poison_low = longint'(POISON_BASE) << 12;
        automatic
        bit
        in_staging = addr >= staging_low && addr + len * 32 <= staging_low + STAGING_BYTES;
        automatic bit in_pmap = addr >= poison_low && addr < poison_low + NUM_SETS * NUM_WAYS * 16;
        checks++;
        if (addr % 32 != 0) fail($sformatf("DRAM address %h not beat aligned", addr));
        if (addr % 4096 + len * 32 > 4096) fail($sformatf("DRAM burst at %h crosses 4 KiB", addr));
        if (pgw_dmq_write) begin
          if (!in_staging) fail($sformatf("DRAM write at %h outside staging", addr));
          n_staging_writes++;
          dwr_q.push_back('{beat: addr >> 5, len: len, tag: pgw_dmq_tag, due: 0, done: 0});
        end else begin
          if (in_pmap) begin
            automatic int id = int'((addr - poison_low) / 16) + 1;
            automatic int f = frame_of_set_way(id / NUM_WAYS, id % NUM_WAYS);
            n_pmap_reads++;
            if (len != 1) fail($sformatf("poison map read at %h of %0d beats", addr, len));
            if (f < 0 || !jobs.exists(f) || !jobs[f].poisoned)
              fail($sformatf("poison map read at %h for a frame without poison", addr));
          end else if (!in_staging) begin
            automatic longint index = (addr - cache_low) / 4096;
            automatic
            int
            f = (addr >= cache_low && index < NUM_SETS * NUM_WAYS) ? frame_of_set_way(
                int'(index / NUM_WAYS), int'(index % NUM_WAYS)
            ) : -1;
            n_cache_reads++;
            if (f < 0 || !jobs.exists(f))
              fail($sformatf("DRAM read at %h outside staging and the frames being cleaned", addr));
            else if (jobs[f].state != J_WAIT && jobs[f].state != J_PLACED &&
                     jobs[f].state != J_FAILED)
              fail($sformatf("cache read of LFN %h in state %s", frame_lfn[f], jobs[f].state.name()
                   ));
            else jobs[f].read_started = 1;
          end
          drd_q.push_back('{beat: addr >> 5, len: len, tag: pgw_dmq_tag,
                          due: cycle + (rate_mode ? RATE_DRAM_LATENCY : $urandom_range(4, 60)),
                          done: 0});
        end
      end
      drm_pgw_dmw_ready <= ($urandom_range(0, 3) != 0);
      if (pgw_dmw_valid && drm_pgw_dmw_ready) begin
        wbuf_data.push_back(pgw_dmw_data);
        wbuf_strb.push_back(pgw_dmw_strb);
        wbuf_last.push_back(pgw_dmw_last);
      end
      while (wbuf_data.size() != 0 && dwr_q.size() != 0) begin
        automatic longint beat = dwr_q[0].beat + longint'(dwr_q[0].done);
        automatic bit last = wbuf_last.pop_front();
        dram[beat] = merge(dram_read(beat), wbuf_data.pop_front(), wbuf_strb.pop_front());
        if (last != (dwr_q[0].done == dwr_q[0].len - 1))
          fail($sformatf("DRAM write beat %0d of %0d: last %0d", dwr_q[0].done, dwr_q[0].len, last
               ));
        dwr_q[0].done++;
        if (dwr_q[0].done == dwr_q[0].len) begin
          automatic dreq_t w = dwr_q.pop_front();
          w.due = (dmb_last_due > cycle ? dmb_last_due : cycle) + $urandom_range(2, 20);
          dmb_last_due = w.due;
          dmb_q.push_back(w);
        end
      end
      drm_pgw_dmb_valid <= 0;
      if (dmb_q.size() != 0 && dmb_q[0].due <= cycle) begin
        automatic dreq_t w = dmb_q.pop_front();
        drm_pgw_dmb_valid <= 1;
        drm_pgw_dmb_tag   <= w.tag;
      end
      if (!drd_active) begin
        automatic int i = pick_dram_read();
        if (i >= 0) begin
          drd_cur = drd_q[i];
          drd_q.delete(i);
          drd_active = 1;
        end
      end
      drm_pgw_dmr_valid <= 0;
      if (drd_active) begin
        drm_pgw_dmr_valid <= 1;
        drm_pgw_dmr_data  <= dram_read(drd_cur.beat + longint'(drd_cur.done));
        drm_pgw_dmr_last  <= (drd_cur.done == drd_cur.len - 1);
        drm_pgw_dmr_tag   <= drd_cur.tag;
        drd_cur.done++;
        if (drd_cur.done == drd_cur.len) drd_active = 0;
      end

      // Optional trace of the page writer's requests
      if (trace) begin
        if (pgw_map_valid && map_pgw_ready)
          $display(
              "%0d map op %0d lfn %h pfa %h old %h seq %h tag %h",
              cycle,
              pgw_map_code,
              pgw_map_lfn,
              pgw_map_pfa,
              pgw_map_old,
              pgw_map_seq,
              pgw_map_tag
          );
        if (map_pgw_rsp_valid)
          $display(
              "%0d map rsp tag %h mapped %0d pfa %h ok %0d",
              cycle,
              map_pgw_rsp_tag,
              map_pgw_rsp_mapped,
              map_pgw_rsp_pfa,
              map_pgw_rsp_ok
          );
        if (pgw_nrd_valid && sch_pgw_nrd_ready)
          $display(
              "%0d hole read pfa %h fmask %b tag %h", cycle, pgw_nrd_pfa, pgw_nrd_fmask, pgw_nrd_tag
          );
        if (pgw_prg_valid || pgw_prg_valid != prg_valid_seen)
          $display(
              "%0d program pfa %h tag %h ready %0d",
              cycle,
              pgw_prg_pfa,
              pgw_prg_tag,
              sch_pgw_prg_ready
          );
        if (sch_pgw_cpl_valid)
          $display("%0d program cpl tag %h pass %0d", cycle, sch_pgw_cpl_tag, sch_pgw_cpl_pass);
        if (pgw_alloc_valid && blk_pgw_alloc_ready)
          $display("%0d alloc stream %0d die %0d", cycle, pgw_alloc_stream, pgw_alloc_die);
        if (blk_pgw_alloc_rsp_valid)
          $display(
              "%0d alloc rsp ok %0d pfa %h", cycle, blk_pgw_alloc_rsp_ok, blk_pgw_alloc_rsp_pfa
          );
        if (evc_job_valid && pgw_evc_job_ready)
          $display(
              "%0d evc job lfn %h way %0d vmask %h die %0d",
              cycle,
              evc_job_lfn,
              evc_job_way,
              evc_job_vmask,
              evc_job_die
          );
        if (gc_job_valid && pgw_gc_job_ready)
          $display(
              "%0d gc job lfn %h way %0d vmask %h src %h die %0d",
              cycle,
              gc_job_lfn,
              gc_job_way,
              gc_job_vmask,
              gc_job_src_pfa,
              gc_job_die
          );
        if (pgw_dop_valid && pgw_dop_ready)
          $display(
              "%0d dop %0d lfn %h way %0d flags %b",
              cycle,
              pgw_dop_code,
              pgw_dop_lfn,
              pgw_dop_way,
              pgw_dop_flags
          );
        if (pgw_dmq_valid && drm_pgw_dmq_ready)
          $display(
              "%0d dram %s addr %h len %0d tag %h",
              cycle,
              pgw_dmq_write ? "write" : "read",
              pgw_dmq_addr,
              pgw_dmq_len,
              pgw_dmq_tag
          );
        if (pgw_evc_job_ready != evc_ready_seen)
          $display("%0d evc ready %0d", cycle, pgw_evc_job_ready);
        if (pgw_evc_done_valid) $display("%0d evc done lfn %h", cycle, pgw_evc_done_lfn);
        if (pgw_gc_done_valid) $display("%0d gc done lfn %h", cycle, pgw_gc_done_lfn);
      end

      prg_valid_seen <= pgw_prg_valid;
      evc_ready_seen <= pgw_evc_job_ready;

      // Error log
      for (int lane = 0; lane < PGW_ERR_LANES; lane++) begin
        if (pgw_err_valid[lane]) begin
          automatic logic [ERR_CODE_W-1:0] code = pgw_err_code[lane*ERR_CODE_W+:ERR_CODE_W];
          automatic logic [ERR_INFO_W-1:0] info = pgw_err_info[lane*ERR_INFO_W+:ERR_INFO_W];
          if (code == ERR_PROGRAM_FAIL) begin
            n_err_prog_fail++;
            if (lane != 0) fail($sformatf("program failure logged on lane %0d", lane));
            if (!failed_pfa.exists(int'(info) & ~7))
              fail($sformatf("program failure logged for %h, which did not fail", info));
          end else begin
            n_err_other++;
            if (lane != 1) fail($sformatf("hole data error code %0d logged on lane %0d", code, lane));
          end
        end
      end
    end
  end

  task automatic print_progress(string phase);
    $display("%0d %s: evictor %0d/%0d, GC %0d/%0d, programs %0d (%0d failed), host held %0d, %0d busy checks",
             cycle, phase, n_evc_done, n_evc_issued, n_gc_done, n_gc_issued, n_programs,
             n_prog_fail, host_held, host_busy_checks);
  endtask

  // Wait for every job to finish
  task automatic drain(string phase);
    automatic int start = cycle;
    while (jobs.size() != 0 || evc_job_valid || gc_job_valid) begin
      @(posedge clk);
      if ((cycle - start) % 10000 == 0) print_progress(phase);
    end
  endtask

  initial begin
    int jobs_target;
    if (!$value$plusargs("jobs=%d", jobs_target)) jobs_target = 300;
    build_crc_table();
    release_rsp = $test$plusargs("release_rsp");
    trace = $test$plusargs("trace");
    void'($value$plusargs("max_errors=%d", max_errors));
    rst_n = 1'b0;
    reg_base_cache = CACHE_BASE;
    reg_base_staging = STAGING_BASE;
    reg_base_poison = POISON_BASE;
    evc_job_poison = 0;
    gc_job_poison = 0;
    pwr_seq_valid = 0;
    pwr_seq_value = '0;
    pwr_seq_limit = '1;
    pwr_stop = 0;
    evc_job_valid = 0;
    gc_job_valid = 0;
    gc_job_clean = 0;

    // Give 70 % of the frames an old copy in NAND, a few of them with poisoned beats
    for (int d = 0; d < NUM_DIES; d++) next_block[d] = BLK_FIRST_FREE;
    for (int f = 0; f < NUM_FRAMES; f++) begin
      frame_lfn[f] = ($urandom_range(0, 1023) << 10) | (frame_way(f) << SET_BITS) | frame_set(f);
      frame_of_lfn[frame_lfn[f]] = f;
      l2p_mapped[f] = ($urandom_range(0, 9) < 7);
      l2p_pfa[f] = make_pfa(f % NUM_DIES, BLK_PRELOAD, (f / NUM_DIES) / 8, (f / NUM_DIES) % 8);
      if (l2p_mapped[f]) begin
        automatic logic [127:0] poison = '0;
        if ($urandom_range(0, 9) == 0)
          poison = {$urandom(), $urandom(), $urandom(), $urandom()} &
              {$urandom(), $urandom(), $urandom(), $urandom()} &
              {$urandom(), $urandom(), $urandom(), $urandom()};
        nand_store(l2p_pfa[f], frame_lfn[f], 64'($urandom_range(1, 1000)), PTYPE_DATA, poison);
        note_copy(f, nand_mem[nand_key(l2p_pfa[f], 0)][SP0_SEQ_LSB+:64]);
      end
    end

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (20) @(posedge clk);
    pwr_seq_value <= SEQ_START;
    pwr_seq_valid <= 1;
    @(posedge clk);
    pwr_seq_valid <= 0;
    repeat (5) @(posedge clk);

    // Random cleaning with a few relocations
    $display("tb_iol_page_writer: random cleaning and relocation, %0d jobs", jobs_target);
    evc_enable = 1;
    gc_enable = 1;
    gc_budget = -1;
    evc_cap = 40;
    while (n_evc_done < jobs_target) begin
      @(posedge clk);
      if (cycle % 10000 == 0) print_progress("random");
    end
    evc_enable = 0;
    gc_enable  = 0;
    drain("random drain");
    print_progress("random done");
    $display(
        "tb_iol_page_writer: random phase: %0d page pairs, %0d frames, stream busy %0d of %0d cycles",
        stream_pairs, n_evc_done + n_gc_done, int'(stream_busy), cycle);

    // Refuse every GC page pair on one die; host page pairs must still be granted meanwhile
    if ($test$plusargs("gc_refused")) begin
      automatic int start = cycle;
      $display("tb_iol_page_writer: GC page pairs refused on die %0d, host cleaning must go on",
               REFUSE_DIE);
      refuse_gc  = 1;
      evc_enable = 1;
      gc_enable  = 1;
      // Send one relocation to the refusing die, which random bursts often miss
      forced_die = REFUSE_DIE;
      forced_gc.push_back('{frame: pick_free_frame(1), fresh: 0});
      while (cycle - start < 30000 && host_past_refusal < 8) begin
        @(posedge clk);
        last_progress = cycle;
      end
      $display(
          "tb_iol_page_writer: %0d GC refusals on die %0d, %0d host page pairs granted after the first",
          gc_refused, REFUSE_DIE, host_past_refusal);
      if (gc_refused == 0) fail("no GC page pair was refused on the refusing die");
      if (host_past_refusal == 0)
        fail("no host page pair was granted while GC page pairs were refused");
      refuse_gc  = 0;
      evc_enable = 0;
      gc_enable  = 0;
      drain("refusal drain");
      // End the relocation burst here, so that the next phase picks its own dies
      gc_burst = 0;
    end

    // Hold host program completions to saturate the host stream; relocations must still finish
    begin
      automatic int start = cycle;
      automatic int gc_before;
      $display("tb_iol_page_writer: host stream saturated, relocations must still be programmed");
      hold_host = 1;
      evc_enable = 1;
      evc_cap = 200;
      while (cycle - start < 40000 && !(host_held >= HOST_DESC_LIMIT && cycle - start > 6000)) begin
        @(posedge clk);
        last_progress = cycle;
      end
      print_progress("saturated");
      if (host_held < HOST_DESC_LIMIT)
        $display("note: host stream reached %0d page pairs while saturated", host_held);
      evc_enable = 0;
      gc_before = n_gc_done;
      gc_budget = 4;
      gc_rate = 19;
      // Start a new burst, because one left from the random phase keeps its die
      gc_burst = 0;
      gc_enable = 1;
      start = cycle;
      while (n_gc_done < gc_before + 4 && cycle - start < 20000) begin
        @(posedge clk);
        last_progress = cycle;
      end
      if (n_gc_done < gc_before + 4)
        fail($sformatf(
             "only %0d of 4 relocation jobs finished while the host stream was saturated",
             n_gc_done - gc_before
             ));
      else $display("%0d relocations finished while the host stream was saturated", cycle);
      gc_enable = 0;
      hold_host = 0;
      hold_end  = cycle;
    end
    drain("saturation drain");
    repeat (2000) @(posedge clk);

    // A GC page pair left partly filled takes a frame cleaned after the pair opened. The
    // frame's fresh number must be above that of its cleaned copy.
    begin
      automatic int start = cycle;
      automatic int keep_alive = 0;
      automatic int first = pick_free_frame(1);
      automatic int late_given = 0;
      automatic int late_joined = 0;
      automatic int late_given_frames[$];
      automatic int evc_before;
      automatic int last_gc;
      automatic int late_cycle;
      $display("tb_iol_page_writer: GC page pair left open while host cleaning writes its next sources");
      forced_die = NUM_DIES - 1;
      forced_gc.push_back('{frame: first, fresh: 1});
      while (forced_gc.size() != 0 || gc_job_valid) @(posedge clk);
      last_gc = cycle;
      late_watch = 1;
      late_since = cycle;
      evc_before = n_evc_issued;
      evc_enable = 1;
      evc_cap = 8;
      // Keep the GC page pair open with relocations of its die, each within the page
      // writer's idle limit, until a cleaned frame is back, and leave a slot for it
      while (late_frames.size() == 0 && keep_alive < FRAMES_PER_PAIR - 2 && cycle - start < 40000) begin
        @(posedge clk);
        if (n_evc_issued >= evc_before + 8) evc_enable = 0;
        if (cycle - last_gc >= 2000) begin
          automatic int f = pick_free_frame(1);
          if (f >= 0) begin
            forced_gc.push_back('{frame: f, fresh: 0});
            keep_alive++;
            while (forced_gc.size() != 0 || gc_job_valid) @(posedge clk);
            last_gc = cycle;
          end
        end
      end
      evc_enable = 0;
      late_watch = 0;
      late_cycle = cycle;
      while (late_frames.size() != 0 && late_given < FRAMES_PER_PAIR - 1 - keep_alive) begin
        late_given_frames.push_back(late_frames[0]);
        forced_gc.push_back('{frame: late_frames.pop_front(), fresh: 1});
        late_given++;
      end
      late_frames.delete();
      drain("open GC pair drain");
      foreach (late_given_frames[i])
      if (prog_of_frame.exists(late_given_frames[i]) && prog_of_frame.exists(first) &&
          prog_of_frame[late_given_frames[i]] == prog_of_frame[first])
        late_joined++;
      $display("tb_iol_page_writer: %0d relocations kept the pair open, %0d of %0d frames cleaned since it opened joined it, %0d cycles after it opened",
               keep_alive, late_joined, late_given, late_cycle - late_since);
      if (late_joined == 0) fail("no frame cleaned after the GC page pair opened joined it");
    end

    // Program stream rate with DRAM otherwise idle and the channel always ready
    begin
      automatic int start = cycle;
      automatic int interval;
      $display("tb_iol_page_writer: program stream rate, %0d page pairs of full frames",
               RATE_PAIRS);
      rate_mode = 1;
      evc_enable = 1;
      evc_cap = 64;
      while (rate_pairs < RATE_PAIRS && cycle - start < RATE_PAIRS * 4 * PAIR_BEATS) @(posedge clk);
      evc_enable = 0;
      drain("rate drain");
      rate_mode = 0;
      if (rate_pairs < RATE_PAIRS) begin
        fail($sformatf("only %0d page pairs streamed in the rate phase", rate_pairs));
      end else begin
        interval = (rate_last_end - rate_first_end) / (rate_pairs - 1);
        $display("tb_iol_page_writer: program stream rate: %0d page pairs of %0d beats",
                 rate_pairs, PAIR_BEATS);
        $display("tb_iol_page_writer: pull to last beat mean %0d, worst %0d cycles (limit %0d)",
                 int'(rate_sum / rate_pairs), rate_worst, RATE_LIMIT);
        $display("tb_iol_page_writer: %0d cycles per page pair back to back (limit %0d)", interval,
                 RATE_LIMIT);
        if (rate_worst > RATE_LIMIT)
          fail($sformatf(
               "a page pair took %0d cycles from its pull, limit %0d", rate_worst, RATE_LIMIT));
        if (interval > RATE_LIMIT)
          fail($sformatf("page pairs streamed every %0d cycles, limit %0d", interval, RATE_LIMIT));
      end
    end
    print_progress("end");

    // Power stop in mid-traffic: commanded page pairs are kept, the others released
    begin
      automatic int start = cycle;
      $display("tb_iol_page_writer: pwr_stop with both streams busy");
      stop_phase = 1;
      evc_enable = 1;
      evc_cap = 200;
      gc_budget = -1;
      gc_rate = 19;
      gc_enable = 1;
      while (cycle - start < 30000 && total_held < 6) @(posedge clk);
      repeat ($urandom_range(0, 400)) @(posedge clk);
      // Stop while a page pair that will pass is in its array, so that a kept page
      // pair always finishes
      while (cycle - start < 60000 && !passing_in_array()) @(posedge clk);
      print_progress("stop");
      pwr_stop <= 1;
      stop_cycle = cycle;
      // A page pair that failed before the stop and waits for a new page is released,
      // unless its reissue is already offered to the scheduler
      foreach (prog_failed_pending[k]) failed_before_stop[k] = 1;
      // Jobs picked before the stop still arrive
      repeat (300) @(posedge clk);
      evc_enable = 0;
      gc_enable  = 0;
      start = cycle;
      while ((jobs.size() != 0 || evc_job_valid || gc_job_valid || prg_q.size() != 0 ||
              cpl_q.size() != 0 || collecting) && cycle - start < 60000) begin
        @(posedge clk);
        last_progress = cycle;
      end
      print_progress("stopped");
      if (jobs.size() != 0) fail($sformatf("%0d jobs never finished after pwr_stop", jobs.size()));
      foreach (prog_failed_pending[id]) if (failed_before_stop.exists(id)) n_stop_fail++;
      $display("tb_iol_page_writer: after pwr_stop %0d frames let go, %0d released, %0d kept, %0d kept programs ended, %0d failed",
               n_let_go, n_released, n_kept_done, n_kept_programs, n_stop_fail);
      // A kept page pair of relocations alone lets go of no frame, and a kept program
      // may fail, so a kept page pair is counted by its program
      if (n_let_go == 0 || n_released == 0 || n_kept_programs == 0)
        fail("the stop phase let go, released or kept nothing");
    end

    // Final checks
    foreach (readers[key])
    if (readers[key] != 0)
      fail($sformatf(
           "LFN %h at %h: %0d reader counts never released",
           frame_lfn[int'(key>>32)],
           key & 64'hFFFF_FFFF,
           readers[key]
           ));
    foreach (pres_expect[pfa])
    if (!pres_pass[pfa])
      fail($sformatf("failed program %h never reported to the block manager", pfa));
    foreach (prog_failed_pending[id])
    if (!failed_before_stop.exists(id))
      fail($sformatf("failed program %h never reissued", prog_rec[id].pfa));
    if (hole_q.size() != 0 || rd_active) fail("hole packets left unread");
    if (drd_q.size() != 0 || dwr_q.size() != 0 || wbuf_data.size() != 0)
      fail("DRAM requests left unfinished");
    if (prg_q.size() != 0 || cpl_q.size() != 0 || collecting) fail("programs left unfinished");
    if (map_q.size() != 0 || dir_q.size() != 0) fail("responses left unsent");
    if (n_err_prog_fail != n_prog_fail)
      fail($sformatf("%0d program failures logged, %0d injected", n_err_prog_fail, n_prog_fail));
    if (pgw_seq_next <= max_seq)
      fail($sformatf("next sequence %h not above the largest used %h", pgw_seq_next, max_seq));
    if (n_programs < 20 || n_prog_fail == 0 || n_reissue == 0 || n_stale == 0 || n_uncorr == 0 ||
        n_cas_fail == 0 || n_empty_slots == 0 || n_mutations == 0 || n_refusals == 0 ||
        n_relocate_only == 0 || n_pmap_reads == 0 || n_fresh_gc == 0 || n_fresh_rewritten == 0)
      fail("a stimulus class was never exercised");
    $display("tb_iol_page_writer: %0d programs, %0d failed, %0d reissued, %0d empty slots",
             n_programs, n_prog_fail, n_reissue, n_empty_slots);
    $display("tb_iol_page_writer: %0d pages given up on failed blocks, %0d of them granted after the failure",
             n_moved_grants, n_failed_block_grants);
    $display("tb_iol_page_writer: %0d lookups, %0d releases, %0d stale, %0d uncorrectable",
             n_lookups, n_releases, n_stale, n_uncorr);
    $display(
        "tb_iol_page_writer: %0d updates, %0d CAS (%0d failed), %0d CLEAN_DONE (%0d with full LFN)",
        n_updates, n_cas, n_cas_fail, n_clean_done, n_full_lfn);
    $display("tb_iol_page_writer: %0d cache reads, %0d staging writes, %0d host writes mid-job",
             n_cache_reads, n_staging_writes, n_mutations);
    $display("tb_iol_page_writer: GC done ok %0d, not ok %0d; host stream peak %0d", n_gc_ok,
             n_gc_not_ok, host_held_max);
    $display("tb_iol_page_writer: %0d pages granted and unused; %0d other error log entries",
             total_held, n_err_other);
    $display("tb_iol_page_writer: %0d pulls ahead of an older program", n_pull_reorder);
    $display("tb_iol_page_writer: %0d fresh numbers checked (%0d GC), %0d above a copy this unit wrote",
             n_fresh_checked, n_fresh_gc, n_fresh_rewritten);
    $display("tb_iol_page_writer: longest job %0d cycles, %0d relocations without holes",
             max_latency, n_gc_full);
    if (errors == 0) $display("PASS tb_iol_page_writer: %0d checks", checks);
    else $fatal(1, "FAIL tb_iol_page_writer: %0d errors", errors);
    $finish;
  end

endmodule
