// Block manager

module iol_block (
    clk,
    rst_n,
    // watermarks
    reg_gc_low,
    reg_gc_high,
    reg_gc_reserve,
    reg_wear_delta,
    reg_wear_enable,
    // page writer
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
    // power-loss unit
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
    // valid counts
    map_blk_vc_valid,
    map_blk_vc_block,
    map_blk_vc_count,
    map_blk_vc_idle,
    // erases
    blk_ers_valid,
    sch_ers_ready,
    blk_ers_pfa,
    blk_ers_tag,
    sch_blk_cpl_valid,
    sch_blk_cpl_tag,
    sch_blk_cpl_pass,
    // victims
    gc_vic_valid,
    blk_gc_vic_ready,
    gc_vic_die,
    gc_vic_policy,
    blk_gc_vic_rsp_valid,
    blk_gc_vic_rsp_ok,
    blk_gc_vic_rsp_pfa,
    gc_vic_done_valid,
    gc_vic_done_pfa,
    // status
    blk_gc_need,
    blk_free_blocks,
    blk_ready,
    reg_query_block,
    blk_query_state,
    // error log
    blk_err_valid,
    blk_err_code,
    blk_err_info
);

  parameter NUM_DIES = 16;
  parameter BLOCKS = 2048;
  parameter PAGES = 2048;

  `include "iol_defs.vh"
  `include "iol_nand.vh"

  input clk;
  input rst_n;

  input [BLK_W:0] reg_gc_low;
  input [BLK_W:0] reg_gc_high;
  input [BLK_W:0] reg_gc_reserve;
  input [15:0] reg_wear_delta;
  input reg_wear_enable;

  input pgw_alloc_valid;
  output blk_pgw_alloc_ready;
  input [STREAM_W-1:0] pgw_alloc_stream;
  input [DIE_W-1:0] pgw_alloc_die;
  output blk_pgw_alloc_rsp_valid;
  output blk_pgw_alloc_rsp_ok;
  output [PFA_W-1:0] blk_pgw_alloc_rsp_pfa;
  input pgw_pres_valid;
  input [PFA_W-1:0] pgw_pres_pfa;
  input pgw_pres_pass;

  input pwr_alloc_valid;
  output blk_pwr_alloc_ready;
  input [STREAM_W-1:0] pwr_alloc_stream;
  input [DIE_W-1:0] pwr_alloc_die;
  output blk_pwr_alloc_rsp_valid;
  output blk_pwr_alloc_rsp_ok;
  output [PFA_W-1:0] blk_pwr_alloc_rsp_pfa;
  input pwr_pres_valid;
  input [PFA_W-1:0] pwr_pres_pfa;
  input pwr_pres_pass;

  input map_blk_vc_valid;
  input [BLOCK_ID_W-1:0] map_blk_vc_block;
  input [VCOUNT_W-1:0] map_blk_vc_count;
  input map_blk_vc_idle;

  output blk_ers_valid;
  input sch_ers_ready;
  output [PFA_W-1:0] blk_ers_pfa;
  output [NTAG_W-1:0] blk_ers_tag;
  input sch_blk_cpl_valid;
  input [NTAG_W-1:0] sch_blk_cpl_tag;
  input sch_blk_cpl_pass;

  input gc_vic_valid;
  output blk_gc_vic_ready;
  input [DIE_W-1:0] gc_vic_die;
  input gc_vic_policy;
  output blk_gc_vic_rsp_valid;
  output blk_gc_vic_rsp_ok;
  output [PFA_W-1:0] blk_gc_vic_rsp_pfa;
  input gc_vic_done_valid;
  input [PFA_W-1:0] gc_vic_done_pfa;

  output [NUM_DIES-1:0] blk_gc_need;
  output [BLOCK_ID_W:0] blk_free_blocks;
  output blk_ready;
  input [BLOCK_ID_W-1:0] reg_query_block;
  output [3:0] blk_query_state;

  output blk_err_valid;
  output [ERR_CODE_W-1:0] blk_err_code;
  output [ERR_INFO_W-1:0] blk_err_info;

endmodule
