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
  `include "iol_dir_defs.vh"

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

  // Requester ports
  localparam NUM_BG = 5;
  localparam PORT_W = 3;
  localparam [PORT_W-1:0] PORT_MIS = 3'd0;
  localparam [PORT_W-1:0] PORT_EVC = 3'd1;
  localparam [PORT_W-1:0] PORT_PGW = 3'd2;
  localparam [PORT_W-1:0] PORT_GC = 3'd3;
  localparam [PORT_W-1:0] PORT_PWR = 3'd4;
  localparam [PORT_W-1:0] PORT_HST = 3'd5;

  // Host codes arriving on a background port are refused
  localparam [DOP_W-1:0] DOP_NONE = {DOP_W{1'b1}};

  localparam [SET_BITS-1:0] LAST_SET = {SET_BITS{1'b1}};

  // Initialization sweep
  reg                           init_busy_q;
  reg  [          SET_BITS-1:0] init_set_q;

  // Arbitration stage
  wire                          hst_take;
  wire [            NUM_BG-1:0] bg_valid;
  wire [            NUM_BG-1:0] bg_ready;
  wire [            NUM_BG-1:0] bg_take;
  wire [      NUM_BG*DOP_W-1:0] bg_code;
  wire [      NUM_BG*LFN_W-1:0] bg_lfn;
  wire [      NUM_BG*WAY_W-1:0] bg_way;
  wire [NUM_BG*LINE_MASK_W-1:0] bg_mask;
  wire [NUM_BG*LINE_MASK_W-1:0] bg_mask2;
  wire [    NUM_BG*DFLAG_W-1:0] bg_flags;
  wire                          take_s0;
  reg  [            PORT_W-1:0] port_s0;
  reg  [             DOP_W-1:0] code_s0;
  reg  [             LFN_W-1:0] lfn_s0;
  reg  [             WAY_W-1:0] way_s0;
  reg  [       LINE_MASK_W-1:0] mask_s0;
  reg  [       LINE_MASK_W-1:0] mask2_s0;
  reg  [           DFLAG_W-1:0] flags_s0;

  // RAM read stage
  reg                           s1_valid_q;
  reg  [            PORT_W-1:0] s1_port_q;
  reg  [             DOP_W-1:0] s1_code_q;
  reg  [             LFN_W-1:0] s1_lfn_q;
  reg  [            LINE_W-1:0] s1_line_q;
  reg  [             TAG_W-1:0] s1_tag_q;
  reg  [             WAY_W-1:0] s1_way_q;
  reg  [       LINE_MASK_W-1:0] s1_mask_q;
  reg  [       LINE_MASK_W-1:0] s1_mask2_q;
  reg  [           DFLAG_W-1:0] s1_flags_q;
  reg                           s1_drd_ok_q;
  reg                           s1_dwr_ok_q;
  reg                           s1_space_ok_q;
  wire [          SET_BITS-1:0] s1_set;
  wire [          TAG_BITS-1:0] s1_tag_bits;
  wire [            PLRU_W-1:0] ram_plru_s1;
  wire [            PLRU_W-1:0] plru_s1;
  wire [           COUNT_W-1:0] mask2_count_s1;
  wire [          NUM_WAYS-1:0] fwd3_s1;
  wire [          NUM_WAYS-1:0] fwd4_s1;

  // Compare stage
  reg                           s2_valid_q;
  reg  [            PORT_W-1:0] s2_port_q;
  reg  [             DOP_W-1:0] s2_code_q;
  reg  [             LFN_W-1:0] s2_lfn_q;
  reg  [            LINE_W-1:0] s2_line_q;
  reg  [       LINE_MASK_W-1:0] s2_line_bit_q;
  reg  [             TAG_W-1:0] s2_tag_q;
  reg  [             WAY_W-1:0] s2_way_q;
  reg  [       LINE_MASK_W-1:0] s2_mask_q;
  reg  [       LINE_MASK_W-1:0] s2_mask2_q;
  reg  [           COUNT_W-1:0] s2_mask2_count_q;
  reg  [           DFLAG_W-1:0] s2_flags_q;
  reg                           s2_drd_ok_q;
  reg                           s2_dwr_ok_q;
  reg                           s2_space_ok_q;
  reg  [            PLRU_W-1:0] s2_plru_q;
  reg  [          NUM_WAYS-1:0] s2_fwd3_q;
  reg                           s2_plru_fwd_q;
  wire                          fwd3_dirty;
  wire                          fwd3_busy;
  wire [          SET_BITS-1:0] s2_set;
  wire [          TAG_BITS-1:0] s2_tag_bits;
  wire [            PLRU_W-1:0] plru_s2;
  wire [          NUM_WAYS-1:0] fwd3_s2;
  wire [   NUM_WAYS*WORD_W-1:0] word_s2;
  wire [          NUM_WAYS-1:0] match_s2;
  wire [          NUM_WAYS-1:0] dirty_s2;
  wire [          NUM_WAYS-1:0] busy_s2;

  // Decision
  wire [            DRSP_W-1:0] rsp_code_s2;
  wire                          report_s2;
  wire [             LFN_W-1:0] rsp_lfn_s2;
  wire                          way_we_s2;
  wire [             WAY_W-1:0] way_s2;
  wire [            WORD_W-1:0] word_new_s2;
  wire                          plru_we_s2;
  wire [            PLRU_W-1:0] plru_touched_s2;
  wire                          drd_s2;
  wire                          dwr_s2;
  wire                          poison_s2;
  wire                          event_s2;
  wire [             MEV_W-1:0] event_code_s2;
  wire                          credit_take_s2;
  wire                          demand_fire_s2;
  wire [       LINE_MASK_W-1:0] count_bits_s2;
  wire                          line_inc_s2;
  wire                          line_add_s2;
  wire                          line_sub_s2;
  wire                          line_reload_s2;
  wire [           DELTA_W-1:0] line_bound_s2;
  wire                          frame_up_s2;
  wire                          frame_down_s2;

  // Write back stage
  reg                           s3_valid_q;
  reg  [            PORT_W-1:0] s3_port_q;
  reg  [            DRSP_W-1:0] s3_rsp_code_q;
  reg  [             TAG_W-1:0] s3_tag_q;
  reg  [             WAY_W-1:0] s3_rsp_way_q;
  reg  [             LFN_W-1:0] s3_rsp_lfn_q;
  reg  [       LINE_MASK_W-1:0] s3_rsp_vmask_q;
  reg  [       LINE_MASK_W-1:0] s3_rsp_dmask_q;
  reg  [           WFLAG_W-1:0] s3_rsp_flags_q;
  reg                           s3_way_we_q;
  reg  [             WAY_W-1:0] s3_way_q;
  reg  [          SET_BITS-1:0] s3_set_q;
  reg  [            WORD_W-1:0] s3_word_q;
  reg                           s3_plru_we_q;
  reg  [            PLRU_W-1:0] s3_plru_q;
  reg                           s3_drd_q;
  reg                           s3_dwr_q;
  reg                           s3_poison_q;
  reg  [             LFN_W-1:0] s3_lfn_q;
  reg  [            LINE_W-1:0] s3_line_q;
  reg                           s3_event_q;
  reg  [             MEV_W-1:0] s3_event_code_q;
  reg  [       BYTE_MASK_W-1:0] s3_event_bmask_q;
  reg                           s3_demand_q;

  // Update held one more cycle for the RAM read that missed it
  reg                           s4_way_we_q;
  reg  [             WAY_W-1:0] s4_way_q;
  reg  [          SET_BITS-1:0] s4_set_q;
  reg  [            WORD_W-1:0] s4_word_q;
  reg                           s4_plru_we_q;
  reg  [            PLRU_W-1:0] s4_plru_q;

  // Budgets and credits
  wire                          no_credit;
  wire                          lines_full;
  wire                          frames_full;
  wire [          FRAMES_W-1:0] dirty_frames_q;
  wire [           LINES_W-1:0] dirty_lines_q;

  // Clear every way after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy_q <= 1'b1;
      init_set_q  <= {SET_BITS{1'b0}};
    end else if (init_busy_q) begin
      init_set_q <= init_set_q + 1'b1;
      if (init_set_q == LAST_SET) begin
        init_busy_q <= 1'b0;
      end
    end
  end

  // Gather the background ports
  assign bg_valid = {pwr_dop_valid, gc_dop_valid, pgw_dop_valid, evc_dop_valid, mis_dop_valid};
  assign bg_code  = {pwr_dop_code, gc_dop_code, pgw_dop_code, evc_dop_code, mis_dop_code};
  assign bg_lfn   = {pwr_dop_lfn, gc_dop_lfn, pgw_dop_lfn, evc_dop_lfn, mis_dop_lfn};
  assign bg_way   = {pwr_dop_way, gc_dop_way, pgw_dop_way, evc_dop_way, mis_dop_way};
  assign bg_mask  = {pwr_dop_mask, gc_dop_mask, pgw_dop_mask, evc_dop_mask, mis_dop_mask};
  assign bg_mask2 = {pwr_dop_mask2, gc_dop_mask2, pgw_dop_mask2, evc_dop_mask2, mis_dop_mask2};
  assign bg_flags = {pwr_dop_flags, gc_dop_flags, pgw_dop_flags, evc_dop_flags, mis_dop_flags};

  // Pick one operation per cycle
  iol_dir_arb #(
      .NUM_BG(NUM_BG),
      .AGE_LIMIT(16)
  ) u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (!init_busy_q),
      .hst_valid(hst_dop_valid),
      .hst_ready(hst_dop_ready),
      .hst_take (hst_take),
      .bg_valid (bg_valid),
      .bg_ready (bg_ready),
      .bg_take  (bg_take)
  );

  assign mis_dop_ready = bg_ready[PORT_MIS];
  assign evc_dop_ready = bg_ready[PORT_EVC];
  assign pgw_dop_ready = bg_ready[PORT_PGW];
  assign gc_dop_ready  = bg_ready[PORT_GC];
  assign pwr_dop_ready = bg_ready[PORT_PWR];
  assign take_s0       = hst_take || (|bg_take);

  // Select the winner's fields
  integer port;
  always @(*) begin
    port_s0  = PORT_HST;
    code_s0  = hst_dop_write ? DOP_HWRITE : DOP_HREAD;
    lfn_s0   = hst_dop_lfn;
    way_s0   = {WAY_W{1'b0}};
    mask_s0  = hst_dop_bmask;
    mask2_s0 = {LINE_MASK_W{1'b0}};
    flags_s0 = {DFLAG_W{1'b0}};
    if (!hst_take) begin
      for (port = 0; port < NUM_BG; port = port + 1) begin
        if (bg_take[port]) begin
          port_s0 = port[PORT_W-1:0];
          code_s0 = bg_code[port*DOP_W+:DOP_W];
          if ((code_s0 == DOP_HREAD) || (code_s0 == DOP_HWRITE)) begin
            code_s0 = DOP_NONE;
          end
          lfn_s0   = bg_lfn[port*LFN_W+:LFN_W];
          way_s0   = bg_way[port*WAY_W+:WAY_W];
          mask_s0  = bg_mask[port*LINE_MASK_W+:LINE_MASK_W];
          mask2_s0 = bg_mask2[port*LINE_MASK_W+:LINE_MASK_W];
          flags_s0 = bg_flags[port*DFLAG_W+:DFLAG_W];
        end
      end
    end
  end

  // Register the operation with the port conditions seen at entry
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= take_s0;
    end
  end

  always @(posedge clk) begin
    s1_port_q     <= port_s0;
    s1_code_q     <= code_s0;
    s1_lfn_q      <= lfn_s0;
    s1_line_q     <= hst_dop_line;
    s1_tag_q      <= hst_dop_tag;
    s1_way_q      <= way_s0;
    s1_mask_q     <= mask_s0;
    s1_mask2_q    <= mask2_s0;
    s1_flags_q    <= flags_s0;
    s1_drd_ok_q   <= drm_drd_ready;
    s1_dwr_ok_q   <= drm_dwr_ready;
    s1_space_ok_q <= mis_dir_space;
  end

  assign s1_set      = s1_lfn_q[SET_BITS-1:0];
  assign s1_tag_bits = s1_lfn_q[LFN_W-1:SET_BITS];
  assign s2_set      = s2_lfn_q[SET_BITS-1:0];
  assign s2_tag_bits = s2_lfn_q[LFN_W-1:SET_BITS];

  // Way tables, read all at once
  genvar way;
  generate
    for (way = 0; way < NUM_WAYS; way = way + 1) begin : g_way
      localparam [WAY_W-1:0] WAY_ID = way;
      wire way_write = s3_way_we_q && (s3_way_q == WAY_ID);

      assign fwd3_s1[way] = way_write && (s3_set_q == s1_set);
      assign fwd4_s1[way] = s4_way_we_q && (s4_way_q == WAY_ID) && (s4_set_q == s1_set);
      assign fwd3_s2[way] = s2_fwd3_q[way];

      iol_dir_way #(
          .NUM_SETS  (NUM_SETS),
          .TAG_BITS  (TAG_BITS),
          .WORD_W    (WORD_W),
          .MASK_W    (LINE_MASK_W),
          .FLAG_LSB  (FLAG_LSB),
          .FLAG_BITS (FLAG_BITS),
          .BUSY_FLAGS(BUSY_FLAGS)
      ) u_way (
          .clk       (clk),
          .rd_en     (take_s0),
          .rd_set    (lfn_s0[SET_BITS-1:0]),
          .wr_en     (init_busy_q || way_write),
          .wr_set    (init_busy_q ? init_set_q : s3_set_q),
          .wr_word   (init_busy_q ? {WORD_W{1'b0}} : s3_word_q),
          .s1_tag    (s1_tag_bits),
          .s1_fwd3   (fwd3_s1[way]),
          .s1_fwd4   (fwd4_s1[way]),
          .s2_tag    (s2_tag_bits),
          .s2_fwd3   (fwd3_s2[way]),
          .fwd3_word (s3_word_q),
          .fwd3_dirty(fwd3_dirty),
          .fwd3_busy (fwd3_busy),
          .fwd4_word (s4_word_q),
          .s2_word   (word_s2[way*WORD_W+:WORD_W]),
          .s2_match  (match_s2[way]),
          .s2_dirty  (dirty_s2[way]),
          .s2_busy   (busy_s2[way])
      );
    end
  endgenerate

  // Decode the update that the next stage patches in
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_fwd3_q     <= {NUM_WAYS{1'b0}};
      s2_plru_fwd_q <= 1'b0;
    end else begin
      s2_fwd3_q     <= way_we_s2 && (s1_set == s2_set) ? (1 << way_s2) : {NUM_WAYS{1'b0}};
      s2_plru_fwd_q <= plru_we_s2 && (s1_set == s2_set);
    end
  end

  assign fwd3_dirty = |s3_word_q[DMASK_LSB+:LINE_MASK_W];
  assign fwd3_busy  = |(s3_word_q[FLAG_LSB+:FLAG_BITS] & BUSY_FLAGS);

  // Pseudo-LRU state per set
  iol_ram_1r1w #(
      .DEPTH(NUM_SETS),
      .WIDTH(PLRU_W)
  ) u_plru_ram (
      .clk    (clk),
      .rd_en  (take_s0),
      .rd_addr(lfn_s0[SET_BITS-1:0]),
      .rd_data(ram_plru_s1),
      .wr_en  (init_busy_q || s3_plru_we_q),
      .wr_addr(init_busy_q ? init_set_q : s3_set_q),
      .wr_data(init_busy_q ? {PLRU_W{1'b0}} : s3_plru_q)
  );

  assign plru_s1 = (s3_plru_we_q && (s3_set_q == s1_set)) ? s3_plru_q :
      ((s4_plru_we_q && (s4_set_q == s1_set)) ? s4_plru_q : ram_plru_s1);
  assign plru_s2 = s2_plru_fwd_q ? s3_plru_q : s2_plru_q;

  // Count the reload mask early
  iol_dir_popcount u_mask2_count (
      .bits (s1_mask2_q),
      .count(mask2_count_s1)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always @(posedge clk) begin
    s2_port_q        <= s1_port_q;
    s2_code_q        <= s1_code_q;
    s2_lfn_q         <= s1_lfn_q;
    s2_line_q        <= s1_line_q;
    s2_line_bit_q    <= {{(LINE_MASK_W - 1) {1'b0}}, 1'b1} << s1_line_q;
    s2_tag_q         <= s1_tag_q;
    s2_way_q         <= s1_way_q;
    s2_mask_q        <= s1_mask_q;
    s2_mask2_q       <= s1_mask2_q;
    s2_mask2_count_q <= mask2_count_s1;
    s2_flags_q       <= s1_flags_q;
    s2_drd_ok_q      <= s1_drd_ok_q;
    s2_dwr_ok_q      <= s1_dwr_ok_q;
    s2_space_ok_q    <= s1_space_ok_q;
    s2_plru_q        <= plru_s1;
  end

  // Decide the operation
  iol_dir_decide #(
      .NUM_SETS(NUM_SETS)
  ) u_decide (
      .clk             (clk),
      .rst_n           (rst_n),
      .s2_valid_q      (s2_valid_q),
      .s2_code_q       (s2_code_q),
      .s2_lfn_q        (s2_lfn_q),
      .s2_line_bit_q   (s2_line_bit_q),
      .s2_way_q        (s2_way_q),
      .s2_mask_q       (s2_mask_q),
      .s2_mask2_q      (s2_mask2_q),
      .s2_mask2_count_q(s2_mask2_count_q),
      .s2_flags_q      (s2_flags_q),
      .s2_drd_ok_q     (s2_drd_ok_q),
      .s2_dwr_ok_q     (s2_dwr_ok_q),
      .s2_space_ok_q   (s2_space_ok_q),
      .plru_s2         (plru_s2),
      .word_s2         (word_s2),
      .match_s2        (match_s2),
      .dirty_s2        (dirty_s2),
      .busy_s2         (busy_s2),
      .no_credit       (no_credit),
      .lines_full      (lines_full),
      .frames_full     (frames_full),
      .rsp_code_s2     (rsp_code_s2),
      .report_s2       (report_s2),
      .rsp_lfn_s2      (rsp_lfn_s2),
      .way_we_s2       (way_we_s2),
      .way_s2          (way_s2),
      .word_new_s2     (word_new_s2),
      .plru_we_s2      (plru_we_s2),
      .plru_touched_s2 (plru_touched_s2),
      .drd_s2          (drd_s2),
      .dwr_s2          (dwr_s2),
      .poison_s2       (poison_s2),
      .event_s2        (event_s2),
      .event_code_s2   (event_code_s2),
      .credit_take_s2  (credit_take_s2),
      .demand_fire_s2  (demand_fire_s2),
      .count_bits_s2   (count_bits_s2),
      .line_inc_s2     (line_inc_s2),
      .line_add_s2     (line_add_s2),
      .line_sub_s2     (line_sub_s2),
      .line_reload_s2  (line_reload_s2),
      .line_bound_s2   (line_bound_s2),
      .frame_up_s2     (frame_up_s2),
      .frame_down_s2   (frame_down_s2)
  );

  // Keep the miss credits and the dirty counts
  iol_dir_count #(
      .NUM_SETS    (NUM_SETS),
      .MISS_ENTRIES(MISS_ENTRIES)
  ) u_count (
      .clk             (clk),
      .rst_n           (rst_n),
      .mis_dir_credit  (mis_dir_credit),
      .credit_take_s2  (credit_take_s2),
      .no_credit       (no_credit),
      .count_bits_s2   (count_bits_s2),
      .line_inc_s2     (line_inc_s2),
      .line_add_s2     (line_add_s2),
      .line_sub_s2     (line_sub_s2),
      .line_reload_s2  (line_reload_s2),
      .mask2_count_s2  (s2_mask2_count_q),
      .line_bound_s2   (line_bound_s2),
      .frame_up_s2     (frame_up_s2),
      .frame_down_s2   (frame_down_s2),
      .reg_frame_budget(reg_frame_budget),
      .reg_line_budget (reg_line_budget),
      .lines_full      (lines_full),
      .frames_full     (frames_full),
      .dirty_frames_q  (dirty_frames_q),
      .dirty_lines_q   (dirty_lines_q)
  );

  // Register results and updates
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q   <= 1'b0;
      s3_way_we_q  <= 1'b0;
      s3_plru_we_q <= 1'b0;
      s3_drd_q     <= 1'b0;
      s3_dwr_q     <= 1'b0;
      s3_event_q   <= 1'b0;
      s3_demand_q  <= 1'b0;
      s4_way_we_q  <= 1'b0;
      s4_plru_we_q <= 1'b0;
    end else begin
      s3_valid_q   <= s2_valid_q;
      s3_way_we_q  <= way_we_s2;
      s3_plru_we_q <= plru_we_s2;
      s3_drd_q     <= drd_s2;
      s3_dwr_q     <= dwr_s2;
      s3_event_q   <= event_s2;
      s3_demand_q  <= demand_fire_s2;
      s4_way_we_q  <= s3_way_we_q;
      s4_plru_we_q <= s3_plru_we_q;
    end
  end

  always @(posedge clk) begin
    s3_port_q <= s2_port_q;
    s3_rsp_code_q <= rsp_code_s2;
    s3_tag_q <= s2_tag_q;
    s3_rsp_way_q <= report_s2 ? way_s2 : s2_way_q;
    s3_rsp_lfn_q <= rsp_lfn_s2;
    s3_rsp_vmask_q <= report_s2 ? word_new_s2[VMASK_LSB+:LINE_MASK_W] : {LINE_MASK_W{1'b0}};
    s3_rsp_dmask_q <= report_s2 ? word_new_s2[DMASK_LSB+:LINE_MASK_W] : {LINE_MASK_W{1'b0}};
    s3_rsp_flags_q <= report_s2 ? {1'b0, word_new_s2[FLAG_LSB+:FLAG_BITS]} : {WFLAG_W{1'b0}};
    s3_way_q <= way_s2;
    s3_set_q <= s2_set;
    s3_word_q <= word_new_s2;
    s3_plru_q <= plru_touched_s2;
    s3_poison_q <= poison_s2;
    s3_lfn_q <= s2_lfn_q;
    s3_line_q <= s2_line_q;
    s3_event_code_q <= event_code_s2;
    s3_event_bmask_q <= ((event_code_s2 == MEV_PART_NEW) || (event_code_s2 == MEV_PART_MERGE)) ?
        s2_mask_q : {BYTE_MASK_W{1'b0}};
    s4_way_q <= s3_way_q;
    s4_set_q <= s3_set_q;
    s4_word_q <= s3_word_q;
    s4_plru_q <= s3_plru_q;
  end

  // Responses
  assign dir_hst_rsp_valid = s3_valid_q && (s3_port_q == PORT_HST);
  assign dir_hst_rsp_code = s3_rsp_code_q;
  assign dir_hst_rsp_tag = s3_tag_q;

  assign dir_mis_rsp_valid = s3_valid_q && (s3_port_q == PORT_MIS);
  assign dir_mis_rsp_code = s3_rsp_code_q;
  assign dir_mis_rsp_way = s3_rsp_way_q;
  assign dir_mis_rsp_lfn = s3_rsp_lfn_q;
  assign dir_mis_rsp_vmask = s3_rsp_vmask_q;
  assign dir_mis_rsp_dmask = s3_rsp_dmask_q;
  assign dir_mis_rsp_flags = s3_rsp_flags_q;

  assign dir_evc_rsp_valid = s3_valid_q && (s3_port_q == PORT_EVC);
  assign dir_evc_rsp_code = s3_rsp_code_q;
  assign dir_evc_rsp_way = s3_rsp_way_q;
  assign dir_evc_rsp_lfn = s3_rsp_lfn_q;
  assign dir_evc_rsp_vmask = s3_rsp_vmask_q;
  assign dir_evc_rsp_dmask = s3_rsp_dmask_q;
  assign dir_evc_rsp_flags = s3_rsp_flags_q;

  assign dir_pgw_rsp_valid = s3_valid_q && (s3_port_q == PORT_PGW);
  assign dir_pgw_rsp_code = s3_rsp_code_q;
  assign dir_pgw_rsp_way = s3_rsp_way_q;
  assign dir_pgw_rsp_lfn = s3_rsp_lfn_q;
  assign dir_pgw_rsp_vmask = s3_rsp_vmask_q;
  assign dir_pgw_rsp_dmask = s3_rsp_dmask_q;
  assign dir_pgw_rsp_flags = s3_rsp_flags_q;

  assign dir_gc_rsp_valid = s3_valid_q && (s3_port_q == PORT_GC);
  assign dir_gc_rsp_code = s3_rsp_code_q;
  assign dir_gc_rsp_way = s3_rsp_way_q;
  assign dir_gc_rsp_lfn = s3_rsp_lfn_q;
  assign dir_gc_rsp_vmask = s3_rsp_vmask_q;
  assign dir_gc_rsp_dmask = s3_rsp_dmask_q;
  assign dir_gc_rsp_flags = s3_rsp_flags_q;

  assign dir_pwr_rsp_valid = s3_valid_q && (s3_port_q == PORT_PWR);
  assign dir_pwr_rsp_code = s3_rsp_code_q;
  assign dir_pwr_rsp_way = s3_rsp_way_q;
  assign dir_pwr_rsp_lfn = s3_rsp_lfn_q;
  assign dir_pwr_rsp_vmask = s3_rsp_vmask_q;
  assign dir_pwr_rsp_dmask = s3_rsp_dmask_q;
  assign dir_pwr_rsp_flags = s3_rsp_flags_q;

  // Miss events
  assign dir_mis_valid = s3_event_q;
  assign dir_mis_code = s3_event_code_q;
  assign dir_mis_lfn = s3_lfn_q;
  assign dir_mis_way = s3_way_q;
  assign dir_mis_line = s3_line_q;
  assign dir_mis_tag = s3_tag_q;
  assign dir_mis_bmask = s3_event_bmask_q;

  // Host hits to the DRAM port
  wire [SET_W-1:0] s3_set_wide;
  wire [SET_W-1:0] demand_set_wide;

  generate
    if (SET_BITS < SET_W) begin : g_set_pad
      assign s3_set_wide = {{(SET_W - SET_BITS) {1'b0}}, s3_set_q};
      assign demand_set_wide = {{(SET_W - SET_BITS) {1'b0}}, s3_set_q};
    end else begin : g_set_fit
      assign s3_set_wide = s3_set_q;
      assign demand_set_wide = s3_set_q;
    end
  endgenerate

  assign dir_drd_valid = s3_drd_q;
  assign dir_drd_frame = {s3_set_wide, s3_way_q};
  assign dir_drd_line = s3_line_q;
  assign dir_drd_tag = s3_tag_q[RTAG_W-1:0];
  assign dir_drd_poison = s3_poison_q;
  assign dir_dwr_valid = s3_dwr_q;
  assign dir_dwr_frame = {s3_set_wide, s3_way_q};
  assign dir_dwr_line = s3_line_q;
  assign dir_dwr_tag = s3_tag_q[WTAG_W-1:0];
  assign dir_dwr_poison = s3_poison_q;

  // Demand cleaning and counts
  assign dir_evc_demand_valid = s3_demand_q;
  assign dir_evc_demand_set = demand_set_wide;
  assign dir_dirty_frames = dirty_frames_q;
  assign dir_dirty_lines = dirty_lines_q;


endmodule
