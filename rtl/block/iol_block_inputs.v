// Block manager input queues

module iol_block_inputs (
    clk,
    rst_n,
    ready,
    // events without ready
    map_blk_vc_valid,
    map_blk_vc_block,
    map_blk_vc_count,
    map_blk_vc_idle,
    pgw_pres_valid,
    pgw_pres_pfa,
    pgw_pres_pass,
    pwr_pres_valid,
    pwr_pres_pfa,
    pwr_pres_pass,
    sch_blk_cpl_valid,
    sch_blk_cpl_tag,
    sch_blk_cpl_pass,
    gc_vic_done_valid,
    gc_vic_done_pfa,
    // requests
    pgw_alloc_valid,
    blk_pgw_alloc_ready,
    pgw_alloc_stream,
    pgw_alloc_die,
    pwr_alloc_valid,
    blk_pwr_alloc_ready,
    pwr_alloc_stream,
    pwr_alloc_die,
    gc_vic_valid,
    blk_gc_vic_ready,
    gc_vic_die,
    gc_vic_policy,
    // queue heads
    vc_valid,
    vc_data,
    vc_pop,
    vc_room,
    vc_level,
    pres_pgw_valid,
    pres_pgw_data,
    pres_pgw_pop,
    pres_pgw_room,
    pres_pwr_valid,
    pres_pwr_data,
    pres_pwr_pop,
    pres_pwr_room,
    cpl_valid,
    cpl_data,
    cpl_pop,
    cpl_room,
    vdone_valid,
    vdone_data,
    vdone_pop,
    vdone_room,
    alloc_pgw_valid,
    alloc_pgw_data,
    alloc_pgw_pop,
    alloc_pwr_valid,
    alloc_pwr_data,
    alloc_pwr_pop,
    vic_valid,
    vic_data,
    vic_pop
);

  parameter NUM_DIES = 16;
  parameter PAGES = 2048;

  `include "iol_defs.vh"
  `include "iol_nand.vh"

  localparam VC_DEPTH = 16;
  localparam VC_LEVEL_W = $clog2(VC_DEPTH + 1);
  localparam PRES_DEPTH = 16;
  localparam VC_W = BLOCK_ID_W + VCOUNT_W + 1;
  localparam PRES_W = PFA_W + 1;
  localparam CPL_W = NTAG_W + 1;
  localparam ALLOC_W = STREAM_W + DIE_W;
  localparam VIC_W = DIE_W + 1;
  localparam PAGE_IDX_W = $clog2(PAGES);
  localparam [PAGE_IDX_W-1:0] LAST_PAGE = {PAGE_IDX_W{1'b1}};
  localparam AGE_W = 6;
  localparam [AGE_W-1:0] PRES_HOLD = 6'd32;
  localparam FAIL_CNT_W = $clog2(PRES_DEPTH + 1);

  input clk;
  input rst_n;
  input ready;

  input map_blk_vc_valid;
  input [BLOCK_ID_W-1:0] map_blk_vc_block;
  input [VCOUNT_W-1:0] map_blk_vc_count;
  input map_blk_vc_idle;
  input pgw_pres_valid;
  input [PFA_W-1:0] pgw_pres_pfa;
  input pgw_pres_pass;
  input pwr_pres_valid;
  input [PFA_W-1:0] pwr_pres_pfa;
  input pwr_pres_pass;
  input sch_blk_cpl_valid;
  input [NTAG_W-1:0] sch_blk_cpl_tag;
  input sch_blk_cpl_pass;
  input gc_vic_done_valid;
  input [PFA_W-1:0] gc_vic_done_pfa;

  input pgw_alloc_valid;
  output blk_pgw_alloc_ready;
  input [STREAM_W-1:0] pgw_alloc_stream;
  input [DIE_W-1:0] pgw_alloc_die;
  input pwr_alloc_valid;
  output blk_pwr_alloc_ready;
  input [STREAM_W-1:0] pwr_alloc_stream;
  input [DIE_W-1:0] pwr_alloc_die;
  input gc_vic_valid;
  output blk_gc_vic_ready;
  input [DIE_W-1:0] gc_vic_die;
  input gc_vic_policy;

  output vc_valid;
  output [VC_W-1:0] vc_data;
  input vc_pop;
  output vc_room;
  output [VC_LEVEL_W-1:0] vc_level;
  output pres_pgw_valid;
  output [PRES_W-1:0] pres_pgw_data;
  input pres_pgw_pop;
  output pres_pgw_room;
  output pres_pwr_valid;
  output [PRES_W-1:0] pres_pwr_data;
  input pres_pwr_pop;
  output pres_pwr_room;
  output cpl_valid;
  output [CPL_W-1:0] cpl_data;
  input cpl_pop;
  output cpl_room;
  output vdone_valid;
  output [PFA_W-1:0] vdone_data;
  input vdone_pop;
  output vdone_room;
  output alloc_pgw_valid;
  output [ALLOC_W-1:0] alloc_pgw_data;
  input alloc_pgw_pop;
  output alloc_pwr_valid;
  output [ALLOC_W-1:0] alloc_pwr_data;
  input alloc_pwr_pop;
  output vic_valid;
  output [VIC_W-1:0] vic_data;
  input vic_pop;

  // Valid-count events, held off by the queue's ready
  iol_fifo #(
      .WIDTH(VC_W),
      .DEPTH(VC_DEPTH)
  ) u_vc_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(map_blk_vc_valid),
      .in_ready(vc_room),
      .in_data({map_blk_vc_block, map_blk_vc_count, map_blk_vc_idle}),
      .out_valid(vc_valid),
      .out_ready(vc_pop),
      .out_data(vc_data),
      .count(vc_level)
  );

  // Program results, which have no ready
  // Hold a result that closes or retires a block PRES_HOLD cycles and until the count queue is
  // empty. A count event issued before the page's mapping updates can trail the result, and an
  // idle count taken after the close would erase a block whose last page is still being counted.
  reg [AGE_W-1:0] tick_q;

  function closing;
    input pass;
    input [PAGE_IDX_W-1:0] page;
    begin
      closing = !pass || (page == LAST_PAGE);
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_q <= {AGE_W{1'b0}};
    end else begin
      tick_q <= tick_q + 1'b1;
    end
  end

  wire [$clog2(PRES_DEPTH+1)-1:0] unused_pres_pgw_count;
  wire pres_pgw_head_valid;
  wire [PRES_W+AGE_W-1:0] pres_pgw_head;

  iol_fifo #(
      .WIDTH(PRES_W + AGE_W),
      .DEPTH(PRES_DEPTH)
  ) u_pres_pgw_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(pgw_pres_valid),
      .in_ready(pres_pgw_room),
      .in_data({pgw_pres_pfa, pgw_pres_pass, tick_q}),
      .out_valid(pres_pgw_head_valid),
      .out_ready(pres_pgw_pop),
      .out_data(pres_pgw_head),
      .count(unused_pres_pgw_count)
  );

  wire pres_pgw_closing = closing(
      pres_pgw_head[AGE_W], pres_pgw_head[AGE_W+1+PFA_PAGE_LSB+:PAGE_IDX_W]
  );
  wire pres_pgw_settled = !vc_valid && ((tick_q - pres_pgw_head[AGE_W-1:0]) >= PRES_HOLD);

  assign pres_pgw_valid = pres_pgw_head_valid && (!pres_pgw_closing || pres_pgw_settled);
  assign pres_pgw_data  = pres_pgw_head[PRES_W+AGE_W-1:AGE_W];

  wire [$clog2(PRES_DEPTH+1)-1:0] unused_pres_pwr_count;
  wire pres_pwr_head_valid;
  wire [PRES_W+AGE_W-1:0] pres_pwr_head;

  iol_fifo #(
      .WIDTH(PRES_W + AGE_W),
      .DEPTH(PRES_DEPTH)
  ) u_pres_pwr_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(pwr_pres_valid),
      .in_ready(pres_pwr_room),
      .in_data({pwr_pres_pfa, pwr_pres_pass, tick_q}),
      .out_valid(pres_pwr_head_valid),
      .out_ready(pres_pwr_pop),
      .out_data(pres_pwr_head),
      .count(unused_pres_pwr_count)
  );

  wire pres_pwr_closing = closing(
      pres_pwr_head[AGE_W], pres_pwr_head[AGE_W+1+PFA_PAGE_LSB+:PAGE_IDX_W]
  );
  wire pres_pwr_settled = !vc_valid && ((tick_q - pres_pwr_head[AGE_W-1:0]) >= PRES_HOLD);

  assign pres_pwr_valid = pres_pwr_head_valid && (!pres_pwr_closing || pres_pwr_settled);
  assign pres_pwr_data  = pres_pwr_head[PRES_W+AGE_W-1:AGE_W];

  wire [$clog2(NUM_DIES+1)-1:0] unused_cpl_count;

  iol_fifo #(
      .WIDTH(CPL_W),
      .DEPTH(NUM_DIES)
  ) u_cpl_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(sch_blk_cpl_valid),
      .in_ready(cpl_room),
      .in_data({sch_blk_cpl_tag, sch_blk_cpl_pass}),
      .out_valid(cpl_valid),
      .out_ready(cpl_pop),
      .out_data(cpl_data),
      .count(unused_cpl_count)
  );

  wire [$clog2(NUM_DIES+1)-1:0] unused_vdone_count;

  iol_fifo #(
      .WIDTH(PFA_W),
      .DEPTH(NUM_DIES)
  ) u_vdone_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(gc_vic_done_valid),
      .in_ready(vdone_room),
      .in_data(gc_vic_done_pfa),
      .out_valid(vdone_valid),
      .out_ready(vdone_pop),
      .out_data(vdone_data),
      .count(unused_vdone_count)
  );

  // Count the failed results queued per die. An allocation for the die waits for them, because a
  // failed result is held above while the next page of its block could be asked for.
  reg [FAIL_CNT_W-1:0] pgw_fail_q[0:NUM_DIES-1];
  reg [FAIL_CNT_W-1:0] pwr_fail_q[0:NUM_DIES-1];
  wire [DIE_W-1:0] pgw_fail_in_die = pgw_pres_pfa[PFA_W-1:PFA_DIE_LSB];
  wire [DIE_W-1:0] pwr_fail_in_die = pwr_pres_pfa[PFA_W-1:PFA_DIE_LSB];
  wire [DIE_W-1:0] pgw_fail_out_die = pres_pgw_data[PRES_W-1:PRES_W-DIE_W];
  wire [DIE_W-1:0] pwr_fail_out_die = pres_pwr_data[PRES_W-1:PRES_W-DIE_W];
  wire pgw_fail_in = pgw_pres_valid && !pgw_pres_pass;
  wire pwr_fail_in = pwr_pres_valid && !pwr_pres_pass;
  wire pgw_fail_out = pres_pgw_pop && !pres_pgw_data[0];
  wire pwr_fail_out = pres_pwr_pop && !pres_pwr_data[0];
  integer fail_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (fail_index = 0; fail_index < NUM_DIES; fail_index = fail_index + 1) begin
        pgw_fail_q[fail_index] <= {FAIL_CNT_W{1'b0}};
        pwr_fail_q[fail_index] <= {FAIL_CNT_W{1'b0}};
      end
    end else begin
      for (fail_index = 0; fail_index < NUM_DIES; fail_index = fail_index + 1) begin
        case ({
          pgw_fail_in && (pgw_fail_in_die == fail_index[DIE_W-1:0]),
          pgw_fail_out && (pgw_fail_out_die == fail_index[DIE_W-1:0])
        })
          2'b10: pgw_fail_q[fail_index] <= pgw_fail_q[fail_index] + 1'b1;
          2'b01: pgw_fail_q[fail_index] <= pgw_fail_q[fail_index] - 1'b1;
          default: begin
          end
        endcase
        case ({
          pwr_fail_in && (pwr_fail_in_die == fail_index[DIE_W-1:0]),
          pwr_fail_out && (pwr_fail_out_die == fail_index[DIE_W-1:0])
        })
          2'b10: pwr_fail_q[fail_index] <= pwr_fail_q[fail_index] + 1'b1;
          2'b01: pwr_fail_q[fail_index] <= pwr_fail_q[fail_index] - 1'b1;
          default: begin
          end
        endcase
      end
    end
  end

  // Allocation and victim requests
  wire alloc_pgw_in_ready;
  wire alloc_pgw_head_valid;
  wire alloc_pwr_head_valid;

  iol_skid #(
      .WIDTH(ALLOC_W)
  ) u_alloc_pgw_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(pgw_alloc_valid && ready),
      .in_ready(alloc_pgw_in_ready),
      .in_data({pgw_alloc_stream, pgw_alloc_die}),
      .out_valid(alloc_pgw_head_valid),
      .out_ready(alloc_pgw_pop),
      .out_data(alloc_pgw_data)
  );

  assign blk_pgw_alloc_ready = alloc_pgw_in_ready && ready;
  assign alloc_pgw_valid = alloc_pgw_head_valid &&
      (pgw_fail_q[alloc_pgw_data[DIE_W-1:0]] == {FAIL_CNT_W{1'b0}});

  wire alloc_pwr_in_ready;

  iol_skid #(
      .WIDTH(ALLOC_W)
  ) u_alloc_pwr_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(pwr_alloc_valid && ready),
      .in_ready(alloc_pwr_in_ready),
      .in_data({pwr_alloc_stream, pwr_alloc_die}),
      .out_valid(alloc_pwr_head_valid),
      .out_ready(alloc_pwr_pop),
      .out_data(alloc_pwr_data)
  );

  assign blk_pwr_alloc_ready = alloc_pwr_in_ready && ready;
  assign alloc_pwr_valid = alloc_pwr_head_valid &&
      (pwr_fail_q[alloc_pwr_data[DIE_W-1:0]] == {FAIL_CNT_W{1'b0}});

  wire vic_in_ready;

  iol_skid #(
      .WIDTH(VIC_W)
  ) u_vic_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(gc_vic_valid && ready),
      .in_ready(vic_in_ready),
      .in_data({gc_vic_die, gc_vic_policy}),
      .out_valid(vic_valid),
      .out_ready(vic_pop),
      .out_data(vic_data)
  );

  assign blk_gc_vic_ready = vic_in_ready && ready;

endmodule
