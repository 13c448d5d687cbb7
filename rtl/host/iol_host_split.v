// Host burst acceptance and line split

module iol_host_split (
    clk,
    rst_n,
    hst_open,
    s_axi_awaddr,
    s_axi_awlen,
    s_axi_awsize,
    s_axi_awburst,
    s_axi_awvalid,
    s_axi_awready,
    s_axi_araddr,
    s_axi_arlen,
    s_axi_arsize,
    s_axi_arburst,
    s_axi_arvalid,
    s_axi_arready,
    hst_rd_free_valid,
    hst_rd_free_idx,
    hst_wr_free_valid,
    hst_wr_free_idx,
    hst_ar_acc,
    hst_aw_acc,
    hst_rline_busy,
    hst_wline_busy,
    hst_lop_valid,
    hst_lop_write,
    hst_lop_addr,
    hst_lop_buf,
    hst_lop_burst,
    hst_info_valid,
    hst_info_write,
    hst_info_idx,
    hst_info_resp,
    hst_info_beat,
    hst_info_len,
    hst_info_kmask,
    hst_info_nlines,
    hst_walloc_seq,
    hst_split_err_valid,
    hst_split_err_code,
    hst_split_err_info
);

  parameter LOGICAL_FRAMES = 472446402;

  `include "iol_defs.vh"

  localparam BURST_IDX_W = 6;
  localparam RLINES = 128;
  localparam WLINES = 64;
  localparam LADDR_W = LFN_W + LINE_W;
  localparam LINE_LSB = 6;
  localparam STAMP_W = 9;
  localparam WSEQ_W = 9;
  localparam QUEUE_DEPTH = 64;
  localparam NLINES_W = 9;
  localparam QENT_W = STAMP_W + BURST_IDX_W;
  localparam BURSTS = 64;
  localparam PARAM_W = HOST_ADDR_W + 8 + 3 + 2;
  localparam [LFN_W:0] LF_LIMIT = LOGICAL_FRAMES;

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
  input [HOST_ADDR_W-1:0] s_axi_awaddr;
  input [7:0] s_axi_awlen;
  input [2:0] s_axi_awsize;
  input [1:0] s_axi_awburst;
  input s_axi_awvalid;
  output s_axi_awready;
  input [HOST_ADDR_W-1:0] s_axi_araddr;
  input [7:0] s_axi_arlen;
  input [2:0] s_axi_arsize;
  input [1:0] s_axi_arburst;
  input s_axi_arvalid;
  output s_axi_arready;
  input hst_rd_free_valid;
  input [BURST_IDX_W-1:0] hst_rd_free_idx;
  input hst_wr_free_valid;
  input [BURST_IDX_W-1:0] hst_wr_free_idx;
  output hst_ar_acc;
  output hst_aw_acc;
  input [RLINES-1:0] hst_rline_busy;
  input [WLINES-1:0] hst_wline_busy;
  output hst_lop_valid;
  output hst_lop_write;
  output [LADDR_W-1:0] hst_lop_addr;
  output [RTAG_W-1:0] hst_lop_buf;
  output [BURST_IDX_W-1:0] hst_lop_burst;
  output hst_info_valid;
  output hst_info_write;
  output [BURST_IDX_W-1:0] hst_info_idx;
  output [1:0] hst_info_resp;
  output hst_info_beat;
  output [7:0] hst_info_len;
  output [7:0] hst_info_kmask;
  output [NLINES_W-1:0] hst_info_nlines;
  output [WSEQ_W-1:0] hst_walloc_seq;
  output hst_split_err_valid;
  output [ERR_CODE_W-1:0] hst_split_err_code;
  output [ERR_INFO_W-1:0] hst_split_err_info;

  // Acceptance
  wire ar_acc = s_axi_arvalid && s_axi_arready;
  wire aw_acc = s_axi_awvalid && s_axi_awready;

  assign s_axi_arready = hst_open && hst_rd_free_valid;
  assign s_axi_awready = hst_open && hst_wr_free_valid;
  assign hst_ar_acc = ar_acc;
  assign hst_aw_acc = aw_acc;

  reg [STAMP_W-1:0] stamp_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_q <= {STAMP_W{1'b0}};
    end else if (ar_acc || aw_acc) begin
      stamp_q <= stamp_q + 1'b1;
    end
  end

  // Burst fields by burst index
  reg [PARAM_W-1:0] ar_param_q[0:BURSTS-1];
  reg [PARAM_W-1:0] aw_param_q[0:BURSTS-1];

  always @(posedge clk) begin
    if (ar_acc) begin
      ar_param_q[hst_rd_free_idx] <= {s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst};
    end
    if (aw_acc) begin
      aw_param_q[hst_wr_free_idx] <= {s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst};
    end
  end

  // Pending burst queues, index and stamp only
  wire [QENT_W-1:0] ar_entry = {stamp_q, hst_rd_free_idx};
  wire [QENT_W-1:0] aw_entry = {stamp_q, hst_wr_free_idx};
  wire rq_in_ready;
  wire rq_out_valid;
  wire rq_out_ready;
  wire [QENT_W-1:0] rq_out_data;
  wire wq_in_ready;
  wire wq_out_valid;
  wire wq_out_ready;
  wire [QENT_W-1:0] wq_out_data;
  wire rq_push;
  wire wq_push;
  wire [6:0] rq_count;
  wire [6:0] wq_count;

  iol_fifo #(
      .WIDTH(QENT_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_rq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rq_push),
      .in_ready (rq_in_ready),
      .in_data  (ar_entry),
      .out_valid(rq_out_valid),
      .out_ready(rq_out_ready),
      .out_data (rq_out_data),
      .count    (rq_count)
  );

  iol_fifo #(
      .WIDTH(QENT_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_wq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wq_push),
      .in_ready (wq_in_ready),
      .in_data  (aw_entry),
      .out_valid(wq_out_valid),
      .out_ready(wq_out_ready),
      .out_data (wq_out_data),
      .count    (wq_count)
  );

  // Older queue head, the read first on equal stamps because those are unordered
  wire [STAMP_W-1:0] rq_stamp = rq_out_data[QENT_W-1-:STAMP_W];
  wire [STAMP_W-1:0] wq_stamp = wq_out_data[QENT_W-1-:STAMP_W];
  wire [STAMP_W-1:0] stamp_diff = rq_stamp - wq_stamp;
  wire head_read = rq_out_valid && (!wq_out_valid || stamp_diff[STAMP_W-1] ||
                                    (stamp_diff == {STAMP_W{1'b0}}));
  wire head_valid = rq_out_valid || wq_out_valid;
  wire [BURST_IDX_W-1:0] head_idx = head_read ? rq_out_data[BURST_IDX_W-1:0] :
      wq_out_data[BURST_IDX_W-1:0];
  wire [PARAM_W-1:0] head_data = head_read ? ar_param_q[head_idx] : aw_param_q[head_idx];

  // Current burst
  reg cur_valid_q;
  reg cur_write_q;
  reg [BURST_IDX_W-1:0] cur_idx_q;
  reg [HOST_ADDR_W-1:0] cur_addr_q;
  reg [7:0] cur_len_q;
  reg [2:0] cur_size_q;
  reg [1:0] cur_burst_q;
  reg [1:0] cur_phase_q;
  reg [7:0] cur_k_q;
  reg [LADDR_W-1:0] cur_line_q;
  reg last_bad_q;

  wire cur_done;
  wire cur_free = !cur_valid_q || cur_done;
  wire queues_empty = !rq_out_valid && !wq_out_valid;

  // A new burst skips the queue when the splitter is free and nothing waits
  wire bypass_ar = ar_acc && cur_free && queues_empty;
  wire bypass_aw = aw_acc && cur_free && queues_empty && !ar_acc;
  wire load_head = cur_free && head_valid;

  assign rq_push = ar_acc && !bypass_ar;
  assign wq_push = aw_acc && !bypass_aw;
  assign rq_out_ready = load_head && head_read;
  assign wq_out_ready = load_head && !head_read;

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

  always @(posedge clk) begin
    last_bad_q <= last_bad;
  end

  wire decide = cur_valid_q && (((cur_phase_q == PHASE_CHECK) && !need_full) ||
                                (cur_phase_q == PHASE_WAIT));
  wire range_bad = range_first || ((cur_phase_q == PHASE_WAIT) && last_bad_q);
  wire [1:0] decide_resp = range_bad ? RESP_DECERR : (slv_bad ? RESP_SLVERR : RESP_OKAY);
  wire decide_err = decide && (decide_resp != RESP_OKAY);

  // Lines of the burst
  wire [NLINES_W-1:0] incr_lines = (({1'b0, cur_len_q} + {8'd0, cur_addr_q[5]}) >> 1) + 1'b1;
  wire [NLINES_W-1:0] wrap_lines = {2'b00, cur_len_q[7:1]} + 1'b1;
  wire [NLINES_W-1:0] nlines = is_wrap ? wrap_lines : incr_lines;
  wire [7:0] kmask = is_wrap ? {1'b0, cur_len_q[7:1]} : 8'hff;
  wire [LADDR_W-1:0] line_mask = is_wrap ? {{(LADDR_W - 3) {1'b0}}, cur_len_q[3:1]} :
      {LADDR_W{1'b1}};

  // Buffer line allocation in acceptance order
  reg [7:0] ralloc_q;
  reg [WSEQ_W-1:0] walloc_q;
  wire buf_free = cur_write_q ? !hst_wline_busy[walloc_q[5:0]] : !hst_rline_busy[ralloc_q[6:0]];
  wire in_emit = (cur_phase_q == PHASE_EMIT) || (decide && (decide_resp == RESP_OKAY));
  wire emit = cur_valid_q && in_emit && buf_free;
  wire last_op = ({1'b0, cur_k_q} == (nlines - 1'b1));

  assign cur_done = decide_err || (emit && last_op);

  // Next line address, wrapping inside a WRAP region
  wire [LADDR_W-1:0] next_line = (cur_line_q & ~line_mask) | ((cur_line_q + 1'b1) & line_mask);

  // Load and advance
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q <= 1'b0;
      cur_write_q <= 1'b0;
      cur_idx_q   <= {BURST_IDX_W{1'b0}};
      cur_phase_q <= PHASE_CHECK;
      cur_k_q     <= 8'd0;
      ralloc_q    <= 8'd0;
      walloc_q    <= {WSEQ_W{1'b0}};
    end else begin
      if (emit) begin
        if (cur_write_q) begin
          walloc_q <= walloc_q + 1'b1;
        end else begin
          ralloc_q <= ralloc_q + 1'b1;
        end
      end
      if (cur_free) begin
        cur_phase_q <= PHASE_CHECK;
        cur_k_q <= 8'd0;
        if (bypass_ar) begin
          cur_valid_q <= 1'b1;
          cur_write_q <= 1'b0;
          cur_idx_q   <= hst_rd_free_idx;
        end else if (bypass_aw) begin
          cur_valid_q <= 1'b1;
          cur_write_q <= 1'b1;
          cur_idx_q   <= hst_wr_free_idx;
        end else if (load_head) begin
          cur_valid_q <= 1'b1;
          cur_write_q <= !head_read;
          cur_idx_q   <= head_idx;
        end else begin
          cur_valid_q <= 1'b0;
        end
      end else begin
        if ((cur_phase_q == PHASE_CHECK) && need_full) begin
          cur_phase_q <= PHASE_WAIT;
        end else if (decide) begin
          cur_phase_q <= PHASE_EMIT;
        end
        if (emit) begin
          cur_k_q <= cur_k_q + 1'b1;
        end
      end
    end
  end

  // Burst fields and line address
  always @(posedge clk) begin
    if (cur_free) begin
      if (bypass_ar) begin
        cur_addr_q  <= s_axi_araddr;
        cur_len_q   <= s_axi_arlen;
        cur_size_q  <= s_axi_arsize;
        cur_burst_q <= s_axi_arburst;
        cur_line_q  <= s_axi_araddr[LINE_LSB+:LADDR_W];
      end else if (bypass_aw) begin
        cur_addr_q  <= s_axi_awaddr;
        cur_len_q   <= s_axi_awlen;
        cur_size_q  <= s_axi_awsize;
        cur_burst_q <= s_axi_awburst;
        cur_line_q  <= s_axi_awaddr[LINE_LSB+:LADDR_W];
      end else if (load_head) begin
        cur_addr_q  <= head_data[13+:HOST_ADDR_W];
        cur_len_q   <= head_data[5+:8];
        cur_size_q  <= head_data[2+:3];
        cur_burst_q <= head_data[1:0];
        cur_line_q  <= head_data[13+LINE_LSB+:LADDR_W];
      end
    end else if (emit) begin
      cur_line_q <= next_line;
    end
  end

  // Line operations
  assign hst_lop_valid = emit;
  assign hst_lop_write = cur_write_q;
  assign hst_lop_addr = cur_line_q;
  assign hst_lop_buf = cur_write_q ? {1'b0, walloc_q[5:0]} : ralloc_q[6:0];
  assign hst_lop_burst = cur_idx_q;
  assign hst_walloc_seq = walloc_q;

  // Burst decision to the response side
  assign hst_info_valid = decide;
  assign hst_info_write = cur_write_q;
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

  // Queue room is implied by the free burst indices
  wire unused_split = &{
    1'b0,
    rq_in_ready,
    wq_in_ready,
    rq_count,
    wq_count,
    frame_beat_end[6:0],
    last_addr[LFN_LSB-1:0]
  };

endmodule
