// Miss handler fill engine

module iol_miss_fill (
    clk,
    rst_n,
    reg_base_cache,
    reg_base_poison,
    // jobs from the entry table
    fill_job_valid,
    fill_job_ready,
    fill_job_id,
    fill_job_lfn,
    fill_job_way,
    fill_job_kind,
    fill_job_buf,
    fill_job_early,
    fill_job_ended,
    // end of an early fill's packet
    fill_end_valid,
    fill_end_id,
    fill_end_poison,
    rx_buf_full,
    rx_fill_active,
    rx_fill_buf,
    rx_fill_next,
    // event drain
    fill_ev_inflight,
    fill_ev_retire,
    // entry progress
    fill_commit_valid,
    fill_drained_valid,
    fill_close_valid,
    fill_event_id,
    fill_lmask_id,
    fill_lmask,
    // byte-mask RAM read port
    fill_bm_req,
    fill_bm_grant,
    fill_bm_addr,
    fill_bm_data,
    // frame buffers
    fb_rd_en,
    fb_rd_addr,
    fb_rd_data,
    fb_free_valid,
    fb_free_id,
    fb_poison0,
    fb_poison1,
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
    dir_mis_rsp_vmask,
    // DRAM writes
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
    drm_mis_dmb_valid,
    fill_dmb_ctx
);

  parameter MISS_ENTRIES = 32;
  parameter NUM_SETS = 2048;

  `include "iol_defs.vh"

  localparam BASE_W = DRAM_ADDR_W - 12;
  localparam EID_W = $clog2(MISS_ENTRIES);
  localparam SET_BITS = $clog2(NUM_SETS);
  localparam FIDX_W = SET_BITS + WAY_W;
  localparam BM_ADDR_W = EID_W + LINE_W;
  localparam FB_ADDR_W = 8;
  localparam INFLIGHT_W = 5;
  localparam NUM_CTX = 2;
  localparam OUT_W = 7;
  localparam BEAT_ADDR_LSB = 5;
  localparam HALF_BYTES = 16;
  localparam RX_BEAT_W = 8;
  localparam [RX_BEAT_W-1:0] FIRST_DATA_BEAT = 8'd2;

  // Fill kinds
  localparam KIND_W = 2;
  localparam [KIND_W-1:0] KIND_DATA = 2'd0;
  localparam [KIND_W-1:0] KIND_ZERO = 2'd1;
  localparam [KIND_W-1:0] KIND_POISON = 2'd2;

  // Context states
  localparam CX_W = 4;
  localparam [CX_W-1:0] CX_FREE = 4'd0;
  localparam [CX_W-1:0] CX_COMMIT = 4'd1;
  localparam [CX_W-1:0] CX_COMMIT_WAIT = 4'd2;
  localparam [CX_W-1:0] CX_DRAIN = 4'd3;
  localparam [CX_W-1:0] CX_WRITE_WAIT = 4'd4;
  localparam [CX_W-1:0] CX_WRITE = 4'd5;
  localparam [CX_W-1:0] CX_CPL_WAIT = 4'd6;
  localparam [CX_W-1:0] CX_CLOSE = 4'd7;
  localparam [CX_W-1:0] CX_CLOSE_WAIT = 4'd8;

  // Write engine states
  localparam WE_W = 2;
  localparam [WE_W-1:0] WE_IDLE = 2'd0;
  localparam [WE_W-1:0] WE_RUN = 2'd1;
  localparam [WE_W-1:0] WE_POISON = 2'd2;
  localparam [WE_W-1:0] WE_END = 2'd3;

  // Output queues
  localparam DMQ_DEPTH = 4;
  // Eight beats cover the time from a line's request to its first data beat at the DRAM port,
  // so that a fill writes one beat every cycle. Four beats held the fill to half of that rate.
  localparam DMW_DEPTH = 8;
  localparam DMQ_CNT_W = 3;
  localparam DMW_CNT_W = 4;
  localparam DMQ_W = DRAM_ADDR_W + DLEN_W + TAG_W;
  localparam DMW_W = DATA_W + STRB_W + 1;
  localparam CREDIT_W = 4;
  localparam [DLEN_W-1:0] LEN_LINE = 4'd1;
  localparam [DLEN_W-1:0] LEN_BEAT = 4'd0;

  input clk;
  input rst_n;
  input [BASE_W-1:0] reg_base_cache;
  input [BASE_W-1:0] reg_base_poison;

  input fill_job_valid;
  output fill_job_ready;
  input [EID_W-1:0] fill_job_id;
  input [LFN_W-1:0] fill_job_lfn;
  input [WAY_W-1:0] fill_job_way;
  input [KIND_W-1:0] fill_job_kind;
  input fill_job_buf;
  input fill_job_early;
  input fill_job_ended;

  input fill_end_valid;
  input [EID_W-1:0] fill_end_id;
  input fill_end_poison;
  input [1:0] rx_buf_full;
  input rx_fill_active;
  input rx_fill_buf;
  input [RX_BEAT_W-1:0] rx_fill_next;

  input [INFLIGHT_W-1:0] fill_ev_inflight;
  input fill_ev_retire;

  output fill_commit_valid;
  output fill_drained_valid;
  output fill_close_valid;
  output [EID_W-1:0] fill_event_id;
  output [EID_W-1:0] fill_lmask_id;
  input [LINE_MASK_W-1:0] fill_lmask;

  output fill_bm_req;
  input fill_bm_grant;
  output [BM_ADDR_W-1:0] fill_bm_addr;
  input [BYTE_MASK_W-1:0] fill_bm_data;

  output fb_rd_en;
  output [FB_ADDR_W-1:0] fb_rd_addr;
  input [DATA_W-1:0] fb_rd_data;
  output fb_free_valid;
  output fb_free_id;
  input [POISON_W-1:0] fb_poison0;
  input [POISON_W-1:0] fb_poison1;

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
  input [LINE_MASK_W-1:0] dir_mis_rsp_vmask;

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
  input drm_mis_dmb_valid;
  input fill_dmb_ctx;

  // Contexts
  reg     [       CX_W-1:0] cx_state_q   [0:NUM_CTX-1];
  reg     [      EID_W-1:0] cx_id_q      [0:NUM_CTX-1];
  reg     [      LFN_W-1:0] cx_lfn_q     [0:NUM_CTX-1];
  reg     [      WAY_W-1:0] cx_way_q     [0:NUM_CTX-1];
  reg     [     KIND_W-1:0] cx_kind_q    [0:NUM_CTX-1];
  reg                       cx_buf_q     [0:NUM_CTX-1];
  reg     [LINE_MASK_W-1:0] cx_vmask_q   [0:NUM_CTX-1];
  reg     [LINE_MASK_W-1:0] cx_lmask_q   [0:NUM_CTX-1];
  reg     [ INFLIGHT_W-1:0] cx_drain_q   [0:NUM_CTX-1];
  reg     [      OUT_W-1:0] cx_out_q     [0:NUM_CTX-1];
  reg                       cx_poison_q  [0:NUM_CTX-1];
  reg     [    NUM_CTX-1:0] cx_ended_q;
  reg     [    NUM_CTX-1:0] cx_own_q;

  // Directory operation in flight
  reg                       dop_valid_q;
  reg                       dop_wait_q;
  reg                       dop_ctx_q;
  reg     [      DOP_W-1:0] dop_code_q;
  reg     [      LFN_W-1:0] dop_lfn_q;
  reg     [      WAY_W-1:0] dop_way_q;
  reg     [LINE_MASK_W-1:0] dop_mask_q;
  reg     [LINE_MASK_W-1:0] dop_mask2_q;
  reg     [    DFLAG_W-1:0] dop_flags_q;

  reg                       ev_commit_q;
  reg                       ev_drained_q;
  reg                       ev_close_q;
  reg     [      EID_W-1:0] ev_id_q;

  // Write engine
  reg     [       WE_W-1:0] we_state_q;
  reg                       we_ctx_q;
  reg     [LINE_MASK_W-1:0] we_rem_q;
  reg     [LINE_MASK_W-1:0] we_lmask_q;
  reg     [     KIND_W-1:0] we_kind_q;
  reg                       we_buf_q;
  reg                       we_own_q;
  reg     [      EID_W-1:0] we_id_q;
  reg                       we_beat_q;
  reg     [     BASE_W-1:0] we_frame_q;
  reg     [DRAM_ADDR_W-1:0] we_paddr_q;
  reg                       we_phalf_q;
  reg     [   POISON_W-1:0] we_pmask_q;
  reg     [BYTE_MASK_W-1:0] we_bm_hold_q;
  reg                       p1_valid_q;
  reg     [     LINE_W-1:0] p1_line_q;
  reg                       p1_beat_q;
  reg                       p1_lm_q;
  reg     [   CREDIT_W-1:0] dmw_credit_q;

  integer                   c;

  // Find the lowest set bit of a line mask
  function [LINE_W-1:0] lowest_line;
    input [LINE_MASK_W-1:0] vec;
    integer i;
    begin
      lowest_line = {LINE_W{1'b0}};
      for (i = LINE_MASK_W - 1; i >= 0; i = i - 1) begin
        if (vec[i]) begin
          lowest_line = i[LINE_W-1:0];
        end
      end
    end
  endfunction

  // Match the end of an early fill's packet to its job or context
  wire job_end = fill_end_valid && fill_end_id == fill_job_id;
  reg [NUM_CTX-1:0] cx_end;

  always @(*) begin
    for (c = 0; c < NUM_CTX; c = c + 1) begin
      cx_end[c] = fill_end_valid && cx_state_q[c] != CX_FREE && cx_id_q[c] == fill_end_id;
    end
  end

  // Pick contexts
  wire cx_free0 = cx_state_q[0] == CX_FREE;
  wire cx_free1 = cx_state_q[1] == CX_FREE;
  wire job_ctx = !cx_free0;
  wire job_take = fill_job_valid && (cx_free0 || cx_free1);

  wire close0 = cx_state_q[0] == CX_CLOSE;
  wire close1 = cx_state_q[1] == CX_CLOSE;
  wire commit0 = cx_state_q[0] == CX_COMMIT;
  wire commit1 = cx_state_q[1] == CX_COMMIT;
  wire dop_idle = !dop_valid_q && !dop_wait_q;
  wire dop_close = dop_idle && (close0 || close1);
  wire dop_commit = dop_idle && !dop_close && (commit0 || commit1);
  wire dop_pick = dop_close ? !close0 : !commit0;
  wire dop_rsp_ok = dir_mis_rsp_valid && dop_wait_q && dir_mis_rsp_code != DRSP_REFUSED;
  wire dop_rsp_refused = dir_mis_rsp_valid && dop_wait_q && dir_mis_rsp_code == DRSP_REFUSED;

  wire wait0 = cx_state_q[0] == CX_WRITE_WAIT;
  wire wait1 = cx_state_q[1] == CX_WRITE_WAIT;
  wire we_start = we_state_q == WE_IDLE && (wait0 || wait1);
  wire we_pick = !wait0;

  wire drained0 = cx_state_q[0] == CX_DRAIN && cx_drain_q[0] == {INFLIGHT_W{1'b0}};
  wire drained1 = cx_state_q[1] == CX_DRAIN && cx_drain_q[1] == {INFLIGHT_W{1'b0}};
  wire drain_pick = !drained0;

  wire dmb_ctx = fill_dmb_ctx;

  // Output queues
  wire dmq_push;
  wire dmw_push;
  wire [DMQ_W-1:0] dmq_in;
  wire [DMW_W-1:0] dmw_in;
  wire [DMQ_W-1:0] dmq_out;
  wire [DMW_W-1:0] dmw_out;
  wire dmq_out_valid;
  wire dmw_out_valid;
  wire [DMQ_CNT_W-1:0] dmq_count;
  wire [DMW_CNT_W-1:0] dmw_count;
  wire dmq_in_ready;
  wire dmw_in_ready;

  // Line write issue
  wire [LINE_W-1:0] we_line = lowest_line(we_rem_q);
  wire we_more = |we_rem_q;
  wire we_space = ({1'b0, dmq_count} + {3'b000, p1_valid_q} < DMQ_DEPTH) &&
      ({1'b0, dmw_count} + {{DMW_CNT_W{1'b0}}, p1_valid_q} < DMW_DEPTH);
  wire we_need_bm = !we_beat_q && we_lmask_q[we_line];
  // Follow the packet into the frame buffer until it has ended
  wire [RX_BEAT_W-1:0] we_beat_index = {1'b0, we_line, we_beat_q};
  wire we_ended = cx_ended_q[we_ctx_q];
  wire we_arrived = we_ended || rx_buf_full[we_buf_q] ||
      (rx_fill_active && rx_fill_buf == we_buf_q && we_beat_index + FIRST_DATA_BEAT < rx_fill_next);
  wire we_try = we_state_q == WE_RUN && we_more && we_space && we_arrived;
  wire we_issue = we_try && (!we_need_bm || fill_bm_grant);
  wire we_flush = we_state_q == WE_RUN && !we_more && !p1_valid_q && we_ended;

  // Beat data and strobes
  wire [BYTE_MASK_W-1:0] p1_bmask = p1_beat_q ? we_bm_hold_q : (p1_lm_q ? fill_bm_data : {BYTE_MASK_W{1'b0}});
  wire [STRB_W-1:0] p1_half = p1_beat_q ? p1_bmask[BYTE_MASK_W-1:STRB_W] : p1_bmask[STRB_W-1:0];
  wire [DATA_W-1:0] p1_data = (we_kind_q == KIND_DATA) ? fb_rd_data : {DATA_W{1'b0}};
  wire [DRAM_ADDR_W-1:0] p1_addr = {we_frame_q, p1_line_q, 6'b000000};

  // Poison a written beat that no host byte covers, if the packet failed or its spare beat lists it
  wire [POISON_W-1:0] we_restored = we_buf_q ? fb_poison1 : fb_poison0;
  wire [POISON_W-1:0] we_pfinal = we_pmask_q & ((we_kind_q == KIND_POISON) ? {POISON_W{1'b1}} :
      we_restored);

  // Poison map beat
  wire we_poison_go = we_state_q == WE_POISON && (|we_pfinal) && dmq_in_ready && dmw_in_ready;
  wire [STRB_W-1:0] we_pstrb = we_phalf_q ? {{HALF_BYTES{1'b1}}, {HALF_BYTES{1'b0}}} :
      {{HALF_BYTES{1'b0}}, {HALF_BYTES{1'b1}}};

  assign dmq_push = (p1_valid_q && !p1_beat_q) || we_poison_go;
  assign dmw_push = p1_valid_q || we_poison_go;
  assign dmq_in = we_poison_go ? {we_paddr_q, LEN_BEAT, {(TAG_W - 1) {1'b0}}, we_ctx_q} :
      {p1_addr, LEN_LINE, {(TAG_W - 1) {1'b0}}, we_ctx_q};
  assign dmw_in = we_poison_go ? {{2{we_pfinal}}, we_pstrb, 1'b1} : {p1_data, ~p1_half, p1_beat_q};

  // Frame and poison map addresses of the starting job
  wire [FIDX_W-1:0] we_start_fidx = {cx_lfn_q[we_pick][SET_BITS-1:0], cx_way_q[we_pick]};
  wire [DRAM_ADDR_W-BEAT_ADDR_LSB-1:0] we_start_pbeat = {reg_base_poison, 7'h00} +
      {{(DRAM_ADDR_W - BEAT_ADDR_LSB - FIDX_W + 1) {1'b0}}, we_start_fidx[FIDX_W-1:1]};
  wire [BASE_W-1:0] we_start_frame = reg_base_cache + {{(BASE_W - FIDX_W) {1'b0}}, we_start_fidx};

  // Step the contexts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < NUM_CTX; c = c + 1) begin
        cx_state_q[c]  <= CX_FREE;
        cx_drain_q[c]  <= {INFLIGHT_W{1'b0}};
        cx_out_q[c]    <= {OUT_W{1'b0}};
        cx_poison_q[c] <= 1'b0;
      end
      cx_ended_q   <= {NUM_CTX{1'b0}};
      cx_own_q     <= {NUM_CTX{1'b0}};
      dop_valid_q  <= 1'b0;
      dop_wait_q   <= 1'b0;
      dop_ctx_q    <= 1'b0;
      ev_commit_q  <= 1'b0;
      ev_drained_q <= 1'b0;
      ev_close_q   <= 1'b0;
      ev_id_q      <= {EID_W{1'b0}};
    end else begin
      ev_commit_q  <= 1'b0;
      ev_drained_q <= 1'b0;
      ev_close_q   <= 1'b0;

      // Take a job
      if (job_take) begin
        cx_state_q[job_ctx]  <= CX_COMMIT;
        cx_poison_q[job_ctx] <= 1'b0;
        cx_ended_q[job_ctx]  <= fill_job_ended || job_end;
        cx_own_q[job_ctx]    <= fill_job_early || fill_job_kind == KIND_DATA;
      end
      for (c = 0; c < NUM_CTX; c = c + 1) begin
        if (cx_end[c]) begin
          cx_ended_q[c] <= 1'b1;
        end
      end

      // Send one directory operation at a time
      if (dop_close || dop_commit) begin
        dop_valid_q <= 1'b1;
        dop_ctx_q <= dop_pick;
        cx_state_q[dop_pick] <= dop_close ? CX_CLOSE_WAIT : CX_COMMIT_WAIT;
      end else if (dop_valid_q && mis_dop_ready) begin
        dop_valid_q <= 1'b0;
        dop_wait_q  <= 1'b1;
      end
      if (dop_rsp_refused) begin
        dop_wait_q <= 1'b0;
        cx_state_q[dop_ctx_q] <= (cx_state_q[dop_ctx_q] == CX_CLOSE_WAIT) ? CX_CLOSE : CX_COMMIT;
      end
      if (dop_rsp_ok) begin
        dop_wait_q <= 1'b0;
        ev_id_q <= cx_id_q[dop_ctx_q];
        if (cx_state_q[dop_ctx_q] == CX_CLOSE_WAIT) begin
          cx_state_q[dop_ctx_q] <= CX_FREE;
          ev_close_q <= 1'b1;
        end else begin
          // Count events that may predate the commit, so their byte masks land first
          cx_state_q[dop_ctx_q] <= CX_DRAIN;
          cx_drain_q[dop_ctx_q] <= fill_ev_inflight - {{(INFLIGHT_W - 1) {1'b0}}, fill_ev_retire};
          ev_commit_q <= 1'b1;
        end
      end

      // Drain older events
      for (c = 0; c < NUM_CTX; c = c + 1) begin
        if (cx_state_q[c] == CX_DRAIN && fill_ev_retire &&
            cx_drain_q[c] != {INFLIGHT_W{1'b0}} && !(dop_rsp_ok && dop_ctx_q == c[0])) begin
          cx_drain_q[c] <= cx_drain_q[c] - 1'b1;
        end
      end
      if (!dop_rsp_ok && (drained0 || drained1)) begin
        cx_state_q[drain_pick] <= CX_WRITE_WAIT;
        ev_drained_q <= 1'b1;
        ev_id_q <= cx_id_q[drain_pick];
      end

      // Hand the context to the write engine and take it back
      if (we_start) begin
        cx_state_q[we_pick] <= CX_WRITE;
      end
      if (we_state_q == WE_END) begin
        cx_state_q[we_ctx_q] <= CX_CPL_WAIT;
      end
      if (we_poison_go) begin
        cx_poison_q[we_ctx_q] <= 1'b1;
      end

      // Count write completions
      for (c = 0; c < NUM_CTX; c = c + 1) begin
        if (dmq_push && we_ctx_q == c[0] && !(drm_mis_dmb_valid && dmb_ctx == c[0])) begin
          cx_out_q[c] <= cx_out_q[c] + 1'b1;
        end else if (!(dmq_push && we_ctx_q == c[0]) && drm_mis_dmb_valid && dmb_ctx == c[0]) begin
          cx_out_q[c] <= cx_out_q[c] - 1'b1;
        end
        if (cx_state_q[c] == CX_CPL_WAIT && cx_out_q[c] == {OUT_W{1'b0}}) begin
          cx_state_q[c] <= CX_CLOSE;
        end
      end
    end
  end

  // Latch job and operation payloads
  always @(posedge clk) begin
    for (c = 0; c < NUM_CTX; c = c + 1) begin
      if (cx_end[c] && fill_end_poison) begin
        cx_kind_q[c] <= KIND_POISON;
      end
    end
    if (job_take) begin
      cx_id_q[job_ctx]   <= fill_job_id;
      cx_lfn_q[job_ctx]  <= fill_job_lfn;
      cx_way_q[job_ctx]  <= fill_job_way;
      cx_kind_q[job_ctx] <= (job_end && fill_end_poison) ? KIND_POISON : fill_job_kind;
      cx_buf_q[job_ctx]  <= fill_job_buf;
    end
    if (dop_rsp_ok && cx_state_q[dop_ctx_q] == CX_COMMIT_WAIT) begin
      cx_vmask_q[dop_ctx_q] <= dir_mis_rsp_vmask;
    end
    if (we_start) begin
      cx_lmask_q[we_pick] <= fill_lmask;
    end
    if (dop_close || dop_commit) begin
      dop_code_q  <= dop_close ? DOP_FILL_CLOSE : DOP_FILL_COMMIT;
      dop_lfn_q   <= cx_lfn_q[dop_pick];
      dop_way_q   <= cx_way_q[dop_pick];
      dop_mask_q  <= dop_close ? ~cx_vmask_q[dop_pick] : {LINE_MASK_W{1'b0}};
      dop_mask2_q <= dop_close ? cx_lmask_q[dop_pick] : {LINE_MASK_W{1'b0}};
      dop_flags_q <= {DFLAG_W{1'b0}};
      if (dop_close && cx_poison_q[dop_pick]) begin
        dop_flags_q[DFLAG_POISON] <= 1'b1;
      end
    end
  end

  // Run the write engine
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      we_state_q   <= WE_IDLE;
      we_ctx_q     <= 1'b0;
      we_rem_q     <= {LINE_MASK_W{1'b0}};
      we_beat_q    <= 1'b0;
      p1_valid_q   <= 1'b0;
      dmw_credit_q <= {CREDIT_W{1'b0}};
    end else begin
      p1_valid_q <= we_issue;
      case (we_state_q)
        WE_IDLE: begin
          if (we_start) begin
            we_state_q <= WE_RUN;
            we_ctx_q   <= we_pick;
            we_rem_q   <= ~cx_vmask_q[we_pick];
            we_beat_q  <= 1'b0;
          end
        end
        WE_RUN: begin
          if (we_issue) begin
            we_beat_q <= !we_beat_q;
            if (we_beat_q) begin
              we_rem_q[we_line] <= 1'b0;
            end
          end
          if (we_flush) begin
            we_state_q <= (we_kind_q == KIND_ZERO) ? WE_END : WE_POISON;
          end
        end
        WE_POISON: begin
          if (!(|we_pfinal) || we_poison_go) begin
            we_state_q <= WE_END;
          end
        end
        default: begin
          we_state_q <= WE_IDLE;
        end
      endcase

      // Hold write data until its request is accepted
      if ((mis_dmq_valid && drm_mis_dmq_ready) &&
          !(mis_dmw_valid && drm_mis_dmw_ready && mis_dmw_last)) begin
        dmw_credit_q <= dmw_credit_q + 1'b1;
      end else if (!(mis_dmq_valid && drm_mis_dmq_ready) &&
          (mis_dmw_valid && drm_mis_dmw_ready && mis_dmw_last)) begin
        dmw_credit_q <= dmw_credit_q - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (we_state_q != WE_IDLE && cx_end[we_ctx_q] && fill_end_poison) begin
      we_kind_q <= KIND_POISON;
    end
    if (we_start) begin
      we_lmask_q <= fill_lmask;
      we_kind_q  <= (cx_end[we_pick] && fill_end_poison) ? KIND_POISON : cx_kind_q[we_pick];
      we_buf_q   <= cx_buf_q[we_pick];
      we_own_q   <= cx_own_q[we_pick];
      we_id_q    <= cx_id_q[we_pick];
      we_frame_q <= we_start_frame;
      we_paddr_q <= {we_start_pbeat, {BEAT_ADDR_LSB{1'b0}}};
      we_phalf_q <= we_start_fidx[0];
      we_pmask_q <= {POISON_W{1'b0}};
    end
    if (we_issue) begin
      p1_line_q <= we_line;
      p1_beat_q <= we_beat_q;
      p1_lm_q   <= we_lmask_q[we_line];
    end
    if (p1_valid_q && !p1_beat_q) begin
      we_bm_hold_q <= p1_bmask;
    end
    if (p1_valid_q) begin
      we_pmask_q[{p1_line_q, p1_beat_q}] <= !(|p1_half);
    end
  end

  iol_fifo #(
      .WIDTH(DMQ_W),
      .DEPTH(DMQ_DEPTH)
  ) u_dmq_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dmq_push),
      .in_ready (dmq_in_ready),
      .in_data  (dmq_in),
      .out_valid(dmq_out_valid),
      .out_ready(drm_mis_dmq_ready),
      .out_data (dmq_out),
      .count    (dmq_count)
  );

  iol_fifo #(
      .WIDTH(DMW_W),
      .DEPTH(DMW_DEPTH)
  ) u_dmw_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dmw_push),
      .in_ready (dmw_in_ready),
      .in_data  (dmw_in),
      .out_valid(dmw_out_valid),
      .out_ready(drm_mis_dmw_ready && dmw_credit_q != {CREDIT_W{1'b0}}),
      .out_data (dmw_out),
      .count    (dmw_count)
  );

  assign fill_job_ready = cx_free0 || cx_free1;
  assign fill_commit_valid = ev_commit_q;
  assign fill_drained_valid = ev_drained_q;
  assign fill_close_valid = ev_close_q;
  assign fill_event_id = ev_id_q;
  assign fill_lmask_id = cx_id_q[we_pick];

  assign fill_bm_req = we_try && we_need_bm;
  assign fill_bm_addr = {we_id_q, we_line};
  assign fb_rd_en = we_issue && we_kind_q == KIND_DATA;
  assign fb_rd_addr = {we_buf_q, we_line, we_beat_q};
  assign fb_free_valid = we_state_q == WE_END && we_own_q;
  assign fb_free_id = we_buf_q;

  assign mis_dop_valid = dop_valid_q;
  assign mis_dop_code = dop_code_q;
  assign mis_dop_lfn = dop_lfn_q;
  assign mis_dop_way = dop_way_q;
  assign mis_dop_mask = dop_mask_q;
  assign mis_dop_mask2 = dop_mask2_q;
  assign mis_dop_flags = dop_flags_q;

  assign mis_dmq_valid = dmq_out_valid;
  assign mis_dmq_write = 1'b1;
  assign {mis_dmq_addr, mis_dmq_len, mis_dmq_tag} = dmq_out;
  assign mis_dmw_valid = dmw_out_valid && dmw_credit_q != {CREDIT_W{1'b0}};
  assign {mis_dmw_data, mis_dmw_strb, mis_dmw_last} = dmw_out;

endmodule
