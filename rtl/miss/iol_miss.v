// Miss handler

module iol_miss (
    clk,
    rst_n,
    // region bases
    reg_base_cache,
    reg_base_poison,
    // miss events
    dir_mis_valid,
    dir_mis_code,
    dir_mis_lfn,
    dir_mis_way,
    dir_mis_line,
    dir_mis_tag,
    dir_mis_bmask,
    mis_dir_space,
    mis_dir_credit,
    // directory operations
    mis_dop_valid,
    mis_dop_ready,
    mis_dop_code,
    mis_dop_lfn,
    mis_dop_way,
    mis_dop_mask,
    mis_dop_mask2,
    mis_dop_flags,
    dir_mis_rsp_valid,
    dir_mis_rsp_code,
    dir_mis_rsp_way,
    dir_mis_rsp_lfn,
    dir_mis_rsp_vmask,
    dir_mis_rsp_dmask,
    dir_mis_rsp_flags,
    // replay and read-around data
    mis_hst_replay_valid,
    mis_hst_replay_tag,
    mis_hrd_valid,
    mis_hrd_ready,
    mis_hrd_tag,
    mis_hrd_beat,
    mis_hrd_data,
    mis_hrd_err,
    // mapping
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
    // NAND reads
    mis_nrd_valid,
    sch_mis_nrd_ready,
    mis_nrd_pfa,
    mis_nrd_fmask,
    mis_nrd_host,
    mis_nrd_tag,
    sch_mis_rd_valid,
    mis_rd_ready,
    sch_mis_rd_data,
    sch_mis_rd_last,
    sch_mis_rd_user,
    // DRAM
    mis_dmq_valid,
    drm_mis_dmq_ready,
    mis_dmq_write,
    mis_dmq_addr,
    mis_dmq_len,
    mis_dmq_tag,
    mis_dmw_valid,
    drm_mis_dmw_ready,
    mis_dmw_data,
    mis_dmw_strb,
    mis_dmw_last,
    drm_mis_dmr_valid,
    drm_mis_dmr_data,
    drm_mis_dmr_last,
    drm_mis_dmr_tag,
    drm_mis_dmb_valid,
    drm_mis_dmb_tag,
    // error log
    mis_err_valid,
    mis_err_code,
    mis_err_info
);

  parameter MISS_ENTRIES = 32;
  parameter NUM_SETS = 2048;

  `include "iol_defs.vh"
  `include "iol_nand.vh"

  localparam BASE_W = DRAM_ADDR_W - 12;

  input clk;
  input rst_n;

  input [BASE_W-1:0] reg_base_cache;
  input [BASE_W-1:0] reg_base_poison;

  input dir_mis_valid;
  input [MEV_W-1:0] dir_mis_code;
  input [LFN_W-1:0] dir_mis_lfn;
  input [WAY_W-1:0] dir_mis_way;
  input [LINE_W-1:0] dir_mis_line;
  input [TAG_W-1:0] dir_mis_tag;
  input [BYTE_MASK_W-1:0] dir_mis_bmask;
  output mis_dir_space;
  output mis_dir_credit;

  output mis_dop_valid;
  input mis_dop_ready;
  output [DOP_W-1:0] mis_dop_code;
  output [LFN_W-1:0] mis_dop_lfn;
  output [WAY_W-1:0] mis_dop_way;
  output [LINE_MASK_W-1:0] mis_dop_mask;
  output [LINE_MASK_W-1:0] mis_dop_mask2;
  output [DFLAG_W-1:0] mis_dop_flags;
  input dir_mis_rsp_valid;
  input [DRSP_W-1:0] dir_mis_rsp_code;
  input [WAY_W-1:0] dir_mis_rsp_way;
  input [LFN_W-1:0] dir_mis_rsp_lfn;
  input [LINE_MASK_W-1:0] dir_mis_rsp_vmask;
  input [LINE_MASK_W-1:0] dir_mis_rsp_dmask;
  input [WFLAG_W-1:0] dir_mis_rsp_flags;

  output mis_hst_replay_valid;
  output [RTAG_W-1:0] mis_hst_replay_tag;
  output mis_hrd_valid;
  input mis_hrd_ready;
  output [RTAG_W-1:0] mis_hrd_tag;
  output mis_hrd_beat;
  output [DATA_W-1:0] mis_hrd_data;
  output mis_hrd_err;

  output mis_map_valid;
  input map_mis_ready;
  output [MOP_W-1:0] mis_map_code;
  output [LFN_W-1:0] mis_map_lfn;
  output [PFA_W-1:0] mis_map_pfa;
  output [PFA_W-1:0] mis_map_old;
  output mis_map_mapped;
  output [SEQ_W-1:0] mis_map_seq;
  output [TAG_W-1:0] mis_map_tag;
  input map_mis_rsp_valid;
  input [TAG_W-1:0] map_mis_rsp_tag;
  input map_mis_rsp_mapped;
  input [PFA_W-1:0] map_mis_rsp_pfa;
  input map_mis_rsp_ok;

  output mis_nrd_valid;
  input sch_mis_nrd_ready;
  output [PFA_W-1:0] mis_nrd_pfa;
  output [FRAMES_PER_PAIR-1:0] mis_nrd_fmask;
  output mis_nrd_host;
  output [NTAG_W-1:0] mis_nrd_tag;
  input sch_mis_rd_valid;
  output mis_rd_ready;
  input [DATA_W-1:0] sch_mis_rd_data;
  input sch_mis_rd_last;
  input [NRD_USER_W-1:0] sch_mis_rd_user;

  output mis_dmq_valid;
  input drm_mis_dmq_ready;
  output mis_dmq_write;
  output [DRAM_ADDR_W-1:0] mis_dmq_addr;
  output [DLEN_W-1:0] mis_dmq_len;
  output [TAG_W-1:0] mis_dmq_tag;
  output mis_dmw_valid;
  input drm_mis_dmw_ready;
  output [DATA_W-1:0] mis_dmw_data;
  output [STRB_W-1:0] mis_dmw_strb;
  output mis_dmw_last;
  input drm_mis_dmr_valid;
  input [DATA_W-1:0] drm_mis_dmr_data;
  input drm_mis_dmr_last;
  input [TAG_W-1:0] drm_mis_dmr_tag;
  input drm_mis_dmb_valid;
  input [TAG_W-1:0] drm_mis_dmb_tag;

  output mis_err_valid;
  output [ERR_CODE_W-1:0] mis_err_code;
  output [ERR_INFO_W-1:0] mis_err_info;

endmodule
