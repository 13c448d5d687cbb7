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
    // recovery count changes
    pwr_cnt_valid,
    map_pwr_cnt_ready,
    pwr_cnt_old_valid,
    pwr_cnt_old_block,
    pwr_cnt_new_block,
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
    blk_map_vc_ready,
    // status
    map_ready,
    map_count_idle,
    reg_query_block,
    map_query_vcount,
    // error log
    map_err_valid,
    map_err_code,
    map_err_info
);

  parameter NUM_DIES = 16;
  parameter BLOCKS = 2048;
  /* verilator lint_off UNUSEDPARAM */
  // The top level passes PAGES to every unit, and the mapping does not use it.
  parameter PAGES = 2048;
  /* verilator lint_on UNUSEDPARAM */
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

  input pwr_cnt_valid;
  output map_pwr_cnt_ready;
  input pwr_cnt_old_valid;
  input [BLOCK_ID_W-1:0] pwr_cnt_old_block;
  input [BLOCK_ID_W-1:0] pwr_cnt_new_block;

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
  input blk_map_vc_ready;

  output map_ready;
  output map_count_idle;
  input [BLOCK_ID_W-1:0] reg_query_block;
  output [VCOUNT_W-1:0] map_query_vcount;

  output map_err_valid;
  output [ERR_CODE_W-1:0] map_err_code;
  output [ERR_INFO_W-1:0] map_err_info;

  // Clients, the miss handler first
  localparam NCLIENT = 4;
  localparam CLIENT_W = 2;
  localparam [CLIENT_W-1:0] CLIENT_MIS = 2'd0;
  localparam [CLIENT_W-1:0] CLIENT_PGW = 2'd1;
  localparam [CLIENT_W-1:0] CLIENT_GC = 2'd2;
  localparam [CLIENT_W-1:0] CLIENT_PWR = 2'd3;

  // Operation fields
  localparam OP_W = MOP_W + LFN_W + 3 * PFA_W + 1 + SEQ_W + TAG_W - PFA_W;
  localparam OP_TAG_LSB = 0;
  localparam OP_SEQ_LSB = OP_TAG_LSB + TAG_W;
  localparam OP_MAPPED_BIT = OP_SEQ_LSB + SEQ_W;
  localparam OP_OLD_LSB = OP_MAPPED_BIT + 1;
  localparam OP_PFA_LSB = OP_OLD_LSB + PFA_W;
  localparam OP_LFN_LSB = OP_PFA_LSB + PFA_W;
  localparam OP_CODE_LSB = OP_LFN_LSB + LFN_W;
  localparam PARK_W = CLIENT_W + OP_W;

  // Mapping cache geometry
  localparam ENTRY_W = 32;
  localparam SLOT_BITS = 4;
  localparam LINE_ADDR_W = LFN_W - SLOT_BITS;
  localparam INDEX_W = $clog2(MAP_LINES);
  localparam MTAG_W = LINE_ADDR_W - INDEX_W;
  localparam MLINE_W = 2 * DATA_W;
  localparam TWORD_W = MTAG_W + 2;

  // Pipeline operation kinds
  localparam KIND_W = 2;
  localparam [KIND_W-1:0] KIND_CLIENT = 2'd0;
  localparam [KIND_W-1:0] KIND_EVICT = 2'd1;
  localparam [KIND_W-1:0] KIND_INSTALL = 2'd2;

  // Miss registers, parked operations and the write-back buffer
  localparam REGS = 24;
  localparam BG_REGS = 8;
  localparam REG_W = 5;
  localparam PARK_DEPTH = 32;
  localparam PARK_ID_W = $clog2(PARK_DEPTH);
  localparam PCOUNT_W = $clog2(PARK_DEPTH + 1);
  localparam RCOUNT_W = $clog2(REGS + 1);
  localparam WB_DEPTH = 8;
  localparam WB_ID_W = $clog2(WB_DEPTH);
  localparam WB_COUNT_W = $clog2(WB_DEPTH + 1);

  // Downstream queues
  localparam JOB_DEPTH = 8;
  localparam JOB_COUNT_W = $clog2(JOB_DEPTH + 1);
  localparam APPEND_DEPTH = 8;
  localparam APPEND_COUNT_W = $clog2(APPEND_DEPTH + 1);
  localparam IN_FLIGHT = 3;
  localparam [JOB_COUNT_W-1:0] JOB_LIMIT = JOB_DEPTH - IN_FLIGHT;
  localparam [APPEND_COUNT_W-1:0] APPEND_LIMIT = APPEND_DEPTH - IN_FLIGHT;

  // Count changes
  localparam DELTA_W = 2;
  localparam [DELTA_W-1:0] DELTA_NONE = 2'd0;
  localparam [DELTA_W-1:0] DELTA_UP = 2'd1;
  localparam [DELTA_W-1:0] DELTA_DOWN = 2'd2;
  localparam SUB_W = BLOCK_ID_W + 2 * DELTA_W + 1;

  localparam [INDEX_W-1:0] LAST_INDEX = {INDEX_W{1'b1}};

  // Initialization
  reg tag_clearing_q;
  reg tag_clear_done_q;
  reg [INDEX_W-1:0] tag_clear_index_q;
  wire format_done;
  wire count_clear_done;
  reg ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_clearing_q    <= 1'b1;
      tag_clear_done_q  <= 1'b0;
      tag_clear_index_q <= {INDEX_W{1'b0}};
      ready_q           <= 1'b0;
    end else begin
      if (tag_clearing_q) begin
        tag_clear_index_q <= tag_clear_index_q + 1'b1;
        if (tag_clear_index_q == LAST_INDEX) begin
          tag_clearing_q   <= 1'b0;
          tag_clear_done_q <= 1'b1;
        end
      end
      ready_q <= tag_clear_done_q && format_done && count_clear_done;
    end
  end

  assign map_ready = ready_q;

  // Client ports
  wire [NCLIENT-1:0] port_valid = {pwr_map_valid, gc_map_valid, pgw_map_valid, mis_map_valid};
  wire [NCLIENT*OP_W-1:0] port_op = {
    pwr_map_code,
    pwr_map_lfn,
    pwr_map_pfa,
    pwr_map_old,
    pwr_map_mapped,
    pwr_map_seq,
    pwr_map_tag,
    gc_map_code,
    gc_map_lfn,
    gc_map_pfa,
    gc_map_old,
    gc_map_mapped,
    gc_map_seq,
    gc_map_tag,
    pgw_map_code,
    pgw_map_lfn,
    pgw_map_pfa,
    pgw_map_old,
    pgw_map_mapped,
    pgw_map_seq,
    pgw_map_tag,
    mis_map_code,
    mis_map_lfn,
    mis_map_pfa,
    mis_map_old,
    mis_map_mapped,
    mis_map_seq,
    mis_map_tag
  };

  // Grant one client per cycle into one queue
  wire [NCLIENT-1:0] port_ready;
  wire in_valid;
  wire in_pop;
  wire [PARK_W-1:0] in_head;
  wire [PCOUNT_W-1:0] park_free;
  wire [RCOUNT_W-1:0] regs_free;
  wire [RCOUNT_W-1:0] bg_regs_free;
  wire s2_resolve;
  wire s2_resolve_bg;

  iol_map_in #(
      .OP_W(OP_W),
      .PCOUNT_W(PCOUNT_W),
      .RCOUNT_W(RCOUNT_W)
  ) u_in (
      .clk(clk),
      .rst_n(rst_n),
      .map_ready(ready_q),
      .port_valid(port_valid),
      .port_op(port_op),
      .port_ready(port_ready),
      .in_valid(in_valid),
      .in_head(in_head),
      .in_pop(in_pop),
      .park_free(park_free),
      .regs_free(regs_free),
      .bg_regs_free(bg_regs_free),
      .resolve(s2_resolve),
      .resolve_bg(s2_resolve_bg)
  );

  assign map_mis_ready = port_ready[CLIENT_MIS];
  assign map_pgw_ready = port_ready[CLIENT_PGW];
  assign map_gc_ready  = port_ready[CLIENT_GC];
  assign map_pwr_ready = port_ready[CLIENT_PWR];

  // Pipeline registers
  reg s1_valid_q;
  reg [KIND_W-1:0] s1_kind_q;
  reg s1_replay_q;
  reg s1_kill_q;
  reg [REG_W-1:0] s1_reg_q;
  reg [CLIENT_W-1:0] s1_client_q;
  reg [OP_W-1:0] s1_op_q;
  reg [LINE_ADDR_W-1:0] s1_eng_line_q;
  reg s1_fwd_s2_q;
  reg s1_fwd_w_q;

  reg s2_valid_q;
  reg [KIND_W-1:0] s2_kind_q;
  reg s2_replay_q;
  reg s2_kill_q;
  reg [REG_W-1:0] s2_reg_q;
  reg [CLIENT_W-1:0] s2_client_q;
  reg [OP_W-1:0] s2_op_q;
  reg [LINE_ADDR_W-1:0] s2_line_q;
  reg s2_fwd_w_q;
  reg s2_hit_q;
  reg s2_lvalid_q;
  reg [MTAG_W-1:0] s2_tag_q;
  reg s2_dirty_q;
  reg [MLINE_W-1:0] s2_data_q;
  reg s2_reg_hit_q;
  reg [REG_W-1:0] s2_reg_id_q;

  reg w_lvalid_q;
  reg [MTAG_W-1:0] w_tag_q;
  reg w_dirty_q;
  reg [MLINE_W-1:0] w_data_q;

  wire [JOB_COUNT_W-1:0] job_count;
  wire [APPEND_COUNT_W-1:0] append_count;
  wire job_ready;
  wire append_ready;
  wire space_ok = job_ready && append_ready && (job_count <= JOB_LIMIT) && (append_count <= APPEND_LIMIT);

  // Miss unit offers
  wire eng_valid;
  wire eng_install;
  wire [REG_W-1:0] eng_reg;
  wire [LINE_ADDR_W-1:0] eng_line;
  wire replay_valid;
  wire [REG_W-1:0] replay_reg;
  wire [PARK_ID_W-1:0] replay_entry;
  wire [INDEX_W-1:0] replay_index;

  // Select the operation for stage 0: engine, replay, then new operations
  wire s0_eng = eng_valid;
  wire s0_replay = !eng_valid && replay_valid && space_ok;
  wire s0_new = !eng_valid && !s0_replay && in_valid && space_ok;
  wire s0_valid = s0_eng || s0_replay || s0_new;
  wire [KIND_W-1:0] s0_kind = !s0_eng ? KIND_CLIENT : (eng_install ? KIND_INSTALL : KIND_EVICT);
  wire [OP_W-1:0] in_op = in_head[OP_W-1:0];
  wire [INDEX_W-1:0] in_index = in_op[OP_LFN_LSB+SLOT_BITS+:INDEX_W];
  wire [INDEX_W-1:0] s0_index = s0_eng ? eng_line[INDEX_W-1:0] : (s0_replay ? replay_index : in_index);

  assign in_pop = s0_new;

  // Parked operations
  wire [PARK_W-1:0] park_rd_data;
  wire s2_append;
  wire [PARK_ID_W-1:0] park_entry;

  iol_ram_1r1w #(
      .DEPTH(PARK_DEPTH),
      .WIDTH(PARK_W)
  ) u_park_ram (
      .clk(clk),
      .rd_en(s0_replay),
      .rd_addr(replay_entry),
      .rd_data(park_rd_data),
      .wr_en(s2_append),
      .wr_addr(park_entry),
      .wr_data({s2_client_q, s2_op_q})
  );

  // Mapping cache storage
  wire [TWORD_W-1:0] tag_rd_data;
  wire [MLINE_W-1:0] line_rd_data;
  wire tag_wr_en;
  wire [INDEX_W-1:0] tag_wr_addr;
  wire [TWORD_W-1:0] tag_wr_data;
  wire line_wr_en;
  wire [MLINE_W-1:0] line_wr_data;

  iol_ram_1r1w #(
      .DEPTH(MAP_LINES),
      .WIDTH(TWORD_W)
  ) u_tag_ram (
      .clk(clk),
      .rd_en(s0_valid),
      .rd_addr(s0_index),
      .rd_data(tag_rd_data),
      .wr_en(tag_wr_en),
      .wr_addr(tag_wr_addr),
      .wr_data(tag_wr_data)
  );

  wire [INDEX_W-1:0] s1_index;
  wire [INDEX_W-1:0] s2_index = s2_line_q[INDEX_W-1:0];

  iol_ram_1r1w #(
      .DEPTH(MAP_LINES),
      .WIDTH(MLINE_W)
  ) u_line_ram (
      .clk(clk),
      .rd_en(s0_valid),
      .rd_addr(s0_index),
      .rd_data(line_rd_data),
      .wr_en(line_wr_en),
      .wr_addr(s2_index),
      .wr_data(line_wr_data)
  );

  // A replay that misses turns its register to the new line, and the younger
  // replays of that register are dropped to run again after its install.
  wire s2_retarget;
  wire s1_kill_next = s2_retarget && s0_replay && (replay_reg == s2_reg_q);
  wire s2_kill_next = s1_kill_q || (s2_retarget && s1_replay_q && (s1_reg_q == s2_reg_q));

  // Stage 0 to stage 1
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_kill_q  <= 1'b0;
    end else begin
      s1_valid_q <= s0_valid;
      s1_kill_q  <= s1_kill_next;
    end
  end

  always @(posedge clk) begin
    s1_kind_q     <= s0_kind;
    s1_replay_q   <= s0_replay;
    s1_reg_q      <= s0_eng ? eng_reg : replay_reg;
    s1_client_q   <= in_head[PARK_W-1:OP_W];
    s1_op_q       <= in_op;
    s1_eng_line_q <= eng_line;
    s1_fwd_s2_q   <= s1_valid_q && (s1_index == s0_index);
    s1_fwd_w_q    <= s2_valid_q && (s2_index == s0_index);
  end

  // Stage 1: the operation, and line state with older writes the RAM read missed
  wire [CLIENT_W-1:0] s1_client = s1_replay_q ? park_rd_data[PARK_W-1:OP_W] : s1_client_q;
  wire [OP_W-1:0] s1_op = s1_replay_q ? park_rd_data[OP_W-1:0] : s1_op_q;
  wire [LINE_ADDR_W-1:0] s1_line = (s1_kind_q == KIND_CLIENT) ?
      s1_op[OP_LFN_LSB+SLOT_BITS+:LINE_ADDR_W] : s1_eng_line_q;
  assign s1_index = s1_line[INDEX_W-1:0];

  wire s2_after_lvalid;
  wire [MTAG_W-1:0] s2_after_tag;

  wire ram_lvalid = tag_rd_data[TWORD_W-1];
  wire ram_dirty = tag_rd_data[TWORD_W-2];
  wire [MTAG_W-1:0] ram_tag = tag_rd_data[MTAG_W-1:0];

  wire s1_lvalid = s1_fwd_s2_q ? s2_after_lvalid : (s1_fwd_w_q ? w_lvalid_q : ram_lvalid);
  wire [MTAG_W-1:0] s1_tag = s1_fwd_s2_q ? s2_after_tag : (s1_fwd_w_q ? w_tag_q : ram_tag);
  wire s1_dirty = s1_fwd_w_q ? w_dirty_q : ram_dirty;
  wire [MLINE_W-1:0] s1_data = s1_fwd_w_q ? w_data_q : line_rd_data;
  wire s1_hit = s1_lvalid && (s1_tag == s1_line[LINE_ADDR_W-1:INDEX_W]);

  wire look_hit;
  wire [REG_W-1:0] look_reg;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_kill_q  <= 1'b0;
      s2_hit_q   <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_kill_q  <= s2_kill_next;
      s2_hit_q   <= s1_hit;
    end
  end

  always @(posedge clk) begin
    s2_kind_q    <= s1_kind_q;
    s2_replay_q  <= s1_replay_q;
    s2_reg_q     <= s1_reg_q;
    s2_client_q  <= s1_client;
    s2_op_q      <= s1_op;
    s2_line_q    <= s1_line;
    s2_fwd_w_q   <= s1_fwd_s2_q;
    s2_lvalid_q  <= s1_lvalid;
    s2_tag_q     <= s1_tag;
    s2_dirty_q   <= s1_dirty;
    s2_data_q    <= s1_data;
    s2_reg_hit_q <= look_hit;
    s2_reg_id_q  <= look_reg;
  end

  // Stage 2: execute, park, or turn a miss into a line fill
  wire [MOP_W-1:0] s2_code = s2_op_q[OP_CODE_LSB+:MOP_W];
  wire [LFN_W-1:0] s2_lfn = s2_op_q[OP_LFN_LSB+:LFN_W];
  wire [PFA_W-1:0] s2_pfa = s2_op_q[OP_PFA_LSB+:PFA_W];
  wire [PFA_W-1:0] s2_old = s2_op_q[OP_OLD_LSB+:PFA_W];
  wire s2_mapped = s2_op_q[OP_MAPPED_BIT];
  wire [SEQ_W-1:0] s2_seq = s2_op_q[OP_SEQ_LSB+:SEQ_W];
  wire [TAG_W-1:0] s2_tag_field = s2_op_q[OP_TAG_LSB+:TAG_W];
  wire [SLOT_BITS-1:0] s2_slot = s2_lfn[SLOT_BITS-1:0];

  wire [MLINE_W-1:0] s2_line_data = s2_fwd_w_q ? w_data_q : s2_data_q;
  wire s2_line_dirty = s2_fwd_w_q ? w_dirty_q : s2_dirty_q;
  wire [PFA_W-1:0] s2_old_pfa = s2_line_data[s2_slot*ENTRY_W+:PFA_W];

  // Judge the entry of each source and pick the result, so that the forward select, which
  // drives the whole line, stays off the path to the count handshake
  wire s2_w_mapped = w_data_q[s2_slot*ENTRY_W+L2P_MAPPED_BIT];
  wire s2_r_mapped = s2_data_q[s2_slot*ENTRY_W+L2P_MAPPED_BIT];
  wire s2_w_cas_ok = s2_w_mapped && (w_data_q[s2_slot*ENTRY_W+:PFA_W] == s2_old);
  wire s2_r_cas_ok = s2_r_mapped && (s2_data_q[s2_slot*ENTRY_W+:PFA_W] == s2_old);
  wire s2_old_mapped = s2_fwd_w_q ? s2_w_mapped : s2_r_mapped;

  wire s2_client_op = s2_valid_q && (s2_kind_q == KIND_CLIENT) && !s2_kill_q;
  wire s2_new = s2_client_op && !s2_replay_q;
  wire s2_park = s2_new && s2_reg_hit_q;
  wire s2_do = s2_client_op && s2_hit_q && !s2_park;
  wire s2_alloc = s2_new && !s2_reg_hit_q && !s2_hit_q;
  wire s2_consume = s2_do && s2_replay_q;
  wire s2_fg = (s2_client_q == CLIENT_MIS);
  wire s2_evict = s2_valid_q && (s2_kind_q == KIND_EVICT);
  wire s2_install = s2_valid_q && (s2_kind_q == KIND_INSTALL);

  assign s2_retarget = s2_client_op && s2_replay_q && !s2_hit_q;
  assign s2_append = s2_park || s2_alloc;
  assign s2_resolve = s2_new;
  assign s2_resolve_bg = s2_new && !s2_fg;

  wire s2_cas_ok = s2_fwd_w_q ? s2_w_cas_ok : s2_r_cas_ok;
  wire s2_write = s2_do && ((s2_code == MOP_UPDATE) || ((s2_code == MOP_CAS) && s2_cas_ok));
  wire [ENTRY_W-1:0] s2_new_word = {
    s2_mapped, {(ENTRY_W - PFA_W - 1) {1'b0}}, s2_mapped ? s2_pfa : {PFA_W{1'b0}}
  };

  reg [MLINE_W-1:0] s2_new_line;
  always @(*) begin
    s2_new_line = s2_line_data;
    s2_new_line[s2_slot*ENTRY_W+:ENTRY_W] = s2_new_word;
  end

  // Line state after stage 2
  wire [MLINE_W-1:0] fill_data;
  reg after_lvalid;
  reg [MTAG_W-1:0] after_tag;
  reg after_dirty;
  reg [MLINE_W-1:0] after_data;

  always @(*) begin
    case (s2_kind_q)
      KIND_EVICT: begin
        after_lvalid = 1'b0;
        after_tag = s2_tag_q;
        after_dirty = 1'b0;
        after_data = s2_line_data;
      end
      KIND_INSTALL: begin
        after_lvalid = 1'b1;
        after_tag = s2_line_q[LINE_ADDR_W-1:INDEX_W];
        after_dirty = 1'b0;
        after_data = fill_data;
      end
      default: begin
        after_lvalid = s2_lvalid_q;
        after_tag = s2_tag_q;
        after_dirty = s2_line_dirty || s2_write;
        after_data = s2_write ? s2_new_line : s2_line_data;
      end
    endcase
  end

  assign s2_after_lvalid = after_lvalid;
  assign s2_after_tag = after_tag;

  assign line_wr_en = s2_write || s2_install;
  assign line_wr_data = after_data;
  assign tag_wr_en = tag_clearing_q || s2_write || s2_evict || s2_install;
  assign tag_wr_addr = tag_clearing_q ? tag_clear_index_q : s2_index;
  assign tag_wr_data = tag_clearing_q ? {TWORD_W{1'b0}} : {after_lvalid, after_dirty, after_tag};

  always @(posedge clk) begin
    w_lvalid_q <= after_lvalid;
    w_tag_q    <= after_tag;
    w_dirty_q  <= after_dirty;
    w_data_q   <= after_data;
  end

  // Miss registers and parked operations
  wire [REG_W-1:0] alloc_reg;
  wire [WB_COUNT_W-1:0] wb_count;
  wire wb_look_match;
  wire [WB_ID_W-1:0] wb_look_id;
  wire wb_free_valid;
  wire [WB_ID_W-1:0] wb_free_id;
  wire fill_rd_valid;
  wire fill_rd_ready;
  wire [DRAM_ADDR_W-1:0] fill_rd_addr;
  wire [TAG_W-1:0] fill_rd_tag;

  iol_map_miss #(
      .MAP_LINES(MAP_LINES),
      .REGS(REGS),
      .BG_REGS(BG_REGS),
      .PARK_DEPTH(PARK_DEPTH),
      .WB_DEPTH(WB_DEPTH)
  ) u_miss (
      .clk(clk),
      .rst_n(rst_n),
      .reg_base_l2p(reg_base_l2p),
      .look_index(s1_index),
      .look_hit(look_hit),
      .look_reg(look_reg),
      .alloc_valid(s2_alloc),
      .alloc_line(s2_line_q),
      .alloc_fg(s2_fg),
      .alloc_reg(alloc_reg),
      .append_valid(s2_append),
      .append_reg(s2_alloc ? alloc_reg : s2_reg_id_q),
      .append_fg(s2_fg),
      .park_entry(park_entry),
      .consume_valid(s2_consume),
      .consume_reg(s2_reg_q),
      .retarget_valid(s2_retarget),
      .retarget_reg(s2_reg_q),
      .retarget_line(s2_line_q),
      .retarget_fg(s2_fg),
      .evict_done_valid(s2_evict),
      .evict_done_reg(s2_reg_q),
      .evict_wb_match(wb_look_match),
      .evict_wb_id(wb_look_id),
      .install_done_valid(s2_install),
      .install_done_reg(s2_reg_q),
      .wb_count(wb_count),
      .wb_free_valid(wb_free_valid),
      .wb_free_id(wb_free_id),
      .eng_valid(eng_valid),
      .eng_install(eng_install),
      .eng_reg(eng_reg),
      .eng_line(eng_line),
      .eng_take(s0_eng),
      .replay_valid(replay_valid),
      .replay_reg(replay_reg),
      .replay_entry(replay_entry),
      .replay_index(replay_index),
      .replay_take(s0_replay),
      .park_free(park_free),
      .regs_free(regs_free),
      .bg_regs_free(bg_regs_free),
      .fill_rd_valid(fill_rd_valid),
      .fill_rd_ready(fill_rd_ready),
      .fill_rd_addr(fill_rd_addr),
      .fill_rd_tag(fill_rd_tag),
      .fill_beat_valid(drm_map_dmr_valid),
      .fill_beat_last(drm_map_dmr_last),
      .fill_beat_tag(drm_map_dmr_tag),
      .fill_beat_data(drm_map_dmr_data),
      .fill_addr(s1_reg_q),
      .fill_data(fill_data)
  );

  // Dirty victims wait here until their write is answered
  wire wb_valid;
  wire wb_ready;
  wire [LINE_ADDR_W-1:0] wb_line;
  wire [MLINE_W-1:0] wb_data;
  wire wb_sent;
  wire wb_done;

  iol_map_wb #(
      .DEPTH(WB_DEPTH)
  ) u_wb (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(s2_evict && s2_lvalid_q && s2_line_dirty),
      .push_line({s2_tag_q, s2_index}),
      .push_data(s2_line_data),
      .count(wb_count),
      .look_line(s2_line_q),
      .look_match(wb_look_match),
      .look_id(wb_look_id),
      .wb_valid(wb_valid),
      .wb_ready(wb_ready),
      .wb_line(wb_line),
      .wb_data(wb_data),
      .wb_sent(wb_sent),
      .wb_done(wb_done),
      .free_valid(wb_free_valid),
      .free_id(wb_free_id)
  );

  // Count changes
  wire [BLOCK_ID_W-1:0] s2_old_block = s2_old_pfa[PFA_W-1:PFA_BLK_LSB];
  wire [BLOCK_ID_W-1:0] s2_new_block = s2_pfa[PFA_W-1:PFA_BLK_LSB];
  reg [SUB_W-1:0] s2_first_sub;
  reg [SUB_W-1:0] s2_second_sub;

  always @(*) begin
    s2_first_sub  = {SUB_W{1'b0}};
    s2_second_sub = {SUB_W{1'b0}};
    if (s2_write && s2_old_mapped) begin
      s2_first_sub = {s2_old_block, DELTA_DOWN, DELTA_NONE, 1'b1};
    end else if ((s2_code == MOP_LOOKUP_READ) && s2_old_mapped) begin
      s2_first_sub = {s2_old_block, DELTA_NONE, DELTA_UP, 1'b1};
    end else if (s2_code == MOP_RELEASE) begin
      s2_first_sub = {s2_new_block, DELTA_NONE, DELTA_DOWN, 1'b1};
    end
    if (s2_write && s2_mapped) begin
      s2_second_sub = {s2_new_block, DELTA_UP, DELTA_NONE, 1'b1};
    end
  end

  wire count_job_valid = s2_do && (s2_first_sub[0] || s2_second_sub[0]);

  // Recovery rebuilds L2P in DRAM itself and sends its count changes here, in slots the pipeline leaves
  wire [SUB_W-1:0] pwr_first_sub = {pwr_cnt_old_block, DELTA_DOWN, DELTA_NONE, pwr_cnt_old_valid};
  wire [SUB_W-1:0] pwr_second_sub = {pwr_cnt_new_block, DELTA_UP, DELTA_NONE, 1'b1};
  wire pwr_cnt_take = pwr_cnt_valid && map_pwr_cnt_ready;

  assign map_pwr_cnt_ready = ready_q && !count_job_valid && job_ready && (job_count < JOB_LIMIT);
  assign map_count_idle = (job_count == {JOB_COUNT_W{1'b0}});

  iol_map_count #(
      .NUM_DIES(NUM_DIES),
      .BLOCKS  (BLOCKS)
  ) u_count (
      .clk(clk),
      .rst_n(rst_n),
      .job_valid(count_job_valid || pwr_cnt_take),
      .job_data(count_job_valid ? {s2_first_sub, s2_second_sub} : {pwr_first_sub, pwr_second_sub}),
      .job_ready(job_ready),
      .job_count(job_count),
      .clear_start(1'b1),
      .clear_done(count_clear_done),
      .map_blk_vc_valid(map_blk_vc_valid),
      .map_blk_vc_block(map_blk_vc_block),
      .map_blk_vc_count(map_blk_vc_count),
      .map_blk_vc_idle(map_blk_vc_idle),
      .blk_map_vc_ready(blk_map_vc_ready),
      .reg_query_block(reg_query_block),
      .map_query_vcount(map_query_vcount)
  );

  // Responses, tagged, in execute order
  reg [NCLIENT-1:0] rsp_valid_q;
  reg [TAG_W-1:0] rsp_tag_q;
  reg rsp_mapped_q;
  reg [PFA_W-1:0] rsp_pfa_q;
  reg rsp_ok_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q  <= {NCLIENT{1'b0}};
      rsp_mapped_q <= 1'b0;
      rsp_ok_q     <= 1'b0;
    end else begin
      rsp_valid_q <= {NCLIENT{s2_do}} & ({{(NCLIENT - 1) {1'b0}}, 1'b1} << s2_client_q);
      if (s2_do) begin
        rsp_mapped_q <= s2_old_mapped;
        rsp_ok_q     <= (s2_code != MOP_CAS) || s2_cas_ok;
      end
    end
  end

  always @(posedge clk) begin
    rsp_tag_q <= s2_tag_field;
    rsp_pfa_q <= s2_old_pfa;
  end

  assign map_mis_rsp_valid  = rsp_valid_q[CLIENT_MIS];
  assign map_mis_rsp_tag    = rsp_tag_q;
  assign map_mis_rsp_mapped = rsp_mapped_q;
  assign map_mis_rsp_pfa    = rsp_pfa_q;
  assign map_mis_rsp_ok     = rsp_ok_q;
  assign map_pgw_rsp_valid  = rsp_valid_q[CLIENT_PGW];
  assign map_pgw_rsp_tag    = rsp_tag_q;
  assign map_pgw_rsp_mapped = rsp_mapped_q;
  assign map_pgw_rsp_pfa    = rsp_pfa_q;
  assign map_pgw_rsp_ok     = rsp_ok_q;
  assign map_gc_rsp_valid   = rsp_valid_q[CLIENT_GC];
  assign map_gc_rsp_tag     = rsp_tag_q;
  assign map_gc_rsp_mapped  = rsp_mapped_q;
  assign map_gc_rsp_pfa     = rsp_pfa_q;
  assign map_gc_rsp_ok      = rsp_ok_q;
  assign map_pwr_rsp_valid  = rsp_valid_q[CLIENT_PWR];
  assign map_pwr_rsp_tag    = rsp_tag_q;
  assign map_pwr_rsp_mapped = rsp_mapped_q;
  assign map_pwr_rsp_pfa    = rsp_pfa_q;
  assign map_pwr_rsp_ok     = rsp_ok_q;

  // DRAM traffic
  iol_map_dram #(
      .LOGICAL_FRAMES(LOGICAL_FRAMES)
  ) u_dram (
      .clk(clk),
      .rst_n(rst_n),
      .reg_base_l2p(reg_base_l2p),
      .reg_base_p2l(reg_base_p2l),
      .reg_base_journal(reg_base_journal),
      .format_start(1'b1),
      .format_done(format_done),
      .fill_rd_valid(fill_rd_valid),
      .fill_rd_ready(fill_rd_ready),
      .fill_rd_tag(fill_rd_tag),
      .fill_wb_valid(wb_valid),
      .fill_wb_ready(wb_ready),
      .fill_rd_addr(fill_rd_addr),
      .fill_wb_line(wb_line),
      .fill_wb_data(wb_data),
      .fill_wb_sent(wb_sent),
      .fill_wb_done(wb_done),
      .append_valid(s2_write),
      .append_lfn(s2_lfn),
      .append_word(s2_new_word),
      .append_seq(s2_seq),
      .append_ready(append_ready),
      .append_count(append_count),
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
      .drm_map_dmb_valid(drm_map_dmb_valid),
      .drm_map_dmb_tag(drm_map_dmb_tag)
  );

  // The mapping logs no errors of its own
  assign map_err_valid = 1'b0;
  assign map_err_code  = {ERR_CODE_W{1'b0}};
  assign map_err_info  = {ERR_INFO_W{1'b0}};

endmodule
