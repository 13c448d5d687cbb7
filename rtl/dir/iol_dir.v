// Frame directory

module iol_dir (
    clk,
    rst_n,
    // host line operations
    hst_dop_valid,
    hst_dop_ready,
    hst_dop_write,
    hst_dop_lfn,
    hst_dop_line,
    hst_dop_tag,
    hst_dop_bmask,
    dir_hst_rsp_valid,
    dir_hst_rsp_code,
    dir_hst_rsp_tag,
    // miss handler operations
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
    // evictor operations
    evc_dop_valid,
    evc_dop_ready,
    evc_dop_code,
    evc_dop_lfn,
    evc_dop_way,
    evc_dop_mask,
    evc_dop_mask2,
    evc_dop_flags,
    dir_evc_rsp_valid,
    dir_evc_rsp_code,
    dir_evc_rsp_way,
    dir_evc_rsp_lfn,
    dir_evc_rsp_vmask,
    dir_evc_rsp_dmask,
    dir_evc_rsp_flags,
    // page writer operations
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
    // garbage collector operations
    gc_dop_valid,
    gc_dop_ready,
    gc_dop_code,
    gc_dop_lfn,
    gc_dop_way,
    gc_dop_mask,
    gc_dop_mask2,
    gc_dop_flags,
    dir_gc_rsp_valid,
    dir_gc_rsp_code,
    dir_gc_rsp_way,
    dir_gc_rsp_lfn,
    dir_gc_rsp_vmask,
    dir_gc_rsp_dmask,
    dir_gc_rsp_flags,
    // power-loss unit operations
    pwr_dop_valid,
    pwr_dop_ready,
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
    // host hits to the DRAM port
    dir_drd_valid,
    drm_drd_ready,
    dir_drd_frame,
    dir_drd_line,
    dir_drd_tag,
    dir_drd_poison,
    dir_dwr_valid,
    drm_dwr_ready,
    dir_dwr_frame,
    dir_dwr_line,
    dir_dwr_tag,
    dir_dwr_poison,
    // demand cleaning
    dir_evc_demand_valid,
    dir_evc_demand_set,
    // budgets and counters
    reg_frame_budget,
    reg_line_budget,
    dir_dirty_frames,
    dir_dirty_lines
);

  parameter NUM_SETS = 2048;
  parameter MISS_ENTRIES = 32;

  `include "iol_defs.vh"

  localparam MISS_CNT_W = $clog2(MISS_ENTRIES + 1);

  input clk;
  input rst_n;

  input hst_dop_valid;
  output hst_dop_ready;
  input hst_dop_write;
  input [LFN_W-1:0] hst_dop_lfn;
  input [LINE_W-1:0] hst_dop_line;
  input [TAG_W-1:0] hst_dop_tag;
  input [BYTE_MASK_W-1:0] hst_dop_bmask;
  output dir_hst_rsp_valid;
  output [DRSP_W-1:0] dir_hst_rsp_code;
  output [TAG_W-1:0] dir_hst_rsp_tag;

  input mis_dop_valid;
  output mis_dop_ready;
  input [DOP_W-1:0] mis_dop_code;
  input [LFN_W-1:0] mis_dop_lfn;
  input [WAY_W-1:0] mis_dop_way;
  input [LINE_MASK_W-1:0] mis_dop_mask;
  input [LINE_MASK_W-1:0] mis_dop_mask2;
  input [DFLAG_W-1:0] mis_dop_flags;
  output dir_mis_rsp_valid;
  output [DRSP_W-1:0] dir_mis_rsp_code;
  output [WAY_W-1:0] dir_mis_rsp_way;
  output [LFN_W-1:0] dir_mis_rsp_lfn;
  output [LINE_MASK_W-1:0] dir_mis_rsp_vmask;
  output [LINE_MASK_W-1:0] dir_mis_rsp_dmask;
  output [WFLAG_W-1:0] dir_mis_rsp_flags;

  input evc_dop_valid;
  output evc_dop_ready;
  input [DOP_W-1:0] evc_dop_code;
  input [LFN_W-1:0] evc_dop_lfn;
  input [WAY_W-1:0] evc_dop_way;
  input [LINE_MASK_W-1:0] evc_dop_mask;
  input [LINE_MASK_W-1:0] evc_dop_mask2;
  input [DFLAG_W-1:0] evc_dop_flags;
  output dir_evc_rsp_valid;
  output [DRSP_W-1:0] dir_evc_rsp_code;
  output [WAY_W-1:0] dir_evc_rsp_way;
  output [LFN_W-1:0] dir_evc_rsp_lfn;
  output [LINE_MASK_W-1:0] dir_evc_rsp_vmask;
  output [LINE_MASK_W-1:0] dir_evc_rsp_dmask;
  output [WFLAG_W-1:0] dir_evc_rsp_flags;

  input pgw_dop_valid;
  output pgw_dop_ready;
  input [DOP_W-1:0] pgw_dop_code;
  input [LFN_W-1:0] pgw_dop_lfn;
  input [WAY_W-1:0] pgw_dop_way;
  input [LINE_MASK_W-1:0] pgw_dop_mask;
  input [LINE_MASK_W-1:0] pgw_dop_mask2;
  input [DFLAG_W-1:0] pgw_dop_flags;
  output dir_pgw_rsp_valid;
  output [DRSP_W-1:0] dir_pgw_rsp_code;
  output [WAY_W-1:0] dir_pgw_rsp_way;
  output [LFN_W-1:0] dir_pgw_rsp_lfn;
  output [LINE_MASK_W-1:0] dir_pgw_rsp_vmask;
  output [LINE_MASK_W-1:0] dir_pgw_rsp_dmask;
  output [WFLAG_W-1:0] dir_pgw_rsp_flags;

  input gc_dop_valid;
  output gc_dop_ready;
  input [DOP_W-1:0] gc_dop_code;
  input [LFN_W-1:0] gc_dop_lfn;
  input [WAY_W-1:0] gc_dop_way;
  input [LINE_MASK_W-1:0] gc_dop_mask;
  input [LINE_MASK_W-1:0] gc_dop_mask2;
  input [DFLAG_W-1:0] gc_dop_flags;
  output dir_gc_rsp_valid;
  output [DRSP_W-1:0] dir_gc_rsp_code;
  output [WAY_W-1:0] dir_gc_rsp_way;
  output [LFN_W-1:0] dir_gc_rsp_lfn;
  output [LINE_MASK_W-1:0] dir_gc_rsp_vmask;
  output [LINE_MASK_W-1:0] dir_gc_rsp_dmask;
  output [WFLAG_W-1:0] dir_gc_rsp_flags;

  input pwr_dop_valid;
  output pwr_dop_ready;
  input [DOP_W-1:0] pwr_dop_code;
  input [LFN_W-1:0] pwr_dop_lfn;
  input [WAY_W-1:0] pwr_dop_way;
  input [LINE_MASK_W-1:0] pwr_dop_mask;
  input [LINE_MASK_W-1:0] pwr_dop_mask2;
  input [DFLAG_W-1:0] pwr_dop_flags;
  output dir_pwr_rsp_valid;
  output [DRSP_W-1:0] dir_pwr_rsp_code;
  output [WAY_W-1:0] dir_pwr_rsp_way;
  output [LFN_W-1:0] dir_pwr_rsp_lfn;
  output [LINE_MASK_W-1:0] dir_pwr_rsp_vmask;
  output [LINE_MASK_W-1:0] dir_pwr_rsp_dmask;
  output [WFLAG_W-1:0] dir_pwr_rsp_flags;

  output dir_mis_valid;
  output [MEV_W-1:0] dir_mis_code;
  output [LFN_W-1:0] dir_mis_lfn;
  output [WAY_W-1:0] dir_mis_way;
  output [LINE_W-1:0] dir_mis_line;
  output [TAG_W-1:0] dir_mis_tag;
  output [BYTE_MASK_W-1:0] dir_mis_bmask;
  input mis_dir_space;
  input mis_dir_credit;

  output dir_drd_valid;
  input drm_drd_ready;
  output [FRAME_ID_W-1:0] dir_drd_frame;
  output [LINE_W-1:0] dir_drd_line;
  output [RTAG_W-1:0] dir_drd_tag;
  output dir_drd_poison;
  output dir_dwr_valid;
  input drm_dwr_ready;
  output [FRAME_ID_W-1:0] dir_dwr_frame;
  output [LINE_W-1:0] dir_dwr_line;
  output [WTAG_W-1:0] dir_dwr_tag;
  output dir_dwr_poison;

  output dir_evc_demand_valid;
  output [SET_W-1:0] dir_evc_demand_set;

  input [FRAME_ID_W:0] reg_frame_budget;
  input [FRAME_ID_W+LINE_W:0] reg_line_budget;
  output [FRAME_ID_W:0] dir_dirty_frames;
  output [FRAME_ID_W+LINE_W:0] dir_dirty_lines;

endmodule
