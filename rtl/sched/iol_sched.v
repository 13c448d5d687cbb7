// Die scheduler

module iol_sched (
    clk,
    rst_n,
    // policy
    reg_min_run,
    reg_retry_limit,
    pwr_stop,
    // miss handler reads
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
    // page writer reads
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
    // garbage collector reads
    gc_nrd_valid,
    sch_gc_nrd_ready,
    gc_nrd_pfa,
    gc_nrd_fmask,
    gc_nrd_host,
    gc_nrd_tag,
    sch_gc_rd_valid,
    gc_rd_ready,
    sch_gc_rd_data,
    sch_gc_rd_last,
    sch_gc_rd_user,
    // power-loss unit reads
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
    // page writer programs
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
    // power-loss unit programs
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
    // erases
    blk_ers_valid,
    sch_ers_ready,
    blk_ers_pfa,
    blk_ers_tag,
    sch_blk_cpl_valid,
    sch_blk_cpl_tag,
    sch_blk_cpl_pass,
    // NAND channels
    nand_cmd_valid,
    nand_cmd_ready,
    nand_cmd_data,
    nand_cpl_valid,
    nand_cpl_ready,
    nand_cpl_data,
    nand_wr_tvalid,
    nand_wr_tready,
    nand_wr_tdata,
    nand_wr_tlast,
    nand_wr_tuser,
    nand_rd_tvalid,
    nand_rd_tready,
    nand_rd_tdata,
    nand_rd_tlast,
    nand_rd_tuser,
    // error log
    sch_err_valid,
    sch_err_code,
    sch_err_info
);

  parameter NUM_DIES = 16;
  parameter NUM_CH = 4;

  `include "iol_defs.vh"
  `include "iol_nand.vh"

  input clk;
  input rst_n;

  input [15:0] reg_min_run;
  input [NCMD_RETRY_W-1:0] reg_retry_limit;
  input pwr_stop;

  input mis_nrd_valid;
  output sch_mis_nrd_ready;
  input [PFA_W-1:0] mis_nrd_pfa;
  input [FRAMES_PER_PAIR-1:0] mis_nrd_fmask;
  input mis_nrd_host;
  input [NTAG_W-1:0] mis_nrd_tag;
  output sch_mis_rd_valid;
  input mis_rd_ready;
  output [DATA_W-1:0] sch_mis_rd_data;
  output sch_mis_rd_last;
  output [NRD_USER_W-1:0] sch_mis_rd_user;

  input pgw_nrd_valid;
  output sch_pgw_nrd_ready;
  input [PFA_W-1:0] pgw_nrd_pfa;
  input [FRAMES_PER_PAIR-1:0] pgw_nrd_fmask;
  input pgw_nrd_host;
  input [NTAG_W-1:0] pgw_nrd_tag;
  output sch_pgw_rd_valid;
  input pgw_rd_ready;
  output [DATA_W-1:0] sch_pgw_rd_data;
  output sch_pgw_rd_last;
  output [NRD_USER_W-1:0] sch_pgw_rd_user;

  input gc_nrd_valid;
  output sch_gc_nrd_ready;
  input [PFA_W-1:0] gc_nrd_pfa;
  input [FRAMES_PER_PAIR-1:0] gc_nrd_fmask;
  input gc_nrd_host;
  input [NTAG_W-1:0] gc_nrd_tag;
  output sch_gc_rd_valid;
  input gc_rd_ready;
  output [DATA_W-1:0] sch_gc_rd_data;
  output sch_gc_rd_last;
  output [NRD_USER_W-1:0] sch_gc_rd_user;

  input pwr_nrd_valid;
  output sch_pwr_nrd_ready;
  input [PFA_W-1:0] pwr_nrd_pfa;
  input [FRAMES_PER_PAIR-1:0] pwr_nrd_fmask;
  input pwr_nrd_host;
  input [NTAG_W-1:0] pwr_nrd_tag;
  output sch_pwr_rd_valid;
  input pwr_rd_ready;
  output [DATA_W-1:0] sch_pwr_rd_data;
  output sch_pwr_rd_last;
  output [NRD_USER_W-1:0] sch_pwr_rd_user;

  input pgw_prg_valid;
  output sch_pgw_prg_ready;
  input [PFA_W-1:0] pgw_prg_pfa;
  input [NTAG_W-1:0] pgw_prg_tag;
  output sch_pgw_pull_valid;
  output [NTAG_W-1:0] sch_pgw_pull_tag;
  input pgw_pull_ready;
  input pgw_wd_valid;
  output sch_pgw_wd_ready;
  input [DATA_W-1:0] pgw_wd_data;
  input pgw_wd_last;
  output sch_pgw_cpl_valid;
  output [NTAG_W-1:0] sch_pgw_cpl_tag;
  output sch_pgw_cpl_pass;

  input pwr_prg_valid;
  output sch_pwr_prg_ready;
  input [PFA_W-1:0] pwr_prg_pfa;
  input [NTAG_W-1:0] pwr_prg_tag;
  output sch_pwr_pull_valid;
  output [NTAG_W-1:0] sch_pwr_pull_tag;
  input pwr_pull_ready;
  input pwr_wd_valid;
  output sch_pwr_wd_ready;
  input [DATA_W-1:0] pwr_wd_data;
  input pwr_wd_last;
  output sch_pwr_cpl_valid;
  output [NTAG_W-1:0] sch_pwr_cpl_tag;
  output sch_pwr_cpl_pass;

  input blk_ers_valid;
  output sch_ers_ready;
  input [PFA_W-1:0] blk_ers_pfa;
  input [NTAG_W-1:0] blk_ers_tag;
  output sch_blk_cpl_valid;
  output [NTAG_W-1:0] sch_blk_cpl_tag;
  output sch_blk_cpl_pass;

  output [NUM_CH-1:0] nand_cmd_valid;
  input [NUM_CH-1:0] nand_cmd_ready;
  output [NUM_CH*NCMD_W-1:0] nand_cmd_data;
  input [NUM_CH-1:0] nand_cpl_valid;
  output [NUM_CH-1:0] nand_cpl_ready;
  input [NUM_CH*NCPL_W-1:0] nand_cpl_data;
  output [NUM_CH-1:0] nand_wr_tvalid;
  input [NUM_CH-1:0] nand_wr_tready;
  output [NUM_CH*DATA_W-1:0] nand_wr_tdata;
  output [NUM_CH-1:0] nand_wr_tlast;
  output [NUM_CH*NWR_USER_W-1:0] nand_wr_tuser;
  input [NUM_CH-1:0] nand_rd_tvalid;
  output [NUM_CH-1:0] nand_rd_tready;
  input [NUM_CH*DATA_W-1:0] nand_rd_tdata;
  input [NUM_CH-1:0] nand_rd_tlast;
  input [NUM_CH*NRD_USER_W-1:0] nand_rd_tuser;

  output sch_err_valid;
  output [ERR_CODE_W-1:0] sch_err_code;
  output [ERR_INFO_W-1:0] sch_err_info;

endmodule
