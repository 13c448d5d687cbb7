// Mapping DRAM client

module iol_map_dram (
    clk,
    rst_n,
    // region bases
    reg_base_l2p,
    reg_base_p2l,
    reg_base_journal,
    // L2P format
    format_start,
    format_done,
    // line fill and write-back
    fill_rd_valid,
    fill_rd_ready,
    fill_rd_tag,
    fill_wb_valid,
    fill_wb_ready,
    fill_rd_addr,
    fill_wb_line,
    fill_wb_data,
    fill_wb_sent,
    fill_wb_done,
    // journal and P2L appends
    append_valid,
    append_lfn,
    append_word,
    append_seq,
    append_ready,
    append_count,
    // DRAM
    map_dmq_valid,
    drm_map_dmq_ready,
    map_dmq_write,
    map_dmq_addr,
    map_dmq_len,
    map_dmq_tag,
    map_dmw_valid,
    drm_map_dmw_ready,
    map_dmw_data,
    map_dmw_strb,
    map_dmw_last,
    drm_map_dmb_valid,
    drm_map_dmb_tag
);

  parameter LOGICAL_FRAMES = 472446402;

  `include "iol_defs.vh"

  localparam BASE_W = DRAM_ADDR_W - 12;
  localparam LINE_ADDR_W = LFN_W - 4;
  localparam MLINE_W = 2 * DATA_W;
  localparam ENTRY_W = 32;
  localparam JOURNAL_PTR_W = 12;
  localparam APPEND_W = LFN_W + ENTRY_W + SEQ_W;
  localparam APPEND_DEPTH = 8;
  localparam APPEND_COUNT_W = $clog2(APPEND_DEPTH + 1);
  localparam FORMAT_BURSTS = (LOGICAL_FRAMES + 127) / 128;
  localparam BURST_W = LFN_W - 7;
  localparam [31:0] LAST_BURST_WIDE = FORMAT_BURSTS - 1;
  localparam [BURST_W-1:0] LAST_BURST = LAST_BURST_WIDE[BURST_W-1:0];
  localparam OUTSTANDING_W = 8;

  // Write descriptor kinds
  localparam KIND_W = 2;
  localparam [KIND_W-1:0] KIND_FORMAT = 2'd0;
  localparam [KIND_W-1:0] KIND_LINE = 2'd1;
  localparam [KIND_W-1:0] KIND_BEAT = 2'd2;
  localparam DESC_W = KIND_W + DATA_W + STRB_W;
  localparam DESC_DEPTH = 4;
  localparam DESC_COUNT_W = $clog2(DESC_DEPTH + 1);

  // Write tags
  localparam [TAG_W-1:0] TAG_WRITE = 8'd1;
  localparam [TAG_W-1:0] TAG_LINE = 8'd2;
  localparam [DLEN_W-1:0] LEN_ONE = 4'd0;
  localparam [DLEN_W-1:0] LEN_LINE = 4'd1;
  localparam [DLEN_W-1:0] LEN_BURST = 4'd15;

  input clk;
  input rst_n;

  input [BASE_W-1:0] reg_base_l2p;
  input [BASE_W-1:0] reg_base_p2l;
  input [BASE_W-1:0] reg_base_journal;

  input format_start;
  output format_done;

  input fill_rd_valid;
  output fill_rd_ready;
  input [TAG_W-1:0] fill_rd_tag;
  input fill_wb_valid;
  output fill_wb_ready;
  input [DRAM_ADDR_W-1:0] fill_rd_addr;
  input [LINE_ADDR_W-1:0] fill_wb_line;
  input [MLINE_W-1:0] fill_wb_data;
  output fill_wb_sent;
  output fill_wb_done;

  input append_valid;
  input [LFN_W-1:0] append_lfn;
  input [ENTRY_W-1:0] append_word;
  input [SEQ_W-1:0] append_seq;
  output append_ready;
  output [APPEND_COUNT_W-1:0] append_count;

  output map_dmq_valid;
  input drm_map_dmq_ready;
  output map_dmq_write;
  output [DRAM_ADDR_W-1:0] map_dmq_addr;
  output [DLEN_W-1:0] map_dmq_len;
  output [TAG_W-1:0] map_dmq_tag;
  output map_dmw_valid;
  input drm_map_dmw_ready;
  output [DATA_W-1:0] map_dmw_data;
  output [STRB_W-1:0] map_dmw_strb;
  output map_dmw_last;
  input drm_map_dmb_valid;
  input [TAG_W-1:0] drm_map_dmb_tag;

  // Queue the appends
  wire append_out_valid;
  wire [APPEND_W-1:0] append_out_data;
  reg append_pop;

  iol_fifo #(
      .WIDTH(APPEND_W),
      .DEPTH(APPEND_DEPTH)
  ) u_append_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(append_valid),
      .in_ready(append_ready),
      .in_data({append_lfn, append_word, append_seq}),
      .out_valid(append_out_valid),
      .out_ready(append_pop),
      .out_data(append_out_data),
      .count(append_count)
  );

  wire [LFN_W-1:0] head_lfn = append_out_data[APPEND_W-1:APPEND_W-LFN_W];
  wire [ENTRY_W-1:0] head_word = append_out_data[SEQ_W+ENTRY_W-1:SEQ_W];
  wire [SEQ_W-1:0] head_seq = append_out_data[SEQ_W-1:0];
  wire head_mapped = head_word[L2P_MAPPED_BIT];
  wire [PFA_W-1:0] head_pfa = head_word[PFA_W-1:0];

  // Copy the region bases into local registers. The bases are fixed from reset on, and every
  // clock edge in reset loads them, so the copies are equal to the inputs whenever they are read.
  reg [BASE_W-1:0] base_l2p_q;
  reg [BASE_W-1:0] base_p2l_q;
  reg [BASE_W-1:0] base_journal_q;

  always @(posedge clk) begin
    base_l2p_q <= reg_base_l2p;
    base_p2l_q <= reg_base_p2l;
    base_journal_q <= reg_base_journal;
  end

  // Region addresses
  wire [DRAM_ADDR_W-1:0] l2p_base = {base_l2p_q, 12'd0};
  wire [DRAM_ADDR_W-1:0] p2l_base = {base_p2l_q, 12'd0};
  wire [DRAM_ADDR_W-1:0] journal_base = {base_journal_q, 12'd0};

  reg [JOURNAL_PTR_W-1:0] journal_ptr_q;
  reg append_p2l_phase_q;

  wire [DRAM_ADDR_W-1:0] journal_addr = journal_base + {{(DRAM_ADDR_W - JOURNAL_PTR_W - 4) {1'b0}}, journal_ptr_q[JOURNAL_PTR_W-1:1], 5'd0};
  wire [DRAM_ADDR_W-1:0] p2l_addr = p2l_base + {{(DRAM_ADDR_W - PFA_W - 2) {1'b0}}, head_pfa[PFA_W-1:3], 5'd0};

  // Journal beat: the entry in the half the pointer selects
  wire [127:0] journal_entry = {head_seq, head_word, {(32 - LFN_W) {1'b0}}, head_lfn};
  wire [DATA_W-1:0] journal_data = {journal_entry, journal_entry};
  wire [STRB_W-1:0] journal_strb = journal_ptr_q[0] ? {{16{1'b1}}, 16'd0} : {16'd0, {16{1'b1}}};

  // P2L beat: the LFN in the frame's four bytes
  wire [ENTRY_W-1:0] p2l_entry = {{(ENTRY_W - LFN_W) {1'b0}}, head_lfn};
  wire [DATA_W-1:0] p2l_data = {8{p2l_entry}};
  wire [STRB_W-1:0] p2l_strb = {{(STRB_W - 4) {1'b0}}, 4'hF} << {head_pfa[2:0], 2'd0};

  // Format sequencer
  reg formatting_q;
  reg format_issued_q;
  reg format_done_q;
  reg [BURST_W-1:0] burst_q;
  reg [OUTSTANDING_W-1:0] outstanding_q;

  wire [DRAM_ADDR_W-1:0] format_addr = l2p_base + {{(DRAM_ADDR_W - BURST_W - 9) {1'b0}}, burst_q, 9'd0};

  // Pick the request and keep it until the port takes it
  wire desc_in_ready;
  wire outstanding_room = (outstanding_q != {OUTSTANDING_W{1'b1}});
  wire write_room = desc_in_ready && outstanding_room;

  wire want_wb = fill_wb_valid && write_room;
  wire want_rd = fill_rd_valid;
  wire want_append = append_out_valid && write_room;
  wire want_format = formatting_q && !format_issued_q && write_room;

  reg lock_q;
  reg [3:0] lock_sel_q;
  reg [3:0] pick;

  always @(*) begin
    if (lock_q) begin
      pick = lock_sel_q;
    end else if (want_wb) begin
      pick = 4'b0001;
    end else if (want_rd) begin
      pick = 4'b0010;
    end else if (want_append) begin
      pick = 4'b0100;
    end else if (want_format) begin
      pick = 4'b1000;
    end else begin
      pick = 4'b0000;
    end
  end

  wire sel_wb = pick[0];
  wire sel_rd = pick[1];
  wire sel_append = pick[2];
  wire sel_format = pick[3];

  // Line reads come with their address, which the miss unit sums when it takes the line
  wire [DRAM_ADDR_W-1:0] wb_line_addr = l2p_base + {{(DRAM_ADDR_W - LINE_ADDR_W - 6) {1'b0}}, fill_wb_line, 6'd0};
  wire [DRAM_ADDR_W-1:0] line_addr = sel_wb ? wb_line_addr : fill_rd_addr;

  reg dmq_write;
  reg [DRAM_ADDR_W-1:0] dmq_addr;
  reg [DLEN_W-1:0] dmq_len;
  reg [KIND_W-1:0] desc_kind;
  reg [DATA_W-1:0] desc_data;
  reg [STRB_W-1:0] desc_strb;
  wire dmq_valid = |pick;

  always @(*) begin
    dmq_write = !sel_rd;
    dmq_addr  = line_addr;
    dmq_len   = LEN_LINE;
    desc_kind = KIND_LINE;
    desc_data = journal_data;
    desc_strb = journal_strb;
    if (sel_append) begin
      dmq_len   = LEN_ONE;
      desc_kind = KIND_BEAT;
      if (append_p2l_phase_q) begin
        dmq_addr  = p2l_addr;
        desc_data = p2l_data;
        desc_strb = p2l_strb;
      end else begin
        dmq_addr = journal_addr;
      end
    end else if (sel_format) begin
      dmq_addr  = format_addr;
      dmq_len   = LEN_BURST;
      desc_kind = KIND_FORMAT;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q <= 1'b0;
      lock_sel_q <= 4'b0000;
    end else begin
      lock_q <= dmq_valid && !drm_map_dmq_ready;
      lock_sel_q <= pick;
    end
  end

  wire dmq_fire = dmq_valid && drm_map_dmq_ready;
  wire append_step = dmq_fire && sel_append;

  // An append sends the journal beat, then the P2L beat when the new entry is mapped
  always @(*) begin
    append_pop = append_step && (append_p2l_phase_q || !head_mapped);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      journal_ptr_q <= {JOURNAL_PTR_W{1'b0}};
      append_p2l_phase_q <= 1'b0;
    end else if (append_step) begin
      if (append_p2l_phase_q) begin
        append_p2l_phase_q <= 1'b0;
      end else begin
        journal_ptr_q <= journal_ptr_q + 1'b1;
        append_p2l_phase_q <= head_mapped;
      end
    end
  end

  // Step through the format bursts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      formatting_q    <= 1'b0;
      format_issued_q <= 1'b0;
      format_done_q   <= 1'b0;
      burst_q         <= {BURST_W{1'b0}};
    end else begin
      if (format_start && !formatting_q && !format_done_q) begin
        formatting_q <= 1'b1;
        burst_q      <= {BURST_W{1'b0}};
      end
      if (dmq_fire && sel_format) begin
        burst_q <= burst_q + 1'b1;
        if (burst_q == LAST_BURST) begin
          format_issued_q <= 1'b1;
        end
      end
      if (formatting_q && format_issued_q && (outstanding_q == {OUTSTANDING_W{1'b0}})) begin
        formatting_q  <= 1'b0;
        format_done_q <= 1'b1;
      end
    end
  end

  assign format_done = format_done_q;

  // Count writes in flight
  wire write_fire = dmq_fire && dmq_write;
  wire write_done = drm_map_dmb_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= {OUTSTANDING_W{1'b0}};
    end else if (write_fire && !write_done) begin
      outstanding_q <= outstanding_q + 1'b1;
    end else if (!write_fire && write_done) begin
      outstanding_q <= outstanding_q - 1'b1;
    end
  end

  assign map_dmq_valid = dmq_valid;
  assign map_dmq_write = dmq_write;
  assign map_dmq_addr  = dmq_addr;
  assign map_dmq_len   = dmq_len;
  assign map_dmq_tag   = sel_rd ? fill_rd_tag : (sel_wb ? TAG_LINE : TAG_WRITE);
  assign fill_rd_ready = drm_map_dmq_ready && sel_rd;
  assign fill_wb_ready = drm_map_dmq_ready && sel_wb;

  // Queue write data descriptors in request order
  wire desc_out_valid;
  wire [DESC_W-1:0] desc_out_data;
  wire desc_pop;
  wire [DESC_COUNT_W-1:0] unused_desc_count;

  iol_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(write_fire),
      .in_ready(desc_in_ready),
      .in_data({desc_kind, desc_data, desc_strb}),
      .out_valid(desc_out_valid),
      .out_ready(desc_pop),
      .out_data(desc_out_data),
      .count(unused_desc_count)
  );

  // Send the beats of the head descriptor
  wire [KIND_W-1:0] out_kind = desc_out_data[DESC_W-1:DESC_W-KIND_W];
  wire [DATA_W-1:0] out_data = desc_out_data[DATA_W+STRB_W-1:STRB_W];
  wire [STRB_W-1:0] out_strb = desc_out_data[STRB_W-1:0];
  reg [3:0] beat_q;

  reg beat_last;
  reg [DATA_W-1:0] beat_data;
  reg [STRB_W-1:0] beat_strb;

  always @(*) begin
    case (out_kind)
      KIND_FORMAT: begin
        beat_last = (beat_q == LEN_BURST);
        beat_data = {DATA_W{1'b0}};
        beat_strb = {STRB_W{1'b1}};
      end
      KIND_LINE: begin
        beat_last = beat_q[0];
        beat_data = beat_q[0] ? fill_wb_data[MLINE_W-1:DATA_W] : fill_wb_data[DATA_W-1:0];
        beat_strb = {STRB_W{1'b1}};
      end
      default: begin
        beat_last = 1'b1;
        beat_data = out_data;
        beat_strb = out_strb;
      end
    endcase
  end

  wire dmw_fire = desc_out_valid && drm_map_dmw_ready;
  assign desc_pop = dmw_fire && beat_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= 4'd0;
    end else if (dmw_fire) begin
      beat_q <= beat_last ? 4'd0 : beat_q + 1'b1;
    end
  end

  assign map_dmw_valid = desc_out_valid;
  assign map_dmw_data  = beat_data;
  assign map_dmw_strb  = beat_strb;
  assign map_dmw_last  = beat_last;
  assign fill_wb_sent  = desc_pop && (out_kind == KIND_LINE);

  assign fill_wb_done  = drm_map_dmb_valid && (drm_map_dmb_tag == TAG_LINE);

endmodule
