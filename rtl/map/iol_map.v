// Mapping

module iol_map (
    clk,
    rst_n,
    // region bases
    reg_base_l2p,
    reg_base_p2l,
    reg_base_journal,
    // miss handler
    mis_map_valid,
    map_mis_ready,
    mis_map_code,
    mis_map_lfn,
    mis_map_pfa,
    mis_map_old,
    mis_map_mapped,
    mis_map_seq,
    mis_map_tag,
    map_mis_rsp_valid,
    map_mis_rsp_tag,
    map_mis_rsp_mapped,
    map_mis_rsp_pfa,
    map_mis_rsp_ok,
    // page writer
    pgw_map_valid,
    map_pgw_ready,
    pgw_map_code,
    pgw_map_lfn,
    pgw_map_pfa,
    pgw_map_old,
    pgw_map_mapped,
    pgw_map_seq,
    pgw_map_tag,
    map_pgw_rsp_valid,
    map_pgw_rsp_tag,
    map_pgw_rsp_mapped,
    map_pgw_rsp_pfa,
    map_pgw_rsp_ok,
    // garbage collector
    gc_map_valid,
    map_gc_ready,
    gc_map_code,
    gc_map_lfn,
    gc_map_pfa,
    gc_map_old,
    gc_map_mapped,
    gc_map_seq,
    gc_map_tag,
    map_gc_rsp_valid,
    map_gc_rsp_tag,
    map_gc_rsp_mapped,
    map_gc_rsp_pfa,
    map_gc_rsp_ok,
    // power-loss unit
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
    drm_map_dmr_valid,
    drm_map_dmr_data,
    drm_map_dmr_last,
    drm_map_dmr_tag,
    drm_map_dmb_valid,
    drm_map_dmb_tag,
    // valid counts
    map_blk_vc_valid,
    map_blk_vc_block,
    map_blk_vc_count,
    map_blk_vc_idle,
    // status
    map_ready,
    reg_query_block,
    map_query_vcount,
    // error log
    map_err_valid,
    map_err_code,
    map_err_info
);

  parameter NUM_DIES = 16;
  parameter BLOCKS = 2048;
  parameter PAGES = 2048;
  parameter MAP_LINES = 1024;
  parameter LOGICAL_FRAMES = 472446402;

  `include "iol_defs.vh"

  localparam BASE_W = DRAM_ADDR_W - 12;

  input clk;
  input rst_n;

  input [BASE_W-1:0] reg_base_l2p;
  input [BASE_W-1:0] reg_base_p2l;
  input [BASE_W-1:0] reg_base_journal;

  input mis_map_valid;
  output map_mis_ready;
  input [MOP_W-1:0] mis_map_code;
  input [LFN_W-1:0] mis_map_lfn;
  input [PFA_W-1:0] mis_map_pfa;
  input [PFA_W-1:0] mis_map_old;
  input mis_map_mapped;
  input [SEQ_W-1:0] mis_map_seq;
  input [TAG_W-1:0] mis_map_tag;
  output map_mis_rsp_valid;
  output [TAG_W-1:0] map_mis_rsp_tag;
  output map_mis_rsp_mapped;
  output [PFA_W-1:0] map_mis_rsp_pfa;
  output map_mis_rsp_ok;

  input pgw_map_valid;
  output map_pgw_ready;
  input [MOP_W-1:0] pgw_map_code;
  input [LFN_W-1:0] pgw_map_lfn;
  input [PFA_W-1:0] pgw_map_pfa;
  input [PFA_W-1:0] pgw_map_old;
  input pgw_map_mapped;
  input [SEQ_W-1:0] pgw_map_seq;
  input [TAG_W-1:0] pgw_map_tag;
  output map_pgw_rsp_valid;
  output [TAG_W-1:0] map_pgw_rsp_tag;
  output map_pgw_rsp_mapped;
  output [PFA_W-1:0] map_pgw_rsp_pfa;
  output map_pgw_rsp_ok;

  input gc_map_valid;
  output map_gc_ready;
  input [MOP_W-1:0] gc_map_code;
  input [LFN_W-1:0] gc_map_lfn;
  input [PFA_W-1:0] gc_map_pfa;
  input [PFA_W-1:0] gc_map_old;
  input gc_map_mapped;
  input [SEQ_W-1:0] gc_map_seq;
  input [TAG_W-1:0] gc_map_tag;
  output map_gc_rsp_valid;
  output [TAG_W-1:0] map_gc_rsp_tag;
  output map_gc_rsp_mapped;
  output [PFA_W-1:0] map_gc_rsp_pfa;
  output map_gc_rsp_ok;

  input pwr_map_valid;
  output map_pwr_ready;
  input [MOP_W-1:0] pwr_map_code;
  input [LFN_W-1:0] pwr_map_lfn;
  input [PFA_W-1:0] pwr_map_pfa;
  input [PFA_W-1:0] pwr_map_old;
  input pwr_map_mapped;
  input [SEQ_W-1:0] pwr_map_seq;
  input [TAG_W-1:0] pwr_map_tag;
  output map_pwr_rsp_valid;
  output [TAG_W-1:0] map_pwr_rsp_tag;
  output map_pwr_rsp_mapped;
  output [PFA_W-1:0] map_pwr_rsp_pfa;
  output map_pwr_rsp_ok;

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
  input drm_map_dmr_valid;
  input [DATA_W-1:0] drm_map_dmr_data;
  input drm_map_dmr_last;
  input [TAG_W-1:0] drm_map_dmr_tag;
  input drm_map_dmb_valid;
  input [TAG_W-1:0] drm_map_dmb_tag;

  output map_blk_vc_valid;
  output [BLOCK_ID_W-1:0] map_blk_vc_block;
  output [VCOUNT_W-1:0] map_blk_vc_count;
  output map_blk_vc_idle;

  output map_ready;
  input [BLOCK_ID_W-1:0] reg_query_block;
  output [VCOUNT_W-1:0] map_query_vcount;

  output map_err_valid;
  output [ERR_CODE_W-1:0] map_err_code;
  output [ERR_INFO_W-1:0] map_err_info;

endmodule
