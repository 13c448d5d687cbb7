// Registers

module iol_regs (
    clk,
    rst_n,
    // APB4 slave
    psel,
    penable,
    paddr,
    pwrite,
    pwdata,
    pstrb,
    pprot,
    pready,
    prdata,
    pslverr,
    // configuration
    reg_frame_budget,
    reg_frame_high,
    reg_line_budget,
    reg_line_high,
    reg_gc_low,
    reg_gc_high,
    reg_gc_reserve,
    reg_wear_delta,
    reg_wear_enable,
    reg_gc_enable,
    reg_gc_policy,
    reg_min_run,
    reg_retry_limit,
    reg_ckpt_rate,
    reg_base_l2p,
    reg_base_p2l,
    reg_base_cache,
    reg_base_staging,
    reg_base_journal,
    reg_base_poison,
    // status
    dir_dirty_frames,
    dir_dirty_lines,
    blk_free_blocks,
    map_ready,
    hst_open,
    pwr_stop,
    evc_flush_ack,
    reg_query_block,
    map_query_vcount,
    blk_query_state,
    // error log sources
    hst_err_valid,
    hst_err_code,
    hst_err_info,
    mis_err_valid,
    mis_err_code,
    mis_err_info,
    sch_err_valid,
    sch_err_code,
    sch_err_info,
    pgw_err_valid,
    pgw_err_code,
    pgw_err_info,
    blk_err_valid,
    blk_err_code,
    blk_err_info,
    map_err_valid,
    map_err_code,
    map_err_info,
    // interrupt
    irq
);

  parameter NUM_DIES = 16;
  parameter NUM_CH = 4;
  parameter BLOCKS = 2048;
  parameter PAGES = 2048;
  parameter NUM_SETS = 2048;
  parameter MISS_ENTRIES = 32;
  parameter LOGICAL_FRAMES = 472446402;

  `include "iol_defs.vh"
  `include "iol_nand.vh"
  `include "iol_regmap.vh"

  localparam BASE_W = DRAM_ADDR_W - 12;

  input clk;
  input rst_n;

  input psel;
  input penable;
  input [REG_ADDR_W-1:0] paddr;
  input pwrite;
  input [31:0] pwdata;
  input [3:0] pstrb;
  input [2:0] pprot;
  output pready;
  output [31:0] prdata;
  output pslverr;

  output [FRAME_ID_W:0] reg_frame_budget;
  output [FRAME_ID_W:0] reg_frame_high;
  output [FRAME_ID_W+LINE_W:0] reg_line_budget;
  output [FRAME_ID_W+LINE_W:0] reg_line_high;
  output [BLK_W:0] reg_gc_low;
  output [BLK_W:0] reg_gc_high;
  output [BLK_W:0] reg_gc_reserve;
  output [15:0] reg_wear_delta;
  output reg_wear_enable;
  output reg_gc_enable;
  output reg_gc_policy;
  output [15:0] reg_min_run;
  output [NCMD_RETRY_W-1:0] reg_retry_limit;
  output [15:0] reg_ckpt_rate;
  output [BASE_W-1:0] reg_base_l2p;
  output [BASE_W-1:0] reg_base_p2l;
  output [BASE_W-1:0] reg_base_cache;
  output [BASE_W-1:0] reg_base_staging;
  output [BASE_W-1:0] reg_base_journal;
  output [BASE_W-1:0] reg_base_poison;

  input [FRAME_ID_W:0] dir_dirty_frames;
  input [FRAME_ID_W+LINE_W:0] dir_dirty_lines;
  input [BLOCK_ID_W:0] blk_free_blocks;
  input map_ready;
  input hst_open;
  input pwr_stop;
  input evc_flush_ack;
  output [BLOCK_ID_W-1:0] reg_query_block;
  input [VCOUNT_W-1:0] map_query_vcount;
  input [3:0] blk_query_state;

  input hst_err_valid;
  input [ERR_CODE_W-1:0] hst_err_code;
  input [ERR_INFO_W-1:0] hst_err_info;
  input mis_err_valid;
  input [ERR_CODE_W-1:0] mis_err_code;
  input [ERR_INFO_W-1:0] mis_err_info;
  input sch_err_valid;
  input [ERR_CODE_W-1:0] sch_err_code;
  input [ERR_INFO_W-1:0] sch_err_info;
  input pgw_err_valid;
  input [ERR_CODE_W-1:0] pgw_err_code;
  input [ERR_INFO_W-1:0] pgw_err_info;
  input blk_err_valid;
  input [ERR_CODE_W-1:0] blk_err_code;
  input [ERR_INFO_W-1:0] blk_err_info;
  input map_err_valid;
  input [ERR_CODE_W-1:0] map_err_code;
  input [ERR_INFO_W-1:0] map_err_info;

  output irq;

endmodule
