// Page writer program stream

module iol_pgw_stream (
    clk,
    rst_n,
    reg_base_cache,
    reg_base_staging,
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

  localparam BASE_W = DRAM_ADDR_W - 12;
  localparam REC_ADDR_W = DESC_W + FRAME_IDX_W;
  localparam NUM_RECS = 1 << REC_ADDR_W;
  localparam REC_W = 1 + SP0_LFN_W + SEQ_W + LINE_MASK_W + FRAME_ID_W;
  localparam POIS_REC_W = 1 + POISON_W;
  localparam BEAT_IDX_W = 7;
  localparam MAX_RUN = 8;
  localparam RUN_W = 4;
  localparam OUT_DEPTH = 4;
  localparam OUT_COUNT_W = 3;
  localparam [31:0] CRC_INIT = 32'hFFFF_FFFF;

  // Buffer states
  localparam [1:0] BUF_FREE = 2'd0;
  localparam [1:0] BUF_FILL = 2'd1;
  localparam [1:0] BUF_FULL = 2'd2;
  localparam [1:0] BUF_READY = 2'd3;

  // Fetch states
  localparam [1:0] FE_IDLE = 2'd0;
  localparam [1:0] FE_RECORD = 2'd1;
  localparam [1:0] FE_ISSUE = 2'd2;
  localparam [1:0] FE_NEXT = 2'd3;

  input clk;
  input rst_n;
  input [BASE_W-1:0] reg_base_cache;
  input [BASE_W-1:0] reg_base_staging;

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

  // Two frame buffers with their spare fields
  reg [1:0] buf_state_q[0:1];
  reg buf_empty_q[0:1];
  reg [SP0_LFN_W-1:0] buf_lfn_q[0:1];
  reg [SEQ_W-1:0] buf_seq_q[0:1];
  reg [POISON_W-1:0] buf_poison_q[0:1];
  reg [CRC_W-1:0] buf_crc_q[0:1];
  reg [LINE_MASK_W-1:0] buf_vmask_q[0:1];
  reg buf_zero_q[0:1];
  reg [BEAT_IDX_W:0] buf_issued_q[0:1];
  reg [BEAT_IDX_W:0] buf_beats_q[0:1];
  reg buf_walked_q[0:1];
  reg [RUN_W-1:0] run_beat_q[0:1][0:LINES_PER_FRAME-1];

  // Fetch side: walk the frame's lines in runs from one source
  reg [1:0] fetch_state_q;
  reg fetch_buf_q;
  reg [LINE_W:0] line_q;
  reg [LINE_MASK_W-1:0] fvmask_q;
  reg fzero_q;
  reg [FRAME_ID_W-1:0] fframe_q;
  wire fetch_free = buf_state_q[fetch_buf_q] == BUF_FREE;

  assign pull_ready = (fetch_state_q == FE_IDLE) && (buf_state_q[0] == BUF_FREE) &&
      (buf_state_q[1] == BUF_FREE);

  wire rec_empty = rec_rd_data[REC_W-1];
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

  assign st_dmq_valid = walking && !run_skip;
  assign st_dmq_addr  = run_base | {{(DRAM_ADDR_W - 12) {1'b0}}, line, 6'd0};
  wire [RUN_W:0] run_beats = {run_len, 1'b0};
  assign st_dmq_len = run_beats[DLEN_W-1:0] - 1'b1;
  assign st_dmq_tag = {1'b1, fetch_buf_q, line};
  wire run_step = walking && (run_skip || st_dmq_ready);

  always @(*) begin
    rec_rd_en = (fetch_state_q == FE_NEXT) && fetch_free;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_state_q <= FE_IDLE;
      fetch_buf_q <= 1'b0;
      line_q <= {(LINE_W + 1) {1'b0}};
      desc_q <= {DESC_W{1'b0}};
      frame_q <= {FRAME_IDX_W{1'b0}};
      fvmask_q <= {LINE_MASK_W{1'b0}};
      fzero_q <= 1'b0;
      fframe_q <= {FRAME_ID_W{1'b0}};
    end else begin
      case (fetch_state_q)
        FE_IDLE: begin
          if (pull_valid && pull_ready) begin
            fetch_state_q <= FE_NEXT;
            desc_q <= pull_desc;
            frame_q <= {FRAME_IDX_W{1'b0}};
          end
        end
        FE_NEXT: begin
          if (fetch_free) begin
            fetch_state_q <= FE_RECORD;
          end
        end
        FE_RECORD: begin
          line_q <= {(LINE_W + 1) {1'b0}};
          fvmask_q <= rec_empty ? {LINE_MASK_W{1'b0}} : rec_rd_data[FRAME_ID_W+:LINE_MASK_W];
          fzero_q <= rec_empty || pois_rd_data[POIS_REC_W-1];
          fframe_q <= rec_rd_data[FRAME_ID_W-1:0];
          fetch_state_q <= FE_ISSUE;
        end
        FE_ISSUE: begin
          if (run_step) begin
            line_q <= line_q + {{(LINE_W + 1 - RUN_W) {1'b0}}, run_len};
          end
          if (line_q[LINE_W]) begin
            fetch_buf_q <= !fetch_buf_q;
            frame_q <= frame_q + 1'b1;
            fetch_state_q <= (frame_q == {FRAME_IDX_W{1'b1}}) ? FE_IDLE : FE_NEXT;
          end
        end
        default: fetch_state_q <= FE_IDLE;
      endcase
    end
  end

  // Buffer writes from staging reads
  wire ret_buf = st_dmr_tag[LINE_W];
  wire [LINE_W-1:0] ret_line = st_dmr_tag[LINE_W-1:0];
  wire [RUN_W-1:0] ret_beat = run_beat_q[ret_buf][ret_line];
  wire [BEAT_IDX_W-1:0] ret_index = {ret_line, 1'b0} + {{(BEAT_IDX_W - RUN_W) {1'b0}}, ret_beat};

  // CRC and emit sides
  reg crc_buf_q;
  reg crc_active_q;
  reg [BEAT_IDX_W+1:0] crc_step_q;
  reg [CRC_W-1:0] crc_q;
  reg emit_buf_q;
  reg emit_active_q;
  reg [BEAT_IDX_W+1:0] emit_step_q;
  reg emit_rd_q;
  reg [BEAT_IDX_W+1:0] emit_rd_step_q;

  wire crc_data_step = crc_active_q && (crc_step_q >= 2);
  wire [BEAT_IDX_W-1:0] crc_rd_beat = crc_step_q[BEAT_IDX_W-1:0] - 7'd2;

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

  // Buffer RAM ports
  wire [DATA_W-1:0] buf_rd_data[0:1];
  reg [1:0] buf_rd_en;
  reg [BEAT_IDX_W-1:0] buf_rd_addr[0:1];
  wire emit_rd_issue;
  wire [BEAT_IDX_W-1:0] emit_rd_beat = emit_rd_step_q[BEAT_IDX_W-1:0] - 7'd2;

  always @(*) begin
    for (b = 0; b < 2; b = b + 1) begin
      buf_rd_en[b]   = 1'b0;
      buf_rd_addr[b] = {BEAT_IDX_W{1'b0}};
      if (crc_data_step && crc_buf_q == b[0]) begin
        buf_rd_en[b]   = 1'b1;
        buf_rd_addr[b] = crc_rd_beat;
      end
      if (emit_rd_issue && emit_rd_step_q >= 2 && emit_buf_q == b[0]) begin
        buf_rd_en[b]   = 1'b1;
        buf_rd_addr[b] = emit_rd_beat;
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_buf
      iol_ram_1r1w #(
          .DEPTH(BEATS_PER_FRAME),
          .WIDTH(DATA_W)
      ) u_buf (
          .clk(clk),
          .rd_en(buf_rd_en[g]),
          .rd_addr(buf_rd_addr[g]),
          .rd_data(buf_rd_data[g]),
          .wr_en(st_dmr_valid && ret_buf == g),
          .wr_addr(ret_index),
          .wr_data(st_dmr_data)
      );
    end
  endgenerate

  // Lines that were never read are zero
  function zero_line;
    input [LINE_MASK_W-1:0] vmask;
    input zero;
    input [LINE_W-1:0] line_index;
    begin
      zero_line = zero && !vmask[line_index];
    end
  endfunction

  reg crc_zero_q;
  reg emit_zero_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_zero_q  <= 1'b0;
      emit_zero_q <= 1'b0;
    end else begin
      crc_zero_q <= zero_line(
          buf_vmask_q[crc_buf_q], buf_zero_q[crc_buf_q], crc_rd_beat[BEAT_IDX_W-1:1]
      );
      emit_zero_q <= zero_line(
          buf_vmask_q[emit_buf_q], buf_zero_q[emit_buf_q], emit_rd_beat[BEAT_IDX_W-1:1]
      );
    end
  end

  // CRC over the spare beats and then the data, in transfer order
  reg crc_rd_q;
  reg [CRC_W-1:0] crc_in;
  reg [DATA_W-1:0] crc_beat;
  wire [CRC_W-1:0] crc_next;

  always @(*) begin
    crc_in   = crc_q;
    crc_beat = {DATA_W{1'b0}};
    if (crc_active_q && crc_step_q == 0) begin
      crc_in   = CRC_INIT;
      crc_beat = spare0(buf_empty_q[crc_buf_q], buf_lfn_q[crc_buf_q], buf_seq_q[crc_buf_q]);
    end else if (crc_active_q && crc_step_q == 1) begin
      crc_beat = spare1(buf_poison_q[crc_buf_q], {CRC_W{1'b0}});
    end else if (crc_rd_q) begin
      crc_beat = crc_zero_q ? {DATA_W{1'b0}} : buf_rd_data[crc_buf_q];
    end
  end

  iol_crc32c_256 u_crc (
      .crc_in(crc_in),
      .data(crc_beat),
      .crc_out(crc_next)
  );

  wire crc_step_beat = (crc_active_q && crc_step_q < 2) || crc_rd_q;
  wire crc_finish = crc_rd_q && !crc_active_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_buf_q <= 1'b0;
      crc_active_q <= 1'b0;
      crc_step_q <= {(BEAT_IDX_W + 2) {1'b0}};
      crc_q <= CRC_INIT;
      crc_rd_q <= 1'b0;
    end else begin
      crc_rd_q <= crc_data_step;
      if (crc_step_beat) begin
        crc_q <= crc_next;
      end
      if (!crc_active_q && !crc_rd_q && buf_state_q[crc_buf_q] == BUF_FULL) begin
        crc_active_q <= 1'b1;
        crc_step_q   <= {(BEAT_IDX_W + 2) {1'b0}};
      end else if (crc_active_q) begin
        crc_step_q <= crc_step_q + 1'b1;
        if (crc_step_q == BEATS_PER_FRAME + 1) begin
          crc_active_q <= 1'b0;
        end
      end
      if (crc_finish) begin
        crc_buf_q <= !crc_buf_q;
      end
    end
  end

  // Emit spare beats and data through a small queue
  wire out_in_valid;
  wire out_in_ready;
  wire [OUT_COUNT_W-1:0] out_count;
  reg [DATA_W:0] out_in_data;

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

  wire emit_room = out_count < (OUT_DEPTH[OUT_COUNT_W-1:0] - 3'd1 - {2'd0, emit_rd_q});
  assign emit_rd_issue = emit_active_q && emit_room && (emit_rd_step_q < PACKET_BEATS);

  // Spare beats need no RAM read; they enter the queue from a register
  wire emit_spare = emit_rd_issue && (emit_rd_step_q < 2);
  wire [DATA_W-1:0] spare_beat = (emit_rd_step_q == 0) ? spare0(
      buf_empty_q[emit_buf_q], buf_lfn_q[emit_buf_q], buf_seq_q[emit_buf_q]
  ) : spare1(
      buf_poison_q[emit_buf_q], buf_crc_q[emit_buf_q]
  );
  reg emit_spare_q;
  reg [DATA_W-1:0] emit_spare_data_q;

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
      emit_buf_q <= 1'b0;
      emit_active_q <= 1'b0;
      emit_step_q <= {(BEAT_IDX_W + 2) {1'b0}};
      emit_rd_step_q <= {(BEAT_IDX_W + 2) {1'b0}};
      emit_rd_q <= 1'b0;
      emit_spare_q <= 1'b0;
    end else begin
      emit_rd_q <= emit_rd_issue;
      emit_spare_q <= emit_spare;
      if (!emit_active_q && buf_state_q[emit_buf_q] == BUF_READY) begin
        emit_active_q <= 1'b1;
        emit_rd_step_q <= {(BEAT_IDX_W + 2) {1'b0}};
        emit_step_q <= {(BEAT_IDX_W + 2) {1'b0}};
      end else begin
        if (emit_rd_issue) begin
          emit_rd_step_q <= emit_rd_step_q + 1'b1;
        end
        if (emit_rd_q) begin
          emit_step_q <= emit_step_q + 1'b1;
          if (emit_step_q == PACKET_BEATS - 1) begin
            emit_active_q <= 1'b0;
            emit_buf_q <= !emit_buf_q;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    emit_spare_data_q <= spare_beat;
  end

  // The room check keeps the queue from overflowing
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_out = &{1'b0, out_in_ready, run_beats[RUN_W]};
  /* verilator lint_on UNUSEDSIGNAL */

  // Buffer bookkeeping
  wire issue_beats_valid = st_dmq_valid && st_dmq_ready;
  wire [BEAT_IDX_W:0] issue_beats = {{(BEAT_IDX_W + 1 - RUN_W - 1) {1'b0}}, run_len, 1'b0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (b = 0; b < 2; b = b + 1) begin
        buf_state_q[b]  <= BUF_FREE;
        buf_beats_q[b]  <= {(BEAT_IDX_W + 1) {1'b0}};
        buf_issued_q[b] <= {(BEAT_IDX_W + 1) {1'b0}};
        buf_walked_q[b] <= 1'b0;
        buf_empty_q[b]  <= 1'b0;
      end
    end else begin
      if (fetch_state_q == FE_RECORD) begin
        buf_state_q[fetch_buf_q]  <= BUF_FILL;
        buf_empty_q[fetch_buf_q]  <= rec_empty;
        buf_beats_q[fetch_buf_q]  <= {(BEAT_IDX_W + 1) {1'b0}};
        buf_issued_q[fetch_buf_q] <= {(BEAT_IDX_W + 1) {1'b0}};
        buf_walked_q[fetch_buf_q] <= 1'b0;
      end
      if (issue_beats_valid) begin
        buf_issued_q[fetch_buf_q] <= buf_issued_q[fetch_buf_q] + issue_beats;
      end
      if (fetch_state_q == FE_ISSUE && line_q[LINE_W]) begin
        buf_walked_q[fetch_buf_q] <= 1'b1;
      end
      if (st_dmr_valid) begin
        buf_beats_q[ret_buf] <= buf_beats_q[ret_buf] + 1'b1;
      end
      for (b = 0; b < 2; b = b + 1) begin
        if (buf_state_q[b] == BUF_FILL && buf_walked_q[b] &&
            buf_beats_q[b] == buf_issued_q[b]) begin
          buf_state_q[b] <= BUF_FULL;
        end
      end
      if (crc_finish) begin
        buf_state_q[crc_buf_q] <= BUF_READY;
      end
      if (emit_rd_q && emit_step_q == PACKET_BEATS - 1) begin
        buf_state_q[emit_buf_q] <= BUF_FREE;
      end
    end
  end

  // Beat counters per run, restarted when the run is issued
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (b = 0; b < 2; b = b + 1) begin
        for (g_idx = 0; g_idx < LINES_PER_FRAME; g_idx = g_idx + 1) begin
          run_beat_q[b][g_idx] <= {RUN_W{1'b0}};
        end
      end
    end else begin
      if (st_dmr_valid) begin
        run_beat_q[ret_buf][ret_line] <= ret_beat + 1'b1;
      end
      if (issue_beats_valid) begin
        run_beat_q[fetch_buf_q][line] <= {RUN_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (fetch_state_q == FE_RECORD) begin
      buf_lfn_q[fetch_buf_q] <= rec_rd_data[REC_W-2-:SP0_LFN_W];
      buf_seq_q[fetch_buf_q] <= rec_rd_data[LINE_MASK_W+FRAME_ID_W+:SEQ_W];
      buf_vmask_q[fetch_buf_q] <= rec_empty ? {LINE_MASK_W{1'b0}} :
          rec_rd_data[FRAME_ID_W+:LINE_MASK_W];
      buf_zero_q[fetch_buf_q] <= rec_empty || pois_rd_data[POIS_REC_W-1];
      buf_poison_q[fetch_buf_q] <= rec_empty ? {POISON_W{1'b0}} : pois_rd_data[POISON_W-1:0];
    end
    if (crc_finish) begin
      buf_crc_q[crc_buf_q] <= ~crc_next;
    end
  end

endmodule
