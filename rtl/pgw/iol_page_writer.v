// Page writer

module iol_page_writer (
    clk,
    rst_n,
    // region bases
    reg_base_cache,
    reg_base_staging,
    // evictor jobs
    evc_job_valid,
    pgw_evc_job_ready,
    evc_job_lfn,
    evc_job_way,
    evc_job_vmask,
    evc_job_src_valid,
    evc_job_src_pfa,
    evc_job_seq_valid,
    evc_job_seq,
    evc_job_die,
    pgw_evc_done_valid,
    pgw_evc_done_lfn,
    pgw_evc_done_ok,
    // garbage collector jobs
    gc_job_valid,
    pgw_gc_job_ready,
    gc_job_lfn,
    gc_job_way,
    gc_job_vmask,
    gc_job_src_valid,
    gc_job_src_pfa,
    gc_job_seq_valid,
    gc_job_seq,
    gc_job_die,
    pgw_gc_done_valid,
    pgw_gc_done_lfn,
    pgw_gc_done_ok,
    // directory operations
    pgw_dop_valid,
    pgw_dop_ready,
    pgw_dop_code,
    pgw_dop_lfn,
    pgw_dop_way,
    pgw_dop_mask,
    pgw_dop_mask2,
    pgw_dop_flags,
    dir_pgw_rsp_valid,
    dir_pgw_rsp_code,
    dir_pgw_rsp_way,
    dir_pgw_rsp_lfn,
    dir_pgw_rsp_vmask,
    dir_pgw_rsp_dmask,
    dir_pgw_rsp_flags,
    // block manager
    pgw_alloc_valid,
    blk_pgw_alloc_ready,
    pgw_alloc_stream,
    pgw_alloc_die,
    blk_pgw_alloc_rsp_valid,
    blk_pgw_alloc_rsp_ok,
    blk_pgw_alloc_rsp_pfa,
    pgw_pres_valid,
    pgw_pres_pfa,
    pgw_pres_pass,
    // mapping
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
    // hole reads
    pgw_nrd_valid,
    sch_pgw_nrd_ready,
    pgw_nrd_pfa,
    pgw_nrd_fmask,
    pgw_nrd_host,
    pgw_nrd_tag,
    sch_pgw_rd_valid,
    pgw_rd_ready,
    sch_pgw_rd_data,
    sch_pgw_rd_last,
    sch_pgw_rd_user,
    // programs
    pgw_prg_valid,
    sch_pgw_prg_ready,
    pgw_prg_pfa,
    pgw_prg_tag,
    sch_pgw_pull_valid,
    sch_pgw_pull_tag,
    pgw_pull_ready,
    pgw_wd_valid,
    sch_pgw_wd_ready,
    pgw_wd_data,
    pgw_wd_last,
    sch_pgw_cpl_valid,
    sch_pgw_cpl_tag,
    sch_pgw_cpl_pass,
    // DRAM
    pgw_dmq_valid,
    drm_pgw_dmq_ready,
    pgw_dmq_write,
    pgw_dmq_addr,
    pgw_dmq_len,
    pgw_dmq_tag,
    pgw_dmw_valid,
    drm_pgw_dmw_ready,
    pgw_dmw_data,
    pgw_dmw_strb,
    pgw_dmw_last,
    drm_pgw_dmr_valid,
    drm_pgw_dmr_data,
    drm_pgw_dmr_last,
    drm_pgw_dmr_tag,
    drm_pgw_dmb_valid,
    drm_pgw_dmb_tag,
    // sequence numbers and power fail
    pwr_seq_valid,
    pwr_seq_value,
    pgw_seq_next,
    pwr_stop,
    // error log
    pgw_err_valid,
    pgw_err_code,
    pgw_err_info
);

  parameter NUM_DIES = 16;
  parameter NUM_SETS = 2048;

  `include "iol_defs.vh"
  `include "iol_nand.vh"

  localparam BASE_W = DRAM_ADDR_W - 12;

  input clk;
  input rst_n;

  input [BASE_W-1:0] reg_base_cache;
  input [BASE_W-1:0] reg_base_staging;

  input evc_job_valid;
  output pgw_evc_job_ready;
  input [LFN_W-1:0] evc_job_lfn;
  input [WAY_W-1:0] evc_job_way;
  input [LINE_MASK_W-1:0] evc_job_vmask;
  input evc_job_src_valid;
  input [PFA_W-1:0] evc_job_src_pfa;
  input evc_job_seq_valid;
  input [SEQ_W-1:0] evc_job_seq;
  input [DIE_W-1:0] evc_job_die;
  output pgw_evc_done_valid;
  output [LFN_W-1:0] pgw_evc_done_lfn;
  output pgw_evc_done_ok;

  input gc_job_valid;
  output pgw_gc_job_ready;
  input [LFN_W-1:0] gc_job_lfn;
  input [WAY_W-1:0] gc_job_way;
  input [LINE_MASK_W-1:0] gc_job_vmask;
  input gc_job_src_valid;
  input [PFA_W-1:0] gc_job_src_pfa;
  input gc_job_seq_valid;
  input [SEQ_W-1:0] gc_job_seq;
  input [DIE_W-1:0] gc_job_die;
  output pgw_gc_done_valid;
  output [LFN_W-1:0] pgw_gc_done_lfn;
  output pgw_gc_done_ok;

  output pgw_dop_valid;
  input pgw_dop_ready;
  output [DOP_W-1:0] pgw_dop_code;
  output [LFN_W-1:0] pgw_dop_lfn;
  output [WAY_W-1:0] pgw_dop_way;
  output [LINE_MASK_W-1:0] pgw_dop_mask;
  output [LINE_MASK_W-1:0] pgw_dop_mask2;
  output [DFLAG_W-1:0] pgw_dop_flags;
  input dir_pgw_rsp_valid;
  input [DRSP_W-1:0] dir_pgw_rsp_code;
  input [WAY_W-1:0] dir_pgw_rsp_way;
  input [LFN_W-1:0] dir_pgw_rsp_lfn;
  input [LINE_MASK_W-1:0] dir_pgw_rsp_vmask;
  input [LINE_MASK_W-1:0] dir_pgw_rsp_dmask;
  input [WFLAG_W-1:0] dir_pgw_rsp_flags;

  output pgw_alloc_valid;
  input blk_pgw_alloc_ready;
  output [STREAM_W-1:0] pgw_alloc_stream;
  output [DIE_W-1:0] pgw_alloc_die;
  input blk_pgw_alloc_rsp_valid;
  input blk_pgw_alloc_rsp_ok;
  input [PFA_W-1:0] blk_pgw_alloc_rsp_pfa;
  output pgw_pres_valid;
  output [PFA_W-1:0] pgw_pres_pfa;
  output pgw_pres_pass;

  output pgw_map_valid;
  input map_pgw_ready;
  output [MOP_W-1:0] pgw_map_code;
  output [LFN_W-1:0] pgw_map_lfn;
  output [PFA_W-1:0] pgw_map_pfa;
  output [PFA_W-1:0] pgw_map_old;
  output pgw_map_mapped;
  output [SEQ_W-1:0] pgw_map_seq;
  output [TAG_W-1:0] pgw_map_tag;
  input map_pgw_rsp_valid;
  input [TAG_W-1:0] map_pgw_rsp_tag;
  input map_pgw_rsp_mapped;
  input [PFA_W-1:0] map_pgw_rsp_pfa;
  input map_pgw_rsp_ok;

  output pgw_nrd_valid;
  input sch_pgw_nrd_ready;
  output [PFA_W-1:0] pgw_nrd_pfa;
  output [FRAMES_PER_PAIR-1:0] pgw_nrd_fmask;
  output pgw_nrd_host;
  output [NTAG_W-1:0] pgw_nrd_tag;
  input sch_pgw_rd_valid;
  output pgw_rd_ready;
  input [DATA_W-1:0] sch_pgw_rd_data;
  input sch_pgw_rd_last;
  input [NRD_USER_W-1:0] sch_pgw_rd_user;

  output pgw_prg_valid;
  input sch_pgw_prg_ready;
  output [PFA_W-1:0] pgw_prg_pfa;
  output [NTAG_W-1:0] pgw_prg_tag;
  input sch_pgw_pull_valid;
  input [NTAG_W-1:0] sch_pgw_pull_tag;
  output pgw_pull_ready;
  output pgw_wd_valid;
  input sch_pgw_wd_ready;
  output [DATA_W-1:0] pgw_wd_data;
  output pgw_wd_last;
  input sch_pgw_cpl_valid;
  input [NTAG_W-1:0] sch_pgw_cpl_tag;
  input sch_pgw_cpl_pass;

  output pgw_dmq_valid;
  input drm_pgw_dmq_ready;
  output pgw_dmq_write;
  output [DRAM_ADDR_W-1:0] pgw_dmq_addr;
  output [DLEN_W-1:0] pgw_dmq_len;
  output [TAG_W-1:0] pgw_dmq_tag;
  output pgw_dmw_valid;
  input drm_pgw_dmw_ready;
  output [DATA_W-1:0] pgw_dmw_data;
  output [STRB_W-1:0] pgw_dmw_strb;
  output pgw_dmw_last;
  input drm_pgw_dmr_valid;
  input [DATA_W-1:0] drm_pgw_dmr_data;
  input drm_pgw_dmr_last;
  input [TAG_W-1:0] drm_pgw_dmr_tag;
  input drm_pgw_dmb_valid;
  input [TAG_W-1:0] drm_pgw_dmb_tag;

  input pwr_seq_valid;
  input [SEQ_W-1:0] pwr_seq_value;
  output [SEQ_W-1:0] pgw_seq_next;
  input pwr_stop;

  output pgw_err_valid;
  output [ERR_CODE_W-1:0] pgw_err_code;
  output [ERR_INFO_W-1:0] pgw_err_info;

endmodule
