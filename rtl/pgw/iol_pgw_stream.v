// Page writer program stream

module iol_pgw_stream (
    clk,
    rst_n,
    reg_base_cache,
    reg_base_staging,
    reg_base_poison,
    // descriptors to prefetch
    prime_valid,
    prime_desc,
    take_valid,
    take_desc,
    flush_done,
    // pull from the scheduler
    pull_valid,
    pull_desc,
    pull_ready,
    // program data
    wd_valid,
    wd_ready,
    wd_data,
    wd_last,
    // frame records
    rec_wr_en,
    rec_wr_addr,
    rec_wr_data,
    pois_wr_en,
    pois_wr_addr,
    pois_wr_data,
    // staging reads
    st_dmq_valid,
    st_dmq_ready,
    st_dmq_addr,
    st_dmq_len,
    st_dmq_tag,
    st_dmr_valid,
    st_dmr_data,
    st_dmr_tag
);

  parameter DESC_W = 4;

  `include "iol_defs.vh"
  `include "iol_nand.vh"
  `include "iol_functions.vh"

  localparam BASE_W = DRAM_ADDR_W - 12;
  localparam REC_ADDR_W = DESC_W + FRAME_IDX_W;
  localparam NUM_RECS = 1 << REC_ADDR_W;
  localparam REC_W = 2 + SP0_LFN_W + SEQ_W + LINE_MASK_W + FRAME_ID_W;
  localparam POIS_REC_W = 1 + POISON_W;
  localparam BEAT_IDX_W = 7;
  localparam STEP_W = BEAT_IDX_W + 1;
  localparam MAX_RUN = 8;
  localparam RUN_W = 4;
  localparam OUT_DEPTH = 4;
  localparam OUT_COUNT_W = 3;
  localparam PENDING_W = 9;
  localparam [31:0] CRC_INIT = 32'hFFFF_FFFF;

  // Three frame buffers keep the channel busy while the next frame is read from DRAM
  localparam NUM_BUFS = 3;
  localparam BUF_W = 2;
  localparam integer LAST_BUF_INT = NUM_BUFS - 1;
  localparam integer LAST_FRAME_INT = FRAMES_PER_PAIR - 1;
  localparam [BUF_W-1:0] LAST_BUF = LAST_BUF_INT[BUF_W-1:0];
  localparam [BUF_W-1:0] PMAP_TAG = {BUF_W{1'b1}};
  localparam [STEP_W-1:0] SPARE_STEPS = 2;
  localparam [STEP_W-1:0] LAST_STEP = PACKET_BEATS[STEP_W-1:0];
  localparam [FRAME_IDX_W-1:0] LAST_FRAME = LAST_FRAME_INT[FRAME_IDX_W-1:0];

  // Buffer states
  localparam [1:0] BUF_FREE = 2'd0;
  localparam [1:0] BUF_FILL = 2'd1;
  localparam [1:0] BUF_READY = 2'd2;

  // Fetch states
  localparam [1:0] FE_IDLE = 2'd0;
  localparam [1:0] FE_RECORD = 2'd1;
  localparam [1:0] FE_ISSUE = 2'd2;
  localparam [1:0] FE_NEXT = 2'd3;

  input clk;
  input rst_n;
  input [BASE_W-1:0] reg_base_cache;
  input [BASE_W-1:0] reg_base_staging;
  input [BASE_W-1:0] reg_base_poison;

  input prime_valid;
  input [DESC_W-1:0] prime_desc;
  output take_valid;
  output [DESC_W-1:0] take_desc;
  output flush_done;

  input pull_valid;
  input [DESC_W-1:0] pull_desc;
  output pull_ready;

  output wd_valid;
  input wd_ready;
  output [DATA_W-1:0] wd_data;
  output wd_last;

  input rec_wr_en;
  input [REC_ADDR_W-1:0] rec_wr_addr;
  input [REC_W-1:0] rec_wr_data;
  input pois_wr_en;
  input [REC_ADDR_W-1:0] pois_wr_addr;
  input [POIS_REC_W-1:0] pois_wr_data;

  output st_dmq_valid;
  input st_dmq_ready;
  output [DRAM_ADDR_W-1:0] st_dmq_addr;
  output [DLEN_W-1:0] st_dmq_len;
  output [TAG_W-1:0] st_dmq_tag;
  input st_dmr_valid;
  input [DATA_W-1:0] st_dmr_data;
  input [TAG_W-1:0] st_dmr_tag;

  integer b;
  integer g_idx;

  function [BUF_W-1:0] next_buf;
    input [BUF_W-1:0] index;
    begin
      next_buf = (index == LAST_BUF) ? {BUF_W{1'b0}} : index + 1'b1;
    end
  endfunction

  // Frame records
  reg rec_rd_en;
  wire [REC_W-1:0] rec_rd_data;
  wire [POIS_REC_W-1:0] pois_rd_data;
  reg [DESC_W-1:0] desc_q;
  reg [FRAME_IDX_W-1:0] frame_q;

  iol_ram_1r1w #(
      .DEPTH(NUM_RECS),
      .WIDTH(REC_W)
  ) u_records (
      .clk(clk),
      .rd_en(rec_rd_en),
      .rd_addr({desc_q, frame_q}),
      .rd_data(rec_rd_data),
      .wr_en(rec_wr_en),
      .wr_addr(rec_wr_addr),
      .wr_data(rec_wr_data)
  );

  iol_ram_1r1w #(
      .DEPTH(NUM_RECS),
      .WIDTH(POIS_REC_W)
  ) u_poison (
      .clk(clk),
      .rd_en(rec_rd_en),
      .rd_addr({desc_q, frame_q}),
      .rd_data(pois_rd_data),
      .wr_en(pois_wr_en),
      .wr_addr(pois_wr_addr),
      .wr_data(pois_wr_data)
  );

  // Frame buffers with their spare fields
  reg [1:0] buf_state_q[0:NUM_BUFS-1];
  reg [DESC_W-1:0] buf_desc_q[0:NUM_BUFS-1];
  reg [FRAME_IDX_W-1:0] buf_frame_q[0:NUM_BUFS-1];
  reg buf_empty_q[0:NUM_BUFS-1];
  reg [SP0_LFN_W-1:0] buf_lfn_q[0:NUM_BUFS-1];
  reg [SEQ_W-1:0] buf_seq_q[0:NUM_BUFS-1];
  reg [POISON_W-1:0] buf_poison_q[0:NUM_BUFS-1];
  reg [CRC_W-1:0] buf_crc_q[0:NUM_BUFS-1];
  reg [LINE_MASK_W-1:0] buf_vmask_q[0:NUM_BUFS-1];
  reg buf_zero_q[0:NUM_BUFS-1];
  reg [BEATS_PER_FRAME-1:0] buf_present_q[0:NUM_BUFS-1];
  reg [NUM_BUFS-1:0] buf_map_wait_q;
  reg [RUN_W-1:0] run_beat_q[0:NUM_BUFS-1][0:LINES_PER_FRAME-1];

  // Fetch side: walk the frame's lines in runs from one source
  reg [1:0] fetch_state_q;
  reg [BUF_W-1:0] fetch_buf_q;
  reg [LINE_W:0] line_q;
  reg [LINE_MASK_W-1:0] fvmask_q;
  reg fzero_q;
  reg [FRAME_ID_W-1:0] fframe_q;
  reg pmap_pending_q;
  wire fetch_free = buf_state_q[fetch_buf_q] == BUF_FREE;

  // A pull that finds the stream empty starts its own page pair; otherwise the
  // page writer's guess is prefetched
  wire fetch_open;
  wire pull_start;
  reg flush_q;
  wire flush_end;
  assign take_valid = fetch_open && (pull_start || prime_valid);
  assign take_desc  = pull_start ? pull_desc : prime_desc;

  wire rec_empty = rec_rd_data[REC_W-1];
  wire rec_poisoned = rec_rd_data[REC_W-2];
  wire [LINE_MASK_W-1:0] rec_vmask = rec_rd_data[FRAME_ID_W+:LINE_MASK_W];
  wire rec_map_read = !rec_empty && rec_poisoned && (rec_vmask != {LINE_MASK_W{1'b0}});
  wire [LINE_W-1:0] line = line_q[LINE_W-1:0];
  wire [LINE_MASK_W-1:0] window = fvmask_q >> line;
  wire run_cached = window[0];

  // Length of the run of equal valid bits, at most eight lines
  reg [RUN_W-1:0] run_len;
  reg run_open;
  integer r;
  wire [LINE_W:0] lines_left = LINES_PER_FRAME[LINE_W:0] - {1'b0, line};
  always @(*) begin
    run_len  = {RUN_W{1'b0}};
    run_open = 1'b1;
    for (r = 0; r < MAX_RUN; r = r + 1) begin
      if (run_open && (window[r] == run_cached) && (r[LINE_W:0] < lines_left)) begin
        run_len = run_len + 1'b1;
      end else begin
        run_open = 1'b0;
      end
    end
  end

  wire run_skip = !run_cached && fzero_q;
  wire [DRAM_ADDR_W-1:0] cache_frame = {
    reg_base_cache + {{(BASE_W - FRAME_ID_W) {1'b0}}, fframe_q}, 12'd0
  };
  wire [DRAM_ADDR_W-1:0] staging_frame = {
    reg_base_staging + {{(BASE_W - DESC_W - FRAME_IDX_W) {1'b0}}, desc_q, frame_q}, 12'd0
  };
  wire [DRAM_ADDR_W-1:0] run_base = run_cached ? cache_frame : staging_frame;
  wire walking = (fetch_state_q == FE_ISSUE) && !line_q[LINE_W];

  // A frame with poisoned beats first reads its poison map entry, one beat holding two frames
  wire [DRAM_ADDR_W-1:0] pmap_addr = {reg_base_poison, 12'd0} +
      {{(DRAM_ADDR_W - FRAME_ID_W - 4) {1'b0}}, fframe_q[FRAME_ID_W-1:1], 5'd0};
  wire [TAG_W-1:0] pmap_tag = {
    PMAP_TAG, {(TAG_W - 2 * BUF_W - 1) {1'b0}}, fframe_q[0], fetch_buf_q
  };
  wire [RUN_W:0] run_beats = {run_len, 1'b0};

  assign st_dmq_valid = walking && (pmap_pending_q || !run_skip);
  assign st_dmq_addr = pmap_pending_q ? pmap_addr : run_base | {{(DRAM_ADDR_W - 12) {1'b0}}, line, 6'd0};
  assign st_dmq_len = pmap_pending_q ? {DLEN_W{1'b0}} : run_beats[DLEN_W-1:0] - 1'b1;
  assign st_dmq_tag = pmap_pending_q ? pmap_tag : {{(TAG_W - BUF_W - LINE_W) {1'b0}}, fetch_buf_q, line};
  wire run_step = walking && !pmap_pending_q && (run_skip || st_dmq_ready);
  wire issue_beats_valid = st_dmq_valid && st_dmq_ready;

  always @(*) begin
    rec_rd_en = (fetch_state_q == FE_NEXT) && fetch_free;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_state_q <= FE_IDLE;
      fetch_buf_q <= {BUF_W{1'b0}};
      line_q <= {(LINE_W + 1) {1'b0}};
      desc_q <= {DESC_W{1'b0}};
      frame_q <= {FRAME_IDX_W{1'b0}};
      fvmask_q <= {LINE_MASK_W{1'b0}};
      fzero_q <= 1'b0;
      fframe_q <= {FRAME_ID_W{1'b0}};
      pmap_pending_q <= 1'b0;
    end else begin
      if (walking && pmap_pending_q && st_dmq_ready) begin
        pmap_pending_q <= 1'b0;
      end
      case (fetch_state_q)
        FE_IDLE: begin
          if (take_valid) begin
            fetch_state_q <= FE_NEXT;
            desc_q <= take_desc;
            frame_q <= {FRAME_IDX_W{1'b0}};
          end
        end
        FE_NEXT: begin
          if (flush_q) begin
            fetch_state_q <= FE_IDLE;
          end else if (fetch_free) begin
            fetch_state_q <= FE_RECORD;
          end
        end
        FE_RECORD: begin
          line_q <= {(LINE_W + 1) {1'b0}};
          fvmask_q <= rec_empty ? {LINE_MASK_W{1'b0}} : rec_rd_data[FRAME_ID_W+:LINE_MASK_W];
          fzero_q <= rec_empty || pois_rd_data[POIS_REC_W-1];
          fframe_q <= rec_rd_data[FRAME_ID_W-1:0];
          pmap_pending_q <= rec_map_read;
          fetch_state_q <= FE_ISSUE;
        end
        FE_ISSUE: begin
          if (run_step) begin
            line_q <= line_q + {{(LINE_W + 1 - RUN_W) {1'b0}}, run_len};
          end
          if (line_q[LINE_W]) begin
            fetch_buf_q <= next_buf(fetch_buf_q);
            frame_q <= frame_q + 1'b1;
            fetch_state_q <= (frame_q == LAST_FRAME) ? FE_IDLE : FE_NEXT;
          end else if (flush_q && !(st_dmq_valid && !st_dmq_ready)) begin
            fetch_state_q <= FE_IDLE;
          end
        end
        default: fetch_state_q <= FE_IDLE;
      endcase
      if (flush_end) begin
        fetch_buf_q <= {BUF_W{1'b0}};
        pmap_pending_q <= 1'b0;
      end
    end
  end

  // Register the DRAM read return
  reg dmr_valid_q;
  reg [DATA_W-1:0] dmr_data_q;
  reg [TAG_W-1:0] dmr_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dmr_valid_q <= 1'b0;
      dmr_tag_q   <= {TAG_W{1'b0}};
    end else begin
      dmr_valid_q <= st_dmr_valid;
      if (st_dmr_valid) begin
        dmr_tag_q <= st_dmr_tag;
      end
    end
  end

  always @(posedge clk) begin
    if (st_dmr_valid) begin
      dmr_data_q <= st_dmr_data;
    end
  end

  // Buffer writes from staging and cache reads
  wire ret_map = dmr_tag_q[LINE_W+:BUF_W] == PMAP_TAG;
  wire [BUF_W-1:0] ret_map_buf = dmr_tag_q[BUF_W-1:0];
  wire ret_map_half = dmr_tag_q[BUF_W];
  wire ret_data = dmr_valid_q && !ret_map;
  wire [BUF_W-1:0] ret_buf = dmr_tag_q[LINE_W+:BUF_W];
  wire [LINE_W-1:0] ret_line = dmr_tag_q[LINE_W-1:0];
  wire [RUN_W-1:0] ret_beat = run_beat_q[ret_buf][ret_line];
  wire [BEAT_IDX_W-1:0] ret_index = {ret_line, 1'b0} + {{(BEAT_IDX_W - RUN_W) {1'b0}}, ret_beat};

  // Spare beats of a buffered frame
  function [DATA_W-1:0] spare0;
    input empty;
    input [SP0_LFN_W-1:0] lfn;
    input [SEQ_W-1:0] seq;
    begin
      spare0 = {DATA_W{1'b0}};
      spare0[SP0_LFN_LSB+:SP0_LFN_W] = empty ? {SP0_LFN_W{1'b1}} : lfn;
      spare0[SP0_SEQ_LSB+:SEQ_W] = seq;
      spare0[SP0_TYPE_LSB+:SP0_TYPE_W] = empty ? PTYPE_EMPTY : PTYPE_DATA;
    end
  endfunction

  function [DATA_W-1:0] spare1;
    input [POISON_W-1:0] poison;
    input [CRC_W-1:0] crc;
    begin
      spare1 = {DATA_W{1'b0}};
      spare1[SP1_POISON_LSB+:POISON_W] = poison;
      spare1[SP1_CRC_LSB+:CRC_W] = crc;
    end
  endfunction

  // Lines that were never read are zero
  function zero_line;
    input [LINE_MASK_W-1:0] vmask;
    input zero;
    input [LINE_W-1:0] line_index;
    begin
      zero_line = zero && !vmask[line_index];
    end
  endfunction

  // CRC walker: follows the fill in transfer order, so a frame is ready as soon as
  // its last beat lands
  reg [BUF_W-1:0] crc_buf_q;
  reg [STEP_W-1:0] crc_step_q;
  reg [CRC_W-1:0] crc_q;
  reg crc_rd_q;
  reg crc_zero_q;

  wire crc_filling = buf_state_q[crc_buf_q] == BUF_FILL;
  wire [BEAT_IDX_W-1:0] crc_beat_index = crc_step_q[BEAT_IDX_W-1:0] - SPARE_STEPS[BEAT_IDX_W-1:0];
  wire crc_beat_zero = zero_line(
      buf_vmask_q[crc_buf_q], buf_zero_q[crc_buf_q], crc_beat_index[BEAT_IDX_W-1:1]
  );
  wire crc_beat_here = buf_present_q[crc_buf_q][crc_beat_index] || crc_beat_zero;
  wire crc_spare_step = crc_filling && (crc_step_q < SPARE_STEPS) && !buf_map_wait_q[crc_buf_q];
  wire crc_data_step = crc_filling && (crc_step_q >= SPARE_STEPS) && (crc_step_q < LAST_STEP) &&
      crc_beat_here;
  wire crc_finish = crc_filling && (crc_step_q == LAST_STEP) && crc_rd_q;

  // Buffer RAM ports
  wire [DATA_W-1:0] buf_rd_data[0:NUM_BUFS-1];
  reg [NUM_BUFS-1:0] buf_rd_en;
  reg [BEAT_IDX_W-1:0] buf_rd_addr[0:NUM_BUFS-1];
  reg [BUF_W-1:0] emit_buf_q;
  reg [STEP_W:0] emit_rd_step_q;
  wire emit_rd_issue;
  wire [BEAT_IDX_W-1:0] emit_rd_beat = emit_rd_step_q[BEAT_IDX_W-1:0] - SPARE_STEPS[BEAT_IDX_W-1:0];

  // The walker and the emitter never work on the same buffer
  always @(*) begin
    for (b = 0; b < NUM_BUFS; b = b + 1) begin
      buf_rd_en[b]   = 1'b0;
      buf_rd_addr[b] = {BEAT_IDX_W{1'b0}};
      if (crc_data_step && crc_buf_q == b[BUF_W-1:0]) begin
        buf_rd_en[b]   = 1'b1;
        buf_rd_addr[b] = crc_beat_index;
      end
      if (emit_rd_issue && emit_rd_step_q >= {1'b0, SPARE_STEPS} && emit_buf_q == b[BUF_W-1:0]) begin
        buf_rd_en[b]   = 1'b1;
        buf_rd_addr[b] = emit_rd_beat;
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < NUM_BUFS; g = g + 1) begin : g_buf
      iol_ram_1r1w #(
          .DEPTH(BEATS_PER_FRAME),
          .WIDTH(DATA_W)
      ) u_buf (
          .clk(clk),
          .rd_en(buf_rd_en[g]),
          .rd_addr(buf_rd_addr[g]),
          .rd_data(buf_rd_data[g]),
          .wr_en(ret_data && ret_buf == g),
          .wr_addr(ret_index),
          .wr_data(dmr_data_q)
      );
    end
  endgenerate

  // CRC over the spare beats and then the data, in transfer order
  reg  [ CRC_W-1:0] crc_in;
  reg  [DATA_W-1:0] crc_beat;
  wire [ CRC_W-1:0] crc_next;

  always @(*) begin
    crc_in   = crc_q;
    crc_beat = {DATA_W{1'b0}};
    if (crc_rd_q) begin
      crc_beat = crc_zero_q ? {DATA_W{1'b0}} : buf_rd_data[crc_buf_q];
    end else if (crc_spare_step && crc_step_q == 0) begin
      crc_in   = CRC_INIT;
      crc_beat = spare0(buf_empty_q[crc_buf_q], buf_lfn_q[crc_buf_q], buf_seq_q[crc_buf_q]);
    end else if (crc_spare_step) begin
      crc_beat = spare1(buf_poison_q[crc_buf_q], {CRC_W{1'b0}});
    end
  end

  iol_crc32c_256 u_crc (
      .crc_in(crc_in),
      .data(crc_beat),
      .crc_out(crc_next)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_buf_q <= {BUF_W{1'b0}};
      crc_step_q <= {STEP_W{1'b0}};
      crc_q <= CRC_INIT;
      crc_rd_q <= 1'b0;
      crc_zero_q <= 1'b0;
    end else begin
      crc_rd_q   <= crc_data_step;
      crc_zero_q <= crc_beat_zero;
      if (crc_rd_q || crc_spare_step) begin
        crc_q <= crc_next;
      end
      if (crc_spare_step || crc_data_step) begin
        crc_step_q <= crc_step_q + 1'b1;
      end
      if (crc_finish) begin
        crc_step_q <= {STEP_W{1'b0}};
        crc_buf_q  <= next_buf(crc_buf_q);
      end
      if (flush_end) begin
        crc_step_q <= {STEP_W{1'b0}};
        crc_buf_q  <= {BUF_W{1'b0}};
        crc_rd_q   <= 1'b0;
      end
    end
  end

  // Emit spare beats and data through a small queue once the page pair is pulled
  wire out_in_valid;
  wire out_in_ready;
  wire [OUT_COUNT_W-1:0] out_count;
  reg [DATA_W:0] out_in_data;
  reg emit_go_q;
  reg emit_active_q;
  reg [STEP_W:0] emit_step_q;
  reg emit_rd_q;
  reg emit_spare_q;
  reg emit_zero_q;
  reg [DATA_W-1:0] emit_spare_data_q;

  iol_fifo #(
      .WIDTH(DATA_W + 1),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(out_in_valid),
      .in_ready(out_in_ready),
      .in_data(out_in_data),
      .out_valid(wd_valid),
      .out_ready(wd_ready),
      .out_data({wd_data, wd_last}),
      .count(out_count)
  );

  // The head buffer opens a page pair, which streams once the scheduler pulls it.
  // A pull for another page pair than the one prefetched drops the prefetch: the
  // fetch stops, the reads in flight land, and the buffers start over empty.
  wire head_ready = buf_state_q[emit_buf_q] == BUF_READY;
  wire head_busy = buf_state_q[emit_buf_q] != BUF_FREE;
  wire head_match = head_busy ? buf_desc_q[emit_buf_q] == pull_desc :
      (fetch_state_q != FE_IDLE) && (desc_q == pull_desc);
  wire stream_empty = !head_busy && (fetch_state_q == FE_IDLE);
  assign pull_start = pull_valid && !emit_go_q && !flush_q && stream_empty;
  assign fetch_open = (fetch_state_q == FE_IDLE) && !flush_q;
  wire flush_start = pull_valid && !emit_go_q && !flush_q && !stream_empty && !head_match;
  assign pull_ready = head_ready && (buf_frame_q[emit_buf_q] == {FRAME_IDX_W{1'b0}}) &&
      head_match && !emit_go_q && !flush_q;
  wire pull_take = pull_valid && pull_ready;

  wire emit_room = out_count < (OUT_DEPTH[OUT_COUNT_W-1:0] - 3'd1 - {2'd0, emit_rd_q});
  assign emit_rd_issue = emit_active_q && emit_room && (emit_rd_step_q < {1'b0, LAST_STEP});
  wire emit_spare = emit_rd_issue && (emit_rd_step_q < {1'b0, SPARE_STEPS});
  wire [DATA_W-1:0] spare_beat = (emit_rd_step_q == 0) ? spare0(
      buf_empty_q[emit_buf_q], buf_lfn_q[emit_buf_q], buf_seq_q[emit_buf_q]
  ) : spare1(
      buf_poison_q[emit_buf_q], buf_crc_q[emit_buf_q]
  );
  wire emit_last = emit_rd_q && (emit_step_q == PACKET_BEATS - 1);
  wire emit_pair_end = emit_last && (buf_frame_q[emit_buf_q] == LAST_FRAME);

  // Spare beats need no RAM read; they enter the queue from a register
  always @(*) begin
    if (emit_spare_q) begin
      out_in_data = {emit_spare_data_q, 1'b0};
    end else begin
      out_in_data = {
        emit_zero_q ? {DATA_W{1'b0}} : buf_rd_data[emit_buf_q], emit_step_q == PACKET_BEATS - 1
      };
    end
  end

  assign out_in_valid = emit_rd_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_go_q <= 1'b0;
      emit_buf_q <= {BUF_W{1'b0}};
      emit_active_q <= 1'b0;
      emit_step_q <= {(STEP_W + 1) {1'b0}};
      emit_rd_step_q <= {(STEP_W + 1) {1'b0}};
      emit_rd_q <= 1'b0;
      emit_spare_q <= 1'b0;
      emit_zero_q <= 1'b0;
    end else begin
      emit_rd_q <= emit_rd_issue;
      emit_spare_q <= emit_spare;
      emit_zero_q <= zero_line(
          buf_vmask_q[emit_buf_q], buf_zero_q[emit_buf_q], emit_rd_beat[BEAT_IDX_W-1:1]
      );
      if (pull_take) begin
        emit_go_q <= 1'b1;
      end else if (emit_pair_end) begin
        emit_go_q <= 1'b0;
      end
      if (!emit_active_q && emit_go_q && head_ready && !emit_rd_q) begin
        emit_active_q <= 1'b1;
        emit_rd_step_q <= {(STEP_W + 1) {1'b0}};
        emit_step_q <= {(STEP_W + 1) {1'b0}};
      end else begin
        if (emit_rd_issue) begin
          emit_rd_step_q <= emit_rd_step_q + 1'b1;
        end
        if (emit_rd_q) begin
          emit_step_q <= emit_step_q + 1'b1;
        end
        if (emit_last) begin
          emit_active_q <= 1'b0;
          emit_buf_q <= next_buf(emit_buf_q);
        end
      end
      if (flush_end) begin
        emit_buf_q <= {BUF_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    emit_spare_data_q <= spare_beat;
  end

  // The room check keeps the queue from overflowing
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_out = &{1'b0, out_in_ready};
  /* verilator lint_on UNUSEDSIGNAL */

  // Reads in flight, so that a flush waits for every beat to land
  reg [PENDING_W-1:0] pending_q;
  wire [PENDING_W-1:0] issue_count = pmap_pending_q ? {{(PENDING_W - 1) {1'b0}}, 1'b1} :
      {{(PENDING_W - RUN_W - 1) {1'b0}}, run_beats};
  assign flush_end = flush_q && (fetch_state_q == FE_IDLE) && (pending_q == {PENDING_W{1'b0}}) &&
      !issue_beats_valid;
  assign flush_done = flush_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q   <= 1'b0;
      pending_q <= {PENDING_W{1'b0}};
    end else begin
      pending_q <= pending_q + (issue_beats_valid ? issue_count : {PENDING_W{1'b0}}) -
          {{(PENDING_W - 1) {1'b0}}, dmr_valid_q};
      if (flush_start) begin
        flush_q <= 1'b1;
      end else if (flush_end) begin
        flush_q <= 1'b0;
      end
    end
  end

  // Buffer states

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (b = 0; b < NUM_BUFS; b = b + 1) begin
        buf_state_q[b]   <= BUF_FREE;
        buf_present_q[b] <= {BEATS_PER_FRAME{1'b0}};
        buf_frame_q[b]   <= {FRAME_IDX_W{1'b0}};
        buf_desc_q[b]    <= {DESC_W{1'b0}};
        buf_empty_q[b]   <= 1'b0;
      end
      buf_map_wait_q <= {NUM_BUFS{1'b0}};
    end else begin
      if (fetch_state_q == FE_RECORD) begin
        buf_state_q[fetch_buf_q]   <= BUF_FILL;
        buf_present_q[fetch_buf_q] <= {BEATS_PER_FRAME{1'b0}};
        buf_frame_q[fetch_buf_q]   <= frame_q;
        buf_desc_q[fetch_buf_q]    <= desc_q;
        buf_empty_q[fetch_buf_q]   <= rec_empty;
        buf_map_wait_q[fetch_buf_q] <= rec_map_read;
      end
      if (ret_data) begin
        buf_present_q[ret_buf][ret_index] <= 1'b1;
      end
      if (dmr_valid_q && ret_map) begin
        buf_map_wait_q[ret_map_buf] <= 1'b0;
      end
      if (crc_finish) begin
        buf_state_q[crc_buf_q] <= BUF_READY;
      end
      if (emit_last) begin
        buf_state_q[emit_buf_q] <= BUF_FREE;
      end
      if (flush_end) begin
        for (b = 0; b < NUM_BUFS; b = b + 1) begin
          buf_state_q[b] <= BUF_FREE;
        end
        buf_map_wait_q <= {NUM_BUFS{1'b0}};
      end
    end
  end

  // Beat counters per run, restarted when the run is issued
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (b = 0; b < NUM_BUFS; b = b + 1) begin
        for (g_idx = 0; g_idx < LINES_PER_FRAME; g_idx = g_idx + 1) begin
          run_beat_q[b][g_idx] <= {RUN_W{1'b0}};
        end
      end
    end else begin
      if (ret_data) begin
        run_beat_q[ret_buf][ret_line] <= ret_beat + 1'b1;
      end
      if (issue_beats_valid && !pmap_pending_q) begin
        run_beat_q[fetch_buf_q][line] <= {RUN_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (fetch_state_q == FE_RECORD) begin
      buf_lfn_q[fetch_buf_q] <= rec_rd_data[REC_W-3-:SP0_LFN_W];
      buf_seq_q[fetch_buf_q] <= rec_rd_data[LINE_MASK_W+FRAME_ID_W+:SEQ_W];
      buf_vmask_q[fetch_buf_q] <= rec_empty ? {LINE_MASK_W{1'b0}} :
          rec_rd_data[FRAME_ID_W+:LINE_MASK_W];
      buf_zero_q[fetch_buf_q] <= rec_empty || pois_rd_data[POIS_REC_W-1];
      buf_poison_q[fetch_buf_q] <= rec_empty ? {POISON_W{1'b0}} : pois_rd_data[POISON_W-1:0];
    end
    if (dmr_valid_q && ret_map) begin
      buf_poison_q[ret_map_buf] <= buf_poison_q[ret_map_buf] |
          (beat_mask(buf_vmask_q[ret_map_buf]) &
           (ret_map_half ? dmr_data_q[DATA_W-1:POISON_W] : dmr_data_q[POISON_W-1:0]));
    end
    if (crc_finish) begin
      buf_crc_q[crc_buf_q] <= ~crc_next;
    end
  end

endmodule
