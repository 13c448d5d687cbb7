// Iolite-FTL top level

module iol_top (
    clk,
    rst_n,
    // host AXI4 slave
    s_axi_awid,
    s_axi_awaddr,
    s_axi_awlen,
    s_axi_awsize,
    s_axi_awburst,
    s_axi_awvalid,
    s_axi_awready,
    s_axi_wdata,
    s_axi_wstrb,
    s_axi_wlast,
    s_axi_wvalid,
    s_axi_wready,
    s_axi_bid,
    s_axi_bresp,
    s_axi_bvalid,
    s_axi_bready,
    s_axi_arid,
    s_axi_araddr,
    s_axi_arlen,
    s_axi_arsize,
    s_axi_arburst,
    s_axi_arvalid,
    s_axi_arready,
    s_axi_rid,
    s_axi_rdata,
    s_axi_rresp,
    s_axi_rlast,
    s_axi_rvalid,
    s_axi_rready,
    // DRAM AXI4 master
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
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
    // interrupt, power and flush
    irq,
    power_fail,
    drain_done,
    flush_req,
    flush_ack
);

  parameter NUM_DIES = 16;
  parameter NUM_CH = 4;
  parameter BLOCKS = 2048;
  parameter PAGES = 2048;
  parameter NUM_SETS = 2048;
  parameter MISS_ENTRIES = 32;
  parameter MAP_LINES = 1024;
  parameter LOGICAL_FRAMES = 472446402;
  parameter HOST_ID_W = 8;
  parameter DRAM_ID_W = 8;

  `include "iol_defs.vh"
  `include "iol_nand.vh"
  `include "iol_regmap.vh"

  localparam BASE_W = DRAM_ADDR_W - 12;

  input clk;
  input rst_n;

  input [HOST_ID_W-1:0] s_axi_awid;
  input [HOST_ADDR_W-1:0] s_axi_awaddr;
  input [7:0] s_axi_awlen;
  input [2:0] s_axi_awsize;
  input [1:0] s_axi_awburst;
  input s_axi_awvalid;
  output s_axi_awready;
  input [DATA_W-1:0] s_axi_wdata;
  input [STRB_W-1:0] s_axi_wstrb;
  input s_axi_wlast;
  input s_axi_wvalid;
  output s_axi_wready;
  output [HOST_ID_W-1:0] s_axi_bid;
  output [1:0] s_axi_bresp;
  output s_axi_bvalid;
  input s_axi_bready;
  input [HOST_ID_W-1:0] s_axi_arid;
  input [HOST_ADDR_W-1:0] s_axi_araddr;
  input [7:0] s_axi_arlen;
  input [2:0] s_axi_arsize;
  input [1:0] s_axi_arburst;
  input s_axi_arvalid;
  output s_axi_arready;
  output [HOST_ID_W-1:0] s_axi_rid;
  output [DATA_W-1:0] s_axi_rdata;
  output [1:0] s_axi_rresp;
  output s_axi_rlast;
  output s_axi_rvalid;
  input s_axi_rready;

  output [DRAM_ID_W-1:0] m_axi_awid;
  output [DRAM_ADDR_W-1:0] m_axi_awaddr;
  output [7:0] m_axi_awlen;
  output [2:0] m_axi_awsize;
  output [1:0] m_axi_awburst;
  output m_axi_awvalid;
  input m_axi_awready;
  output [DATA_W-1:0] m_axi_wdata;
  output [STRB_W-1:0] m_axi_wstrb;
  output m_axi_wlast;
  output m_axi_wvalid;
  input m_axi_wready;
  input [DRAM_ID_W-1:0] m_axi_bid;
  input [1:0] m_axi_bresp;
  input m_axi_bvalid;
  output m_axi_bready;
  output [DRAM_ID_W-1:0] m_axi_arid;
  output [DRAM_ADDR_W-1:0] m_axi_araddr;
  output [7:0] m_axi_arlen;
  output [2:0] m_axi_arsize;
  output [1:0] m_axi_arburst;
  output m_axi_arvalid;
  input m_axi_arready;
  input [DRAM_ID_W-1:0] m_axi_rid;
  input [DATA_W-1:0] m_axi_rdata;
  input [1:0] m_axi_rresp;
  input m_axi_rlast;
  input m_axi_rvalid;
  output m_axi_rready;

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

  output irq;
  input power_fail;
  output drain_done;
  input flush_req;
  output flush_ack;

  // reset and asynchronous inputs
  wire core_rst_n;
  wire power_fail_sync;
  wire flush_req_sync;
  reg pwr_stop;
  wire hst_open;

  // unit interconnect
  wire [FRAME_ID_W:0] reg_frame_budget;
  wire [FRAME_ID_W:0] reg_frame_high;
  wire [FRAME_ID_W+LINE_W:0] reg_line_budget;
  wire [FRAME_ID_W+LINE_W:0] reg_line_high;
  wire [BLK_W:0] reg_gc_low;
  wire [BLK_W:0] reg_gc_high;
  wire [BLK_W:0] reg_gc_reserve;
  wire [15:0] reg_wear_delta;
  wire reg_wear_enable;
  wire [15:0] reg_min_run;
  wire [NCMD_RETRY_W-1:0] reg_retry_limit;
  wire [BASE_W-1:0] reg_base_l2p;
  wire [BASE_W-1:0] reg_base_p2l;
  wire [BASE_W-1:0] reg_base_cache;
  wire [BASE_W-1:0] reg_base_staging;
  wire [BASE_W-1:0] reg_base_journal;
  wire [BASE_W-1:0] reg_base_poison;
  wire [FRAME_ID_W:0] dir_dirty_frames;
  wire [FRAME_ID_W+LINE_W:0] dir_dirty_lines;
  wire [BLOCK_ID_W:0] blk_free_blocks;
  wire map_ready;
  wire evc_flush_ack;
  wire drm_rd_err_valid;
  wire [ERR_INFO_W-1:0] drm_rd_err_info;
  wire drm_wr_err_valid;
  wire [ERR_INFO_W-1:0] drm_wr_err_info;
  wire pwr_err_valid;
  wire [ERR_CODE_W-1:0] pwr_err_code;
  wire [ERR_INFO_W-1:0] pwr_err_info;
  wire [HOST_ERR_LANES-1:0] hst_err_valid;
  wire [HOST_ERR_LANES*ERR_CODE_W-1:0] hst_err_code;
  wire [HOST_ERR_LANES*ERR_INFO_W-1:0] hst_err_info;
  wire mis_err_valid;
  wire [ERR_CODE_W-1:0] mis_err_code;
  wire [ERR_INFO_W-1:0] mis_err_info;
  wire sch_err_valid;
  wire [ERR_CODE_W-1:0] sch_err_code;
  wire [ERR_INFO_W-1:0] sch_err_info;
  wire [PGW_ERR_LANES-1:0] pgw_err_valid;
  wire [PGW_ERR_LANES*ERR_CODE_W-1:0] pgw_err_code;
  wire [PGW_ERR_LANES*ERR_INFO_W-1:0] pgw_err_info;
  wire blk_err_valid;
  wire [ERR_CODE_W-1:0] blk_err_code;
  wire [ERR_INFO_W-1:0] blk_err_info;
  wire map_err_valid;
  wire [ERR_CODE_W-1:0] map_err_code;
  wire [ERR_INFO_W-1:0] map_err_info;
  wire hst_dop_valid;
  wire hst_dop_ready;
  wire hst_dop_write;
  wire [LFN_W-1:0] hst_dop_lfn;
  wire [LINE_W-1:0] hst_dop_line;
  wire [TAG_W-1:0] hst_dop_tag;
  wire [BYTE_MASK_W-1:0] hst_dop_bmask;
  wire dir_hst_rsp_valid;
  wire [DRSP_W-1:0] dir_hst_rsp_code;
  wire [TAG_W-1:0] dir_hst_rsp_tag;
  wire drm_hrd_valid;
  wire [RTAG_W-1:0] drm_hrd_tag;
  wire [DATA_W-1:0] drm_hrd_data;
  wire [(1 << RTAG_W)-1:0] drm_rline_map;
  wire [(1 << RTAG_W)-1:0] drm_rline_beat;
  wire [(1 << RTAG_W)-1:0] drm_rline_poison;
  wire drm_hwr_valid;
  wire [WTAG_W-1:0] drm_hwr_tag;
  wire drm_hwr_err;
  wire drm_wbuf_rd_en;
  wire [WTAG_W-1:0] drm_wbuf_rd_tag;
  wire drm_wbuf_rd_beat;
  wire [DATA_W-1:0] hst_wbuf_rd_data;
  wire [STRB_W-1:0] hst_wbuf_rd_strb;
  wire [(1 << RTAG_W)-1:0] hst_rline_beat;
  wire [(1 << RTAG_W)-1:0] hst_rline_one;
  wire mis_hst_replay_valid;
  wire [RTAG_W-1:0] mis_hst_replay_tag;
  wire mis_hrd_valid;
  wire mis_hrd_ready;
  wire [RTAG_W-1:0] mis_hrd_tag;
  wire mis_hrd_beat;
  wire [DATA_W-1:0] mis_hrd_data;
  wire mis_hrd_err;
  wire mis_dop_valid;
  wire mis_dop_ready;
  wire [DOP_W-1:0] mis_dop_code;
  wire [LFN_W-1:0] mis_dop_lfn;
  wire [WAY_W-1:0] mis_dop_way;
  wire [LINE_MASK_W-1:0] mis_dop_mask;
  wire [LINE_MASK_W-1:0] mis_dop_mask2;
  wire [DFLAG_W-1:0] mis_dop_flags;
  wire dir_mis_rsp_valid;
  wire [DRSP_W-1:0] dir_mis_rsp_code;
  wire [WAY_W-1:0] dir_mis_rsp_way;
  wire [LFN_W-1:0] dir_mis_rsp_lfn;
  wire [LINE_MASK_W-1:0] dir_mis_rsp_vmask;
  wire [LINE_MASK_W-1:0] dir_mis_rsp_dmask;
  wire [WFLAG_W-1:0] dir_mis_rsp_flags;
  wire evc_dop_valid;
  wire evc_dop_ready;
  wire [DOP_W-1:0] evc_dop_code;
  wire [LFN_W-1:0] evc_dop_lfn;
  wire [WAY_W-1:0] evc_dop_way;
  wire [LINE_MASK_W-1:0] evc_dop_mask;
  wire [LINE_MASK_W-1:0] evc_dop_mask2;
  wire [DFLAG_W-1:0] evc_dop_flags;
  wire dir_evc_rsp_valid;
  wire [DRSP_W-1:0] dir_evc_rsp_code;
  wire [WAY_W-1:0] dir_evc_rsp_way;
  wire [LFN_W-1:0] dir_evc_rsp_lfn;
  wire [LINE_MASK_W-1:0] dir_evc_rsp_vmask;
  wire [LINE_MASK_W-1:0] dir_evc_rsp_dmask;
  wire [WFLAG_W-1:0] dir_evc_rsp_flags;
  wire pgw_dop_valid;
  wire pgw_dop_ready;
  wire [DOP_W-1:0] pgw_dop_code;
  wire [LFN_W-1:0] pgw_dop_lfn;
  wire [WAY_W-1:0] pgw_dop_way;
  wire [LINE_MASK_W-1:0] pgw_dop_mask;
  wire [LINE_MASK_W-1:0] pgw_dop_mask2;
  wire [DFLAG_W-1:0] pgw_dop_flags;
  wire dir_pgw_rsp_valid;
  wire [DRSP_W-1:0] dir_pgw_rsp_code;
  wire [WAY_W-1:0] dir_pgw_rsp_way;
  wire [LFN_W-1:0] dir_pgw_rsp_lfn;
  wire [LINE_MASK_W-1:0] dir_pgw_rsp_vmask;
  wire [LINE_MASK_W-1:0] dir_pgw_rsp_dmask;
  wire [WFLAG_W-1:0] dir_pgw_rsp_flags;
  wire gc_dop_valid;
  wire [DOP_W-1:0] gc_dop_code;
  wire [LFN_W-1:0] gc_dop_lfn;
  wire [WAY_W-1:0] gc_dop_way;
  wire [LINE_MASK_W-1:0] gc_dop_mask;
  wire [LINE_MASK_W-1:0] gc_dop_mask2;
  wire [DFLAG_W-1:0] gc_dop_flags;
  wire pwr_dop_valid;
  wire [DOP_W-1:0] pwr_dop_code;
  wire [LFN_W-1:0] pwr_dop_lfn;
  wire [WAY_W-1:0] pwr_dop_way;
  wire [LINE_MASK_W-1:0] pwr_dop_mask;
  wire [LINE_MASK_W-1:0] pwr_dop_mask2;
  wire [DFLAG_W-1:0] pwr_dop_flags;
  wire dir_mis_valid;
  wire [MEV_W-1:0] dir_mis_code;
  wire [LFN_W-1:0] dir_mis_lfn;
  wire [WAY_W-1:0] dir_mis_way;
  wire [LINE_W-1:0] dir_mis_line;
  wire [TAG_W-1:0] dir_mis_tag;
  wire [BYTE_MASK_W-1:0] dir_mis_bmask;
  wire mis_dir_space;
  wire mis_dir_credit;
  wire dir_drd_valid;
  wire drm_drd_ready;
  wire [FRAME_ID_W-1:0] dir_drd_frame;
  wire [LINE_W-1:0] dir_drd_line;
  wire [RTAG_W-1:0] dir_drd_tag;
  wire dir_drd_poison;
  wire dir_dwr_valid;
  wire drm_dwr_ready;
  wire [FRAME_ID_W-1:0] dir_dwr_frame;
  wire [LINE_W-1:0] dir_dwr_line;
  wire [WTAG_W-1:0] dir_dwr_tag;
  wire dir_dwr_poison;
  wire dir_evc_demand_valid;
  wire [SET_W-1:0] dir_evc_demand_set;
  wire mis_map_valid;
  wire map_mis_ready;
  wire [MOP_W-1:0] mis_map_code;
  wire [LFN_W-1:0] mis_map_lfn;
  wire [PFA_W-1:0] mis_map_pfa;
  wire [PFA_W-1:0] mis_map_old;
  wire mis_map_mapped;
  wire [SEQ_W-1:0] mis_map_seq;
  wire [TAG_W-1:0] mis_map_tag;
  wire map_mis_rsp_valid;
  wire [TAG_W-1:0] map_mis_rsp_tag;
  wire map_mis_rsp_mapped;
  wire [PFA_W-1:0] map_mis_rsp_pfa;
  wire map_mis_rsp_ok;
  wire mis_nrd_valid;
  wire sch_mis_nrd_ready;
  wire [PFA_W-1:0] mis_nrd_pfa;
  wire [FRAMES_PER_PAIR-1:0] mis_nrd_fmask;
  wire mis_nrd_host;
  wire [NTAG_W-1:0] mis_nrd_tag;
  wire sch_mis_rd_valid;
  wire mis_rd_ready;
  wire [DATA_W-1:0] sch_mis_rd_data;
  wire sch_mis_rd_last;
  wire [NRD_USER_W-1:0] sch_mis_rd_user;
  wire mis_dmq_valid;
  wire drm_mis_dmq_ready;
  wire mis_dmq_write;
  wire [DRAM_ADDR_W-1:0] mis_dmq_addr;
  wire [DLEN_W-1:0] mis_dmq_len;
  wire [TAG_W-1:0] mis_dmq_tag;
  wire mis_dmw_valid;
  wire drm_mis_dmw_ready;
  wire [DATA_W-1:0] mis_dmw_data;
  wire [STRB_W-1:0] mis_dmw_strb;
  wire mis_dmw_last;
  wire drm_mis_dmr_valid;
  wire [DATA_W-1:0] drm_mis_dmr_data;
  wire drm_mis_dmr_last;
  wire [TAG_W-1:0] drm_mis_dmr_tag;
  wire drm_mis_dmb_valid;
  wire [TAG_W-1:0] drm_mis_dmb_tag;
  wire pgw_dmq_valid;
  wire drm_pgw_dmq_ready;
  wire pgw_dmq_write;
  wire [DRAM_ADDR_W-1:0] pgw_dmq_addr;
  wire [DLEN_W-1:0] pgw_dmq_len;
  wire [TAG_W-1:0] pgw_dmq_tag;
  wire pgw_dmw_valid;
  wire drm_pgw_dmw_ready;
  wire [DATA_W-1:0] pgw_dmw_data;
  wire [STRB_W-1:0] pgw_dmw_strb;
  wire pgw_dmw_last;
  wire drm_pgw_dmr_valid;
  wire [DATA_W-1:0] drm_pgw_dmr_data;
  wire drm_pgw_dmr_last;
  wire [TAG_W-1:0] drm_pgw_dmr_tag;
  wire drm_pgw_dmb_valid;
  wire [TAG_W-1:0] drm_pgw_dmb_tag;
  wire map_dmq_valid;
  wire drm_map_dmq_ready;
  wire map_dmq_write;
  wire [DRAM_ADDR_W-1:0] map_dmq_addr;
  wire [DLEN_W-1:0] map_dmq_len;
  wire [TAG_W-1:0] map_dmq_tag;
  wire map_dmw_valid;
  wire drm_map_dmw_ready;
  wire [DATA_W-1:0] map_dmw_data;
  wire [STRB_W-1:0] map_dmw_strb;
  wire map_dmw_last;
  wire drm_map_dmr_valid;
  wire [DATA_W-1:0] drm_map_dmr_data;
  wire drm_map_dmr_last;
  wire [TAG_W-1:0] drm_map_dmr_tag;
  wire drm_map_dmb_valid;
  wire [TAG_W-1:0] drm_map_dmb_tag;
  wire gc_dmq_valid;
  wire gc_dmq_write;
  wire [DRAM_ADDR_W-1:0] gc_dmq_addr;
  wire [DLEN_W-1:0] gc_dmq_len;
  wire [TAG_W-1:0] gc_dmq_tag;
  wire gc_dmw_valid;
  wire [DATA_W-1:0] gc_dmw_data;
  wire [STRB_W-1:0] gc_dmw_strb;
  wire gc_dmw_last;
  wire pwr_dmq_valid;
  wire pwr_dmq_write;
  wire [DRAM_ADDR_W-1:0] pwr_dmq_addr;
  wire [DLEN_W-1:0] pwr_dmq_len;
  wire [TAG_W-1:0] pwr_dmq_tag;
  wire pwr_dmw_valid;
  wire [DATA_W-1:0] pwr_dmw_data;
  wire [STRB_W-1:0] pwr_dmw_strb;
  wire pwr_dmw_last;
  wire evc_job_valid;
  wire pgw_evc_job_ready;
  wire [LFN_W-1:0] evc_job_lfn;
  wire [WAY_W-1:0] evc_job_way;
  wire [LINE_MASK_W-1:0] evc_job_vmask;
  wire evc_job_src_valid;
  wire [PFA_W-1:0] evc_job_src_pfa;
  wire evc_job_seq_valid;
  wire [SEQ_W-1:0] evc_job_seq;
  wire [DIE_W-1:0] evc_job_die;
  wire evc_job_poison;
  wire pgw_evc_done_valid;
  wire [LFN_W-1:0] pgw_evc_done_lfn;
  wire pgw_evc_done_ok;
  wire gc_job_valid;
  wire [LFN_W-1:0] gc_job_lfn;
  wire [WAY_W-1:0] gc_job_way;
  wire [LINE_MASK_W-1:0] gc_job_vmask;
  wire gc_job_src_valid;
  wire [PFA_W-1:0] gc_job_src_pfa;
  wire gc_job_seq_valid;
  wire [SEQ_W-1:0] gc_job_seq;
  wire [DIE_W-1:0] gc_job_die;
  wire pgw_alloc_valid;
  wire blk_pgw_alloc_ready;
  wire [STREAM_W-1:0] pgw_alloc_stream;
  wire [DIE_W-1:0] pgw_alloc_die;
  wire blk_pgw_alloc_rsp_valid;
  wire blk_pgw_alloc_rsp_ok;
  wire [PFA_W-1:0] blk_pgw_alloc_rsp_pfa;
  wire pgw_pres_valid;
  wire [PFA_W-1:0] pgw_pres_pfa;
  wire pgw_pres_pass;
  wire [NUM_DIES-1:0] pgw_host_busy;
  wire pgw_map_valid;
  wire map_pgw_ready;
  wire [MOP_W-1:0] pgw_map_code;
  wire [LFN_W-1:0] pgw_map_lfn;
  wire [PFA_W-1:0] pgw_map_pfa;
  wire [PFA_W-1:0] pgw_map_old;
  wire pgw_map_mapped;
  wire [SEQ_W-1:0] pgw_map_seq;
  wire [TAG_W-1:0] pgw_map_tag;
  wire map_pgw_rsp_valid;
  wire [TAG_W-1:0] map_pgw_rsp_tag;
  wire map_pgw_rsp_mapped;
  wire [PFA_W-1:0] map_pgw_rsp_pfa;
  wire map_pgw_rsp_ok;
  wire pgw_nrd_valid;
  wire sch_pgw_nrd_ready;
  wire [PFA_W-1:0] pgw_nrd_pfa;
  wire [FRAMES_PER_PAIR-1:0] pgw_nrd_fmask;
  wire pgw_nrd_host;
  wire [NTAG_W-1:0] pgw_nrd_tag;
  wire sch_pgw_rd_valid;
  wire pgw_rd_ready;
  wire [DATA_W-1:0] sch_pgw_rd_data;
  wire sch_pgw_rd_last;
  wire [NRD_USER_W-1:0] sch_pgw_rd_user;
  wire pgw_prg_valid;
  wire sch_pgw_prg_ready;
  wire [PFA_W-1:0] pgw_prg_pfa;
  wire [NTAG_W-1:0] pgw_prg_tag;
  wire sch_pgw_pull_valid;
  wire [NTAG_W-1:0] sch_pgw_pull_tag;
  wire pgw_pull_ready;
  wire pgw_wd_valid;
  wire sch_pgw_wd_ready;
  wire [DATA_W-1:0] pgw_wd_data;
  wire pgw_wd_last;
  wire sch_pgw_cpl_valid;
  wire [NTAG_W-1:0] sch_pgw_cpl_tag;
  wire sch_pgw_cpl_pass;
  wire pwr_seq_valid;
  wire [SEQ_W-1:0] pwr_seq_value;
  wire gc_map_valid;
  wire [MOP_W-1:0] gc_map_code;
  wire [LFN_W-1:0] gc_map_lfn;
  wire [PFA_W-1:0] gc_map_pfa;
  wire [PFA_W-1:0] gc_map_old;
  wire gc_map_mapped;
  wire [SEQ_W-1:0] gc_map_seq;
  wire [TAG_W-1:0] gc_map_tag;
  wire pwr_map_valid;
  wire [MOP_W-1:0] pwr_map_code;
  wire [LFN_W-1:0] pwr_map_lfn;
  wire [PFA_W-1:0] pwr_map_pfa;
  wire [PFA_W-1:0] pwr_map_old;
  wire pwr_map_mapped;
  wire [SEQ_W-1:0] pwr_map_seq;
  wire [TAG_W-1:0] pwr_map_tag;
  wire map_blk_vc_valid;
  wire [BLOCK_ID_W-1:0] map_blk_vc_block;
  wire [VCOUNT_W-1:0] map_blk_vc_count;
  wire map_blk_vc_idle;
  wire blk_map_vc_ready;
  wire pwr_alloc_valid;
  wire [STREAM_W-1:0] pwr_alloc_stream;
  wire [DIE_W-1:0] pwr_alloc_die;
  wire pwr_pres_valid;
  wire [PFA_W-1:0] pwr_pres_pfa;
  wire pwr_pres_pass;
  wire blk_ers_valid;
  wire sch_ers_ready;
  wire [PFA_W-1:0] blk_ers_pfa;
  wire [NTAG_W-1:0] blk_ers_tag;
  wire sch_blk_cpl_valid;
  wire [NTAG_W-1:0] sch_blk_cpl_tag;
  wire sch_blk_cpl_pass;
  wire gc_vic_valid;
  wire [DIE_W-1:0] gc_vic_die;
  wire gc_vic_policy;
  wire gc_vic_done_valid;
  wire [PFA_W-1:0] gc_vic_done_pfa;
  wire blk_ready;
  wire [BLOCK_ID_W-1:0] reg_query_block;
  wire [VCOUNT_W-1:0] map_query_vcount;
  wire [3:0] blk_query_state;
  wire [11:0] blk_query_ecount;
  wire gc_nrd_valid;
  wire [PFA_W-1:0] gc_nrd_pfa;
  wire [FRAMES_PER_PAIR-1:0] gc_nrd_fmask;
  wire gc_nrd_host;
  wire [NTAG_W-1:0] gc_nrd_tag;
  wire gc_rd_ready;

  // Garbage collector readies, responses and controls
  wire reg_gc_enable;
  wire reg_gc_policy;
  wire gc_dop_ready;
  wire dir_gc_rsp_valid;
  wire [DRSP_W-1:0] dir_gc_rsp_code;
  wire [WAY_W-1:0] dir_gc_rsp_way;
  wire [LFN_W-1:0] dir_gc_rsp_lfn;
  wire [LINE_MASK_W-1:0] dir_gc_rsp_vmask;
  wire [LINE_MASK_W-1:0] dir_gc_rsp_dmask;
  wire [WFLAG_W-1:0] dir_gc_rsp_flags;
  wire drm_gc_dmq_ready;
  wire drm_gc_dmw_ready;
  wire drm_gc_dmr_valid;
  wire [DATA_W-1:0] drm_gc_dmr_data;
  wire drm_gc_dmr_last;
  wire [TAG_W-1:0] drm_gc_dmr_tag;
  wire drm_gc_dmb_valid;
  wire [TAG_W-1:0] drm_gc_dmb_tag;
  wire pgw_gc_job_ready;
  wire [LFN_W-1:0] pgw_gc_done_lfn;
  wire map_gc_ready;
  wire map_gc_rsp_valid;
  wire [TAG_W-1:0] map_gc_rsp_tag;
  wire map_gc_rsp_mapped;
  wire [PFA_W-1:0] map_gc_rsp_pfa;
  wire map_gc_rsp_ok;
  wire blk_gc_vic_ready;
  wire blk_gc_vic_rsp_valid;
  wire blk_gc_vic_rsp_ok;
  wire [PFA_W-1:0] blk_gc_vic_rsp_pfa;
  wire [NUM_DIES-1:0] blk_gc_need;
  wire [NUM_DIES-1:0] blk_gc_room;
  wire [NUM_DIES-1:0] blk_gc_slot;
  wire sch_gc_nrd_ready;
  wire sch_gc_rd_valid;
  wire [DATA_W-1:0] sch_gc_rd_data;
  wire sch_gc_rd_last;
  wire [NRD_USER_W-1:0] sch_gc_rd_user;
  wire gc_job_clean;
  wire gc_job_poison;
  wire pwr_nrd_valid;
  wire [PFA_W-1:0] pwr_nrd_pfa;
  wire [FRAMES_PER_PAIR-1:0] pwr_nrd_fmask;
  wire pwr_nrd_host;
  wire [NTAG_W-1:0] pwr_nrd_tag;
  wire pwr_rd_ready;
  wire pwr_prg_valid;
  wire [PFA_W-1:0] pwr_prg_pfa;
  wire [NTAG_W-1:0] pwr_prg_tag;
  wire pwr_pull_ready;
  wire pwr_wd_valid;
  wire [DATA_W-1:0] pwr_wd_data;
  wire pwr_wd_last;

  // power-loss unit responses and recovery
  wire dir_pwr_dop_ready;
  wire dir_pwr_rsp_valid;
  wire [DRSP_W-1:0] dir_pwr_rsp_code;
  wire [WAY_W-1:0] dir_pwr_rsp_way;
  wire [LFN_W-1:0] dir_pwr_rsp_lfn;
  wire [LINE_MASK_W-1:0] dir_pwr_rsp_vmask;
  wire [LINE_MASK_W-1:0] dir_pwr_rsp_dmask;
  wire [WFLAG_W-1:0] dir_pwr_rsp_flags;
  wire drm_pwr_dmq_ready;
  wire drm_pwr_dmw_ready;
  wire drm_pwr_dmr_valid;
  wire [DATA_W-1:0] drm_pwr_dmr_data;
  wire drm_pwr_dmr_last;
  wire [TAG_W-1:0] drm_pwr_dmr_tag;
  wire drm_pwr_dmb_valid;
  wire [TAG_W-1:0] drm_pwr_dmb_tag;
  wire map_pwr_ready;
  wire map_pwr_rsp_valid;
  wire [TAG_W-1:0] map_pwr_rsp_tag;
  wire map_pwr_rsp_mapped;
  wire [PFA_W-1:0] map_pwr_rsp_pfa;
  wire map_pwr_rsp_ok;
  wire blk_pwr_alloc_ready;
  wire blk_pwr_alloc_rsp_valid;
  wire blk_pwr_alloc_rsp_ok;
  wire [PFA_W-1:0] blk_pwr_alloc_rsp_pfa;
  wire sch_pwr_nrd_ready;
  wire sch_pwr_rd_valid;
  wire [DATA_W-1:0] sch_pwr_rd_data;
  wire sch_pwr_rd_last;
  wire [NRD_USER_W-1:0] sch_pwr_rd_user;
  wire sch_pwr_prg_ready;
  wire sch_pwr_pull_valid;
  wire [NTAG_W-1:0] sch_pwr_pull_tag;
  wire sch_pwr_wd_ready;
  wire sch_pwr_cpl_valid;
  wire [NTAG_W-1:0] sch_pwr_cpl_tag;
  wire sch_pwr_cpl_pass;
  wire [NUM_DIES-1:0] sch_die_idle;
  wire [SEQ_W-1:0] pgw_seq_next;
  wire map_count_idle;
  wire pwr_cnt_valid;
  wire map_pwr_cnt_ready;
  wire pwr_cnt_old_valid;
  wire [BLOCK_ID_W-1:0] pwr_cnt_old_block;
  wire [BLOCK_ID_W-1:0] pwr_cnt_new_block;
  wire blk_table_ready;
  wire pwr_open;
  wire pwr_blk_go;
  wire pwr_mark_valid;
  wire blk_pwr_mark_ready;
  wire [BLOCK_ID_W-1:0] pwr_mark_block;
  wire [MARK_W-1:0] pwr_mark_kind;
  wire [TAB_ENTRY_W-1:0] pwr_mark_entry;
  wire [NUM_DIES-1:0] blk_tab_change;
  wire [NUM_DIES-1:0] blk_erase_busy;
  wire pwr_tab_rd_valid;
  wire blk_tab_rd_ready;
  wire [BLOCK_ID_W-1:0] pwr_tab_rd_block;
  wire blk_tab_rsp_valid;
  wire [TAB_ENTRY_W-1:0] blk_tab_rsp_entry;

  // synchronize reset release
  iol_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n_in(rst_n),
      .rst_n_out(core_rst_n)
  );

  // synchronize power fail and flush request
  iol_sync #(
      .WIDTH(2)
  ) u_input_sync (
      .clk(clk),
      .rst_n(core_rst_n),
      .d({power_fail, flush_req}),
      .q({power_fail_sync, flush_req_sync})
  );

  // hold the power-fail stop until reset
  always @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      pwr_stop <= 1'b0;
    end else if (power_fail_sync) begin
      pwr_stop <= 1'b1;
    end
  end

  // open the host port once the tables are ready and recovery has finished
  assign hst_open = map_ready & blk_ready & pwr_open & ~pwr_stop;

  // Stop host line operations at pwr_stop, except one already offered. A write that
  // reached the directory later could take the way of a frame the drain has already
  // imaged and be acknowledged, and the image would then hold more frames of a set
  // than the set has ways for the reload.
  reg  hst_dop_held_q;
  wire hst_dop_pass = ~pwr_stop | hst_dop_held_q;
  wire hst_dop_valid_dir = hst_dop_valid & hst_dop_pass;
  wire hst_dop_ready_dir;
  assign hst_dop_ready = hst_dop_ready_dir & hst_dop_pass;

  always @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      hst_dop_held_q <= 1'b0;
    end else begin
      hst_dop_held_q <= hst_dop_valid_dir & ~hst_dop_ready_dir;
    end
  end

  // Interrupt, counter and latency sources
  wire [BASE_W-1:0] reg_base_seq;
  wire blk_reserve_low;
  wire pwr_drain_done;
  wire pwr_drain_error;
  wire [REC_STATE_W-1:0] pwr_rec_state;
  wire pgw_gc_done_valid;
  wire pgw_gc_done_ok;
  wire hst_lat_valid;
  wire [HIST_PATH_W-1:0] hst_lat_path;
  wire [HIST_LAT_W-1:0] hst_lat_cycles;
  wire sch_lat_valid;
  wire [HIST_LAT_W-1:0] sch_lat_cycles;

  iol_power #(
      .NUM_DIES(NUM_DIES),
      .NUM_SETS(NUM_SETS),
      .BLOCKS(BLOCKS),
      .PAGES(PAGES)
  ) u_power (
      .clk(clk),
      .rst_n(core_rst_n),
      .reg_base_l2p(reg_base_l2p),
      .reg_base_p2l(reg_base_p2l),
      .reg_base_cache(reg_base_cache),
      .reg_base_poison(reg_base_poison),
      .reg_base_seq(reg_base_seq),
      .pwr_stop(pwr_stop),
      .evc_flush_ack(evc_flush_ack),
      .flush_ack(flush_ack),
      .drain_done(drain_done),
      .map_ready(map_ready),
      .map_count_idle(map_count_idle),
      .blk_table_ready(blk_table_ready),
      .blk_ready(blk_ready),
      .pgw_seq_next(pgw_seq_next),
      .pwr_seq_valid(pwr_seq_valid),
      .pwr_seq_value(pwr_seq_value),
      .pwr_open(pwr_open),
      .pwr_drain_done(pwr_drain_done),
      .pwr_drain_error(pwr_drain_error),
      .pwr_rec_state(pwr_rec_state),
      .pwr_blk_go(pwr_blk_go),
      .pwr_mark_valid(pwr_mark_valid),
      .blk_pwr_mark_ready(blk_pwr_mark_ready),
      .pwr_mark_block(pwr_mark_block),
      .pwr_mark_kind(pwr_mark_kind),
      .pwr_mark_entry(pwr_mark_entry),
      .blk_tab_change(blk_tab_change),
      .blk_erase_busy(blk_erase_busy),
      .pwr_tab_rd_valid(pwr_tab_rd_valid),
      .blk_tab_rd_ready(blk_tab_rd_ready),
      .pwr_tab_rd_block(pwr_tab_rd_block),
      .blk_tab_rsp_valid(blk_tab_rsp_valid),
      .blk_tab_rsp_entry(blk_tab_rsp_entry),
      .pwr_dop_valid(pwr_dop_valid),
      .dir_pwr_dop_ready(dir_pwr_dop_ready),
      .pwr_dop_code(pwr_dop_code),
      .pwr_dop_lfn(pwr_dop_lfn),
      .pwr_dop_way(pwr_dop_way),
      .pwr_dop_mask(pwr_dop_mask),
      .pwr_dop_mask2(pwr_dop_mask2),
      .pwr_dop_flags(pwr_dop_flags),
      .dir_pwr_rsp_valid(dir_pwr_rsp_valid),
      .dir_pwr_rsp_code(dir_pwr_rsp_code),
      .dir_pwr_rsp_way(dir_pwr_rsp_way),
      .dir_pwr_rsp_lfn(dir_pwr_rsp_lfn),
      .dir_pwr_rsp_vmask(dir_pwr_rsp_vmask),
      .dir_pwr_rsp_dmask(dir_pwr_rsp_dmask),
      .dir_pwr_rsp_flags(dir_pwr_rsp_flags),
      .pwr_dmq_valid(pwr_dmq_valid),
      .drm_pwr_dmq_ready(drm_pwr_dmq_ready),
      .pwr_dmq_write(pwr_dmq_write),
      .pwr_dmq_addr(pwr_dmq_addr),
      .pwr_dmq_len(pwr_dmq_len),
      .pwr_dmq_tag(pwr_dmq_tag),
      .pwr_dmw_valid(pwr_dmw_valid),
      .drm_pwr_dmw_ready(drm_pwr_dmw_ready),
      .pwr_dmw_data(pwr_dmw_data),
      .pwr_dmw_strb(pwr_dmw_strb),
      .pwr_dmw_last(pwr_dmw_last),
      .drm_pwr_dmr_valid(drm_pwr_dmr_valid),
      .drm_pwr_dmr_data(drm_pwr_dmr_data),
      .drm_pwr_dmr_last(drm_pwr_dmr_last),
      .drm_pwr_dmr_tag(drm_pwr_dmr_tag),
      .drm_pwr_dmb_valid(drm_pwr_dmb_valid),
      .drm_pwr_dmb_tag(drm_pwr_dmb_tag),
      .pwr_map_valid(pwr_map_valid),
      .map_pwr_ready(map_pwr_ready),
      .pwr_map_code(pwr_map_code),
      .pwr_map_lfn(pwr_map_lfn),
      .pwr_map_pfa(pwr_map_pfa),
      .pwr_map_old(pwr_map_old),
      .pwr_map_mapped(pwr_map_mapped),
      .pwr_map_seq(pwr_map_seq),
      .pwr_map_tag(pwr_map_tag),
      .map_pwr_rsp_valid(map_pwr_rsp_valid),
      .map_pwr_rsp_tag(map_pwr_rsp_tag),
      .map_pwr_rsp_mapped(map_pwr_rsp_mapped),
      .map_pwr_rsp_pfa(map_pwr_rsp_pfa),
      .map_pwr_rsp_ok(map_pwr_rsp_ok),
      .pwr_cnt_valid(pwr_cnt_valid),
      .map_pwr_cnt_ready(map_pwr_cnt_ready),
      .pwr_cnt_old_valid(pwr_cnt_old_valid),
      .pwr_cnt_old_block(pwr_cnt_old_block),
      .pwr_cnt_new_block(pwr_cnt_new_block),
      .pwr_alloc_valid(pwr_alloc_valid),
      .blk_pwr_alloc_ready(blk_pwr_alloc_ready),
      .pwr_alloc_stream(pwr_alloc_stream),
      .pwr_alloc_die(pwr_alloc_die),
      .blk_pwr_alloc_rsp_valid(blk_pwr_alloc_rsp_valid),
      .blk_pwr_alloc_rsp_ok(blk_pwr_alloc_rsp_ok),
      .blk_pwr_alloc_rsp_pfa(blk_pwr_alloc_rsp_pfa),
      .pwr_pres_valid(pwr_pres_valid),
      .pwr_pres_pfa(pwr_pres_pfa),
      .pwr_pres_pass(pwr_pres_pass),
      .pwr_nrd_valid(pwr_nrd_valid),
      .sch_pwr_nrd_ready(sch_pwr_nrd_ready),
      .pwr_nrd_pfa(pwr_nrd_pfa),
      .pwr_nrd_fmask(pwr_nrd_fmask),
      .pwr_nrd_host(pwr_nrd_host),
      .pwr_nrd_tag(pwr_nrd_tag),
      .sch_pwr_rd_valid(sch_pwr_rd_valid),
      .pwr_rd_ready(pwr_rd_ready),
      .sch_pwr_rd_data(sch_pwr_rd_data),
      .sch_pwr_rd_last(sch_pwr_rd_last),
      .sch_pwr_rd_user(sch_pwr_rd_user),
      .pwr_prg_valid(pwr_prg_valid),
      .sch_pwr_prg_ready(sch_pwr_prg_ready),
      .pwr_prg_pfa(pwr_prg_pfa),
      .pwr_prg_tag(pwr_prg_tag),
      .sch_pwr_pull_valid(sch_pwr_pull_valid),
      .sch_pwr_pull_tag(sch_pwr_pull_tag),
      .pwr_pull_ready(pwr_pull_ready),
      .pwr_wd_valid(pwr_wd_valid),
      .sch_pwr_wd_ready(sch_pwr_wd_ready),
      .pwr_wd_data(pwr_wd_data),
      .pwr_wd_last(pwr_wd_last),
      .sch_pwr_cpl_valid(sch_pwr_cpl_valid),
      .sch_pwr_cpl_tag(sch_pwr_cpl_tag),
      .sch_pwr_cpl_pass(sch_pwr_cpl_pass),
      .sch_die_idle(sch_die_idle),
      .pwr_err_valid(pwr_err_valid),
      .pwr_err_code(pwr_err_code),
      .pwr_err_info(pwr_err_info)
  );

  iol_regs #(
      .NUM_DIES(NUM_DIES),
      .NUM_CH(NUM_CH),
      .BLOCKS(BLOCKS),
      .PAGES(PAGES),
      .NUM_SETS(NUM_SETS),
      .MISS_ENTRIES(MISS_ENTRIES),
      .LOGICAL_FRAMES(LOGICAL_FRAMES)
  ) u_regs (
      .clk(clk),
      .rst_n(core_rst_n),
      .psel(psel),
      .penable(penable),
      .paddr(paddr),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .reg_frame_budget(reg_frame_budget),
      .reg_frame_high(reg_frame_high),
      .reg_line_budget(reg_line_budget),
      .reg_line_high(reg_line_high),
      .reg_gc_low(reg_gc_low),
      .reg_gc_high(reg_gc_high),
      .reg_gc_reserve(reg_gc_reserve),
      .reg_wear_delta(reg_wear_delta),
      .reg_wear_enable(reg_wear_enable),
      .reg_gc_enable(reg_gc_enable),
      .reg_gc_policy(reg_gc_policy),
      .reg_min_run(reg_min_run),
      .reg_retry_limit(reg_retry_limit),
      .reg_ckpt_rate(),
      .reg_base_l2p(reg_base_l2p),
      .reg_base_p2l(reg_base_p2l),
      .reg_base_cache(reg_base_cache),
      .reg_base_staging(reg_base_staging),
      .reg_base_journal(reg_base_journal),
      .reg_base_poison(reg_base_poison),
      .reg_base_seq(reg_base_seq),
      .dir_dirty_frames(dir_dirty_frames),
      .dir_dirty_lines(dir_dirty_lines),
      .blk_free_blocks(blk_free_blocks),
      .map_ready(map_ready),
      .hst_open(hst_open),
      .pwr_stop(pwr_stop),
      .flush_ack(flush_ack),
      .hst_err_valid(hst_err_valid),
      .hst_err_code(hst_err_code),
      .hst_err_info(hst_err_info),
      .mis_err_valid(mis_err_valid),
      .mis_err_code(mis_err_code),
      .mis_err_info(mis_err_info),
      .sch_err_valid(sch_err_valid),
      .sch_err_code(sch_err_code),
      .sch_err_info(sch_err_info),
      .pgw_err_valid(pgw_err_valid),
      .pgw_err_code(pgw_err_code),
      .pgw_err_info(pgw_err_info),
      .blk_err_valid(blk_err_valid),
      .blk_err_code(blk_err_code),
      .blk_err_info(blk_err_info),
      .map_err_valid(map_err_valid),
      .map_err_code(map_err_code),
      .map_err_info(map_err_info),
      .drm_rd_err_valid(drm_rd_err_valid),
      .drm_rd_err_info(drm_rd_err_info),
      .drm_wr_err_valid(drm_wr_err_valid),
      .drm_wr_err_info(drm_wr_err_info),
      .pwr_err_valid(pwr_err_valid),
      .pwr_err_code(pwr_err_code),
      .pwr_err_info(pwr_err_info),
      .blk_reserve_low(blk_reserve_low),
      .pwr_drain_done(pwr_drain_done),
      .pwr_drain_error(pwr_drain_error),
      .pwr_rec_state(pwr_rec_state),
      .gc_vic_done_valid(gc_vic_done_valid),
      .pgw_gc_done_valid(pgw_gc_done_valid),
      .pgw_evc_done_valid(pgw_evc_done_valid),
      .pgw_evc_done_ok(pgw_evc_done_ok),
      .hst_lat_valid(hst_lat_valid),
      .hst_lat_path(hst_lat_path),
      .hst_lat_cycles(hst_lat_cycles),
      .sch_lat_valid(sch_lat_valid),
      .sch_lat_cycles(sch_lat_cycles),
      .irq(irq),
      .reg_query_block(reg_query_block),
      .map_query_vcount(map_query_vcount),
      .blk_query_state(blk_query_state),
      .blk_query_ecount(blk_query_ecount)
  );

  iol_host #(
      .HOST_ID_W(HOST_ID_W),
      .LOGICAL_FRAMES(LOGICAL_FRAMES)
  ) u_host (
      .clk(clk),
      .rst_n(core_rst_n),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_arid(s_axi_arid),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arlen(s_axi_arlen),
      .s_axi_arsize(s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .hst_open(hst_open),
      .hst_dop_valid(hst_dop_valid),
      .hst_dop_ready(hst_dop_ready),
      .hst_dop_write(hst_dop_write),
      .hst_dop_lfn(hst_dop_lfn),
      .hst_dop_line(hst_dop_line),
      .hst_dop_tag(hst_dop_tag),
      .hst_dop_bmask(hst_dop_bmask),
      .dir_hst_rsp_valid(dir_hst_rsp_valid),
      .dir_hst_rsp_code(dir_hst_rsp_code),
      .dir_hst_rsp_tag(dir_hst_rsp_tag),
      .drm_hrd_valid(drm_hrd_valid),
      .drm_hrd_tag(drm_hrd_tag),
      .drm_hrd_data(drm_hrd_data),
      .drm_rline_map(drm_rline_map),
      .drm_rline_beat(drm_rline_beat),
      .drm_rline_poison(drm_rline_poison),
      .drm_hwr_valid(drm_hwr_valid),
      .drm_hwr_tag(drm_hwr_tag),
      .drm_hwr_err(drm_hwr_err),
      .drm_wbuf_rd_en(drm_wbuf_rd_en),
      .drm_wbuf_rd_tag(drm_wbuf_rd_tag),
      .drm_wbuf_rd_beat(drm_wbuf_rd_beat),
      .hst_wbuf_rd_data(hst_wbuf_rd_data),
      .hst_wbuf_rd_strb(hst_wbuf_rd_strb),
      .hst_rline_beat(hst_rline_beat),
      .hst_rline_one(hst_rline_one),
      .mis_hst_replay_valid(mis_hst_replay_valid),
      .mis_hst_replay_tag(mis_hst_replay_tag),
      .mis_hrd_valid(mis_hrd_valid),
      .mis_hrd_ready(mis_hrd_ready),
      .mis_hrd_tag(mis_hrd_tag),
      .mis_hrd_beat(mis_hrd_beat),
      .mis_hrd_data(mis_hrd_data),
      .mis_hrd_err(mis_hrd_err),
      .hst_err_valid(hst_err_valid),
      .hst_err_code(hst_err_code),
      .hst_err_info(hst_err_info),
      .hst_lat_valid(hst_lat_valid),
      .hst_lat_path(hst_lat_path),
      .hst_lat_cycles(hst_lat_cycles)
  );

  iol_dir #(
      .NUM_SETS(NUM_SETS),
      .MISS_ENTRIES(MISS_ENTRIES)
  ) u_dir (
      .clk(clk),
      .rst_n(core_rst_n),
      .hst_dop_valid(hst_dop_valid_dir),
      .hst_dop_ready(hst_dop_ready_dir),
      .hst_dop_write(hst_dop_write),
      .hst_dop_lfn(hst_dop_lfn),
      .hst_dop_line(hst_dop_line),
      .hst_dop_tag(hst_dop_tag),
      .hst_dop_bmask(hst_dop_bmask),
      .dir_hst_rsp_valid(dir_hst_rsp_valid),
      .dir_hst_rsp_code(dir_hst_rsp_code),
      .dir_hst_rsp_tag(dir_hst_rsp_tag),
      .mis_dop_valid(mis_dop_valid),
      .mis_dop_ready(mis_dop_ready),
      .mis_dop_code(mis_dop_code),
      .mis_dop_lfn(mis_dop_lfn),
      .mis_dop_way(mis_dop_way),
      .mis_dop_mask(mis_dop_mask),
      .mis_dop_mask2(mis_dop_mask2),
      .mis_dop_flags(mis_dop_flags),
      .dir_mis_rsp_valid(dir_mis_rsp_valid),
      .dir_mis_rsp_code(dir_mis_rsp_code),
      .dir_mis_rsp_way(dir_mis_rsp_way),
      .dir_mis_rsp_lfn(dir_mis_rsp_lfn),
      .dir_mis_rsp_vmask(dir_mis_rsp_vmask),
      .dir_mis_rsp_dmask(dir_mis_rsp_dmask),
      .dir_mis_rsp_flags(dir_mis_rsp_flags),
      .evc_dop_valid(evc_dop_valid),
      .evc_dop_ready(evc_dop_ready),
      .evc_dop_code(evc_dop_code),
      .evc_dop_lfn(evc_dop_lfn),
      .evc_dop_way(evc_dop_way),
      .evc_dop_mask(evc_dop_mask),
      .evc_dop_mask2(evc_dop_mask2),
      .evc_dop_flags(evc_dop_flags),
      .dir_evc_rsp_valid(dir_evc_rsp_valid),
      .dir_evc_rsp_code(dir_evc_rsp_code),
      .dir_evc_rsp_way(dir_evc_rsp_way),
      .dir_evc_rsp_lfn(dir_evc_rsp_lfn),
      .dir_evc_rsp_vmask(dir_evc_rsp_vmask),
      .dir_evc_rsp_dmask(dir_evc_rsp_dmask),
      .dir_evc_rsp_flags(dir_evc_rsp_flags),
      .pgw_dop_valid(pgw_dop_valid),
      .pgw_dop_ready(pgw_dop_ready),
      .pgw_dop_code(pgw_dop_code),
      .pgw_dop_lfn(pgw_dop_lfn),
      .pgw_dop_way(pgw_dop_way),
      .pgw_dop_mask(pgw_dop_mask),
      .pgw_dop_mask2(pgw_dop_mask2),
      .pgw_dop_flags(pgw_dop_flags),
      .dir_pgw_rsp_valid(dir_pgw_rsp_valid),
      .dir_pgw_rsp_code(dir_pgw_rsp_code),
      .dir_pgw_rsp_way(dir_pgw_rsp_way),
      .dir_pgw_rsp_lfn(dir_pgw_rsp_lfn),
      .dir_pgw_rsp_vmask(dir_pgw_rsp_vmask),
      .dir_pgw_rsp_dmask(dir_pgw_rsp_dmask),
      .dir_pgw_rsp_flags(dir_pgw_rsp_flags),
      .gc_dop_valid(gc_dop_valid),
      .gc_dop_ready(gc_dop_ready),
      .gc_dop_code(gc_dop_code),
      .gc_dop_lfn(gc_dop_lfn),
      .gc_dop_way(gc_dop_way),
      .gc_dop_mask(gc_dop_mask),
      .gc_dop_mask2(gc_dop_mask2),
      .gc_dop_flags(gc_dop_flags),
      .dir_gc_rsp_valid(dir_gc_rsp_valid),
      .dir_gc_rsp_code(dir_gc_rsp_code),
      .dir_gc_rsp_way(dir_gc_rsp_way),
      .dir_gc_rsp_lfn(dir_gc_rsp_lfn),
      .dir_gc_rsp_vmask(dir_gc_rsp_vmask),
      .dir_gc_rsp_dmask(dir_gc_rsp_dmask),
      .dir_gc_rsp_flags(dir_gc_rsp_flags),
      .pwr_dop_valid(pwr_dop_valid),
      .pwr_dop_ready(dir_pwr_dop_ready),
      .pwr_dop_code(pwr_dop_code),
      .pwr_dop_lfn(pwr_dop_lfn),
      .pwr_dop_way(pwr_dop_way),
      .pwr_dop_mask(pwr_dop_mask),
      .pwr_dop_mask2(pwr_dop_mask2),
      .pwr_dop_flags(pwr_dop_flags),
      .dir_pwr_rsp_valid(dir_pwr_rsp_valid),
      .dir_pwr_rsp_code(dir_pwr_rsp_code),
      .dir_pwr_rsp_way(dir_pwr_rsp_way),
      .dir_pwr_rsp_lfn(dir_pwr_rsp_lfn),
      .dir_pwr_rsp_vmask(dir_pwr_rsp_vmask),
      .dir_pwr_rsp_dmask(dir_pwr_rsp_dmask),
      .dir_pwr_rsp_flags(dir_pwr_rsp_flags),
      .dir_mis_valid(dir_mis_valid),
      .dir_mis_code(dir_mis_code),
      .dir_mis_lfn(dir_mis_lfn),
      .dir_mis_way(dir_mis_way),
      .dir_mis_line(dir_mis_line),
      .dir_mis_tag(dir_mis_tag),
      .dir_mis_bmask(dir_mis_bmask),
      .mis_dir_space(mis_dir_space),
      .mis_dir_credit(mis_dir_credit),
      .dir_drd_valid(dir_drd_valid),
      .drm_drd_ready(drm_drd_ready),
      .dir_drd_frame(dir_drd_frame),
      .dir_drd_line(dir_drd_line),
      .dir_drd_tag(dir_drd_tag),
      .dir_drd_poison(dir_drd_poison),
      .dir_dwr_valid(dir_dwr_valid),
      .drm_dwr_ready(drm_dwr_ready),
      .dir_dwr_frame(dir_dwr_frame),
      .dir_dwr_line(dir_dwr_line),
      .dir_dwr_tag(dir_dwr_tag),
      .dir_dwr_poison(dir_dwr_poison),
      .dir_evc_demand_valid(dir_evc_demand_valid),
      .dir_evc_demand_set(dir_evc_demand_set),
      .reg_frame_budget(reg_frame_budget),
      .reg_line_budget(reg_line_budget),
      .dir_dirty_frames(dir_dirty_frames),
      .dir_dirty_lines(dir_dirty_lines)
  );

  iol_miss #(
      .MISS_ENTRIES(MISS_ENTRIES),
      .NUM_SETS(NUM_SETS)
  ) u_miss (
      .clk(clk),
      .rst_n(core_rst_n),
      .reg_base_cache(reg_base_cache),
      .reg_base_poison(reg_base_poison),
      .dir_mis_valid(dir_mis_valid),
      .dir_mis_code(dir_mis_code),
      .dir_mis_lfn(dir_mis_lfn),
      .dir_mis_way(dir_mis_way),
      .dir_mis_line(dir_mis_line),
      .dir_mis_tag(dir_mis_tag),
      .dir_mis_bmask(dir_mis_bmask),
      .mis_dir_space(mis_dir_space),
      .mis_dir_credit(mis_dir_credit),
      .mis_dop_valid(mis_dop_valid),
      .mis_dop_ready(mis_dop_ready),
      .mis_dop_code(mis_dop_code),
      .mis_dop_lfn(mis_dop_lfn),
      .mis_dop_way(mis_dop_way),
      .mis_dop_mask(mis_dop_mask),
      .mis_dop_mask2(mis_dop_mask2),
      .mis_dop_flags(mis_dop_flags),
      .dir_mis_rsp_valid(dir_mis_rsp_valid),
      .dir_mis_rsp_code(dir_mis_rsp_code),
      .dir_mis_rsp_way(dir_mis_rsp_way),
      .dir_mis_rsp_lfn(dir_mis_rsp_lfn),
      .dir_mis_rsp_vmask(dir_mis_rsp_vmask),
      .dir_mis_rsp_dmask(dir_mis_rsp_dmask),
      .dir_mis_rsp_flags(dir_mis_rsp_flags),
      .mis_hst_replay_valid(mis_hst_replay_valid),
      .mis_hst_replay_tag(mis_hst_replay_tag),
      .mis_hrd_valid(mis_hrd_valid),
      .mis_hrd_ready(mis_hrd_ready),
      .mis_hrd_tag(mis_hrd_tag),
      .mis_hrd_beat(mis_hrd_beat),
      .mis_hrd_data(mis_hrd_data),
      .mis_hrd_err(mis_hrd_err),
      .mis_map_valid(mis_map_valid),
      .map_mis_ready(map_mis_ready),
      .mis_map_code(mis_map_code),
      .mis_map_lfn(mis_map_lfn),
      .mis_map_pfa(mis_map_pfa),
      .mis_map_old(mis_map_old),
      .mis_map_mapped(mis_map_mapped),
      .mis_map_seq(mis_map_seq),
      .mis_map_tag(mis_map_tag),
      .map_mis_rsp_valid(map_mis_rsp_valid),
      .map_mis_rsp_tag(map_mis_rsp_tag),
      .map_mis_rsp_mapped(map_mis_rsp_mapped),
      .map_mis_rsp_pfa(map_mis_rsp_pfa),
      .map_mis_rsp_ok(map_mis_rsp_ok),
      .mis_nrd_valid(mis_nrd_valid),
      .sch_mis_nrd_ready(sch_mis_nrd_ready),
      .mis_nrd_pfa(mis_nrd_pfa),
      .mis_nrd_fmask(mis_nrd_fmask),
      .mis_nrd_host(mis_nrd_host),
      .mis_nrd_tag(mis_nrd_tag),
      .sch_mis_rd_valid(sch_mis_rd_valid),
      .mis_rd_ready(mis_rd_ready),
      .sch_mis_rd_data(sch_mis_rd_data),
      .sch_mis_rd_last(sch_mis_rd_last),
      .sch_mis_rd_user(sch_mis_rd_user),
      .mis_dmq_valid(mis_dmq_valid),
      .drm_mis_dmq_ready(drm_mis_dmq_ready),
      .mis_dmq_write(mis_dmq_write),
      .mis_dmq_addr(mis_dmq_addr),
      .mis_dmq_len(mis_dmq_len),
      .mis_dmq_tag(mis_dmq_tag),
      .mis_dmw_valid(mis_dmw_valid),
      .drm_mis_dmw_ready(drm_mis_dmw_ready),
      .mis_dmw_data(mis_dmw_data),
      .mis_dmw_strb(mis_dmw_strb),
      .mis_dmw_last(mis_dmw_last),
      .drm_mis_dmr_valid(drm_mis_dmr_valid),
      .drm_mis_dmr_data(drm_mis_dmr_data),
      .drm_mis_dmr_last(drm_mis_dmr_last),
      .drm_mis_dmr_tag(drm_mis_dmr_tag),
      .drm_mis_dmb_valid(drm_mis_dmb_valid),
      .drm_mis_dmb_tag(drm_mis_dmb_tag),
      .mis_err_valid(mis_err_valid),
      .mis_err_code(mis_err_code),
      .mis_err_info(mis_err_info)
  );

  iol_dram #(
      .DRAM_ID_W(DRAM_ID_W)
  ) u_dram (
      .clk(clk),
      .rst_n(core_rst_n),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .reg_base_cache(reg_base_cache),
      .reg_base_poison(reg_base_poison),
      .dir_drd_valid(dir_drd_valid),
      .drm_drd_ready(drm_drd_ready),
      .dir_drd_frame(dir_drd_frame),
      .dir_drd_line(dir_drd_line),
      .dir_drd_tag(dir_drd_tag),
      .dir_drd_poison(dir_drd_poison),
      .dir_dwr_valid(dir_dwr_valid),
      .drm_dwr_ready(drm_dwr_ready),
      .dir_dwr_frame(dir_dwr_frame),
      .dir_dwr_line(dir_dwr_line),
      .dir_dwr_tag(dir_dwr_tag),
      .dir_dwr_poison(dir_dwr_poison),
      .drm_hrd_valid(drm_hrd_valid),
      .drm_hrd_tag(drm_hrd_tag),
      .drm_hrd_data(drm_hrd_data),
      .drm_rline_map(drm_rline_map),
      .drm_rline_beat(drm_rline_beat),
      .drm_rline_poison(drm_rline_poison),
      .drm_hwr_valid(drm_hwr_valid),
      .drm_hwr_tag(drm_hwr_tag),
      .drm_hwr_err(drm_hwr_err),
      .drm_wbuf_rd_en(drm_wbuf_rd_en),
      .drm_wbuf_rd_tag(drm_wbuf_rd_tag),
      .drm_wbuf_rd_beat(drm_wbuf_rd_beat),
      .hst_wbuf_rd_data(hst_wbuf_rd_data),
      .hst_wbuf_rd_strb(hst_wbuf_rd_strb),
      .hst_rline_beat(hst_rline_beat),
      .hst_rline_one(hst_rline_one),
      .mis_dmq_valid(mis_dmq_valid),
      .drm_mis_dmq_ready(drm_mis_dmq_ready),
      .mis_dmq_write(mis_dmq_write),
      .mis_dmq_addr(mis_dmq_addr),
      .mis_dmq_len(mis_dmq_len),
      .mis_dmq_tag(mis_dmq_tag),
      .mis_dmw_valid(mis_dmw_valid),
      .drm_mis_dmw_ready(drm_mis_dmw_ready),
      .mis_dmw_data(mis_dmw_data),
      .mis_dmw_strb(mis_dmw_strb),
      .mis_dmw_last(mis_dmw_last),
      .drm_mis_dmr_valid(drm_mis_dmr_valid),
      .drm_mis_dmr_data(drm_mis_dmr_data),
      .drm_mis_dmr_last(drm_mis_dmr_last),
      .drm_mis_dmr_tag(drm_mis_dmr_tag),
      .drm_mis_dmb_valid(drm_mis_dmb_valid),
      .drm_mis_dmb_tag(drm_mis_dmb_tag),
      .pgw_dmq_valid(pgw_dmq_valid),
      .drm_pgw_dmq_ready(drm_pgw_dmq_ready),
      .pgw_dmq_write(pgw_dmq_write),
      .pgw_dmq_addr(pgw_dmq_addr),
      .pgw_dmq_len(pgw_dmq_len),
      .pgw_dmq_tag(pgw_dmq_tag),
      .pgw_dmw_valid(pgw_dmw_valid),
      .drm_pgw_dmw_ready(drm_pgw_dmw_ready),
      .pgw_dmw_data(pgw_dmw_data),
      .pgw_dmw_strb(pgw_dmw_strb),
      .pgw_dmw_last(pgw_dmw_last),
      .drm_pgw_dmr_valid(drm_pgw_dmr_valid),
      .drm_pgw_dmr_data(drm_pgw_dmr_data),
      .drm_pgw_dmr_last(drm_pgw_dmr_last),
      .drm_pgw_dmr_tag(drm_pgw_dmr_tag),
      .drm_pgw_dmb_valid(drm_pgw_dmb_valid),
      .drm_pgw_dmb_tag(drm_pgw_dmb_tag),
      .map_dmq_valid(map_dmq_valid),
      .drm_map_dmq_ready(drm_map_dmq_ready),
      .map_dmq_write(map_dmq_write),
      .map_dmq_addr(map_dmq_addr),
      .map_dmq_len(map_dmq_len),
      .map_dmq_tag(map_dmq_tag),
      .map_dmw_valid(map_dmw_valid),
      .drm_map_dmw_ready(drm_map_dmw_ready),
      .map_dmw_data(map_dmw_data),
      .map_dmw_strb(map_dmw_strb),
      .map_dmw_last(map_dmw_last),
      .drm_map_dmr_valid(drm_map_dmr_valid),
      .drm_map_dmr_data(drm_map_dmr_data),
      .drm_map_dmr_last(drm_map_dmr_last),
      .drm_map_dmr_tag(drm_map_dmr_tag),
      .drm_map_dmb_valid(drm_map_dmb_valid),
      .drm_map_dmb_tag(drm_map_dmb_tag),
      .gc_dmq_valid(gc_dmq_valid),
      .drm_gc_dmq_ready(drm_gc_dmq_ready),
      .gc_dmq_write(gc_dmq_write),
      .gc_dmq_addr(gc_dmq_addr),
      .gc_dmq_len(gc_dmq_len),
      .gc_dmq_tag(gc_dmq_tag),
      .gc_dmw_valid(gc_dmw_valid),
      .drm_gc_dmw_ready(drm_gc_dmw_ready),
      .gc_dmw_data(gc_dmw_data),
      .gc_dmw_strb(gc_dmw_strb),
      .gc_dmw_last(gc_dmw_last),
      .drm_gc_dmr_valid(drm_gc_dmr_valid),
      .drm_gc_dmr_data(drm_gc_dmr_data),
      .drm_gc_dmr_last(drm_gc_dmr_last),
      .drm_gc_dmr_tag(drm_gc_dmr_tag),
      .drm_gc_dmb_valid(drm_gc_dmb_valid),
      .drm_gc_dmb_tag(drm_gc_dmb_tag),
      .pwr_dmq_valid(pwr_dmq_valid),
      .drm_pwr_dmq_ready(drm_pwr_dmq_ready),
      .pwr_dmq_write(pwr_dmq_write),
      .pwr_dmq_addr(pwr_dmq_addr),
      .pwr_dmq_len(pwr_dmq_len),
      .pwr_dmq_tag(pwr_dmq_tag),
      .pwr_dmw_valid(pwr_dmw_valid),
      .drm_pwr_dmw_ready(drm_pwr_dmw_ready),
      .pwr_dmw_data(pwr_dmw_data),
      .pwr_dmw_strb(pwr_dmw_strb),
      .pwr_dmw_last(pwr_dmw_last),
      .drm_pwr_dmr_valid(drm_pwr_dmr_valid),
      .drm_pwr_dmr_data(drm_pwr_dmr_data),
      .drm_pwr_dmr_last(drm_pwr_dmr_last),
      .drm_pwr_dmr_tag(drm_pwr_dmr_tag),
      .drm_pwr_dmb_valid(drm_pwr_dmb_valid),
      .drm_pwr_dmb_tag(drm_pwr_dmb_tag),
      .drm_rd_err_valid(drm_rd_err_valid),
      .drm_rd_err_info(drm_rd_err_info),
      .drm_wr_err_valid(drm_wr_err_valid),
      .drm_wr_err_info(drm_wr_err_info)
  );

  iol_evict #(
      .NUM_SETS(NUM_SETS)
  ) u_evict (
      .clk(clk),
      .rst_n(core_rst_n),
      .reg_frame_budget(reg_frame_budget),
      .reg_frame_high(reg_frame_high),
      .reg_line_budget(reg_line_budget),
      .reg_line_high(reg_line_high),
      .dir_dirty_frames(dir_dirty_frames),
      .dir_dirty_lines(dir_dirty_lines),
      .dir_evc_demand_valid(dir_evc_demand_valid),
      .dir_evc_demand_set(dir_evc_demand_set),
      .evc_dop_valid(evc_dop_valid),
      .evc_dop_ready(evc_dop_ready),
      .evc_dop_code(evc_dop_code),
      .evc_dop_lfn(evc_dop_lfn),
      .evc_dop_way(evc_dop_way),
      .evc_dop_mask(evc_dop_mask),
      .evc_dop_mask2(evc_dop_mask2),
      .evc_dop_flags(evc_dop_flags),
      .dir_evc_rsp_valid(dir_evc_rsp_valid),
      .dir_evc_rsp_code(dir_evc_rsp_code),
      .dir_evc_rsp_way(dir_evc_rsp_way),
      .dir_evc_rsp_lfn(dir_evc_rsp_lfn),
      .dir_evc_rsp_vmask(dir_evc_rsp_vmask),
      .dir_evc_rsp_dmask(dir_evc_rsp_dmask),
      .dir_evc_rsp_flags(dir_evc_rsp_flags),
      .evc_job_valid(evc_job_valid),
      .pgw_evc_job_ready(pgw_evc_job_ready),
      .evc_job_lfn(evc_job_lfn),
      .evc_job_way(evc_job_way),
      .evc_job_vmask(evc_job_vmask),
      .evc_job_src_valid(evc_job_src_valid),
      .evc_job_src_pfa(evc_job_src_pfa),
      .evc_job_seq_valid(evc_job_seq_valid),
      .evc_job_seq(evc_job_seq),
      .evc_job_die(evc_job_die),
      .evc_job_poison(evc_job_poison),
      .pgw_evc_done_valid(pgw_evc_done_valid),
      .pgw_evc_done_lfn(pgw_evc_done_lfn),
      .pgw_evc_done_ok(pgw_evc_done_ok),
      .flush_req(flush_req_sync),
      .evc_flush_ack(evc_flush_ack),
      .pwr_stop(pwr_stop)
  );

  iol_page_writer #(
      .NUM_DIES(NUM_DIES),
      .NUM_SETS(NUM_SETS)
  ) u_page_writer (
      .clk(clk),
      .rst_n(core_rst_n),
      .reg_base_cache(reg_base_cache),
      .reg_base_staging(reg_base_staging),
      .reg_base_poison(reg_base_poison),
      .evc_job_valid(evc_job_valid),
      .pgw_evc_job_ready(pgw_evc_job_ready),
      .evc_job_lfn(evc_job_lfn),
      .evc_job_way(evc_job_way),
      .evc_job_vmask(evc_job_vmask),
      .evc_job_src_valid(evc_job_src_valid),
      .evc_job_src_pfa(evc_job_src_pfa),
      .evc_job_seq_valid(evc_job_seq_valid),
      .evc_job_seq(evc_job_seq),
      .evc_job_die(evc_job_die),
      .evc_job_poison(evc_job_poison),
      .pgw_evc_done_valid(pgw_evc_done_valid),
      .pgw_evc_done_lfn(pgw_evc_done_lfn),
      .pgw_evc_done_ok(pgw_evc_done_ok),
      .gc_job_valid(gc_job_valid),
      .pgw_gc_job_ready(pgw_gc_job_ready),
      .gc_job_lfn(gc_job_lfn),
      .gc_job_way(gc_job_way),
      .gc_job_vmask(gc_job_vmask),
      .gc_job_src_valid(gc_job_src_valid),
      .gc_job_src_pfa(gc_job_src_pfa),
      .gc_job_seq_valid(gc_job_seq_valid),
      .gc_job_seq(gc_job_seq),
      .gc_job_die(gc_job_die),
      .gc_job_clean(gc_job_clean),
      .gc_job_poison(gc_job_poison),
      .pgw_gc_done_valid(pgw_gc_done_valid),
      .pgw_gc_done_lfn(pgw_gc_done_lfn),
      .pgw_gc_done_ok(pgw_gc_done_ok),
      .pgw_dop_valid(pgw_dop_valid),
      .pgw_dop_ready(pgw_dop_ready),
      .pgw_dop_code(pgw_dop_code),
      .pgw_dop_lfn(pgw_dop_lfn),
      .pgw_dop_way(pgw_dop_way),
      .pgw_dop_mask(pgw_dop_mask),
      .pgw_dop_mask2(pgw_dop_mask2),
      .pgw_dop_flags(pgw_dop_flags),
      .dir_pgw_rsp_valid(dir_pgw_rsp_valid),
      .dir_pgw_rsp_code(dir_pgw_rsp_code),
      .dir_pgw_rsp_way(dir_pgw_rsp_way),
      .dir_pgw_rsp_lfn(dir_pgw_rsp_lfn),
      .dir_pgw_rsp_vmask(dir_pgw_rsp_vmask),
      .dir_pgw_rsp_dmask(dir_pgw_rsp_dmask),
      .dir_pgw_rsp_flags(dir_pgw_rsp_flags),
      .pgw_alloc_valid(pgw_alloc_valid),
      .blk_pgw_alloc_ready(blk_pgw_alloc_ready),
      .pgw_alloc_stream(pgw_alloc_stream),
      .pgw_alloc_die(pgw_alloc_die),
      .blk_pgw_alloc_rsp_valid(blk_pgw_alloc_rsp_valid),
      .blk_pgw_alloc_rsp_ok(blk_pgw_alloc_rsp_ok),
      .blk_pgw_alloc_rsp_pfa(blk_pgw_alloc_rsp_pfa),
      .pgw_pres_valid(pgw_pres_valid),
      .pgw_pres_pfa(pgw_pres_pfa),
      .pgw_pres_pass(pgw_pres_pass),
      .pgw_host_busy(pgw_host_busy),
      .pgw_map_valid(pgw_map_valid),
      .map_pgw_ready(map_pgw_ready),
      .pgw_map_code(pgw_map_code),
      .pgw_map_lfn(pgw_map_lfn),
      .pgw_map_pfa(pgw_map_pfa),
      .pgw_map_old(pgw_map_old),
      .pgw_map_mapped(pgw_map_mapped),
      .pgw_map_seq(pgw_map_seq),
      .pgw_map_tag(pgw_map_tag),
      .map_pgw_rsp_valid(map_pgw_rsp_valid),
      .map_pgw_rsp_tag(map_pgw_rsp_tag),
      .map_pgw_rsp_mapped(map_pgw_rsp_mapped),
      .map_pgw_rsp_pfa(map_pgw_rsp_pfa),
      .map_pgw_rsp_ok(map_pgw_rsp_ok),
      .pgw_nrd_valid(pgw_nrd_valid),
      .sch_pgw_nrd_ready(sch_pgw_nrd_ready),
      .pgw_nrd_pfa(pgw_nrd_pfa),
      .pgw_nrd_fmask(pgw_nrd_fmask),
      .pgw_nrd_host(pgw_nrd_host),
      .pgw_nrd_tag(pgw_nrd_tag),
      .sch_pgw_rd_valid(sch_pgw_rd_valid),
      .pgw_rd_ready(pgw_rd_ready),
      .sch_pgw_rd_data(sch_pgw_rd_data),
      .sch_pgw_rd_last(sch_pgw_rd_last),
      .sch_pgw_rd_user(sch_pgw_rd_user),
      .pgw_prg_valid(pgw_prg_valid),
      .sch_pgw_prg_ready(sch_pgw_prg_ready),
      .pgw_prg_pfa(pgw_prg_pfa),
      .pgw_prg_tag(pgw_prg_tag),
      .sch_pgw_pull_valid(sch_pgw_pull_valid),
      .sch_pgw_pull_tag(sch_pgw_pull_tag),
      .pgw_pull_ready(pgw_pull_ready),
      .pgw_wd_valid(pgw_wd_valid),
      .sch_pgw_wd_ready(sch_pgw_wd_ready),
      .pgw_wd_data(pgw_wd_data),
      .pgw_wd_last(pgw_wd_last),
      .sch_pgw_cpl_valid(sch_pgw_cpl_valid),
      .sch_pgw_cpl_tag(sch_pgw_cpl_tag),
      .sch_pgw_cpl_pass(sch_pgw_cpl_pass),
      .pgw_dmq_valid(pgw_dmq_valid),
      .drm_pgw_dmq_ready(drm_pgw_dmq_ready),
      .pgw_dmq_write(pgw_dmq_write),
      .pgw_dmq_addr(pgw_dmq_addr),
      .pgw_dmq_len(pgw_dmq_len),
      .pgw_dmq_tag(pgw_dmq_tag),
      .pgw_dmw_valid(pgw_dmw_valid),
      .drm_pgw_dmw_ready(drm_pgw_dmw_ready),
      .pgw_dmw_data(pgw_dmw_data),
      .pgw_dmw_strb(pgw_dmw_strb),
      .pgw_dmw_last(pgw_dmw_last),
      .drm_pgw_dmr_valid(drm_pgw_dmr_valid),
      .drm_pgw_dmr_data(drm_pgw_dmr_data),
      .drm_pgw_dmr_last(drm_pgw_dmr_last),
      .drm_pgw_dmr_tag(drm_pgw_dmr_tag),
      .drm_pgw_dmb_valid(drm_pgw_dmb_valid),
      .drm_pgw_dmb_tag(drm_pgw_dmb_tag),
      .pwr_seq_valid(pwr_seq_valid),
      .pwr_seq_value(pwr_seq_value),
      .pwr_seq_limit({SEQ_W{1'b1}}),
      .pgw_seq_next(pgw_seq_next),
      .pwr_stop(pwr_stop),
      .pgw_err_valid(pgw_err_valid),
      .pgw_err_code(pgw_err_code),
      .pgw_err_info(pgw_err_info)
  );

  iol_map #(
      .NUM_DIES(NUM_DIES),
      .BLOCKS(BLOCKS),
      .PAGES(PAGES),
      .MAP_LINES(MAP_LINES),
      .LOGICAL_FRAMES(LOGICAL_FRAMES)
  ) u_map (
      .clk(clk),
      .rst_n(core_rst_n),
      .reg_base_l2p(reg_base_l2p),
      .reg_base_p2l(reg_base_p2l),
      .reg_base_journal(reg_base_journal),
      .mis_map_valid(mis_map_valid),
      .map_mis_ready(map_mis_ready),
      .mis_map_code(mis_map_code),
      .mis_map_lfn(mis_map_lfn),
      .mis_map_pfa(mis_map_pfa),
      .mis_map_old(mis_map_old),
      .mis_map_mapped(mis_map_mapped),
      .mis_map_seq(mis_map_seq),
      .mis_map_tag(mis_map_tag),
      .map_mis_rsp_valid(map_mis_rsp_valid),
      .map_mis_rsp_tag(map_mis_rsp_tag),
      .map_mis_rsp_mapped(map_mis_rsp_mapped),
      .map_mis_rsp_pfa(map_mis_rsp_pfa),
      .map_mis_rsp_ok(map_mis_rsp_ok),
      .pgw_map_valid(pgw_map_valid),
      .map_pgw_ready(map_pgw_ready),
      .pgw_map_code(pgw_map_code),
      .pgw_map_lfn(pgw_map_lfn),
      .pgw_map_pfa(pgw_map_pfa),
      .pgw_map_old(pgw_map_old),
      .pgw_map_mapped(pgw_map_mapped),
      .pgw_map_seq(pgw_map_seq),
      .pgw_map_tag(pgw_map_tag),
      .map_pgw_rsp_valid(map_pgw_rsp_valid),
      .map_pgw_rsp_tag(map_pgw_rsp_tag),
      .map_pgw_rsp_mapped(map_pgw_rsp_mapped),
      .map_pgw_rsp_pfa(map_pgw_rsp_pfa),
      .map_pgw_rsp_ok(map_pgw_rsp_ok),
      .gc_map_valid(gc_map_valid),
      .map_gc_ready(map_gc_ready),
      .gc_map_code(gc_map_code),
      .gc_map_lfn(gc_map_lfn),
      .gc_map_pfa(gc_map_pfa),
      .gc_map_old(gc_map_old),
      .gc_map_mapped(gc_map_mapped),
      .gc_map_seq(gc_map_seq),
      .gc_map_tag(gc_map_tag),
      .map_gc_rsp_valid(map_gc_rsp_valid),
      .map_gc_rsp_tag(map_gc_rsp_tag),
      .map_gc_rsp_mapped(map_gc_rsp_mapped),
      .map_gc_rsp_pfa(map_gc_rsp_pfa),
      .map_gc_rsp_ok(map_gc_rsp_ok),
      .pwr_map_valid(pwr_map_valid),
      .map_pwr_ready(map_pwr_ready),
      .pwr_map_code(pwr_map_code),
      .pwr_map_lfn(pwr_map_lfn),
      .pwr_map_pfa(pwr_map_pfa),
      .pwr_map_old(pwr_map_old),
      .pwr_map_mapped(pwr_map_mapped),
      .pwr_map_seq(pwr_map_seq),
      .pwr_map_tag(pwr_map_tag),
      .map_pwr_rsp_valid(map_pwr_rsp_valid),
      .map_pwr_rsp_tag(map_pwr_rsp_tag),
      .map_pwr_rsp_mapped(map_pwr_rsp_mapped),
      .map_pwr_rsp_pfa(map_pwr_rsp_pfa),
      .map_pwr_rsp_ok(map_pwr_rsp_ok),
      .pwr_cnt_valid(pwr_cnt_valid),
      .map_pwr_cnt_ready(map_pwr_cnt_ready),
      .pwr_cnt_old_valid(pwr_cnt_old_valid),
      .pwr_cnt_old_block(pwr_cnt_old_block),
      .pwr_cnt_new_block(pwr_cnt_new_block),
      .map_dmq_valid(map_dmq_valid),
      .drm_map_dmq_ready(drm_map_dmq_ready),
      .map_dmq_write(map_dmq_write),
      .map_dmq_addr(map_dmq_addr),
      .map_dmq_len(map_dmq_len),
      .map_dmq_tag(map_dmq_tag),
      .map_dmw_valid(map_dmw_valid),
      .drm_map_dmw_ready(drm_map_dmw_ready),
      .map_dmw_data(map_dmw_data),
      .map_dmw_strb(map_dmw_strb),
      .map_dmw_last(map_dmw_last),
      .drm_map_dmr_valid(drm_map_dmr_valid),
      .drm_map_dmr_data(drm_map_dmr_data),
      .drm_map_dmr_last(drm_map_dmr_last),
      .drm_map_dmr_tag(drm_map_dmr_tag),
      .drm_map_dmb_valid(drm_map_dmb_valid),
      .drm_map_dmb_tag(drm_map_dmb_tag),
      .map_blk_vc_valid(map_blk_vc_valid),
      .map_blk_vc_block(map_blk_vc_block),
      .map_blk_vc_count(map_blk_vc_count),
      .map_blk_vc_idle(map_blk_vc_idle),
      .blk_map_vc_ready(blk_map_vc_ready),
      .map_ready(map_ready),
      .map_count_idle(map_count_idle),
      .map_err_valid(map_err_valid),
      .map_err_code(map_err_code),
      .map_err_info(map_err_info),
      .reg_query_block(reg_query_block),
      .map_query_vcount(map_query_vcount)
  );

  iol_block #(
      .NUM_DIES(NUM_DIES),
      .BLOCKS(BLOCKS),
      .PAGES(PAGES)
  ) u_block (
      .clk(clk),
      .rst_n(core_rst_n),
      .reg_gc_low(reg_gc_low),
      .reg_gc_high(reg_gc_high),
      .reg_gc_reserve(reg_gc_reserve),
      .reg_wear_delta(reg_wear_delta),
      .reg_wear_enable(reg_wear_enable),
      .reg_gc_enable(reg_gc_enable),
      .pgw_alloc_valid(pgw_alloc_valid),
      .blk_pgw_alloc_ready(blk_pgw_alloc_ready),
      .pgw_alloc_stream(pgw_alloc_stream),
      .pgw_alloc_die(pgw_alloc_die),
      .blk_pgw_alloc_rsp_valid(blk_pgw_alloc_rsp_valid),
      .blk_pgw_alloc_rsp_ok(blk_pgw_alloc_rsp_ok),
      .blk_pgw_alloc_rsp_pfa(blk_pgw_alloc_rsp_pfa),
      .pgw_pres_valid(pgw_pres_valid),
      .pgw_pres_pfa(pgw_pres_pfa),
      .pgw_pres_pass(pgw_pres_pass),
      .pgw_host_busy(pgw_host_busy),
      .pwr_alloc_valid(pwr_alloc_valid),
      .blk_pwr_alloc_ready(blk_pwr_alloc_ready),
      .pwr_alloc_stream(pwr_alloc_stream),
      .pwr_alloc_die(pwr_alloc_die),
      .blk_pwr_alloc_rsp_valid(blk_pwr_alloc_rsp_valid),
      .blk_pwr_alloc_rsp_ok(blk_pwr_alloc_rsp_ok),
      .blk_pwr_alloc_rsp_pfa(blk_pwr_alloc_rsp_pfa),
      .pwr_pres_valid(pwr_pres_valid),
      .pwr_pres_pfa(pwr_pres_pfa),
      .pwr_pres_pass(pwr_pres_pass),
      .map_blk_vc_valid(map_blk_vc_valid),
      .map_blk_vc_block(map_blk_vc_block),
      .map_blk_vc_count(map_blk_vc_count),
      .map_blk_vc_idle(map_blk_vc_idle),
      .blk_map_vc_ready(blk_map_vc_ready),
      .blk_ers_valid(blk_ers_valid),
      .sch_ers_ready(sch_ers_ready),
      .blk_ers_pfa(blk_ers_pfa),
      .blk_ers_tag(blk_ers_tag),
      .sch_blk_cpl_valid(sch_blk_cpl_valid),
      .sch_blk_cpl_tag(sch_blk_cpl_tag),
      .sch_blk_cpl_pass(sch_blk_cpl_pass),
      .gc_vic_valid(gc_vic_valid),
      .blk_gc_vic_ready(blk_gc_vic_ready),
      .gc_vic_die(gc_vic_die),
      .gc_vic_policy(gc_vic_policy),
      .blk_gc_vic_rsp_valid(blk_gc_vic_rsp_valid),
      .blk_gc_vic_rsp_ok(blk_gc_vic_rsp_ok),
      .blk_gc_vic_rsp_pfa(blk_gc_vic_rsp_pfa),
      .gc_vic_done_valid(gc_vic_done_valid),
      .gc_vic_done_pfa(gc_vic_done_pfa),
      .blk_gc_need(blk_gc_need),
      .blk_gc_room(blk_gc_room),
      .blk_gc_slot(blk_gc_slot),
      .blk_table_ready(blk_table_ready),
      .pwr_blk_go(pwr_blk_go),
      .pwr_mark_valid(pwr_mark_valid),
      .blk_pwr_mark_ready(blk_pwr_mark_ready),
      .pwr_mark_block(pwr_mark_block),
      .pwr_mark_kind(pwr_mark_kind),
      .pwr_mark_entry(pwr_mark_entry),
      .pwr_tab_rd_valid(pwr_tab_rd_valid),
      .blk_tab_rd_ready(blk_tab_rd_ready),
      .pwr_tab_rd_block(pwr_tab_rd_block),
      .blk_tab_rsp_valid(blk_tab_rsp_valid),
      .blk_tab_rsp_entry(blk_tab_rsp_entry),
      .blk_tab_change(blk_tab_change),
      .blk_erase_busy(blk_erase_busy),
      .blk_free_blocks(blk_free_blocks),
      .blk_reserve_low(blk_reserve_low),
      .blk_ready(blk_ready),
      .blk_err_valid(blk_err_valid),
      .blk_err_code(blk_err_code),
      .blk_err_info(blk_err_info),
      .reg_query_block(reg_query_block),
      .blk_query_state(blk_query_state),
      .blk_query_ecount(blk_query_ecount)
  );

  iol_sched #(
      .NUM_DIES(NUM_DIES),
      .NUM_CH  (NUM_CH)
  ) u_sched (
      .clk(clk),
      .rst_n(core_rst_n),
      .reg_min_run(reg_min_run),
      .reg_retry_limit(reg_retry_limit),
      .pwr_stop(pwr_stop),
      .mis_nrd_valid(mis_nrd_valid),
      .sch_mis_nrd_ready(sch_mis_nrd_ready),
      .mis_nrd_pfa(mis_nrd_pfa),
      .mis_nrd_fmask(mis_nrd_fmask),
      .mis_nrd_host(mis_nrd_host),
      .mis_nrd_tag(mis_nrd_tag),
      .sch_mis_rd_valid(sch_mis_rd_valid),
      .mis_rd_ready(mis_rd_ready),
      .sch_mis_rd_data(sch_mis_rd_data),
      .sch_mis_rd_last(sch_mis_rd_last),
      .sch_mis_rd_user(sch_mis_rd_user),
      .pgw_nrd_valid(pgw_nrd_valid),
      .sch_pgw_nrd_ready(sch_pgw_nrd_ready),
      .pgw_nrd_pfa(pgw_nrd_pfa),
      .pgw_nrd_fmask(pgw_nrd_fmask),
      .pgw_nrd_host(pgw_nrd_host),
      .pgw_nrd_tag(pgw_nrd_tag),
      .sch_pgw_rd_valid(sch_pgw_rd_valid),
      .pgw_rd_ready(pgw_rd_ready),
      .sch_pgw_rd_data(sch_pgw_rd_data),
      .sch_pgw_rd_last(sch_pgw_rd_last),
      .sch_pgw_rd_user(sch_pgw_rd_user),
      .gc_nrd_valid(gc_nrd_valid),
      .sch_gc_nrd_ready(sch_gc_nrd_ready),
      .gc_nrd_pfa(gc_nrd_pfa),
      .gc_nrd_fmask(gc_nrd_fmask),
      .gc_nrd_host(gc_nrd_host),
      .gc_nrd_tag(gc_nrd_tag),
      .sch_gc_rd_valid(sch_gc_rd_valid),
      .gc_rd_ready(gc_rd_ready),
      .sch_gc_rd_data(sch_gc_rd_data),
      .sch_gc_rd_last(sch_gc_rd_last),
      .sch_gc_rd_user(sch_gc_rd_user),
      .pwr_nrd_valid(pwr_nrd_valid),
      .sch_pwr_nrd_ready(sch_pwr_nrd_ready),
      .pwr_nrd_pfa(pwr_nrd_pfa),
      .pwr_nrd_fmask(pwr_nrd_fmask),
      .pwr_nrd_host(pwr_nrd_host),
      .pwr_nrd_tag(pwr_nrd_tag),
      .sch_pwr_rd_valid(sch_pwr_rd_valid),
      .pwr_rd_ready(pwr_rd_ready),
      .sch_pwr_rd_data(sch_pwr_rd_data),
      .sch_pwr_rd_last(sch_pwr_rd_last),
      .sch_pwr_rd_user(sch_pwr_rd_user),
      .pgw_prg_valid(pgw_prg_valid),
      .sch_pgw_prg_ready(sch_pgw_prg_ready),
      .pgw_prg_pfa(pgw_prg_pfa),
      .pgw_prg_tag(pgw_prg_tag),
      .sch_pgw_pull_valid(sch_pgw_pull_valid),
      .sch_pgw_pull_tag(sch_pgw_pull_tag),
      .pgw_pull_ready(pgw_pull_ready),
      .pgw_wd_valid(pgw_wd_valid),
      .sch_pgw_wd_ready(sch_pgw_wd_ready),
      .pgw_wd_data(pgw_wd_data),
      .pgw_wd_last(pgw_wd_last),
      .sch_pgw_cpl_valid(sch_pgw_cpl_valid),
      .sch_pgw_cpl_tag(sch_pgw_cpl_tag),
      .sch_pgw_cpl_pass(sch_pgw_cpl_pass),
      .pwr_prg_valid(pwr_prg_valid),
      .sch_pwr_prg_ready(sch_pwr_prg_ready),
      .pwr_prg_pfa(pwr_prg_pfa),
      .pwr_prg_tag(pwr_prg_tag),
      .sch_pwr_pull_valid(sch_pwr_pull_valid),
      .sch_pwr_pull_tag(sch_pwr_pull_tag),
      .pwr_pull_ready(pwr_pull_ready),
      .pwr_wd_valid(pwr_wd_valid),
      .sch_pwr_wd_ready(sch_pwr_wd_ready),
      .pwr_wd_data(pwr_wd_data),
      .pwr_wd_last(pwr_wd_last),
      .sch_pwr_cpl_valid(sch_pwr_cpl_valid),
      .sch_pwr_cpl_tag(sch_pwr_cpl_tag),
      .sch_pwr_cpl_pass(sch_pwr_cpl_pass),
      .blk_ers_valid(blk_ers_valid),
      .sch_ers_ready(sch_ers_ready),
      .blk_ers_pfa(blk_ers_pfa),
      .blk_ers_tag(blk_ers_tag),
      .sch_blk_cpl_valid(sch_blk_cpl_valid),
      .sch_blk_cpl_tag(sch_blk_cpl_tag),
      .sch_blk_cpl_pass(sch_blk_cpl_pass),
      .nand_cmd_valid(nand_cmd_valid),
      .nand_cmd_ready(nand_cmd_ready),
      .nand_cmd_data(nand_cmd_data),
      .nand_cpl_valid(nand_cpl_valid),
      .nand_cpl_ready(nand_cpl_ready),
      .nand_cpl_data(nand_cpl_data),
      .nand_wr_tvalid(nand_wr_tvalid),
      .nand_wr_tready(nand_wr_tready),
      .nand_wr_tdata(nand_wr_tdata),
      .nand_wr_tlast(nand_wr_tlast),
      .nand_wr_tuser(nand_wr_tuser),
      .nand_rd_tvalid(nand_rd_tvalid),
      .nand_rd_tready(nand_rd_tready),
      .nand_rd_tdata(nand_rd_tdata),
      .nand_rd_tlast(nand_rd_tlast),
      .nand_rd_tuser(nand_rd_tuser),
      .sch_err_valid(sch_err_valid),
      .sch_err_code(sch_err_code),
      .sch_err_info(sch_err_info),
      .sch_lat_valid(sch_lat_valid),
      .sch_lat_cycles(sch_lat_cycles),
      .sch_die_idle(sch_die_idle)
  );

  iol_gc #(
      .NUM_DIES(NUM_DIES),
      .PAGES(PAGES),
      .LOGICAL_FRAMES(LOGICAL_FRAMES)
  ) u_gc (
      .clk(clk),
      .rst_n(core_rst_n),
      .reg_gc_enable(reg_gc_enable),
      .reg_gc_policy(reg_gc_policy),
      .reg_base_p2l(reg_base_p2l),
      .pwr_stop(pwr_stop),
      .blk_gc_need(blk_gc_need),
      .blk_gc_room(blk_gc_room),
      .blk_gc_slot(blk_gc_slot),
      .gc_vic_valid(gc_vic_valid),
      .blk_gc_vic_ready(blk_gc_vic_ready),
      .gc_vic_die(gc_vic_die),
      .gc_vic_policy(gc_vic_policy),
      .blk_gc_vic_rsp_valid(blk_gc_vic_rsp_valid),
      .blk_gc_vic_rsp_ok(blk_gc_vic_rsp_ok),
      .blk_gc_vic_rsp_pfa(blk_gc_vic_rsp_pfa),
      .gc_vic_done_valid(gc_vic_done_valid),
      .gc_vic_done_pfa(gc_vic_done_pfa),
      .gc_dmq_valid(gc_dmq_valid),
      .drm_gc_dmq_ready(drm_gc_dmq_ready),
      .gc_dmq_write(gc_dmq_write),
      .gc_dmq_addr(gc_dmq_addr),
      .gc_dmq_len(gc_dmq_len),
      .gc_dmq_tag(gc_dmq_tag),
      .gc_dmw_valid(gc_dmw_valid),
      .drm_gc_dmw_ready(drm_gc_dmw_ready),
      .gc_dmw_data(gc_dmw_data),
      .gc_dmw_strb(gc_dmw_strb),
      .gc_dmw_last(gc_dmw_last),
      .drm_gc_dmr_valid(drm_gc_dmr_valid),
      .drm_gc_dmr_data(drm_gc_dmr_data),
      .drm_gc_dmr_last(drm_gc_dmr_last),
      .drm_gc_dmr_tag(drm_gc_dmr_tag),
      .drm_gc_dmb_valid(drm_gc_dmb_valid),
      .drm_gc_dmb_tag(drm_gc_dmb_tag),
      .gc_map_valid(gc_map_valid),
      .map_gc_ready(map_gc_ready),
      .gc_map_code(gc_map_code),
      .gc_map_lfn(gc_map_lfn),
      .gc_map_pfa(gc_map_pfa),
      .gc_map_old(gc_map_old),
      .gc_map_mapped(gc_map_mapped),
      .gc_map_seq(gc_map_seq),
      .gc_map_tag(gc_map_tag),
      .map_gc_rsp_valid(map_gc_rsp_valid),
      .map_gc_rsp_tag(map_gc_rsp_tag),
      .map_gc_rsp_mapped(map_gc_rsp_mapped),
      .map_gc_rsp_pfa(map_gc_rsp_pfa),
      .map_gc_rsp_ok(map_gc_rsp_ok),
      .gc_dop_valid(gc_dop_valid),
      .gc_dop_ready(gc_dop_ready),
      .gc_dop_code(gc_dop_code),
      .gc_dop_lfn(gc_dop_lfn),
      .gc_dop_way(gc_dop_way),
      .gc_dop_mask(gc_dop_mask),
      .gc_dop_mask2(gc_dop_mask2),
      .gc_dop_flags(gc_dop_flags),
      .dir_gc_rsp_valid(dir_gc_rsp_valid),
      .dir_gc_rsp_code(dir_gc_rsp_code),
      .dir_gc_rsp_way(dir_gc_rsp_way),
      .dir_gc_rsp_lfn(dir_gc_rsp_lfn),
      .dir_gc_rsp_vmask(dir_gc_rsp_vmask),
      .dir_gc_rsp_dmask(dir_gc_rsp_dmask),
      .dir_gc_rsp_flags(dir_gc_rsp_flags),
      .gc_job_valid(gc_job_valid),
      .pgw_gc_job_ready(pgw_gc_job_ready),
      .gc_job_lfn(gc_job_lfn),
      .gc_job_way(gc_job_way),
      .gc_job_vmask(gc_job_vmask),
      .gc_job_clean(gc_job_clean),
      .gc_job_poison(gc_job_poison),
      .gc_job_src_valid(gc_job_src_valid),
      .gc_job_src_pfa(gc_job_src_pfa),
      .gc_job_seq_valid(gc_job_seq_valid),
      .gc_job_seq(gc_job_seq),
      .gc_job_die(gc_job_die),
      .pgw_gc_done_valid(pgw_gc_done_valid),
      .pgw_gc_done_lfn(pgw_gc_done_lfn),
      .pgw_gc_done_ok(pgw_gc_done_ok),
      .gc_nrd_valid(gc_nrd_valid),
      .sch_gc_nrd_ready(sch_gc_nrd_ready),
      .gc_nrd_pfa(gc_nrd_pfa),
      .gc_nrd_fmask(gc_nrd_fmask),
      .gc_nrd_host(gc_nrd_host),
      .gc_nrd_tag(gc_nrd_tag),
      .sch_gc_rd_valid(sch_gc_rd_valid),
      .gc_rd_ready(gc_rd_ready),
      .sch_gc_rd_data(sch_gc_rd_data),
      .sch_gc_rd_last(sch_gc_rd_last),
      .sch_gc_rd_user(sch_gc_rd_user)
  );

endmodule
