// Mapping DRAM client miter

module iol_map_dram_miter (
    clk,
    rst_in_n,
    reg_base_l2p,
    reg_base_p2l,
    reg_base_journal,
    fill_rd_valid,
    fill_rd_tag,
    fill_wb_valid,
    fill_rd_addr,
    fill_wb_line,
    fill_wb_data,
    append_valid,
    append_lfn,
    append_word,
    append_seq,
    drm_map_dmq_ready,
    drm_map_dmw_ready,
    drm_map_dmb_valid,
    drm_map_dmb_tag
);

  `include "iol_defs.vh"

  localparam int BASE_W = DRAM_ADDR_W - 12;
  localparam int LINE_ADDR_W = LFN_W - 4;
  localparam int ENTRY_W = 32;
  localparam int APPEND_COUNT_W = 4;

  input logic clk;
  input logic rst_in_n;
  input logic [BASE_W-1:0] reg_base_l2p;
  input logic [BASE_W-1:0] reg_base_p2l;
  input logic [BASE_W-1:0] reg_base_journal;
  input logic fill_rd_valid;
  input logic [TAG_W-1:0] fill_rd_tag;
  input logic fill_wb_valid;
  input logic [DRAM_ADDR_W-1:0] fill_rd_addr;
  input logic [LINE_ADDR_W-1:0] fill_wb_line;
  input logic [2*DATA_W-1:0] fill_wb_data;
  input logic append_valid;
  input logic [LFN_W-1:0] append_lfn;
  input logic [ENTRY_W-1:0] append_word;
  input logic [SEQ_W-1:0] append_seq;
  input logic drm_map_dmq_ready;
  input logic drm_map_dmw_ready;
  input logic drm_map_dmb_valid;
  input logic [TAG_W-1:0] drm_map_dmb_tag;

  typedef struct packed {
    logic format_done;
    logic fill_rd_ready;
    logic fill_wb_ready;
    logic fill_wb_sent;
    logic fill_wb_done;
    logic append_ready;
    logic [APPEND_COUNT_W-1:0] append_count;
    logic dmq_valid;
    logic dmw_valid;
  } control_t;

  typedef struct packed {
    logic write;
    logic [DRAM_ADDR_W-1:0] addr;
    logic [DLEN_W-1:0] len;
    logic [TAG_W-1:0] tag;
  } request_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic last;
  } beat_t;

  control_t gold_control;
  control_t gate_control;
  request_t gold_request;
  request_t gate_request;
  beat_t gold_beat;
  beat_t gate_beat;

  // Reset in the first cycle, and whenever the input asks for it later
  logic init_q;
  initial init_q = 1'b1;
  always @(posedge clk) init_q <= 1'b0;

  /* verilator lint_off SYNCASYNCNET */
  wire rst_n = rst_in_n && !init_q;
  /* verilator lint_on SYNCASYNCNET */

  // Tie format_start high in both copies, as the mapping unit does
  iol_map_dram u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .reg_base_l2p(reg_base_l2p),
      .reg_base_p2l(reg_base_p2l),
      .reg_base_journal(reg_base_journal),
      .format_start(1'b1),
      .format_done(gold_control.format_done),
      .fill_rd_valid(fill_rd_valid),
      .fill_rd_ready(gold_control.fill_rd_ready),
      .fill_rd_tag(fill_rd_tag),
      .fill_wb_valid(fill_wb_valid),
      .fill_wb_ready(gold_control.fill_wb_ready),
      .fill_rd_addr(fill_rd_addr),
      .fill_wb_line(fill_wb_line),
      .fill_wb_data(fill_wb_data),
      .fill_wb_sent(gold_control.fill_wb_sent),
      .fill_wb_done(gold_control.fill_wb_done),
      .append_valid(append_valid),
      .append_lfn(append_lfn),
      .append_word(append_word),
      .append_seq(append_seq),
      .append_ready(gold_control.append_ready),
      .append_count(gold_control.append_count),
      .map_dmq_valid(gold_control.dmq_valid),
      .drm_map_dmq_ready(drm_map_dmq_ready),
      .map_dmq_write(gold_request.write),
      .map_dmq_addr(gold_request.addr),
      .map_dmq_len(gold_request.len),
      .map_dmq_tag(gold_request.tag),
      .map_dmw_valid(gold_control.dmw_valid),
      .drm_map_dmw_ready(drm_map_dmw_ready),
      .map_dmw_data(gold_beat.data),
      .map_dmw_strb(gold_beat.strb),
      .map_dmw_last(gold_beat.last),
      .drm_map_dmb_valid(drm_map_dmb_valid),
      .drm_map_dmb_tag(drm_map_dmb_tag)
  );

  iol_map_dram u_gate (
      .clk(clk),
      .rst_n(rst_n),
      .reg_base_l2p(reg_base_l2p),
      .reg_base_p2l(reg_base_p2l),
      .reg_base_journal(reg_base_journal),
      .format_start(1'b1),
      .format_done(gate_control.format_done),
      .fill_rd_valid(fill_rd_valid),
      .fill_rd_ready(gate_control.fill_rd_ready),
      .fill_rd_tag(fill_rd_tag),
      .fill_wb_valid(fill_wb_valid),
      .fill_wb_ready(gate_control.fill_wb_ready),
      .fill_rd_addr(fill_rd_addr),
      .fill_wb_line(fill_wb_line),
      .fill_wb_data(fill_wb_data),
      .fill_wb_sent(gate_control.fill_wb_sent),
      .fill_wb_done(gate_control.fill_wb_done),
      .append_valid(append_valid),
      .append_lfn(append_lfn),
      .append_word(append_word),
      .append_seq(append_seq),
      .append_ready(gate_control.append_ready),
      .append_count(gate_control.append_count),
      .map_dmq_valid(gate_control.dmq_valid),
      .drm_map_dmq_ready(drm_map_dmq_ready),
      .map_dmq_write(gate_request.write),
      .map_dmq_addr(gate_request.addr),
      .map_dmq_len(gate_request.len),
      .map_dmq_tag(gate_request.tag),
      .map_dmw_valid(gate_control.dmw_valid),
      .drm_map_dmw_ready(drm_map_dmw_ready),
      .map_dmw_data(gate_beat.data),
      .map_dmw_strb(gate_beat.strb),
      .map_dmw_last(gate_beat.last),
      .drm_map_dmb_valid(drm_map_dmb_valid),
      .drm_map_dmb_tag(drm_map_dmb_tag)
  );

  // Compare the control outputs in every cycle, in reset too, and a payload while its valid is high
  always @(*) begin
    assert (gold_control == gate_control);
    if (gold_control.dmq_valid) assert (gold_request == gate_request);
    if (gold_control.dmw_valid) assert (gold_beat == gate_beat);
  end

  // Start both copies from the same FIFO storage, which has no reset
  always @(*) begin
    if (init_q) begin
      assume (u_gold.u_desc_fifo.g_slice[0].storage == u_gate.u_desc_fifo.g_slice[0].storage);
      assume (u_gold.u_append_fifo.g_slice[0].storage == u_gate.u_append_fifo.g_slice[0].storage);
    end
  end

  // Hold every other register equal, so that one step of induction closes the proof
  always @(*) begin
    assert (u_gold.u_desc_fifo.g_slice[0].storage == u_gate.u_desc_fifo.g_slice[0].storage);
    assert (u_gold.u_append_fifo.g_slice[0].storage == u_gate.u_append_fifo.g_slice[0].storage);
    assert (u_gold.u_desc_fifo.wr_ptr_q == u_gate.u_desc_fifo.wr_ptr_q);
    assert (u_gold.u_desc_fifo.rd_ptr_q == u_gate.u_desc_fifo.rd_ptr_q);
    assert (u_gold.u_desc_fifo.count_q == u_gate.u_desc_fifo.count_q);
    assert (u_gold.u_desc_fifo.full_q == u_gate.u_desc_fifo.full_q);
    assert (u_gold.u_desc_fifo.empty_q == u_gate.u_desc_fifo.empty_q);
    assert (u_gold.u_append_fifo.wr_ptr_q == u_gate.u_append_fifo.wr_ptr_q);
    assert (u_gold.u_append_fifo.rd_ptr_q == u_gate.u_append_fifo.rd_ptr_q);
    assert (u_gold.u_append_fifo.count_q == u_gate.u_append_fifo.count_q);
    assert (u_gold.u_append_fifo.full_q == u_gate.u_append_fifo.full_q);
    assert (u_gold.u_append_fifo.empty_q == u_gate.u_append_fifo.empty_q);
    assert (u_gold.journal_ptr_q == u_gate.journal_ptr_q);
    assert (u_gold.append_p2l_phase_q == u_gate.append_p2l_phase_q);
    assert (u_gold.lock_q == u_gate.lock_q);
    assert (u_gold.lock_sel_q == u_gate.lock_sel_q);
    assert (u_gold.format_issued_q == u_gate.format_issued_q);
    assert (u_gold.format_done_q == u_gate.format_done_q);
    assert (u_gold.burst_q == u_gate.burst_q);
    assert (u_gold.outstanding_q == u_gate.outstanding_q);
    assert (u_gold.beat_q == u_gate.beat_q);
  end

  // Let formatting_q differ only while the descriptor FIFO holds its ready low before the first
  // burst, which is the case in reset and in the cycle after it
  always @(*) begin
    if (u_gold.formatting_q != u_gate.formatting_q) begin
      assert (u_gold.u_desc_fifo.full_q);
      assert (!u_gold.format_issued_q && !u_gold.format_done_q);
      assert (u_gold.burst_q == '0);
    end
  end

endmodule

// Take the original for the first copy and the changed line for the second
config iol_map_dram_miter_cfg;
  design work.iol_map_dram_miter;
  instance iol_map_dram_miter.u_gold liblist gold;
  instance iol_map_dram_miter.u_gate liblist gate;
endconfig
