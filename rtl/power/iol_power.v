// Power-loss unit

module iol_power (
    clk,
    rst_n,
    // region bases
    reg_base_l2p,
    reg_base_p2l,
    reg_base_cache,
    reg_base_poison,
    reg_base_seq,
    // power, flush and recovery
    pwr_stop,
    evc_flush_ack,
    flush_ack,
    drain_done,
    map_ready,
    map_count_idle,
    blk_table_ready,
    blk_ready,
    pgw_seq_next,
    pwr_seq_valid,
    pwr_seq_value,
    pwr_open,
    pwr_drain_done,
    pwr_drain_error,
    pwr_rec_state,
    // block states
    pwr_blk_go,
    pwr_mark_valid,
    blk_pwr_mark_ready,
    pwr_mark_block,
    pwr_mark_kind,
    pwr_mark_entry,
    // block table copies
    blk_tab_change,
    blk_erase_busy,
    pwr_tab_rd_valid,
    blk_tab_rd_ready,
    pwr_tab_rd_block,
    blk_tab_rsp_valid,
    blk_tab_rsp_entry,
    // directory
    pwr_dop_valid,
    dir_pwr_dop_ready,
    pwr_dop_code,
    pwr_dop_lfn,
    pwr_dop_way,
    pwr_dop_mask,
    pwr_dop_mask2,
    pwr_dop_flags,
    dir_pwr_rsp_valid,
    dir_pwr_rsp_code,
    dir_pwr_rsp_way,
    dir_pwr_rsp_lfn,
    dir_pwr_rsp_vmask,
    dir_pwr_rsp_dmask,
    dir_pwr_rsp_flags,
    // DRAM
    pwr_dmq_valid,
    drm_pwr_dmq_ready,
    pwr_dmq_write,
    pwr_dmq_addr,
    pwr_dmq_len,
    pwr_dmq_tag,
    pwr_dmw_valid,
    drm_pwr_dmw_ready,
    pwr_dmw_data,
    pwr_dmw_strb,
    pwr_dmw_last,
    drm_pwr_dmr_valid,
    drm_pwr_dmr_data,
    drm_pwr_dmr_last,
    drm_pwr_dmr_tag,
    drm_pwr_dmb_valid,
    drm_pwr_dmb_tag,
    // mapping
    pwr_map_valid,
    map_pwr_ready,
    pwr_map_code,
    pwr_map_lfn,
    pwr_map_pfa,
    pwr_map_old,
    pwr_map_mapped,
    pwr_map_seq,
    pwr_map_tag,
    map_pwr_rsp_valid,
    map_pwr_rsp_tag,
    map_pwr_rsp_mapped,
    map_pwr_rsp_pfa,
    map_pwr_rsp_ok,
    pwr_cnt_valid,
    map_pwr_cnt_ready,
    pwr_cnt_old_valid,
    pwr_cnt_old_block,
    pwr_cnt_new_block,
    // pages
    pwr_alloc_valid,
    blk_pwr_alloc_ready,
    pwr_alloc_stream,
    pwr_alloc_die,
    blk_pwr_alloc_rsp_valid,
    blk_pwr_alloc_rsp_ok,
    blk_pwr_alloc_rsp_pfa,
    pwr_pres_valid,
    pwr_pres_pfa,
    pwr_pres_pass,
    // NAND read
    pwr_nrd_valid,
    sch_pwr_nrd_ready,
    pwr_nrd_pfa,
    pwr_nrd_fmask,
    pwr_nrd_host,
    pwr_nrd_tag,
    sch_pwr_rd_valid,
    pwr_rd_ready,
    sch_pwr_rd_data,
    sch_pwr_rd_last,
    sch_pwr_rd_user,
    // program
    pwr_prg_valid,
    sch_pwr_prg_ready,
    pwr_prg_pfa,
    pwr_prg_tag,
    sch_pwr_pull_valid,
    sch_pwr_pull_tag,
    pwr_pull_ready,
    pwr_wd_valid,
    sch_pwr_wd_ready,
    pwr_wd_data,
    pwr_wd_last,
    sch_pwr_cpl_valid,
    sch_pwr_cpl_tag,
    sch_pwr_cpl_pass,
    sch_die_idle,
    // error log
    pwr_err_valid,
    pwr_err_code,
    pwr_err_info
);

  parameter NUM_DIES = 16;
  parameter NUM_SETS = 2048;
  parameter BLOCKS = 2048;
  parameter PAGES = 2048;

  `include "iol_defs.vh"
  `include "iol_nand.vh"
  `include "iol_regmap.vh"

  localparam BASE_W = DRAM_ADDR_W - 12;

  input clk;
  input rst_n;

  input [BASE_W-1:0] reg_base_l2p;
  input [BASE_W-1:0] reg_base_p2l;
  input [BASE_W-1:0] reg_base_cache;
  input [BASE_W-1:0] reg_base_poison;
  input [BASE_W-1:0] reg_base_seq;

  input pwr_stop;
  input evc_flush_ack;
  output flush_ack;
  output drain_done;
  input map_ready;
  input map_count_idle;
  input blk_table_ready;
  input blk_ready;
  input [SEQ_W-1:0] pgw_seq_next;
  output pwr_seq_valid;
  output [SEQ_W-1:0] pwr_seq_value;
  output pwr_open;
  output pwr_drain_done;
  output pwr_drain_error;
  output [REC_STATE_W-1:0] pwr_rec_state;

  output pwr_blk_go;
  output pwr_mark_valid;
  input blk_pwr_mark_ready;
  output [BLOCK_ID_W-1:0] pwr_mark_block;
  output [MARK_W-1:0] pwr_mark_kind;
  output [TAB_ENTRY_W-1:0] pwr_mark_entry;

  input [NUM_DIES-1:0] blk_tab_change;
  input [NUM_DIES-1:0] blk_erase_busy;
  output pwr_tab_rd_valid;
  input blk_tab_rd_ready;
  output [BLOCK_ID_W-1:0] pwr_tab_rd_block;
  input blk_tab_rsp_valid;
  input [TAB_ENTRY_W-1:0] blk_tab_rsp_entry;

  output pwr_dop_valid;
  input dir_pwr_dop_ready;
  output [DOP_W-1:0] pwr_dop_code;
  output [LFN_W-1:0] pwr_dop_lfn;
  output [WAY_W-1:0] pwr_dop_way;
  output [LINE_MASK_W-1:0] pwr_dop_mask;
  output [LINE_MASK_W-1:0] pwr_dop_mask2;
  output [DFLAG_W-1:0] pwr_dop_flags;
  input dir_pwr_rsp_valid;
  input [DRSP_W-1:0] dir_pwr_rsp_code;
  input [WAY_W-1:0] dir_pwr_rsp_way;
  input [LFN_W-1:0] dir_pwr_rsp_lfn;
  input [LINE_MASK_W-1:0] dir_pwr_rsp_vmask;
  input [LINE_MASK_W-1:0] dir_pwr_rsp_dmask;
  input [WFLAG_W-1:0] dir_pwr_rsp_flags;

  output pwr_dmq_valid;
  input drm_pwr_dmq_ready;
  output pwr_dmq_write;
  output [DRAM_ADDR_W-1:0] pwr_dmq_addr;
  output [DLEN_W-1:0] pwr_dmq_len;
  output [TAG_W-1:0] pwr_dmq_tag;
  output pwr_dmw_valid;
  input drm_pwr_dmw_ready;
  output [DATA_W-1:0] pwr_dmw_data;
  output [STRB_W-1:0] pwr_dmw_strb;
  output pwr_dmw_last;
  input drm_pwr_dmr_valid;
  input [DATA_W-1:0] drm_pwr_dmr_data;
  input drm_pwr_dmr_last;
  input [TAG_W-1:0] drm_pwr_dmr_tag;
  input drm_pwr_dmb_valid;
  input [TAG_W-1:0] drm_pwr_dmb_tag;

  output pwr_map_valid;
  input map_pwr_ready;
  output [MOP_W-1:0] pwr_map_code;
  output [LFN_W-1:0] pwr_map_lfn;
  output [PFA_W-1:0] pwr_map_pfa;
  output [PFA_W-1:0] pwr_map_old;
  output pwr_map_mapped;
  output [SEQ_W-1:0] pwr_map_seq;
  output [TAG_W-1:0] pwr_map_tag;
  input map_pwr_rsp_valid;
  input [TAG_W-1:0] map_pwr_rsp_tag;
  input map_pwr_rsp_mapped;
  input [PFA_W-1:0] map_pwr_rsp_pfa;
  input map_pwr_rsp_ok;
  output pwr_cnt_valid;
  input map_pwr_cnt_ready;
  output pwr_cnt_old_valid;
  output [BLOCK_ID_W-1:0] pwr_cnt_old_block;
  output [BLOCK_ID_W-1:0] pwr_cnt_new_block;

  output pwr_alloc_valid;
  input blk_pwr_alloc_ready;
  output [STREAM_W-1:0] pwr_alloc_stream;
  output [DIE_W-1:0] pwr_alloc_die;
  input blk_pwr_alloc_rsp_valid;
  input blk_pwr_alloc_rsp_ok;
  input [PFA_W-1:0] blk_pwr_alloc_rsp_pfa;
  output pwr_pres_valid;
  output [PFA_W-1:0] pwr_pres_pfa;
  output pwr_pres_pass;

  output pwr_nrd_valid;
  input sch_pwr_nrd_ready;
  output [PFA_W-1:0] pwr_nrd_pfa;
  output [FRAMES_PER_PAIR-1:0] pwr_nrd_fmask;
  output pwr_nrd_host;
  output [NTAG_W-1:0] pwr_nrd_tag;
  input sch_pwr_rd_valid;
  output pwr_rd_ready;
  input [DATA_W-1:0] sch_pwr_rd_data;
  input sch_pwr_rd_last;
  input [NRD_USER_W-1:0] sch_pwr_rd_user;

  output pwr_prg_valid;
  input sch_pwr_prg_ready;
  output [PFA_W-1:0] pwr_prg_pfa;
  output [NTAG_W-1:0] pwr_prg_tag;
  input sch_pwr_pull_valid;
  input [NTAG_W-1:0] sch_pwr_pull_tag;
  output pwr_pull_ready;
  output pwr_wd_valid;
  input sch_pwr_wd_ready;
  output [DATA_W-1:0] pwr_wd_data;
  output pwr_wd_last;
  input sch_pwr_cpl_valid;
  input [NTAG_W-1:0] sch_pwr_cpl_tag;
  input sch_pwr_cpl_pass;
  input [NUM_DIES-1:0] sch_die_idle;

  output pwr_err_valid;
  output [ERR_CODE_W-1:0] pwr_err_code;
  output [ERR_INFO_W-1:0] pwr_err_info;

  // Recovery steps
  localparam RS_W = 3;
  localparam [RS_W-1:0] RS_TABLES = 3'd0;
  localparam [RS_W-1:0] RS_SCAN = 3'd1;
  localparam [RS_W-1:0] RS_SETTLE = 3'd2;
  localparam [RS_W-1:0] RS_IMAGE = 3'd3;
  localparam [RS_W-1:0] RS_OPEN = 3'd4;
  localparam [RS_W-1:0] RS_RESTORE = 3'd5;
  localparam SETTLE_W = 5;
  localparam [SETTLE_W-1:0] SETTLE_CYCLES = 5'd31;

  // Tag bits that name the owner of a response
  localparam NTAG_IMAGE_BIT = 4;
  localparam TAG_IMAGE_BIT = TAG_W - 1;

  // Image half
  wire img_stop;
  wire img_tail_req;
  wire img_drain_done;
  reg img_rcv_start_q;
  wire img_rcv_done;
  wire img_rcv_error;
  wire [SEQ_W-1:0] img_seq_max;
  wire img_release_valid;
  wire [BLOCK_ID_W-1:0] img_release_block;

  // Drain blocks found by the scan, for the reload
  wire scn_mark_valid;
  wire scn_mark_ready;
  wire [BLOCK_ID_W-1:0] scn_mark_block;
  wire scn_mark_drain;
  wire scn_tab_valid;
  wire [SEQ_W-1:0] scn_tab_seq;
  wire [PFA_W-1:0] scn_tab_pfa;

  wire img_dmq_valid;
  wire pwr_img_dmq_ready;
  wire img_dmq_write;
  wire [DRAM_ADDR_W-1:0] img_dmq_addr;
  wire [DLEN_W-1:0] img_dmq_len;
  wire [TAG_W-1:0] img_dmq_tag;
  wire img_dmw_valid;
  wire pwr_img_dmw_ready;
  wire [DATA_W-1:0] img_dmw_data;
  wire [STRB_W-1:0] img_dmw_strb;
  wire img_dmw_last;


  wire img_nrd_valid;
  wire pwr_img_nrd_ready;
  wire [PFA_W-1:0] img_nrd_pfa;
  wire [FRAMES_PER_PAIR-1:0] img_nrd_fmask;
  wire img_nrd_host;
  wire [NTAG_W-1:0] img_nrd_tag;
  wire img_rd_ready;

  // Page and program channels of the image half, shared with the table writer
  wire img_alloc_valid;
  wire pwr_img_alloc_ready;
  wire [STREAM_W-1:0] img_alloc_stream;
  wire [DIE_W-1:0] img_alloc_die;
  wire img_pres_valid;
  wire [PFA_W-1:0] img_pres_pfa;
  wire img_pres_pass;
  wire img_err_valid;
  wire [ERR_CODE_W-1:0] img_err_code;
  wire [ERR_INFO_W-1:0] img_err_info;
  wire img_prg_valid;
  wire [PFA_W-1:0] img_prg_pfa;
  wire [NTAG_W-1:0] img_prg_tag;
  wire img_pull_ready;
  wire img_wd_valid;
  wire [DATA_W-1:0] img_wd_data;
  wire img_wd_last;
  reg tab_alloc_wait_q;
  wire tab_prg_valid;

  iol_power_image #(
      .NUM_DIES(NUM_DIES),
      .NUM_SETS(NUM_SETS),
      .BLOCKS  (BLOCKS),
      .PAGES   (PAGES)
  ) u_image (
      .clk(clk),
      .rst_n(rst_n),
      .reg_base_cache(reg_base_cache),
      .reg_base_poison(reg_base_poison),
      .reg_base_seq(reg_base_seq),
      .pwr_stop(img_stop),
      .pwr_img_seq_base(pgw_seq_next),
      .img_tail_req(img_tail_req),
      .pwr_img_tail_done(img_tail_req),
      .img_drain_done(img_drain_done),
      .pwr_img_rcv_start(img_rcv_start_q),
      .pwr_img_drain_valid(scn_mark_ready && scn_mark_drain),
      .pwr_img_drain_block(scn_mark_block),
      .img_rcv_done(img_rcv_done),
      .img_rcv_error(img_rcv_error),
      .img_seq_max(img_seq_max),
      .img_release_valid(img_release_valid),
      .img_release_block(img_release_block),
      .img_dop_valid(pwr_dop_valid),
      .pwr_img_dop_ready(dir_pwr_dop_ready),
      .img_dop_code(pwr_dop_code),
      .img_dop_lfn(pwr_dop_lfn),
      .img_dop_way(pwr_dop_way),
      .img_dop_mask(pwr_dop_mask),
      .img_dop_mask2(pwr_dop_mask2),
      .img_dop_flags(pwr_dop_flags),
      .pwr_img_rsp_valid(dir_pwr_rsp_valid),
      .pwr_img_rsp_code(dir_pwr_rsp_code),
      .pwr_img_rsp_way(dir_pwr_rsp_way),
      .pwr_img_rsp_lfn(dir_pwr_rsp_lfn),
      .pwr_img_rsp_vmask(dir_pwr_rsp_vmask),
      .pwr_img_rsp_dmask(dir_pwr_rsp_dmask),
      .pwr_img_rsp_flags(dir_pwr_rsp_flags),
      .img_dmq_valid(img_dmq_valid),
      .pwr_img_dmq_ready(pwr_img_dmq_ready),
      .img_dmq_write(img_dmq_write),
      .img_dmq_addr(img_dmq_addr),
      .img_dmq_len(img_dmq_len),
      .img_dmq_tag(img_dmq_tag),
      .img_dmw_valid(img_dmw_valid),
      .pwr_img_dmw_ready(pwr_img_dmw_ready),
      .img_dmw_data(img_dmw_data),
      .img_dmw_strb(img_dmw_strb),
      .img_dmw_last(img_dmw_last),
      .pwr_img_dmr_valid(drm_pwr_dmr_valid && drm_pwr_dmr_tag[TAG_IMAGE_BIT]),
      .pwr_img_dmr_data(drm_pwr_dmr_data),
      .pwr_img_dmr_last(drm_pwr_dmr_last),
      .pwr_img_dmr_tag(drm_pwr_dmr_tag),
      .pwr_img_dmb_valid(drm_pwr_dmb_valid && drm_pwr_dmb_tag[TAG_IMAGE_BIT]),
      .pwr_img_dmb_tag(drm_pwr_dmb_tag),
      .img_map_valid(pwr_map_valid),
      .pwr_img_map_ready(map_pwr_ready),
      .img_map_code(pwr_map_code),
      .img_map_lfn(pwr_map_lfn),
      .img_map_pfa(pwr_map_pfa),
      .img_map_old(pwr_map_old),
      .img_map_mapped(pwr_map_mapped),
      .img_map_seq(pwr_map_seq),
      .img_map_tag(pwr_map_tag),
      .pwr_img_map_rsp_valid(map_pwr_rsp_valid),
      .pwr_img_map_rsp_tag(map_pwr_rsp_tag),
      .pwr_img_map_rsp_mapped(map_pwr_rsp_mapped),
      .pwr_img_map_rsp_pfa(map_pwr_rsp_pfa),
      .pwr_img_map_rsp_ok(map_pwr_rsp_ok),
      .img_alloc_valid(img_alloc_valid),
      .pwr_img_alloc_ready(pwr_img_alloc_ready),
      .img_alloc_stream(img_alloc_stream),
      .img_alloc_die(img_alloc_die),
      .pwr_img_alloc_rsp_valid(blk_pwr_alloc_rsp_valid && !tab_alloc_wait_q),
      .pwr_img_alloc_rsp_ok(blk_pwr_alloc_rsp_ok),
      .pwr_img_alloc_rsp_pfa(blk_pwr_alloc_rsp_pfa),
      .img_pres_valid(img_pres_valid),
      .img_pres_pfa(img_pres_pfa),
      .img_pres_pass(img_pres_pass),
      .img_nrd_valid(img_nrd_valid),
      .pwr_img_nrd_ready(pwr_img_nrd_ready),
      .img_nrd_pfa(img_nrd_pfa),
      .img_nrd_fmask(img_nrd_fmask),
      .img_nrd_host(img_nrd_host),
      .img_nrd_tag(img_nrd_tag),
      .pwr_img_rd_valid(sch_pwr_rd_valid && sch_pwr_rd_user[NRD_TAG_LSB+NTAG_IMAGE_BIT]),
      .img_rd_ready(img_rd_ready),
      .pwr_img_rd_data(sch_pwr_rd_data),
      .pwr_img_rd_last(sch_pwr_rd_last),
      .pwr_img_rd_user(sch_pwr_rd_user),
      .img_prg_valid(img_prg_valid),
      .pwr_img_prg_ready(sch_pwr_prg_ready && !tab_prg_valid),
      .img_prg_pfa(img_prg_pfa),
      .img_prg_tag(img_prg_tag),
      .pwr_img_pull_valid(sch_pwr_pull_valid),
      .pwr_img_pull_tag(sch_pwr_pull_tag),
      .img_pull_ready(img_pull_ready),
      .img_wd_valid(img_wd_valid),
      .pwr_img_wd_ready(sch_pwr_wd_ready),
      .img_wd_data(img_wd_data),
      .img_wd_last(img_wd_last),
      .pwr_img_cpl_valid(sch_pwr_cpl_valid && sch_pwr_cpl_tag[NTAG_IMAGE_BIT]),
      .pwr_img_cpl_tag(sch_pwr_cpl_tag),
      .pwr_img_cpl_pass(sch_pwr_cpl_pass),
      .sch_die_idle(sch_die_idle),
      .img_err_valid(img_err_valid),
      .img_err_code(img_err_code),
      .img_err_info(img_err_info)
  );

  // Recovery sequence
  reg [RS_W-1:0] rec_step_q;
  wire restore_busy = (rec_step_q == RS_RESTORE);
  reg [SETTLE_W-1:0] settle_q;
  reg blk_go_q;
  reg open_q;
  reg early_stop_q;
  reg seq_valid_q;
  reg [SEQ_W-1:0] seq_value_q;
  reg [REC_STATE_W-1:0] rec_state_q;
  reg [REC_STATE_W-1:0] rec_final_q;
  reg scan_start_q;
  reg restore_start_q;
  wire restore_done;
  wire restore_error;

  wire scan_done;
  wire scan_used;
  wire scan_error;
  wire [SEQ_W-1:0] scan_seq_max;
  wire scn_frame_valid;
  wire apl_frame_ready;
  wire [LFN_W-1:0] scn_frame_lfn;
  wire [SEQ_W-1:0] scn_frame_seq;
  wire [PFA_W-1:0] scn_frame_pfa;
  wire apl_idle;

  wire rebuilt = scan_done && apl_idle && !scn_frame_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_step_q <= RS_TABLES;
      settle_q <= {SETTLE_W{1'b0}};
      blk_go_q <= 1'b0;
      open_q <= 1'b0;
      seq_valid_q <= 1'b0;
      seq_value_q <= {SEQ_W{1'b0}};
      rec_state_q <= REC_NONE;
      rec_final_q <= REC_NONE;
      scan_start_q <= 1'b0;
      restore_start_q <= 1'b0;
      img_rcv_start_q <= 1'b0;
    end else begin
      scan_start_q <= 1'b0;
      restore_start_q <= 1'b0;
      seq_valid_q <= 1'b0;
      img_rcv_start_q <= 1'b0;
      case (rec_step_q)
        RS_TABLES: begin
          if (blk_table_ready && !pwr_stop) begin
            rec_step_q   <= RS_SCAN;
            rec_state_q  <= REC_RUNNING;
            scan_start_q <= 1'b1;
          end
        end
        RS_SCAN: begin
          if (rebuilt && map_ready) begin
            rec_step_q <= RS_SETTLE;
          end
        end

        // Let the last valid-count changes reach the block manager
        RS_SETTLE: begin
          if (!map_count_idle) begin
            settle_q <= {SETTLE_W{1'b0}};
          end else if (settle_q != SETTLE_CYCLES) begin
            settle_q <= settle_q + 1'b1;
          end else if (!pwr_stop) begin
            rec_step_q <= RS_RESTORE;
            restore_start_q <= 1'b1;
            seq_valid_q <= scan_used;
            seq_value_q <= scan_seq_max + 1'b1;
          end
        end

        // Restore erase counts and block states from the newest table copies
        RS_RESTORE: begin
          if (restore_done && !pwr_stop) begin
            rec_step_q <= RS_IMAGE;
            img_rcv_start_q <= 1'b1;
          end
        end

        // Nothing is erased before the image reload has finished
        RS_IMAGE: begin
          if (img_rcv_done && !pwr_stop) begin
            rec_step_q <= RS_OPEN;
            blk_go_q   <= 1'b1;
            if (img_seq_max >= pgw_seq_next) begin
              seq_valid_q <= 1'b1;
              seq_value_q <= img_seq_max + 1'b1;
            end
            if (scan_error || img_rcv_error || restore_error) begin
              rec_final_q <= REC_ERROR;
            end else begin
              rec_final_q <= scan_used ? REC_RECOVERED : REC_FORMATTED;
            end
          end
        end

        // Open once the block manager holds its reserves
        default: begin
          if (blk_ready && !pwr_stop && !open_q) begin
            open_q <= 1'b1;
            rec_state_q <= rec_final_q;
          end
        end
      endcase
    end
  end

  // A power failure before the port opens leaves NAND as it is
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_stop_q <= 1'b0;
    end else if (pwr_stop && !open_q) begin
      early_stop_q <= 1'b1;
    end
  end

  assign img_stop   = pwr_stop && open_q && !early_stop_q;
  assign drain_done = early_stop_q || img_drain_done;

  reg drain_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_done_q <= 1'b0;
    end else begin
      drain_done_q <= drain_done;
    end
  end

  assign pwr_drain_done = drain_done && !drain_done_q;
  assign pwr_drain_error = 1'b0;
  assign pwr_rec_state = rec_state_q;
  assign pwr_open = open_q;
  // Erases stop at a power failure, so the drain has the dies to itself
  assign pwr_blk_go = blk_go_q && !pwr_stop;
  assign pwr_seq_valid = seq_valid_q;
  assign pwr_seq_value = seq_value_q;

  // A flush ends with the evictor's sweep and a block table copy of every die
  reg  flush_seen_q;
  wire tab_flush_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_seen_q <= 1'b0;
    end else begin
      flush_seen_q <= evc_flush_ack;
    end
  end

  assign flush_ack = evc_flush_ack && flush_seen_q && tab_flush_done;

  // Scan and mapping rebuild
  wire scn_nrd_valid;
  wire scn_nrd_ready;
  wire [PFA_W-1:0] scn_nrd_pfa;
  wire [FRAMES_PER_PAIR-1:0] scn_nrd_fmask;
  wire [NTAG_W-1:0] scn_nrd_tag;
  wire scn_rd_ready;

  iol_power_scan #(
      .NUM_DIES(NUM_DIES),
      .BLOCKS  (BLOCKS),
      .PAGES   (PAGES)
  ) u_scan (
      .clk(clk),
      .rst_n(rst_n),
      .scan_start(scan_start_q),
      .scan_stop(pwr_stop),
      .scan_done(scan_done),
      .scan_used(scan_used),
      .scan_error(scan_error),
      .scan_seq_max(scan_seq_max),
      .scn_nrd_valid(scn_nrd_valid),
      .scn_nrd_ready(scn_nrd_ready),
      .scn_nrd_pfa(scn_nrd_pfa),
      .scn_nrd_fmask(scn_nrd_fmask),
      .scn_nrd_tag(scn_nrd_tag),
      .scn_rd_valid(sch_pwr_rd_valid && !sch_pwr_rd_user[NRD_TAG_LSB+NTAG_IMAGE_BIT] && !restore_busy),
      .scn_rd_ready(scn_rd_ready),
      .scn_rd_data(sch_pwr_rd_data),
      .scn_rd_last(sch_pwr_rd_last),
      .scn_rd_user(sch_pwr_rd_user),
      .scn_frame_valid(scn_frame_valid),
      .scn_frame_ready(apl_frame_ready),
      .scn_frame_lfn(scn_frame_lfn),
      .scn_frame_seq(scn_frame_seq),
      .scn_frame_pfa(scn_frame_pfa),
      .scn_mark_valid(scn_mark_valid),
      .scn_mark_ready(scn_mark_ready),
      .scn_mark_block(scn_mark_block),
      .scn_mark_drain(scn_mark_drain),
      .scn_tab_valid(scn_tab_valid),
      .scn_tab_seq(scn_tab_seq),
      .scn_tab_pfa(scn_tab_pfa)
  );

  // Block table restore from the newest copy of each die
  wire tab_nrd_valid;
  wire tab_nrd_ready;
  wire [PFA_W-1:0] tab_nrd_pfa;
  wire [FRAMES_PER_PAIR-1:0] tab_nrd_fmask;
  wire [NTAG_W-1:0] tab_nrd_tag;
  wire tab_rd_ready;
  wire tab_mark_valid;
  wire tab_mark_ready;
  wire [BLOCK_ID_W-1:0] tab_mark_block;
  wire [MARK_W-1:0] tab_mark_kind;

  iol_power_table_restore #(
      .NUM_DIES(NUM_DIES),
      .BLOCKS  (BLOCKS)
  ) u_table_restore (
      .clk(clk),
      .rst_n(rst_n),
      .scn_tab_valid(scn_tab_valid),
      .scn_tab_seq(scn_tab_seq),
      .scn_tab_pfa(scn_tab_pfa),
      .restore_start(restore_start_q),
      .restore_stop(pwr_stop),
      .restore_done(restore_done),
      .restore_error(restore_error),
      .tab_nrd_valid(tab_nrd_valid),
      .tab_nrd_ready(tab_nrd_ready),
      .tab_nrd_pfa(tab_nrd_pfa),
      .tab_nrd_fmask(tab_nrd_fmask),
      .tab_nrd_tag(tab_nrd_tag),
      .tab_rd_valid(sch_pwr_rd_valid && !sch_pwr_rd_user[NRD_TAG_LSB+NTAG_IMAGE_BIT] && restore_busy),
      .tab_rd_ready(tab_rd_ready),
      .tab_rd_data(sch_pwr_rd_data),
      .tab_rd_last(sch_pwr_rd_last),
      .tab_rd_user(sch_pwr_rd_user),
      .tab_mark_valid(tab_mark_valid),
      .tab_mark_ready(tab_mark_ready),
      .tab_mark_block(tab_mark_block),
      .tab_mark_kind(tab_mark_kind),
      .tab_mark_entry(pwr_mark_entry)
  );

  // Block table copies while the port is open
  wire tab_alloc_valid;
  wire [DIE_W-1:0] tab_alloc_die;
  wire tab_pres_valid;
  wire [PFA_W-1:0] tab_pres_pfa;
  wire tab_pres_pass;
  wire tab_err_valid;
  wire [ERR_CODE_W-1:0] tab_err_code;
  wire [ERR_INFO_W-1:0] tab_err_info;
  wire [PFA_W-1:0] tab_prg_pfa;
  wire [NTAG_W-1:0] tab_prg_tag;
  wire tab_pull_ready;
  wire tab_wd_valid;
  wire [DATA_W-1:0] tab_wd_data;
  wire tab_wd_last;

  iol_power_table_write #(
      .NUM_DIES(NUM_DIES),
      .BLOCKS  (BLOCKS),
      .PAGES   (PAGES)
  ) u_table_write (
      .clk(clk),
      .rst_n(rst_n),
      .tab_active(open_q),
      .pwr_stop(pwr_stop),
      .flush_start(evc_flush_ack && !flush_seen_q),
      .flush_done(tab_flush_done),
      .blk_tab_change(blk_tab_change),
      .blk_erase_busy(blk_erase_busy),
      .map_count_idle(map_count_idle),
      .seq_base(pgw_seq_next),
      .tab_rd_valid(pwr_tab_rd_valid),
      .tab_rd_ready(blk_tab_rd_ready),
      .tab_rd_block(pwr_tab_rd_block),
      .tab_rsp_valid(blk_tab_rsp_valid),
      .tab_rsp_entry(blk_tab_rsp_entry),
      .tab_alloc_valid(tab_alloc_valid),
      .tab_alloc_ready(blk_pwr_alloc_ready),
      .tab_alloc_die(tab_alloc_die),
      .tab_alloc_rsp_valid(blk_pwr_alloc_rsp_valid && tab_alloc_wait_q),
      .tab_alloc_rsp_ok(blk_pwr_alloc_rsp_ok),
      .tab_alloc_rsp_pfa(blk_pwr_alloc_rsp_pfa),
      .tab_pres_valid(tab_pres_valid),
      .tab_pres_pfa(tab_pres_pfa),
      .tab_pres_pass(tab_pres_pass),
      .tab_prg_valid(tab_prg_valid),
      .tab_prg_ready(sch_pwr_prg_ready),
      .tab_prg_pfa(tab_prg_pfa),
      .tab_prg_tag(tab_prg_tag),
      .tab_pull_valid(sch_pwr_pull_valid),
      .tab_pull_tag(sch_pwr_pull_tag),
      .tab_pull_ready(tab_pull_ready),
      .tab_wd_valid(tab_wd_valid),
      .tab_wd_ready(sch_pwr_wd_ready),
      .tab_wd_data(tab_wd_data),
      .tab_wd_last(tab_wd_last),
      .tab_cpl_valid(sch_pwr_cpl_valid && !sch_pwr_cpl_tag[NTAG_IMAGE_BIT]),
      .tab_cpl_tag(sch_pwr_cpl_tag),
      .tab_cpl_pass(sch_pwr_cpl_pass),
      .tab_err_valid(tab_err_valid),
      .tab_err_code(tab_err_code),
      .tab_err_info(tab_err_info)
  );

  // Page requests: the table writer stops at a power failure, and the image half starts there
  wire tab_alloc_take = tab_alloc_valid && blk_pwr_alloc_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tab_alloc_wait_q <= 1'b0;
    end else if (tab_alloc_take) begin
      tab_alloc_wait_q <= 1'b1;
    end else if (blk_pwr_alloc_rsp_valid) begin
      tab_alloc_wait_q <= 1'b0;
    end
  end

  wire img_alloc_open = img_alloc_valid && !tab_alloc_valid && !tab_alloc_wait_q;

  assign pwr_alloc_valid = tab_alloc_valid || img_alloc_open;
  assign pwr_alloc_stream = tab_alloc_valid ? STREAM_SYS : img_alloc_stream;
  assign pwr_alloc_die = tab_alloc_valid ? tab_alloc_die : img_alloc_die;
  assign pwr_img_alloc_ready = blk_pwr_alloc_ready && img_alloc_open;

  // Program results arrive one per cycle, as their completions do
  assign pwr_pres_valid = tab_pres_valid || img_pres_valid;
  assign pwr_pres_pfa = tab_pres_valid ? tab_pres_pfa : img_pres_pfa;
  assign pwr_pres_pass = tab_pres_valid ? tab_pres_pass : img_pres_pass;

  // Program commands and data: the scheduler pulls one program at a time
  assign pwr_prg_valid = tab_prg_valid || img_prg_valid;
  assign pwr_prg_pfa = tab_prg_valid ? tab_prg_pfa : img_prg_pfa;
  assign pwr_prg_tag = tab_prg_valid ? tab_prg_tag : img_prg_tag;
  assign pwr_pull_ready = tab_pull_ready || img_pull_ready;
  assign pwr_wd_valid = tab_wd_valid || img_wd_valid;
  assign pwr_wd_data = tab_wd_valid ? tab_wd_data : img_wd_data;
  assign pwr_wd_last = tab_wd_valid ? tab_wd_last : img_wd_last;

  wire apl_dmq_valid;
  wire drm_apl_dmq_ready;
  wire apl_dmq_write;
  wire [DRAM_ADDR_W-1:0] apl_dmq_addr;
  wire [DLEN_W-1:0] apl_dmq_len;
  wire [TAG_W-1:0] apl_dmq_tag;
  wire apl_dmw_valid;
  wire drm_apl_dmw_ready;
  wire [DATA_W-1:0] apl_dmw_data;
  wire [STRB_W-1:0] apl_dmw_strb;
  wire apl_dmw_last;

  iol_power_apply u_apply (
      .clk(clk),
      .rst_n(rst_n),
      .reg_base_l2p(reg_base_l2p),
      .reg_base_p2l(reg_base_p2l),
      .reg_base_seq(reg_base_seq),
      .map_ready(map_ready),
      .scn_frame_valid(scn_frame_valid),
      .apl_frame_ready(apl_frame_ready),
      .scn_frame_lfn(scn_frame_lfn),
      .scn_frame_seq(scn_frame_seq),
      .scn_frame_pfa(scn_frame_pfa),
      .apl_idle(apl_idle),
      .pwr_cnt_valid(pwr_cnt_valid),
      .map_pwr_cnt_ready(map_pwr_cnt_ready),
      .pwr_cnt_old_valid(pwr_cnt_old_valid),
      .pwr_cnt_old_block(pwr_cnt_old_block),
      .pwr_cnt_new_block(pwr_cnt_new_block),
      .apl_dmq_valid(apl_dmq_valid),
      .drm_apl_dmq_ready(drm_apl_dmq_ready),
      .apl_dmq_write(apl_dmq_write),
      .apl_dmq_addr(apl_dmq_addr),
      .apl_dmq_len(apl_dmq_len),
      .apl_dmq_tag(apl_dmq_tag),
      .apl_dmw_valid(apl_dmw_valid),
      .drm_apl_dmw_ready(drm_apl_dmw_ready),
      .apl_dmw_data(apl_dmw_data),
      .apl_dmw_strb(apl_dmw_strb),
      .apl_dmw_last(apl_dmw_last),
      .drm_apl_dmr_valid(drm_pwr_dmr_valid && !drm_pwr_dmr_tag[TAG_IMAGE_BIT]),
      .drm_apl_dmr_data(drm_pwr_dmr_data),
      .drm_apl_dmr_tag(drm_pwr_dmr_tag),
      .drm_apl_dmb_valid(drm_pwr_dmb_valid && !drm_pwr_dmb_tag[TAG_IMAGE_BIT])
  );

  // Block states: scan results first, then image releases
  wire release_valid;
  wire release_ready;
  wire [BLOCK_ID_W-1:0] release_block;
  wire [3:0] unused_release_count;

  // Release a die's restored table copy once a newer copy of the die has passed
  localparam [31:0] LAST_DIE_WIDE = NUM_DIES - 1;
  localparam [DIE_W-1:0] LAST_DIE = LAST_DIE_WIDE[DIE_W-1:0];
  reg [NUM_DIES-1:0] held_q;
  reg [NUM_DIES-1:0] held_due_q;
  reg [BLK_W-1:0] held_blk_q[0:NUM_DIES-1];
  reg [DIE_W-1:0] held_ptr_q;
  wire release_in_ready;
  wire [DIE_W-1:0] keep_die = tab_mark_block[BLOCK_ID_W-1:BLK_W];
  wire keep_take = tab_mark_ready && (tab_mark_kind == MARK_KEEP);
  wire [DIE_W-1:0] tab_pres_die = tab_pres_pfa[PFA_W-1:PFA_DIE_LSB];
  wire held_push = held_due_q[held_ptr_q] && !img_release_valid && release_in_ready;
  integer held_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= {NUM_DIES{1'b0}};
      held_due_q <= {NUM_DIES{1'b0}};
      held_ptr_q <= {DIE_W{1'b0}};
      for (held_index = 0; held_index < NUM_DIES; held_index = held_index + 1) begin
        held_blk_q[held_index] <= {BLK_W{1'b0}};
      end
    end else begin
      if (keep_take) begin
        held_q[keep_die] <= 1'b1;
        held_blk_q[keep_die] <= tab_mark_block[BLK_W-1:0];
      end
      if (tab_pres_valid && tab_pres_pass && held_q[tab_pres_die]) begin
        held_q[tab_pres_die] <= 1'b0;
        held_due_q[tab_pres_die] <= 1'b1;
      end
      if (held_push) begin
        held_due_q[held_ptr_q] <= 1'b0;
      end
      if (!held_due_q[held_ptr_q] || held_push) begin
        held_ptr_q <= (held_ptr_q == LAST_DIE) ? {DIE_W{1'b0}} : held_ptr_q + 1'b1;
      end
    end
  end

  iol_fifo #(
      .WIDTH(BLOCK_ID_W),
      .DEPTH(8)
  ) u_release_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(img_release_valid || held_push),
      .in_ready(release_in_ready),
      .in_data(img_release_valid ? img_release_block : {held_ptr_q, held_blk_q[held_ptr_q]}),
      .out_valid(release_valid),
      .out_ready(release_ready),
      .out_data(release_block),
      .count(unused_release_count)
  );

  assign pwr_mark_valid = scn_mark_valid || tab_mark_valid || release_valid;
  assign pwr_mark_block = scn_mark_valid ? scn_mark_block : tab_mark_valid ? tab_mark_block : release_block;
  assign pwr_mark_kind = scn_mark_valid ? (scn_mark_drain ? MARK_DRAIN : MARK_DATA) :
      tab_mark_valid ? tab_mark_kind : MARK_RELEASE;
  assign scn_mark_ready = scn_mark_valid && blk_pwr_mark_ready;
  assign tab_mark_ready = !scn_mark_valid && tab_mark_valid && blk_pwr_mark_ready;
  assign release_ready = !scn_mark_valid && !tab_mark_valid && release_valid && blk_pwr_mark_ready;

  // DRAM requests: a grant holds until taken, and write data follow their request's owner
  localparam PEND_W = 4;
  reg dmq_hold_q;
  reg dmq_hold_img_q;
  reg wr_owner_img_q;
  reg [PEND_W-1:0] wr_pending_q;

  wire wr_free = (wr_pending_q == {PEND_W{1'b0}});
  wire img_dmq_ok = img_dmq_valid && (!img_dmq_write || wr_free || wr_owner_img_q);
  wire apl_dmq_ok = apl_dmq_valid && (!apl_dmq_write || wr_free || !wr_owner_img_q);
  wire dmq_img = dmq_hold_q ? dmq_hold_img_q : img_dmq_ok;

  assign pwr_dmq_valid = dmq_hold_q || img_dmq_ok || apl_dmq_ok;
  assign pwr_dmq_write = dmq_img ? img_dmq_write : apl_dmq_write;
  assign pwr_dmq_addr = dmq_img ? img_dmq_addr : apl_dmq_addr;
  assign pwr_dmq_len = dmq_img ? img_dmq_len : apl_dmq_len;
  assign pwr_dmq_tag = dmq_img ? {1'b1, img_dmq_tag[TAG_W-2:0]} : {1'b0, apl_dmq_tag[TAG_W-2:0]};
  assign pwr_img_dmq_ready = dmq_img && drm_pwr_dmq_ready;
  assign drm_apl_dmq_ready = !dmq_img && drm_pwr_dmq_ready;

  wire dmq_take = pwr_dmq_valid && drm_pwr_dmq_ready;
  wire dmw_take_last = pwr_dmw_valid && drm_pwr_dmw_ready && pwr_dmw_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dmq_hold_q <= 1'b0;
      dmq_hold_img_q <= 1'b0;
      wr_owner_img_q <= 1'b0;
      wr_pending_q <= {PEND_W{1'b0}};
    end else begin
      dmq_hold_q <= pwr_dmq_valid && !drm_pwr_dmq_ready;
      dmq_hold_img_q <= dmq_img;
      if (dmq_take && pwr_dmq_write) begin
        wr_owner_img_q <= dmq_img;
      end
      if ((dmq_take && pwr_dmq_write) && !dmw_take_last) begin
        wr_pending_q <= wr_pending_q + 1'b1;
      end else if (!(dmq_take && pwr_dmq_write) && dmw_take_last) begin
        wr_pending_q <= wr_pending_q - 1'b1;
      end
    end
  end

  assign pwr_dmw_valid = !wr_free && (wr_owner_img_q ? img_dmw_valid : apl_dmw_valid);
  assign pwr_dmw_data = wr_owner_img_q ? img_dmw_data : apl_dmw_data;
  assign pwr_dmw_strb = wr_owner_img_q ? img_dmw_strb : apl_dmw_strb;
  assign pwr_dmw_last = wr_owner_img_q ? img_dmw_last : apl_dmw_last;
  assign pwr_img_dmw_ready = !wr_free && wr_owner_img_q && drm_pwr_dmw_ready;
  assign drm_apl_dmw_ready = !wr_free && !wr_owner_img_q && drm_pwr_dmw_ready;

  // NAND reads, with read data routed by the image bit of the tag
  reg nrd_hold_q;
  reg nrd_hold_img_q;
  wire nrd_img = nrd_hold_q ? nrd_hold_img_q : img_nrd_valid;

  // The table restore reads only after the scan has ended
  wire rec_nrd_valid = restore_busy ? tab_nrd_valid : scn_nrd_valid;
  wire [PFA_W-1:0] rec_nrd_pfa = restore_busy ? tab_nrd_pfa : scn_nrd_pfa;
  wire [FRAMES_PER_PAIR-1:0] rec_nrd_fmask = restore_busy ? tab_nrd_fmask : scn_nrd_fmask;
  wire [NTAG_W-1:0] rec_nrd_tag = restore_busy ? tab_nrd_tag : scn_nrd_tag;

  assign pwr_nrd_valid = nrd_hold_q || img_nrd_valid || rec_nrd_valid;
  assign pwr_nrd_pfa = nrd_img ? img_nrd_pfa : rec_nrd_pfa;
  assign pwr_nrd_fmask = nrd_img ? img_nrd_fmask : rec_nrd_fmask;
  assign pwr_nrd_host = nrd_img && img_nrd_host;
  assign pwr_nrd_tag = nrd_img ? {NCLIENT_POWER, 1'b1, img_nrd_tag[NTAG_IMAGE_BIT-1:0]} :
      {NCLIENT_POWER, 1'b0, rec_nrd_tag[NTAG_IMAGE_BIT-1:0]};
  assign pwr_img_nrd_ready = nrd_img && sch_pwr_nrd_ready;
  assign scn_nrd_ready = !nrd_img && !restore_busy && sch_pwr_nrd_ready;
  assign tab_nrd_ready = !nrd_img && restore_busy && sch_pwr_nrd_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nrd_hold_q <= 1'b0;
      nrd_hold_img_q <= 1'b0;
    end else begin
      nrd_hold_q <= pwr_nrd_valid && !sch_pwr_nrd_ready;
      nrd_hold_img_q <= nrd_img;
    end
  end

  assign pwr_rd_ready = sch_pwr_rd_user[NRD_TAG_LSB+NTAG_IMAGE_BIT] ? img_rd_ready :
      restore_busy ? tab_rd_ready : scn_rd_ready;

  // Failed programs of both halves reach the log one per cycle, as their results do
  assign pwr_err_valid = tab_err_valid || img_err_valid;
  assign pwr_err_code = tab_err_valid ? tab_err_code : img_err_code;
  assign pwr_err_info = tab_err_valid ? tab_err_info : img_err_info;

  // Fields the wrapper does not use
  wire unused_inputs = ^{
    img_dmq_tag[TAG_W-1],
    apl_dmq_tag[TAG_W-1],
    img_nrd_tag[NTAG_W-1:NTAG_IMAGE_BIT],
    rec_nrd_tag[NTAG_W-1:NTAG_IMAGE_BIT],
    unused_release_count
  };

endmodule
