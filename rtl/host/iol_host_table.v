// Host line request table

module iol_host_table (
    clk,
    rst_n,
    hst_rlop_valid,
    hst_rlop_addr,
    hst_rlop_buf,
    hst_ralloc_ptr,
    hst_wlop_valid,
    hst_wlop_addr,
    hst_wlop_buf,
    hst_wlop_burst,
    hst_walloc_ptr,
    hst_wline_busy,
    hst_rdone_valid,
    hst_rdone_idx,
    hst_wfull_valid,
    hst_wfull_idx,
    hst_bm_rd_en,
    hst_bm_rd_idx,
    hst_bm_rd_data,
    hst_dop_valid,
    hst_dop_ready,
    hst_dop_write,
    hst_dop_lfn,
    hst_dop_line,
    hst_dop_tag,
    hst_dop_bmask,
    dir_hst_rsp_valid,
    dir_hst_rsp_code,
    dir_hst_rsp_tag,
    drm_hwr_valid,
    drm_hwr_tag,
    drm_hwr_err,
    mis_hst_replay_valid,
    mis_hst_replay_tag,
    hst_cpl0_valid,
    hst_cpl0_burst,
    hst_cpl0_err,
    hst_cpl0_lfn,
    hst_cpl1_valid,
    hst_cpl1_burst,
    hst_cpl1_err,
    hst_cpl1_lfn
);

  `include "iol_defs.vh"

  localparam BURST_IDX_W = 6;
  localparam RLINES = 128;
  localparam WLINES = 64;
  localparam LADDR_W = LFN_W + LINE_W;
  localparam CNT_W = 8;
  localparam GAP_W = 3;
  localparam [GAP_W-1:0] RETRY_GAP = 3'd7;

  input clk;
  input rst_n;
  input hst_rlop_valid;
  input [LADDR_W-1:0] hst_rlop_addr;
  input [RTAG_W-1:0] hst_rlop_buf;
  input [RTAG_W-1:0] hst_ralloc_ptr;
  input hst_wlop_valid;
  input [LADDR_W-1:0] hst_wlop_addr;
  input [WTAG_W-1:0] hst_wlop_buf;
  input [BURST_IDX_W-1:0] hst_wlop_burst;
  input [WTAG_W-1:0] hst_walloc_ptr;
  output [WLINES-1:0] hst_wline_busy;
  input hst_rdone_valid;
  input [RTAG_W-1:0] hst_rdone_idx;
  input hst_wfull_valid;
  input [WTAG_W-1:0] hst_wfull_idx;
  output hst_bm_rd_en;
  output [WTAG_W-1:0] hst_bm_rd_idx;
  input [BYTE_MASK_W-1:0] hst_bm_rd_data;
  output hst_dop_valid;
  input hst_dop_ready;
  output hst_dop_write;
  output [LFN_W-1:0] hst_dop_lfn;
  output [LINE_W-1:0] hst_dop_line;
  output [TAG_W-1:0] hst_dop_tag;
  output [BYTE_MASK_W-1:0] hst_dop_bmask;
  input dir_hst_rsp_valid;
  input [DRSP_W-1:0] dir_hst_rsp_code;
  input [TAG_W-1:0] dir_hst_rsp_tag;
  input drm_hwr_valid;
  input [WTAG_W-1:0] drm_hwr_tag;
  input drm_hwr_err;
  input mis_hst_replay_valid;
  input [RTAG_W-1:0] mis_hst_replay_tag;
  output hst_cpl0_valid;
  output [BURST_IDX_W-1:0] hst_cpl0_burst;
  output hst_cpl0_err;
  output [LFN_W-1:0] hst_cpl0_lfn;
  output hst_cpl1_valid;
  output [BURST_IDX_W-1:0] hst_cpl1_burst;
  output hst_cpl1_err;
  output [LFN_W-1:0] hst_cpl1_lfn;

  integer i;

  // Index of the set bit of a one-hot read or write line vector, zero when none is set
  function [RTAG_W-1:0] read_index;
    input [RLINES-1:0] onehot;
    integer line;
    begin
      read_index = {RTAG_W{1'b0}};
      for (line = 0; line < RLINES; line = line + 1) begin
        if (onehot[line]) begin
          read_index = read_index | line[RTAG_W-1:0];
        end
      end
    end
  endfunction

  function [WTAG_W-1:0] write_index;
    input [WLINES-1:0] onehot;
    integer line;
    begin
      write_index = {WTAG_W{1'b0}};
      for (line = 0; line < WLINES; line = line + 1) begin
        if (onehot[line]) begin
          write_index = write_index | line[WTAG_W-1:0];
        end
      end
    end
  endfunction

  // Read line entries, indexed by read buffer line
  reg [RLINES-1:0] r_valid_q;
  reg [RLINES-1:0] r_blocked_q;
  reg [RLINES-1:0] r_issued_q;
  reg [RLINES-1:0] r_has_dep_q;
  reg [RLINES-1:0] r_refused_q;
  reg [WTAG_W-1:0] r_wait_q[0:RLINES-1];
  reg [WTAG_W-1:0] r_dep_q[0:RLINES-1];
  reg [RLINES*LADDR_W-1:0] r_addr_q;

  // Write line entries, indexed by write buffer line
  reg [WLINES-1:0] w_valid_q;
  reg [WLINES-1:0] w_tail_q;
  reg [WLINES-1:0] w_blocked_q;
  reg [WLINES-1:0] w_count_pend_q;
  reg [WLINES-1:0] w_data_q;
  reg [WLINES-1:0] w_issued_q;
  reg [WLINES-1:0] w_dir_done_q;
  reg [WLINES-1:0] w_hwr_done_q;
  reg [WLINES-1:0] w_err_q;
  reg [WLINES-1:0] w_refused_q;
  reg [CNT_W-1:0] w_count_q[0:WLINES-1];
  reg [WTAG_W-1:0] w_wait_q[0:WLINES-1];
  reg [BURST_IDX_W-1:0] w_burst_q[0:WLINES-1];
  reg [LADDR_W-1:0] w_addr_q[0:WLINES-1];

  assign hst_wline_busy = w_valid_q;

  // Directory responses
  wire rsp_write = dir_hst_rsp_tag[TAG_W-1];
  wire [WTAG_W-1:0] rsp_widx = dir_hst_rsp_tag[WTAG_W-1:0];
  wire rsp_refused = dir_hst_rsp_valid && (dir_hst_rsp_code == DRSP_REFUSED);
  wire rsp_wdone = dir_hst_rsp_valid && rsp_write &&
      ((dir_hst_rsp_code == DRSP_HIT) || (dir_hst_rsp_code == DRSP_MISS));

  // Write line completions, one through each response channel
  wire hwr_same = drm_hwr_valid && (drm_hwr_tag == rsp_widx);
  wire cpl0 = rsp_wdone && (w_hwr_done_q[rsp_widx] || hwr_same);
  wire cpl0_err = w_err_q[rsp_widx] || (hwr_same && drm_hwr_err);
  wire cpl1 = drm_hwr_valid && w_dir_done_q[drm_hwr_tag];
  wire cpl1_err = w_err_q[drm_hwr_tag] || drm_hwr_err;

  assign hst_cpl0_valid = cpl0;
  assign hst_cpl0_burst = w_burst_q[rsp_widx];
  assign hst_cpl0_err   = cpl0_err;
  assign hst_cpl0_lfn   = w_addr_q[rsp_widx][LADDR_W-1:LINE_W];
  assign hst_cpl1_valid = cpl1;
  assign hst_cpl1_burst = w_burst_q[drm_hwr_tag];
  assign hst_cpl1_err   = cpl1_err;
  assign hst_cpl1_lfn   = w_addr_q[drm_hwr_tag][LADDR_W-1:LINE_W];

  // Hazard check of a new line against the youngest write of its line
  // A read and a write that enter together never share a line unless their bursts were accepted
  // in the same cycle, and those are unordered, so neither checks the other.
  reg [WLINES-1:0] r_tail_match;
  reg [WLINES-1:0] w_tail_match;
  reg [RLINES-1:0] read_match;

  always @(*) begin
    for (i = 0; i < WLINES; i = i + 1) begin
      r_tail_match[i] = w_valid_q[i] && w_tail_q[i] && (w_addr_q[i] == hst_rlop_addr);
      w_tail_match[i] = w_valid_q[i] && w_tail_q[i] && (w_addr_q[i] == hst_wlop_addr);
    end
    for (i = 0; i < RLINES; i = i + 1) begin
      read_match[i] = r_valid_q[i] && !r_has_dep_q[i] &&
          (r_addr_q[i*LADDR_W+:LADDR_W] == hst_wlop_addr);
    end
  end

  wire [WTAG_W-1:0] r_tail_idx = write_index(r_tail_match);
  wire [WTAG_W-1:0] w_tail_idx = write_index(w_tail_match);

  // Decode the completions, so that a tail match needs no encoded index
  wire [WLINES-1:0] cpl_lines = ({WLINES{cpl0}} & ({{(WLINES - 1) {1'b0}}, 1'b1} << rsp_widx)) |
      ({WLINES{cpl1}} & ({{(WLINES - 1) {1'b0}}, 1'b1} << drm_hwr_tag));
  wire r_lop_blocked = |(r_tail_match & ~cpl_lines);
  wire w_lop_blocked = |(w_tail_match & ~cpl_lines);
  wire lop_read = hst_rlop_valid;
  wire lop_write = hst_wlop_valid;

  // Count older reads a new write waits for, one cycle after insertion
  reg older_valid_q;
  reg [WTAG_W-1:0] older_idx_q;
  reg [RLINES-1:0] older_match_q;
  reg [RLINES-1:0] older_reads;
  reg [CNT_W-1:0] older_count;

  always @(*) begin
    older_count = {CNT_W{1'b0}};
    for (i = 0; i < RLINES; i = i + 1) begin
      older_reads[i] = older_valid_q && older_match_q[i] && r_valid_q[i] && !r_has_dep_q[i] &&
          !(hst_rdone_valid && (hst_rdone_idx == i[RTAG_W-1:0]));
      older_count = older_count + {{(CNT_W - 1) {1'b0}}, older_reads[i]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_valid_q <= 1'b0;
      older_idx_q   <= {WTAG_W{1'b0}};
      older_match_q <= {RLINES{1'b0}};
    end else begin
      older_valid_q <= lop_write;
      older_idx_q   <= hst_wlop_buf;
      older_match_q <= read_match;
    end
  end

  // A finished read releases the write that waits for it
  wire rdone_dep = hst_rdone_valid && r_has_dep_q[hst_rdone_idx];
  wire [WTAG_W-1:0] rdone_dep_idx = r_dep_q[hst_rdone_idx];

  // Operation picker
  wire [RLINES-1:0] r_ready = r_valid_q & ~r_blocked_q & ~r_issued_q;
  reg [WLINES-1:0] w_ready;

  always @(*) begin
    for (i = 0; i < WLINES; i = i + 1) begin
      w_ready[i] = w_valid_q[i] && !w_blocked_q[i] && !w_count_pend_q[i] &&
          (w_count_q[i] == {CNT_W{1'b0}}) && w_data_q[i] && !w_issued_q[i];
    end
  end

  reg pick_valid_q;
  reg pick_write_q;
  reg [RTAG_W-1:0] pick_idx_q;
  reg prefer_write_q;
  reg retry_turn_q;
  reg [GAP_W-1:0] retry_gap_q;

  wire [RLINES-1:0] r_grant;
  wire [WLINES-1:0] w_grant;
  wire r_any = |r_ready;
  wire w_any = |w_ready;

  // Compare entry ages from the allocation pointer
  function older_entry;
    input [RTAG_W-1:0] first;
    input [RTAG_W-1:0] second;
    input [RTAG_W-1:0] pointer;
    reg first_old;
    reg second_old;
    begin
      first_old   = (first >= pointer);
      second_old  = (second >= pointer);
      older_entry = (first_old != second_old) ? first_old : (first < second);
    end
  endfunction

  // Oldest refused operation of each kind, counted from the allocation pointer
  // Register the age masks, so that the pointer reaches only the compares. A mask a cycle old
  // ranks the lines of the last cycle's allocation as the oldest, which is harmless because a
  // refusal comes back at least four cycles after its line was allocated.
  reg [RLINES-1:0] r_age_mask_q;
  reg [WLINES-1:0] w_age_mask_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_age_mask_q <= {RLINES{1'b1}};
      w_age_mask_q <= {WLINES{1'b1}};
    end else begin
      for (i = 0; i < RLINES; i = i + 1) begin
        r_age_mask_q[i] <= (i[RTAG_W-1:0] >= hst_ralloc_ptr);
      end
      for (i = 0; i < WLINES; i = i + 1) begin
        w_age_mask_q[i] <= (i[WTAG_W-1:0] >= hst_walloc_ptr);
      end
    end
  end

  // Read entries that the allocation pointer passed while they were in flight rank first
  reg  [RTAG_W-1:0] r_ptr_prev_q;
  reg  [RTAG_W-1:0] r_prev_buf_q;
  reg  [RLINES-1:0] r_lapped_q;
  wire [RTAG_W-1:0] r_ptr_step = hst_ralloc_ptr - r_ptr_prev_q;
  reg  [RTAG_W-1:0] r_pass_off;
  reg  [RLINES-1:0] r_passed;

  // Lines that the pointer stepped over in the last cycle, other than the one allocated then
  // The pointer moves only in the cycle after a first line is allocated, so the buffer line
  // registered in that cycle needs no valid bit.
  always @(*) begin
    for (i = 0; i < RLINES; i = i + 1) begin
      r_pass_off  = i[RTAG_W-1:0] - r_ptr_prev_q;
      r_passed[i] = (r_pass_off < r_ptr_step) && r_valid_q[i] && (r_prev_buf_q != i[RTAG_W-1:0]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_ptr_prev_q <= {RTAG_W{1'b0}};
      r_prev_buf_q <= {RTAG_W{1'b0}};
      r_lapped_q   <= {RLINES{1'b0}};
    end else begin
      r_ptr_prev_q <= hst_ralloc_ptr;
      r_prev_buf_q <= hst_rlop_buf;
      for (i = 0; i < RLINES; i = i + 1) begin
        if (lop_read && (hst_rlop_buf == i[RTAG_W-1:0])) begin
          r_lapped_q[i] <= 1'b0;
        end else if (r_passed[i]) begin
          r_lapped_q[i] <= 1'b1;
        end
      end
    end
  end

  // Oldest flagged entry of each kind
  wire [RLINES-1:0] r_lap_req = r_refused_q & r_lapped_q;
  wire [RLINES-1:0] r_lap_old_req = r_lap_req & r_age_mask_q;
  wire [RLINES-1:0] r_old_req = (|r_lap_old_req) ? r_lap_old_req : ((|r_lap_req) ? r_lap_req :
      (r_refused_q & r_age_mask_q));
  wire [WLINES-1:0] w_old_req = w_refused_q & w_age_mask_q;
  wire [RLINES-1:0] r_retry_req = (|r_old_req) ? r_old_req : r_refused_q;
  wire [WLINES-1:0] w_retry_req = (|w_old_req) ? w_old_req : w_refused_q;
  wire [RLINES-1:0] r_retry_grant = r_retry_req & (~r_retry_req + {{(RLINES - 1) {1'b0}}, 1'b1});
  wire [WLINES-1:0] w_retry_grant = w_retry_req & (~w_retry_req + {{(WLINES - 1) {1'b0}}, 1'b1});

  // The oldest refused entry of each kind is picked a cycle ahead of its retry, so that the
  // priority pick stays off the pick stage. The pick stays right while the allocation pointer
  // moves on by two, because a line allocated two cycles ago cannot be refused yet, and a
  // retried entry drops out of the pick long before the retry gap ends.
  reg [RTAG_W-1:0] r_retry_idx_q;
  reg [WTAG_W-1:0] w_retry_idx_q;
  reg r_retry_valid_q;
  reg w_retry_valid_q;

  // A refusal reaches the pick through its own register and one age compare, to keep the
  // directory response off the priority pick.
  reg r_late_valid_q;
  reg w_late_valid_q;
  reg [RTAG_W-1:0] r_late_idx_q;
  reg [WTAG_W-1:0] w_late_idx_q;

  wire r_late_lap = r_lapped_q[r_late_idx_q];
  wire r_retry_lap = r_lapped_q[r_retry_idx_q];
  wire r_late_first = r_late_valid_q && (!r_retry_valid_q || (r_late_lap && !r_retry_lap) ||
      ((r_late_lap == r_retry_lap) && older_entry(
      r_late_idx_q, r_retry_idx_q, hst_ralloc_ptr
  )));
  wire w_late_first = w_late_valid_q && (!w_retry_valid_q || older_entry(
      {1'b0, w_late_idx_q}, {1'b0, w_retry_idx_q}, {1'b0, hst_walloc_ptr}
  ));
  wire r_retry_any = r_retry_valid_q || r_late_valid_q;
  wire w_retry_any = w_retry_valid_q || w_late_valid_q;
  wire [RTAG_W-1:0] r_retry_sel = r_late_first ? r_late_idx_q : r_retry_idx_q;
  wire [WTAG_W-1:0] w_retry_sel = w_late_first ? w_late_idx_q : w_retry_idx_q;

  // The pick stage yields once to every new read line, blocked or not, so that it does not
  // wait for the read's hazard check. A pick that has yielded goes first in the next cycle, and
  // a retry never yields, so that retries keep their spacing.
  reg dop_valid_q;
  reg pick_held_q;
  reg pick_retry_q;
  wire dop_free = !dop_valid_q || hst_dop_ready;
  wire pick_first = pick_valid_q && (pick_held_q || pick_retry_q);
  wire pick_yield = lop_read && !pick_held_q && !pick_retry_q && !r_any;
  // A new read goes straight only while no older read waits for a pick, so that reads reach
  // the directory in acceptance order and a younger miss cannot take a die's read slot first.
  // The hazard check gates only the valid bit and the entry's blocked flag. The operation
  // register loads every new read that may go straight, to keep the compare off its enables.
  wire fast_load = lop_read && dop_free && !pick_first && !r_any;
  wire fast_go = fast_load && !r_lop_blocked;
  wire pick_go = pick_valid_q && dop_free && !pick_yield;
  wire pick_free = !pick_valid_q || pick_go;

  // Refused reads and writes take turns
  wire retry_ready = pick_free && (retry_gap_q == {GAP_W{1'b0}});
  wire take_retry_write = retry_ready && w_retry_any && (!r_retry_any || retry_turn_q);
  wire take_retry_read = retry_ready && r_retry_any && !take_retry_write;
  wire take_retry = take_retry_read || take_retry_write;
  wire take_read = pick_free && !take_retry && r_any && (!w_any || !prefer_write_q);
  wire take_write = pick_free && !take_retry && !take_read && w_any;

  iol_rr_arb #(
      .N(RLINES)
  ) u_rd_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (r_ready),
      .advance(take_read),
      .grant  (r_grant)
  );

  iol_rr_arb #(
      .N(WLINES)
  ) u_wr_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (w_ready),
      .advance(take_write),
      .grant  (w_grant)
  );

  wire [RTAG_W-1:0] r_grant_idx = read_index(r_grant);
  wire [WTAG_W-1:0] w_grant_idx = write_index(w_grant);
  wire [RTAG_W-1:0] r_retry_idx = read_index(r_retry_grant);
  wire [WTAG_W-1:0] w_retry_idx = write_index(w_retry_grant);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q   <= 1'b0;
      pick_held_q    <= 1'b0;
      pick_retry_q   <= 1'b0;
      pick_write_q   <= 1'b0;
      pick_idx_q     <= {RTAG_W{1'b0}};
      prefer_write_q <= 1'b0;
      retry_turn_q   <= 1'b0;
      retry_gap_q    <= {GAP_W{1'b0}};
    end else begin
      pick_held_q <= pick_valid_q && !pick_go && (pick_held_q || lop_read);
      if (pick_free) begin
        pick_valid_q <= take_retry || take_read || take_write;
        pick_retry_q <= take_retry;
        if (take_retry_write) begin
          pick_write_q <= 1'b1;
          pick_idx_q   <= {1'b0, w_retry_sel};
        end else if (take_retry_read) begin
          pick_write_q <= 1'b0;
          pick_idx_q   <= r_retry_sel;
        end else if (take_read) begin
          pick_write_q <= 1'b0;
          pick_idx_q   <= r_grant_idx;
        end else if (take_write) begin
          pick_write_q <= 1'b1;
          pick_idx_q   <= {1'b0, w_grant_idx};
        end
      end
      if (take_read || take_write) begin
        prefer_write_q <= take_read;
      end
      if (take_retry) begin
        retry_turn_q <= take_retry_read;
        retry_gap_q  <= RETRY_GAP;
      end else if (retry_gap_q != {GAP_W{1'b0}}) begin
        retry_gap_q <= retry_gap_q - 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_retry_idx_q   <= {RTAG_W{1'b0}};
      w_retry_idx_q   <= {WTAG_W{1'b0}};
      r_retry_valid_q <= 1'b0;
      w_retry_valid_q <= 1'b0;
      r_late_valid_q  <= 1'b0;
      w_late_valid_q  <= 1'b0;
      r_late_idx_q    <= {RTAG_W{1'b0}};
      w_late_idx_q    <= {WTAG_W{1'b0}};
    end else begin
      r_retry_idx_q   <= r_retry_idx;
      w_retry_idx_q   <= w_retry_idx;
      r_retry_valid_q <= |r_refused_q;
      w_retry_valid_q <= |w_refused_q;
      r_late_valid_q  <= rsp_refused && !rsp_write;
      w_late_valid_q  <= rsp_refused && rsp_write;
      r_late_idx_q    <= dir_hst_rsp_tag[RTAG_W-1:0];
      w_late_idx_q    <= rsp_widx;
    end
  end

  // Byte mask of a picked write, read while the pick is registered
  assign hst_bm_rd_en  = take_retry_write || take_write;
  assign hst_bm_rd_idx = take_retry_write ? w_retry_sel : w_grant_idx;

  // Directory operation register
  reg dop_write_q;
  reg [LADDR_W-1:0] dop_addr_q;
  reg [TAG_W-1:0] dop_tag_q;
  reg [BYTE_MASK_W-1:0] dop_bmask_q;

  wire [LADDR_W-1:0] pick_addr = pick_write_q ? w_addr_q[pick_idx_q[WTAG_W-1:0]] :
      r_addr_q[pick_idx_q*LADDR_W+:LADDR_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dop_valid_q <= 1'b0;
    end else if (dop_free) begin
      dop_valid_q <= fast_go || pick_go;
    end
  end

  always @(posedge clk) begin
    if (fast_load) begin
      dop_write_q <= 1'b0;
      dop_addr_q  <= hst_rlop_addr;
      dop_tag_q   <= {1'b0, hst_rlop_buf};
      dop_bmask_q <= {BYTE_MASK_W{1'b1}};
    end else if (pick_go) begin
      dop_write_q <= pick_write_q;
      dop_addr_q  <= pick_addr;
      dop_tag_q   <= pick_write_q ? {2'b10, pick_idx_q[WTAG_W-1:0]} : {1'b0, pick_idx_q};
      dop_bmask_q <= pick_write_q ? hst_bm_rd_data : {BYTE_MASK_W{1'b1}};
    end
  end

  assign hst_dop_valid = dop_valid_q;
  assign hst_dop_write = dop_write_q;
  assign hst_dop_lfn   = dop_addr_q[LADDR_W-1:LINE_W];
  assign hst_dop_line  = dop_addr_q[LINE_W-1:0];
  assign hst_dop_tag   = dop_tag_q;
  assign hst_dop_bmask = dop_bmask_q;

  // Read entry control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q   <= {RLINES{1'b0}};
      r_blocked_q <= {RLINES{1'b0}};
      r_issued_q  <= {RLINES{1'b0}};
      r_has_dep_q <= {RLINES{1'b0}};
      r_refused_q <= {RLINES{1'b0}};
      for (i = 0; i < RLINES; i = i + 1) begin
        r_wait_q[i] <= {WTAG_W{1'b0}};
        r_dep_q[i]  <= {WTAG_W{1'b0}};
      end
    end else begin
      for (i = 0; i < RLINES; i = i + 1) begin
        if (lop_read && (hst_rlop_buf == i[RTAG_W-1:0])) begin
          r_valid_q[i]   <= 1'b1;
          r_blocked_q[i] <= r_lop_blocked;
          r_wait_q[i]    <= r_tail_idx;
          r_issued_q[i]  <= fast_load;
          r_has_dep_q[i] <= 1'b0;
          r_refused_q[i] <= 1'b0;
        end else begin
          if (rsp_refused && !rsp_write && (dir_hst_rsp_tag[RTAG_W-1:0] == i[RTAG_W-1:0])) begin
            r_refused_q[i] <= 1'b1;
          end else if (take_retry_read && (r_retry_sel == i[RTAG_W-1:0])) begin
            r_refused_q[i] <= 1'b0;
          end
          if (hst_rdone_valid && (hst_rdone_idx == i[RTAG_W-1:0])) begin
            r_valid_q[i] <= 1'b0;
          end
          // A line loaded as it was blocked counts as issued until its write completes
          if (r_blocked_q[i] && cpl_lines[r_wait_q[i]]) begin
            r_blocked_q[i] <= 1'b0;
            r_issued_q[i]  <= 1'b0;
          end
          if (take_read && r_grant[i]) begin
            r_issued_q[i] <= 1'b1;
          end
          if (mis_hst_replay_valid && (mis_hst_replay_tag == i[RTAG_W-1:0])) begin
            r_issued_q[i] <= 1'b0;
          end
          if (older_reads[i]) begin
            r_has_dep_q[i] <= 1'b1;
            r_dep_q[i] <= older_idx_q;
          end
        end
      end
    end
  end

  // Write entry control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid_q      <= {WLINES{1'b0}};
      w_tail_q       <= {WLINES{1'b0}};
      w_blocked_q    <= {WLINES{1'b0}};
      w_count_pend_q <= {WLINES{1'b0}};
      w_data_q       <= {WLINES{1'b0}};
      w_issued_q     <= {WLINES{1'b0}};
      w_dir_done_q   <= {WLINES{1'b0}};
      w_hwr_done_q   <= {WLINES{1'b0}};
      w_err_q        <= {WLINES{1'b0}};
      w_refused_q    <= {WLINES{1'b0}};
      for (i = 0; i < WLINES; i = i + 1) begin
        w_count_q[i] <= {CNT_W{1'b0}};
        w_wait_q[i]  <= {WTAG_W{1'b0}};
        w_burst_q[i] <= {BURST_IDX_W{1'b0}};
      end
    end else begin
      for (i = 0; i < WLINES; i = i + 1) begin
        if (lop_write && (hst_wlop_buf == i[WTAG_W-1:0])) begin
          w_valid_q[i]      <= 1'b1;
          w_tail_q[i]       <= 1'b1;
          w_blocked_q[i]    <= w_lop_blocked;
          w_wait_q[i]       <= w_tail_idx;
          w_count_pend_q[i] <= 1'b1;
          w_count_q[i]      <= {CNT_W{1'b0}};
          w_data_q[i]       <= 1'b0;
          w_issued_q[i]     <= 1'b0;
          w_dir_done_q[i]   <= 1'b0;
          w_hwr_done_q[i]   <= 1'b0;
          w_err_q[i]        <= 1'b0;
          w_refused_q[i]    <= 1'b0;
          w_burst_q[i]      <= hst_wlop_burst;
        end else begin
          if (lop_write && w_tail_match[i]) begin
            w_tail_q[i] <= 1'b0;
          end
          if (rsp_refused && rsp_write && (rsp_widx == i[WTAG_W-1:0])) begin
            w_refused_q[i] <= 1'b1;
          end else if (take_retry_write && (w_retry_sel == i[WTAG_W-1:0])) begin
            w_refused_q[i] <= 1'b0;
          end
          if ((cpl0 && (w_wait_q[i] == rsp_widx)) || (cpl1 && (w_wait_q[i] == drm_hwr_tag))) begin
            w_blocked_q[i] <= 1'b0;
          end
          if (older_valid_q && (older_idx_q == i[WTAG_W-1:0])) begin
            w_count_pend_q[i] <= 1'b0;
            w_count_q[i] <= older_count;
          end else if (rdone_dep && (rdone_dep_idx == i[WTAG_W-1:0])) begin
            w_count_q[i] <= w_count_q[i] - 1'b1;
          end
          if (hst_wfull_valid && (hst_wfull_idx == i[WTAG_W-1:0])) begin
            w_data_q[i] <= 1'b1;
          end
          if (take_write && w_grant[i]) begin
            w_issued_q[i] <= 1'b1;
          end
          if (rsp_wdone && (rsp_widx == i[WTAG_W-1:0])) begin
            w_dir_done_q[i] <= 1'b1;
          end
          if (drm_hwr_valid && (drm_hwr_tag == i[WTAG_W-1:0])) begin
            w_hwr_done_q[i] <= 1'b1;
            w_err_q[i] <= w_err_q[i] || drm_hwr_err;
          end
          if ((cpl0 && (rsp_widx == i[WTAG_W-1:0])) || (cpl1 && (drm_hwr_tag == i[WTAG_W-1:0]))) begin
            w_valid_q[i] <= 1'b0;
          end
        end
      end
    end
  end

  // Line addresses
  always @(posedge clk) begin
    if (lop_read) begin
      r_addr_q[hst_rlop_buf*LADDR_W+:LADDR_W] <= hst_rlop_addr;
    end
    if (lop_write) begin
      w_addr_q[hst_wlop_buf] <= hst_wlop_addr;
    end
  end

endmodule
