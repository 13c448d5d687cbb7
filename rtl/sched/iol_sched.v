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
    // error log and read latency
    sch_err_valid,
    sch_err_code,
    sch_err_info,
    sch_lat_valid,
    sch_lat_cycles,
    // dies free for a drain page pair
    sch_die_idle
);

  parameter NUM_DIES = 16;
  parameter NUM_CH = 4;

  `include "iol_defs.vh"
  `include "iol_nand.vh"
  `include "iol_regmap.vh"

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
  output sch_lat_valid;
  output [HIST_LAT_W-1:0] sch_lat_cycles;
  output [NUM_DIES-1:0] sch_die_idle;

  // Unit-local sizes
  localparam CH_W = $clog2(NUM_CH);
  localparam DIES_PER_CH = NUM_DIES / NUM_CH;
  localparam CH_SLOTS = 2 * DIES_PER_CH;
  localparam CH_SLOT_W = $clog2(CH_SLOTS);
  localparam POOL_ENTRIES = 64;
  localparam POOL_RESERVE = 16;
  localparam POOL_COUNT_W = $clog2(POOL_ENTRIES + 1);
  localparam [POOL_COUNT_W-1:0] POOL_RESERVE_COUNT = POOL_RESERVE;
  localparam CMD_DEPTH = 4;
  localparam CMD_COUNT_W = $clog2(CMD_DEPTH + 1);
  localparam PULL_DEPTH = 2 * DIES_PER_CH;
  localparam PULL_COUNT_W = $clog2(PULL_DEPTH + 1);
  localparam integer PULL_LIMIT_INT = PULL_DEPTH - 1;
  localparam [PULL_COUNT_W-1:0] PULL_ROOM_LIMIT = PULL_LIMIT_INT[PULL_COUNT_W-1:0];
  localparam RD_BEAT_W = DATA_W + 1 + NRD_USER_W;

  // Request sources
  localparam SOURCES = 7;
  localparam SRC_MIS = 0;
  localparam SRC_PGW_RD = 1;
  localparam SRC_GC = 2;
  localparam SRC_PWR_RD = 3;
  localparam SRC_PGW_PRG = 4;
  localparam SRC_PWR_PRG = 5;
  localparam SRC_ERASE = 6;
  localparam REQ_W = 1 + FRAMES_PER_PAIR + NTAG_W + PFA_W;

  // Pool classes and entry fields
  localparam CLASS_W = 2;
  localparam [CLASS_W-1:0] CLASS_HREAD = 2'd0;
  localparam [CLASS_W-1:0] CLASS_BREAD = 2'd1;
  localparam [CLASS_W-1:0] CLASS_PROGRAM = 2'd2;
  localparam [CLASS_W-1:0] CLASS_ERASE = 2'd3;
  localparam LIST_HREAD = 0;
  localparam LIST_BREAD = 1;
  localparam LIST_PROGRAM = 2;
  localparam LIST_ERASE = 3;
  localparam ENTRY_W = 1 + NTAG_W + FRAMES_PER_PAIR + PAGE_W + BLK_W;

  // Command kinds, as in the die state
  localparam KIND_W = 3;
  localparam [KIND_W-1:0] KIND_SUSPEND = 3'd0;
  localparam [KIND_W-1:0] KIND_RESUME = 3'd1;
  localparam [KIND_W-1:0] KIND_RETRY = 3'd2;
  localparam [KIND_W-1:0] KIND_HREAD = 3'd3;
  localparam [KIND_W-1:0] KIND_BREAD = 3'd4;
  localparam [KIND_W-1:0] KIND_PROGRAM = 3'd5;
  localparam [KIND_W-1:0] KIND_ERASE = 3'd6;

  // Read clients
  localparam CLIENTS = 4;
  localparam CLIENT_W = 2;

  // Take requests into skid buffers
  wire [SOURCES-1:0] req_in_valid;
  wire [SOURCES-1:0] req_in_ready;
  wire [SOURCES*REQ_W-1:0] req_in_data;
  wire [SOURCES-1:0] req_valid;
  wire [SOURCES-1:0] req_take;
  wire [SOURCES*REQ_W-1:0] req_data;

  assign req_in_valid = {
    blk_ers_valid,
    pwr_prg_valid,
    pgw_prg_valid,
    pwr_nrd_valid,
    gc_nrd_valid,
    pgw_nrd_valid,
    mis_nrd_valid
  };
  assign req_in_data = {
    {1'b0, {FRAMES_PER_PAIR{1'b0}}, blk_ers_tag, blk_ers_pfa},
    {1'b0, {FRAMES_PER_PAIR{1'b0}}, pwr_prg_tag, pwr_prg_pfa},
    {1'b0, {FRAMES_PER_PAIR{1'b0}}, pgw_prg_tag, pgw_prg_pfa},
    {pwr_nrd_host, pwr_nrd_fmask, pwr_nrd_tag, pwr_nrd_pfa},
    {gc_nrd_host, gc_nrd_fmask, gc_nrd_tag, gc_nrd_pfa},
    {pgw_nrd_host, pgw_nrd_fmask, pgw_nrd_tag, pgw_nrd_pfa},
    {mis_nrd_host, mis_nrd_fmask, mis_nrd_tag, mis_nrd_pfa}
  };
  assign sch_mis_nrd_ready = req_in_ready[SRC_MIS];
  assign sch_pgw_nrd_ready = req_in_ready[SRC_PGW_RD];
  assign sch_gc_nrd_ready = req_in_ready[SRC_GC];
  assign sch_pwr_nrd_ready = req_in_ready[SRC_PWR_RD];
  assign sch_pgw_prg_ready = req_in_ready[SRC_PGW_PRG];
  assign sch_pwr_prg_ready = req_in_ready[SRC_PWR_PRG];
  assign sch_ers_ready = req_in_ready[SRC_ERASE];

  genvar g;
  generate
    for (g = 0; g < SOURCES; g = g + 1) begin : g_intake
      iol_skid #(
          .WIDTH(REQ_W)
      ) u_req (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(req_in_valid[g]),
          .in_ready(req_in_ready[g]),
          .in_data(req_in_data[g*REQ_W+:REQ_W]),
          .out_valid(req_valid[g]),
          .out_ready(req_take[g]),
          .out_data(req_data[g*REQ_W+:REQ_W])
      );
    end
  endgenerate

  // Admit requests while the pool keeps its host reserve
  wire [POOL_COUNT_W-1:0] pool_free;
  wire pool_any = (pool_free != {POOL_COUNT_W{1'b0}});
  wire pool_open = (pool_free > POOL_RESERVE_COUNT);
  reg [SOURCES-1:0] req_admit;
  integer a;
  always @(*) begin
    for (a = 0; a < SOURCES; a = a + 1) begin
      if (a <= SRC_PWR_RD) begin
        req_admit[a] = req_data[a*REQ_W+REQ_W-1] ? pool_any : pool_open;
      end else if (a == SRC_PWR_PRG) begin
        req_admit[a] = pwr_stop ? pool_any : pool_open;
      end else begin
        req_admit[a] = pool_open;
      end
    end
  end

  wire [SOURCES-1:0] enq_req = req_valid & req_admit;
  wire [SOURCES-1:0] enq_grant;
  iol_rr_arb #(
      .N(SOURCES)
  ) u_enq_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(enq_req),
      .advance(1'b1),
      .grant(enq_grant)
  );
  assign req_take = enq_grant;

  // Build the pool entry
  reg [REQ_W-1:0] enq_req_data;
  integer e;
  always @(*) begin
    enq_req_data = {REQ_W{1'b0}};
    for (e = 0; e < SOURCES; e = e + 1) begin
      if (enq_grant[e]) begin
        enq_req_data = enq_req_data | req_data[e*REQ_W+:REQ_W];
      end
    end
  end

  wire [DIE_W-1:0] enq_die = enq_req_data[PFA_DIE_LSB+:DIE_W];
  wire [BLK_W-1:0] enq_block = enq_req_data[PFA_BLK_LSB+:BLK_W];
  wire [PAGE_W-1:0] enq_page = enq_req_data[PFA_PAGE_LSB+:PAGE_W];
  wire [NTAG_W-1:0] enq_tag = enq_req_data[PFA_W+:NTAG_W];
  wire [FRAMES_PER_PAIR-1:0] enq_fmask = enq_req_data[PFA_W+NTAG_W+:FRAMES_PER_PAIR];
  wire enq_host = enq_req_data[REQ_W-1];
  reg [CLASS_W-1:0] enq_class;
  always @(*) begin
    if (enq_grant[SRC_PGW_PRG] || enq_grant[SRC_PWR_PRG]) begin
      enq_class = CLASS_PROGRAM;
    end else if (enq_grant[SRC_ERASE]) begin
      enq_class = CLASS_ERASE;
    end else begin
      enq_class = enq_host ? CLASS_HREAD : CLASS_BREAD;
    end
  end
  wire [ENTRY_W-1:0] enq_entry = {enq_grant[SRC_PWR_PRG], enq_tag, enq_fmask, enq_page, enq_block};

  // Issue stage registers
  reg s1_valid_q;
  reg [DIE_W-1:0] s1_die_q;
  reg [KIND_W-1:0] s1_kind_q;
  wire s1_pool = s1_valid_q && ((s1_kind_q == KIND_HREAD) || (s1_kind_q == KIND_BREAD) ||
      (s1_kind_q == KIND_PROGRAM) || (s1_kind_q == KIND_ERASE));
  reg [CLASS_W-1:0] s1_class;
  always @(*) begin
    case (s1_kind_q)
      KIND_HREAD: s1_class = CLASS_HREAD;
      KIND_BREAD: s1_class = CLASS_BREAD;
      KIND_PROGRAM: s1_class = CLASS_PROGRAM;
      default: s1_class = CLASS_ERASE;
    endcase
  end

  // Queues per die and class
  wire [NUM_DIES*4-1:0] list_nonempty;
  wire [NUM_DIES*POOL_COUNT_W-1:0] host_count;
  wire [ENTRY_W-1:0] pop_entry;
  iol_sched_pool #(
      .NUM_DIES(NUM_DIES),
      .ENTRIES(POOL_ENTRIES),
      .WIDTH(ENTRY_W)
  ) u_pool (
      .clk(clk),
      .rst_n(rst_n),
      .enq_valid(|enq_grant),
      .enq_die(enq_die),
      .enq_class(enq_class),
      .enq_data(enq_entry),
      .pop_valid(s1_pool),
      .pop_die(s1_die_q),
      .pop_class(s1_class),
      .pop_data(pop_entry),
      .list_nonempty(list_nonempty),
      .host_count(host_count),
      .free_count(pool_free)
  );

  wire [BLK_W-1:0] pop_block = pop_entry[0+:BLK_W];
  wire [PAGE_W-1:0] pop_page = pop_entry[BLK_W+:PAGE_W];
  wire [FRAMES_PER_PAIR-1:0] pop_fmask = pop_entry[BLK_W+PAGE_W+:FRAMES_PER_PAIR];
  wire [NTAG_W-1:0] pop_tag = pop_entry[BLK_W+PAGE_W+FRAMES_PER_PAIR+:NTAG_W];
  wire pop_source = pop_entry[ENTRY_W-1];

  // Completion stage registers
  reg c1_valid_q;
  reg [NCPL_W-1:0] c1_word_q;
  wire [DIE_W-1:0] c1_die = c1_word_q[NCPL_DIE_LSB+:DIE_W];
  wire [NCMD_OP_W-1:0] c1_op = c1_word_q[NCPL_OP_LSB+:NCMD_OP_W];
  wire [NTAG_W-1:0] c1_tag = c1_word_q[NCPL_TAG_LSB+:NTAG_W];

  // Die state
  wire [NUM_DIES-1:0] die_want_valid;
  wire [NUM_DIES*KIND_W-1:0] die_want_kind;
  wire [NUM_DIES-1:0] die_want_host;
  wire [NUM_DIES*BLK_W-1:0] die_retry_block;
  wire [NUM_DIES*PAGE_W-1:0] die_retry_page;
  wire [NUM_DIES*FRAMES_PER_PAIR-1:0] die_retry_fmask;
  wire [NUM_DIES*NCMD_RETRY_W-1:0] die_retry_level;
  wire [NUM_DIES-1:0] die_retry_host;
  wire [NUM_DIES*NTAG_W-1:0] die_retry_tag;
  wire [NUM_DIES*2-1:0] die_slot_live;
  wire [NUM_DIES*2*NTAG_W-1:0] die_slot_tag;
  wire [NUM_DIES*2*NCMD_RETRY_W-1:0] die_slot_level;
  wire [NUM_DIES*2*BLK_W-1:0] die_slot_block;
  wire [NUM_DIES*2*PAGE_W-1:0] die_slot_page;
  wire [NUM_DIES-1:0] die_drop_valid;
  wire [NUM_DIES-1:0] die_drop_slot;
  wire [NUM_DIES*FRAME_IDX_W-1:0] die_drop_frame;
  wire [NUM_DIES-1:0] die_data_done;
  wire [NUM_DIES-1:0] die_start_seen;
  wire [NUM_DIES-1:0] die_program_seen;
  wire [NUM_DIES-1:0] die_read_seen;
  wire [NUM_DIES*NTAG_W-1:0] die_read_seen_tag;
  wire [NUM_DIES-1:0] die_read_end_seen;
  wire [NUM_DIES*NTAG_W-1:0] die_read_end_tag;
  wire [NUM_DIES-1:0] die_lat_valid;
  wire [NUM_DIES*HIST_LAT_W-1:0] die_lat_cycles;
  wire [NUM_DIES-1:0] die_program_source;
  wire [NUM_DIES*NTAG_W-1:0] die_program_tag;
  wire [NUM_DIES*NTAG_W-1:0] die_erase_tag;
  wire [NUM_DIES-1:0] die_resume_erase;

  generate
    for (g = 0; g < NUM_DIES; g = g + 1) begin : g_die
      iol_sched_die #(
          .COUNT_W(POOL_COUNT_W)
      ) u_die (
          .clk(clk),
          .rst_n(rst_n),
          .reg_min_run(reg_min_run),
          .pwr_stop(pwr_stop),
          .queue_host(list_nonempty[g*4+LIST_HREAD]),
          .queue_host_count(host_count[g*POOL_COUNT_W+:POOL_COUNT_W]),
          .queue_background(list_nonempty[g*4+LIST_BREAD]),
          .queue_program(list_nonempty[g*4+LIST_PROGRAM]),
          .queue_erase(list_nonempty[g*4+LIST_ERASE]),
          .want_valid(die_want_valid[g]),
          .want_kind(die_want_kind[g*KIND_W+:KIND_W]),
          .want_host(die_want_host[g]),
          .issue_valid(s1_valid_q && (s1_die_q == g)),
          .issue_kind(s1_kind_q),
          .issue_block(pop_block),
          .issue_page(pop_page),
          .issue_fmask(pop_fmask),
          .issue_tag(pop_tag),
          .issue_source(pop_source),
          .retry_block(die_retry_block[g*BLK_W+:BLK_W]),
          .retry_page(die_retry_page[g*PAGE_W+:PAGE_W]),
          .retry_fmask(die_retry_fmask[g*FRAMES_PER_PAIR+:FRAMES_PER_PAIR]),
          .retry_level(die_retry_level[g*NCMD_RETRY_W+:NCMD_RETRY_W]),
          .retry_host(die_retry_host[g]),
          .retry_tag(die_retry_tag[g*NTAG_W+:NTAG_W]),
          .slot_live(die_slot_live[g*2+:2]),
          .slot_tag(die_slot_tag[g*2*NTAG_W+:2*NTAG_W]),
          .slot_level(die_slot_level[g*2*NCMD_RETRY_W+:2*NCMD_RETRY_W]),
          .slot_block(die_slot_block[g*2*BLK_W+:2*BLK_W]),
          .slot_page(die_slot_page[g*2*PAGE_W+:2*PAGE_W]),
          .drop_valid(die_drop_valid[g]),
          .drop_slot(die_drop_slot[g]),
          .drop_frame(die_drop_frame[g*FRAME_IDX_W+:FRAME_IDX_W]),
          .cpl_valid(c1_valid_q && (c1_die == g)),
          .cpl_op(c1_op),
          .cpl_tag(c1_tag),
          .cpl_suspended(c1_word_q[NCPL_SUSPENDED_BIT]),
          .data_done(die_data_done[g]),
          .start_seen(die_start_seen[g]),
          .program_seen(die_program_seen[g]),
          .read_seen(die_read_seen[g]),
          .read_seen_tag(die_read_seen_tag[g*NTAG_W+:NTAG_W]),
          .read_end_seen(die_read_end_seen[g]),
          .read_end_tag(die_read_end_tag[g*NTAG_W+:NTAG_W]),
          .lat_valid(die_lat_valid[g]),
          .lat_cycles(die_lat_cycles[g*HIST_LAT_W+:HIST_LAT_W]),
          .program_source(die_program_source[g]),
          .program_tag(die_program_tag[g*NTAG_W+:NTAG_W]),
          .erase_tag(die_erase_tag[g*NTAG_W+:NTAG_W]),
          .resume_erase(die_resume_erase[g]),
          .die_idle(sch_die_idle[g])
      );
    end
  endgenerate

  // Command queues per channel
  wire [NUM_CH-1:0] cmd_push;
  wire [NUM_CH-1:0] cmd_in_ready;
  wire [NUM_CH-1:0] s1_push;
  wire [NUM_CH-1:0] wr_cmd_valid;
  wire [NUM_CH*NCMD_W-1:0] wr_cmd_word;
  wire [NUM_CH-1:0] wr_cmd_taken;
  wire [NUM_CH-1:0] wr_cmd_seen;
  wire [NUM_CH*CMD_COUNT_W-1:0] cmd_count;
  wire [NUM_CH*PULL_COUNT_W-1:0] pull_count;
  wire pull_idle;
  reg [NCMD_W-1:0] s1_word;

  generate
    for (g = 0; g < NUM_CH; g = g + 1) begin : g_cmd
      iol_fifo #(
          .WIDTH(NCMD_W),
          .DEPTH(CMD_DEPTH)
      ) u_cmd (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(cmd_push[g] && cmd_in_ready[g]),
          .in_ready(cmd_in_ready[g]),
          .in_data(s1_push[g] ? s1_word : wr_cmd_word[g*NCMD_W+:NCMD_W]),
          .out_valid(nand_cmd_valid[g]),
          .out_ready(nand_cmd_ready[g]),
          .out_data(nand_cmd_data[g*NCMD_W+:NCMD_W]),
          .count(cmd_count[g*CMD_COUNT_W+:CMD_COUNT_W])
      );
      // A program command waits in the data engine until its source has the data ready.
      // The issue stage goes first, and stops choosing this channel while one waits.
      assign s1_push[g] = s1_valid_q && (s1_die_q[CH_W-1:0] == g) && (s1_kind_q != KIND_PROGRAM);
      assign wr_cmd_taken[g] = wr_cmd_valid[g] && !s1_push[g] && cmd_in_ready[g];
      assign cmd_push[g] = s1_push[g] || wr_cmd_taken[g];
    end
  endgenerate

  // Note commands and completions as the channels take them
  reg [NUM_CH-1:0] cmd_seen_q;
  reg [NUM_CH*NCMD_OP_W-1:0] cmd_seen_op_q;
  reg [NUM_CH*DIE_W-1:0] cmd_seen_die_q;
  reg [NUM_CH*NTAG_W-1:0] cmd_seen_tag_q;
  reg [NUM_CH-1:0] cpl_seen_q;
  reg [NUM_CH*NCMD_OP_W-1:0] cpl_seen_op_q;
  reg [NUM_CH*DIE_W-1:0] cpl_seen_die_q;
  reg [NUM_CH*NTAG_W-1:0] cpl_seen_tag_q;
  integer t;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_seen_q <= {NUM_CH{1'b0}};
      cpl_seen_q <= {NUM_CH{1'b0}};
    end else begin
      cmd_seen_q <= nand_cmd_valid & nand_cmd_ready;
      cpl_seen_q <= nand_cpl_valid & nand_cpl_ready;
    end
  end

  always @(posedge clk) begin
    for (t = 0; t < NUM_CH; t = t + 1) begin
      cmd_seen_op_q[t*NCMD_OP_W+:NCMD_OP_W] <= nand_cmd_data[t*NCMD_W+NCMD_OP_LSB+:NCMD_OP_W];
      cmd_seen_die_q[t*DIE_W+:DIE_W] <= nand_cmd_data[t*NCMD_W+NCMD_DIE_LSB+:DIE_W];
      cmd_seen_tag_q[t*NTAG_W+:NTAG_W] <= nand_cmd_data[t*NCMD_W+NCMD_TAG_LSB+:NTAG_W];
      cpl_seen_op_q[t*NCMD_OP_W+:NCMD_OP_W] <= nand_cpl_data[t*NCPL_W+NCPL_OP_LSB+:NCMD_OP_W];
      cpl_seen_die_q[t*DIE_W+:DIE_W] <= nand_cpl_data[t*NCPL_W+NCPL_DIE_LSB+:DIE_W];
      cpl_seen_tag_q[t*NTAG_W+:NTAG_W] <= nand_cpl_data[t*NCPL_W+NCPL_TAG_LSB+:NTAG_W];
    end
  end

  // Program commands as the channels take them, for the data engine
  generate
    for (g = 0; g < NUM_CH; g = g + 1) begin : g_prog_seen
      assign wr_cmd_seen[g] = cmd_seen_q[g] &&
          (cmd_seen_op_q[g*NCMD_OP_W+:NCMD_OP_W] == NOP_PROGRAM);
    end
  endgenerate

  // Hand each die the events of its own channel
  generate
    for (g = 0; g < NUM_DIES; g = g + 1) begin : g_seen
      localparam integer CH = g % NUM_CH;
      wire [NCMD_OP_W-1:0] cmd_op = cmd_seen_op_q[CH*NCMD_OP_W+:NCMD_OP_W];
      wire [NCMD_OP_W-1:0] cpl_op = cpl_seen_op_q[CH*NCMD_OP_W+:NCMD_OP_W];
      wire cmd_here = cmd_seen_q[CH] && (cmd_seen_die_q[CH*DIE_W+:DIE_W] == g);
      wire cpl_here = cpl_seen_q[CH] && (cpl_seen_die_q[CH*DIE_W+:DIE_W] == g);
      assign die_start_seen[g] = cmd_here && ((cmd_op == NOP_ERASE) || (cmd_op == NOP_RESUME));
      assign die_program_seen[g] = cmd_here && (cmd_op == NOP_PROGRAM);
      assign die_read_seen[g] = cmd_here && (cmd_op == NOP_READ);
      assign die_read_seen_tag[g*NTAG_W+:NTAG_W] = cmd_seen_tag_q[CH*NTAG_W+:NTAG_W];
      assign die_read_end_seen[g] = cpl_here && (cpl_op == NOP_READ);
      assign die_read_end_tag[g*NTAG_W+:NTAG_W] = cpl_seen_tag_q[CH*NTAG_W+:NTAG_W];
    end
  endgenerate

  // Room per channel, counting the command in the issue stage
  reg [NUM_CH-1:0] cmd_room;
  reg [NUM_CH-1:0] pull_room;
  integer r;
  always @(*) begin
    for (r = 0; r < NUM_CH; r = r + 1) begin
      cmd_room[r] = ({1'b0, cmd_count[r*CMD_COUNT_W+:CMD_COUNT_W]} + {{CMD_COUNT_W{1'b0}}, cmd_push[r]})
          < CMD_DEPTH;
      pull_room[r] = (pull_count[r*PULL_COUNT_W+:PULL_COUNT_W] < PULL_ROOM_LIMIT);
    end
  end

  // Choose a die, host-class commands first. A program is issued only while no other
  // program waits for its data, and its command reaches the channel only once its
  // source has the data ready, so that the data streams at once.
  wire program_open = pull_idle && !(s1_valid_q && (s1_kind_q == KIND_PROGRAM));
  reg [NUM_DIES-1:0] die_eligible;
  integer d;
  always @(*) begin
    for (d = 0; d < NUM_DIES; d = d + 1) begin
      die_eligible[d] = die_want_valid[d] && cmd_room[d%NUM_CH] && !wr_cmd_valid[d%NUM_CH] &&
          !(s1_valid_q && (s1_die_q == d[DIE_W-1:0])) &&
          ((die_want_kind[d*KIND_W+:KIND_W] != KIND_PROGRAM) ||
           (pull_room[d%NUM_CH] && program_open));
    end
  end

  wire [NUM_DIES-1:0] host_req = die_eligible & die_want_host;
  wire [NUM_DIES-1:0] host_grant;
  wire [NUM_DIES-1:0] any_grant;
  wire host_first = |host_req;
  iol_rr_arb #(
      .N(NUM_DIES)
  ) u_host_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(host_req),
      .advance(1'b1),
      .grant(host_grant)
  );
  iol_rr_arb #(
      .N(NUM_DIES)
  ) u_any_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(die_eligible),
      .advance(!host_first),
      .grant(any_grant)
  );
  wire [NUM_DIES-1:0] die_grant = host_first ? host_grant : any_grant;

  reg [DIE_W-1:0] grant_die;
  reg [KIND_W-1:0] grant_kind;
  always @(*) begin
    grant_die  = {DIE_W{1'b0}};
    grant_kind = {KIND_W{1'b0}};
    for (d = 0; d < NUM_DIES; d = d + 1) begin
      if (die_grant[d]) begin
        grant_die  = grant_die | d[DIE_W-1:0];
        grant_kind = grant_kind | die_want_kind[d*KIND_W+:KIND_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_die_q   <= {DIE_W{1'b0}};
      s1_kind_q  <= KIND_SUSPEND;
    end else begin
      s1_valid_q <= |die_eligible;
      s1_die_q   <= grant_die;
      s1_kind_q  <= grant_kind;
    end
  end

  // Form the command word
  wire [BLK_W-1:0] s1_retry_block = die_retry_block[s1_die_q*BLK_W+:BLK_W];
  wire [PAGE_W-1:0] s1_retry_page = die_retry_page[s1_die_q*PAGE_W+:PAGE_W];
  wire [FRAMES_PER_PAIR-1:0] s1_retry_fmask =
      die_retry_fmask[s1_die_q*FRAMES_PER_PAIR+:FRAMES_PER_PAIR];
  wire [NCMD_RETRY_W-1:0] s1_retry_level = die_retry_level[s1_die_q*NCMD_RETRY_W+:NCMD_RETRY_W];
  wire s1_retry_host = die_retry_host[s1_die_q];
  wire [NTAG_W-1:0] s1_retry_tag = die_retry_tag[s1_die_q*NTAG_W+:NTAG_W];
  wire [NTAG_W-1:0] s1_own_tag = {NCLIENT_SCHED, {(NTAG_W - NCLIENT_W - DIE_W) {1'b0}}, s1_die_q};

  always @(*) begin
    s1_word = {NCMD_W{1'b0}};
    s1_word[NCMD_DIE_LSB+:DIE_W] = s1_die_q;
    case (s1_kind_q)
      KIND_SUSPEND: begin
        s1_word[NCMD_OP_LSB+:NCMD_OP_W] = NOP_SUSPEND;
        s1_word[NCMD_TAG_LSB+:NTAG_W]   = s1_own_tag;
      end
      KIND_RESUME: begin
        s1_word[NCMD_OP_LSB+:NCMD_OP_W] = NOP_RESUME;
        s1_word[NCMD_TAG_LSB+:NTAG_W]   = s1_own_tag;
      end
      KIND_RETRY: begin
        s1_word[NCMD_OP_LSB+:NCMD_OP_W] = NOP_READ;
        s1_word[NCMD_BLK_LSB+:BLK_W] = s1_retry_block;
        s1_word[NCMD_PAGE_LSB+:PAGE_W] = s1_retry_page;
        s1_word[NCMD_PLANES_LSB+:2] = {|s1_retry_fmask[7:4], |s1_retry_fmask[3:0]};
        s1_word[NCMD_FMASK_LSB+:FRAMES_PER_PAIR] = s1_retry_fmask;
        s1_word[NCMD_RETRY_LSB+:NCMD_RETRY_W] = s1_retry_level;
        s1_word[NCMD_HOST_BIT] = s1_retry_host;
        s1_word[NCMD_TAG_LSB+:NTAG_W] = s1_retry_tag;
      end
      KIND_HREAD, KIND_BREAD: begin
        s1_word[NCMD_OP_LSB+:NCMD_OP_W] = NOP_READ;
        s1_word[NCMD_BLK_LSB+:BLK_W] = pop_block;
        s1_word[NCMD_PAGE_LSB+:PAGE_W] = pop_page;
        s1_word[NCMD_PLANES_LSB+:2] = {|pop_fmask[7:4], |pop_fmask[3:0]};
        s1_word[NCMD_FMASK_LSB+:FRAMES_PER_PAIR] = pop_fmask;
        s1_word[NCMD_HOST_BIT] = (s1_kind_q == KIND_HREAD);
        s1_word[NCMD_TAG_LSB+:NTAG_W] = pop_tag;
      end
      KIND_PROGRAM: begin
        s1_word[NCMD_OP_LSB+:NCMD_OP_W] = NOP_PROGRAM;
        s1_word[NCMD_BLK_LSB+:BLK_W] = pop_block;
        s1_word[NCMD_PAGE_LSB+:PAGE_W] = pop_page;
        s1_word[NCMD_PLANES_LSB+:2] = 2'b11;
        s1_word[NCMD_TAG_LSB+:NTAG_W] = pop_tag;
      end
      default: begin
        s1_word[NCMD_OP_LSB+:NCMD_OP_W] = NOP_ERASE;
        s1_word[NCMD_BLK_LSB+:BLK_W] = pop_block;
        s1_word[NCMD_PLANES_LSB+:2] = 2'b11;
        s1_word[NCMD_TAG_LSB+:NTAG_W] = pop_tag;
      end
    endcase
  end

  // Program data
  iol_sched_wr #(
      .NUM_DIES(NUM_DIES),
      .NUM_CH(NUM_CH),
      .DEPTH(PULL_DEPTH)
  ) u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(s1_valid_q && (s1_kind_q == KIND_PROGRAM)),
      .push_channel(s1_die_q[CH_W-1:0]),
      .push_source(pop_source),
      .push_tag(pop_tag),
      .push_die(s1_die_q),
      .push_word(s1_word),
      .queue_count(pull_count),
      .queue_idle(pull_idle),
      .pull_valid({sch_pwr_pull_valid, sch_pgw_pull_valid}),
      .pull_tag({sch_pwr_pull_tag, sch_pgw_pull_tag}),
      .pull_ready({pwr_pull_ready, pgw_pull_ready}),
      .wd_valid({pwr_wd_valid, pgw_wd_valid}),
      .wd_ready({sch_pwr_wd_ready, sch_pgw_wd_ready}),
      .wd_data({pwr_wd_data, pgw_wd_data}),
      .wd_last({pwr_wd_last, pgw_wd_last}),
      .cmd_valid(wr_cmd_valid),
      .cmd_word(wr_cmd_word),
      .cmd_taken(wr_cmd_taken),
      .cmd_seen(wr_cmd_seen),
      .wr_tvalid(nand_wr_tvalid),
      .wr_tready(nand_wr_tready),
      .wr_tdata(nand_wr_tdata),
      .wr_tlast(nand_wr_tlast),
      .wr_tuser(nand_wr_tuser),
      .done_valid(die_data_done)
  );

  // Completions, one per cycle over the channels
  wire [NUM_CH-1:0] cpl_valid;
  wire [NUM_CH-1:0] cpl_grant;
  wire [NUM_CH*NCPL_W-1:0] cpl_word;
  generate
    for (g = 0; g < NUM_CH; g = g + 1) begin : g_cpl
      iol_skid #(
          .WIDTH(NCPL_W)
      ) u_cpl (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(nand_cpl_valid[g]),
          .in_ready(nand_cpl_ready[g]),
          .in_data(nand_cpl_data[g*NCPL_W+:NCPL_W]),
          .out_valid(cpl_valid[g]),
          .out_ready(cpl_grant[g]),
          .out_data(cpl_word[g*NCPL_W+:NCPL_W])
      );
    end
  endgenerate

  iol_rr_arb #(
      .N(NUM_CH)
  ) u_cpl_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(cpl_valid),
      .advance(1'b1),
      .grant(cpl_grant)
  );

  reg [NCPL_W-1:0] cpl_pick;
  integer p;
  always @(*) begin
    cpl_pick = {NCPL_W{1'b0}};
    for (p = 0; p < NUM_CH; p = p + 1) begin
      if (cpl_grant[p]) begin
        cpl_pick = cpl_pick | cpl_word[p*NCPL_W+:NCPL_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_valid_q <= 1'b0;
    end else begin
      c1_valid_q <= |cpl_valid;
    end
  end

  always @(posedge clk) begin
    c1_word_q <= cpl_pick;
  end

  // Tell the requester its program or erase finished
  wire c1_resume_erase = die_resume_erase[c1_die];
  wire c1_program = c1_valid_q && ((c1_op == NOP_PROGRAM) ||
      ((c1_op == NOP_RESUME) && !c1_resume_erase));
  wire c1_erase = c1_valid_q && ((c1_op == NOP_ERASE) || ((c1_op == NOP_RESUME) && c1_resume_erase));
  wire c1_pass = c1_word_q[NCPL_PASS_BIT] && !c1_word_q[NCPL_FAIL_BIT];
  wire c1_source = die_program_source[c1_die];
  wire [NTAG_W-1:0] c1_program_tag = die_program_tag[c1_die*NTAG_W+:NTAG_W];
  wire [NTAG_W-1:0] c1_erase_tag = die_erase_tag[c1_die*NTAG_W+:NTAG_W];

  reg pgw_cpl_valid_q;
  reg pwr_cpl_valid_q;
  reg blk_cpl_valid_q;
  reg [NTAG_W-1:0] prg_cpl_tag_q;
  reg [NTAG_W-1:0] blk_cpl_tag_q;
  reg prg_cpl_pass_q;
  reg blk_cpl_pass_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pgw_cpl_valid_q <= 1'b0;
      pwr_cpl_valid_q <= 1'b0;
      blk_cpl_valid_q <= 1'b0;
    end else begin
      pgw_cpl_valid_q <= c1_program && !c1_source;
      pwr_cpl_valid_q <= c1_program && c1_source;
      blk_cpl_valid_q <= c1_erase;
    end
  end

  always @(posedge clk) begin
    prg_cpl_tag_q  <= c1_program_tag;
    prg_cpl_pass_q <= c1_pass;
    blk_cpl_tag_q  <= c1_erase_tag;
    blk_cpl_pass_q <= c1_pass;
  end

  assign sch_pgw_cpl_valid = pgw_cpl_valid_q;
  assign sch_pgw_cpl_tag   = prg_cpl_tag_q;
  assign sch_pgw_cpl_pass  = prg_cpl_pass_q;
  assign sch_pwr_cpl_valid = pwr_cpl_valid_q;
  assign sch_pwr_cpl_tag   = prg_cpl_tag_q;
  assign sch_pwr_cpl_pass  = prg_cpl_pass_q;
  assign sch_blk_cpl_valid = blk_cpl_valid_q;
  assign sch_blk_cpl_tag   = blk_cpl_tag_q;
  assign sch_blk_cpl_pass  = blk_cpl_pass_q;

  // Read latency events, at most one completion per cycle
  reg lat_valid_q;
  reg [HIST_LAT_W-1:0] lat_cycles_q;
  reg [HIST_LAT_W-1:0] lat_pick;
  integer h;

  always @(*) begin
    lat_pick = {HIST_LAT_W{1'b0}};
    for (h = 0; h < NUM_DIES; h = h + 1) begin
      if (die_lat_valid[h]) begin
        lat_pick = lat_pick | die_lat_cycles[h*HIST_LAT_W+:HIST_LAT_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lat_valid_q  <= 1'b0;
      lat_cycles_q <= {HIST_LAT_W{1'b0}};
    end else begin
      lat_valid_q  <= |die_lat_valid;
      lat_cycles_q <= lat_pick;
    end
  end

  assign sch_lat_valid  = lat_valid_q;
  assign sch_lat_cycles = lat_cycles_q;

  // Read streams per channel
  wire [NUM_CH-1:0] rd_out_valid;
  wire [NUM_CH-1:0] rd_out_ready;
  wire [NUM_CH-1:0] rd_out_first;
  wire [NUM_CH*CLIENT_W-1:0] rd_out_client;
  wire [NUM_CH*RD_BEAT_W-1:0] rd_out_beat;
  wire [NUM_CH-1:0] rd_drop_valid;
  wire [NUM_CH*CH_SLOT_W-1:0] rd_drop_slot;
  wire [NUM_CH*FRAME_IDX_W-1:0] rd_drop_frame;
  wire [NUM_CH-1:0] rd_err_valid;
  wire [NUM_CH-1:0] rd_err_grant;
  wire [NUM_CH*ERR_CODE_W-1:0] rd_err_code;
  wire [NUM_CH*ERR_INFO_W-1:0] rd_err_info;

  genvar k;
  generate
    for (g = 0; g < NUM_CH; g = g + 1) begin : g_rd
      wire [CH_SLOTS-1:0] live;
      wire [CH_SLOTS*NTAG_W-1:0] tag;
      wire [CH_SLOTS*NCMD_RETRY_W-1:0] level;
      wire [CH_SLOTS*BLK_W-1:0] block;
      wire [CH_SLOTS*PAGE_W-1:0] page;
      wire [CH_SLOTS*DIE_W-1:0] die;
      for (k = 0; k < DIES_PER_CH; k = k + 1) begin : g_slots
        localparam integer DIE = g + NUM_CH * k;
        localparam [DIE_W-1:0] DIE_ID = DIE[DIE_W-1:0];
        assign live[k*2+:2] = die_slot_live[DIE*2+:2];
        assign tag[k*2*NTAG_W+:2*NTAG_W] = die_slot_tag[DIE*2*NTAG_W+:2*NTAG_W];
        assign level[k*2*NCMD_RETRY_W+:2*NCMD_RETRY_W] =
            die_slot_level[DIE*2*NCMD_RETRY_W+:2*NCMD_RETRY_W];
        assign block[k*2*BLK_W+:2*BLK_W] = die_slot_block[DIE*2*BLK_W+:2*BLK_W];
        assign page[k*2*PAGE_W+:2*PAGE_W] = die_slot_page[DIE*2*PAGE_W+:2*PAGE_W];
        assign die[k*2*DIE_W+:2*DIE_W] = {DIE_ID, DIE_ID};
        assign die_drop_valid[DIE] = rd_drop_valid[g] && (rd_drop_slot[g*CH_SLOT_W+1+:CH_SLOT_W-1] == k);
        assign die_drop_slot[DIE] = rd_drop_slot[g*CH_SLOT_W];
        assign die_drop_frame[DIE*FRAME_IDX_W+:FRAME_IDX_W] = rd_drop_frame[g*FRAME_IDX_W+:FRAME_IDX_W];
      end

      iol_sched_rd #(
          .SLOTS(CH_SLOTS)
      ) u_rd (
          .clk(clk),
          .rst_n(rst_n),
          .reg_retry_limit(reg_retry_limit),
          .rd_tvalid(nand_rd_tvalid[g]),
          .rd_tready(nand_rd_tready[g]),
          .rd_tdata(nand_rd_tdata[g*DATA_W+:DATA_W]),
          .rd_tlast(nand_rd_tlast[g]),
          .rd_tuser(nand_rd_tuser[g*NRD_USER_W+:NRD_USER_W]),
          .slot_live(live),
          .slot_tag(tag),
          .slot_level(level),
          .slot_block(block),
          .slot_page(page),
          .slot_die(die),
          .drop_valid(rd_drop_valid[g]),
          .drop_slot(rd_drop_slot[g*CH_SLOT_W+:CH_SLOT_W]),
          .drop_frame(rd_drop_frame[g*FRAME_IDX_W+:FRAME_IDX_W]),
          .out_valid(rd_out_valid[g]),
          .out_ready(rd_out_ready[g]),
          .out_first(rd_out_first[g]),
          .out_client(rd_out_client[g*CLIENT_W+:CLIENT_W]),
          .out_data(rd_out_beat[g*RD_BEAT_W+:DATA_W]),
          .out_last(rd_out_beat[g*RD_BEAT_W+DATA_W]),
          .out_user(rd_out_beat[g*RD_BEAT_W+DATA_W+1+:NRD_USER_W]),
          .err_valid(rd_err_valid[g]),
          .err_ready(rd_err_grant[g]),
          .err_code(rd_err_code[g*ERR_CODE_W+:ERR_CODE_W]),
          .err_info(rd_err_info[g*ERR_INFO_W+:ERR_INFO_W])
      );
    end
  endgenerate

  // Route packets to their clients and log errors
  wire [CLIENTS-1:0] client_out_valid;
  wire [CLIENTS-1:0] client_out_ready;
  wire [CLIENTS*RD_BEAT_W-1:0] client_out_beat;

  iol_sched_route #(
      .NUM_CH(NUM_CH)
  ) u_route (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rd_out_valid),
      .in_ready(rd_out_ready),
      .in_first(rd_out_first),
      .in_client(rd_out_client),
      .in_beat(rd_out_beat),
      .out_valid(client_out_valid),
      .out_ready(client_out_ready),
      .out_beat(client_out_beat),
      .err_in_valid(rd_err_valid),
      .err_in_ready(rd_err_grant),
      .err_in_code(rd_err_code),
      .err_in_info(rd_err_info),
      .err_valid(sch_err_valid),
      .err_code(sch_err_code),
      .err_info(sch_err_info)
  );

  assign client_out_ready = {pwr_rd_ready, gc_rd_ready, pgw_rd_ready, mis_rd_ready};
  assign {sch_pwr_rd_valid, sch_gc_rd_valid, sch_pgw_rd_valid, sch_mis_rd_valid} = client_out_valid;
  assign sch_mis_rd_data = client_out_beat[0*RD_BEAT_W+:DATA_W];
  assign sch_mis_rd_last = client_out_beat[0*RD_BEAT_W+DATA_W];
  assign sch_mis_rd_user = client_out_beat[0*RD_BEAT_W+DATA_W+1+:NRD_USER_W];
  assign sch_pgw_rd_data = client_out_beat[1*RD_BEAT_W+:DATA_W];
  assign sch_pgw_rd_last = client_out_beat[1*RD_BEAT_W+DATA_W];
  assign sch_pgw_rd_user = client_out_beat[1*RD_BEAT_W+DATA_W+1+:NRD_USER_W];
  assign sch_gc_rd_data = client_out_beat[2*RD_BEAT_W+:DATA_W];
  assign sch_gc_rd_last = client_out_beat[2*RD_BEAT_W+DATA_W];
  assign sch_gc_rd_user = client_out_beat[2*RD_BEAT_W+DATA_W+1+:NRD_USER_W];
  assign sch_pwr_rd_data = client_out_beat[3*RD_BEAT_W+:DATA_W];
  assign sch_pwr_rd_last = client_out_beat[3*RD_BEAT_W+DATA_W];
  assign sch_pwr_rd_user = client_out_beat[3*RD_BEAT_W+DATA_W+1+:NRD_USER_W];

endmodule
