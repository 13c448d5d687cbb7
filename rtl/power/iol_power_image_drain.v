// Drain image writer

module iol_power_image_drain (
    clk,
    rst_n,
    drain_start,
    reg_base_cache,
    reg_base_poison,
    seq_base,
    tail_req,
    tail_done,
    drain_done,
    // frame buffer RAMs
    ram_wr_en,
    ram_wr_addr,
    ram_wr_data,
    crc_rd_en,
    crc_rd_addr,
    crc_rd_data,
    send_rd_en,
    send_rd_addr,
    send_rd_data,
    // directory
    dop_valid,
    dop_ready,
    dop_code,
    dop_lfn,
    dop_way,
    rsp_valid,
    rsp_code,
    rsp_way,
    rsp_lfn,
    rsp_dmask,
    rsp_flags,
    // DRAM reads
    dmq_valid,
    dmq_ready,
    dmq_addr,
    dmq_len,
    dmq_tag,
    dmr_valid,
    dmr_data,
    dmr_last,
    dmr_tag,
    // pages
    alloc_valid,
    alloc_ready,
    alloc_die,
    alloc_rsp_valid,
    alloc_rsp_ok,
    alloc_rsp_pfa,
    pres_valid,
    pres_pfa,
    pres_pass,
    // program
    prg_valid,
    prg_ready,
    prg_pfa,
    prg_tag,
    pull_valid,
    pull_tag,
    pull_ready,
    wd_valid,
    wd_ready,
    wd_data,
    wd_last,
    cpl_valid,
    cpl_tag,
    cpl_pass,
    die_idle,
    // error log
    err_valid,
    err_code,
    err_info
);

  parameter NUM_DIES = 16;
  parameter NUM_SETS = 2048;

  `include "iol_defs.vh"
  `include "iol_nand.vh"

  localparam BASE_W = DRAM_ADDR_W - 12;
  localparam SET_IDX_W = $clog2(NUM_SETS);
  localparam CACHE_IDX_W = SET_IDX_W + WAY_W;
  localparam BUF_W = 3;
  localparam BEAT_IDX_W = 7;
  localparam RAM_ADDR_W = BUF_W + BEAT_IDX_W;
  localparam POS_W = 6;
  localparam HDR_W = 35;

  input clk;
  input rst_n;
  input drain_start;
  input [BASE_W-1:0] reg_base_cache;
  input [BASE_W-1:0] reg_base_poison;
  input [SEQ_W-1:0] seq_base;
  output tail_req;
  input tail_done;
  output drain_done;

  output ram_wr_en;
  output [RAM_ADDR_W-1:0] ram_wr_addr;
  output [DATA_W-1:0] ram_wr_data;
  output crc_rd_en;
  output [RAM_ADDR_W-1:0] crc_rd_addr;
  input [DATA_W-1:0] crc_rd_data;
  output send_rd_en;
  output [RAM_ADDR_W-1:0] send_rd_addr;
  input [DATA_W-1:0] send_rd_data;

  output dop_valid;
  input dop_ready;
  output [DOP_W-1:0] dop_code;
  output [LFN_W-1:0] dop_lfn;
  output [WAY_W-1:0] dop_way;
  input rsp_valid;
  input [DRSP_W-1:0] rsp_code;
  input [WAY_W-1:0] rsp_way;
  input [LFN_W-1:0] rsp_lfn;
  input [LINE_MASK_W-1:0] rsp_dmask;
  input [WFLAG_W-1:0] rsp_flags;

  output dmq_valid;
  input dmq_ready;
  output [DRAM_ADDR_W-1:0] dmq_addr;
  output [DLEN_W-1:0] dmq_len;
  output [TAG_W-1:0] dmq_tag;
  input dmr_valid;
  input [DATA_W-1:0] dmr_data;
  input dmr_last;
  input [TAG_W-1:0] dmr_tag;

  output alloc_valid;
  input alloc_ready;
  output [DIE_W-1:0] alloc_die;
  input alloc_rsp_valid;
  input alloc_rsp_ok;
  input [PFA_W-1:0] alloc_rsp_pfa;
  output pres_valid;
  output [PFA_W-1:0] pres_pfa;
  output pres_pass;

  output prg_valid;
  input prg_ready;
  output [PFA_W-1:0] prg_pfa;
  output [NTAG_W-1:0] prg_tag;
  input pull_valid;
  input [NTAG_W-1:0] pull_tag;
  output pull_ready;
  output wd_valid;
  input wd_ready;
  output [DATA_W-1:0] wd_data;
  output wd_last;
  input cpl_valid;
  input [NTAG_W-1:0] cpl_tag;
  input cpl_pass;
  input [NUM_DIES-1:0] die_idle;

  output err_valid;
  output [ERR_CODE_W-1:0] err_code;
  output [ERR_INFO_W-1:0] err_info;

  // Drain control
  reg active_q;
  reg [SEQ_W-1:0] seq_q;
  wire done;

  wire start_pulse = drain_start && !active_q && !done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      seq_q <= {SEQ_W{1'b0}};
    end else if (start_pulse) begin
      active_q <= 1'b1;
      seq_q <= seq_base;
    end
  end

  assign tail_req   = active_q;
  assign drain_done = done;

  // Sweep the directory
  wire sweep_done;
  wire pick_valid;
  wire pick_pop;
  wire [LFN_W-1:0] pick_lfn;
  wire [WAY_W-1:0] pick_way;
  wire [LINE_MASK_W-1:0] pick_dmask;
  wire pick_poison;
  wire frame_end;
  wire [CACHE_IDX_W-1:0] frame_id;
  wire clean_room;

  iol_power_drain_sweep #(
      .NUM_SETS(NUM_SETS)
  ) u_sweep (
      .clk(clk),
      .rst_n(rst_n),
      .active(active_q),
      .sweep_done(sweep_done),
      .dop_valid(dop_valid),
      .dop_ready(dop_ready),
      .dop_code(dop_code),
      .dop_lfn(dop_lfn),
      .dop_way(dop_way),
      .rsp_valid(rsp_valid),
      .rsp_code(rsp_code),
      .rsp_way(rsp_way),
      .rsp_lfn(rsp_lfn),
      .rsp_dmask(rsp_dmask),
      .rsp_flags(rsp_flags),
      .pick_valid(pick_valid),
      .pick_pop(pick_pop),
      .pick_lfn(pick_lfn),
      .pick_way(pick_way),
      .pick_dmask(pick_dmask),
      .pick_poison(pick_poison),
      .frame_end(frame_end),
      .frame_id(frame_id),
      .clean_room(clean_room)
  );

  // Read dirty lines into the frame buffers
  wire stream_starved;
  wire fill_idle;
  wire filling_any;
  wire complete_any;
  wire [BUF_W-1:0] complete_buf;
  wire crc_done;
  wire [BUF_W-1:0] crc_buf;
  wire [3:0] crc_hdr_index;
  wire crc_packed;
  wire [LFN_W-1:0] crc_lfn;
  wire [LINE_MASK_W-1:0] crc_lmask;
  wire [POISON_W-1:0] crc_poison;
  wire [POS_W-1:0] crc_count;
  wire [4*HDR_W-1:0] crc_headers;
  wire gen_release;
  wire [BUF_W-1:0] gen_buf;
  wire [3:0] gen_hdr_index;
  wire gen_packed;
  wire [LFN_W-1:0] gen_lfn;
  wire [LINE_MASK_W-1:0] gen_lmask;
  wire [POISON_W-1:0] gen_poison;
  wire [POS_W-1:0] gen_count;
  wire [4*HDR_W-1:0] gen_headers;

  iol_power_drain_fill #(
      .NUM_SETS(NUM_SETS)
  ) u_fill (
      .clk(clk),
      .rst_n(rst_n),
      .reg_base_cache(reg_base_cache),
      .reg_base_poison(reg_base_poison),
      .sweep_done(sweep_done),
      .stream_starved(stream_starved),
      .pick_valid(pick_valid),
      .pick_pop(pick_pop),
      .pick_lfn(pick_lfn),
      .pick_way(pick_way),
      .pick_dmask(pick_dmask),
      .pick_poison(pick_poison),
      .frame_end(frame_end),
      .frame_id(frame_id),
      .clean_room(clean_room),
      .dmq_valid(dmq_valid),
      .dmq_ready(dmq_ready),
      .dmq_addr(dmq_addr),
      .dmq_len(dmq_len),
      .dmq_tag(dmq_tag),
      .dmr_valid(dmr_valid),
      .dmr_data(dmr_data),
      .dmr_last(dmr_last),
      .dmr_tag(dmr_tag),
      .ram_wr_en(ram_wr_en),
      .ram_wr_addr(ram_wr_addr),
      .ram_wr_data(ram_wr_data),
      .fill_idle(fill_idle),
      .filling_any(filling_any),
      .complete_any(complete_any),
      .complete_buf(complete_buf),
      .crc_done(crc_done),
      .crc_buf(crc_buf),
      .crc_hdr_index(crc_hdr_index),
      .crc_packed(crc_packed),
      .crc_lfn(crc_lfn),
      .crc_lmask(crc_lmask),
      .crc_poison(crc_poison),
      .crc_count(crc_count),
      .crc_headers(crc_headers),
      .gen_release(gen_release),
      .gen_buf(gen_buf),
      .gen_hdr_index(gen_hdr_index),
      .gen_packed(gen_packed),
      .gen_lfn(gen_lfn),
      .gen_lmask(gen_lmask),
      .gen_poison(gen_poison),
      .gen_count(gen_count),
      .gen_headers(gen_headers)
  );

  // Check and send the image frames, then the commit record
  iol_power_drain_send #(
      .NUM_DIES(NUM_DIES)
  ) u_send (
      .clk(clk),
      .rst_n(rst_n),
      .active(active_q),
      .start_pulse(start_pulse),
      .image_seq(seq_q),
      .sweep_done(sweep_done),
      .tail_done(tail_done),
      .drain_done(done),
      .fill_idle(fill_idle),
      .filling_any(filling_any),
      .complete_any(complete_any),
      .complete_buf(complete_buf),
      .crc_done(crc_done),
      .crc_buf(crc_buf),
      .crc_hdr_index(crc_hdr_index),
      .crc_packed(crc_packed),
      .crc_lfn(crc_lfn),
      .crc_lmask(crc_lmask),
      .crc_poison(crc_poison),
      .crc_count(crc_count),
      .crc_headers(crc_headers),
      .gen_release(gen_release),
      .gen_buf(gen_buf),
      .gen_hdr_index(gen_hdr_index),
      .gen_packed(gen_packed),
      .gen_lfn(gen_lfn),
      .gen_lmask(gen_lmask),
      .gen_poison(gen_poison),
      .gen_count(gen_count),
      .gen_headers(gen_headers),
      .stream_starved(stream_starved),
      .crc_rd_en(crc_rd_en),
      .crc_rd_addr(crc_rd_addr),
      .crc_rd_data(crc_rd_data),
      .send_rd_en(send_rd_en),
      .send_rd_addr(send_rd_addr),
      .send_rd_data(send_rd_data),
      .alloc_valid(alloc_valid),
      .alloc_ready(alloc_ready),
      .alloc_die(alloc_die),
      .alloc_rsp_valid(alloc_rsp_valid),
      .alloc_rsp_ok(alloc_rsp_ok),
      .alloc_rsp_pfa(alloc_rsp_pfa),
      .pres_valid(pres_valid),
      .pres_pfa(pres_pfa),
      .pres_pass(pres_pass),
      .prg_valid(prg_valid),
      .prg_ready(prg_ready),
      .prg_pfa(prg_pfa),
      .prg_tag(prg_tag),
      .pull_valid(pull_valid),
      .pull_tag(pull_tag),
      .pull_ready(pull_ready),
      .wd_valid(wd_valid),
      .wd_ready(wd_ready),
      .wd_data(wd_data),
      .wd_last(wd_last),
      .cpl_valid(cpl_valid),
      .cpl_tag(cpl_tag),
      .cpl_pass(cpl_pass),
      .die_idle(die_idle),
      .err_valid(err_valid),
      .err_code(err_code),
      .err_info(err_info)
  );

endmodule
