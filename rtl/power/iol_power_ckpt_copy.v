// Checkpoint segment copy

module iol_power_ckpt_copy (
    clk,
    rst_n,
    // region bases
    reg_base_seq,
    reg_base_staging,
    // copy control
    copy_start,
    copy_segment,
    copy_slot,
    copy_stop,
    copy_busy,
    copy_done,
    // mapping line reads
    cpy_map_valid,
    map_cpy_ready,
    cpy_map_lfn,
    cpy_map_tag,
    map_cpy_rsp_valid,
    map_cpy_rsp_tag,
    map_cpy_rsp_line,
    // DRAM
    cpy_dmq_valid,
    drm_cpy_dmq_ready,
    cpy_dmq_write,
    cpy_dmq_addr,
    cpy_dmq_len,
    cpy_dmq_tag,
    cpy_dmw_valid,
    drm_cpy_dmw_ready,
    cpy_dmw_data,
    cpy_dmw_strb,
    cpy_dmw_last,
    drm_cpy_dmr_valid,
    drm_cpy_dmr_data,
    drm_cpy_dmr_tag,
    drm_cpy_dmb_valid
);

  parameter LOGICAL_FRAMES = 472446402;

  `include "iol_defs.vh"

  localparam BASE_W = DRAM_ADDR_W - 12;
  localparam MLINE_W = 2 * DATA_W;
  localparam SEG_LSB = 11;
  localparam SEG_W = LFN_W - SEG_LSB;
  localparam STAGE_SLOT_W = 6;

  // Lines of a segment and their buffer

  localparam LINE_INDEX_W = 7;
  localparam BUF_DEPTH = 8;
  localparam BUF_W = 3;
  localparam QUEUE_W = BUF_W + LINE_INDEX_W + 1;
  localparam [DLEN_W-1:0] LEN_LINE_RECORDS = 4'd7;
  localparam [2:0] LAST_LINE_BEAT = 3'd7;

  // Sequence table bursts of 64 entries, two buffer halves of 16 beats
  localparam BURST_W = 5;
  localparam [DLEN_W-1:0] LEN_BURST = 4'd15;
  localparam [3:0] LAST_BEAT = 4'd15;

  // Tags: bits 6 and 5 mark the checkpoint writer, bit 0 the buffer half of a read
  localparam [TAG_W-1:0] TAG_BASE = 8'h60;

  // Record strobes: L2P word and LFN in bytes 7:0, sequence number in bytes 15:8
  localparam [STRB_W-1:0] STRB_WORD = 32'h00FF_00FF;
  localparam [STRB_W-1:0] STRB_SEQ = 32'hFF00_FF00;

  localparam OUTSTANDING_W = 6;
  localparam [31:0] FRAMES_WIDE = LOGICAL_FRAMES;

  // Copy phases
  localparam PH_W = 2;
  localparam [PH_W-1:0] PH_IDLE = 2'd0;
  localparam [PH_W-1:0] PH_LINES = 2'd1;
  localparam [PH_W-1:0] PH_SEQ = 2'd2;
  localparam [PH_W-1:0] PH_FINISH = 2'd3;

  input clk;
  input rst_n;

  input [BASE_W-1:0] reg_base_seq;
  input [BASE_W-1:0] reg_base_staging;

  input copy_start;
  input [SEG_W-1:0] copy_segment;
  input [STAGE_SLOT_W-1:0] copy_slot;
  input copy_stop;
  output copy_busy;
  output copy_done;

  output cpy_map_valid;
  input map_cpy_ready;
  output [LFN_W-1:0] cpy_map_lfn;
  output [TAG_W-1:0] cpy_map_tag;
  input map_cpy_rsp_valid;
  input [TAG_W-1:0] map_cpy_rsp_tag;
  input [MLINE_W-1:0] map_cpy_rsp_line;

  output cpy_dmq_valid;
  input drm_cpy_dmq_ready;
  output cpy_dmq_write;
  output [DRAM_ADDR_W-1:0] cpy_dmq_addr;
  output [DLEN_W-1:0] cpy_dmq_len;
  output [TAG_W-1:0] cpy_dmq_tag;
  output cpy_dmw_valid;
  input drm_cpy_dmw_ready;
  output [DATA_W-1:0] cpy_dmw_data;
  output [STRB_W-1:0] cpy_dmw_strb;
  output cpy_dmw_last;
  input drm_cpy_dmr_valid;
  input [DATA_W-1:0] drm_cpy_dmr_data;
  input [TAG_W-1:0] drm_cpy_dmr_tag;
  input drm_cpy_dmb_valid;

  // Copy state
  reg [PH_W-1:0] phase_q;
  reg [SEG_W-1:0] segment_q;
  reg [STAGE_SLOT_W-1:0] slot_q;
  reg [OUTSTANDING_W-1:0] outstanding_q;

  wire [DRAM_ADDR_W-1:0] stage_base = {reg_base_staging, 12'd0} +
      {{(DRAM_ADDR_W - STAGE_SLOT_W - 15) {1'b0}}, slot_q, 15'd0};
  wire [DRAM_ADDR_W-1:0] seq_base = {reg_base_seq, 12'd0} +
      {{(DRAM_ADDR_W - SEG_W - 14) {1'b0}}, segment_q, 14'd0};

  // Line reads: every line takes a buffer entry, and a line past the last LFN reads nothing
  reg [LINE_INDEX_W:0] line_next_q;
  reg [BUF_DEPTH-1:0] buf_free_q;
  reg [LINE_INDEX_W-1:0] buf_line_q[0:BUF_DEPTH-1];
  reg [BUF_W-1:0] free_pick;
  integer pick_index;

  always @(*) begin
    free_pick = {BUF_W{1'b0}};
    for (pick_index = BUF_DEPTH - 1; pick_index >= 0; pick_index = pick_index - 1) begin
      if (buf_free_q[pick_index]) begin
        free_pick = pick_index[BUF_W-1:0];
      end
    end
  end

  wire [LFN_W-1:0] line_lfn = {segment_q, line_next_q[LINE_INDEX_W-1:0], 4'd0};
  wire line_past_end = ({3'd0, line_lfn} >= FRAMES_WIDE);
  wire lines_left = (phase_q == PH_LINES) && !line_next_q[LINE_INDEX_W] && !copy_stop;
  reg map_hold_q;
  reg [BUF_W-1:0] map_entry_q;
  reg [LINE_INDEX_W-1:0] map_line_q;

  // Line reads in flight, kept to half the mapping's registers for background clients so that
  // the page writer and the collector still find some
  localparam READS_W = 3;
  localparam [READS_W-1:0] READS_LIMIT = 3'd4;
  reg [READS_W-1:0] reads_q;
  wire reads_room = (reads_q != READS_LIMIT);

  // A line read holds its entry and payload until the mapping takes it
  wire line_issue = lines_left && !map_hold_q && (|buf_free_q) && !line_past_end && reads_room;
  wire zero_issue = lines_left && !map_hold_q && (|buf_free_q) && line_past_end && !map_cpy_rsp_valid;
  wire map_take = map_hold_q && map_cpy_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_hold_q <= 1'b0;
    end else if (line_issue) begin
      map_hold_q <= 1'b1;
    end else if (map_take) begin
      map_hold_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q <= {READS_W{1'b0}};
    end else if (line_issue && !map_cpy_rsp_valid) begin
      reads_q <= reads_q + 1'b1;
    end else if (!line_issue && map_cpy_rsp_valid) begin
      reads_q <= reads_q - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (line_issue) begin
      map_entry_q <= free_pick;
      map_line_q  <= line_next_q[LINE_INDEX_W-1:0];
    end
  end

  assign cpy_map_valid = map_hold_q;
  assign cpy_map_lfn   = {segment_q, map_line_q, 4'd0};
  assign cpy_map_tag   = TAG_BASE | {{(TAG_W - BUF_W) {1'b0}}, map_entry_q};

  // Answered lines and zero lines queue for their staging writes
  wire [BUF_W-1:0] rsp_entry = map_cpy_rsp_tag[BUF_W-1:0];
  wire queue_in_valid = map_cpy_rsp_valid || zero_issue;
  wire [QUEUE_W-1:0] queue_in_data = map_cpy_rsp_valid ?
      {1'b0, buf_line_q[rsp_entry], rsp_entry} : {1'b1, line_next_q[LINE_INDEX_W-1:0], free_pick};
  wire queue_valid;
  wire [QUEUE_W-1:0] queue_head;
  wire queue_pop;
  wire unused_queue_ready;
  wire [BUF_W:0] unused_queue_count;

  iol_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(BUF_DEPTH)
  ) u_line_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(queue_in_valid),
      .in_ready(unused_queue_ready),
      .in_data(queue_in_data),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data(queue_head),
      .count(unused_queue_count)
  );

  wire [MLINE_W-1:0] line_data;

  iol_ram_1r1w #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(MLINE_W)
  ) u_line_buf (
      .clk(clk),
      .rd_en(queue_pop),
      .rd_addr(queue_head[BUF_W-1:0]),
      .rd_data(line_data),
      .wr_en(map_cpy_rsp_valid),
      .wr_addr(rsp_entry),
      .wr_data(map_cpy_rsp_line)
  );

  // Line writes: request, then eight beats of two records each
  reg lw_req_q;
  reg lw_data_q;
  reg lw_zero_q;
  reg [LINE_INDEX_W-1:0] lw_line_q;
  reg [BUF_W-1:0] lw_entry_q;
  reg [2:0] lw_beat_q;

  assign queue_pop = queue_valid && !lw_req_q && !lw_data_q && !copy_stop;

  wire lw_dmw_take = lw_data_q && drm_cpy_dmw_ready;
  wire lw_done = lw_dmw_take && (lw_beat_q == LAST_LINE_BEAT);

  // Records of LFNs at or past the last one carry an unmapped word
  wire [LFN_W-1:0] lw_lfn_even = {segment_q, lw_line_q, lw_beat_q, 1'b0};
  wire [LFN_W-1:0] lw_lfn_odd = {segment_q, lw_line_q, lw_beat_q, 1'b1};
  wire [8:0] lw_even_lsb = {lw_beat_q, 1'b0, 5'd0};
  wire [8:0] lw_odd_lsb = {lw_beat_q, 1'b1, 5'd0};
  wire [31:0] lw_word_even = lw_zero_q ? 32'd0 : line_data[lw_even_lsb+:32];
  wire [31:0] lw_word_odd = lw_zero_q ? 32'd0 : line_data[lw_odd_lsb+:32];
  wire [DATA_W-1:0] lw_beat_data = {
    64'd0,
    lw_word_odd,
    {(32 - LFN_W) {1'b0}},
    lw_lfn_odd,
    64'd0,
    lw_word_even,
    {(32 - LFN_W) {1'b0}},
    lw_lfn_even
  };

  // Sequence bursts: halves fill from reads in order, then drain as two writes
  localparam HS_W = 2;
  localparam [HS_W-1:0] HS_FREE = 2'd0;
  localparam [HS_W-1:0] HS_READ = 2'd1;
  localparam [HS_W-1:0] HS_FULL = 2'd2;
  reg [HS_W-1:0] half_state_q[0:1];
  reg [BURST_W-1:0] half_burst_q[0:1];
  reg half_zero_q[0:1];
  reg [BURST_W:0] burst_next_q;
  reg [3:0] fill_beat_q[0:1];
  reg next_read_half_q;
  reg drain_half_q;

  wire [LFN_W-1:0] burst_lfn = {segment_q, burst_next_q[BURST_W-1:0], 6'd0};
  wire burst_past_end = ({3'd0, burst_lfn} >= FRAMES_WIDE);
  wire bursts_left = (phase_q == PH_SEQ) && !burst_next_q[BURST_W] && !copy_stop;
  wire read_half_free = (half_state_q[next_read_half_q] == HS_FREE);

  // Seq writes: request, then per buffer row a RAM read and two beats
  localparam SW_W = 2;
  localparam [SW_W-1:0] SW_IDLE = 2'd0;
  localparam [SW_W-1:0] SW_REQ = 2'd1;
  localparam [SW_W-1:0] SW_ROW = 2'd2;
  localparam [SW_W-1:0] SW_BEAT = 2'd3;
  reg [SW_W-1:0] sw_state_q;
  reg sw_second_q;
  reg [3:0] sw_beat_q;

  wire drain_ready = (half_state_q[drain_half_q] == HS_FULL);
  wire sw_dmw_take = (sw_state_q == SW_BEAT) && drm_cpy_dmw_ready;
  wire sw_last = (sw_beat_q == LAST_BEAT);
  wire sw_done = sw_dmw_take && sw_last && sw_second_q;

  // DRAM requests: line writes, then seq writes, then seq reads. A request that waits keeps its
  // grant, because a seq write can become ready behind a waiting read.
  reg lock_q;
  reg [2:0] lock_sel_q;
  wire seq_read_want = bursts_left && read_half_free && (sw_state_q != SW_REQ);
  wire pick_line = lw_req_q;
  wire pick_seq_write = !pick_line && (sw_state_q == SW_REQ);
  wire pick_seq_read = !pick_line && !pick_seq_write && seq_read_want && !burst_past_end;
  wire req_line = lock_q ? lock_sel_q[0] : pick_line;
  wire req_seq_write = lock_q ? lock_sel_q[1] : pick_seq_write;
  wire req_seq_read = lock_q ? lock_sel_q[2] : pick_seq_read;
  wire zero_burst = !lock_q && !pick_line && !pick_seq_write && seq_read_want && burst_past_end;

  reg [DRAM_ADDR_W-1:0] req_addr;
  reg [DLEN_W-1:0] req_len;
  reg [TAG_W-1:0] req_tag;

  always @(*) begin
    req_addr = stage_base + {{(DRAM_ADDR_W - LINE_INDEX_W - 8) {1'b0}}, lw_line_q, 8'd0};
    req_len  = LEN_LINE_RECORDS;
    req_tag  = TAG_BASE;
    if (req_seq_write) begin
      req_addr = stage_base +
          {{(DRAM_ADDR_W - BURST_W - 10) {1'b0}}, half_burst_q[drain_half_q], sw_second_q, 9'd0};
      req_len = LEN_BURST;
    end else if (req_seq_read) begin
      req_addr = seq_base + {{(DRAM_ADDR_W - BURST_W - 9) {1'b0}}, burst_next_q[BURST_W-1:0], 9'd0};
      req_len = LEN_BURST;
      req_tag = TAG_BASE | {{(TAG_W - 1) {1'b0}}, next_read_half_q};
    end
  end

  wire dmq_valid = req_line || req_seq_write || req_seq_read;
  wire dmq_take = dmq_valid && drm_cpy_dmq_ready;
  wire write_take = dmq_take && !req_seq_read;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q <= 1'b0;
      lock_sel_q <= 3'd0;
    end else begin
      lock_q <= dmq_valid && !drm_cpy_dmq_ready;
      lock_sel_q <= {req_seq_read, req_seq_write, req_line};
    end
  end

  assign cpy_dmq_valid = dmq_valid;
  assign cpy_dmq_write = !req_seq_read;
  assign cpy_dmq_addr  = req_addr;
  assign cpy_dmq_len   = req_len;
  assign cpy_dmq_tag   = req_tag;

  // Line writer state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lw_req_q  <= 1'b0;
      lw_data_q <= 1'b0;
      lw_beat_q <= 3'd0;
    end else begin
      if (queue_pop) begin
        lw_req_q <= 1'b1;
      end else if (req_line && drm_cpy_dmq_ready) begin
        lw_req_q  <= 1'b0;
        lw_data_q <= 1'b1;
      end
      if (lw_dmw_take) begin
        lw_beat_q <= lw_beat_q + 1'b1;
        if (lw_done) begin
          lw_data_q <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (queue_pop) begin
      lw_zero_q  <= queue_head[QUEUE_W-1];
      lw_line_q  <= queue_head[QUEUE_W-2:BUF_W];
      lw_entry_q <= queue_head[BUF_W-1:0];
    end
  end

  // Seq buffer: two halves of 16 beats
  wire [4:0] sw_row_addr = {drain_half_q, sw_second_q, sw_beat_q[3:1]};
  wire [DATA_W-1:0] seq_row;
  // DRAM may return the two bursts in any order, so the tag names the half and each half counts
  // its own beats
  wire seq_fill = drm_cpy_dmr_valid;
  wire fill_half = drm_cpy_dmr_tag[0];

  iol_ram_1r1w #(
      .DEPTH(2 * 16),
      .WIDTH(DATA_W)
  ) u_seq_buf (
      .clk(clk),
      .rd_en(sw_state_q == SW_ROW),
      .rd_addr(sw_row_addr),
      .rd_data(seq_row),
      .wr_en(seq_fill),
      .wr_addr({fill_half, fill_beat_q[fill_half]}),
      .wr_data(drm_cpy_dmr_data)
  );

  // Two records a beat, the sequence numbers of a zero burst are zero
  wire drain_zero = half_zero_q[drain_half_q];
  wire [7:0] seq_even_lsb = {sw_beat_q[0], 1'b0, 6'd0};
  wire [7:0] seq_odd_lsb = {sw_beat_q[0], 1'b1, 6'd0};
  wire [63:0] seq_even = drain_zero ? 64'd0 : seq_row[seq_even_lsb+:64];
  wire [63:0] seq_odd = drain_zero ? 64'd0 : seq_row[seq_odd_lsb+:64];
  wire [DATA_W-1:0] sw_beat_data = {seq_odd, 64'd0, seq_even, 64'd0};

  // Buffer halves
  wire read_take = req_seq_read && drm_cpy_dmq_ready;
  wire fill_last = seq_fill && (fill_beat_q[fill_half] == LAST_BEAT);
  integer half_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (half_index = 0; half_index < 2; half_index = half_index + 1) begin
        half_state_q[half_index] <= HS_FREE;
        half_burst_q[half_index] <= {BURST_W{1'b0}};
        half_zero_q[half_index]  <= 1'b0;
      end
      burst_next_q <= {(BURST_W + 1) {1'b0}};
      fill_beat_q[0] <= 4'd0;
      fill_beat_q[1] <= 4'd0;
      next_read_half_q <= 1'b0;
      drain_half_q <= 1'b0;
      sw_state_q <= SW_IDLE;
      sw_second_q <= 1'b0;
      sw_beat_q <= 4'd0;
    end else begin
      // Every copy starts from the first half, as a partial last segment reads an odd count
      if (copy_start) begin
        burst_next_q <= {(BURST_W + 1) {1'b0}};
        next_read_half_q <= 1'b0;
        drain_half_q <= 1'b0;
      end

      // Claim a half for the next burst
      if (read_take || zero_burst) begin
        half_state_q[next_read_half_q] <= zero_burst ? HS_FULL : HS_READ;
        half_burst_q[next_read_half_q] <= burst_next_q[BURST_W-1:0];
        half_zero_q[next_read_half_q] <= zero_burst;
        next_read_half_q <= !next_read_half_q;
        burst_next_q <= burst_next_q + 1'b1;
      end

      // Read data fill the half their tag names
      if (seq_fill) begin
        fill_beat_q[fill_half] <= fill_beat_q[fill_half] + 1'b1;
        if (fill_last) begin
          half_state_q[fill_half] <= HS_FULL;
        end
      end

      // Drain a full half as two writes of 16 beats
      case (sw_state_q)
        SW_IDLE: begin
          if (drain_ready && !copy_stop) begin
            sw_state_q <= SW_REQ;
          end
        end
        SW_REQ: begin
          if (req_seq_write && drm_cpy_dmq_ready) begin
            sw_state_q <= SW_ROW;
            sw_beat_q  <= 4'd0;
          end
        end
        SW_ROW: begin
          sw_state_q <= SW_BEAT;
        end
        default: begin
          if (sw_dmw_take) begin
            sw_beat_q <= sw_beat_q + 1'b1;
            if (sw_last) begin
              sw_second_q <= !sw_second_q;
              sw_state_q  <= sw_second_q ? SW_IDLE : SW_REQ;
            end else begin
              sw_state_q <= sw_beat_q[0] ? SW_ROW : SW_BEAT;
            end
          end
        end
      endcase
      if (sw_done) begin
        half_state_q[drain_half_q] <= HS_FREE;
        drain_half_q <= !drain_half_q;
      end
    end
  end

  // Write beats: the line writer and the seq writer never overlap their data
  assign cpy_dmw_valid = lw_data_q || (sw_state_q == SW_BEAT);
  assign cpy_dmw_data  = lw_data_q ? lw_beat_data : sw_beat_data;
  assign cpy_dmw_strb  = lw_data_q ? STRB_WORD : STRB_SEQ;
  assign cpy_dmw_last  = lw_data_q ? (lw_beat_q == LAST_LINE_BEAT) : sw_last;

  // Phases and buffer entries
  wire lines_written = line_next_q[LINE_INDEX_W] && (buf_free_q == {BUF_DEPTH{1'b1}}) && !queue_valid;
  wire seq_written = burst_next_q[BURST_W] && (half_state_q[0] == HS_FREE) &&
      (half_state_q[1] == HS_FREE);
  reg done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PH_IDLE;
      line_next_q <= {(LINE_INDEX_W + 1) {1'b0}};
      buf_free_q <= {BUF_DEPTH{1'b1}};
      outstanding_q <= {OUTSTANDING_W{1'b0}};
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      case (phase_q)
        PH_IDLE: begin
          if (copy_start) begin
            phase_q <= PH_LINES;
            line_next_q <= {(LINE_INDEX_W + 1) {1'b0}};
          end
        end
        PH_LINES: begin
          if (lines_written) begin
            phase_q <= PH_SEQ;
          end
        end
        PH_SEQ: begin
          if (seq_written) begin
            phase_q <= PH_FINISH;
          end
        end
        default: begin
          if (outstanding_q == {OUTSTANDING_W{1'b0}}) begin
            phase_q <= PH_IDLE;
            done_q  <= 1'b1;
          end
        end
      endcase
      if (line_issue || zero_issue) begin
        line_next_q <= line_next_q + 1'b1;
        buf_free_q[free_pick] <= 1'b0;
      end
      if (lw_done) begin
        buf_free_q[lw_entry_q] <= 1'b1;
      end
      if (write_take && !drm_cpy_dmb_valid) begin
        outstanding_q <= outstanding_q + 1'b1;
      end else if (!write_take && drm_cpy_dmb_valid) begin
        outstanding_q <= outstanding_q - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (line_issue) begin
      buf_line_q[free_pick] <= line_next_q[LINE_INDEX_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (copy_start) begin
      segment_q <= copy_segment;
      slot_q <= copy_slot;
    end
  end

  assign copy_busy = (phase_q != PH_IDLE);
  assign copy_done = done_q;

  wire unused_inputs = ^{
    unused_queue_ready, unused_queue_count, map_cpy_rsp_tag[TAG_W-1:BUF_W], drm_cpy_dmr_tag[TAG_W-1:1]
  };

endmodule
