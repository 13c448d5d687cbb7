// Page writer frame assembly

module iol_pgw_frame (
    clk,
    rst_n,
    reg_base_staging,
    // frame jobs with their staging place
    job_valid,
    job_ready,
    job_lfn,
    job_vmask,
    job_desc,
    job_slot,
    job_src_valid,
    job_src_pfa,
    // finished frames
    fdone_valid,
    fdone_desc,
    fdone_slot,
    fdone_poison,
    fdone_zero,
    // mapping lookups and releases
    fm_map_valid,
    fm_map_ready,
    fm_map_code,
    fm_map_lfn,
    fm_map_pfa,
    fm_map_tag,
    fm_rsp_valid,
    fm_rsp_tag,
    fm_rsp_mapped,
    fm_rsp_pfa,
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
    // DRAM
    fr_dmq_valid,
    fr_dmq_ready,
    fr_dmq_write,
    fr_dmq_addr,
    fr_dmq_len,
    fr_dmq_tag,
    fr_dmw_valid,
    fr_dmw_ready,
    fr_dmw_data,
    fr_dmw_strb,
    fr_dmw_last,
    fr_dmb_valid,
    fr_dmb_tag,
    // uncorrectable holes
    fr_err_valid,
    fr_err_code,
    fr_err_info
);

  parameter DESC_W = 4;

  `include "iol_defs.vh"
  `include "iol_nand.vh"
  `include "iol_functions.vh"

  localparam BASE_W = DRAM_ADDR_W - 12;
  localparam NUM_CTX = 4;
  localparam CTX_W = 2;
  localparam PSLOT_W = 3;
  localparam WQ_DEPTH = 8;
  localparam WQ_COUNT_W = 4;
  localparam RUN_W = 3;
  localparam RUN_LINES = 1 << RUN_W;
  localparam WQ_W = DRAM_ADDR_W + RUN_W + CTX_W + 2 * DATA_W;
  localparam PEND_W = 7;
  localparam PKT_IDX_W = 8;
  localparam [LINE_MASK_W-1:0] ALL_LINES = {LINE_MASK_W{1'b1}};
  localparam [31:0] CRC_INIT = 32'hFFFF_FFFF;

  // Context states
  localparam [2:0] C_IDLE = 3'd0;
  localparam [2:0] C_LOOKUP = 3'd1;
  localparam [2:0] C_LOOKUP_WAIT = 3'd2;
  localparam [2:0] C_READ = 3'd3;
  localparam [2:0] C_HOLE = 3'd4;
  localparam [2:0] C_RELEASE = 3'd5;
  localparam [2:0] C_DRAIN = 3'd6;

  input clk;
  input rst_n;
  input [BASE_W-1:0] reg_base_staging;

  input job_valid;
  output job_ready;
  input [LFN_W-1:0] job_lfn;
  input [LINE_MASK_W-1:0] job_vmask;
  input [DESC_W-1:0] job_desc;
  input [PSLOT_W-1:0] job_slot;
  input job_src_valid;
  input [PFA_W-1:0] job_src_pfa;

  output fdone_valid;
  output [DESC_W-1:0] fdone_desc;
  output [PSLOT_W-1:0] fdone_slot;
  output [POISON_W-1:0] fdone_poison;
  output fdone_zero;

  output fm_map_valid;
  input fm_map_ready;
  output [MOP_W-1:0] fm_map_code;
  output [LFN_W-1:0] fm_map_lfn;
  output [PFA_W-1:0] fm_map_pfa;
  output [TAG_W-1:0] fm_map_tag;
  input fm_rsp_valid;
  input [TAG_W-1:0] fm_rsp_tag;
  input fm_rsp_mapped;
  input [PFA_W-1:0] fm_rsp_pfa;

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

  output fr_dmq_valid;
  input fr_dmq_ready;
  output fr_dmq_write;
  output [DRAM_ADDR_W-1:0] fr_dmq_addr;
  output [DLEN_W-1:0] fr_dmq_len;
  output [TAG_W-1:0] fr_dmq_tag;
  output fr_dmw_valid;
  input fr_dmw_ready;
  output [DATA_W-1:0] fr_dmw_data;
  output [STRB_W-1:0] fr_dmw_strb;
  output fr_dmw_last;
  input fr_dmb_valid;
  input [TAG_W-1:0] fr_dmb_tag;

  output fr_err_valid;
  output [ERR_CODE_W-1:0] fr_err_code;
  output [ERR_INFO_W-1:0] fr_err_info;

  integer c;

  // Contexts
  reg [2:0] state_q[0:NUM_CTX-1];
  reg [LFN_W-1:0] lfn_q[0:NUM_CTX-1];
  reg [LINE_MASK_W-1:0] vmask_q[0:NUM_CTX-1];
  reg [DESC_W-1:0] desc_q[0:NUM_CTX-1];
  reg [PSLOT_W-1:0] slot_q[0:NUM_CTX-1];
  reg [PFA_W-1:0] pfa_q[0:NUM_CTX-1];
  reg zero_holes_q[0:NUM_CTX-1];
  reg retry_q[0:NUM_CTX-1];
  reg lost_q[0:NUM_CTX-1];
  reg [POISON_W-1:0] poison_q[0:NUM_CTX-1];
  reg [PEND_W-1:0] pending_q[0:NUM_CTX-1];

  // Pick a free context for a new job
  reg [CTX_W-1:0] free_ctx;
  reg free_found;

  always @(*) begin
    free_found = 1'b0;
    free_ctx   = {CTX_W{1'b0}};
    for (c = NUM_CTX - 1; c >= 0; c = c - 1) begin
      if (state_q[c] == C_IDLE) begin
        free_found = 1'b1;
        free_ctx   = c[CTX_W-1:0];
      end
    end
  end

  assign job_ready = free_found;

  // Mapping requests, one context at a time
  reg [NUM_CTX-1:0] map_req;
  always @(*) begin
    for (c = 0; c < NUM_CTX; c = c + 1) begin
      map_req[c] = (state_q[c] == C_LOOKUP) || (state_q[c] == C_RELEASE);
    end
  end

  wire [NUM_CTX-1:0] map_grant;
  iol_rr_arb #(
      .N(NUM_CTX)
  ) u_map_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(map_req),
      .advance(fm_map_ready),
      .grant(map_grant)
  );

  // Keep the context on offer until it is taken
  reg [CTX_W-1:0] map_ctx;
  reg map_hold_q;
  reg [CTX_W-1:0] map_hold_ctx_q;
  always @(*) begin
    map_ctx = map_hold_ctx_q;
    if (!map_hold_q) begin
      for (c = 0; c < NUM_CTX; c = c + 1) begin
        if (map_grant[c]) begin
          map_ctx = c[CTX_W-1:0];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_hold_q <= 1'b0;
      map_hold_ctx_q <= {CTX_W{1'b0}};
    end else begin
      map_hold_q <= fm_map_valid && !fm_map_ready;
      map_hold_ctx_q <= map_ctx;
    end
  end

  wire map_release = state_q[map_ctx] == C_RELEASE;
  assign fm_map_valid = |map_req;
  assign fm_map_code  = map_release ? MOP_RELEASE : MOP_LOOKUP_READ;
  assign fm_map_lfn   = lfn_q[map_ctx];
  assign fm_map_pfa   = pfa_q[map_ctx];
  assign fm_map_tag   = {1'b0, map_release, {(TAG_W - 2 - CTX_W) {1'b0}}, map_ctx};
  wire map_issue = fm_map_valid && fm_map_ready;

  wire [CTX_W-1:0] rsp_ctx = fm_rsp_tag[CTX_W-1:0];
  wire rsp_lookup = fm_rsp_valid && !fm_rsp_tag[TAG_W-2];

  // NAND hole reads, one context at a time
  reg [NUM_CTX-1:0] read_req;
  always @(*) begin
    for (c = 0; c < NUM_CTX; c = c + 1) begin
      read_req[c] = state_q[c] == C_READ;
    end
  end

  wire read_in_ready;
  wire [NUM_CTX-1:0] read_grant;
  iol_rr_arb #(
      .N(NUM_CTX)
  ) u_read_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(read_req),
      .advance(read_in_ready),
      .grant(read_grant)
  );

  reg [CTX_W-1:0] read_ctx;
  reg read_hold_q;
  reg [CTX_W-1:0] read_hold_ctx_q;
  always @(*) begin
    read_ctx = read_hold_ctx_q;
    if (!read_hold_q) begin
      for (c = 0; c < NUM_CTX; c = c + 1) begin
        if (read_grant[c]) begin
          read_ctx = c[CTX_W-1:0];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_hold_q <= 1'b0;
      read_hold_ctx_q <= {CTX_W{1'b0}};
    end else begin
      read_hold_q <= (|read_req) && !read_in_ready;
      read_hold_ctx_q <= read_ctx;
    end
  end

  wire [FRAME_IDX_W-1:0] read_frame = pfa_q[read_ctx][FRAME_IDX_W-1:0];
  wire read_issue = (|read_req) && read_in_ready;

  // A skid buffer holds each read stable until the scheduler takes it
  iol_skid #(
      .WIDTH(PFA_W + FRAMES_PER_PAIR + 1 + NTAG_W)
  ) u_read_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(|read_req),
      .in_ready(read_in_ready),
      .in_data({
        pfa_q[read_ctx],
        {{(FRAMES_PER_PAIR - 1) {1'b0}}, 1'b1} << read_frame,
        1'b0,
        {NCLIENT_HOLE, {(NTAG_W - NCLIENT_W - CTX_W) {1'b0}}, read_ctx}
      }),
      .out_valid(pgw_nrd_valid),
      .out_ready(sch_pgw_nrd_ready),
      .out_data({pgw_nrd_pfa, pgw_nrd_fmask, pgw_nrd_host, pgw_nrd_tag})
  );

  // Write queue toward staging
  wire wq_in_valid;
  wire wq_in_ready;
  reg [WQ_W-1:0] wq_in_data;
  wire wq_valid;
  wire wq_pop;
  wire [WQ_W-1:0] wq_data;
  wire [WQ_COUNT_W-1:0] wq_count;

  iol_fifo #(
      .WIDTH(WQ_W),
      .DEPTH(WQ_DEPTH)
  ) u_wq (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(wq_in_valid),
      .in_ready(wq_in_ready),
      .in_data(wq_in_data),
      .out_valid(wq_valid),
      .out_ready(wq_pop),
      .out_data(wq_data),
      .count(wq_count)
  );

  wire wq_credit = wq_count < WQ_DEPTH[WQ_COUNT_W-1:0];

  function [DRAM_ADDR_W-1:0] staging_addr;
    input [BASE_W-1:0] base;
    input [DESC_W-1:0] desc;
    input [PSLOT_W-1:0] slot;
    input [LINE_W-1:0] line;
    begin
      staging_addr = {base + {{(BASE_W - DESC_W - PSLOT_W) {1'b0}}, desc, slot}, line, 6'd0};
    end
  endfunction

  // Send queued hole lines to staging, one burst for each run of hole lines in
  // an aligned group of eight. A burst is requested only once all its lines are
  // queued, because write data that waited for NAND beats would hold the DRAM
  // write channel, and a fill queued ahead on the channel may need it to drain.
  reg dmw_active_q;
  reg dmw_beat_q;
  reg [RUN_W-1:0] dmw_left_q;
  wire [RUN_W-1:0] wq_run = wq_data[2*DATA_W+CTX_W+:RUN_W];
  wire wq_run_queued = wq_count > {1'b0, wq_run};
  wire wq_issue = wq_valid && wq_run_queued && !dmw_active_q && fr_dmq_ready;

  assign fr_dmq_valid = wq_valid && wq_run_queued && !dmw_active_q;
  assign fr_dmq_write = 1'b1;
  assign fr_dmq_addr = wq_data[WQ_W-1-:DRAM_ADDR_W];
  assign fr_dmq_len = {wq_run, 1'b1};
  assign fr_dmq_tag = {1'b0, {(TAG_W - 1 - CTX_W) {1'b0}}, wq_data[2*DATA_W+:CTX_W]};

  assign fr_dmw_valid = dmw_active_q && wq_valid;
  assign fr_dmw_data = dmw_beat_q ? wq_data[DATA_W+:DATA_W] : wq_data[DATA_W-1:0];
  assign fr_dmw_strb = {STRB_W{1'b1}};
  assign fr_dmw_last = dmw_beat_q && (dmw_left_q == {RUN_W{1'b0}});
  assign wq_pop = fr_dmw_valid && dmw_beat_q && fr_dmw_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dmw_active_q <= 1'b0;
      dmw_beat_q   <= 1'b0;
      dmw_left_q   <= {RUN_W{1'b0}};
    end else if (wq_issue) begin
      dmw_active_q <= 1'b1;
      dmw_beat_q   <= 1'b0;
      dmw_left_q   <= wq_run;
    end else if (fr_dmw_valid && fr_dmw_ready) begin
      dmw_beat_q <= !dmw_beat_q;
      if (dmw_beat_q) begin
        dmw_left_q <= dmw_left_q - 1'b1;
        if (dmw_left_q == {RUN_W{1'b0}}) begin
          dmw_active_q <= 1'b0;
        end
      end
    end
  end

  // Hole packet from NAND
  reg [PKT_IDX_W-1:0] pkt_beat_q;
  reg pkt_stale_q;
  reg pkt_uncorr_q;
  reg [DATA_W-1:0] hole_beat_q;
  reg [CRC_W-1:0] pkt_crc_q;
  reg [POISON_W-1:0] pkt_src_poison_q;
  reg [CRC_W-1:0] pkt_crc_field_q;
  reg [CTX_W-1:0] pkt_ctx_q;
  wire [CTX_W-1:0] pkt_first_ctx = sch_pgw_rd_user[NRD_TAG_LSB+:CTX_W];
  wire pkt_first = pkt_beat_q == {PKT_IDX_W{1'b0}};
  wire pkt_data = pkt_beat_q >= 2;
  wire [6:0] pkt_data_beat = pkt_beat_q[6:0] - 7'd2;
  wire [LINE_W-1:0] pkt_line = pkt_data_beat[6:1];
  wire pkt_uncorr_now = pkt_first ? sch_pgw_rd_user[NRD_UNCORR_BIT] : pkt_uncorr_q;
  wire [SP0_LFN_W-1:0] pkt_lfn = sch_pgw_rd_data[SP0_LFN_LSB+:SP0_LFN_W];
  wire [SP0_TYPE_W-1:0] pkt_type = sch_pgw_rd_data[SP0_TYPE_LSB+:SP0_TYPE_W];
  // Ignore the spare fields of an uncorrectable packet, because they are undefined after the
  // last retry level. The address is looked up again instead, and a frame still mapped there
  // is lost, so reading it again would loop without end.
  wire pkt_stale_now = pkt_first ?
      (!sch_pgw_rd_user[NRD_UNCORR_BIT] &&
      ((pkt_lfn != {{(SP0_LFN_W - LFN_W) {1'b0}}, lfn_q[pkt_first_ctx]}) || pkt_type != PTYPE_DATA)) :
      pkt_stale_q;
  wire pkt_hole_line = !vmask_q[pkt_ctx_q][pkt_line];

  // Find the run of hole lines that starts at this line, within its group of eight
  wire [LINE_W-1:0] group_first = {pkt_line[LINE_W-1:RUN_W], {RUN_W{1'b0}}};
  wire [RUN_LINES-1:0] group_holes = ~vmask_q[pkt_ctx_q][group_first+:RUN_LINES];
  wire [RUN_W-1:0] group_line = pkt_line[RUN_W-1:0];
  wire pkt_run_head = (group_line == {RUN_W{1'b0}}) || !group_holes[group_line-1'b1];
  reg [RUN_W-1:0] pkt_run_last;
  reg run_open;
  integer r;

  always @(*) begin
    pkt_run_last = {RUN_W{1'b0}};
    run_open = 1'b1;
    for (r = 1; r < RUN_LINES; r = r + 1) begin
      if (r > group_line) begin
        if (run_open && group_holes[r]) begin
          pkt_run_last = pkt_run_last + 1'b1;
        end else begin
          run_open = 1'b0;
        end
      end
    end
  end

  // Data beats use the context and flags taken at the first beat, because the user field is
  // the same on every beat of a packet. The ready then depends on registers only.
  wire pkt_keep = pkt_data && pkt_hole_line && !pkt_stale_q && !pkt_uncorr_q;
  wire pkt_needs_push = pkt_keep && pkt_data_beat[0];

  // Hold the hole stream while the queue is full
  assign pgw_rd_ready = !pkt_needs_push || wq_credit;
  wire pkt_take = sch_pgw_rd_valid && pgw_rd_ready;
  wire hole_push = pkt_take && pkt_needs_push;

  assign wq_in_valid = hole_push;

  always @(*) begin
    wq_in_data = {
      staging_addr(reg_base_staging, desc_q[pkt_ctx_q], slot_q[pkt_ctx_q], pkt_line),
      pkt_run_last,
      pkt_ctx_q,
      sch_pgw_rd_data,
      hole_beat_q
    };
  end

  // CRC of the hole packet, with the CRC field taken as zero
  reg  [DATA_W-1:0] crc_beat;
  wire [ CRC_W-1:0] crc_next;

  always @(*) begin
    crc_beat = sch_pgw_rd_data;
    if (pkt_beat_q == 1) begin
      crc_beat[SP1_CRC_LSB+:CRC_W] = {CRC_W{1'b0}};
    end
  end

  iol_crc32c_256 u_crc (
      .crc_in(pkt_first ? CRC_INIT : pkt_crc_q),
      .data(crc_beat),
      .crc_out(crc_next)
  );

  wire pkt_end = pkt_take && sch_pgw_rd_last;

  // Judge the CRC in the cycle after the last beat, when the packet's CRC, flags and context
  // still sit in their registers, to keep the CRC tree of the input beat off the error and
  // poison registers
  reg  pkt_done_q;
  reg  pkt_done_hole_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_done_q <= 1'b0;
      pkt_done_hole_q <= 1'b0;
    end else begin
      pkt_done_q <= pkt_end;
      pkt_done_hole_q <= pkt_end && (state_q[pkt_ctx_q] == C_HOLE) && !pkt_stale_q;
    end
  end

  wire pkt_crc_bad = ~pkt_crc_q != pkt_crc_field_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_beat_q <= {PKT_IDX_W{1'b0}};
      pkt_ctx_q <= {CTX_W{1'b0}};
      pkt_stale_q <= 1'b0;
      pkt_uncorr_q <= 1'b0;
      pkt_crc_q <= CRC_INIT;
      pkt_crc_field_q <= {CRC_W{1'b0}};
      pkt_src_poison_q <= {POISON_W{1'b0}};
    end else if (pkt_take) begin
      pkt_beat_q <= sch_pgw_rd_last ? {PKT_IDX_W{1'b0}} : pkt_beat_q + 1'b1;
      if (pkt_first) begin
        pkt_ctx_q <= pkt_first_ctx;
      end
      pkt_stale_q <= pkt_stale_now;
      pkt_uncorr_q <= pkt_uncorr_now;
      pkt_crc_q <= crc_next;
      if (pkt_beat_q == 1) begin
        pkt_crc_field_q  <= sch_pgw_rd_data[SP1_CRC_LSB+:CRC_W];
        pkt_src_poison_q <= sch_pgw_rd_data[SP1_POISON_LSB+:POISON_W];
      end
    end
  end

  always @(posedge clk) begin
    if (pkt_take && pkt_keep && !pkt_data_beat[0]) begin
      hole_beat_q <= sch_pgw_rd_data;
    end
  end

  // Count staging writes per context
  wire [CTX_W-1:0] wq_in_ctx = wq_in_data[2*DATA_W+:CTX_W];
  wire wq_in_burst = wq_in_valid && pkt_run_head;
  wire [CTX_W-1:0] dmb_ctx = fr_dmb_tag[CTX_W-1:0];

  // Report a finished frame, one per cycle
  reg [NUM_CTX-1:0] finish_req;
  always @(*) begin
    for (c = 0; c < NUM_CTX; c = c + 1) begin
      finish_req[c] = (state_q[c] == C_DRAIN) && (pending_q[c] == {PEND_W{1'b0}});
    end
  end

  reg [CTX_W-1:0] finish_ctx;
  always @(*) begin
    finish_ctx = {CTX_W{1'b0}};
    for (c = NUM_CTX - 1; c >= 0; c = c - 1) begin
      if (finish_req[c]) begin
        finish_ctx = c[CTX_W-1:0];
      end
    end
  end

  assign fdone_valid  = |finish_req;
  assign fdone_desc   = desc_q[finish_ctx];
  assign fdone_slot   = slot_q[finish_ctx];
  assign fdone_poison = poison_q[finish_ctx];
  assign fdone_zero   = zero_holes_q[finish_ctx];

  // A lost frame is confirmed by its second lookup
  wire lost_confirm = rsp_lookup && fm_rsp_mapped && lost_q[rsp_ctx] &&
      (fm_rsp_pfa == pfa_q[rsp_ctx]);

  // Log hole data that is lost. A CRC error in the same cycle as a confirmed loss is dropped.
  wire crc_error = pkt_done_q && !pkt_stale_q && !pkt_uncorr_q && pkt_crc_bad;
  assign fr_err_valid = lost_confirm || crc_error;
  assign fr_err_code  = lost_confirm ? ERR_UNCORRECTABLE : ERR_CRC;
  assign fr_err_info  = {{(ERR_INFO_W - LFN_W) {1'b0}}, lfn_q[lost_confirm?rsp_ctx : pkt_ctx_q]};

  // Context state machines
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < NUM_CTX; c = c + 1) begin
        state_q[c] <= C_IDLE;
        pending_q[c] <= {PEND_W{1'b0}};
        zero_holes_q[c] <= 1'b0;
        retry_q[c] <= 1'b0;
        lost_q[c] <= 1'b0;
      end
    end else begin
      for (c = 0; c < NUM_CTX; c = c + 1) begin
        pending_q[c] <= pending_q[c] + {{(PEND_W - 1) {1'b0}}, wq_in_burst && wq_in_ctx == c[CTX_W-1:0]} -
            {{(PEND_W - 1) {1'b0}}, fr_dmb_valid && dmb_ctx == c[CTX_W-1:0]};
        case (state_q[c])
          C_IDLE: begin
            if (job_valid && free_ctx == c[CTX_W-1:0]) begin
              zero_holes_q[c] <= 1'b0;
              retry_q[c] <= 1'b0;
              lost_q[c] <= 1'b0;
              if (job_vmask == ALL_LINES) begin
                // A relocation hands over a reader count on its source
                state_q[c] <= job_src_valid ? C_RELEASE : C_DRAIN;
              end else if (job_src_valid) begin
                state_q[c] <= C_READ;
              end else begin
                state_q[c] <= C_LOOKUP;
              end
            end
          end
          C_LOOKUP: begin
            if (map_issue && map_ctx == c[CTX_W-1:0]) begin
              state_q[c] <= C_LOOKUP_WAIT;
            end
          end
          C_LOOKUP_WAIT: begin
            if (rsp_lookup && rsp_ctx == c[CTX_W-1:0]) begin
              if (lost_confirm) begin
                // Release the new reader count and keep the poisoned holes
                retry_q[c] <= 1'b0;
                state_q[c] <= C_RELEASE;
              end else if (fm_rsp_mapped) begin
                lost_q[c]  <= 1'b0;
                state_q[c] <= C_READ;
              end else begin
                lost_q[c] <= 1'b0;
                zero_holes_q[c] <= 1'b1;
                state_q[c] <= C_DRAIN;
              end
            end
          end
          C_READ: begin
            if (read_issue && read_ctx == c[CTX_W-1:0]) begin
              state_q[c] <= C_HOLE;
            end
          end
          C_HOLE: begin
            if (pkt_end && pkt_ctx_q == c[CTX_W-1:0]) begin
              state_q[c] <= C_RELEASE;
              retry_q[c] <= pkt_stale_q || pkt_uncorr_q;
              lost_q[c] <= pkt_uncorr_q;
              zero_holes_q[c] <= !pkt_stale_q && pkt_uncorr_q;
            end
          end
          C_RELEASE: begin
            if (map_issue && map_ctx == c[CTX_W-1:0]) begin
              state_q[c] <= retry_q[c] ? C_LOOKUP : C_DRAIN;
            end
          end
          C_DRAIN: begin
            if (finish_req[c] && finish_ctx == c[CTX_W-1:0]) begin
              state_q[c] <= C_IDLE;
            end
          end
          default: state_q[c] <= C_IDLE;
        endcase
      end
    end
  end

  // Context fields
  always @(posedge clk) begin
    for (c = 0; c < NUM_CTX; c = c + 1) begin
      if (state_q[c] == C_IDLE && job_valid && free_ctx == c[CTX_W-1:0]) begin
        lfn_q[c] <= job_lfn;
        vmask_q[c] <= job_vmask;
        desc_q[c] <= job_desc;
        slot_q[c] <= job_slot;
        pfa_q[c] <= job_src_pfa;
        poison_q[c] <= {POISON_W{1'b0}};
      end
      if (state_q[c] == C_LOOKUP_WAIT && rsp_lookup && rsp_ctx == c[CTX_W-1:0]) begin
        pfa_q[c] <= fm_rsp_pfa;
        if (!fm_rsp_mapped) begin
          poison_q[c] <= {POISON_W{1'b0}};
        end
      end
      if (pkt_done_hole_q && pkt_ctx_q == c[CTX_W-1:0]) begin
        // Carry the source's poison and poison every hole beat of a lost frame
        poison_q[c] <= (pkt_src_poison_q & ~beat_mask(
            vmask_q[c]
        )) | ((pkt_uncorr_q || pkt_crc_bad) ? ~beat_mask(
            vmask_q[c]
        ) : {POISON_W{1'b0}});
      end
    end
  end

  // Queue room is checked before every push
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_frame = &{1'b0, wq_in_ready, fr_dmb_tag[TAG_W-1:CTX_W], fm_rsp_tag[TAG_W-3:CTX_W], fm_rsp_tag[TAG_W-1], sch_pgw_rd_user};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
