// Drain image reload miter

module iol_power_image_reload_miter (
    clk,
    rst_in_n,
    rcv_start,
    rcv_abort,
    list_valid,
    list_block,
    reg_base_cache,
    reg_base_poison,
    reg_base_seq,
    ram_rd_data,
    dop_ready,
    rsp_valid,
    rsp_code,
    rsp_way,
    rsp_vmask,
    rsp_dmask,
    rsp_flags,
    dmq_ready,
    dmw_ready,
    dmr_valid,
    dmr_data,
    dmb_valid,
    map_ready,
    map_rsp_valid,
    map_rsp_mapped,
    map_rsp_pfa,
    nrd_ready,
    rd_valid,
    rd_data,
    rd_last,
    rd_user
);

  `include "iol_defs.vh"
  `include "iol_nand.vh"

  // Reduced sizes: two dies of four blocks of four pages, and four cache sets
  localparam int NUM_DIES = 2;
  localparam int NUM_SETS = 4;
  localparam int BLOCKS = 4;
  localparam int PAGES = 4;
  localparam int BASE_W = DRAM_ADDR_W - 12;
  localparam int RAM_ADDR_W = FRAME_IDX_W + 7;

  input logic clk;
  input logic rst_in_n;
  input logic rcv_start;
  input logic rcv_abort;
  input logic list_valid;
  input logic [BLOCK_ID_W-1:0] list_block;
  input logic [BASE_W-1:0] reg_base_cache;
  input logic [BASE_W-1:0] reg_base_poison;
  input logic [BASE_W-1:0] reg_base_seq;
  input logic [DATA_W-1:0] ram_rd_data;
  input logic dop_ready;
  input logic rsp_valid;
  input logic [DRSP_W-1:0] rsp_code;
  input logic [WAY_W-1:0] rsp_way;
  input logic [LINE_MASK_W-1:0] rsp_vmask;
  input logic [LINE_MASK_W-1:0] rsp_dmask;
  input logic [WFLAG_W-1:0] rsp_flags;
  input logic dmq_ready;
  input logic dmw_ready;
  input logic dmr_valid;
  input logic [DATA_W-1:0] dmr_data;
  input logic dmb_valid;
  input logic map_ready;
  input logic map_rsp_valid;
  input logic map_rsp_mapped;
  input logic [PFA_W-1:0] map_rsp_pfa;
  input logic nrd_ready;
  input logic rd_valid;
  input logic [DATA_W-1:0] rd_data;
  input logic rd_last;
  input logic [NRD_USER_W-1:0] rd_user;

  typedef struct packed {
    logic rcv_done;
    logic rcv_error;
    logic [SEQ_W-1:0] seq_max;
    logic release_valid;
    logic ram_wr_en;
    logic ram_rd_en;
    logic dop_valid;
    logic dmq_valid;
    logic dmw_valid;
    logic map_valid;
    logic nrd_valid;
  } control_t;

  typedef struct packed {
    logic [BLOCK_ID_W-1:0] block;
  } release_t;

  typedef struct packed {
    logic [RAM_ADDR_W-1:0] addr;
    logic [DATA_W-1:0] data;
  } ram_write_t;

  typedef struct packed {
    logic [RAM_ADDR_W-1:0] addr;
  } ram_read_t;

  typedef struct packed {
    logic [DOP_W-1:0] code;
    logic [LFN_W-1:0] lfn;
    logic [WAY_W-1:0] way;
    logic [LINE_MASK_W-1:0] mask;
    logic [LINE_MASK_W-1:0] mask2;
    logic [DFLAG_W-1:0] flags;
  } dop_t;

  typedef struct packed {
    logic write;
    logic [DRAM_ADDR_W-1:0] addr;
    logic [DLEN_W-1:0] len;
    logic [TAG_W-1:0] tag;
  } dmq_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic last;
  } dmw_t;

  typedef struct packed {
    logic [MOP_W-1:0] code;
    logic [LFN_W-1:0] lfn;
    logic [TAG_W-1:0] tag;
  } map_t;

  typedef struct packed {
    logic [PFA_W-1:0] pfa;
    logic [FRAMES_PER_PAIR-1:0] fmask;
    logic [NTAG_W-1:0] tag;
  } nrd_t;

  control_t gold_control;
  release_t gold_release;
  ram_write_t gold_ram_write;
  ram_read_t gold_ram_read;
  dop_t gold_dop;
  dmq_t gold_dmq;
  dmw_t gold_dmw;
  map_t gold_map;
  nrd_t gold_nrd;

  control_t gate_control;
  release_t gate_release;
  ram_write_t gate_ram_write;
  ram_read_t gate_ram_read;
  dop_t gate_dop;
  dmq_t gate_dmq;
  dmw_t gate_dmw;
  map_t gate_map;
  nrd_t gate_nrd;

  // Reset in the first cycle, and whenever the input asks for it later
  logic init_q;
  initial init_q = 1'b1;
  always @(posedge clk) init_q <= 1'b0;

  /* verilator lint_off SYNCASYNCNET */
  wire rst_n = rst_in_n && !init_q;
  /* verilator lint_on SYNCASYNCNET */

  iol_power_image_reload #(
      .NUM_DIES(NUM_DIES),
      .NUM_SETS(NUM_SETS),
      .BLOCKS(BLOCKS),
      .PAGES(PAGES)
  ) u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .rcv_start(rcv_start),
      .rcv_abort(rcv_abort),
      .list_valid(list_valid),
      .list_block(list_block),
      .reg_base_cache(reg_base_cache),
      .reg_base_poison(reg_base_poison),
      .reg_base_seq(reg_base_seq),
      .ram_rd_data(ram_rd_data),
      .dop_ready(dop_ready),
      .rsp_valid(rsp_valid),
      .rsp_code(rsp_code),
      .rsp_way(rsp_way),
      .rsp_vmask(rsp_vmask),
      .rsp_dmask(rsp_dmask),
      .rsp_flags(rsp_flags),
      .dmq_ready(dmq_ready),
      .dmw_ready(dmw_ready),
      .dmr_valid(dmr_valid),
      .dmr_data(dmr_data),
      .dmb_valid(dmb_valid),
      .map_ready(map_ready),
      .map_rsp_valid(map_rsp_valid),
      .map_rsp_mapped(map_rsp_mapped),
      .map_rsp_pfa(map_rsp_pfa),
      .nrd_ready(nrd_ready),
      .rd_valid(rd_valid),
      .rd_data(rd_data),
      .rd_last(rd_last),
      .rd_user(rd_user),
      .rcv_done(gold_control.rcv_done),
      .rcv_error(gold_control.rcv_error),
      .seq_max(gold_control.seq_max),
      .release_valid(gold_control.release_valid),
      .ram_wr_en(gold_control.ram_wr_en),
      .ram_rd_en(gold_control.ram_rd_en),
      .dop_valid(gold_control.dop_valid),
      .dmq_valid(gold_control.dmq_valid),
      .dmw_valid(gold_control.dmw_valid),
      .map_valid(gold_control.map_valid),
      .nrd_valid(gold_control.nrd_valid),
      .release_block(gold_release.block),
      .ram_wr_addr(gold_ram_write.addr),
      .ram_wr_data(gold_ram_write.data),
      .ram_rd_addr(gold_ram_read.addr),
      .dop_code(gold_dop.code),
      .dop_lfn(gold_dop.lfn),
      .dop_way(gold_dop.way),
      .dop_mask(gold_dop.mask),
      .dop_mask2(gold_dop.mask2),
      .dop_flags(gold_dop.flags),
      .dmq_write(gold_dmq.write),
      .dmq_addr(gold_dmq.addr),
      .dmq_len(gold_dmq.len),
      .dmq_tag(gold_dmq.tag),
      .dmw_data(gold_dmw.data),
      .dmw_strb(gold_dmw.strb),
      .dmw_last(gold_dmw.last),
      .map_code(gold_map.code),
      .map_lfn(gold_map.lfn),
      .map_tag(gold_map.tag),
      .nrd_pfa(gold_nrd.pfa),
      .nrd_fmask(gold_nrd.fmask),
      .nrd_tag(gold_nrd.tag)
  );

  iol_power_image_reload #(
      .NUM_DIES(NUM_DIES),
      .NUM_SETS(NUM_SETS),
      .BLOCKS(BLOCKS),
      .PAGES(PAGES)
  ) u_gate (
      .clk(clk),
      .rst_n(rst_n),
      .rcv_start(rcv_start),
      .rcv_abort(rcv_abort),
      .list_valid(list_valid),
      .list_block(list_block),
      .reg_base_cache(reg_base_cache),
      .reg_base_poison(reg_base_poison),
      .reg_base_seq(reg_base_seq),
      .ram_rd_data(ram_rd_data),
      .dop_ready(dop_ready),
      .rsp_valid(rsp_valid),
      .rsp_code(rsp_code),
      .rsp_way(rsp_way),
      .rsp_vmask(rsp_vmask),
      .rsp_dmask(rsp_dmask),
      .rsp_flags(rsp_flags),
      .dmq_ready(dmq_ready),
      .dmw_ready(dmw_ready),
      .dmr_valid(dmr_valid),
      .dmr_data(dmr_data),
      .dmb_valid(dmb_valid),
      .map_ready(map_ready),
      .map_rsp_valid(map_rsp_valid),
      .map_rsp_mapped(map_rsp_mapped),
      .map_rsp_pfa(map_rsp_pfa),
      .nrd_ready(nrd_ready),
      .rd_valid(rd_valid),
      .rd_data(rd_data),
      .rd_last(rd_last),
      .rd_user(rd_user),
      .rcv_done(gate_control.rcv_done),
      .rcv_error(gate_control.rcv_error),
      .seq_max(gate_control.seq_max),
      .release_valid(gate_control.release_valid),
      .ram_wr_en(gate_control.ram_wr_en),
      .ram_rd_en(gate_control.ram_rd_en),
      .dop_valid(gate_control.dop_valid),
      .dmq_valid(gate_control.dmq_valid),
      .dmw_valid(gate_control.dmw_valid),
      .map_valid(gate_control.map_valid),
      .nrd_valid(gate_control.nrd_valid),
      .release_block(gate_release.block),
      .ram_wr_addr(gate_ram_write.addr),
      .ram_wr_data(gate_ram_write.data),
      .ram_rd_addr(gate_ram_read.addr),
      .dop_code(gate_dop.code),
      .dop_lfn(gate_dop.lfn),
      .dop_way(gate_dop.way),
      .dop_mask(gate_dop.mask),
      .dop_mask2(gate_dop.mask2),
      .dop_flags(gate_dop.flags),
      .dmq_write(gate_dmq.write),
      .dmq_addr(gate_dmq.addr),
      .dmq_len(gate_dmq.len),
      .dmq_tag(gate_dmq.tag),
      .dmw_data(gate_dmw.data),
      .dmw_strb(gate_dmw.strb),
      .dmw_last(gate_dmw.last),
      .map_code(gate_map.code),
      .map_lfn(gate_map.lfn),
      .map_tag(gate_map.tag),
      .nrd_pfa(gate_nrd.pfa),
      .nrd_fmask(gate_nrd.fmask),
      .nrd_tag(gate_nrd.tag)
  );

  // Compare the control outputs in every cycle, in reset too, and a payload while its valid is high
  always @(*) begin
    assert (gold_control == gate_control);
    if (gold_control.release_valid) assert (gold_release == gate_release);
    if (gold_control.ram_wr_en) assert (gold_ram_write == gate_ram_write);
    if (gold_control.ram_rd_en) assert (gold_ram_read == gate_ram_read);
    if (gold_control.dop_valid) assert (gold_dop == gate_dop);
    if (gold_control.dmq_valid) assert (gold_dmq == gate_dmq);
    if (gold_control.dmw_valid) assert (gold_dmw == gate_dmw);
    if (gold_control.map_valid) assert (gold_map == gate_map);
    if (gold_control.nrd_valid) assert (gold_nrd == gate_nrd);
  end

  // Hold every other register with a reset equal, so that one step of induction closes the proof
  always @(*) begin
    assert (u_gold.st_q == u_gate.st_q);
    assert (u_gold.abort_q == u_gate.abort_q);
    assert (u_gold.error_q == u_gate.error_q);
    assert (u_gold.seq_max_q == u_gate.seq_max_q);
    assert (u_gold.done_q == u_gate.done_q);
    assert (u_gold.rd_beat_q == u_gate.rd_beat_q);
    assert (u_gold.walk_state_q == u_gate.walk_state_q);
    assert (u_gold.walk_block_q == u_gate.walk_block_q);
    assert (u_gold.walk_page_q == u_gate.walk_page_q);
    assert (u_gold.walk_busy_q == u_gate.walk_busy_q);
    assert (u_gold.walk_turn_q == u_gate.walk_turn_q);
    assert (u_gold.list_count_q == u_gate.list_count_q);
    assert (u_gold.list_over_q == u_gate.list_over_q);
    assert (u_gold.cursor_q == u_gate.cursor_q);
    assert (u_gold.list_block_q == u_gate.list_block_q);
    assert (u_gold.list_keep_q == u_gate.list_keep_q);
    assert (u_gold.commit_found_q == u_gate.commit_found_q);
    assert (u_gold.commit_seq_q == u_gate.commit_seq_q);
    assert (u_gold.image_seq_q == u_gate.image_seq_q);
    assert (u_gold.image_frames_q == u_gate.image_frames_q);
    assert (u_gold.commit_block_q == u_gate.commit_block_q);
    assert (u_gold.scan_hold_q == u_gate.scan_hold_q);
    assert (u_gold.scan_hold_die_q == u_gate.scan_hold_die_q);
    assert (u_gold.scan_drain_q == u_gate.scan_drain_q);
    assert (u_gold.scan_type_q == u_gate.scan_type_q);
    assert (u_gold.scan_seq_q == u_gate.scan_seq_q);
    assert (u_gold.scan_lfn_q == u_gate.scan_lfn_q);
    assert (u_gold.scan_lmask_q == u_gate.scan_lmask_q);
    assert (u_gold.list_index_q == u_gate.list_index_q);
    assert (u_gold.page_q == u_gate.page_q);
    assert (u_gold.packets_q == u_gate.packets_q);
    assert (u_gold.frame_q == u_gate.frame_q);
    assert (u_gold.fr_type_q == u_gate.fr_type_q);
    assert (u_gold.fr_seq_q == u_gate.fr_seq_q);
    assert (u_gold.fr_lfn_q == u_gate.fr_lfn_q);
    assert (u_gold.fr_lmask_q == u_gate.fr_lmask_q);
    assert (u_gold.fr_poison_q == u_gate.fr_poison_q);
    assert (u_gold.fr_uncorr_q == u_gate.fr_uncorr_q);
    assert (u_gold.found_q == u_gate.found_q);
    assert (u_gold.pos_q == u_gate.pos_q);
    assert (u_gold.unit_lines_q == u_gate.unit_lines_q);
    assert (u_gold.unit_src_line_q == u_gate.unit_src_line_q);
    assert (u_gold.unit_poison_q == u_gate.unit_poison_q);
    assert (u_gold.write_left_q == u_gate.write_left_q);
    assert (u_gold.write_line_q == u_gate.write_line_q);
    assert (u_gold.lines_left_q == u_gate.lines_left_q);
    assert (u_gold.dec_valid_q == u_gate.dec_valid_q);
    assert (u_gold.dec_lfn_q == u_gate.dec_lfn_q);
    assert (u_gold.dec_install_q == u_gate.dec_install_q);
    assert (u_gold.way_q == u_gate.way_q);
    assert (u_gold.old_vmask_q == u_gate.old_vmask_q);
    assert (u_gold.old_dmask_q == u_gate.old_dmask_q);
    assert (u_gold.old_poison_q == u_gate.old_poison_q);
    assert (u_gold.pmap_old_q == u_gate.pmap_old_q);
    assert (u_gold.line_beat_q == u_gate.line_beat_q);
    assert (u_gold.line_second_q == u_gate.line_second_q);
    assert (u_gold.writes_q == u_gate.writes_q);
    assert (u_gold.release_index_q == u_gate.release_index_q);
    assert (u_gold.set_fill_q == u_gate.set_fill_q);
    assert (u_gold.home_seq_q == u_gate.home_seq_q);
    assert (u_gold.nrd_held_q == u_gate.nrd_held_q);
    assert (u_gold.map_held_q == u_gate.map_held_q);
    assert (u_gold.dop_held_q == u_gate.dop_held_q);
    assert (u_gold.dmq_held_q == u_gate.dmq_held_q);
    assert (u_gold.release_gap_q == u_gate.release_gap_q);
  end

  // Let unit_lfn_q differ only in the states that never read it, which are the only ones between
  // reset and the first unit, and the request addresses registered from it one state longer
  wire gold_unit_state = ((u_gold.st_q >= u_gold.ST_LOOKUP) && (u_gold.st_q <= u_gold.ST_LINE_TAKE)) ||
      (u_gold.st_q == u_gold.ST_LINE_SEND) || (u_gold.st_q == u_gold.ST_HOME_CHECK);
  wire gold_lookup = (u_gold.st_q == u_gold.ST_LOOKUP);

  always @(*) begin
    if (u_gold.unit_lfn_q != u_gate.unit_lfn_q) assert (!gold_unit_state);
    if ((u_gold.frame_addr_q != u_gate.frame_addr_q) || (u_gold.pmap_addr_q != u_gate.pmap_addr_q) ||
        (u_gold.seq_addr_q != u_gate.seq_addr_q))
      assert (!gold_unit_state || gold_lookup);
  end

endmodule

// Take the original for the first copy and the changed line for the second
config iol_power_image_reload_miter_cfg;
  design work.iol_power_image_reload_miter;
  instance iol_power_image_reload_miter.u_gold liblist gold;
  instance iol_power_image_reload_miter.u_gate liblist gate;
endconfig
