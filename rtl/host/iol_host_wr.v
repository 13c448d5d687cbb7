// Host write bursts and write data buffer

module iol_host_wr (
    clk,
    rst_n,
    hst_open,
    hst_aw_acc,
    s_axi_awid,
    hst_wr_free_valid,
    hst_wr_free_idx,
    hst_info_valid,
    hst_info_idx,
    hst_info_resp,
    hst_info_beat,
    hst_info_len,
    hst_info_kmask,
    hst_info_nlines,
    hst_walloc_valid,
    hst_walloc_seq,
    s_axi_wdata,
    s_axi_wstrb,
    s_axi_wlast,
    s_axi_wvalid,
    s_axi_wready,
    hst_wfull_valid,
    hst_wfull_idx,
    hst_bm_rd_en,
    hst_bm_rd_idx,
    hst_bm_rd_data,
    drm_wbuf_rd_en,
    drm_wbuf_rd_tag,
    drm_wbuf_rd_beat,
    hst_wbuf_rd_data,
    hst_wbuf_rd_strb,
    hst_cpl0_valid,
    hst_cpl0_burst,
    hst_cpl0_err,
    hst_cpl1_valid,
    hst_cpl1_burst,
    hst_cpl1_err,
    s_axi_bid,
    s_axi_bresp,
    s_axi_bvalid,
    s_axi_bready,
    hst_time,
    hst_time_wrap,
    hst_wlat_valid,
    hst_wlat_cycles
);

  parameter HOST_ID_W = 8;

  `include "iol_defs.vh"

  localparam BURST_IDX_W = 6;
  localparam BURSTS = 64;
  localparam WLINES = 64;
  localparam WBEATS = 128;
  localparam WSEQ_W = 9;
  localparam NLINES_W = 9;
  localparam WROW_W = DATA_W + STRB_W;
  localparam WINFO_W = BURST_IDX_W + 2 + 1 + 8 + 8 + NLINES_W;
  localparam [1:0] RESP_OKAY = 2'd0;
  localparam [1:0] RESP_SLVERR = 2'd2;
  localparam LAT_W = 24;
  localparam EPOCH_W = 2;
  localparam [EPOCH_W-1:0] EPOCH_OLD = 2'd2;

  input clk;
  input rst_n;
  input hst_open;
  input hst_aw_acc;
  input [HOST_ID_W-1:0] s_axi_awid;
  output hst_wr_free_valid;
  output [BURST_IDX_W-1:0] hst_wr_free_idx;
  input hst_info_valid;
  input [BURST_IDX_W-1:0] hst_info_idx;
  input [1:0] hst_info_resp;
  input hst_info_beat;
  input [7:0] hst_info_len;
  input [7:0] hst_info_kmask;
  input [NLINES_W-1:0] hst_info_nlines;
  input hst_walloc_valid;
  input [WSEQ_W-1:0] hst_walloc_seq;
  input [DATA_W-1:0] s_axi_wdata;
  input [STRB_W-1:0] s_axi_wstrb;
  input s_axi_wlast;
  input s_axi_wvalid;
  output s_axi_wready;
  output hst_wfull_valid;
  output [WTAG_W-1:0] hst_wfull_idx;
  input hst_bm_rd_en;
  input [WTAG_W-1:0] hst_bm_rd_idx;
  output [BYTE_MASK_W-1:0] hst_bm_rd_data;
  input drm_wbuf_rd_en;
  input [WTAG_W-1:0] drm_wbuf_rd_tag;
  input drm_wbuf_rd_beat;
  output [DATA_W-1:0] hst_wbuf_rd_data;
  output [STRB_W-1:0] hst_wbuf_rd_strb;
  input hst_cpl0_valid;
  input [BURST_IDX_W-1:0] hst_cpl0_burst;
  input hst_cpl0_err;
  input hst_cpl1_valid;
  input [BURST_IDX_W-1:0] hst_cpl1_burst;
  input hst_cpl1_err;
  output [HOST_ID_W-1:0] s_axi_bid;
  output [1:0] s_axi_bresp;
  output s_axi_bvalid;
  input s_axi_bready;
  input [LAT_W-1:0] hst_time;
  input hst_time_wrap;
  output hst_wlat_valid;
  output [LAT_W-1:0] hst_wlat_cycles;

  integer i;

  // Bursts waiting for write data, in acceptance order
  wire winfo_in_ready;
  wire winfo_valid;
  wire winfo_pop;
  wire [WINFO_W-1:0] winfo_data;
  wire [6:0] winfo_count;

  iol_fifo #(
      .WIDTH(WINFO_W),
      .DEPTH(BURSTS)
  ) u_winfo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(hst_info_valid),
      .in_ready(winfo_in_ready),
      .in_data({
        hst_info_idx, hst_info_resp, hst_info_beat, hst_info_len, hst_info_kmask, hst_info_nlines
      }),
      .out_valid(winfo_valid),
      .out_ready(winfo_pop),
      .out_data(winfo_data),
      .count(winfo_count)
  );

  wire [BURST_IDX_W-1:0] wi_idx = winfo_data[WINFO_W-1-:BURST_IDX_W];
  wire [1:0] wi_resp = winfo_data[NLINES_W+17+:2];
  wire wi_beat = winfo_data[NLINES_W+16];
  wire [7:0] wi_len = winfo_data[NLINES_W+8+:8];
  wire [7:0] wi_kmask = winfo_data[NLINES_W+:8];
  wire [NLINES_W-1:0] wi_nlines = winfo_data[NLINES_W-1:0];
  wire wi_err = (wi_resp != RESP_OKAY);

  // Beat walk of the current burst
  reg w_started_q;
  reg w_beat_q;
  reg [7:0] w_k_q;
  reg [7:0] w_left_q;
  reg [WSEQ_W-1:0] w_base_q;
  reg [WSEQ_W-1:0] w_line_q;
  reg w_alloc_q;
  reg w_ready_q;
  reg w_ready_alloc_q;

  // A line is allocated once the allocation pointer has passed it
  function seq_passed;
    input [WSEQ_W-1:0] gap;
    begin
      seq_passed = !gap[WSEQ_W-1] && (gap != {WSEQ_W{1'b0}});
    end
  endfunction

  wire cur_beat = w_started_q ? w_beat_q : wi_beat;
  wire cur_first = !w_started_q;
  wire [7:0] cur_k = w_started_q ? w_k_q : 8'd0;
  wire [7:0] cur_left = w_started_q ? w_left_q : wi_len;

  // WREADY is taken from flops. The line of the next beat is judged a cycle ahead, once with
  // and once without an allocation in that cycle, and the allocation picks between the two.
  wire line_ready = w_alloc_q ? w_ready_alloc_q : w_ready_q;

  assign s_axi_wready = hst_open && winfo_valid && (wi_err || line_ready);

  wire w_take = s_axi_wvalid && s_axi_wready;
  wire w_store = w_take && !wi_err;
  wire w_last = (cur_left == 8'd0);
  wire w_leave = cur_beat;
  wire wrap_odd = (wi_kmask != 8'hff) && wi_beat;
  wire [7:0] k_next = (cur_k + 1'b1) & wi_kmask;
  wire [WTAG_W-1:0] line_idx = w_line_q[WTAG_W-1:0];

  assign winfo_pop = w_take && w_last;
  assign hst_wfull_valid = w_store && ((w_leave && !(wrap_odd && cur_first)) || w_last);
  assign hst_wfull_idx = line_idx;

  // Line of the next beat after a take
  wire [WSEQ_W-1:0] base_next = wi_err ? w_base_q : (w_base_q + wi_nlines);
  wire [WSEQ_W-1:0] line_step = w_leave ? (w_base_q + {1'b0, k_next}) : w_line_q;
  wire [WSEQ_W-1:0] line_take = w_last ? base_next : line_step;

  // Judge both candidate lines before the take selects one
  wire [WSEQ_W-1:0] gap_hold = hst_walloc_seq - w_line_q;
  wire [WSEQ_W-1:0] gap_take = hst_walloc_seq - line_take;
  wire ready_hold = seq_passed(gap_hold);
  wire ready_hold_alloc = seq_passed(gap_hold + 1'b1);
  wire ready_take = seq_passed(gap_take);
  wire ready_take_alloc = seq_passed(gap_take + 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_alloc_q       <= 1'b0;
      w_ready_q       <= 1'b0;
      w_ready_alloc_q <= 1'b0;
    end else begin
      w_alloc_q       <= hst_walloc_valid;
      w_ready_q       <= w_take ? ready_take : ready_hold;
      w_ready_alloc_q <= w_take ? ready_take_alloc : ready_hold_alloc;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_started_q <= 1'b0;
      w_beat_q    <= 1'b0;
      w_k_q       <= 8'd0;
      w_left_q    <= 8'd0;
      w_base_q    <= {WSEQ_W{1'b0}};
      w_line_q    <= {WSEQ_W{1'b0}};
    end else if (w_take) begin
      w_line_q <= line_take;
      if (w_last) begin
        w_started_q <= 1'b0;
        w_base_q    <= base_next;
      end else begin
        w_started_q <= 1'b1;
        w_beat_q    <= !cur_beat;
        w_left_q    <= cur_left - 1'b1;
        w_k_q       <= w_leave ? k_next : cur_k;
      end
    end
  end

  // Beats received per line, cleared at allocation
  reg [1:0] rcv_q[0:WLINES-1];
  wire [1:0] w_beat_bit = cur_beat ? 2'b10 : 2'b01;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < WLINES; i = i + 1) begin
        rcv_q[i] <= 2'b00;
      end
    end else begin
      for (i = 0; i < WLINES; i = i + 1) begin
        if (hst_walloc_valid && (hst_walloc_seq[WTAG_W-1:0] == i[WTAG_W-1:0])) begin
          rcv_q[i] <= 2'b00;
        end else if (w_store && (line_idx == i[WTAG_W-1:0])) begin
          rcv_q[i] <= rcv_q[i] | w_beat_bit;
        end
      end
    end
  end

  // Write data buffer, one beat per row
  wire [WROW_W-1:0] wbuf_row;
  reg wbuf_rcv_q;

  iol_ram_1r1w #(
      .DEPTH(WBEATS),
      .WIDTH(WROW_W)
  ) u_wbuf (
      .clk    (clk),
      .rd_en  (drm_wbuf_rd_en),
      .rd_addr({drm_wbuf_rd_tag, drm_wbuf_rd_beat}),
      .rd_data(wbuf_row),
      .wr_en  (w_store),
      .wr_addr({line_idx, cur_beat}),
      .wr_data({s_axi_wdata, s_axi_wstrb})
  );

  // Strobes of a beat the burst did not carry read as zero
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbuf_rcv_q <= 1'b0;
    end else if (drm_wbuf_rd_en) begin
      wbuf_rcv_q <= rcv_q[drm_wbuf_rd_tag][drm_wbuf_rd_beat];
    end
  end

  assign hst_wbuf_rd_data = wbuf_row[WROW_W-1:STRB_W];
  assign hst_wbuf_rd_strb = wbuf_row[STRB_W-1:0] & {STRB_W{wbuf_rcv_q}};

  // Byte masks, one RAM per beat
  wire [STRB_W-1:0] bm_lo;
  wire [STRB_W-1:0] bm_hi;
  reg [1:0] bm_rcv_q;

  iol_ram_1r1w #(
      .DEPTH(WLINES),
      .WIDTH(STRB_W)
  ) u_bmask_lo (
      .clk    (clk),
      .rd_en  (hst_bm_rd_en),
      .rd_addr(hst_bm_rd_idx),
      .rd_data(bm_lo),
      .wr_en  (w_store && !cur_beat),
      .wr_addr(line_idx),
      .wr_data(s_axi_wstrb)
  );

  iol_ram_1r1w #(
      .DEPTH(WLINES),
      .WIDTH(STRB_W)
  ) u_bmask_hi (
      .clk    (clk),
      .rd_en  (hst_bm_rd_en),
      .rd_addr(hst_bm_rd_idx),
      .rd_data(bm_hi),
      .wr_en  (w_store && cur_beat),
      .wr_addr(line_idx),
      .wr_data(s_axi_wstrb)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bm_rcv_q <= 2'b00;
    end else if (hst_bm_rd_en) begin
      bm_rcv_q <= rcv_q[hst_bm_rd_idx];
    end
  end

  assign hst_bm_rd_data = {bm_hi & {STRB_W{bm_rcv_q[1]}}, bm_lo & {STRB_W{bm_rcv_q[0]}}};

  // The beat count follows AWLEN, so WLAST is checked only by assertion
  wire unused_wr = &{1'b0, winfo_in_ready, winfo_count, s_axi_wlast};

  // Burst state
  reg [BURSTS-1:0] b_valid_q;
  reg [BURSTS-1:0] b_info_q;
  reg [BURSTS-1:0] b_head_q;
  reg [BURSTS-1:0] b_tail_q;
  reg [BURSTS-1:0] b_wdone_q;
  reg [BURSTS-1:0] b_err_q;
  reg [1:0] b_resp_q[0:BURSTS-1];
  reg [HOST_ID_W-1:0] b_id_q[0:BURSTS-1];
  reg [BURST_IDX_W-1:0] b_pred_q[0:BURSTS-1];
  reg [NLINES_W-1:0] b_nlines_q[0:BURSTS-1];
  reg [NLINES_W-1:0] b_done_q[0:BURSTS-1];

  // Bursts ready for B
  reg [BURSTS-1:0] b_ready;

  always @(*) begin
    for (i = 0; i < BURSTS; i = i + 1) begin
      b_ready[i] = b_valid_q[i] && b_info_q[i] && b_head_q[i] &&
          ((b_resp_q[i] != RESP_OKAY) ? b_wdone_q[i] : (b_done_q[i] == b_nlines_q[i]));
    end
  end

  reg bvalid_q;
  reg [HOST_ID_W-1:0] bid_q;
  reg [1:0] bresp_q;

  wire b_free = !bvalid_q || s_axi_bready;
  wire b_pick = b_free && (|b_ready);
  wire [BURSTS-1:0] b_grant;
  reg [BURST_IDX_W-1:0] b_idx;

  iol_rr_arb #(
      .N(BURSTS)
  ) u_barb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (b_ready),
      .advance(b_pick),
      .grant  (b_grant)
  );

  always @(*) begin
    b_idx = {BURST_IDX_W{1'b0}};
    for (i = 0; i < BURSTS; i = i + 1) begin
      if (b_grant[i]) begin
        b_idx = b_idx | i[BURST_IDX_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bvalid_q <= 1'b0;
      bid_q    <= {HOST_ID_W{1'b0}};
      bresp_q  <= RESP_OKAY;
    end else if (b_free) begin
      bvalid_q <= b_pick;
      if (b_pick) begin
        bid_q <= b_id_q[b_idx];
        bresp_q <= (b_resp_q[b_idx] != RESP_OKAY) ? b_resp_q[b_idx] :
            (b_err_q[b_idx] ? RESP_SLVERR : RESP_OKAY);
      end
    end
  end

  assign s_axi_bvalid = bvalid_q;
  assign s_axi_bid = bid_q;
  assign s_axi_bresp = bresp_q;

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
      if (!b_valid_q[i] && !(free_valid_q && (free_idx_q == i[BURST_IDX_W-1:0]))) begin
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

  assign hst_wr_free_valid = free_valid_q;
  assign hst_wr_free_idx   = free_idx_q;

  // Older burst of the same ID
  reg [BURSTS-1:0] pred_match;
  reg [BURST_IDX_W-1:0] pred_idx;

  always @(*) begin
    pred_idx = {BURST_IDX_W{1'b0}};
    for (i = 0; i < BURSTS; i = i + 1) begin
      pred_match[i] = b_valid_q[i] && b_tail_q[i] && (b_id_q[i] == s_axi_awid);
      if (pred_match[i]) begin
        pred_idx = pred_idx | i[BURST_IDX_W-1:0];
      end
    end
  end

  wire pred_live = (|pred_match) && !(b_pick && (b_idx == pred_idx));

  // Burst control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= {BURSTS{1'b0}};
      b_info_q  <= {BURSTS{1'b0}};
      b_head_q  <= {BURSTS{1'b0}};
      b_tail_q  <= {BURSTS{1'b0}};
      b_wdone_q <= {BURSTS{1'b0}};
      b_err_q   <= {BURSTS{1'b0}};
      for (i = 0; i < BURSTS; i = i + 1) begin
        b_resp_q[i]   <= RESP_OKAY;
        b_id_q[i]     <= {HOST_ID_W{1'b0}};
        b_pred_q[i]   <= {BURST_IDX_W{1'b0}};
        b_nlines_q[i] <= {NLINES_W{1'b0}};
        b_done_q[i]   <= {NLINES_W{1'b0}};
      end
    end else begin
      for (i = 0; i < BURSTS; i = i + 1) begin
        if (hst_aw_acc && (free_idx_q == i[BURST_IDX_W-1:0])) begin
          b_valid_q[i] <= 1'b1;
          b_info_q[i]  <= 1'b0;
          b_head_q[i]  <= !pred_live;
          b_tail_q[i]  <= 1'b1;
          b_wdone_q[i] <= 1'b0;
          b_err_q[i]   <= 1'b0;
          b_id_q[i]    <= s_axi_awid;
          b_pred_q[i]  <= pred_idx;
          b_done_q[i]  <= {NLINES_W{1'b0}};
        end else begin
          if (hst_aw_acc && pred_match[i]) begin
            b_tail_q[i] <= 1'b0;
          end
          if (!b_head_q[i] && b_pick && (b_idx == b_pred_q[i])) begin
            b_head_q[i] <= 1'b1;
          end
          if (hst_info_valid && (hst_info_idx == i[BURST_IDX_W-1:0])) begin
            b_info_q[i]   <= 1'b1;
            b_resp_q[i]   <= hst_info_resp;
            b_nlines_q[i] <= hst_info_nlines;
          end
          if (winfo_pop && (wi_idx == i[BURST_IDX_W-1:0])) begin
            b_wdone_q[i] <= 1'b1;
          end
          b_done_q[i] <= b_done_q[i] +
              {{(NLINES_W - 1) {1'b0}}, hst_cpl0_valid && (hst_cpl0_burst == i[BURST_IDX_W-1:0])} +
              {{(NLINES_W - 1) {1'b0}}, hst_cpl1_valid && (hst_cpl1_burst == i[BURST_IDX_W-1:0])};
          if ((hst_cpl0_valid && hst_cpl0_err && (hst_cpl0_burst == i[BURST_IDX_W-1:0])) ||
              (hst_cpl1_valid && hst_cpl1_err && (hst_cpl1_burst == i[BURST_IDX_W-1:0]))) begin
            b_err_q[i] <= 1'b1;
          end
          if (b_pick && (b_idx == i[BURST_IDX_W-1:0])) begin
            b_valid_q[i] <= 1'b0;
          end
        end
      end
    end
  end

  // Write latency, AW handshake to B valid
  // B turns valid the cycle after its pick, so one cycle is added to the time at the pick. The
  // time and the picked burst are registered at the pick, its start and wraps are read a cycle
  // later and the interval a cycle after that, to keep the start mux and the subtract off the B
  // arbiter. The picked burst's wrap count is held for that cycle, and its slot is not reused
  // before the read.
  reg [LAT_W-1:0] b_start_q[0:BURSTS-1];
  reg [EPOCH_W-1:0] b_epoch_q[0:BURSTS-1];
  reg lat_pick_q;
  reg [BURST_IDX_W-1:0] lat_idx_q;
  reg [LAT_W-1:0] lat_pick_time_q;
  reg lat_load_q;
  reg [LAT_W-1:0] lat_start_q;
  reg [EPOCH_W-1:0] lat_epoch_q;
  reg [LAT_W-1:0] lat_time_q;
  reg wlat_valid_q;
  reg [LAT_W-1:0] wlat_cycles_q;

  wire [LAT_W-1:0] lat_elapsed = lat_time_q - lat_start_q + 1'b1;
  wire lat_saturated = (lat_epoch_q >= EPOCH_OLD) ||
      ((lat_epoch_q != {EPOCH_W{1'b0}}) && (lat_time_q >= lat_start_q)) ||
      (lat_elapsed == {LAT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lat_pick_q      <= 1'b0;
      lat_idx_q       <= {BURST_IDX_W{1'b0}};
      lat_pick_time_q <= {LAT_W{1'b0}};
      lat_load_q      <= 1'b0;
      lat_start_q     <= {LAT_W{1'b0}};
      lat_epoch_q     <= {EPOCH_W{1'b0}};
      lat_time_q      <= {LAT_W{1'b0}};
      wlat_valid_q    <= 1'b0;
      wlat_cycles_q   <= {LAT_W{1'b0}};
      for (i = 0; i < BURSTS; i = i + 1) begin
        b_start_q[i] <= {LAT_W{1'b0}};
        b_epoch_q[i] <= {EPOCH_W{1'b0}};
      end
    end else begin
      lat_pick_q <= b_pick;
      if (b_pick) begin
        lat_idx_q       <= b_idx;
        lat_pick_time_q <= hst_time;
      end
      lat_load_q <= lat_pick_q;
      if (lat_pick_q) begin
        lat_start_q <= b_start_q[lat_idx_q];
        lat_epoch_q <= b_epoch_q[lat_idx_q];
        lat_time_q  <= lat_pick_time_q;
      end
      wlat_valid_q <= lat_load_q;
      if (lat_load_q) begin
        wlat_cycles_q <= lat_saturated ? {LAT_W{1'b1}} : lat_elapsed;
      end
      for (i = 0; i < BURSTS; i = i + 1) begin
        if (hst_aw_acc && (free_idx_q == i[BURST_IDX_W-1:0])) begin
          b_start_q[i] <= hst_time;
          b_epoch_q[i] <= {{(EPOCH_W - 1) {1'b0}}, hst_time_wrap};
        end else if (hst_time_wrap && (b_epoch_q[i] < EPOCH_OLD) && !(b_pick && b_grant[i])) begin
          b_epoch_q[i] <= b_epoch_q[i] + 1'b1;
        end
      end
    end
  end

  assign hst_wlat_valid  = wlat_valid_q;
  assign hst_wlat_cycles = wlat_cycles_q;

endmodule
