// Miss event front end

module iol_miss_events (
    clk,
    rst_n,
    // miss events
    dir_mis_valid,
    dir_mis_code,
    dir_mis_lfn,
    dir_mis_way,
    dir_mis_line,
    dir_mis_tag,
    dir_mis_bmask,
    mis_dir_space,
    // entry table view
    ent_open_vec,
    ent_free_vec,
    ent_lfn,
    s1_lmask,
    // entries opened
    s0_open,
    s0_free_id,
    s0_lfn,
    s0_way,
    // read-arounds
    aro_free_valid,
    aro_open,
    arq_lfn,
    arq_line,
    arq_rtag,
    // waiters and byte masks
    s1_wait,
    s1_orphan,
    s1_id_q,
    s1_rtag_q,
    s2_part_q,
    s2_addr_q,
    s2_valid_q,
    ev_inflight,
    // byte-mask RAM read port
    fill_bm_req,
    fill_bm_grant,
    fill_bm_addr,
    bm_rd_data
);

  parameter MISS_ENTRIES = 32;

  `include "iol_defs.vh"

  localparam EID_W = $clog2(MISS_ENTRIES);
  localparam BM_DEPTH = MISS_ENTRIES * LINES_PER_FRAME;
  localparam BM_ADDR_W = EID_W + LINE_W;
  localparam INFLIGHT_W = 5;

  // Event queue
  localparam EVQ_DEPTH = 8;
  localparam EVQ_CNT_W = 4;
  localparam EVQ_SPACE = 5;
  localparam EV_W = MEV_W + LFN_W + WAY_W + LINE_W + TAG_W + BYTE_MASK_W;
  localparam AR_W = LFN_W + LINE_W + RTAG_W;

  input clk;
  input rst_n;

  input dir_mis_valid;
  input [MEV_W-1:0] dir_mis_code;
  input [LFN_W-1:0] dir_mis_lfn;
  input [WAY_W-1:0] dir_mis_way;
  input [LINE_W-1:0] dir_mis_line;
  input [TAG_W-1:0] dir_mis_tag;
  input [BYTE_MASK_W-1:0] dir_mis_bmask;
  output mis_dir_space;

  input [MISS_ENTRIES-1:0] ent_open_vec;
  input [MISS_ENTRIES-1:0] ent_free_vec;
  input [MISS_ENTRIES*LFN_W-1:0] ent_lfn;
  input [LINE_MASK_W-1:0] s1_lmask;

  output s0_open;
  output [EID_W-1:0] s0_free_id;
  output [LFN_W-1:0] s0_lfn;
  output [WAY_W-1:0] s0_way;

  input aro_free_valid;
  output aro_open;
  output [LFN_W-1:0] arq_lfn;
  output [LINE_W-1:0] arq_line;
  output [RTAG_W-1:0] arq_rtag;

  output s1_wait;
  output s1_orphan;
  output [EID_W-1:0] s1_id_q;
  output [RTAG_W-1:0] s1_rtag_q;
  output s2_part_q;
  output [BM_ADDR_W-1:0] s2_addr_q;
  output s2_valid_q;
  output [INFLIGHT_W-1:0] ev_inflight;

  input fill_bm_req;
  output fill_bm_grant;
  input [BM_ADDR_W-1:0] fill_bm_addr;
  output [BYTE_MASK_W-1:0] bm_rd_data;

  // Find the lowest set bit of an entry vector
  function [EID_W-1:0] lowest_entry;
    input [MISS_ENTRIES-1:0] vec;
    integer i;
    begin
      lowest_entry = {EID_W{1'b0}};
      for (i = MISS_ENTRIES - 1; i >= 0; i = i - 1) begin
        if (vec[i]) begin
          lowest_entry = i[EID_W-1:0];
        end
      end
    end
  endfunction

  // Queue read-arounds apart, so a full read-around table never holds up
  // the entry events that a fill drain waits for.
  wire                    ev_around = dir_mis_code == MEV_READ_AROUND;
  wire                    evq_in_ready;
  wire                    evq_valid;
  wire    [     EV_W-1:0] evq_data;
  wire    [EVQ_CNT_W-1:0] evq_count;
  wire                    evq_pop;
  wire                    arq_in_ready;
  wire                    arq_valid;
  wire    [     AR_W-1:0] arq_data;
  wire    [EVQ_CNT_W-1:0] arq_count;
  wire                    arq_pop;
  reg                     evq_space_q;
  integer                 e;
  reg                     init_q;

  iol_fifo #(
      .WIDTH(EV_W),
      .DEPTH(EVQ_DEPTH)
  ) u_event_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(dir_mis_valid && !ev_around),
      .in_ready(evq_in_ready),
      .in_data({dir_mis_code, dir_mis_lfn, dir_mis_way, dir_mis_line, dir_mis_tag, dir_mis_bmask}),
      .out_valid(evq_valid),
      .out_ready(evq_pop),
      .out_data(evq_data),
      .count(evq_count)
  );

  iol_fifo #(
      .WIDTH(AR_W),
      .DEPTH(EVQ_DEPTH)
  ) u_around_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dir_mis_valid && ev_around),
      .in_ready (arq_in_ready),
      .in_data  ({dir_mis_lfn, dir_mis_line, dir_mis_tag[RTAG_W-1:0]}),
      .out_valid(arq_valid),
      .out_ready(arq_pop),
      .out_data (arq_data),
      .count    (arq_count)
  );

  wire [EVQ_CNT_W-1:0] evq_taken = evq_count + {{(EVQ_CNT_W - 1) {1'b0}}, dir_mis_valid};
  wire [EVQ_CNT_W-1:0] arq_taken = arq_count + {{(EVQ_CNT_W - 1) {1'b0}}, dir_mis_valid};

  // Report space one cycle late, so count the event arriving now
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q      <= 1'b0;
      evq_space_q <= 1'b0;
    end else begin
      init_q <= 1'b1;
      evq_space_q <= init_q && (EVQ_DEPTH - evq_taken >= EVQ_SPACE) &&
          (EVQ_DEPTH - arq_taken >= EVQ_SPACE);
    end
  end

  // Stage 0: match the frame, open entries
  wire [       MEV_W-1:0] s0_code;
  wire [       LFN_W-1:0] s0_lfn;
  wire [       WAY_W-1:0] s0_way;
  wire [      LINE_W-1:0] s0_line;
  wire [       TAG_W-1:0] s0_tag;
  wire [ BYTE_MASK_W-1:0] s0_bmask;
  reg  [MISS_ENTRIES-1:0] s0_match;

  assign {s0_code, s0_lfn, s0_way, s0_line, s0_tag, s0_bmask} = evq_data;

  always @(*) begin
    for (e = 0; e < MISS_ENTRIES; e = e + 1) begin
      s0_match[e] = ent_open_vec[e] && ent_lfn[e*LFN_W+:LFN_W] == s0_lfn;
    end
  end

  wire             s0_new = s0_code == MEV_READ_NEW || s0_code == MEV_PART_NEW;
  wire             s0_hit = |s0_match;
  wire [EID_W-1:0] s0_hit_id = lowest_entry(s0_match);
  wire [EID_W-1:0] s0_free_id = lowest_entry(ent_free_vec);
  wire             s0_open = evq_pop && s0_new && (|ent_free_vec);

  // Entry events never stall
  assign evq_pop = evq_valid;

  // Read-arounds take a free slot
  assign {arq_lfn, arq_line, arq_rtag} = arq_data;
  assign aro_open = arq_valid && aro_free_valid;
  assign arq_pop = aro_open;

  // Stage 1: record waiters, read the byte mask
  reg                   s1_valid_q;
  reg [      MEV_W-1:0] s1_code_q;
  reg [      EID_W-1:0] s1_id_q;
  reg                   s1_hit_q;
  reg [     LINE_W-1:0] s1_line_q;
  reg [     RTAG_W-1:0] s1_rtag_q;
  reg [BYTE_MASK_W-1:0] s1_bmask_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= evq_pop;
    end
  end

  always @(posedge clk) begin
    if (evq_pop) begin
      s1_code_q  <= s0_code;
      s1_id_q    <= s0_new ? s0_free_id : s0_hit_id;
      s1_hit_q   <= s0_new ? (|ent_free_vec) : s0_hit;
      s1_line_q  <= s0_line;
      s1_rtag_q  <= s0_tag[RTAG_W-1:0];
      s1_bmask_q <= s0_bmask;
    end
  end

  wire                 s1_wait = s1_valid_q && s1_hit_q &&
      (s1_code_q == MEV_READ_NEW || s1_code_q == MEV_READ_WAIT);
  wire s1_orphan = s1_valid_q && !s1_hit_q && s1_code_q == MEV_READ_WAIT;
  wire                 s1_part = s1_valid_q && s1_hit_q && (|s1_bmask_q) &&
      (s1_code_q == MEV_PART_NEW || s1_code_q == MEV_PART_MERGE);
  wire [BM_ADDR_W-1:0] s1_bm_addr = {s1_id_q, s1_line_q};

  // Stage 2: merge and write the byte mask
  reg s2_valid_q;
  reg s2_part_q;
  reg [BM_ADDR_W-1:0] s2_addr_q;
  reg [BYTE_MASK_W-1:0] s2_bmask_q;
  reg s2_lm_q;
  reg s2_bypass_q;
  reg [BYTE_MASK_W-1:0] s3_wdata_q;

  wire [BYTE_MASK_W-1:0] s2_old = s2_bypass_q ? s3_wdata_q :
      (s2_lm_q ? bm_rd_data : {BYTE_MASK_W{1'b0}});
  wire [BYTE_MASK_W-1:0] s2_wdata = s2_old | s2_bmask_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_part_q  <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_part_q  <= s1_part;
    end
  end

  always @(posedge clk) begin
    if (s1_valid_q) begin
      s2_addr_q   <= s1_bm_addr;
      s2_bmask_q  <= s1_bmask_q;
      s2_lm_q     <= s1_lmask[s1_line_q];
      s2_bypass_q <= s2_part_q && s2_addr_q == s1_bm_addr;
    end
    if (s2_part_q) begin
      s3_wdata_q <= s2_wdata;
    end
  end

  // Byte-mask RAM, events first
  assign fill_bm_grant = !s1_part;

  iol_ram_1r1w #(
      .DEPTH(BM_DEPTH),
      .WIDTH(BYTE_MASK_W)
  ) u_byte_mask (
      .clk    (clk),
      .rd_en  (s1_part || fill_bm_req),
      .rd_addr(s1_part ? s1_bm_addr : fill_bm_addr),
      .rd_data(bm_rd_data),
      .wr_en  (s2_part_q),
      .wr_addr(s2_addr_q),
      .wr_data(s2_wdata)
  );

  // Events still to be applied, for the fill drain
  assign ev_inflight = {1'b0, evq_count} + {4'b0000, dir_mis_valid && !ev_around} +
      {4'b0000, s1_valid_q} + {4'b0000, s2_valid_q};

  assign mis_dir_space = evq_space_q;

  // Read tags fit in the low bits of the event tag
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_tag = &{1'b0, s0_tag[TAG_W-1:RTAG_W], evq_in_ready, arq_in_ready};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
