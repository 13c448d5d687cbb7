// Power-loss drain image and reload

module iol_power_image (
    clk,
    rst_n,
    reg_base_cache,
    reg_base_poison,
    reg_base_seq,
    pwr_stop,
    pwr_img_seq_base,
    img_tail_req,
    pwr_img_tail_done,
    img_drain_done,
    pwr_img_rcv_start,
    pwr_img_drain_valid,
    pwr_img_drain_block,
    img_rcv_done,
    img_rcv_error,
    img_seq_max,
    img_release_valid,
    img_release_block,
    // directory
    img_dop_valid,
    pwr_img_dop_ready,
    img_dop_code,
    img_dop_lfn,
    img_dop_way,
    img_dop_mask,
    img_dop_mask2,
    img_dop_flags,
    pwr_img_rsp_valid,
    pwr_img_rsp_code,
    pwr_img_rsp_way,
    pwr_img_rsp_lfn,
    pwr_img_rsp_vmask,
    pwr_img_rsp_dmask,
    pwr_img_rsp_flags,
    // DRAM
    img_dmq_valid,
    pwr_img_dmq_ready,
    img_dmq_write,
    img_dmq_addr,
    img_dmq_len,
    img_dmq_tag,
    img_dmw_valid,
    pwr_img_dmw_ready,
    img_dmw_data,
    img_dmw_strb,
    img_dmw_last,
    pwr_img_dmr_valid,
    pwr_img_dmr_data,
    pwr_img_dmr_last,
    pwr_img_dmr_tag,
    pwr_img_dmb_valid,
    pwr_img_dmb_tag,
    // mapping
    img_map_valid,
    pwr_img_map_ready,
    img_map_code,
    img_map_lfn,
    img_map_pfa,
    img_map_old,
    img_map_mapped,
    img_map_seq,
    img_map_tag,
    pwr_img_map_rsp_valid,
    pwr_img_map_rsp_tag,
    pwr_img_map_rsp_mapped,
    pwr_img_map_rsp_pfa,
    pwr_img_map_rsp_ok,
    // pages
    img_alloc_valid,
    pwr_img_alloc_ready,
    img_alloc_stream,
    img_alloc_die,
    pwr_img_alloc_rsp_valid,
    pwr_img_alloc_rsp_ok,
    pwr_img_alloc_rsp_pfa,
    img_pres_valid,
    img_pres_pfa,
    img_pres_pass,
    // NAND read
    img_nrd_valid,
    pwr_img_nrd_ready,
    img_nrd_pfa,
    img_nrd_fmask,
    img_nrd_host,
    img_nrd_tag,
    pwr_img_rd_valid,
    img_rd_ready,
    pwr_img_rd_data,
    pwr_img_rd_last,
    pwr_img_rd_user,
    // program
    img_prg_valid,
    pwr_img_prg_ready,
    img_prg_pfa,
    img_prg_tag,
    pwr_img_pull_valid,
    pwr_img_pull_tag,
    img_pull_ready,
    img_wd_valid,
    pwr_img_wd_ready,
    img_wd_data,
    img_wd_last,
    pwr_img_cpl_valid,
    pwr_img_cpl_tag,
    pwr_img_cpl_pass,
    sch_die_idle,
    // error log
    img_err_valid,
    img_err_code,
    img_err_info
);

  parameter NUM_DIES = 16;
  parameter NUM_SETS = 2048;
  parameter BLOCKS = 2048;
  parameter PAGES = 2048;

  `include "iol_defs.vh"
  `include "iol_nand.vh"

  localparam BASE_W = DRAM_ADDR_W - 12;

  input clk;
  input rst_n;
  input [BASE_W-1:0] reg_base_cache;
  input [BASE_W-1:0] reg_base_poison;
  input [BASE_W-1:0] reg_base_seq;
  input pwr_stop;
  input [SEQ_W-1:0] pwr_img_seq_base;
  output img_tail_req;
  input pwr_img_tail_done;
  output img_drain_done;
  input pwr_img_rcv_start;
  input pwr_img_drain_valid;
  input [BLOCK_ID_W-1:0] pwr_img_drain_block;
  output img_rcv_done;
  output img_rcv_error;
  output [SEQ_W-1:0] img_seq_max;
  output img_release_valid;
  output [BLOCK_ID_W-1:0] img_release_block;

  output img_dop_valid;
  input pwr_img_dop_ready;
  output [DOP_W-1:0] img_dop_code;
  output [LFN_W-1:0] img_dop_lfn;
  output [WAY_W-1:0] img_dop_way;
  output [LINE_MASK_W-1:0] img_dop_mask;
  output [LINE_MASK_W-1:0] img_dop_mask2;
  output [DFLAG_W-1:0] img_dop_flags;
  input pwr_img_rsp_valid;
  input [DRSP_W-1:0] pwr_img_rsp_code;
  input [WAY_W-1:0] pwr_img_rsp_way;
  input [LFN_W-1:0] pwr_img_rsp_lfn;
  input [LINE_MASK_W-1:0] pwr_img_rsp_vmask;
  input [LINE_MASK_W-1:0] pwr_img_rsp_dmask;
  input [WFLAG_W-1:0] pwr_img_rsp_flags;

  output img_dmq_valid;
  input pwr_img_dmq_ready;
  output img_dmq_write;
  output [DRAM_ADDR_W-1:0] img_dmq_addr;
  output [DLEN_W-1:0] img_dmq_len;
  output [TAG_W-1:0] img_dmq_tag;
  output img_dmw_valid;
  input pwr_img_dmw_ready;
  output [DATA_W-1:0] img_dmw_data;
  output [STRB_W-1:0] img_dmw_strb;
  output img_dmw_last;
  input pwr_img_dmr_valid;
  input [DATA_W-1:0] pwr_img_dmr_data;
  input pwr_img_dmr_last;
  input [TAG_W-1:0] pwr_img_dmr_tag;
  input pwr_img_dmb_valid;
  input [TAG_W-1:0] pwr_img_dmb_tag;

  output img_map_valid;
  input pwr_img_map_ready;
  output [MOP_W-1:0] img_map_code;
  output [LFN_W-1:0] img_map_lfn;
  output [PFA_W-1:0] img_map_pfa;
  output [PFA_W-1:0] img_map_old;
  output img_map_mapped;
  output [SEQ_W-1:0] img_map_seq;
  output [TAG_W-1:0] img_map_tag;
  input pwr_img_map_rsp_valid;
  input [TAG_W-1:0] pwr_img_map_rsp_tag;
  input pwr_img_map_rsp_mapped;
  input [PFA_W-1:0] pwr_img_map_rsp_pfa;
  input pwr_img_map_rsp_ok;

  output img_alloc_valid;
  input pwr_img_alloc_ready;
  output [STREAM_W-1:0] img_alloc_stream;
  output [DIE_W-1:0] img_alloc_die;
  input pwr_img_alloc_rsp_valid;
  input pwr_img_alloc_rsp_ok;
  input [PFA_W-1:0] pwr_img_alloc_rsp_pfa;
  output img_pres_valid;
  output [PFA_W-1:0] img_pres_pfa;
  output img_pres_pass;

  output img_nrd_valid;
  input pwr_img_nrd_ready;
  output [PFA_W-1:0] img_nrd_pfa;
  output [FRAMES_PER_PAIR-1:0] img_nrd_fmask;
  output img_nrd_host;
  output [NTAG_W-1:0] img_nrd_tag;
  input pwr_img_rd_valid;
  output img_rd_ready;
  input [DATA_W-1:0] pwr_img_rd_data;
  input pwr_img_rd_last;
  input [NRD_USER_W-1:0] pwr_img_rd_user;

  output img_prg_valid;
  input pwr_img_prg_ready;
  output [PFA_W-1:0] img_prg_pfa;
  output [NTAG_W-1:0] img_prg_tag;
  input pwr_img_pull_valid;
  input [NTAG_W-1:0] pwr_img_pull_tag;
  output img_pull_ready;
  output img_wd_valid;
  input pwr_img_wd_ready;
  output [DATA_W-1:0] img_wd_data;
  output img_wd_last;
  input pwr_img_cpl_valid;
  input [NTAG_W-1:0] pwr_img_cpl_tag;
  input pwr_img_cpl_pass;
  input [NUM_DIES-1:0] sch_die_idle;

  output img_err_valid;
  output [ERR_CODE_W-1:0] img_err_code;
  output [ERR_INFO_W-1:0] img_err_info;

  localparam RAM_DEPTH = 768;
  localparam RAM_ADDR_W = 10;
  localparam RELOAD_ADDR_W = 10;
  localparam RELOAD_HIGH = RELOAD_ADDR_W - 1;

  // Recovery state: the drain runs only once the last reload has finished
  reg  recovered_q;
  reg  early_stop_q;
  wire rl_done;
  wire dr_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recovered_q  <= 1'b0;
      early_stop_q <= 1'b0;
    end else begin
      if (rl_done && !pwr_stop) begin
        recovered_q <= 1'b1;
      end
      if (pwr_stop && !recovered_q) begin
        early_stop_q <= 1'b1;
      end
    end
  end

  // A power failure before the reload has finished leaves NAND unchanged
  wire drain_go = pwr_stop && recovered_q && !early_stop_q;
  wire drain_mode = recovered_q;

  assign img_drain_done = early_stop_q || dr_done;

  // Frame buffer RAMs
  wire dr_ram_wr_en;
  wire [RAM_ADDR_W-1:0] dr_ram_wr_addr;
  wire [DATA_W-1:0] dr_ram_wr_data;
  wire dr_crc_rd_en;
  wire [RAM_ADDR_W-1:0] dr_crc_rd_addr;
  wire dr_send_rd_en;
  wire [RAM_ADDR_W-1:0] dr_send_rd_addr;
  wire rl_ram_wr_en;
  wire [RELOAD_ADDR_W-1:0] rl_ram_wr_addr;
  wire [DATA_W-1:0] rl_ram_wr_data;
  wire rl_ram_rd_en;
  wire [RELOAD_ADDR_W-1:0] rl_ram_rd_addr;
  wire [DATA_W-1:0] ram_a_rd_data;
  wire [DATA_W-1:0] ram_b_rd_data;
  reg rl_rd_high_q;

  // The reload keeps frames 0 to 3 of a page pair in one RAM and 4 to 7 in the other
  wire ram_a_wr_en = drain_mode ? dr_ram_wr_en : (rl_ram_wr_en && !rl_ram_wr_addr[RELOAD_HIGH]);
  wire ram_b_wr_en = drain_mode ? dr_ram_wr_en : (rl_ram_wr_en && rl_ram_wr_addr[RELOAD_HIGH]);
  wire [RAM_ADDR_W-1:0] ram_wr_addr = drain_mode ? dr_ram_wr_addr : {1'b0, rl_ram_wr_addr[RELOAD_HIGH-1:0]};
  wire [DATA_W-1:0] ram_wr_data = drain_mode ? dr_ram_wr_data : rl_ram_wr_data;
  wire ram_a_rd_en = drain_mode ? dr_crc_rd_en : (rl_ram_rd_en && !rl_ram_rd_addr[RELOAD_HIGH]);
  wire ram_b_rd_en = drain_mode ? dr_send_rd_en : (rl_ram_rd_en && rl_ram_rd_addr[RELOAD_HIGH]);
  wire [RAM_ADDR_W-1:0] ram_a_rd_addr = drain_mode ? dr_crc_rd_addr : {1'b0, rl_ram_rd_addr[RELOAD_HIGH-1:0]};
  wire [RAM_ADDR_W-1:0] ram_b_rd_addr = drain_mode ? dr_send_rd_addr : {1'b0, rl_ram_rd_addr[RELOAD_HIGH-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rl_rd_high_q <= 1'b0;
    end else if (rl_ram_rd_en) begin
      rl_rd_high_q <= rl_ram_rd_addr[RELOAD_HIGH];
    end
  end

  iol_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(DATA_W)
  ) u_ram_a (
      .clk(clk),
      .rd_en(ram_a_rd_en),
      .rd_addr(ram_a_rd_addr),
      .rd_data(ram_a_rd_data),
      .wr_en(ram_a_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data)
  );

  iol_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(DATA_W)
  ) u_ram_b (
      .clk(clk),
      .rd_en(ram_b_rd_en),
      .rd_addr(ram_b_rd_addr),
      .rd_data(ram_b_rd_data),
      .wr_en(ram_b_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data)
  );

  // Drain channel wires
  wire dr_dop_valid;
  wire [DOP_W-1:0] dr_dop_code;
  wire [LFN_W-1:0] dr_dop_lfn;
  wire [WAY_W-1:0] dr_dop_way;
  wire dr_dmq_valid;
  wire [DRAM_ADDR_W-1:0] dr_dmq_addr;
  wire [DLEN_W-1:0] dr_dmq_len;
  wire [TAG_W-1:0] dr_dmq_tag;

  // Reload channel wires
  wire rl_dop_valid;
  wire [DOP_W-1:0] rl_dop_code;
  wire [LFN_W-1:0] rl_dop_lfn;
  wire [WAY_W-1:0] rl_dop_way;
  wire [LINE_MASK_W-1:0] rl_dop_mask;
  wire [LINE_MASK_W-1:0] rl_dop_mask2;
  wire [DFLAG_W-1:0] rl_dop_flags;
  wire rl_dmq_valid;
  wire rl_dmq_write;
  wire [DRAM_ADDR_W-1:0] rl_dmq_addr;
  wire [DLEN_W-1:0] rl_dmq_len;
  wire [TAG_W-1:0] rl_dmq_tag;

  iol_power_image_drain #(
      .NUM_DIES(NUM_DIES),
      .NUM_SETS(NUM_SETS)
  ) u_drain (
      .clk(clk),
      .rst_n(rst_n),
      .drain_start(drain_go),
      .reg_base_cache(reg_base_cache),
      .reg_base_poison(reg_base_poison),
      .seq_base(pwr_img_seq_base),
      .tail_req(img_tail_req),
      .tail_done(pwr_img_tail_done),
      .drain_done(dr_done),
      .ram_wr_en(dr_ram_wr_en),
      .ram_wr_addr(dr_ram_wr_addr),
      .ram_wr_data(dr_ram_wr_data),
      .crc_rd_en(dr_crc_rd_en),
      .crc_rd_addr(dr_crc_rd_addr),
      .crc_rd_data(ram_a_rd_data),
      .send_rd_en(dr_send_rd_en),
      .send_rd_addr(dr_send_rd_addr),
      .send_rd_data(ram_b_rd_data),
      .dop_valid(dr_dop_valid),
      .dop_ready(pwr_img_dop_ready && drain_mode),
      .dop_code(dr_dop_code),
      .dop_lfn(dr_dop_lfn),
      .dop_way(dr_dop_way),
      .rsp_valid(pwr_img_rsp_valid && drain_mode),
      .rsp_code(pwr_img_rsp_code),
      .rsp_way(pwr_img_rsp_way),
      .rsp_lfn(pwr_img_rsp_lfn),
      .rsp_dmask(pwr_img_rsp_dmask),
      .rsp_flags(pwr_img_rsp_flags),
      .dmq_valid(dr_dmq_valid),
      .dmq_ready(pwr_img_dmq_ready && drain_mode),
      .dmq_addr(dr_dmq_addr),
      .dmq_len(dr_dmq_len),
      .dmq_tag(dr_dmq_tag),
      .dmr_valid(pwr_img_dmr_valid && drain_mode),
      .dmr_data(pwr_img_dmr_data),
      .dmr_last(pwr_img_dmr_last),
      .dmr_tag(pwr_img_dmr_tag),
      .alloc_valid(img_alloc_valid),
      .alloc_ready(pwr_img_alloc_ready),
      .alloc_die(img_alloc_die),
      .alloc_rsp_valid(pwr_img_alloc_rsp_valid),
      .alloc_rsp_ok(pwr_img_alloc_rsp_ok),
      .alloc_rsp_pfa(pwr_img_alloc_rsp_pfa),
      .pres_valid(img_pres_valid),
      .pres_pfa(img_pres_pfa),
      .pres_pass(img_pres_pass),
      .prg_valid(img_prg_valid),
      .prg_ready(pwr_img_prg_ready),
      .prg_pfa(img_prg_pfa),
      .prg_tag(img_prg_tag),
      .pull_valid(pwr_img_pull_valid),
      .pull_tag(pwr_img_pull_tag),
      .pull_ready(img_pull_ready),
      .wd_valid(img_wd_valid),
      .wd_ready(pwr_img_wd_ready),
      .wd_data(img_wd_data),
      .wd_last(img_wd_last),
      .cpl_valid(pwr_img_cpl_valid),
      .cpl_tag(pwr_img_cpl_tag),
      .cpl_pass(pwr_img_cpl_pass),
      .die_idle(sch_die_idle),
      .err_valid(img_err_valid),
      .err_code(img_err_code),
      .err_info(img_err_info)
  );

  iol_power_image_reload #(
      .NUM_DIES(NUM_DIES),
      .NUM_SETS(NUM_SETS),
      .BLOCKS(BLOCKS),
      .PAGES(PAGES)
  ) u_reload (
      .clk(clk),
      .rst_n(rst_n),
      .rcv_start(pwr_img_rcv_start && !recovered_q),
      .rcv_abort(pwr_stop),
      .list_valid(pwr_img_drain_valid),
      .list_block(pwr_img_drain_block),
      .reg_base_cache(reg_base_cache),
      .reg_base_poison(reg_base_poison),
      .reg_base_seq(reg_base_seq),
      .rcv_done(rl_done),
      .rcv_error(img_rcv_error),
      .seq_max(img_seq_max),
      .release_valid(img_release_valid),
      .release_block(img_release_block),
      .ram_wr_en(rl_ram_wr_en),
      .ram_wr_addr(rl_ram_wr_addr),
      .ram_wr_data(rl_ram_wr_data),
      .ram_rd_en(rl_ram_rd_en),
      .ram_rd_addr(rl_ram_rd_addr),
      .ram_rd_data(rl_rd_high_q ? ram_b_rd_data : ram_a_rd_data),
      .dop_valid(rl_dop_valid),
      .dop_ready(pwr_img_dop_ready && !drain_mode),
      .dop_code(rl_dop_code),
      .dop_lfn(rl_dop_lfn),
      .dop_way(rl_dop_way),
      .dop_mask(rl_dop_mask),
      .dop_mask2(rl_dop_mask2),
      .dop_flags(rl_dop_flags),
      .rsp_valid(pwr_img_rsp_valid && !drain_mode),
      .rsp_code(pwr_img_rsp_code),
      .rsp_way(pwr_img_rsp_way),
      .rsp_vmask(pwr_img_rsp_vmask),
      .rsp_dmask(pwr_img_rsp_dmask),
      .rsp_flags(pwr_img_rsp_flags),
      .dmq_valid(rl_dmq_valid),
      .dmq_ready(pwr_img_dmq_ready && !drain_mode),
      .dmq_write(rl_dmq_write),
      .dmq_addr(rl_dmq_addr),
      .dmq_len(rl_dmq_len),
      .dmq_tag(rl_dmq_tag),
      .dmw_valid(img_dmw_valid),
      .dmw_ready(pwr_img_dmw_ready),
      .dmw_data(img_dmw_data),
      .dmw_strb(img_dmw_strb),
      .dmw_last(img_dmw_last),
      .dmr_valid(pwr_img_dmr_valid && !drain_mode),
      .dmr_data(pwr_img_dmr_data),
      .dmb_valid(pwr_img_dmb_valid),
      .map_valid(img_map_valid),
      .map_ready(pwr_img_map_ready),
      .map_code(img_map_code),
      .map_lfn(img_map_lfn),
      .map_tag(img_map_tag),
      .map_rsp_valid(pwr_img_map_rsp_valid),
      .map_rsp_mapped(pwr_img_map_rsp_mapped),
      .map_rsp_pfa(pwr_img_map_rsp_pfa),
      .nrd_valid(img_nrd_valid),
      .nrd_ready(pwr_img_nrd_ready),
      .nrd_pfa(img_nrd_pfa),
      .nrd_fmask(img_nrd_fmask),
      .nrd_tag(img_nrd_tag),
      .rd_valid(pwr_img_rd_valid),
      .rd_data(pwr_img_rd_data),
      .rd_last(pwr_img_rd_last),
      .rd_user(pwr_img_rd_user)
  );

  assign img_rcv_done = rl_done;

  // Share the directory and DRAM ports by phase
  assign img_dop_valid = drain_mode ? dr_dop_valid : rl_dop_valid;
  assign img_dop_code = drain_mode ? dr_dop_code : rl_dop_code;
  assign img_dop_lfn = drain_mode ? dr_dop_lfn : rl_dop_lfn;
  assign img_dop_way = drain_mode ? dr_dop_way : rl_dop_way;
  assign img_dop_mask = drain_mode ? {LINE_MASK_W{1'b0}} : rl_dop_mask;
  assign img_dop_mask2 = drain_mode ? {LINE_MASK_W{1'b0}} : rl_dop_mask2;
  assign img_dop_flags = drain_mode ? {DFLAG_W{1'b0}} : rl_dop_flags;
  assign img_dmq_valid = drain_mode ? dr_dmq_valid : rl_dmq_valid;
  assign img_dmq_write = drain_mode ? 1'b0 : rl_dmq_write;
  assign img_dmq_addr = drain_mode ? dr_dmq_addr : rl_dmq_addr;
  assign img_dmq_len = drain_mode ? dr_dmq_len : rl_dmq_len;
  assign img_dmq_tag = drain_mode ? dr_dmq_tag : rl_dmq_tag;

  // Fixed channel fields
  assign img_map_pfa = {PFA_W{1'b0}};
  assign img_map_old = {PFA_W{1'b0}};
  assign img_map_mapped = 1'b0;
  assign img_map_seq = {SEQ_W{1'b0}};
  assign img_alloc_stream = STREAM_DRAIN;
  assign img_nrd_host = 1'b0;
  assign img_rd_ready = 1'b1;

  wire unused_image = &{1'b0, pwr_img_dmb_tag, pwr_img_map_rsp_tag, pwr_img_map_rsp_ok};

endmodule
