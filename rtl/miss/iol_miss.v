// Miss handler

module iol_miss (
    clk,
    rst_n,
    // region bases
    reg_base_cache,
    reg_base_poison,
    // miss events
    dir_mis_valid,
    dir_mis_code,
    dir_mis_lfn,
    dir_mis_way,
    dir_mis_line,
    dir_mis_tag,
    dir_mis_bmask,
    mis_dir_space,
    mis_dir_credit,
    // directory operations
    mis_dop_valid,
    mis_dop_ready,
    mis_dop_code,
    mis_dop_lfn,
    mis_dop_way,
    mis_dop_mask,
    mis_dop_mask2,
    mis_dop_flags,
    dir_mis_rsp_valid,
    dir_mis_rsp_code,
    dir_mis_rsp_way,
    dir_mis_rsp_lfn,
    dir_mis_rsp_vmask,
    dir_mis_rsp_dmask,
    dir_mis_rsp_flags,
    // replay and read-around data
    mis_hst_replay_valid,
    mis_hst_replay_tag,
    mis_hrd_valid,
    mis_hrd_ready,
    mis_hrd_tag,
    mis_hrd_beat,
    mis_hrd_data,
    mis_hrd_err,
    // mapping
    mis_map_valid,
    map_mis_ready,
    mis_map_code,
    mis_map_lfn,
    mis_map_pfa,
    mis_map_old,
    mis_map_mapped,
    mis_map_seq,
    mis_map_tag,
    map_mis_rsp_valid,
    map_mis_rsp_tag,
    map_mis_rsp_mapped,
    map_mis_rsp_pfa,
    map_mis_rsp_ok,
    // NAND reads
    mis_nrd_valid,
    sch_mis_nrd_ready,
    mis_nrd_pfa,
    mis_nrd_fmask,
    mis_nrd_host,
    mis_nrd_tag,
    sch_mis_rd_valid,
    mis_rd_ready,
    sch_mis_rd_data,
    sch_mis_rd_last,
    sch_mis_rd_user,
    // DRAM
    mis_dmq_valid,
    drm_mis_dmq_ready,
    mis_dmq_write,
    mis_dmq_addr,
    mis_dmq_len,
    mis_dmq_tag,
    mis_dmw_valid,
    drm_mis_dmw_ready,
    mis_dmw_data,
    mis_dmw_strb,
    mis_dmw_last,
    drm_mis_dmr_valid,
    drm_mis_dmr_data,
    drm_mis_dmr_last,
    drm_mis_dmr_tag,
    drm_mis_dmb_valid,
    drm_mis_dmb_tag,
    // error log
    mis_err_valid,
    mis_err_code,
    mis_err_info
);

  parameter MISS_ENTRIES = 32;
  parameter NUM_SETS = 2048;

  `include "iol_defs.vh"
  `include "iol_nand.vh"

  localparam BASE_W = DRAM_ADDR_W - 12;

  input clk;
  input rst_n;

  input [BASE_W-1:0] reg_base_cache;
  input [BASE_W-1:0] reg_base_poison;

  input dir_mis_valid;
  input [MEV_W-1:0] dir_mis_code;
  input [LFN_W-1:0] dir_mis_lfn;
  input [WAY_W-1:0] dir_mis_way;
  input [LINE_W-1:0] dir_mis_line;
  input [TAG_W-1:0] dir_mis_tag;
  input [BYTE_MASK_W-1:0] dir_mis_bmask;
  output mis_dir_space;
  output mis_dir_credit;

  output mis_dop_valid;
  input mis_dop_ready;
  output [DOP_W-1:0] mis_dop_code;
  output [LFN_W-1:0] mis_dop_lfn;
  output [WAY_W-1:0] mis_dop_way;
  output [LINE_MASK_W-1:0] mis_dop_mask;
  output [LINE_MASK_W-1:0] mis_dop_mask2;
  output [DFLAG_W-1:0] mis_dop_flags;
  input dir_mis_rsp_valid;
  input [DRSP_W-1:0] dir_mis_rsp_code;
  input [WAY_W-1:0] dir_mis_rsp_way;
  input [LFN_W-1:0] dir_mis_rsp_lfn;
  input [LINE_MASK_W-1:0] dir_mis_rsp_vmask;
  input [LINE_MASK_W-1:0] dir_mis_rsp_dmask;
  input [WFLAG_W-1:0] dir_mis_rsp_flags;

  output mis_hst_replay_valid;
  output [RTAG_W-1:0] mis_hst_replay_tag;
  output mis_hrd_valid;
  input mis_hrd_ready;
  output [RTAG_W-1:0] mis_hrd_tag;
  output mis_hrd_beat;
  output [DATA_W-1:0] mis_hrd_data;
  output mis_hrd_err;

  output mis_map_valid;
  input map_mis_ready;
  output [MOP_W-1:0] mis_map_code;
  output [LFN_W-1:0] mis_map_lfn;
  output [PFA_W-1:0] mis_map_pfa;
  output [PFA_W-1:0] mis_map_old;
  output mis_map_mapped;
  output [SEQ_W-1:0] mis_map_seq;
  output [TAG_W-1:0] mis_map_tag;
  input map_mis_rsp_valid;
  input [TAG_W-1:0] map_mis_rsp_tag;
  input map_mis_rsp_mapped;
  input [PFA_W-1:0] map_mis_rsp_pfa;
  input map_mis_rsp_ok;

  output mis_nrd_valid;
  input sch_mis_nrd_ready;
  output [PFA_W-1:0] mis_nrd_pfa;
  output [FRAMES_PER_PAIR-1:0] mis_nrd_fmask;
  output mis_nrd_host;
  output [NTAG_W-1:0] mis_nrd_tag;
  input sch_mis_rd_valid;
  output mis_rd_ready;
  input [DATA_W-1:0] sch_mis_rd_data;
  input sch_mis_rd_last;
  input [NRD_USER_W-1:0] sch_mis_rd_user;

  output mis_dmq_valid;
  input drm_mis_dmq_ready;
  output mis_dmq_write;
  output [DRAM_ADDR_W-1:0] mis_dmq_addr;
  output [DLEN_W-1:0] mis_dmq_len;
  output [TAG_W-1:0] mis_dmq_tag;
  output mis_dmw_valid;
  input drm_mis_dmw_ready;
  output [DATA_W-1:0] mis_dmw_data;
  output [STRB_W-1:0] mis_dmw_strb;
  output mis_dmw_last;
  input drm_mis_dmr_valid;
  input [DATA_W-1:0] drm_mis_dmr_data;
  input drm_mis_dmr_last;
  input [TAG_W-1:0] drm_mis_dmr_tag;
  input drm_mis_dmb_valid;
  input [TAG_W-1:0] drm_mis_dmb_tag;

  output mis_err_valid;
  output [ERR_CODE_W-1:0] mis_err_code;
  output [ERR_INFO_W-1:0] mis_err_info;

  // Unit sizes
  localparam EID_W = $clog2(MISS_ENTRIES);
  localparam INDEX_W = NTAG_W - NCLIENT_W;
  localparam BM_ADDR_W = EID_W + LINE_W;
  localparam FB_ADDR_W = 8;
  localparam INFLIGHT_W = 5;
  localparam [NCLIENT_W-1:0] MTAG_RELEASE = 3'd7;
  localparam AROUND_SLOTS = 32;
  localparam ASLOT_W = 5;

  // A read that finds a stale address on this many NAND reads in a row fails
  localparam STALE_TRIES = 4;
  localparam TRY_W = $clog2(STALE_TRIES);
  localparam [TRY_W-1:0] LAST_TRY = STALE_TRIES[TRY_W-1:0] - 1'b1;

  // Entry states
  localparam ES_W = 4;
  localparam [ES_W-1:0] ES_FREE = 4'd0;
  localparam [ES_W-1:0] ES_LOOKUP = 4'd1;
  localparam [ES_W-1:0] ES_LOOKUP_WAIT = 4'd2;
  localparam [ES_W-1:0] ES_READ = 4'd3;
  localparam [ES_W-1:0] ES_NAND_WAIT = 4'd4;
  localparam [ES_W-1:0] ES_RELEASE = 4'd5;
  localparam [ES_W-1:0] ES_STALE = 4'd6;
  localparam [ES_W-1:0] ES_JOB = 4'd7;
  localparam [ES_W-1:0] ES_FILL = 4'd8;
  localparam [ES_W-1:0] ES_COMMITTED = 4'd9;
  localparam [ES_W-1:0] ES_WRITING = 4'd10;
  localparam [ES_W-1:0] ES_CLOSED = 4'd11;
  localparam [ES_W-1:0] ES_REPLAY = 4'd12;

  // Fill kinds
  localparam KIND_W = 2;
  localparam [KIND_W-1:0] KIND_DATA = 2'd0;
  localparam [KIND_W-1:0] KIND_ZERO = 2'd1;
  localparam [KIND_W-1:0] KIND_POISON = 2'd2;

  // Packet outcomes
  localparam RXK_W = 2;
  localparam [RXK_W-1:0] RXK_GOOD = 2'd0;
  localparam [RXK_W-1:0] RXK_STALE = 2'd2;

  // Entry table
  reg     [        ES_W-1:0] ent_state_q   [0:MISS_ENTRIES-1];
  reg     [       LFN_W-1:0] ent_lfn_q     [0:MISS_ENTRIES-1];
  reg     [       WAY_W-1:0] ent_way_q     [0:MISS_ENTRIES-1];
  reg     [       PFA_W-1:0] ent_pfa_q     [0:MISS_ENTRIES-1];
  reg     [      KIND_W-1:0] ent_kind_q    [0:MISS_ENTRIES-1];
  reg                        ent_buf_q     [0:MISS_ENTRIES-1];
  reg     [MISS_ENTRIES-1:0] ent_early_q;
  reg     [MISS_ENTRIES-1:0] ent_ended_q;
  reg     [MISS_ENTRIES-1:0] ent_release_q;
  reg     [ LINE_MASK_W-1:0] ent_lmask_q   [0:MISS_ENTRIES-1];
  reg     [       TRY_W-1:0] ent_tries_q   [0:MISS_ENTRIES-1];

  integer                    e;

  // Find the lowest set bit of an entry vector
  function [EID_W-1:0] lowest_entry;
    input [MISS_ENTRIES-1:0] vec;
    integer i;
    begin
      lowest_entry = {EID_W{1'b0}};
      for (i = MISS_ENTRIES - 1; i >= 0; i = i - 1) begin
        if (vec[i]) begin
          lowest_entry = i[EID_W-1:0];
        end
      end
    end
  endfunction


  // Event front end
  reg  [      MISS_ENTRIES-1:0] ent_free_vec;
  reg  [      MISS_ENTRIES-1:0] ent_open_vec;
  reg  [MISS_ENTRIES*LFN_W-1:0] ent_lfn_flat;
  wire                          s0_open;
  wire [             EID_W-1:0] s0_free_id;
  wire [             LFN_W-1:0] s0_lfn;
  wire [             WAY_W-1:0] s0_way;
  wire                          aro_free_valid;
  wire                          aro_open;
  wire [             LFN_W-1:0] arq_lfn;
  wire [            LINE_W-1:0] arq_line;
  wire [            RTAG_W-1:0] arq_rtag;
  wire                          s1_wait;
  wire                          s1_orphan;
  wire [             EID_W-1:0] s1_id_q;
  wire [            RTAG_W-1:0] s1_rtag_q;
  wire                          s2_part_q;
  wire [         BM_ADDR_W-1:0] s2_addr_q;
  wire                          s2_valid_q;
  wire [        INFLIGHT_W-1:0] ev_inflight;
  wire                          fill_bm_req;
  wire                          fill_bm_grant;
  wire [         BM_ADDR_W-1:0] fill_bm_addr;
  wire [       BYTE_MASK_W-1:0] bm_rd_data;

  always @(*) begin
    for (e = 0; e < MISS_ENTRIES; e = e + 1) begin
      ent_free_vec[e] = ent_state_q[e] == ES_FREE;
      ent_open_vec[e] = ent_state_q[e] != ES_FREE && ent_state_q[e] != ES_CLOSED &&
          ent_state_q[e] != ES_REPLAY;
      ent_lfn_flat[e*LFN_W+:LFN_W] = ent_lfn_q[e];
    end
  end

  iol_miss_events #(
      .MISS_ENTRIES(MISS_ENTRIES)
  ) u_events (
      .clk(clk),
      .rst_n(rst_n),
      .dir_mis_valid(dir_mis_valid),
      .dir_mis_code(dir_mis_code),
      .dir_mis_lfn(dir_mis_lfn),
      .dir_mis_way(dir_mis_way),
      .dir_mis_line(dir_mis_line),
      .dir_mis_tag(dir_mis_tag),
      .dir_mis_bmask(dir_mis_bmask),
      .mis_dir_space(mis_dir_space),
      .ent_open_vec(ent_open_vec),
      .ent_free_vec(ent_free_vec),
      .ent_lfn(ent_lfn_flat),
      .s1_lmask(ent_lmask_q[s1_id_q]),
      .s0_open(s0_open),
      .s0_free_id(s0_free_id),
      .s0_lfn(s0_lfn),
      .s0_way(s0_way),
      .aro_free_valid(aro_free_valid),
      .aro_open(aro_open),
      .arq_lfn(arq_lfn),
      .arq_line(arq_line),
      .arq_rtag(arq_rtag),
      .s1_wait(s1_wait),
      .s1_orphan(s1_orphan),
      .s1_id_q(s1_id_q),
      .s1_rtag_q(s1_rtag_q),
      .s2_part_q(s2_part_q),
      .s2_addr_q(s2_addr_q),
      .s2_valid_q(s2_valid_q),
      .ev_inflight(ev_inflight),
      .fill_bm_req(fill_bm_req),
      .fill_bm_grant(fill_bm_grant),
      .fill_bm_addr(fill_bm_addr),
      .bm_rd_data(bm_rd_data)
  );

  // Waiters and replay
  reg [MISS_ENTRIES-1:0] ent_closed_vec;
  wire rp_start;
  wire [EID_W-1:0] rp_pick;
  wire rp_done;
  wire [EID_W-1:0] rp_id;

  always @(*) begin
    for (e = 0; e < MISS_ENTRIES; e = e + 1) begin
      ent_closed_vec[e] = ent_state_q[e] == ES_CLOSED && !ent_release_q[e];
    end
  end

  iol_miss_replay #(
      .MISS_ENTRIES(MISS_ENTRIES)
  ) u_replay (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rp_wait_valid       (s1_wait),
      .rp_wait_tag         (s1_rtag_q),
      .rp_wait_entry       (s1_id_q),
      .rp_orphan_valid     (s1_orphan),
      .rp_orphan_tag       (s1_rtag_q),
      .rp_closed           (ent_closed_vec),
      .rp_start            (rp_start),
      .rp_pick             (rp_pick),
      .rp_done             (rp_done),
      .rp_id               (rp_id),
      .mis_hst_replay_valid(mis_hst_replay_valid),
      .mis_hst_replay_tag  (mis_hst_replay_tag),
      .mis_dir_credit      (mis_dir_credit)
  );

  // Entry age, set when an entry opens
  // Bit MISS_ENTRIES * a + b of ent_older is set when entry b opened before entry a. Lookups
  // and NAND reads go out oldest first, so that a younger miss never takes a die's read slot
  // ahead of an older one and adds a whole tR to its latency.
  wire [MISS_ENTRIES*MISS_ENTRIES-1:0] ent_older;

  iol_miss_age #(
      .SLOTS  (MISS_ENTRIES),
      .INDEX_W(EID_W)
  ) u_entry_age (
      .clk       (clk),
      .rst_n     (rst_n),
      .open_valid(s0_open),
      .open_index(s0_free_id),
      .free_vec  (ent_free_vec),
      .older     (ent_older)
  );

  // Event ages over entries and read-arounds, which decide between the two on the ports
  localparam AGE_W = 12;
  reg [AGE_W-1:0] age_next_q;
  reg [AGE_W-1:0] ent_age_q  [0:MISS_ENTRIES-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_next_q <= {AGE_W{1'b0}};
    end else if (s0_open || aro_open) begin
      age_next_q <= age_next_q + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (s0_open) begin
      ent_age_q[s0_free_id] <= age_next_q;
    end
  end

  // Compare event ages modulo the stamp width
  function aro_first;
    input [AGE_W-1:0] entry_age;
    input [AGE_W-1:0] aro_age;
    reg [AGE_W-1:0] gap;
    begin
      gap = entry_age - aro_age;
      aro_first = !gap[AGE_W-1] && (gap != {AGE_W{1'b0}});
    end
  endfunction

  // Age order between entries and read-arounds
  // Bit AROUND_SLOTS * a + b of aro_before_entry is set when read-around b opened before entry a.
  wire [             AROUND_SLOTS-1:0] aro_free_vec;
  wire [                  ASLOT_W-1:0] aro_open_slot;
  wire [             AROUND_SLOTS-1:0] aro_finding_vec;
  reg  [             AROUND_SLOTS-1:0] aro_entry_hold;
  reg  [             MISS_ENTRIES-1:0] ent_aro_hold;
  wire [MISS_ENTRIES*AROUND_SLOTS-1:0] aro_before_entry;

  iol_miss_cross_age #(
      .ROWS          (MISS_ENTRIES),
      .COLUMNS       (AROUND_SLOTS),
      .ROW_INDEX_W   (EID_W),
      .COLUMN_INDEX_W(ASLOT_W)
  ) u_cross_age (
      .clk              (clk),
      .rst_n            (rst_n),
      .row_open_valid   (s0_open),
      .row_open_index   (s0_free_id),
      .column_open_valid(aro_open),
      .column_open_index(aro_open_slot),
      .column_free_vec  (aro_free_vec),
      .older            (aro_before_entry)
  );

  // Mapping requests: the older of an entry and a read-around goes first
  reg [MISS_ENTRIES-1:0] ent_map_vec;
  reg [MISS_ENTRIES-1:0] ent_lookup_vec;
  reg [MISS_ENTRIES-1:0] ent_release_vec;
  reg [MISS_ENTRIES-1:0] ent_nrd_vec;
  reg [MISS_ENTRIES-1:0] ent_finding_vec;
  reg [MISS_ENTRIES-1:0] ent_job_vec;
  reg [MISS_ENTRIES-1:0] lookup_oldest;
  reg [MISS_ENTRIES-1:0] nrd_oldest;
  reg [MISS_ENTRIES-1:0] lookup_after;
  reg [MISS_ENTRIES-1:0] nrd_after;
  wire [MISS_ENTRIES-1:0] release_grant;
  wire [MISS_ENTRIES-1:0] job_grant;

  // Find the older lookups of the other kind
  // A live entry is older than a live read-around exactly when the read-around's bit in the
  // entry's row is clear.
  integer a;

  always @(*) begin
    for (e = 0; e < MISS_ENTRIES; e = e + 1) begin
      ent_aro_hold[e] = |(aro_finding_vec & aro_before_entry[e*AROUND_SLOTS+:AROUND_SLOTS]);
    end
    aro_entry_hold = {AROUND_SLOTS{1'b0}};
    for (e = 0; e < MISS_ENTRIES; e = e + 1) begin
      for (a = 0; a < AROUND_SLOTS; a = a + 1) begin
        if (ent_finding_vec[e] && !aro_before_entry[e*AROUND_SLOTS+a]) begin
          aro_entry_hold[a] = 1'b1;
        end
      end
    end
  end

  // Hold an entry's NAND read while an older entry or read-around still looks up its address
  // Lookups answer out of order, and a younger read that reached its die first would cost
  // the older one a whole tR. The hold is registered, so it clears a cycle after the older
  // lookup's answer, which still lets that read go first.
  reg [MISS_ENTRIES-1:0] ent_nrd_held_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_nrd_held_q <= {MISS_ENTRIES{1'b0}};
    end else begin
      for (e = 0; e < MISS_ENTRIES; e = e + 1) begin
        ent_nrd_held_q[e] <= (|(ent_finding_vec & ent_older[e*MISS_ENTRIES+:MISS_ENTRIES])) ||
            ent_aro_hold[e];
      end
    end
  end

  always @(*) begin
    for (e = 0; e < MISS_ENTRIES; e = e + 1) begin
      ent_finding_vec[e] = ent_state_q[e] == ES_LOOKUP || ent_state_q[e] == ES_LOOKUP_WAIT;
      ent_lookup_vec[e] = ent_state_q[e] == ES_LOOKUP && !ent_release_q[e];
      ent_release_vec[e] = ent_state_q[e] == ES_RELEASE || ent_state_q[e] == ES_STALE ||
          ent_release_q[e];
      ent_map_vec[e] = ent_lookup_vec[e] || ent_release_vec[e];
      ent_nrd_vec[e] = ent_state_q[e] == ES_READ && !ent_nrd_held_q[e];
      ent_job_vec[e] = ent_state_q[e] == ES_JOB;
    end
  end

  // Pick the oldest entry waiting for a lookup and for a NAND read
  always @(*) begin
    for (e = 0; e < MISS_ENTRIES; e = e + 1) begin
      lookup_oldest[e] = ent_lookup_vec[e] && !(|(ent_lookup_vec & ent_older[e*MISS_ENTRIES+:MISS_ENTRIES]));
      nrd_oldest[e] = ent_nrd_vec[e] && !(|(ent_nrd_vec & ent_older[e*MISS_ENTRIES+:MISS_ENTRIES]));
    end
  end

  // Pick a cycle ahead of the request registers
  // A pick goes out only while it is still the oldest waiting entry, so an older entry that
  // starts to wait late costs a cycle and keeps its place. The pick made without the current one
  // is loaded when the current one goes out, to keep a request in every cycle.
  reg  [MISS_ENTRIES-1:0] lookup_pick_q;
  reg  [MISS_ENTRIES-1:0] nrd_pick_q;

  wire [MISS_ENTRIES-1:0] lookup_rest = ent_lookup_vec & ~lookup_pick_q;
  wire [MISS_ENTRIES-1:0] nrd_rest = ent_nrd_vec & ~nrd_pick_q;

  always @(*) begin
    for (e = 0; e < MISS_ENTRIES; e = e + 1) begin
      lookup_after[e] = lookup_rest[e] && !(|(lookup_rest & ent_older[e*MISS_ENTRIES+:MISS_ENTRIES]));
      nrd_after[e] = nrd_rest[e] && !(|(nrd_rest & ent_older[e*MISS_ENTRIES+:MISS_ENTRIES]));
    end
  end

  wire [EID_W-1:0] lookup_pick_id = lowest_entry(lookup_pick_q);
  wire [EID_W-1:0] nrd_pick_id = lowest_entry(nrd_pick_q);
  reg  [AGE_W-1:0] lookup_pick_age;
  reg  [AGE_W-1:0] nrd_pick_age;

  // Select the ages of the picks by their one-hot vectors
  always @(*) begin
    lookup_pick_age = {AGE_W{1'b0}};
    nrd_pick_age = {AGE_W{1'b0}};
    for (e = 0; e < MISS_ENTRIES; e = e + 1) begin
      lookup_pick_age = lookup_pick_age | (ent_age_q[e] & {AGE_W{lookup_pick_q[e]}});
      nrd_pick_age = nrd_pick_age | (ent_age_q[e] & {AGE_W{nrd_pick_q[e]}});
    end
  end
  wire lookup_go = |(lookup_pick_q & lookup_oldest);
  wire nrd_go = |(nrd_pick_q & nrd_oldest);

  wire aro_map_valid;
  wire aro_map_take;
  wire [MOP_W-1:0] aro_map_code;
  wire [LFN_W-1:0] aro_map_lfn;
  wire [PFA_W-1:0] aro_map_pfa;
  wire [TAG_W-1:0] aro_map_tag;
  wire aro_nrd_valid;
  wire aro_nrd_take;
  wire [PFA_W-1:0] aro_nrd_pfa;
  wire [NTAG_W-1:0] aro_nrd_tag;

  wire [AGE_W-1:0] aro_map_age;
  wire [AGE_W-1:0] aro_nrd_age;

  reg map_valid_q;
  reg [MOP_W-1:0] map_code_q;
  reg [LFN_W-1:0] map_lfn_q;
  reg [PFA_W-1:0] map_pfa_q;
  reg [TAG_W-1:0] map_tag_q;

  // Releases go first, because a finished read waits for its release before its fill
  wire map_free = !map_valid_q || map_mis_ready;
  wire map_ent_req = |ent_map_vec;
  wire map_release = |ent_release_vec;
  wire map_aro_older = aro_first(lookup_pick_age, aro_map_age);
  wire map_pick_aro = aro_map_valid &&
      (!map_ent_req || (!map_release && lookup_go && map_aro_older));
  wire map_take_ent = map_free && (map_release || lookup_go) && !map_pick_aro;
  wire lookup_take = map_take_ent && !map_release;
  wire [EID_W-1:0] map_id = map_release ? lowest_entry(release_grant) : lookup_pick_id;
  wire [ES_W-1:0] map_id_state = ent_state_q[map_id];
  wire [INDEX_W-1:0] map_index = {{(INDEX_W - EID_W) {1'b0}}, map_id};

  assign aro_map_take = map_free && map_pick_aro;

  iol_rr_arb #(
      .N(MISS_ENTRIES)
  ) u_map_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (ent_release_vec),
      .advance(map_take_ent && map_release),
      .grant  (release_grant)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_valid_q <= 1'b0;
    end else begin
      if (map_take_ent || aro_map_take) begin
        map_valid_q <= 1'b1;
      end else if (map_mis_ready) begin
        map_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (aro_map_take) begin
      map_code_q <= aro_map_code;
      map_lfn_q  <= aro_map_lfn;
      map_pfa_q  <= aro_map_pfa;
      map_tag_q  <= aro_map_tag;
    end else if (map_take_ent) begin
      map_code_q <= (map_id_state == ES_LOOKUP) ? MOP_LOOKUP_READ : MOP_RELEASE;
      map_lfn_q <= ent_lfn_q[map_id];
      map_pfa_q <= ent_pfa_q[map_id];
      map_tag_q  <= (map_id_state == ES_LOOKUP) ? {NCLIENT_FILL, map_index} :
          {MTAG_RELEASE, map_index};
    end
  end

  // NAND read requests: the older of an entry and a read-around goes first
  reg                nrd_valid_q;
  reg  [  PFA_W-1:0] nrd_pfa_q;
  reg  [ NTAG_W-1:0] nrd_tag_q;

  wire               nrd_free = !nrd_valid_q || sch_mis_nrd_ready;
  wire               nrd_ent_req = |ent_nrd_vec;
  wire [  EID_W-1:0] nrd_id = nrd_pick_id;
  wire               nrd_aro_older = aro_first(nrd_pick_age, aro_nrd_age);
  wire               nrd_pick_aro = aro_nrd_valid && (!nrd_ent_req || (nrd_go && nrd_aro_older));
  wire               nrd_take_ent = nrd_free && nrd_go && !nrd_pick_aro;
  wire [INDEX_W-1:0] nrd_index = {{(INDEX_W - EID_W) {1'b0}}, nrd_id};

  assign aro_nrd_take = nrd_free && nrd_pick_aro;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nrd_valid_q <= 1'b0;
    end else begin
      if (nrd_take_ent || aro_nrd_take) begin
        nrd_valid_q <= 1'b1;
      end else if (sch_mis_nrd_ready) begin
        nrd_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (aro_nrd_take) begin
      nrd_pfa_q <= aro_nrd_pfa;
      nrd_tag_q <= aro_nrd_tag;
    end else if (nrd_take_ent) begin
      nrd_pfa_q <= ent_pfa_q[nrd_id];
      nrd_tag_q <= {NCLIENT_FILL, nrd_index};
    end
  end

  // Load the picks
  // Only the one-hot picks are registered, and the take selects between them last, because the
  // take arrives late behind the read-around ages.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_pick_q <= {MISS_ENTRIES{1'b0}};
      nrd_pick_q    <= {MISS_ENTRIES{1'b0}};
    end else begin
      lookup_pick_q <= lookup_take ? lookup_after : lookup_oldest;
      nrd_pick_q    <= nrd_take_ent ? nrd_after : nrd_oldest;
    end
  end

  // Fill jobs
  wire             fill_job_ready;
  wire             job_valid = |ent_job_vec;
  wire             job_take = job_valid && fill_job_ready;
  wire [EID_W-1:0] job_id = lowest_entry(job_grant);

  iol_rr_arb #(
      .N(MISS_ENTRIES)
  ) u_job_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (ent_job_vec),
      .advance(job_take),
      .grant  (job_grant)
  );

  // Map responses and packet outcomes
  wire [NCLIENT_W-1:0] rsp_client = map_mis_rsp_tag[TAG_W-1:INDEX_W];
  wire [INDEX_W-1:0] rsp_index = map_mis_rsp_tag[INDEX_W-1:0];
  wire [EID_W-1:0] rsp_id = rsp_index[EID_W-1:0];
  wire                 rsp_fill = map_mis_rsp_valid && rsp_client == NCLIENT_FILL &&
      ent_state_q[rsp_id] == ES_LOOKUP_WAIT;

  wire rx_done_valid;
  wire [NCLIENT_W-1:0] rx_done_client;
  wire [INDEX_W-1:0] rx_done_index;
  wire rx_done_buf;
  wire [RXK_W-1:0] rx_done_kind;
  wire [EID_W-1:0] done_id = rx_done_index[EID_W-1:0];
  wire                 done_fill = rx_done_valid && rx_done_client == NCLIENT_FILL &&
      ent_state_q[done_id] == ES_NAND_WAIT;

  // Fills that start at the head of their packet
  wire [INDEX_W-1:0] rx_index;
  wire [NCLIENT_W-1:0] rx_client;
  wire rx_head_valid;
  wire rx_head_buf;
  wire rx_head_poison;
  wire [EID_W-1:0] head_id = rx_index[EID_W-1:0];
  wire done_early = rx_done_valid && rx_done_client == NCLIENT_FILL && ent_early_q[done_id] &&
      ent_state_q[done_id] != ES_FREE && ent_state_q[done_id] != ES_NAND_WAIT;

  wire fill_commit_valid;
  wire fill_drained_valid;
  wire fill_close_valid;
  wire [EID_W-1:0] fill_event_id;
  wire [EID_W-1:0] fill_lmask_id;

  // Step the entries
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (e = 0; e < MISS_ENTRIES; e = e + 1) begin
        ent_state_q[e] <= ES_FREE;
        ent_lmask_q[e] <= {LINE_MASK_W{1'b0}};
      end
      ent_release_q <= {MISS_ENTRIES{1'b0}};
      ent_early_q   <= {MISS_ENTRIES{1'b0}};
      ent_ended_q   <= {MISS_ENTRIES{1'b0}};
    end else begin
      // An early fill ends with its packet, every other fill is complete when queued
      if (s0_open) begin
        ent_early_q[s0_free_id] <= 1'b0;
      end
      if (rsp_fill) begin
        ent_ended_q[rsp_id] <= 1'b1;
      end
      if (done_fill) begin
        ent_ended_q[done_id] <= 1'b1;
      end
      if (rx_head_valid) begin
        ent_early_q[head_id] <= 1'b1;
        ent_ended_q[head_id] <= 1'b0;
      end
      if (done_early) begin
        ent_ended_q[done_id] <= 1'b1;
      end

      if (s0_open) begin
        ent_state_q[s0_free_id] <= ES_LOOKUP;
        ent_lmask_q[s0_free_id] <= {LINE_MASK_W{1'b0}};
      end
      if (s2_part_q) begin
        ent_lmask_q[s2_addr_q[BM_ADDR_W-1:LINE_W]][s2_addr_q[LINE_W-1:0]] <= 1'b1;
      end
      if (map_take_ent && ent_release_q[map_id]) begin
        ent_release_q[map_id] <= 1'b0;
      end else if (map_take_ent) begin
        case (map_id_state)
          ES_LOOKUP:  ent_state_q[map_id] <= ES_LOOKUP_WAIT;
          ES_RELEASE: ent_state_q[map_id] <= ES_JOB;
          default:    ent_state_q[map_id] <= ES_LOOKUP;
        endcase
      end
      if (rx_head_valid) begin
        ent_state_q[head_id] <= ES_JOB;
      end
      if (done_early) begin
        ent_release_q[done_id] <= 1'b1;
      end
      if (rsp_fill) begin
        ent_state_q[rsp_id] <= map_mis_rsp_mapped ? ES_READ : ES_JOB;
      end
      if (nrd_take_ent) begin
        ent_state_q[nrd_id] <= ES_NAND_WAIT;
      end
      if (done_fill) begin
        ent_state_q[done_id] <= (rx_done_kind == RXK_STALE) ? ES_STALE : ES_RELEASE;
      end
      if (job_take) begin
        ent_state_q[job_id] <= ES_FILL;
      end
      if (fill_commit_valid) begin
        ent_state_q[fill_event_id] <= ES_COMMITTED;
      end
      if (fill_drained_valid) begin
        ent_state_q[fill_event_id] <= ES_WRITING;
      end
      if (fill_close_valid) begin
        ent_state_q[fill_event_id] <= ES_CLOSED;
      end
      if (rp_start) begin
        ent_state_q[rp_pick] <= ES_REPLAY;
      end
      if (rp_done) begin
        ent_state_q[rp_id] <= ES_FREE;
      end
    end
  end

  always @(posedge clk) begin
    if (s0_open) begin
      ent_lfn_q[s0_free_id]   <= s0_lfn;
      ent_way_q[s0_free_id]   <= s0_way;
      ent_tries_q[s0_free_id] <= {TRY_W{1'b0}};
    end
    if (done_fill && rx_done_kind == RXK_STALE) begin
      ent_tries_q[done_id] <= ent_tries_q[done_id] + 1'b1;
    end
    if (rsp_fill) begin
      ent_pfa_q[rsp_id]  <= map_mis_rsp_pfa;
      ent_kind_q[rsp_id] <= KIND_ZERO;
    end
    if (done_fill) begin
      ent_kind_q[done_id] <= (rx_done_kind == RXK_GOOD) ? KIND_DATA : KIND_POISON;
      ent_buf_q[done_id]  <= rx_done_buf;
    end
    if (rx_head_valid) begin
      ent_kind_q[head_id] <= rx_head_poison ? KIND_POISON : KIND_DATA;
      ent_buf_q[head_id]  <= rx_head_buf;
    end
    if (done_early && rx_done_kind != RXK_GOOD) begin
      ent_kind_q[done_id] <= KIND_POISON;
    end
  end

  // Packet receiver
  wire [LFN_W-1:0] aro_rx_lfn;
  wire [LINE_W-1:0] aro_rx_line;
  wire aro_rx_last_try;
  wire [    LFN_W-1:0] rx_exp_lfn = (rx_client == NCLIENT_AROUND) ? aro_rx_lfn :
      ent_lfn_q[rx_index[EID_W-1:0]];
  wire rx_last_try = (rx_client == NCLIENT_AROUND) ? aro_rx_last_try :
      (ent_tries_q[rx_index[EID_W-1:0]] == LAST_TRY);
  wire [1:0] rx_buf_full;
  wire rx_fill_active;
  wire rx_fill_buf;
  wire [7:0] rx_fill_next;
  wire [POISON_W-1:0] fb_poison0;
  wire [POISON_W-1:0] fb_poison1;
  wire [1:0] rx_capt_poison;
  wire fb_rd_en;
  wire [FB_ADDR_W-1:0] fb_rd_addr;
  wire [DATA_W-1:0] fb_rd_data;
  wire fb_free_valid;
  wire fb_free_id;
  wire [DATA_W-1:0] rx_capt_beat0;
  wire [DATA_W-1:0] rx_capt_beat1;
  wire rx_capt_release;

  iol_miss_rx u_rx (
      .clk             (clk),
      .rst_n           (rst_n),
      .sch_mis_rd_valid(sch_mis_rd_valid),
      .mis_rd_ready    (mis_rd_ready),
      .sch_mis_rd_data (sch_mis_rd_data),
      .sch_mis_rd_last (sch_mis_rd_last),
      .sch_mis_rd_user (sch_mis_rd_user),
      .rx_index        (rx_index),
      .rx_client       (rx_client),
      .rx_exp_lfn      (rx_exp_lfn),
      .rx_around_line  (aro_rx_line),
      .rx_last_try     (rx_last_try),
      .rx_head_valid   (rx_head_valid),
      .rx_head_buf     (rx_head_buf),
      .rx_head_poison  (rx_head_poison),
      .rx_buf_full     (rx_buf_full),
      .rx_fill_active  (rx_fill_active),
      .rx_fill_buf     (rx_fill_buf),
      .rx_fill_next    (rx_fill_next),
      .rx_done_valid   (rx_done_valid),
      .rx_done_client  (rx_done_client),
      .rx_done_index   (rx_done_index),
      .rx_done_buf     (rx_done_buf),
      .rx_done_kind    (rx_done_kind),
      .fb_rd_en        (fb_rd_en),
      .fb_rd_addr      (fb_rd_addr),
      .fb_rd_data      (fb_rd_data),
      .fb_free_valid   (fb_free_valid),
      .fb_free_id      (fb_free_id),
      .fb_poison0      (fb_poison0),
      .fb_poison1      (fb_poison1),
      .rx_capt_beat0   (rx_capt_beat0),
      .rx_capt_beat1   (rx_capt_beat1),
      .rx_capt_poison  (rx_capt_poison),
      .rx_capt_release (rx_capt_release),
      .mis_err_valid   (mis_err_valid),
      .mis_err_code    (mis_err_code),
      .mis_err_info    (mis_err_info)
  );

  // Read-arounds
  iol_miss_around #(
      .STALE_TRIES(STALE_TRIES),
      .AGE_W      (AGE_W)
  ) u_around (
      .clk            (clk),
      .rst_n          (rst_n),
      .aro_open_valid (aro_open),
      .aro_open_lfn   (arq_lfn),
      .aro_open_line  (arq_line),
      .aro_open_rtag  (arq_rtag),
      .aro_open_age   (age_next_q),
      .aro_free_valid (aro_free_valid),
      .aro_free_vec   (aro_free_vec),
      .aro_open_slot  (aro_open_slot),
      .aro_finding_vec(aro_finding_vec),
      .aro_entry_hold (aro_entry_hold),
      .aro_map_valid  (aro_map_valid),
      .aro_map_take   (aro_map_take),
      .aro_map_code   (aro_map_code),
      .aro_map_lfn    (aro_map_lfn),
      .aro_map_pfa    (aro_map_pfa),
      .aro_map_tag    (aro_map_tag),
      .aro_map_age    (aro_map_age),
      .aro_rsp_valid  (map_mis_rsp_valid && rsp_client == NCLIENT_AROUND),
      .aro_rsp_index  (rsp_index),
      .aro_rsp_mapped (map_mis_rsp_mapped),
      .aro_rsp_pfa    (map_mis_rsp_pfa),
      .aro_nrd_valid  (aro_nrd_valid),
      .aro_nrd_take   (aro_nrd_take),
      .aro_nrd_pfa    (aro_nrd_pfa),
      .aro_nrd_tag    (aro_nrd_tag),
      .aro_nrd_age    (aro_nrd_age),
      .rx_index       (rx_index),
      .aro_rx_lfn     (aro_rx_lfn),
      .aro_rx_line    (aro_rx_line),
      .aro_rx_last_try(aro_rx_last_try),
      .rx_done_valid  (rx_done_valid && rx_done_client == NCLIENT_AROUND),
      .rx_done_index  (rx_done_index),
      .rx_done_kind   (rx_done_kind),
      .rx_capt_beat0  (rx_capt_beat0),
      .rx_capt_beat1  (rx_capt_beat1),
      .rx_capt_poison (rx_capt_poison),
      .rx_capt_release(rx_capt_release),
      .mis_hrd_valid  (mis_hrd_valid),
      .mis_hrd_ready  (mis_hrd_ready),
      .mis_hrd_tag    (mis_hrd_tag),
      .mis_hrd_beat   (mis_hrd_beat),
      .mis_hrd_data   (mis_hrd_data),
      .mis_hrd_err    (mis_hrd_err)
  );

  // Fill engine
  iol_miss_fill #(
      .MISS_ENTRIES(MISS_ENTRIES),
      .NUM_SETS    (NUM_SETS)
  ) u_fill (
      .clk               (clk),
      .rst_n             (rst_n),
      .reg_base_cache    (reg_base_cache),
      .reg_base_poison   (reg_base_poison),
      .fill_job_valid    (job_valid),
      .fill_job_ready    (fill_job_ready),
      .fill_job_id       (job_id),
      .fill_job_lfn      (ent_lfn_q[job_id]),
      .fill_job_way      (ent_way_q[job_id]),
      .fill_job_kind     (ent_kind_q[job_id]),
      .fill_job_buf      (ent_buf_q[job_id]),
      .fill_job_early    (ent_early_q[job_id]),
      .fill_job_ended    (ent_ended_q[job_id]),
      .fill_end_valid    (done_early),
      .fill_end_id       (done_id),
      .fill_end_poison   (rx_done_kind != RXK_GOOD),
      .rx_buf_full       (rx_buf_full),
      .rx_fill_active    (rx_fill_active),
      .rx_fill_buf       (rx_fill_buf),
      .rx_fill_next      (rx_fill_next),
      .fill_ev_inflight  (ev_inflight),
      .fill_ev_retire    (s2_valid_q),
      .fill_commit_valid (fill_commit_valid),
      .fill_drained_valid(fill_drained_valid),
      .fill_close_valid  (fill_close_valid),
      .fill_event_id     (fill_event_id),
      .fill_lmask_id     (fill_lmask_id),
      .fill_lmask        (ent_lmask_q[fill_lmask_id]),
      .fill_bm_req       (fill_bm_req),
      .fill_bm_grant     (fill_bm_grant),
      .fill_bm_addr      (fill_bm_addr),
      .fill_bm_data      (bm_rd_data),
      .fb_rd_en          (fb_rd_en),
      .fb_rd_addr        (fb_rd_addr),
      .fb_rd_data        (fb_rd_data),
      .fb_free_valid     (fb_free_valid),
      .fb_free_id        (fb_free_id),
      .fb_poison0        (fb_poison0),
      .fb_poison1        (fb_poison1),
      .mis_dop_valid     (mis_dop_valid),
      .mis_dop_ready     (mis_dop_ready),
      .mis_dop_code      (mis_dop_code),
      .mis_dop_lfn       (mis_dop_lfn),
      .mis_dop_way       (mis_dop_way),
      .mis_dop_mask      (mis_dop_mask),
      .mis_dop_mask2     (mis_dop_mask2),
      .mis_dop_flags     (mis_dop_flags),
      .dir_mis_rsp_valid (dir_mis_rsp_valid),
      .dir_mis_rsp_code  (dir_mis_rsp_code),
      .dir_mis_rsp_vmask (dir_mis_rsp_vmask),
      .mis_dmq_valid     (mis_dmq_valid),
      .drm_mis_dmq_ready (drm_mis_dmq_ready),
      .mis_dmq_write     (mis_dmq_write),
      .mis_dmq_addr      (mis_dmq_addr),
      .mis_dmq_len       (mis_dmq_len),
      .mis_dmq_tag       (mis_dmq_tag),
      .mis_dmw_valid     (mis_dmw_valid),
      .drm_mis_dmw_ready (drm_mis_dmw_ready),
      .mis_dmw_data      (mis_dmw_data),
      .mis_dmw_strb      (mis_dmw_strb),
      .mis_dmw_last      (mis_dmw_last),
      .drm_mis_dmb_valid (drm_mis_dmb_valid),
      .fill_dmb_ctx      (drm_mis_dmb_tag[0])
  );

  // The fill engine never reads DRAM, and the directory response carries
  // fields only other requesters use.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = &{1'b0, drm_mis_dmr_valid, drm_mis_dmr_data, drm_mis_dmr_last,
      drm_mis_dmr_tag, dir_mis_rsp_way, dir_mis_rsp_lfn, dir_mis_rsp_dmask, dir_mis_rsp_flags,
      map_mis_rsp_ok, drm_mis_dmb_tag[TAG_W-1:1]};
  /* verilator lint_on UNUSEDSIGNAL */


  assign mis_map_valid = map_valid_q;
  assign mis_map_code = map_code_q;
  assign mis_map_lfn = map_lfn_q;
  assign mis_map_pfa = map_pfa_q;
  assign mis_map_old = {PFA_W{1'b0}};
  assign mis_map_mapped = 1'b0;
  assign mis_map_seq = {SEQ_W{1'b0}};
  assign mis_map_tag = map_tag_q;

  assign mis_nrd_valid = nrd_valid_q;
  assign mis_nrd_pfa = nrd_pfa_q;
  assign mis_nrd_fmask = {{(FRAMES_PER_PAIR - 1) {1'b0}}, 1'b1} << nrd_pfa_q[FRAME_IDX_W-1:0];
  assign mis_nrd_host = 1'b1;
  assign mis_nrd_tag = nrd_tag_q;

endmodule
