// Miss handler unit test

module tb_iol_miss;

  parameter int MISS_ENTRIES = 8;
  parameter int NUM_SETS = 16;

  `include "iol_defs.vh"
  `include "iol_nand.vh"

  localparam int BASE_W = DRAM_ADDR_W - 12;
  localparam int POOL = 40;
  localparam logic [LFN_W-1:0] LFN_BASE = 29'h0010_0000;
  localparam logic [BASE_W-1:0] BASE_CACHE = 22'h00_1000;
  localparam logic [BASE_W-1:0] BASE_POISON = 22'h00_2000;
  localparam int WATCHDOG_CYCLES = 40000;
  localparam int DRAIN_CYCLES = 60000;

  // Fill and read outcomes of the NAND model
  localparam int HEALTH_GOOD = 0;
  localparam int HEALTH_UNCORR = 1;
  localparam int HEALTH_CRC = 2;
  localparam int HEALTH_STALE = 3;
  localparam int STALE_TRIES = 4;
  localparam int FILL_CLOSE_BOUND = 150;

  logic                       clk;
  logic                       rst_n;
  logic [         BASE_W-1:0] reg_base_cache;
  logic [         BASE_W-1:0] reg_base_poison;
  logic                       dir_mis_valid;
  logic [          MEV_W-1:0] dir_mis_code;
  logic [          LFN_W-1:0] dir_mis_lfn;
  logic [          WAY_W-1:0] dir_mis_way;
  logic [         LINE_W-1:0] dir_mis_line;
  logic [          TAG_W-1:0] dir_mis_tag;
  logic [    BYTE_MASK_W-1:0] dir_mis_bmask;
  logic                       mis_dir_space;
  logic                       mis_dir_credit;
  logic                       mis_dop_valid;
  logic                       mis_dop_ready;
  logic [          DOP_W-1:0] mis_dop_code;
  logic [          LFN_W-1:0] mis_dop_lfn;
  logic [          WAY_W-1:0] mis_dop_way;
  logic [    LINE_MASK_W-1:0] mis_dop_mask;
  logic [    LINE_MASK_W-1:0] mis_dop_mask2;
  logic [        DFLAG_W-1:0] mis_dop_flags;
  logic                       dir_mis_rsp_valid;
  logic [         DRSP_W-1:0] dir_mis_rsp_code;
  logic [          WAY_W-1:0] dir_mis_rsp_way;
  logic [          LFN_W-1:0] dir_mis_rsp_lfn;
  logic [    LINE_MASK_W-1:0] dir_mis_rsp_vmask;
  logic [    LINE_MASK_W-1:0] dir_mis_rsp_dmask;
  logic [        WFLAG_W-1:0] dir_mis_rsp_flags;
  logic                       mis_hst_replay_valid;
  logic [         RTAG_W-1:0] mis_hst_replay_tag;
  logic                       mis_hrd_valid;
  logic                       mis_hrd_ready;
  logic [         RTAG_W-1:0] mis_hrd_tag;
  logic                       mis_hrd_beat;
  logic [         DATA_W-1:0] mis_hrd_data;
  logic                       mis_hrd_err;
  logic                       mis_map_valid;
  logic                       map_mis_ready;
  logic [          MOP_W-1:0] mis_map_code;
  logic [          LFN_W-1:0] mis_map_lfn;
  logic [          PFA_W-1:0] mis_map_pfa;
  logic [          PFA_W-1:0] mis_map_old;
  logic                       mis_map_mapped;
  logic [          SEQ_W-1:0] mis_map_seq;
  logic [          TAG_W-1:0] mis_map_tag;
  logic                       map_mis_rsp_valid;
  logic [          TAG_W-1:0] map_mis_rsp_tag;
  logic                       map_mis_rsp_mapped;
  logic [          PFA_W-1:0] map_mis_rsp_pfa;
  logic                       map_mis_rsp_ok;
  logic                       mis_nrd_valid;
  logic                       sch_mis_nrd_ready;
  logic [          PFA_W-1:0] mis_nrd_pfa;
  logic [FRAMES_PER_PAIR-1:0] mis_nrd_fmask;
  logic                       mis_nrd_host;
  logic [         NTAG_W-1:0] mis_nrd_tag;
  logic                       sch_mis_rd_valid;
  logic                       mis_rd_ready;
  logic [         DATA_W-1:0] sch_mis_rd_data;
  logic                       sch_mis_rd_last;
  logic [     NRD_USER_W-1:0] sch_mis_rd_user;
  logic                       mis_dmq_valid;
  logic                       drm_mis_dmq_ready;
  logic                       mis_dmq_write;
  logic [    DRAM_ADDR_W-1:0] mis_dmq_addr;
  logic [         DLEN_W-1:0] mis_dmq_len;
  logic [          TAG_W-1:0] mis_dmq_tag;
  logic                       mis_dmw_valid;
  logic                       drm_mis_dmw_ready;
  logic [         DATA_W-1:0] mis_dmw_data;
  logic [         STRB_W-1:0] mis_dmw_strb;
  logic                       mis_dmw_last;
  logic                       drm_mis_dmr_valid;
  logic [         DATA_W-1:0] drm_mis_dmr_data;
  logic                       drm_mis_dmr_last;
  logic [          TAG_W-1:0] drm_mis_dmr_tag;
  logic                       drm_mis_dmb_valid;
  logic [          TAG_W-1:0] drm_mis_dmb_tag;
  logic                       mis_err_valid;
  logic [     ERR_CODE_W-1:0] mis_err_code;
  logic [     ERR_INFO_W-1:0] mis_err_info;

  iol_miss #(
      .MISS_ENTRIES(MISS_ENTRIES),
      .NUM_SETS    (NUM_SETS)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .reg_base_cache      (reg_base_cache),
      .reg_base_poison     (reg_base_poison),
      .dir_mis_valid       (dir_mis_valid),
      .dir_mis_code        (dir_mis_code),
      .dir_mis_lfn         (dir_mis_lfn),
      .dir_mis_way         (dir_mis_way),
      .dir_mis_line        (dir_mis_line),
      .dir_mis_tag         (dir_mis_tag),
      .dir_mis_bmask       (dir_mis_bmask),
      .mis_dir_space       (mis_dir_space),
      .mis_dir_credit      (mis_dir_credit),
      .mis_dop_valid       (mis_dop_valid),
      .mis_dop_ready       (mis_dop_ready),
      .mis_dop_code        (mis_dop_code),
      .mis_dop_lfn         (mis_dop_lfn),
      .mis_dop_way         (mis_dop_way),
      .mis_dop_mask        (mis_dop_mask),
      .mis_dop_mask2       (mis_dop_mask2),
      .mis_dop_flags       (mis_dop_flags),
      .dir_mis_rsp_valid   (dir_mis_rsp_valid),
      .dir_mis_rsp_code    (dir_mis_rsp_code),
      .dir_mis_rsp_way     (dir_mis_rsp_way),
      .dir_mis_rsp_lfn     (dir_mis_rsp_lfn),
      .dir_mis_rsp_vmask   (dir_mis_rsp_vmask),
      .dir_mis_rsp_dmask   (dir_mis_rsp_dmask),
      .dir_mis_rsp_flags   (dir_mis_rsp_flags),
      .mis_hst_replay_valid(mis_hst_replay_valid),
      .mis_hst_replay_tag  (mis_hst_replay_tag),
      .mis_hrd_valid       (mis_hrd_valid),
      .mis_hrd_ready       (mis_hrd_ready),
      .mis_hrd_tag         (mis_hrd_tag),
      .mis_hrd_beat        (mis_hrd_beat),
      .mis_hrd_data        (mis_hrd_data),
      .mis_hrd_err         (mis_hrd_err),
      .mis_map_valid       (mis_map_valid),
      .map_mis_ready       (map_mis_ready),
      .mis_map_code        (mis_map_code),
      .mis_map_lfn         (mis_map_lfn),
      .mis_map_pfa         (mis_map_pfa),
      .mis_map_old         (mis_map_old),
      .mis_map_mapped      (mis_map_mapped),
      .mis_map_seq         (mis_map_seq),
      .mis_map_tag         (mis_map_tag),
      .map_mis_rsp_valid   (map_mis_rsp_valid),
      .map_mis_rsp_tag     (map_mis_rsp_tag),
      .map_mis_rsp_mapped  (map_mis_rsp_mapped),
      .map_mis_rsp_pfa     (map_mis_rsp_pfa),
      .map_mis_rsp_ok      (map_mis_rsp_ok),
      .mis_nrd_valid       (mis_nrd_valid),
      .sch_mis_nrd_ready   (sch_mis_nrd_ready),
      .mis_nrd_pfa         (mis_nrd_pfa),
      .mis_nrd_fmask       (mis_nrd_fmask),
      .mis_nrd_host        (mis_nrd_host),
      .mis_nrd_tag         (mis_nrd_tag),
      .sch_mis_rd_valid    (sch_mis_rd_valid),
      .mis_rd_ready        (mis_rd_ready),
      .sch_mis_rd_data     (sch_mis_rd_data),
      .sch_mis_rd_last     (sch_mis_rd_last),
      .sch_mis_rd_user     (sch_mis_rd_user),
      .mis_dmq_valid       (mis_dmq_valid),
      .drm_mis_dmq_ready   (drm_mis_dmq_ready),
      .mis_dmq_write       (mis_dmq_write),
      .mis_dmq_addr        (mis_dmq_addr),
      .mis_dmq_len         (mis_dmq_len),
      .mis_dmq_tag         (mis_dmq_tag),
      .mis_dmw_valid       (mis_dmw_valid),
      .drm_mis_dmw_ready   (drm_mis_dmw_ready),
      .mis_dmw_data        (mis_dmw_data),
      .mis_dmw_strb        (mis_dmw_strb),
      .mis_dmw_last        (mis_dmw_last),
      .drm_mis_dmr_valid   (drm_mis_dmr_valid),
      .drm_mis_dmr_data    (drm_mis_dmr_data),
      .drm_mis_dmr_last    (drm_mis_dmr_last),
      .drm_mis_dmr_tag     (drm_mis_dmr_tag),
      .drm_mis_dmb_valid   (drm_mis_dmb_valid),
      .drm_mis_dmb_tag     (drm_mis_dmb_tag),
      .mis_err_valid       (mis_err_valid),
      .mis_err_code        (mis_err_code),
      .mis_err_info        (mis_err_info)
  );

  // ---------------------------------------------------------------------------
  // Reference model state

  // Directory view of each pool frame
  bit                     present         [POOL];
  bit                     fillq           [POOL];
  bit                     filling         [POOL];
  bit   [LINE_MASK_W-1:0] vmask           [POOL];
  bit   [LINE_MASK_W-1:0] commit_vmask    [POOL];
  bit   [BYTE_MASK_W-1:0] bmask           [POOL]    [LINE_MASK_W];
  bit   [   POISON_W-1:0] expect_poison   [POOL];
  int                     write_pending   [POOL];
  bit                     poison_seen     [POOL];

  // Fixed per run: mapping and media health
  bit                     mapped          [POOL];
  int                     health          [POOL];
  bit   [   POISON_W-1:0] spare_poison    [POOL];

  // Stale packets in a row per NAND read tag
  int                     stale_tries     [int];
  int                     readers         [POOL];

  // DRAM contents and the expected host view, by beat address
  logic [     DATA_W-1:0] dram            [longint];
  logic [     DATA_W-1:0] shadow          [longint];

  // Host read tags
  int                     tag_lfn         [ 128];
  int                     tag_line        [ 128];
  bit                     tag_wait        [ 128];
  bit                     tag_ok          [ 128];
  bit                     tag_around      [ 128];
  int                     tag_beats       [ 128];

  int                     credits;
  int                     seed;
  int                     cycles;
  int                     resets;
  bit                     release_rsp;
  int                     late_wait_pct;
  int                     cycle;
  int                     errors;
  int                     idle;
  int                     phase_read_pct;
  int                     phase_part_pct;
  int                     phase_full_pct;
  int                     phase_evict_pct;
  int                     phase_event_pct;
  bit                     generate_on;
  bit                     hot;
  int                     hot_base;

  // Statistics
  int                     n_new;
  int                     n_wait;
  int                     n_around;
  int                     n_part;
  int                     n_replay;
  int                     n_close;
  int                     n_poison_frames;
  int                     n_stale;
  int                     n_stale_limit;
  int                     n_spare_poison;
  int                     n_hrd;
  int                     n_resets;
  int                     n_refused;
  int                     n_late_wait;

  // Stand-in queues
  typedef struct {
    longint due;
    logic [TAG_W-1:0] tag;
    bit mapped;
    logic [PFA_W-1:0] pfa;
  } map_rsp_t;
  map_rsp_t map_q[$];

  typedef struct {
    longint due;
    logic [DOP_W-1:0] code;
    logic [LFN_W-1:0] lfn;
    logic [WAY_W-1:0] way;
    logic [LINE_MASK_W-1:0] mask;
    logic [LINE_MASK_W-1:0] mask2;
    logic [DFLAG_W-1:0] flags;
  } dop_t;
  dop_t dop_q[$];

  typedef struct {
    longint due;
    logic [PFA_W-1:0] pfa;
    logic [NTAG_W-1:0] tag;
  } nrd_t;
  nrd_t nrd_q[$];

  typedef struct {
    logic [DRAM_ADDR_W-1:0] addr;
    int len;
    logic [TAG_W-1:0] tag;
    int beats;
  } wreq_t;
  wreq_t wreq_q[$];

  typedef struct {
    longint due;
    logic [TAG_W-1:0] tag;
    int frame;
  } dmb_t;
  dmb_t dmb_q[$];
  int wreq_frame_q[$];

  typedef struct {
    logic [ERR_CODE_W-1:0] code;
    logic [ERR_INFO_W-1:0] info;
  } err_t;
  err_t err_q[$];

  // Directory outputs leave in processing order after a pipeline delay
  typedef struct {
    longint due;
    bit is_event;
    logic [MEV_W-1:0] code;
    logic [LFN_W-1:0] lfn;
    logic [WAY_W-1:0] way;
    logic [LINE_W-1:0] line;
    logic [TAG_W-1:0] tag;
    logic [BYTE_MASK_W-1:0] bmask;
    logic [DRSP_W-1:0] rsp_code;
    logic [LINE_MASK_W-1:0] vmask;
  } dir_out_t;
  dir_out_t dir_q[$];
  longint last_dir_due;

  function automatic int events_in_flight();
    int n = 0;
    foreach (dir_q[k]) if (dir_q[k].is_event) n++;
    return n;
  endfunction

  function automatic longint dir_due(int lo, int hi);
    longint d = longint'(cycle) + longint'($urandom_range(lo, hi));
    if (d < last_dir_due) d = last_dir_due;
    last_dir_due = d;
    return d;
  endfunction

  typedef struct {
    int kind;
    int i;
    int line;
    logic [BYTE_MASK_W-1:0] mask;
  } op_t;
  op_t directed_q[$];

  // NAND packet in flight
  logic [DATA_W-1:0] pkt[PACKET_BEATS];
  logic [NRD_USER_W-1:0] pkt_user;
  bit pkt_active;
  int pkt_beat;

  // ---------------------------------------------------------------------------
  // Helpers

  task automatic fail(input string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
    if (errors >= 10) $fatal(1, "FAIL: tb_iol_miss: too many errors");
  endtask

  function automatic logic [LFN_W-1:0] lfn_of(int i);
    return LFN_BASE + LFN_W'(i);
  endfunction

  function automatic int index_of_lfn(logic [LFN_W-1:0] lfn);
    longint d = longint'(lfn) - longint'(LFN_BASE);
    if (d < 0 || d >= POOL) return -1;
    return int'(d);
  endfunction

  function automatic logic [WAY_W-1:0] way_of(int i);
    return WAY_W'(i / NUM_SETS);
  endfunction

  function automatic int fidx_of(int i);
    return (i % NUM_SETS) * NUM_WAYS + (i / NUM_SETS);
  endfunction

  function automatic logic [PFA_W-1:0] pfa_of(int i);
    logic [DIE_W-1:0] die = DIE_W'(i % 16);
    logic [BLK_W-1:0] blk = BLK_W'(3 + i);
    logic [PAGE_W-1:0] page = PAGE_W'((i * 5) % 2048);
    logic plane = 1'(i / 3);
    logic [SLOT_W-1:0] slot = SLOT_W'(i % 4);
    return {die, blk, page, plane, slot};
  endfunction

  function automatic int index_of_pfa(logic [PFA_W-1:0] pfa);
    for (int i = 0; i < POOL; i++) begin
      if (pfa_of(i) == pfa) return i;
    end
    return -1;
  endfunction

  function automatic logic [DATA_W-1:0] nand_beat(int i, int k);
    logic [DATA_W-1:0] v;
    for (int w = 0; w < 8; w++) begin
      v[32*w+:32] = (32'(i) * 32'h9E37_79B1) ^ (32'(k) * 32'h85EB_CA77) ^
          (32'(w) * 32'hC2B2_AE3D) ^ 32'h27D4_EB2F;
    end
    return v;
  endfunction

  function automatic longint frame_addr(int i);
    return (longint'(BASE_CACHE) + longint'(fidx_of(i))) * 4096;
  endfunction

  function automatic longint poison_beat_addr(int i);
    return ((longint'(BASE_POISON) * 4096 + longint'(fidx_of(i)) * 16) / 32) * 32;
  endfunction

  // CRC-32C, reflected, one byte at a time
  function automatic logic [31:0] crc_beat(logic [31:0] crc, logic [DATA_W-1:0] beat);
    for (int b = 0; b < 32; b++) begin
      crc = crc ^ {24'h0, beat[8*b+:8]};
      for (int j = 0; j < 8; j++) begin
        crc = crc[0] ? ((crc >> 1) ^ 32'h82F6_3B78) : (crc >> 1);
      end
    end
    return crc;
  endfunction

  // Expected fill value of one byte
  function automatic logic [7:0] fill_byte(int i, int beat_in_frame, int byte_index);
    logic [DATA_W-1:0] b;
    if (!mapped[i] || health[i] != HEALTH_GOOD) return 8'h00;

    b = nand_beat(i, beat_in_frame);
    return b[8*byte_index+:8];
  endfunction

  // A packet that fails its CRC may leave its data in the bytes no host write covers
  function automatic bit fill_defined(int i);
    return !(mapped[i] && health[i] == HEALTH_CRC);
  endfunction

  function automatic logic [DATA_W-1:0] garbage(longint addr);
    logic [DATA_W-1:0] v;
    for (int w = 0; w < 8; w++) v[32*w+:32] = $urandom;
    return v;
  endfunction

  // Apply a byte-strobed write to a beat map entry
  function automatic logic [DATA_W-1:0] merge(logic [DATA_W-1:0] old, logic [DATA_W-1:0] data,
                                              logic [STRB_W-1:0] strb);
    for (int b = 0; b < STRB_W; b++) if (strb[b]) old[8*b+:8] = data[8*b+:8];
    return old;
  endfunction

  function automatic logic [DATA_W-1:0] dram_get(longint addr);
    if (!dram.exists(addr)) dram[addr] = garbage(addr);
    return dram[addr];
  endfunction

  // Trash a frame in DRAM, as a replacement would leave it
  task automatic trash_frame(int i);
    for (int k = 0; k < BEATS_PER_FRAME; k++) begin
      longint a = frame_addr(i) + 32 * k;
      dram[a]   = garbage(a);
      shadow[a] = dram[a];
    end
  endtask

  // Host write into DRAM as the directory's hit path would do it
  task automatic host_write(int i, int line, logic [BYTE_MASK_W-1:0] m);
    for (int b = 0; b < 2; b++) begin
      longint a = frame_addr(i) + 64 * line + 32 * b;
      logic [DATA_W-1:0] d;
      for (int w = 0; w < 8; w++) d[32*w+:32] = $urandom;
      dram[a]   = merge(dram_get(a), d, m[32*b+:32]);
      shadow[a] = merge(shadow.exists(a) ? shadow[a] : dram[a], d, m[32*b+:32]);
    end
  endtask

  // Check a frame after its fill closed
  task automatic check_frame(int i);
    for (int line = 0; line < LINES_PER_FRAME; line++) begin
      for (int b = 0; b < 2; b++) begin
        longint a = frame_addr(i) + 64 * line + 32 * b;
        logic [DATA_W-1:0] want = shadow.exists(a) ? shadow[a] : dram_get(a);
        if (!commit_vmask[i][line]) begin
          for (int k = 0; k < 32; k++) begin
            if (!bmask[i][line][32*b+k]) begin
              want[8*k+:8] = fill_defined(i) ? fill_byte(i, 2 * line + b, k) : dram_get(a) [8*k+:8];
            end
          end
        end
        if (dram_get(a) !== want) begin
          fail($sformatf(
               "frame %0d line %0d beat %0d: DRAM %h, expected %h", i, line, b, dram_get(a), want));
        end
        shadow[a] = want;
      end
    end
  endtask

  // Beats a fill poisons: every uncovered one of a bad frame, or those its spare beat lists
  function automatic bit [POISON_W-1:0] poison_of(int i);
    bit [POISON_W-1:0] p = '0;
    bit [POISON_W-1:0] listed = (health[i] == HEALTH_GOOD) ? spare_poison[i] : '1;
    if (!mapped[i]) return p;
    for (int line = 0; line < LINES_PER_FRAME; line++) begin
      if (!commit_vmask[i][line]) begin
        p[2*line]   = listed[2*line] && bmask[i][line][31:0] == 0;
        p[2*line+1] = listed[2*line+1] && bmask[i][line][63:32] == 0;
      end
    end
    return p;
  endfunction

  // Clear the model for a reset
  task automatic model_reset();
    for (int i = 0; i < POOL; i++) begin
      present[i] = 0;
      fillq[i] = 0;
      filling[i] = 0;
      vmask[i] = '0;
      write_pending[i] = 0;
      readers[i] = 0;
      for (int l = 0; l < LINE_MASK_W; l++) bmask[i][l] = '0;
      trash_frame(i);
    end
    for (int t = 0; t < 128; t++) begin
      tag_wait[t]   = 0;
      tag_around[t] = 0;
      tag_beats[t]  = 0;
    end
    credits = MISS_ENTRIES;
    map_q.delete();
    dop_q.delete();
    dir_q.delete();
    nrd_q.delete();
    wreq_q.delete();
    wreq_frame_q.delete();
    dmb_q.delete();
    err_q.delete();
    stale_tries.delete();
    pkt_active = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Directory stand-in: host operations and fill operations

  task automatic send_event(logic [MEV_W-1:0] code, int i, int line, int tag,
                            logic [BYTE_MASK_W-1:0] m);
    dir_out_t o;
    o.due      = dir_due(0, 6);
    o.is_event = 1;
    o.code     = code;
    o.lfn      = lfn_of(i);
    o.way      = way_of(i);
    o.line     = LINE_W'(line);
    o.tag      = TAG_W'(tag);
    o.bmask    = m;
    dir_q.push_back(o);
  endtask

  task automatic send_response(logic [DRSP_W-1:0] code, logic [LINE_MASK_W-1:0] vmask);
    dir_out_t o;
    o.due      = dir_due(0, 2);
    o.is_event = 0;
    o.rsp_code = code;
    o.vmask    = vmask;
    dir_q.push_back(o);
  endtask

  // Deliver due outputs, one event and one response per cycle at most
  task automatic deliver_dir();
    bit event_sent = 0;
    bit rsp_sent = 0;
    dir_mis_valid <= 1'b0;
    dir_mis_rsp_valid <= 1'b0;
    while (dir_q.size() != 0 && dir_q[0].due <= cycle) begin
      if (dir_q[0].is_event && !event_sent) begin
        dir_mis_valid <= 1'b1;
        dir_mis_code  <= dir_q[0].code;
        dir_mis_lfn   <= dir_q[0].lfn;
        dir_mis_way   <= dir_q[0].way;
        dir_mis_line  <= dir_q[0].line;
        dir_mis_tag   <= dir_q[0].tag;
        dir_mis_bmask <= dir_q[0].bmask;
        event_sent = 1;
      end else if (!dir_q[0].is_event && !rsp_sent) begin
        dir_mis_rsp_valid <= 1'b1;
        dir_mis_rsp_code  <= dir_q[0].rsp_code;
        dir_mis_rsp_vmask <= dir_q[0].vmask;
        rsp_sent = 1;
      end else break;
      void'(dir_q.pop_front());
    end
  endtask

  // Queue a read-wait that looked up before the close but reaches the unit after its response.
  // The directory never lets a response pass an older event, so this stands in for an event
  // held back by a slower directory; the unit must replay such an orphan at once.
  task automatic send_late_wait(int i);
    dir_out_t o;
    int t = free_tag();
    int line = $urandom_range(LINE_MASK_W - 1);
    if (t < 0 || vmask[i][line] || !mis_dir_space || events_in_flight() >= 4) return;
    tag_wait[t] = 1;
    tag_ok[t]   = 0;
    tag_lfn[t]  = i;
    tag_line[t] = line;
    o.due       = last_dir_due + longint'($urandom_range(3, 8));
    last_dir_due = o.due;
    o.is_event  = 1;
    o.code      = MEV_READ_WAIT;
    o.lfn       = lfn_of(i);
    o.way       = way_of(i);
    o.line      = LINE_W'(line);
    o.tag       = TAG_W'(t);
    o.bmask     = '0;
    dir_q.push_back(o);
    n_wait++;
    n_late_wait++;
  endtask

  function automatic int free_tag();
    int start = $urandom_range(127);
    for (int k = 0; k < 128; k++) begin
      int t = (start + k) % 128;
      if (!tag_wait[t] && !tag_around[t]) return t;
    end
    return -1;
  endfunction

  // Pick one host operation and answer it as the directory would
  task automatic host_op(input int forced_kind, input int forced_i, input int forced_line,
                         input logic [BYTE_MASK_W-1:0] forced_mask);
    int i = (forced_i >= 0) ? forced_i : hot ? hot_base + $urandom_range(
        2
    ) : $urandom_range(
        POOL - 1
    );
    int line = (forced_line >= 0) ? forced_line : hot ? $urandom_range(
        3
    ) : $urandom_range(
        LINES_PER_FRAME - 1
    );
    int r = $urandom_range(99);
    int kind;
    logic [BYTE_MASK_W-1:0] m;
    if (forced_kind >= 0) kind = forced_kind;
    else if (r < phase_read_pct) kind = 0;
    else if (r < phase_read_pct + phase_part_pct) kind = 1;
    else if (r < phase_read_pct + phase_part_pct + phase_full_pct) kind = 2;
    else kind = 3;

    case (kind)
      0: begin
        int t = free_tag();
        if (t < 0) return;
        if (present[i] && vmask[i][line]) return;
        if (present[i] && fillq[i]) begin
          tag_wait[t] = 1;
          tag_ok[t]   = 0;
          tag_lfn[t]  = i;
          tag_line[t] = line;
          send_event(MEV_READ_WAIT, i, line, t, '0);
          n_wait++;
        end else if (credits > 0) begin
          if (!present[i]) begin
            present[i] = 1;
            vmask[i]   = '0;
            trash_frame(i);
          end
          fillq[i] = 1;
          for (int l = 0; l < LINE_MASK_W; l++) bmask[i][l] = '0;
          credits--;
          tag_wait[t] = 1;
          tag_ok[t]   = 0;
          tag_lfn[t]  = i;
          tag_line[t] = line;
          send_event(MEV_READ_NEW, i, line, t, '0);
          n_new++;
        end else begin
          tag_around[t] = 1;
          tag_lfn[t]    = i;
          tag_line[t]   = line;
          tag_beats[t]  = 0;
          send_event(MEV_READ_AROUND, i, line, t, '0);
          n_around++;
        end
      end
      1: begin
        if (forced_mask != '0) m = forced_mask;
        else begin
          m = {$urandom, $urandom};
          case (hot ? 3 : $urandom_range(
              4
          ))
            0: m[63:32] = '0;
            1: m[31:0] = '0;
            2: ;
            default: begin
              // A few bytes, so that later merges still add bits
              m = '0;
              repeat ($urandom_range(1, 3)) m[$urandom_range(63)] = 1'b1;
            end
          endcase
          if (m == '0) m[0] = 1'b1;
        end
        if (present[i] && vmask[i][line]) begin
          host_write(i, line, m);
        end else if (present[i] && fillq[i] && filling[i]) begin
          n_refused++;
        end else if (present[i] && fillq[i]) begin
          host_write(i, line, m);
          bmask[i][line] |= m;
          send_event(MEV_PART_MERGE, i, line, 64 + $urandom_range(63), m);
          n_part++;
        end else if (credits > 0) begin
          if (!present[i]) begin
            present[i] = 1;
            vmask[i]   = '0;
            trash_frame(i);
          end
          fillq[i] = 1;
          for (int l = 0; l < LINE_MASK_W; l++) bmask[i][l] = '0;
          credits--;
          host_write(i, line, m);
          bmask[i][line] = m;
          send_event(MEV_PART_NEW, i, line, 64 + $urandom_range(63), m);
          n_part++;
          n_new++;
        end
      end
      2: begin
        if (present[i] && fillq[i] && filling[i] && !vmask[i][line]) begin
          n_refused++;
          return;
        end
        if (!present[i]) begin
          present[i] = 1;
          vmask[i]   = '0;
          trash_frame(i);
        end
        vmask[i][line] = 1'b1;
        host_write(i, line, '1);
      end
      default: begin
        if (present[i] && !fillq[i]) present[i] = 0;
      end
    endcase
  endtask

  // Carry out a directory operation from the miss handler
  task automatic process_dop(dop_t op);
    int i = index_of_lfn(op.lfn);
    if (i < 0 || op.way != way_of(i)) begin
      fail($sformatf("operation for unknown frame %h way %0d", op.lfn, op.way));
      return;
    end
    if ($urandom_range(99) < 5) begin
      send_response(DRSP_REFUSED, '0);
      n_refused++;
      return;
    end
    if (op.code == DOP_FILL_COMMIT) begin
      if (!present[i] || !fillq[i] || filling[i]) begin
        fail($sformatf("commit of frame %0d in wrong state", i));
      end
      filling[i]       = 1;
      commit_vmask[i]  = vmask[i];
      expect_poison[i] = poison_of(i);
      poison_seen[i]   = 0;
      send_response(DRSP_DONE, vmask[i]);
    end else if (op.code == DOP_FILL_CLOSE) begin
      bit [LINE_MASK_W-1:0] want_mask2 = '0;
      send_response(DRSP_DONE, '0);
      if (late_wait_pct > 0 && $urandom_range(99) < late_wait_pct) send_late_wait(i);
      for (int l = 0; l < LINE_MASK_W; l++) want_mask2[l] = bmask[i][l] != 0;
      if (!filling[i]) fail($sformatf("close of frame %0d without commit", i));
      if (op.mask !== ~commit_vmask[i]) begin
        fail($sformatf("close mask %h, expected %h", op.mask, ~commit_vmask[i]));
      end
      if (op.mask2 !== want_mask2) begin
        fail($sformatf("close mask2 %h, expected %h", op.mask2, want_mask2));
      end
      if (op.flags[DFLAG_POISON] !== (expect_poison[i] != 0)) begin
        fail($sformatf(
             "close poison flag %0b for frame %0d, poison %h",
             op.flags[DFLAG_POISON],
             i,
             expect_poison[i]
             ));
      end
      if ((expect_poison[i] != 0) && !poison_seen[i]) begin
        fail($sformatf("frame %0d closed without its poison map write", i));
      end
      if (write_pending[i] != 0) begin
        fail($sformatf("frame %0d closed with %0d writes outstanding", i, write_pending[i]));
      end
      check_frame(i);
      for (int t = 0; t < 128; t++) if (tag_wait[t] && tag_lfn[t] == i) tag_ok[t] = 1;
      if (expect_poison[i] != 0) n_poison_frames++;
      if (expect_poison[i] != 0 && health[i] == HEALTH_GOOD) n_spare_poison++;
      vmask[i]   = '1;
      fillq[i]   = 0;
      filling[i] = 0;
      n_close++;
    end else begin
      fail($sformatf("unexpected directory operation %0d", op.code));
    end
  endtask

  // ---------------------------------------------------------------------------
  // NAND stand-in

  task automatic build_packet(nrd_t r);
    int i = index_of_pfa(r.pfa);
    logic [31:0] crc;
    logic [DATA_W-1:0] beat;
    int fault = $urandom_range(99);
    bit uncorr = 0;
    logic [LFN_W-1:0] spare_lfn = lfn_of(i);
    logic [ERR_CODE_W-1:0] code = '0;
    if (i < 0) begin
      fail($sformatf("NAND read of unknown address %h", r.pfa));
      i = 0;
    end
    // Inject random stale packets short of the limit, and always for a stale frame
    if (health[i] == HEALTH_GOOD && stale_tries[int'(r.tag)] == STALE_TRIES - 1) fault = 99;
    if ((health[i] == HEALTH_GOOD && fault < 8) || health[i] == HEALTH_STALE) begin
      spare_lfn = lfn_of(i) ^ 29'h1;
      code = ERR_STALE;
    end
    pkt[0] = '0;
    pkt[0][SP0_LFN_LSB+:SP0_LFN_W] = {3'b000, spare_lfn};
    pkt[0][SP0_SEQ_LSB+:SEQ_W] = 64'(i + 1);
    pkt[0][SP0_TYPE_LSB+:SP0_TYPE_W] = PTYPE_DATA;
    pkt[1] = '0;
    pkt[1][SP1_POISON_LSB+:POISON_W] = spare_poison[i];
    for (int k = 0; k < BEATS_PER_FRAME; k++) pkt[SPARE_BEATS+k] = nand_beat(i, k);
    crc = 32'hFFFF_FFFF;
    for (int k = 0; k < PACKET_BEATS; k++) crc = crc_beat(crc, pkt[k]);
    pkt[1][SP1_CRC_LSB+:CRC_W] = ~crc;
    if (health[i] == HEALTH_GOOD && fault >= 8 && fault < 14) begin
      for (int k = 0; k < PACKET_BEATS; k++) pkt[k] = '1;
      code = ERR_STALE;
    end
    if (health[i] == HEALTH_CRC) begin
      pkt[SPARE_BEATS+5][17] = ~pkt[SPARE_BEATS+5][17];
      code = ERR_CRC;
    end
    if (health[i] == HEALTH_UNCORR) begin
      uncorr = 1;
      for (int k = 0; k < PACKET_BEATS; k++) pkt[k] = garbage(0);
      code = ERR_UNCORRECTABLE;
    end
    // A stale packet is logged only on the last try, which ends the read
    if (code == ERR_STALE) begin
      n_stale++;
      stale_tries[int'(r.tag)]++;
      if (stale_tries[int'(r.tag)] == STALE_TRIES) begin
        stale_tries[int'(r.tag)] = 0;
        n_stale_limit++;
      end else begin
        code = '0;
      end
    end else begin
      stale_tries[int'(r.tag)] = 0;
    end
    if (code != '0) begin
      err_t e;
      e.code = code;
      e.info = {3'b000, lfn_of(i)};
      err_q.push_back(e);
    end
    pkt_user = '0;
    pkt_user[NRD_TAG_LSB+:NTAG_W] = r.tag;
    pkt_user[NRD_FRAME_LSB+:FRAME_IDX_W] = r.pfa[FRAME_IDX_W-1:0];
    pkt_user[NRD_UNCORR_BIT] = uncorr;
  endtask

  // ---------------------------------------------------------------------------
  // Clock and main loop

  initial clk = 1'b0;
  always #5 clk = ~clk;

  longint last_map_due;
  longint last_dop_due;
  longint last_dmb_due;
  longint last_progress;
  int reset_at[$];
  int last_data_frame = -1;
  bit in_reset;
  bit first_after_reset;
  int rd_ready_pct;
  int out_ready_pct;

  // Pipelined response time that keeps request order
  function automatic longint in_order(longint last, int lo, int hi);
    longint d = cycle + longint'($urandom_range(lo, hi));
    return (d > last) ? d : last;
  endfunction

  // Drive quiet inputs
  task automatic drive_idle();
    dir_mis_valid     <= 1'b0;
    dir_mis_rsp_valid <= 1'b0;
    map_mis_rsp_valid <= 1'b0;
    drm_mis_dmb_valid <= 1'b0;
    sch_mis_rd_valid  <= 1'b0;
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n || in_reset) begin
      drive_idle();
      mis_dop_ready     <= 1'b0;
      map_mis_ready     <= 1'b0;
      sch_mis_nrd_ready <= 1'b0;
      drm_mis_dmq_ready <= 1'b0;
      drm_mis_dmw_ready <= 1'b0;
      mis_hrd_ready     <= 1'b0;
    end else begin
      step();
    end
  end

  task automatic step();
    bit dop_first;

    // Nothing leaves the unit in reset or in the cycle after it
    if (first_after_reset) begin
      if (mis_dir_space) fail("event space reported in the first cycle after reset");
      first_after_reset = 0;
    end

    // Replays: exactly once, after the fill closed
    if (mis_hst_replay_valid) begin
      int t = int'(mis_hst_replay_tag);
      int i = tag_lfn[t];
      if (!tag_wait[t]) fail($sformatf("replay of tag %0d that is not waiting", t));
      else if (!tag_ok[t]) begin
        fail($sformatf("replay of tag %0d before frame %0d closed", t, i));
      end
      tag_wait[t] = 0;
      n_replay++;
      last_progress = cycle;
    end

    // Credits: one per entry
    if (mis_dir_credit) begin
      credits++;
      last_progress = cycle;
      if (credits > MISS_ENTRIES) fail("more credits returned than entries opened");
    end

    // Read-around data
    if (mis_hrd_valid && mis_hrd_ready) begin
      int t = int'(mis_hrd_tag);
      int i = tag_lfn[t];
      int line = tag_line[t];
      if (!tag_around[t]) fail($sformatf("read-around data for tag %0d not waiting", t));
      else begin
        if (mis_hrd_beat != 1'(tag_beats[t])) fail($sformatf("read-around tag %0d beat order", t));
        if (mapped[i] && health[i] != HEALTH_GOOD) begin
          if (!mis_hrd_err) fail($sformatf("read-around of bad frame %0d without error", i));
        end else if (mapped[i] && spare_poison[i][2*line+tag_beats[t]]) begin
          if (!mis_hrd_err) begin
            fail($sformatf(
                 "read-around of poisoned beat %0d of frame %0d without error",
                 2 * line + tag_beats[t],
                 i
                 ));
          end
        end else begin
          logic [DATA_W-1:0] want = mapped[i] ? nand_beat(i, 2 * line + tag_beats[t]) : '0;
          if (mis_hrd_err) fail($sformatf("read-around of frame %0d with error", i));
          if (mis_hrd_data !== want) begin
            fail($sformatf(
                 "read-around frame %0d line %0d beat %0d data %h, expected %h",
                 i,
                 line,
                 tag_beats[t],
                 mis_hrd_data,
                 want
                 ));
          end
        end
        tag_beats[t]++;
        if (tag_beats[t] == 2) begin
          tag_around[t] = 0;
          n_hrd++;
        end
      end
      last_progress = cycle;
    end

    // Error log entries in packet order
    if (mis_err_valid) begin
      if (err_q.size() == 0) fail($sformatf("unexpected error log code %0d", mis_err_code));
      else begin
        err_t e = err_q.pop_front();
        if (mis_err_code !== e.code || mis_err_info !== e.info) begin
          fail($sformatf(
               "error log %0d/%h, expected %0d/%h", mis_err_code, mis_err_info, e.code, e.info));
        end
      end
    end

    // Mapping stand-in
    if (mis_map_valid && map_mis_ready) begin
      int i = index_of_lfn(mis_map_lfn);
      map_rsp_t rsp;
      if (i < 0) fail($sformatf("mapping request for unknown frame %h", mis_map_lfn));
      else if (mis_map_code == MOP_LOOKUP_READ) begin
        if (mapped[i]) readers[i]++;
        rsp.due = in_order(last_map_due, 1, 12);
        last_map_due = rsp.due;
        rsp.tag = mis_map_tag;
        rsp.mapped = mapped[i];
        rsp.pfa = mapped[i] ? pfa_of(i) : '0;
        map_q.push_back(rsp);
      end else if (mis_map_code == MOP_RELEASE) begin
        if (!mapped[i] || mis_map_pfa != pfa_of(i)) fail("release of an unmapped frame");
        else if (readers[i] == 0) fail($sformatf("release of frame %0d with no reader", i));
        else readers[i]--;
        if (release_rsp) begin
          rsp.due = in_order(last_map_due, 1, 12);
          last_map_due = rsp.due;
          rsp.tag = mis_map_tag;
          rsp.mapped = 1'b1;
          rsp.pfa = mis_map_pfa;
          map_q.push_back(rsp);
        end
      end else fail($sformatf("unexpected mapping operation %0d", mis_map_code));
    end
    map_mis_rsp_valid <= 1'b0;
    if (map_q.size() != 0 && map_q[0].due <= cycle) begin
      map_rsp_t rsp = map_q.pop_front();
      map_mis_rsp_valid  <= 1'b1;
      map_mis_rsp_tag    <= rsp.tag;
      map_mis_rsp_mapped <= rsp.mapped;
      map_mis_rsp_pfa    <= rsp.pfa;
      map_mis_rsp_ok     <= 1'b1;
    end
    map_mis_ready <= $urandom_range(99) < 80;

    // NAND read requests
    if (mis_nrd_valid && sch_mis_nrd_ready) begin
      nrd_t r;
      int   i = index_of_pfa(mis_nrd_pfa);
      if (!mis_nrd_host) fail("miss handler read not host class");
      if (mis_nrd_fmask != (8'h01 << mis_nrd_pfa[FRAME_IDX_W-1:0])) fail("read frame mask");
      if (i >= 0 && readers[i] == 0) fail($sformatf("NAND read of frame %0d with no reader", i));
      r.due = cycle + longint'($urandom_range(10, 300));
      r.pfa = mis_nrd_pfa;
      r.tag = mis_nrd_tag;
      nrd_q.push_back(r);
    end
    sch_mis_nrd_ready <= $urandom_range(99) < 70;

    // NAND packets, one at a time, with gaps
    if (sch_mis_rd_valid && mis_rd_ready) begin
      pkt_beat++;
      if (pkt_beat == PACKET_BEATS) pkt_active = 0;
    end
    if (!pkt_active && nrd_q.size() != 0) begin
      int pick = $urandom_range(nrd_q.size() - 1);
      if (nrd_q[pick].due <= cycle) begin
        build_packet(nrd_q[pick]);
        nrd_q.delete(pick);
        pkt_active = 1;
        pkt_beat   = 0;
      end
    end
    if (!(sch_mis_rd_valid && !mis_rd_ready)) begin
      sch_mis_rd_valid <= pkt_active && ($urandom_range(99) < rd_ready_pct);
      sch_mis_rd_data  <= pkt[pkt_beat<PACKET_BEATS?pkt_beat : 0];
      sch_mis_rd_user  <= pkt_user;
      sch_mis_rd_last  <= pkt_beat == PACKET_BEATS - 1;
    end

    // DRAM requests and write data
    if (mis_dmq_valid && drm_mis_dmq_ready) begin
      wreq_t w;
      int frame = -1;
      if (!mis_dmq_write) fail("miss handler DRAM read");
      w.addr  = mis_dmq_addr;
      w.len   = int'(mis_dmq_len) + 1;
      w.tag   = mis_dmq_tag;
      w.beats = 0;
      // Two frames can share a poison map beat, and the poison write follows its own data writes
      for (int i = 0; i < POOL; i++) begin
        if (mis_dmq_addr >= frame_addr(i) && mis_dmq_addr < frame_addr(i) + 4096) frame = i;
        if (mis_dmq_addr == poison_beat_addr(
                i
            ) && filling[i] && expect_poison[i] != 0 && !poison_seen[i] &&
                (frame < 0 || i == last_data_frame))
          frame = i;
      end
      for (int i = 0; i < POOL; i++) begin
        if (mis_dmq_addr >= frame_addr(i) && mis_dmq_addr < frame_addr(i) + 4096)
          last_data_frame = i;
      end
      if (frame < 0) fail($sformatf("DRAM write to unexpected address %h", mis_dmq_addr));
      else write_pending[frame]++;
      wreq_q.push_back(w);
      wreq_frame_q.push_back(frame);
    end
    if (mis_dmw_valid && drm_mis_dmw_ready) begin
      if (wreq_q.size() == 0) fail("DRAM write data ahead of its request");
      else begin
        longint a = longint'(wreq_q[0].addr) + 32 * wreq_q[0].beats;
        int frame = wreq_frame_q[0];
        bit is_poison = 0;
        if (frame >= 0 && a == poison_beat_addr(frame) && wreq_q[0].len == 1) is_poison = 1;
        if (frame >= 0 && is_poison) begin
          logic [STRB_W-1:0] want_strb = (fidx_of(frame) % 2) ? 32'hFFFF_0000 : 32'h0000_FFFF;
          logic [POISON_W-1:0] got = (fidx_of(
              frame
          ) % 2) ? mis_dmw_data[255:128] : mis_dmw_data[127:0];
          if (mis_dmw_strb !== want_strb) fail("poison map strobes");
          if (got !== expect_poison[frame]) begin
            fail($sformatf(
                 "poison mask of frame %0d %h, expected %h", frame, got, expect_poison[frame]));
          end
          poison_seen[frame] = 1;
        end else if (frame >= 0) begin
          int line = int'((a - frame_addr(frame)) / 64);
          int b = int'(((a - frame_addr(frame)) / 32) % 2);
          logic [STRB_W-1:0] want_strb = ~bmask[frame][line][32*b+:32];
          if (!filling[frame]) fail($sformatf("fill write to frame %0d not filling", frame));
          if (commit_vmask[frame][line]) begin
            fail($sformatf("fill write to valid line %0d of frame %0d", line, frame));
          end
          if (mis_dmw_strb !== want_strb) begin
            fail($sformatf(
                 "frame %0d line %0d beat %0d strobes %h, expected %h",
                 frame,
                 line,
                 b,
                 mis_dmw_strb,
                 want_strb
                 ));
          end
          for (int k = 0; k < 32; k++) begin
            if (fill_defined(
                    frame
                ) && mis_dmw_strb[k] && mis_dmw_data[8*k+:8] !== fill_byte(
                    frame, 2 * line + b, k
                )) begin
              fail($sformatf(
                   "frame %0d line %0d beat %0d byte %0d data %h, expected %h",
                   frame,
                   line,
                   b,
                   k,
                   mis_dmw_data[8*k+:8],
                   fill_byte(
                       frame, 2 * line + b, k
                   )
                   ));
              break;
            end
          end
          dram[a] = merge(dram_get(a), mis_dmw_data, mis_dmw_strb);
        end
        wreq_q[0].beats++;
        if (mis_dmw_last != (wreq_q[0].beats == wreq_q[0].len)) fail("DRAM write last");
        if (mis_dmw_last) begin
          dmb_t d;
          d.due = in_order(last_dmb_due, 2, 60);
          last_dmb_due = d.due;
          d.tag = wreq_q[0].tag;
          d.frame = frame;
          dmb_q.push_back(d);
          void'(wreq_q.pop_front());
          void'(wreq_frame_q.pop_front());
        end
      end
    end
    drm_mis_dmb_valid <= 1'b0;
    if (dmb_q.size() != 0 && dmb_q[0].due <= cycle) begin
      dmb_t d = dmb_q.pop_front();
      drm_mis_dmb_valid <= 1'b1;
      drm_mis_dmb_tag   <= d.tag;
      if (d.frame >= 0) write_pending[d.frame]--;
    end
    drm_mis_dmq_ready <= $urandom_range(99) < out_ready_pct;
    drm_mis_dmw_ready <= $urandom_range(99) < out_ready_pct;
    mis_hrd_ready <= $urandom_range(99) < out_ready_pct;

    // Directory operations and host events, in either order within the cycle
    if (mis_dop_valid && mis_dop_ready) begin
      dop_t op;
      op.due = in_order(last_dop_due, 1, 5);
      last_dop_due = op.due;
      op.code = mis_dop_code;
      op.lfn = mis_dop_lfn;
      op.way = mis_dop_way;
      op.mask = mis_dop_mask;
      op.mask2 = mis_dop_mask2;
      op.flags = mis_dop_flags;
      dop_q.push_back(op);
    end
    mis_dop_ready <= $urandom_range(99) < 70;
    dop_first = 1'($urandom_range(1));
    if (dop_first && dop_q.size() != 0 && dop_q[0].due <= cycle) process_dop(dop_q.pop_front());
    if (directed_q.size() != 0 && mis_dir_space && events_in_flight() < 4) begin
      op_t op = directed_q.pop_front();
      host_op(op.kind, op.i, op.line, op.mask);
    end else if (generate_on && mis_dir_space && events_in_flight() < 4 && $urandom_range(
            99
        ) < phase_event_pct) begin
      host_op(-1, -1, -1, '0);
    end
    if (!dop_first && dop_q.size() != 0 && dop_q[0].due <= cycle) process_dop(dop_q.pop_front());
    deliver_dir();
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence

  function automatic bit quiet();
    for (int t = 0; t < 128; t++) if (tag_wait[t] || tag_around[t]) return 0;
    return credits == MISS_ENTRIES && directed_q.size() == 0 && map_q.size() == 0 &&
        dop_q.size() == 0 && dir_q.size() == 0 &&
        nrd_q.size() == 0 && !pkt_active && dmb_q.size() == 0 && wreq_q.size() == 0;
  endfunction

  task automatic set_phase(int p);
    hot = 0;
    case (p % 5)
      0: begin
        phase_read_pct = 60;
        phase_part_pct = 20;
        phase_full_pct = 10;
        phase_evict_pct = 10;
        phase_event_pct = 30;
        rd_ready_pct = 90;
        out_ready_pct = 80;
      end
      1: begin
        phase_read_pct = 85;
        phase_part_pct = 5;
        phase_full_pct = 5;
        phase_evict_pct = 5;
        phase_event_pct = 80;
        rd_ready_pct = 100;
        out_ready_pct = 100;
      end
      2: begin
        phase_read_pct = 30;
        phase_part_pct = 50;
        phase_full_pct = 10;
        phase_evict_pct = 10;
        phase_event_pct = 50;
        rd_ready_pct = 60;
        out_ready_pct = 30;
      end
      3: begin
        phase_read_pct = 50;
        phase_part_pct = 20;
        phase_full_pct = 20;
        phase_evict_pct = 10;
        phase_event_pct = 10;
        rd_ready_pct = 100;
        out_ready_pct = 60;
      end
      default: begin
        // Few frames and lines: merges meet commits, closes and each other
        hot = 1;
        hot_base = $urandom_range(POOL - 3);
        phase_read_pct = 40;
        phase_part_pct = 45;
        phase_full_pct = 5;
        phase_evict_pct = 10;
        phase_event_pct = 90;
        rd_ready_pct = 100;
        out_ready_pct = 90;
      end
    endcase
  endtask

  task automatic do_reset(int length);
    in_reset = 1;
    rst_n <= 1'b0;
    repeat (length) @(posedge clk);
    model_reset();
    @(negedge clk);
    rst_n = 1'b1;
    in_reset = 0;
    first_after_reset = 1;
    n_resets++;
  endtask

  // Show where the unit is stuck
  task automatic dump_state();
    for (int e = 0; e < MISS_ENTRIES; e++) begin
      $display("  entry %0d state %0d lfn %h", e, dut.ent_state_q[e], dut.ent_lfn_q[e]);
    end
    for (int s = 0; s < 32; s++) begin
      if (dut.u_around.as_state_q[s] != 0)
        $display("  around %0d state %0d", s, dut.u_around.as_state_q[s]);
    end
    $display("  ctx states %0d %0d, write engine %0d, rx busy %b capt %b",
             dut.u_fill.cx_state_q[0], dut.u_fill.cx_state_q[1], dut.u_fill.we_state_q,
             dut.u_rx.rx_buf_busy_q, dut.u_rx.rx_capt_busy_q);
    $display("  queues: map %0d dop %0d nrd %0d pkt %0d dmb %0d wreq %0d", map_q.size(),
             dop_q.size(), nrd_q.size(), pkt_active, dmb_q.size(), wreq_q.size());
    for (int t = 0; t < 128; t++)
      if (tag_wait[t] || tag_around[t])
        $display(
            "  tag %0d wait %0d around %0d frame %0d", t, tag_wait[t], tag_around[t], tag_lfn[t]
        );
  endtask

  // Wait until every fill and read-around finished
  task automatic wait_quiet(string what);
    longint start = cycle;
    generate_on = 0;
    while (!quiet()) begin
      @(posedge clk);
      if (cycle - start > DRAIN_CYCLES) begin
        dump_state();
        $fatal(1, "FAIL: tb_iol_miss: %s did not drain (credits %0d)", what, credits);
      end
    end
    repeat (20) @(posedge clk);
  endtask

  // Count corner cases reached inside the unit
  int n_bypass;
  int n_orphan;
  int n_drain_wait;
  int n_reopen;
  longint fill_start[MISS_ENTRIES];
  longint fill_sum;
  longint fill_max;
  int fill_count;
  bit fill_bound_on;
  longint fill_bound_max;
  int fill_bound_count;
  always @(posedge clk) begin
    // Measure from the last beat of a fill's packet to its close
    if (rst_n && sch_mis_rd_valid && mis_rd_ready && sch_mis_rd_last &&
        dut.u_rx.rx_client_q == NCLIENT_FILL) begin
      fill_start[dut.u_rx.rx_index_q[$clog2(MISS_ENTRIES)-1:0]] = cycle;
    end
    if (!rst_n) for (int k = 0; k < MISS_ENTRIES; k++) fill_start[k] = 0;
    if (rst_n && dut.fill_close_valid && fill_start[dut.fill_event_id] != 0) begin
      longint d;
      d = cycle - fill_start[dut.fill_event_id];
      fill_sum += d;
      fill_count++;
      if (d > fill_max) fill_max = d;
      if (fill_bound_on) begin
        fill_bound_count++;
        if (d > fill_bound_max) fill_bound_max = d;
        if (d > FILL_CLOSE_BOUND) begin
          fail($sformatf(
               "fill of entry %0d closed %0d cycles after its last beat", dut.fill_event_id, d));
        end
      end
      fill_start[dut.fill_event_id] = 0;
    end
    if (rst_n && dut.s0_open && dut.s0_lfn == dut.ent_lfn_q[dut.rp_id] && dut.u_replay.rp_state_q != 0)
      n_reopen++;
    if (rst_n && dut.s2_part_q && dut.u_events.s2_bypass_q) n_bypass++;
    if (rst_n && dut.s1_orphan) n_orphan++;
    if (rst_n && dut.s2_part_q && dut.ent_state_q[dut.s2_addr_q[dut.BM_ADDR_W-1:LINE_W]] == 4'd9) begin
      n_drain_wait++;
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (rst_n && generate_on && cycle - last_progress > WATCHDOG_CYCLES && !quiet()) begin
      $fatal(1, "FAIL: tb_iol_miss: watchdog, no progress for %0d cycles", WATCHDOG_CYCLES);
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 200000;
    if (!$value$plusargs("resets=%d", resets)) resets = 3;
    release_rsp = $test$plusargs("release_rsp");
    if (!$value$plusargs("late_wait_pct=%d", late_wait_pct)) late_wait_pct = 0;
    void'($urandom(seed));
    $display("tb_iol_miss: seed %0d, %0d cycles, %0d entries, %0d resets", seed, cycles,
             MISS_ENTRIES, resets);

    for (int i = 0; i < POOL; i++) begin
      mapped[i] = $urandom_range(99) < 75;
      health[i] = HEALTH_GOOD;
      if (i % 7 == 3) health[i] = HEALTH_UNCORR;
      if (i % 11 == 5) health[i] = HEALTH_CRC;
      if (i % 13 == 8) health[i] = HEALTH_STALE;
      spare_poison[i] = '0;
      if (i % 5 == 1 && health[i] == HEALTH_GOOD) begin
        for (int k = 0; k < 6; k++) spare_poison[i][$urandom_range(POISON_W-1)] = 1'b1;
        spare_poison[i][20] = 1'b1;
      end
    end
    // Frame 3 is mapped and uncorrectable for the directed case
    mapped[3] = 1;

    reg_base_cache = BASE_CACHE;
    reg_base_poison = BASE_POISON;
    drm_mis_dmr_valid = 1'b0;
    drm_mis_dmr_data = '0;
    drm_mis_dmr_last = 1'b0;
    drm_mis_dmr_tag = '0;
    dir_mis_rsp_code = '0;
    dir_mis_rsp_vmask = '0;
    dir_mis_rsp_way = '0;
    dir_mis_rsp_lfn = '0;
    dir_mis_rsp_dmask = '0;
    dir_mis_rsp_flags = '0;
    map_mis_rsp_ok = 1'b0;
    cycle = 0;
    errors = 0;
    generate_on = 0;
    set_phase(0);
    // Give the asynchronous reset a falling edge
    rst_n = 1'b1;
    in_reset = 1;
    #1;
    rst_n = 1'b0;
    model_reset();
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    in_reset = 0;
    first_after_reset = 1;
    last_progress = cycle;

    // Directed: partial write and a valid line in an uncorrectable frame
    $display("tb_iol_miss: directed uncorrectable fill of a partly written frame");
    directed_q.push_back('{1, 3, 5, 64'h0000_0000_FFFF_0000});
    directed_q.push_back('{2, 3, 7, '0});
    directed_q.push_back('{0, 3, 9, '0});
    repeat (10) @(posedge clk);
    wait_quiet("directed case");
    if (expect_poison[3][10] !== 1'b0 || expect_poison[3][11] !== 1'b1 ||
        expect_poison[3][14] !== 1'b0 || expect_poison[3][18] !== 1'b1) begin
      $fatal(1, "FAIL: tb_iol_miss: directed poison mask %h", expect_poison[3]);
    end

    // Directed: merges in flight while the fill commits, for a good, a bad and an unmapped frame
    $display("tb_iol_miss: directed merges across commits");
    for (int k = 0; k < 3; k++) begin
      int i;
      i = (k == 0) ? 1 : (k == 1) ? 10 : 2;
      mapped[2] = 0;
      repeat (1500) directed_q.push_back('{1, i, -1, '0});
      wait_quiet("merge storm");
    end

    // Directed: reads and replacements of one frame, so a new entry opens while the old one replays
    $display("tb_iol_miss: directed reopen during replay");
    for (int k = 0; k < 3000; k++) begin
      directed_q.push_back('{($urandom_range(4) == 0) ? 3 : 0, 4, -1, '0});
    end
    wait_quiet("reopen storm");

    // Directed: fills one at a time with a DRAM that never waits, each closing within the bound
    $display("tb_iol_miss: directed fill close bound, %0d cycles after the last beat",
             FILL_CLOSE_BOUND);
    set_phase(1);
    fill_bound_on = 1;
    for (int i = 0; i < POOL; i++) begin
      if (!mapped[i]) continue;
      directed_q.push_back('{3, i, 0, '0});
      directed_q.push_back('{0, i, (3 * i) % LINES_PER_FRAME, '0});
      wait_quiet("fill bound");
    end
    fill_bound_on = 0;
    if (fill_bound_count == 0) fail("no fill measured against the bound");
    $display("tb_iol_miss: %0d fills, last beat to close at most %0d cycles", fill_bound_count,
             fill_bound_max);
    set_phase(0);

    // Random traffic in phases, with resets in mid-traffic
    for (int r = 0; r < resets; r++) reset_at.push_back($urandom_range(cycles / 4, cycles));
    reset_at.sort();
    generate_on = 1;
    for (int p = 0; cycle < cycles; p++) begin
      set_phase(p);
      $display(
          "tb_iol_miss: cycle %0d phase %0d: new %0d wait %0d around %0d part %0d replay %0d close %0d poisoned %0d stale %0d",
          cycle, p % 5, n_new, n_wait, n_around, n_part, n_replay, n_close, n_poison_frames,
          n_stale);
      repeat (5000) begin
        @(posedge clk);
        if (reset_at.size() != 0 && cycle >= reset_at[0]) begin
          void'(reset_at.pop_front());
          $display("tb_iol_miss: reset at cycle %0d", cycle);
          do_reset($urandom_range(1, 6));
          last_progress = cycle;
          generate_on   = 1;
        end
      end
    end

    wait_quiet("final drain");
    for (int i = 0; i < POOL; i++) begin
      if (readers[i] != 0) fail($sformatf("frame %0d left with %0d readers", i, readers[i]));
    end
    if (err_q.size() != 0) fail($sformatf("%0d error log entries missing", err_q.size()));
    if (n_close == 0 || n_around == 0 || n_poison_frames == 0 || n_stale == 0 ||
        n_stale_limit == 0 || n_spare_poison == 0) begin
      fail("traffic did not reach every case");
    end
    if (late_wait_pct > 0 && n_orphan == 0) begin
      fail($sformatf("none of %0d late read-waits found its entry closed", n_late_wait));
    end
    $display(
        "tb_iol_miss: new %0d wait %0d around %0d part %0d replay %0d close %0d poisoned %0d stale %0d refused %0d resets %0d",
        n_new, n_wait, n_around, n_part, n_replay, n_close, n_poison_frames, n_stale, n_refused,
        n_resets);
    $display(
        "tb_iol_miss: reads failed after %0d stale tries %0d, fills with spare-beat poison %0d",
        STALE_TRIES, n_stale_limit, n_spare_poison);
    $display(
        "tb_iol_miss: merged masks bypassed %0d, orphan replays %0d of %0d late read-waits, merges during drain %0d, reopened while replaying %0d",
        n_bypass, n_orphan, n_late_wait, n_drain_wait, n_reopen);
    if (fill_count != 0) begin
      $display(
          "tb_iol_miss: NAND fill from last beat to close: mean %0d, max %0d cycles over %0d fills",
          fill_sum / fill_count, fill_max, fill_count);
    end
    if (errors != 0) $fatal(1, "FAIL: tb_iol_miss: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
