// Mapping valid and reader counts

module iol_map_count (
    clk,
    rst_n,
    // count jobs
    job_valid,
    job_data,
    job_ready,
    job_count,
    // initialization
    clear_start,
    clear_done,
    // valid count events
    map_blk_vc_valid,
    map_blk_vc_block,
    map_blk_vc_count,
    map_blk_vc_idle,
    blk_map_vc_ready,
    // register query
    reg_query_block,
    map_query_vcount
);

  parameter NUM_DIES = 16;
  parameter BLOCKS = 2048;

  `include "iol_defs.vh"

  localparam BLK_IDX_W = $clog2(BLOCKS);
  localparam DIE_IDX_W = (NUM_DIES > 1) ? $clog2(NUM_DIES) : 1;
  localparam CNT_ADDR_W = DIE_IDX_W + BLK_IDX_W;
  localparam CNT_DEPTH = NUM_DIES * BLOCKS;
  localparam RCOUNT_W = 8;
  localparam CNT_WORD_W = VCOUNT_W + RCOUNT_W;
  localparam DELTA_W = 2;
  localparam SUB_W = BLOCK_ID_W + 2 * DELTA_W + 1;
  localparam JOB_W = 2 * SUB_W;
  localparam JOB_DEPTH = 8;
  localparam JOB_COUNT_W = $clog2(JOB_DEPTH + 1);
  localparam QUERY_PERIOD = 4'd8;
  localparam EVENT_W = BLOCK_ID_W + VCOUNT_W + 1;
  localparam EVENT_DEPTH = 3;
  localparam EVENT_COUNT_W = $clog2(EVENT_DEPTH + 1);
  localparam [31:0] LAST_ADDR_WIDE = CNT_DEPTH - 1;
  localparam [CNT_ADDR_W-1:0] LAST_ADDR = LAST_ADDR_WIDE[CNT_ADDR_W-1:0];

  // Delta codes
  localparam [DELTA_W-1:0] DELTA_UP = 2'd1;
  localparam [DELTA_W-1:0] DELTA_DOWN = 2'd2;

  input clk;
  input rst_n;

  input job_valid;
  input [JOB_W-1:0] job_data;
  output job_ready;
  output [JOB_COUNT_W-1:0] job_count;

  input clear_start;
  output clear_done;

  output map_blk_vc_valid;
  output [BLOCK_ID_W-1:0] map_blk_vc_block;
  output [VCOUNT_W-1:0] map_blk_vc_count;
  output map_blk_vc_idle;
  input blk_map_vc_ready;

  input [BLOCK_ID_W-1:0] reg_query_block;
  output [VCOUNT_W-1:0] map_query_vcount;

  // Job queue
  wire job_out_valid;
  wire job_out_ready;
  wire [JOB_W-1:0] job_out_data;

  iol_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(job_valid),
      .in_ready(job_ready),
      .in_data(job_data),
      .out_valid(job_out_valid),
      .out_ready(job_out_ready),
      .out_data(job_out_data),
      .count(job_count)
  );

  // Split a job into its two changes
  wire [SUB_W-1:0] sub_first = job_out_data[JOB_W-1:SUB_W];
  wire [SUB_W-1:0] sub_second = job_out_data[SUB_W-1:0];
  reg second_phase_q;

  wire first_used = sub_first[0];
  wire second_used = sub_second[0];
  wire [SUB_W-1:0] sub_c0 = (second_phase_q || !first_used) ? sub_second : sub_first;
  wire sub_valid_c0 = job_out_valid && sub_c0[0];
  wire last_sub_c0 = second_phase_q || !first_used || !second_used;

  // Step only while the event queue has room for this change and the one in stage 1. The
  // count is registered, so the block manager's ready never reaches the job queue in one cycle.
  reg [3:0] query_age_q;
  reg step_c1_q;
  wire [EVENT_COUNT_W-1:0] event_count;
  wire [EVENT_COUNT_W:0] event_load = {1'b0, event_count} + {{EVENT_COUNT_W{1'b0}}, step_c1_q};
  wire event_room_c0 = (event_load < EVENT_DEPTH);
  wire query_slot_c0 = !sub_valid_c0 || (query_age_q == QUERY_PERIOD);
  wire step_c0 = sub_valid_c0 && !query_slot_c0 && event_room_c0;

  assign job_out_ready = job_out_valid && (!sub_valid_c0 || (step_c0 && last_sub_c0));

  // Clear sequencer
  reg clearing_q;
  reg clear_done_q;
  reg [CNT_ADDR_W-1:0] clear_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clearing_q   <= 1'b0;
      clear_done_q <= 1'b0;
      clear_addr_q <= {CNT_ADDR_W{1'b0}};
    end else if (clear_start && !clearing_q && !clear_done_q) begin
      clearing_q   <= 1'b1;
      clear_addr_q <= {CNT_ADDR_W{1'b0}};
    end else if (clearing_q) begin
      clear_addr_q <= clear_addr_q + 1'b1;
      if (clear_addr_q == LAST_ADDR) begin
        clearing_q   <= 1'b0;
        clear_done_q <= 1'b1;
      end
    end
  end

  assign clear_done = clear_done_q;

  // Sequence the two changes of a job and the query slots
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_phase_q <= 1'b0;
      query_age_q <= 4'd0;
    end else begin
      if (step_c0) begin
        second_phase_q <= !last_sub_c0;
      end
      if (query_slot_c0) begin
        query_age_q <= 4'd0;
      end else begin
        query_age_q <= query_age_q + 1'b1;
      end
    end
  end

  // Unpack the change in stage 0
  wire [BLOCK_ID_W-1:0] block_c0 = sub_c0[SUB_W-1:SUB_W-BLOCK_ID_W];
  wire [DELTA_W-1:0] vdelta_c0 = sub_c0[2*DELTA_W:DELTA_W+1];
  wire [DELTA_W-1:0] rdelta_c0 = sub_c0[DELTA_W:1];

  function [CNT_ADDR_W-1:0] count_addr;
    input [BLOCK_ID_W-1:0] block;
    begin
      count_addr = {block[BLK_W+DIE_IDX_W-1:BLK_W], block[BLK_IDX_W-1:0]};
    end
  endfunction

  wire [CNT_ADDR_W-1:0] query_addr = count_addr(reg_query_block);
  wire [CNT_ADDR_W-1:0] rd_addr_c0 = step_c0 ? count_addr(block_c0) : query_addr;
  wire rd_en_c0 = !clearing_q;

  // Stage 1 registers
  reg query_c1_q;
  reg [CNT_ADDR_W-1:0] addr_c1_q;
  reg [DELTA_W-1:0] vdelta_c1_q;
  reg [DELTA_W-1:0] rdelta_c1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_c1_q  <= 1'b0;
      query_c1_q <= 1'b0;
    end else begin
      step_c1_q  <= step_c0 && !clearing_q;
      query_c1_q <= rd_en_c0 && !step_c0;
    end
  end

  always @(posedge clk) begin
    addr_c1_q   <= rd_addr_c0;
    vdelta_c1_q <= vdelta_c0;
    rdelta_c1_q <= rdelta_c0;
  end

  // Count storage
  wire [CNT_WORD_W-1:0] rd_data_c1;
  wire wr_en_c1;
  wire [CNT_ADDR_W-1:0] wr_addr_c1;
  wire [CNT_WORD_W-1:0] wr_data_c1;

  iol_ram_1r1w #(
      .DEPTH(CNT_DEPTH),
      .WIDTH(CNT_WORD_W)
  ) u_count_ram (
      .clk(clk),
      .rd_en(rd_en_c0),
      .rd_addr(rd_addr_c0),
      .rd_data(rd_data_c1),
      .wr_en(wr_en_c1),
      .wr_addr(wr_addr_c1),
      .wr_data(wr_data_c1)
  );

  // Bypass the previous write, which the read did not see
  reg last_wr_q;
  reg [CNT_ADDR_W-1:0] last_addr_q;
  reg [CNT_WORD_W-1:0] last_data_q;

  wire bypass_c1 = last_wr_q && (last_addr_q == addr_c1_q);
  wire [CNT_WORD_W-1:0] word_c1 = bypass_c1 ? last_data_q : rd_data_c1;
  wire [VCOUNT_W-1:0] vcount_c1 = word_c1[VCOUNT_W-1:0];
  wire [RCOUNT_W-1:0] rcount_c1 = word_c1[CNT_WORD_W-1:VCOUNT_W];

  // Apply the change
  reg [VCOUNT_W-1:0] vcount_new_c1;
  reg [RCOUNT_W-1:0] rcount_new_c1;

  always @(*) begin
    case (vdelta_c1_q)
      DELTA_UP: vcount_new_c1 = vcount_c1 + 1'b1;
      DELTA_DOWN: vcount_new_c1 = vcount_c1 - 1'b1;
      default: vcount_new_c1 = vcount_c1;
    endcase
    case (rdelta_c1_q)
      DELTA_UP: rcount_new_c1 = rcount_c1 + 1'b1;
      DELTA_DOWN: rcount_new_c1 = rcount_c1 - 1'b1;
      default: rcount_new_c1 = rcount_c1;
    endcase
  end

  assign wr_en_c1   = clearing_q || step_c1_q;
  assign wr_addr_c1 = clearing_q ? clear_addr_q : addr_c1_q;
  assign wr_data_c1 = clearing_q ? {CNT_WORD_W{1'b0}} : {rcount_new_c1, vcount_new_c1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_wr_q <= 1'b0;
    end else begin
      last_wr_q <= wr_en_c1;
    end
  end

  always @(posedge clk) begin
    last_addr_q <= wr_addr_c1;
    last_data_q <= wr_data_c1;
  end

  // Queue the new counts for the block manager, which can hold them off
  wire event_push = step_c1_q && !clearing_q;
  wire unused_event_ready;
  wire [BLOCK_ID_W-1:0] event_block = {
    {(DIE_W - DIE_IDX_W) {1'b0}},
    addr_c1_q[CNT_ADDR_W-1:BLK_IDX_W],
    {(BLK_W - BLK_IDX_W) {1'b0}},
    addr_c1_q[BLK_IDX_W-1:0]
  };
  wire event_idle = (vcount_new_c1 == {VCOUNT_W{1'b0}}) && (rcount_new_c1 == {RCOUNT_W{1'b0}});
  wire [EVENT_W-1:0] event_out;

  iol_fifo #(
      .WIDTH(EVENT_W),
      .DEPTH(EVENT_DEPTH)
  ) u_event_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(event_push),
      .in_ready(unused_event_ready),
      .in_data({event_block, vcount_new_c1, event_idle}),
      .out_valid(map_blk_vc_valid),
      .out_ready(blk_map_vc_ready),
      .out_data(event_out),
      .count(event_count)
  );

  assign map_blk_vc_block = event_out[EVENT_W-1:VCOUNT_W+1];
  assign map_blk_vc_count = event_out[VCOUNT_W:1];
  assign map_blk_vc_idle  = event_out[0];

  // Read the register query
  reg [VCOUNT_W-1:0] query_vcount_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      query_vcount_q <= {VCOUNT_W{1'b0}};
    end else if (!clear_done_q) begin
      // Every count reads zero until the clear is done, because the RAM still holds the old counts
      query_vcount_q <= {VCOUNT_W{1'b0}};
    end else if (query_c1_q) begin
      query_vcount_q <= vcount_c1;
    end
  end

  assign map_query_vcount = query_vcount_q;

endmodule
