// Evictor

module iol_evict (
    clk,
    rst_n,
    // budgets
    reg_frame_budget,
    reg_frame_high,
    reg_line_budget,
    reg_line_high,
    // directory counters and demand
    dir_dirty_frames,
    dir_dirty_lines,
    dir_evc_demand_valid,
    dir_evc_demand_set,
    // directory operations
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
    // frame jobs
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
    // persistence flush and power fail
    flush_req,
    evc_flush_ack,
    pwr_stop
);

  parameter NUM_SETS = 2048;

  `include "iol_defs.vh"

  input clk;
  input rst_n;

  input [FRAME_ID_W:0] reg_frame_budget;
  input [FRAME_ID_W:0] reg_frame_high;
  input [FRAME_ID_W+LINE_W:0] reg_line_budget;
  input [FRAME_ID_W+LINE_W:0] reg_line_high;

  input [FRAME_ID_W:0] dir_dirty_frames;
  input [FRAME_ID_W+LINE_W:0] dir_dirty_lines;
  input dir_evc_demand_valid;
  input [SET_W-1:0] dir_evc_demand_set;

  output evc_dop_valid;
  input evc_dop_ready;
  output [DOP_W-1:0] evc_dop_code;
  output [LFN_W-1:0] evc_dop_lfn;
  output [WAY_W-1:0] evc_dop_way;
  output [LINE_MASK_W-1:0] evc_dop_mask;
  output [LINE_MASK_W-1:0] evc_dop_mask2;
  output [DFLAG_W-1:0] evc_dop_flags;
  input dir_evc_rsp_valid;
  input [DRSP_W-1:0] dir_evc_rsp_code;
  input [WAY_W-1:0] dir_evc_rsp_way;
  input [LFN_W-1:0] dir_evc_rsp_lfn;
  input [LINE_MASK_W-1:0] dir_evc_rsp_vmask;
  input [LINE_MASK_W-1:0] dir_evc_rsp_dmask;
  input [WFLAG_W-1:0] dir_evc_rsp_flags;

  output evc_job_valid;
  input pgw_evc_job_ready;
  output [LFN_W-1:0] evc_job_lfn;
  output [WAY_W-1:0] evc_job_way;
  output [LINE_MASK_W-1:0] evc_job_vmask;
  output evc_job_src_valid;
  output [PFA_W-1:0] evc_job_src_pfa;
  output evc_job_seq_valid;
  output [SEQ_W-1:0] evc_job_seq;
  output [DIE_W-1:0] evc_job_die;
  input pgw_evc_done_valid;
  input [LFN_W-1:0] pgw_evc_done_lfn;
  input pgw_evc_done_ok;

  input flush_req;
  output evc_flush_ack;
  input pwr_stop;

endmodule
