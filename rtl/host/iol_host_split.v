// Host burst acceptance and line split

module iol_host_split (
    clk,
    rst_n,
    hst_open,
    s_axi_axaddr,
    s_axi_axlen,
    s_axi_axsize,
    s_axi_axburst,
    s_axi_axvalid,
    s_axi_axready,
    hst_free_valid,
    hst_free_idx,
    hst_acc,
    hst_line_busy,
    hst_lop_valid,
    hst_lop_addr,
    hst_lop_buf,
    hst_lop_burst,
    hst_lop_beat,
    hst_lop_one,
    hst_alloc_seq,
    hst_info_valid,
    hst_info_idx,
    hst_info_resp,
    hst_info_beat,
    hst_info_len,
    hst_info_kmask,
    hst_info_nlines,
    hst_split_err_valid,
    hst_split_err_code,
    hst_split_err_info,
    hst_pend,
    hst_pend_first,
    hst_pend_last,
    hst_acc_ptr,
    hst_done_ptr,
    hst_done_valid,
    hst_peer_pend,
    hst_peer_first,
    hst_peer_last,
    hst_peer_acc_ptr,
    hst_peer_done_ptr,
    hst_peer_done_valid
);

  parameter LOGICAL_FRAMES = 472446402;
  parameter BUF_LINES = 128;
  parameter BUF_IDX_W = 7;
  parameter ACCEPT_PROBE = 1;
  parameter FIRST_AHEAD = 0;

  `include "iol_defs.vh"

  localparam BURST_IDX_W = 6;
  localparam BURSTS = 64;
  localparam POS_W = BURST_IDX_W + 1;
  localparam LADDR_W = LFN_W + LINE_W;
  localparam LINE_LSB = 6;
  localparam BEAT_ADDR_W = LADDR_W + 1;
  localparam WSEQ_W = 9;
  localparam NLINES_W = 9;
  localparam PARAM_BURST_LSB = 0;
  localparam PARAM_SIZE_LSB = 2;
  localparam PARAM_LEN_LSB = 5;
  localparam PARAM_ADDR_LSB = 13;
  localparam PARAM_W = PARAM_ADDR_LSB + HOST_ADDR_W;
  localparam [LFN_W:0] LF_LIMIT = LOGICAL_FRAMES;
  localparam AHEAD_WINDOW = 4;
  localparam SKIP_W = 2;
  localparam AHEAD_LINES = 16;
  localparam [NLINES_W:0] AHEAD_ROOM = BUF_LINES - AHEAD_WINDOW;

  localparam [1:0] BURST_FIXED = 2'd0;
  localparam [1:0] BURST_INCR = 2'd1;
  localparam [1:0] BURST_WRAP = 2'd2;
  localparam [2:0] SIZE_BEAT = 3'd5;
  localparam [1:0] RESP_OKAY = 2'd0;
  localparam [1:0] RESP_SLVERR = 2'd2;
  localparam [1:0] RESP_DECERR = 2'd3;

  // Split phases
  localparam [1:0] PHASE_CHECK = 2'd0;
  localparam [1:0] PHASE_WAIT = 2'd1;
  localparam [1:0] PHASE_EMIT = 2'd2;

  input clk;
  input rst_n;
  input hst_open;
  input [HOST_ADDR_W-1:0] s_axi_axaddr;
  input [7:0] s_axi_axlen;
  input [2:0] s_axi_axsize;
  input [1:0] s_axi_axburst;
  input s_axi_axvalid;
  output s_axi_axready;
  input hst_free_valid;
  input [BURST_IDX_W-1:0] hst_free_idx;
  output hst_acc;
  input [BUF_LINES-1:0] hst_line_busy;
  output hst_lop_valid;
  output [LADDR_W-1:0] hst_lop_addr;
  output [BUF_IDX_W-1:0] hst_lop_buf;
  output [BURST_IDX_W-1:0] hst_lop_burst;
  output hst_lop_beat;
  output hst_lop_one;
  output [WSEQ_W-1:0] hst_alloc_seq;
  output hst_info_valid;
  output [BURST_IDX_W-1:0] hst_info_idx;
  output [1:0] hst_info_resp;
  output hst_info_beat;
  output [7:0] hst_info_len;
  output [7:0] hst_info_kmask;
  output [NLINES_W-1:0] hst_info_nlines;
  output hst_split_err_valid;
  output [ERR_CODE_W-1:0] hst_split_err_code;
  output [ERR_INFO_W-1:0] hst_split_err_info;
  output [BURSTS-1:0] hst_pend;
  output [BURSTS*LADDR_W-1:0] hst_pend_first;
  output [BURSTS*LADDR_W-1:0] hst_pend_last;
  output [POS_W-1:0] hst_acc_ptr;
  output [POS_W-1:0] hst_done_ptr;
  output hst_done_valid;
  input [BURSTS-1:0] hst_peer_pend;
  input [BURSTS*LADDR_W-1:0] hst_peer_first;
  input [BURSTS*LADDR_W-1:0] hst_peer_last;
  input [POS_W-1:0] hst_peer_acc_ptr;
  input [POS_W-1:0] hst_peer_done_ptr;
  input hst_peer_done_valid;

  integer i;

  // Next line address, wrapping inside the region that the mask selects
  function [LADDR_W-1:0] ring_next;
    input [LADDR_W-1:0] line;
    input [LADDR_W-1:0] mask;
    begin
      ring_next = (line & ~mask) | ((line + 1'b1) & mask);
    end
  endfunction

  // Acceptance
  wire acc = s_axi_axvalid && s_axi_axready;

  assign s_axi_axready = hst_open && hst_free_valid;
  assign hst_acc = acc;

  // Lines a new burst touches, the whole region for WRAP
  wire [BEAT_ADDR_W-1:0] ax_beat = s_axi_axaddr[LINE_LSB-1+:BEAT_ADDR_W];
  wire [BEAT_ADDR_W-1:0] ax_last_beat = ax_beat + {{(BEAT_ADDR_W - 8) {1'b0}}, s_axi_axlen};
  wire [LADDR_W-1:0] ax_line = s_axi_axaddr[LINE_LSB+:LADDR_W];
  wire [LADDR_W-1:0] ax_wrap_mask = {{(LADDR_W - 3) {1'b0}}, s_axi_axlen[3:1]};
  wire ax_wrap = (s_axi_axburst == BURST_WRAP);
  wire [LADDR_W-1:0] ax_first = ax_wrap ? (ax_line & ~ax_wrap_mask) : ax_line;
  wire [LADDR_W-1:0] ax_last = ax_wrap ? (ax_line | ax_wrap_mask) : ax_last_beat[BEAT_ADDR_W-1:1];

  // Bursts by position, in acceptance order
  reg [POS_W-1:0] acc_ptr_q;
  reg [POS_W-1:0] head_ptr_q;
  reg [POS_W-1:0] done_ptr_q;
  reg [BURSTS-1:0] pend_q;
  reg [BURSTS-1:0] slot_older_q;
  reg [POS_W-1:0] slot_snap_q[0:BURSTS-1];
  reg [BURST_IDX_W-1:0] slot_idx_q[0:BURSTS-1];
  reg [PARAM_W-1:0] slot_param_q[0:BURSTS-1];
  reg [BURSTS*LADDR_W-1:0] slot_first_q;
  reg [BURSTS*LADDR_W-1:0] slot_last_q;

  wire [BURST_IDX_W-1:0] acc_slot = acc_ptr_q[BURST_IDX_W-1:0];
  wire [BURST_IDX_W-1:0] head_slot = head_ptr_q[BURST_IDX_W-1:0];
  wire queue_empty = (head_ptr_q == acc_ptr_q);

  // Peer bursts accepted before this one and not yet split
  wire peer_older = (hst_peer_done_ptr != hst_peer_acc_ptr);
  wire [BURSTS-1:0] peer_done_bit = hst_peer_done_valid ?
      ({{(BURSTS - 1) {1'b0}}, 1'b1} << hst_peer_done_ptr[BURST_IDX_W-1:0]) : {BURSTS{1'b0}};

  // Current burst
  reg cur_valid_q;
  reg [BURST_IDX_W-1:0] cur_idx_q;
  reg [HOST_ADDR_W-1:0] cur_addr_q;
  reg [7:0] cur_len_q;
  reg [2:0] cur_size_q;
  reg [1:0] cur_burst_q;
  reg [1:0] cur_phase_q;
  reg [7:0] cur_k_q;
  reg [LADDR_W-1:0] cur_line_q;
  reg [LADDR_W-1:0] cur_first_q;
  reg [LADDR_W-1:0] cur_last_q;
  reg cur_probe_q;
  reg [POS_W-1:0] cur_snap_q;
  reg [BURSTS-1:0] cur_conflict_q;
  reg last_bad_q;

  wire cur_pass;
  wire cur_free = !cur_valid_q || cur_pass;

  // A new burst skips the queue when the splitter is free and nothing waits
  wire bypass = acc && cur_free && queue_empty;
  wire load_head = cur_free && !queue_empty;
  wire load = bypass || load_head;
  wire head_older = slot_older_q[head_slot] && (hst_peer_done_ptr != slot_snap_q[head_slot]);

  // Overlap with older peer bursts
  // A bypassed burst is compared at acceptance, when every pending peer burst is older. A queued
  // burst that had older peer bursts is compared one cycle after loading, against the peer
  // positions below its snapshot. Without ACCEPT_PROBE a bypassed burst is compared like a
  // queued one, a cycle later, which keeps the address inputs out of the compare.
  wire probe = cur_valid_q && (cur_phase_q == PHASE_CHECK) && cur_probe_q;
  wire [LADDR_W-1:0] probe_first = (probe || (ACCEPT_PROBE == 0)) ? cur_first_q : ax_first;
  wire [LADDR_W-1:0] probe_last = (probe || (ACCEPT_PROBE == 0)) ? cur_last_q : ax_last;
  wire [POS_W-1:0] older_count = cur_snap_q - hst_peer_done_ptr;
  reg [BURSTS-1:0] overlap;
  reg [BURSTS-1:0] older_mask;
  reg [BURST_IDX_W-1:0] slot_age;

  always @(*) begin
    for (i = 0; i < BURSTS; i = i + 1) begin
      overlap[i] = hst_peer_pend[i] &&
          (probe_first <= hst_peer_last[i*LADDR_W+:LADDR_W]) &&
          (hst_peer_first[i*LADDR_W+:LADDR_W] <= probe_last);
      slot_age = i[BURST_IDX_W-1:0] - hst_peer_done_ptr[BURST_IDX_W-1:0];
      older_mask[i] = !probe || ({1'b0, slot_age} < older_count);
    end
  end

  wire [BURSTS-1:0] conflict_new = overlap & older_mask & ~peer_done_bit;
  wire conflict = |cur_conflict_q;

  // Burst checks
  wire [LFN_W:0] first_lfn = {1'b0, cur_addr_q[LFN_LSB+:LFN_W]};
  wire high_bits = |cur_addr_q[HOST_ADDR_W-1:LFN_LSB+LFN_W];
  wire range_first = high_bits || (first_lfn >= LF_LIMIT);
  wire is_incr = (cur_burst_q == BURST_INCR);
  wire is_wrap = (cur_burst_q == BURST_WRAP);
  wire wrap_len_ok = (cur_len_q == 8'd1) || (cur_len_q == 8'd3) || (cur_len_q == 8'd7) ||
      (cur_len_q == 8'd15);
  wire wrap_bad = is_wrap && (!wrap_len_ok || (cur_addr_q[4:0] != 5'd0));
  wire slv_bad = (cur_size_q != SIZE_BEAT) || (cur_burst_q == BURST_FIXED) ||
      (cur_burst_q == 2'd3) || wrap_bad;
  wire [8:0] frame_beat_end = {2'b00, cur_addr_q[11:5]} + {1'b0, cur_len_q};
  wire cross_frame = |frame_beat_end[8:7];
  wire need_full = is_incr && ((cur_size_q != SIZE_BEAT) || cross_frame);

  // Last beat address, registered for bursts that need it
  wire [14:0] last_offset = {7'd0, cur_len_q} << cur_size_q;
  wire [HOST_ADDR_W-1:0] last_addr = cur_addr_q + {{(HOST_ADDR_W - 15) {1'b0}}, last_offset};
  wire last_bad = (|last_addr[HOST_ADDR_W-1:LFN_LSB+LFN_W]) ||
      ({1'b0, last_addr[LFN_LSB+:LFN_W]} >= LF_LIMIT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_bad_q <= 1'b0;
    end else begin
      last_bad_q <= last_bad;
    end
  end

  wire check_more = need_full || cur_probe_q;
  wire decide = cur_valid_q && (((cur_phase_q == PHASE_CHECK) && !check_more) ||
                                (cur_phase_q == PHASE_WAIT));
  wire range_bad = range_first || ((cur_phase_q == PHASE_WAIT) && need_full && last_bad_q);
  wire [1:0] decide_resp = range_bad ? RESP_DECERR : (slv_bad ? RESP_SLVERR : RESP_OKAY);
  wire decide_err = decide && (decide_resp != RESP_OKAY);

  // Lines of the burst
  wire [NLINES_W-1:0] incr_lines = (({1'b0, cur_len_q} + {8'd0, cur_addr_q[5]}) >> 1) + 1'b1;
  wire [NLINES_W-1:0] wrap_lines = {2'b00, cur_len_q[7:1]} + 1'b1;
  wire [NLINES_W-1:0] nlines = is_wrap ? wrap_lines : incr_lines;
  wire [7:0] kmask = is_wrap ? {1'b0, cur_len_q[7:1]} : 8'hff;
  wire [LADDR_W-1:0] line_mask = is_wrap ? {{(LADDR_W - 3) {1'b0}}, cur_len_q[3:1]} :
      {LADDR_W{1'b1}};

  // Buffer line allocation
  // Without FIRST_AHEAD every line is taken in circular order and a burst waits at the first
  // line that is still busy. With it, a burst of up to AHEAD_LINES lines takes a free first line
  // from a window at the allocation pointer, reserves the lines after it, and leaves them to the
  // remaining-line stage. A longer burst is split whole in circular order once no remaining
  // lines are owed, because a 256-beat burst reuses its own first lines.
  reg [WSEQ_W-1:0] alloc_q;
  reg [POS_W-1:0] pass_ptr_q;
  reg window_valid_q;
  reg [SKIP_W-1:0] window_skip_q;
  reg [BUF_IDX_W-1:0] window_buf_q;
  reg [BUF_IDX_W-1:0] base_q;

  wire [BURST_IDX_W-1:0] pass_slot = pass_ptr_q[BURST_IDX_W-1:0];
  wire [BURST_IDX_W-1:0] done_slot = done_ptr_q[BURST_IDX_W-1:0];
  wire waiting = (FIRST_AHEAD != 0) && (done_ptr_q != pass_ptr_q);
  wire ahead = (FIRST_AHEAD != 0) && (nlines <= AHEAD_LINES);
  wire buf_free = !hst_line_busy[alloc_q[BUF_IDX_W-1:0]];

  // Keep the lines of unfinished bursts one window short of a full ring, so that no line a window
  // hands out is reserved by another burst. The base is the first line of the oldest unfinished
  // burst, taken a cycle late, when it can only lie behind the true one.
  wire [BUF_IDX_W-1:0] span = alloc_q[BUF_IDX_W-1:0] - base_q;
  wire room = ({{(NLINES_W + 1 - BUF_IDX_W) {1'b0}}, span} + {1'b0, nlines}) <= AHEAD_ROOM;
  wire line_ready = ahead ? (window_valid_q && room) : (buf_free && !waiting);

  wire in_emit = (cur_phase_q == PHASE_EMIT) || (decide && (decide_resp == RESP_OKAY));
  wire emit = cur_valid_q && in_emit && line_ready && !conflict;
  wire last_op = ({1'b0, cur_k_q} == (nlines - 1'b1));
  wire [BUF_IDX_W-1:0] emit_buf = ahead ? window_buf_q : alloc_q[BUF_IDX_W-1:0];

  // Hand the burst on once its own lines are out
  assign cur_pass = decide_err || (emit && (ahead || last_op));
  wire pass_rest = emit && ahead && (nlines != {{(NLINES_W - 1) {1'b0}}, 1'b1});

  wire [LADDR_W-1:0] next_line = ring_next(cur_line_q, line_mask);

  // Remaining lines of passed bursts, in acceptance order
  reg [BURSTS-1:0] slot_rest_q;
  reg [BUF_IDX_W-1:0] slot_base_q[0:BURSTS-1];
  reg rest_valid_q;
  reg [BURST_IDX_W-1:0] rest_idx_q;
  reg [LADDR_W-1:0] rest_line_q;
  reg [LADDR_W-1:0] rest_mask_q;
  reg [BUF_IDX_W-1:0] rest_buf_q;
  reg [7:0] rest_k_q;
  reg [7:0] rest_last_q;
  reg rest_incr_q;
  reg rest_end_beat_q;

  wire rest_load = !rest_valid_q && waiting && slot_rest_q[done_slot];
  wire rest_go = rest_valid_q && !hst_line_busy[rest_buf_q] && !emit;
  wire rest_end = (rest_k_q == rest_last_q);
  wire [LADDR_W-1:0] rest_next = ring_next(rest_line_q, rest_mask_q);

  // Fields of the oldest passed burst
  wire [PARAM_W-1:0] done_data = slot_param_q[done_slot];
  wire [7:0] done_len = done_data[PARAM_LEN_LSB+:8];
  wire done_beat = done_data[PARAM_ADDR_LSB+LINE_LSB-1];
  wire done_wrap = (done_data[PARAM_BURST_LSB+:2] == BURST_WRAP);
  wire [LADDR_W-1:0] done_line = done_data[PARAM_ADDR_LSB+LINE_LSB+:LADDR_W];
  wire [LADDR_W-1:0] done_mask = done_wrap ? {{(LADDR_W - 3) {1'b0}}, done_len[3:1]} :
      {LADDR_W{1'b1}};
  wire [8:0] done_beats = {1'b0, done_len} + {8'd0, done_beat};
  wire [7:0] done_last = done_wrap ? {1'b0, done_len[7:1]} : done_beats[8:1];

  // A burst leaves the split in order, from whichever stage holds it
  wire done_rest = rest_go && rest_end;
  wire done_empty = !rest_valid_q && waiting && !slot_rest_q[done_slot];
  wire done_pass = cur_pass && !waiting && !pass_rest;
  wire done_now = done_rest || done_empty || done_pass;

  // Next first line, looked up a cycle ahead from the next allocation pointer
  wire [WSEQ_W-1:0] alloc_next = !emit ? alloc_q : (ahead ?
      (alloc_q + {{(WSEQ_W - SKIP_W) {1'b0}}, window_skip_q} + nlines) : (alloc_q + 1'b1));
  reg [AHEAD_WINDOW-1:0] window_free;
  reg [SKIP_W-1:0] window_skip;
  reg [BUF_IDX_W-1:0] window_line;

  always @(*) begin
    window_skip = {SKIP_W{1'b0}};
    for (i = 0; i < AHEAD_WINDOW; i = i + 1) begin
      window_line = alloc_next[BUF_IDX_W-1:0] + i[BUF_IDX_W-1:0];
      window_free[i] = !hst_line_busy[window_line];
    end
    for (i = AHEAD_WINDOW - 1; i >= 0; i = i - 1) begin
      if (window_free[i]) begin
        window_skip = i[SKIP_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_valid_q <= 1'b0;
      window_skip_q  <= {SKIP_W{1'b0}};
      window_buf_q   <= {BUF_IDX_W{1'b0}};
      base_q         <= {BUF_IDX_W{1'b0}};
    end else begin
      window_valid_q <= |window_free;
      window_skip_q  <= window_skip;
      window_buf_q   <= alloc_next[BUF_IDX_W-1:0] + {{(BUF_IDX_W - SKIP_W) {1'b0}}, window_skip};
      base_q         <= waiting ? slot_base_q[done_slot] : alloc_q[BUF_IDX_W-1:0];
    end
  end

  // Passed bursts and the remaining-line stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_ptr_q   <= {POS_W{1'b0}};
      slot_rest_q  <= {BURSTS{1'b0}};
      rest_valid_q <= 1'b0;
      rest_k_q     <= 8'd0;
    end else begin
      if (cur_pass) begin
        pass_ptr_q <= pass_ptr_q + 1'b1;
        slot_rest_q[pass_slot] <= pass_rest;
      end
      if (rest_load) begin
        rest_valid_q <= 1'b1;
        rest_k_q     <= 8'd1;
      end else if (rest_go) begin
        rest_k_q <= rest_k_q + 1'b1;
        if (rest_end) begin
          rest_valid_q <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (cur_pass) begin
      slot_base_q[pass_slot] <= emit ? emit_buf : alloc_q[BUF_IDX_W-1:0];
    end
    if (rest_load) begin
      rest_idx_q      <= slot_idx_q[done_slot];
      rest_line_q     <= ring_next(done_line, done_mask);
      rest_mask_q     <= done_mask;
      rest_buf_q      <= slot_base_q[done_slot] + 1'b1;
      rest_last_q     <= done_last;
      rest_incr_q     <= (done_data[PARAM_BURST_LSB+:2] == BURST_INCR);
      rest_end_beat_q <= done_beat ^ done_len[0];
    end else if (rest_go) begin
      rest_line_q <= rest_next;
      rest_buf_q  <= rest_buf_q + 1'b1;
    end
  end

  // Positions and pending flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_ptr_q    <= {POS_W{1'b0}};
      head_ptr_q   <= {POS_W{1'b0}};
      done_ptr_q   <= {POS_W{1'b0}};
      pend_q       <= {BURSTS{1'b0}};
      slot_older_q <= {BURSTS{1'b0}};
    end else begin
      if (acc) begin
        acc_ptr_q <= acc_ptr_q + 1'b1;
      end
      if (load) begin
        head_ptr_q <= head_ptr_q + 1'b1;
      end
      if (done_now) begin
        done_ptr_q <= done_ptr_q + 1'b1;
      end
      for (i = 0; i < BURSTS; i = i + 1) begin
        if (acc && (acc_slot == i[BURST_IDX_W-1:0])) begin
          pend_q[i]       <= 1'b1;
          slot_older_q[i] <= peer_older;
        end else begin
          if (done_now && (done_slot == i[BURST_IDX_W-1:0])) begin
            pend_q[i] <= 1'b0;
          end
          if (hst_peer_done_ptr == slot_snap_q[i]) begin
            slot_older_q[i] <= 1'b0;
          end
        end
      end
    end
  end

  // Burst fields by position
  always @(posedge clk) begin
    if (acc) begin
      slot_param_q[acc_slot] <= {s_axi_axaddr, s_axi_axlen, s_axi_axsize, s_axi_axburst};
      slot_idx_q[acc_slot] <= hst_free_idx;
      slot_snap_q[acc_slot] <= hst_peer_acc_ptr;
      slot_first_q[acc_slot*LADDR_W+:LADDR_W] <= ax_first;
      slot_last_q[acc_slot*LADDR_W+:LADDR_W] <= ax_last;
    end
  end

  wire [PARAM_W-1:0] head_data = slot_param_q[head_slot];

  // Load and advance
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q    <= 1'b0;
      cur_idx_q      <= {BURST_IDX_W{1'b0}};
      cur_phase_q    <= PHASE_CHECK;
      cur_k_q        <= 8'd0;
      cur_probe_q    <= 1'b0;
      cur_snap_q     <= {POS_W{1'b0}};
      cur_conflict_q <= {BURSTS{1'b0}};
      alloc_q        <= {WSEQ_W{1'b0}};
    end else begin
      alloc_q <= alloc_next;
      if (cur_free) begin
        cur_phase_q <= PHASE_CHECK;
        cur_k_q <= 8'd0;
        cur_valid_q <= load;
        if (bypass && (ACCEPT_PROBE != 0)) begin
          cur_idx_q      <= hst_free_idx;
          cur_probe_q    <= 1'b0;
          cur_conflict_q <= conflict_new;
        end else if (bypass) begin
          cur_idx_q      <= hst_free_idx;
          cur_probe_q    <= peer_older;
          cur_snap_q     <= hst_peer_acc_ptr;
          cur_conflict_q <= {BURSTS{1'b0}};
        end else if (load_head) begin
          cur_idx_q      <= slot_idx_q[head_slot];
          cur_probe_q    <= head_older;
          cur_snap_q     <= slot_snap_q[head_slot];
          cur_conflict_q <= {BURSTS{1'b0}};
        end
      end else begin
        if ((cur_phase_q == PHASE_CHECK) && check_more) begin
          cur_phase_q <= PHASE_WAIT;
        end else if (decide) begin
          cur_phase_q <= PHASE_EMIT;
        end
        if (emit) begin
          cur_k_q <= cur_k_q + 1'b1;
        end
        if (probe) begin
          cur_probe_q    <= 1'b0;
          cur_conflict_q <= conflict_new;
        end else begin
          cur_conflict_q <= cur_conflict_q & ~peer_done_bit;
        end
      end
    end
  end

  // Burst fields and line address
  always @(posedge clk) begin
    if (cur_free) begin
      if (bypass) begin
        cur_addr_q  <= s_axi_axaddr;
        cur_len_q   <= s_axi_axlen;
        cur_size_q  <= s_axi_axsize;
        cur_burst_q <= s_axi_axburst;
        cur_line_q  <= ax_line;
        cur_first_q <= ax_first;
        cur_last_q  <= ax_last;
      end else if (load_head) begin
        cur_addr_q  <= head_data[PARAM_ADDR_LSB+:HOST_ADDR_W];
        cur_len_q   <= head_data[PARAM_LEN_LSB+:8];
        cur_size_q  <= head_data[PARAM_SIZE_LSB+:3];
        cur_burst_q <= head_data[PARAM_BURST_LSB+:2];
        cur_line_q  <= head_data[PARAM_ADDR_LSB+LINE_LSB+:LADDR_W];
        cur_first_q <= slot_first_q[head_slot*LADDR_W+:LADDR_W];
        cur_last_q  <= slot_last_q[head_slot*LADDR_W+:LADDR_W];
      end
    end else if (emit) begin
      cur_line_q <= next_line;
    end
  end

  // Line operations, a first line ahead of the remaining lines
  // Only the first line of a burst can start at its second beat. A line of an INCR burst wants
  // one beat when the burst starts at its second beat or ends at its first. Every line of a WRAP
  // burst is wanted whole.
  wire end_beat = cur_addr_q[5] ^ cur_len_q[0];
  wire first_beat = (cur_k_q == 8'd0) && cur_addr_q[5];
  wire cur_one = is_incr && (first_beat || (last_op && !end_beat));
  wire rest_one = rest_incr_q && rest_end && !rest_end_beat_q;

  assign hst_lop_valid = emit || rest_go;
  assign hst_lop_addr = emit ? cur_line_q : rest_line_q;
  assign hst_lop_buf = emit ? emit_buf : rest_buf_q;
  assign hst_lop_burst = emit ? cur_idx_q : rest_idx_q;
  assign hst_lop_beat = emit && first_beat;
  assign hst_lop_one = emit ? cur_one : rest_one;
  assign hst_alloc_seq = alloc_q;

  // Burst decision to the response side
  assign hst_info_valid = decide;
  assign hst_info_idx = cur_idx_q;
  assign hst_info_resp = decide_resp;
  assign hst_info_beat = cur_addr_q[5];
  assign hst_info_len = cur_len_q;
  assign hst_info_kmask = kmask;
  assign hst_info_nlines = nlines;

  // Error log entry for a refused burst
  assign hst_split_err_valid = decide_err;
  assign hst_split_err_code = (decide_resp == RESP_DECERR) ? ERR_HOST_DECERR : ERR_HOST_SLVERR;
  assign hst_split_err_info = cur_addr_q[43:12];

  // Pending bursts for the peer
  assign hst_pend = pend_q;
  assign hst_pend_first = slot_first_q;
  assign hst_pend_last = slot_last_q;
  assign hst_acc_ptr = acc_ptr_q;
  assign hst_done_ptr = done_ptr_q;
  assign hst_done_valid = done_now;

  wire unused_split = &{
      1'b0, frame_beat_end[6:0], last_addr[LFN_LSB-1:0], ax_last_beat[0], done_beats[0]
  };

endmodule
