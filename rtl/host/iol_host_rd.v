// Host read bursts and read data buffer

module iol_host_rd (
    clk,
    rst_n,
    hst_ar_acc,
    s_axi_arid,
    hst_rd_free_valid,
    hst_rd_free_idx,
    hst_info_valid,
    hst_info_idx,
    hst_info_resp,
    hst_info_beat,
    hst_info_len,
    hst_info_kmask,
    hst_ralloc_valid,
    hst_ralloc_burst,
    hst_ralloc_line,
    hst_ralloc_beat,
    hst_ralloc_one,
    hst_rline_busy,
    hst_rline_beat,
    hst_rline_one,
    hst_rdone_valid,
    hst_rdone_idx,
    hst_time,
    hst_time_wrap,
    hst_rlat_valid,
    hst_rlat_miss,
    hst_rlat_cycles,
    mis_hst_replay_valid,
    mis_hst_replay_tag,
    drm_hrd_valid,
    drm_hrd_tag,
    drm_hrd_data,
    drm_rline_map,
    drm_rline_beat,
    drm_rline_poison,
    mis_hrd_valid,
    mis_hrd_ready,
    mis_hrd_tag,
    mis_hrd_beat,
    mis_hrd_data,
    mis_hrd_err,
    s_axi_rid,
    s_axi_rdata,
    s_axi_rresp,
    s_axi_rlast,
    s_axi_rvalid,
    s_axi_rready
);

  parameter HOST_ID_W = 8;

  `include "iol_defs.vh"

  localparam BURST_IDX_W = 6;
  localparam BURSTS = 64;
  localparam LEN_W = 8;
  localparam ALLOC_W = LEN_W + 1;
  localparam RLINES = 128;
  localparam RBEATS = 256;
  localparam HRD_W = RTAG_W + 1 + DATA_W + 1;
  localparam OUTQ_DEPTH = 4;
  localparam OUTQ_PTR_W = 2;
  localparam OUTQ_CNT_W = 3;
  localparam OUTQ_W = BURST_IDX_W + 1 + HOST_ID_W + DATA_W + 2 + 1;
  localparam OUTQ_LAST = 0;
  localparam OUTQ_RESP_LSB = 1;
  localparam OUTQ_DATA_LSB = 3;
  localparam OUTQ_ID_LSB = OUTQ_DATA_LSB + DATA_W;
  localparam OUTQ_FIRST = OUTQ_ID_LSB + HOST_ID_W;
  localparam OUTQ_IDX_LSB = OUTQ_FIRST + 1;
  localparam FASTQ_CNT_W = 2;
  localparam [FASTQ_CNT_W-1:0] FASTQ_DEPTH = 2'd2;
  localparam LAT_W = 24;
  localparam EPOCH_W = 2;
  localparam [EPOCH_W-1:0] EPOCH_OLD = 2'd2;
  localparam [1:0] RESP_OKAY = 2'd0;
  localparam [1:0] RESP_SLVERR = 2'd2;

  input clk;
  input rst_n;
  input hst_ar_acc;
  input [HOST_ID_W-1:0] s_axi_arid;
  output hst_rd_free_valid;
  output [BURST_IDX_W-1:0] hst_rd_free_idx;
  input hst_info_valid;
  input [BURST_IDX_W-1:0] hst_info_idx;
  input [1:0] hst_info_resp;
  input hst_info_beat;
  input [LEN_W-1:0] hst_info_len;
  input [LEN_W-1:0] hst_info_kmask;
  input hst_ralloc_valid;
  input [BURST_IDX_W-1:0] hst_ralloc_burst;
  input [RTAG_W-1:0] hst_ralloc_line;
  input hst_ralloc_beat;
  input hst_ralloc_one;
  output [RLINES-1:0] hst_rline_busy;
  output [RLINES-1:0] hst_rline_beat;
  output [RLINES-1:0] hst_rline_one;
  output hst_rdone_valid;
  output [RTAG_W-1:0] hst_rdone_idx;
  input [LAT_W-1:0] hst_time;
  input hst_time_wrap;
  output hst_rlat_valid;
  output hst_rlat_miss;
  output [LAT_W-1:0] hst_rlat_cycles;
  input mis_hst_replay_valid;
  input [RTAG_W-1:0] mis_hst_replay_tag;
  input drm_hrd_valid;
  input [RTAG_W-1:0] drm_hrd_tag;
  input [DATA_W-1:0] drm_hrd_data;
  input [RLINES-1:0] drm_rline_map;
  input [RLINES-1:0] drm_rline_beat;
  input [RLINES-1:0] drm_rline_poison;
  input mis_hrd_valid;
  output mis_hrd_ready;
  input [RTAG_W-1:0] mis_hrd_tag;
  input mis_hrd_beat;
  input [DATA_W-1:0] mis_hrd_data;
  input mis_hrd_err;
  output [HOST_ID_W-1:0] s_axi_rid;
  output [DATA_W-1:0] s_axi_rdata;
  output [1:0] s_axi_rresp;
  output s_axi_rlast;
  output s_axi_rvalid;
  input s_axi_rready;

  integer i;

  // Line of a burst after line k, wrapping inside a WRAP region
  function [LEN_W-1:0] next_k;
    input [LEN_W-1:0] k;
    input [LEN_W-1:0] kmask;
    begin
      next_k = (k + 1'b1) & kmask;
    end
  endfunction

  // Burst state
  reg [BURSTS-1:0] b_valid_q;
  reg [BURSTS-1:0] b_info_q;
  reg [BURSTS-1:0] b_head_q;
  reg [BURSTS-1:0] b_tail_q;
  reg [BURSTS-1:0] b_beat_q;
  reg [BURSTS-1:0] b_first_q;
  reg [BURSTS-1:0] b_wrap_odd_q;
  reg [BURSTS-1:0] b_rdy_q;
  reg [BURSTS-1:0] b_hold_q;
  reg [BURSTS-1:0] b_ndone_q;
  reg [1:0] b_resp_q[0:BURSTS-1];
  reg [HOST_ID_W-1:0] b_id_q[0:BURSTS-1];
  reg [BURST_IDX_W-1:0] b_pred_q[0:BURSTS-1];
  reg [LEN_W-1:0] b_k_q[0:BURSTS-1];
  reg [LEN_W-1:0] b_kmask_q[0:BURSTS-1];
  reg [LEN_W-1:0] b_left_q[0:BURSTS-1];
  reg [ALLOC_W-1:0] b_alloc_q[0:BURSTS-1];
  reg [RTAG_W-1:0] b_base_q[0:BURSTS-1];
  reg [RTAG_W-1:0] b_line_q[0:BURSTS-1];

  // Buffer line state
  reg [RLINES-1:0] l_busy_q;
  reg [RLINES-1:0] l_sent_q;
  reg [RLINES-1:0] l_done_q;
  reg [RLINES-1:0] l_first_beat_q;
  reg [RLINES-1:0] l_one_q;
  reg [1:0] l_need_q[0:RLINES-1];
  reg [1:0] l_err_q[0:RLINES-1];
  reg [BURST_IDX_W-1:0] l_owner_q[0:RLINES-1];

  assign hst_rline_busy = l_busy_q;

  // The first beat that the host wants of each line, and whether it wants only that one
  assign hst_rline_beat = l_first_beat_q;
  assign hst_rline_one  = l_one_q;

  // Look up the DRAM beat in the port's tables by tag on the way in
  // A read hit's poison map beat comes with the hit's tag and carries no line data.
  wire dram_beat_valid = drm_hrd_valid && !drm_rline_map[drm_hrd_tag];
  wire dram_beat_index = drm_rline_beat[drm_hrd_tag];
  wire dram_beat_poison = drm_rline_poison[drm_hrd_tag];

  // Incoming beats, DRAM first, miss handler behind a skid buffer
  wire skid_valid;
  wire [HRD_W-1:0] skid_data;

  iol_skid #(
      .WIDTH(HRD_W)
  ) u_mis_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mis_hrd_valid),
      .in_ready (mis_hrd_ready),
      .in_data  ({mis_hrd_tag, mis_hrd_beat, mis_hrd_data, mis_hrd_err}),
      .out_valid(skid_valid),
      .out_ready(!dram_beat_valid),
      .out_data (skid_data)
  );

  reg s1_valid_q;
  reg s1_own_q;
  reg [RTAG_W-1:0] s1_tag_q;
  reg s1_beat_q;
  reg [DATA_W-1:0] s1_data_q;
  reg s1_err_q;
  reg s1_mis_q;
  reg [BURST_IDX_W-1:0] s1_owner_q;
  wire [RTAG_W-1:0] skid_tag = skid_data[HRD_W-1-:RTAG_W];

  // Line complete when its wanted beats are in
  // The miss handler sends beat 0 and then beat 1 of every line, so a line that it feeds is held
  // until beat 1, which keeps that beat out of a later use of the line.
  wire [1:0] s1_beat_bit = s1_beat_q ? 2'b10 : 2'b01;
  wire s1_mis_wait = s1_mis_q && !s1_beat_q;
  wire [1:0] s1_need_left = l_need_q[s1_tag_q] & ~s1_beat_bit;
  wire s1_line_done = s1_valid_q && (s1_need_left == 2'b00) && !s1_mis_wait;

  assign hst_rdone_valid = s1_line_done;
  assign hst_rdone_idx   = s1_tag_q;

  // Output queue, two writes a cycle
  reg [OUTQ_W-1:0] outq_q[0:OUTQ_DEPTH-1];
  reg [OUTQ_PTR_W-1:0] outq_wr_q;
  reg [OUTQ_PTR_W-1:0] outq_rd_q;
  reg [OUTQ_CNT_W-1:0] outq_count_q;
  reg p1_valid_q;
  reg [HOST_ID_W-1:0] p1_id_q;
  reg [1:0] p1_resp_q;
  reg [RTAG_W-1:0] p1_line_q;
  reg p1_beat_q;
  reg p1_last_q;
  reg p1_first_q;
  reg [BURST_IDX_W-1:0] p1_idx_q;

  wire [OUTQ_CNT_W-1:0] outq_used = outq_count_q + {2'b00, p1_valid_q};
  wire pick_room = (outq_used <= 3'd2);
  wire bypass_room = (outq_used <= 3'd3);
  wire outq_empty = (outq_count_q == {OUTQ_CNT_W{1'b0}});

  // First-beat queue, shown on R ahead of the output queue
  reg [OUTQ_W-1:0] fastq_q[0:FASTQ_DEPTH-1];
  reg fastq_wr_q;
  reg fastq_rd_q;
  reg [FASTQ_CNT_W-1:0] fastq_count_q;
  reg show_fast_q;

  wire fastq_empty = (fastq_count_q == {FASTQ_CNT_W{1'b0}});
  wire fastq_room = (fastq_count_q != FASTQ_DEPTH);
  wire r_idle = outq_empty && fastq_empty && !p1_valid_q;

  // Bursts allowed to send
  reg [BURSTS-1:0] eligible;

  always @(*) begin
    for (i = 0; i < BURSTS; i = i + 1) begin
      eligible[i] = b_valid_q[i] && b_info_q[i] && b_head_q[i] &&
          ((b_resp_q[i] != RESP_OKAY) || b_rdy_q[i]);
    end
  end

  wire [BURSTS-1:0] grant;
  wire pick = pick_room && (|eligible);

  iol_rr_arb #(
      .N(BURSTS)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (eligible),
      .advance(pick),
      .grant  (grant)
  );

  reg [BURST_IDX_W-1:0] pick_idx;

  always @(*) begin
    pick_idx = {BURST_IDX_W{1'b0}};
    for (i = 0; i < BURSTS; i = i + 1) begin
      if (grant[i]) begin
        pick_idx = pick_idx | i[BURST_IDX_W-1:0];
      end
    end
  end

  // Straight-through beat for the oldest line of its ID
  // A line's owner is set only when the line is allocated, before any of its data, so the owner
  // registered with the beat is current for a line that its burst still holds. The beat must
  // also be in the burst's current line, which is allocated to the burst.
  wire [BURST_IDX_W-1:0] bypass_idx = s1_owner_q;
  wire bypass_cur_held = ({1'b0, b_k_q[bypass_idx]} < b_alloc_q[bypass_idx]);
  wire bypass_line_match = (b_line_q[bypass_idx] == s1_tag_q);
  wire bypass_core = s1_own_q && b_valid_q[bypass_idx] && b_info_q[bypass_idx] &&
      b_head_q[bypass_idx] &&
      (b_resp_q[bypass_idx] == RESP_OKAY) && bypass_cur_held && bypass_line_match &&
      (b_beat_q[bypass_idx] == s1_beat_q);
  wire [HOST_ID_W-1:0] bypass_id = b_id_q[bypass_idx];

  // Beats of the same ID queued or in the pick stage, which a first beat must not pass
  reg [OUTQ_DEPTH-1:0] outq_id_hit;
  reg [OUTQ_PTR_W-1:0] outq_age;

  always @(*) begin
    for (i = 0; i < OUTQ_DEPTH; i = i + 1) begin
      outq_age = i[OUTQ_PTR_W-1:0] - outq_rd_q;
      outq_id_hit[i] = ({1'b0, outq_age} < outq_count_q) &&
          (outq_q[i][OUTQ_ID_LSB+:HOST_ID_W] == bypass_id);
    end
  end

  wire bypass_id_queued = (|outq_id_hit) || (p1_valid_q && (p1_id_q == bypass_id));

  // Route of the straight-through beat
  // A first beat goes to the first-beat queue unless R is idle, where it is shown at once and
  // enters the output queue like any other straight-through beat.
  wire bypass_fast = !r_idle && b_first_q[bypass_idx] && fastq_room && !bypass_id_queued;
  wire bypass = bypass_core && (bypass_fast || bypass_room);
  wire bypass_to_fast = bypass_core && bypass_fast;
  wire bypass_to_outq = bypass_core && !bypass_fast && bypass_room;

  // Advance of the picked burst
  wire pick_err = (b_resp_q[pick_idx] != RESP_OKAY);
  wire pick_leave = b_beat_q[pick_idx];
  wire pick_last = (b_left_q[pick_idx] == {LEN_W{1'b0}});
  wire [LEN_W-1:0] pick_k_next = next_k(b_k_q[pick_idx], b_kmask_q[pick_idx]);
  wire [RTAG_W-1:0] pick_line_next = b_base_q[pick_idx] + pick_k_next[RTAG_W-1:0];
  wire pick_release = pick && !pick_err &&
      ((pick_leave && !(b_wrap_odd_q[pick_idx] && b_first_q[pick_idx])) || pick_last);
  wire [RTAG_W-1:0] pick_line = b_line_q[pick_idx];

  // Advance of the bypassed burst
  wire bypass_leave = b_beat_q[bypass_idx];
  wire bypass_last = (b_left_q[bypass_idx] == {LEN_W{1'b0}});
  wire [LEN_W-1:0] bypass_k_next = next_k(b_k_q[bypass_idx], b_kmask_q[bypass_idx]);
  wire [RTAG_W-1:0] bypass_line_next = b_base_q[bypass_idx] + bypass_k_next[RTAG_W-1:0];
  wire bypass_release = bypass &&
      ((bypass_leave && !(b_wrap_odd_q[bypass_idx] && b_first_q[bypass_idx])) || bypass_last);

  wire pick_free = pick && pick_last;
  wire bypass_free = bypass && bypass_last;

  // Look up the owner burst on the way in, to keep it off the R outputs
  // A beat of a line that its burst has already left belongs to no burst. It is taken into the
  // line, and marks nothing in the burst slot, which may hold a new burst by then.
  wire drm_line_held = !l_sent_q[drm_hrd_tag] && !(pick_release && (pick_line == drm_hrd_tag)) &&
      !(bypass_release && (s1_tag_q == drm_hrd_tag));
  wire skid_line_held = !l_sent_q[skid_tag] && !(pick_release && (pick_line == skid_tag)) &&
      !(bypass_release && (s1_tag_q == skid_tag));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_own_q   <= 1'b0;
      s1_tag_q   <= {RTAG_W{1'b0}};
      s1_beat_q  <= 1'b0;
      s1_err_q   <= 1'b0;
      s1_mis_q   <= 1'b0;
      s1_owner_q <= {BURST_IDX_W{1'b0}};
    end else begin
      s1_valid_q <= dram_beat_valid || skid_valid;
      s1_mis_q   <= !dram_beat_valid;
      if (dram_beat_valid) begin
        s1_own_q   <= drm_line_held;
        s1_tag_q   <= drm_hrd_tag;
        s1_beat_q  <= dram_beat_index;
        s1_err_q   <= dram_beat_poison;
        s1_owner_q <= l_owner_q[drm_hrd_tag];
      end else begin
        s1_own_q   <= skid_valid && skid_line_held;
        s1_tag_q   <= skid_tag;
        s1_beat_q  <= skid_data[DATA_W+1];
        s1_err_q   <= skid_data[0];
        s1_owner_q <= l_owner_q[skid_tag];
      end
    end
  end

  always @(posedge clk) begin
    s1_data_q <= dram_beat_valid ? drm_hrd_data : skid_data[DATA_W:1];
  end

  // Current line of the owner burst completing now
  wire bypass_line_done = s1_own_q && s1_line_done && bypass_cur_held && bypass_line_match;

  // Next line of the owner burst completing now
  wire bypass_next_done = s1_own_q && s1_line_done &&
      ({1'b0, bypass_k_next} < b_alloc_q[bypass_idx]) && (s1_tag_q == bypass_line_next);

  // Readiness of the next line after an advance
  // A burst is ready when its current line is its own and holds its wanted beats. The flag
  // b_ndone_q tells whether the line after the current one is ready, so the pick needs no
  // buffer lookup behind the arbiter. It is looked up again in the cycle after a burst moves
  // on, which is early enough because the burst then sends beat 0 before it can move again.
  // A line that completes in the very cycle its burst moves onto it is found by the same
  // lookup a cycle later, at the cost of one idle cycle for that burst.
  wire bypass_rdy_next = bypass_leave ? b_ndone_q[bypass_idx] :
      (l_done_q[s1_tag_q] || s1_line_done);

  // Next-line lookups for the bursts that moved on in the last cycle
  // Each lookup reads lines below the burst's allocation count only, which are lines of the
  // burst now in the slot.
  reg pick_refresh_valid_q;
  reg [BURST_IDX_W-1:0] pick_refresh_idx_q;
  reg bypass_refresh_valid_q;
  reg [BURST_IDX_W-1:0] bypass_refresh_idx_q;

  wire [LEN_W-1:0] pick_refresh_k_next = next_k(
      b_k_q[pick_refresh_idx_q], b_kmask_q[pick_refresh_idx_q]
  );
  wire [RTAG_W-1:0] pick_refresh_line =
      b_base_q[pick_refresh_idx_q] + pick_refresh_k_next[RTAG_W-1:0];
  wire pick_refresh_done = ({1'b0, pick_refresh_k_next} < b_alloc_q[pick_refresh_idx_q]) &&
      (l_done_q[pick_refresh_line] || (s1_line_done && (s1_tag_q == pick_refresh_line)));
  wire pick_refresh_cur = ({1'b0, b_k_q[pick_refresh_idx_q]} < b_alloc_q[pick_refresh_idx_q]) &&
      l_done_q[b_line_q[pick_refresh_idx_q]];
  wire [LEN_W-1:0] bypass_refresh_k_next = next_k(
      b_k_q[bypass_refresh_idx_q], b_kmask_q[bypass_refresh_idx_q]
  );
  wire [RTAG_W-1:0] bypass_refresh_line =
      b_base_q[bypass_refresh_idx_q] + bypass_refresh_k_next[RTAG_W-1:0];
  wire bypass_refresh_done = ({1'b0, bypass_refresh_k_next} < b_alloc_q[bypass_refresh_idx_q]) &&
      (l_done_q[bypass_refresh_line] || (s1_line_done && (s1_tag_q == bypass_refresh_line)));
  wire bypass_refresh_cur =
      ({1'b0, b_k_q[bypass_refresh_idx_q]} < b_alloc_q[bypass_refresh_idx_q]) &&
      l_done_q[b_line_q[bypass_refresh_idx_q]];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_refresh_valid_q <= 1'b0;
      pick_refresh_idx_q <= {BURST_IDX_W{1'b0}};
      bypass_refresh_valid_q <= 1'b0;
      bypass_refresh_idx_q <= {BURST_IDX_W{1'b0}};
    end else begin
      pick_refresh_valid_q <= pick && pick_leave;
      pick_refresh_idx_q <= pick_idx;
      bypass_refresh_valid_q <= bypass && bypass_leave;
      bypass_refresh_idx_q <= bypass_idx;
    end
  end

  // Buffer RAM, one beat per row
  wire [DATA_W-1:0] ram_rd_data;

  iol_ram_1r1w #(
      .DEPTH(RBEATS),
      .WIDTH(DATA_W)
  ) u_rbuf (
      .clk    (clk),
      .rd_en  (pick && !pick_err),
      .rd_addr({pick_line, b_beat_q[pick_idx]}),
      .rd_data(ram_rd_data),
      .wr_en  (s1_valid_q),
      .wr_addr({s1_tag_q, s1_beat_q}),
      .wr_data(s1_data_q)
  );

  // Picked beat meta, data follows from the RAM
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
      p1_id_q    <= {HOST_ID_W{1'b0}};
      p1_resp_q  <= RESP_OKAY;
      p1_line_q  <= {RTAG_W{1'b0}};
      p1_beat_q  <= 1'b0;
      p1_last_q  <= 1'b0;
      p1_first_q <= 1'b0;
      p1_idx_q   <= {BURST_IDX_W{1'b0}};
    end else begin
      p1_valid_q <= pick;
      if (pick) begin
        p1_id_q    <= b_id_q[pick_idx];
        p1_resp_q  <= b_resp_q[pick_idx];
        p1_line_q  <= pick_line;
        p1_beat_q  <= b_beat_q[pick_idx];
        p1_last_q  <= pick_last;
        p1_first_q <= b_first_q[pick_idx];
        p1_idx_q   <= pick_idx;
      end
    end
  end

  // Poison of a buffered beat, looked up while its line is still held
  wire [1:0] p1_resp = (p1_resp_q != RESP_OKAY) ? p1_resp_q :
      (l_err_q[p1_line_q][p1_beat_q] ? RESP_SLVERR : RESP_OKAY);

  // Queue writes, picked beat ahead of the bypass beat
  // The bypass beat is written wherever there is room and counted only when taken, so that the
  // route decision stays off the enables of the data bits.
  wire [OUTQ_W-1:0] p1_entry = {p1_idx_q, p1_first_q, p1_id_q, ram_rd_data, p1_resp, p1_last_q};
  wire [OUTQ_W-1:0] bypass_entry = {
    bypass_idx,
    b_first_q[bypass_idx],
    bypass_id,
    s1_data_q,
    s1_err_q ? RESP_SLVERR : RESP_OKAY,
    bypass_last
  };
  wire [OUTQ_PTR_W-1:0] outq_wr_next = outq_wr_q + {1'b0, p1_valid_q};

  always @(posedge clk) begin
    if (p1_valid_q) begin
      outq_q[outq_wr_q] <= p1_entry;
    end
    if (s1_valid_q && bypass_room) begin
      outq_q[outq_wr_next] <= bypass_entry;
    end
    if (s1_valid_q && fastq_room) begin
      fastq_q[fastq_wr_q] <= bypass_entry;
    end
  end

  // Show a straight-through beat on R at once when nothing is queued ahead of it
  // It still enters the output queue, where it stays as the head if R is stalled. This saves the
  // cycle that a read starting at the second beat of a line needs to meet the hit latency.
  // The queue states alone select the straight-through fields, so that the bypass decision
  // drives only RVALID and stays off the select of the 256 data bits.
  wire direct = bypass_core && r_idle;
  wire show_bypass = outq_empty && !show_fast_q;
  wire [OUTQ_W-1:0] queued_head = show_fast_q ? fastq_q[fastq_rd_q] : outq_q[outq_rd_q];
  wire [OUTQ_W-1:0] r_head = show_bypass ? bypass_entry : queued_head;

  assign s_axi_rvalid = show_fast_q || !outq_empty || direct;
  assign s_axi_rid = r_head[OUTQ_ID_LSB+:HOST_ID_W];
  assign s_axi_rdata = r_head[OUTQ_DATA_LSB+:DATA_W];
  assign s_axi_rresp = r_head[OUTQ_RESP_LSB+:2];
  assign s_axi_rlast = r_head[OUTQ_LAST];

  // Queue pointers
  // A beat shown on R stays there until taken. Otherwise the first-beat queue goes first.
  wire r_pop = s_axi_rvalid && s_axi_rready;
  wire r_held = s_axi_rvalid && !s_axi_rready;
  wire outq_pop = r_pop && !show_fast_q;
  wire fastq_pop = show_fast_q && s_axi_rready;
  wire [FASTQ_CNT_W-1:0] fastq_count_next =
      fastq_count_q + {1'b0, bypass_to_fast} - {1'b0, fastq_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outq_wr_q     <= {OUTQ_PTR_W{1'b0}};
      outq_rd_q     <= {OUTQ_PTR_W{1'b0}};
      outq_count_q  <= {OUTQ_CNT_W{1'b0}};
      fastq_wr_q    <= 1'b0;
      fastq_rd_q    <= 1'b0;
      fastq_count_q <= {FASTQ_CNT_W{1'b0}};
      show_fast_q   <= 1'b0;
    end else begin
      outq_wr_q <= outq_wr_next + {1'b0, bypass_to_outq};
      if (outq_pop) begin
        outq_rd_q <= outq_rd_q + 1'b1;
      end
      outq_count_q <= outq_count_q + {2'b00, p1_valid_q} + {2'b00, bypass_to_outq} -
          {2'b00, outq_pop};
      if (bypass_to_fast) begin
        fastq_wr_q <= !fastq_wr_q;
      end
      if (fastq_pop) begin
        fastq_rd_q <= !fastq_rd_q;
      end
      fastq_count_q <= fastq_count_next;
      show_fast_q   <= r_held ? show_fast_q : (fastq_count_next != {FASTQ_CNT_W{1'b0}});
    end
  end

  // Free burst index, one cycle behind the releases
  // The index on offer is skipped whether or not it is taken, to keep the port out of this path.
  reg free_valid_q;
  reg [BURST_IDX_W-1:0] free_idx_q;
  reg free_found;
  reg [BURST_IDX_W-1:0] free_idx;

  always @(*) begin
    free_found = 1'b0;
    free_idx   = {BURST_IDX_W{1'b0}};
    for (i = BURSTS - 1; i >= 0; i = i - 1) begin
      if (!b_valid_q[i] && !b_hold_q[i] &&
          !(free_valid_q && (free_idx_q == i[BURST_IDX_W-1:0]))) begin
        free_found = 1'b1;
        free_idx   = i[BURST_IDX_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q <= 1'b0;
      free_idx_q   <= {BURST_IDX_W{1'b0}};
    end else begin
      free_valid_q <= free_found;
      free_idx_q   <= free_idx;
    end
  end

  assign hst_rd_free_valid = free_valid_q;
  assign hst_rd_free_idx   = free_idx_q;

  // Read latency, AR handshake to the first R beat valid
  // A burst index stays taken until its last beat leaves on R, because the latency fields of a
  // burst are read there. The start, wraps and time of a first beat are registered first, and
  // the interval is computed a cycle later, to keep the subtract off the R head. The event
  // leaves one cycle later to match.
  wire [BURST_IDX_W-1:0] head_idx = r_head[OUTQ_IDX_LSB+:BURST_IDX_W];
  wire head_first = r_head[OUTQ_FIRST];
  reg [BURSTS-1:0] b_miss_q;
  reg [LAT_W-1:0] b_start_q[0:BURSTS-1];
  reg [EPOCH_W-1:0] b_epoch_q[0:BURSTS-1];
  reg [LAT_W-1:0] b_lat_q[0:BURSTS-1];
  reg head_seen_q;
  reg lat_first_q;
  reg [BURST_IDX_W-1:0] lat_first_idx_q;
  reg [LAT_W-1:0] lat_start_q;
  reg [EPOCH_W-1:0] lat_epoch_q;
  reg [LAT_W-1:0] lat_time_q;
  reg lat_end_q;
  reg [BURST_IDX_W-1:0] lat_end_idx_q;
  reg lat_end_miss_q;
  reg rlat_valid_q;
  reg rlat_miss_q;
  reg [LAT_W-1:0] rlat_cycles_q;

  wire first_shown = s_axi_rvalid && head_first && !head_seen_q;
  wire burst_end = r_pop && s_axi_rlast;
  wire [LAT_W-1:0] first_elapsed = lat_time_q - lat_start_q;
  wire first_saturated = (lat_epoch_q >= EPOCH_OLD) ||
      ((lat_epoch_q != {EPOCH_W{1'b0}}) && (lat_time_q >= lat_start_q));
  wire [LAT_W-1:0] first_lat = first_saturated ? {LAT_W{1'b1}} : first_elapsed;
  wire end_first = lat_first_q && (lat_first_idx_q == lat_end_idx_q);
  wire [RTAG_W-1:0] replay_tag = mis_hst_replay_tag;
  wire [BURST_IDX_W-1:0] replay_owner = l_owner_q[replay_tag];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_hold_q        <= {BURSTS{1'b0}};
      b_miss_q        <= {BURSTS{1'b0}};
      head_seen_q     <= 1'b0;
      lat_first_q     <= 1'b0;
      lat_first_idx_q <= {BURST_IDX_W{1'b0}};
      lat_start_q     <= {LAT_W{1'b0}};
      lat_epoch_q     <= {EPOCH_W{1'b0}};
      lat_time_q      <= {LAT_W{1'b0}};
      lat_end_q       <= 1'b0;
      lat_end_idx_q   <= {BURST_IDX_W{1'b0}};
      lat_end_miss_q  <= 1'b0;
      rlat_valid_q    <= 1'b0;
      rlat_miss_q     <= 1'b0;
      rlat_cycles_q   <= {LAT_W{1'b0}};
      for (i = 0; i < BURSTS; i = i + 1) begin
        b_start_q[i] <= {LAT_W{1'b0}};
        b_epoch_q[i] <= {EPOCH_W{1'b0}};
        b_lat_q[i]   <= {LAT_W{1'b0}};
      end
    end else begin
      head_seen_q <= r_held;

      // Register the first beat and the burst end
      lat_first_q <= first_shown;
      if (first_shown) begin
        lat_first_idx_q <= head_idx;
        lat_start_q     <= b_start_q[head_idx];
        lat_epoch_q     <= b_epoch_q[head_idx];
        lat_time_q      <= hst_time;
      end
      lat_end_q <= burst_end;
      // A beat shown straight from the miss handler marks its burst only from the next cycle
      if (burst_end) begin
        lat_end_idx_q  <= head_idx;
        lat_end_miss_q <= b_miss_q[head_idx] || (direct && s1_mis_q);
      end

      // Send the event a cycle after the end
      rlat_valid_q <= lat_end_q;
      if (lat_end_q) begin
        rlat_miss_q   <= lat_end_miss_q;
        rlat_cycles_q <= end_first ? first_lat : b_lat_q[lat_end_idx_q];
      end
      for (i = 0; i < BURSTS; i = i + 1) begin
        if (hst_ar_acc && (free_idx_q == i[BURST_IDX_W-1:0])) begin
          b_hold_q[i]  <= 1'b1;
          b_miss_q[i]  <= 1'b0;
          b_start_q[i] <= hst_time;
          b_epoch_q[i] <= {{(EPOCH_W - 1) {1'b0}}, hst_time_wrap};
        end else begin
          if (burst_end && (head_idx == i[BURST_IDX_W-1:0])) begin
            b_hold_q[i] <= 1'b0;
          end
          if ((s1_own_q && s1_mis_q && (bypass_idx == i[BURST_IDX_W-1:0])) ||
              (mis_hst_replay_valid && (replay_owner == i[BURST_IDX_W-1:0]))) begin
            b_miss_q[i] <= 1'b1;
          end
          if (hst_time_wrap && (b_epoch_q[i] < EPOCH_OLD)) begin
            b_epoch_q[i] <= b_epoch_q[i] + 1'b1;
          end
          if (lat_first_q && (lat_first_idx_q == i[BURST_IDX_W-1:0])) begin
            b_lat_q[i] <= first_lat;
          end
        end
      end
    end
  end

  assign hst_rlat_valid  = rlat_valid_q;
  assign hst_rlat_miss   = rlat_miss_q;
  assign hst_rlat_cycles = rlat_cycles_q;

  // Older burst of the same ID
  reg [BURSTS-1:0] pred_match;
  reg [BURST_IDX_W-1:0] pred_idx;

  always @(*) begin
    pred_idx = {BURST_IDX_W{1'b0}};
    for (i = 0; i < BURSTS; i = i + 1) begin
      pred_match[i] = b_valid_q[i] && b_tail_q[i] && (b_id_q[i] == s_axi_arid);
      if (pred_match[i]) begin
        pred_idx = pred_idx | i[BURST_IDX_W-1:0];
      end
    end
  end

  wire pred_live = (|pred_match) && !(pick_free && (pick_idx == pred_idx)) &&
      !(bypass_free && (bypass_idx == pred_idx));

  // Burst control
  // The burst information takes priority over every term that follows a beat or a lookup,
  // because those can still name the burst that held the slot before.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q    <= {BURSTS{1'b0}};
      b_info_q     <= {BURSTS{1'b0}};
      b_head_q     <= {BURSTS{1'b0}};
      b_tail_q     <= {BURSTS{1'b0}};
      b_beat_q     <= {BURSTS{1'b0}};
      b_first_q    <= {BURSTS{1'b0}};
      b_wrap_odd_q <= {BURSTS{1'b0}};
      b_rdy_q      <= {BURSTS{1'b0}};
      b_ndone_q    <= {BURSTS{1'b0}};
      for (i = 0; i < BURSTS; i = i + 1) begin
        b_resp_q[i]  <= RESP_OKAY;
        b_id_q[i]    <= {HOST_ID_W{1'b0}};
        b_pred_q[i]  <= {BURST_IDX_W{1'b0}};
        b_k_q[i]     <= {LEN_W{1'b0}};
        b_kmask_q[i] <= {LEN_W{1'b0}};
        b_left_q[i]  <= {LEN_W{1'b0}};
        b_alloc_q[i] <= {ALLOC_W{1'b0}};
        b_base_q[i]  <= {RTAG_W{1'b0}};
        b_line_q[i]  <= {RTAG_W{1'b0}};
      end
    end else begin
      for (i = 0; i < BURSTS; i = i + 1) begin
        if (hst_ar_acc && (free_idx_q == i[BURST_IDX_W-1:0])) begin
          b_valid_q[i] <= 1'b1;
          b_info_q[i]  <= 1'b0;
          b_head_q[i]  <= !pred_live;
          b_rdy_q[i]   <= 1'b0;
          b_ndone_q[i] <= 1'b0;
          b_tail_q[i]  <= 1'b1;
          b_id_q[i]    <= s_axi_arid;
          b_pred_q[i]  <= pred_idx;
          b_k_q[i]     <= {LEN_W{1'b0}};
          b_alloc_q[i] <= {ALLOC_W{1'b0}};
        end else begin
          if (hst_ar_acc && pred_match[i]) begin
            b_tail_q[i] <= 1'b0;
          end
          if (!b_head_q[i] && ((pick_free && (pick_idx == b_pred_q[i])) ||
                               (bypass_free && (bypass_idx == b_pred_q[i])))) begin
            b_head_q[i] <= 1'b1;
          end
          if (hst_ralloc_valid && (hst_ralloc_burst == i[BURST_IDX_W-1:0])) begin
            b_alloc_q[i] <= b_alloc_q[i] + 1'b1;
            if (b_alloc_q[i] == {ALLOC_W{1'b0}}) begin
              b_base_q[i] <= hst_ralloc_line;
              b_line_q[i] <= hst_ralloc_line;
            end
          end

          if (hst_info_valid && (hst_info_idx == i[BURST_IDX_W-1:0])) begin
            b_ndone_q[i]    <= 1'b0;
            b_info_q[i]     <= 1'b1;
            b_resp_q[i]     <= hst_info_resp;
            b_beat_q[i]     <= hst_info_beat;
            b_first_q[i]    <= 1'b1;
            b_wrap_odd_q[i] <= (hst_info_kmask != {LEN_W{1'b1}}) && hst_info_beat;
            b_k_q[i]        <= {LEN_W{1'b0}};
            b_rdy_q[i]      <= 1'b0;
            b_kmask_q[i]    <= hst_info_kmask;
            b_left_q[i]     <= hst_info_len;
          end else begin
            // Track the next line, cleared when the burst moves on until its lookup
            if (pick_refresh_valid_q && (pick_refresh_idx_q == i[BURST_IDX_W-1:0])) begin
              b_ndone_q[i] <= pick_refresh_done;
            end
            if (bypass_refresh_valid_q && (bypass_refresh_idx_q == i[BURST_IDX_W-1:0])) begin
              b_ndone_q[i] <= bypass_refresh_done;
            end
            if (bypass_next_done && (bypass_idx == i[BURST_IDX_W-1:0])) begin
              b_ndone_q[i] <= 1'b1;
            end
            if ((pick && grant[i] && b_beat_q[i]) ||
                (bypass && bypass_leave && (bypass_idx == i[BURST_IDX_W-1:0]))) begin
              b_ndone_q[i] <= 1'b0;
            end

            // The grant selects the picked burst, so its own flags need no multiplexer
            if (pick && grant[i]) begin
              b_rdy_q[i]   <= !b_beat_q[i] || b_ndone_q[i];
              b_beat_q[i]  <= !b_beat_q[i];
              b_first_q[i] <= 1'b0;
              b_left_q[i]  <= b_left_q[i] - 1'b1;
              if (b_left_q[i] == {LEN_W{1'b0}}) begin
                b_valid_q[i] <= 1'b0;
              end
              if (b_beat_q[i]) begin
                b_k_q[i]    <= pick_k_next;
                b_line_q[i] <= pick_line_next;
              end
            end else if (bypass && (bypass_idx == i[BURST_IDX_W-1:0])) begin
              b_rdy_q[i]   <= bypass_rdy_next;
              b_beat_q[i]  <= !b_beat_q[i];
              b_first_q[i] <= 1'b0;
              b_left_q[i]  <= b_left_q[i] - 1'b1;
              if (bypass_last) begin
                b_valid_q[i] <= 1'b0;
              end
              if (bypass_leave) begin
                b_k_q[i]    <= bypass_k_next;
                b_line_q[i] <= bypass_line_next;
              end
            end else if ((bypass_line_done && (bypass_idx == i[BURST_IDX_W-1:0])) ||
                         (pick_refresh_valid_q && pick_refresh_cur &&
                          (pick_refresh_idx_q == i[BURST_IDX_W-1:0])) ||
                         (bypass_refresh_valid_q && bypass_refresh_cur &&
                          (bypass_refresh_idx_q == i[BURST_IDX_W-1:0]))) begin
              b_rdy_q[i] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // Buffer line control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l_busy_q <= {RLINES{1'b0}};
      l_sent_q <= {RLINES{1'b0}};
      l_done_q <= {RLINES{1'b0}};
      l_first_beat_q <= {RLINES{1'b0}};
      l_one_q <= {RLINES{1'b0}};
      for (i = 0; i < RLINES; i = i + 1) begin
        l_need_q[i]  <= 2'b00;
        l_err_q[i]   <= 2'b00;
        l_owner_q[i] <= {BURST_IDX_W{1'b0}};
      end
    end else begin
      for (i = 0; i < RLINES; i = i + 1) begin
        if (hst_ralloc_valid && (hst_ralloc_line == i[RTAG_W-1:0])) begin
          l_busy_q[i] <= 1'b1;
          l_sent_q[i] <= 1'b0;
          l_done_q[i] <= 1'b0;
          l_first_beat_q[i] <= hst_ralloc_beat;
          l_one_q[i] <= hst_ralloc_one;
          l_need_q[i] <= hst_ralloc_one ? (hst_ralloc_beat ? 2'b10 : 2'b01) : 2'b11;
          l_err_q[i] <= 2'b00;
          l_owner_q[i] <= hst_ralloc_burst;
        end else begin
          if (s1_valid_q && (s1_tag_q == i[RTAG_W-1:0])) begin
            l_need_q[i] <= (l_need_q[i] & ~s1_beat_bit) | (s1_mis_wait ? 2'b10 : 2'b00);
            if (s1_err_q) begin
              l_err_q[i] <= l_err_q[i] | s1_beat_bit;
            end
            if (s1_line_done) begin
              l_done_q[i] <= 1'b1;
            end
          end
          if ((pick_release && (pick_line == i[RTAG_W-1:0])) ||
              (bypass_release && (s1_tag_q == i[RTAG_W-1:0]))) begin
            l_sent_q[i] <= 1'b1;
          end
          if ((l_sent_q[i] || (pick_release && (pick_line == i[RTAG_W-1:0])) ||
               (bypass_release && (s1_tag_q == i[RTAG_W-1:0]))) &&
              (l_done_q[i] || (s1_line_done && (s1_tag_q == i[RTAG_W-1:0])))) begin
            l_busy_q[i] <= 1'b0;
          end
        end
      end
    end
  end

endmodule
