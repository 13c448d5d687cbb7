// Block manager lists

module iol_block_lists (
    clk,
    rst_n,
    now,
    // link reads in stage 0
    read_en,
    read_addr,
    // list lookups
    pick_die,
    pick_list,
    pick_head,
    erase_die,
    erase_head,
    erase_nonempty,
    check_die,
    check_list,
    check_nonempty,
    // list edit in stage 1
    edit_die,
    edit_list,
    edit_blk,
    edit_remove,
    edit_insert,
    edit_pop,
    edit_head,
    // list state for the victim choice
    list_nonempty,
    list_stamp
);

  parameter NUM_DIES = 16;
  parameter BLOCKS = 2048;

  `include "iol_defs.vh"

  localparam BLK_IDX_W = $clog2(BLOCKS);
  localparam DIE_IDX_W = (NUM_DIES > 1) ? $clog2(NUM_DIES) : 1;
  localparam TBL_ADDR_W = DIE_IDX_W + BLK_IDX_W;
  localparam TBL_DEPTH = NUM_DIES * BLOCKS;
  localparam NBINS = 8;
  localparam NLISTS = NBINS + 2;
  localparam LIST_W = 4;
  localparam [LIST_W-1:0] LIST_ERASE = NBINS;
  localparam STAMP_W = 16;
  localparam NEXT_W = BLK_IDX_W + STAMP_W;

  input clk;
  input rst_n;
  input [STAMP_W-1:0] now;

  input read_en;
  input [TBL_ADDR_W-1:0] read_addr;

  input [DIE_W-1:0] pick_die;
  input [LIST_W-1:0] pick_list;
  output [BLK_IDX_W-1:0] pick_head;
  input [DIE_W-1:0] erase_die;
  output [BLK_IDX_W-1:0] erase_head;
  output erase_nonempty;
  input [DIE_W-1:0] check_die;
  input [LIST_W-1:0] check_list;
  output check_nonempty;

  input [DIE_W-1:0] edit_die;
  input [LIST_W-1:0] edit_list;
  input [BLK_IDX_W-1:0] edit_blk;
  input edit_remove;
  input edit_insert;
  input edit_pop;
  output [BLK_IDX_W-1:0] edit_head;

  output [NUM_DIES*NLISTS-1:0] list_nonempty;
  output [NUM_DIES*NLISTS*STAMP_W-1:0] list_stamp;

  // Heads, tails and the age of each head
  reg [NUM_DIES*NLISTS-1:0] nonempty_q;
  reg [BLK_IDX_W-1:0] head_q[0:NUM_DIES*NLISTS-1];
  reg [BLK_IDX_W-1:0] tail_q[0:NUM_DIES*NLISTS-1];
  reg [NUM_DIES*NLISTS*STAMP_W-1:0] stamp_q;

  assign pick_head = head_q[pick_die*NLISTS+pick_list];
  assign erase_head = head_q[erase_die*NLISTS+LIST_ERASE];
  assign erase_nonempty = nonempty_q[erase_die*NLISTS+LIST_ERASE];
  assign check_nonempty = nonempty_q[check_die*NLISTS+check_list];
  assign list_nonempty = nonempty_q;
  assign list_stamp = stamp_q;

  // Links: the next block with its insertion time, and the previous block
  wire [NEXT_W-1:0] next_ram;
  wire [BLK_IDX_W-1:0] prev_ram;
  reg next_we;
  reg [TBL_ADDR_W-1:0] next_wa;
  reg [NEXT_W-1:0] next_wd;
  reg prev_we;
  reg [TBL_ADDR_W-1:0] prev_wa;
  reg [BLK_IDX_W-1:0] prev_wd;

  iol_ram_1r1w #(
      .DEPTH(TBL_DEPTH),
      .WIDTH(NEXT_W)
  ) u_next_ram (
      .clk(clk),
      .rd_en(read_en),
      .rd_addr(read_addr),
      .rd_data(next_ram),
      .wr_en(next_we),
      .wr_addr(next_wa),
      .wr_data(next_wd)
  );

  iol_ram_1r1w #(
      .DEPTH(TBL_DEPTH),
      .WIDTH(BLK_IDX_W)
  ) u_prev_ram (
      .clk(clk),
      .rd_en(read_en),
      .rd_addr(read_addr),
      .rd_data(prev_ram),
      .wr_en(prev_we),
      .wr_addr(prev_wa),
      .wr_data(prev_wd)
  );

  // Bypass the link writes of the previous operation, which the reads of this one missed
  reg [TBL_ADDR_W-1:0] edit_addr_q;
  reg last_next_we_q;
  reg [TBL_ADDR_W-1:0] last_next_wa_q;
  reg [NEXT_W-1:0] last_next_wd_q;
  reg last_prev_we_q;
  reg [TBL_ADDR_W-1:0] last_prev_wa_q;
  reg [BLK_IDX_W-1:0] last_prev_wd_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_next_we_q <= 1'b0;
      last_prev_we_q <= 1'b0;
    end else begin
      last_next_we_q <= next_we;
      last_prev_we_q <= prev_we;
    end
  end

  always @(posedge clk) begin
    edit_addr_q    <= read_addr;
    last_next_wa_q <= next_wa;
    last_next_wd_q <= next_wd;
    last_prev_wa_q <= prev_wa;
    last_prev_wd_q <= prev_wd;
  end

  wire [NEXT_W-1:0] next_rd = (last_next_we_q && (last_next_wa_q == edit_addr_q)) ?
      last_next_wd_q : next_ram;
  wire [BLK_IDX_W-1:0] prev_rd = (last_prev_we_q && (last_prev_wa_q == edit_addr_q)) ?
      last_prev_wd_q : prev_ram;
  wire [BLK_IDX_W-1:0] next_blk = next_rd[NEXT_W-1:STAMP_W];
  wire [STAMP_W-1:0] next_stamp = next_rd[STAMP_W-1:0];

  // Edit one list in stage 1
  wire [BLK_IDX_W-1:0] sel_head = head_q[edit_die*NLISTS+edit_list];
  wire [BLK_IDX_W-1:0] sel_tail = tail_q[edit_die*NLISTS+edit_list];
  wire sel_nonempty = nonempty_q[edit_die*NLISTS+edit_list];
  wire is_head = (sel_head == edit_blk);
  wire is_tail = (sel_tail == edit_blk);
  wire [DIE_IDX_W-1:0] die_bits = edit_die[DIE_IDX_W-1:0];

  assign edit_head = sel_head;

  // Unlink from the middle, or append at the tail
  always @(*) begin
    next_we = 1'b0;
    next_wa = {die_bits, prev_rd};
    next_wd = next_rd;
    prev_we = 1'b0;
    prev_wa = {die_bits, next_blk};
    prev_wd = prev_rd;
    if (edit_remove && !is_head && !is_tail) begin
      next_we = 1'b1;
      prev_we = 1'b1;
    end
    if (edit_insert && sel_nonempty) begin
      next_we = 1'b1;
      next_wa = {die_bits, sel_tail};
      next_wd = {edit_blk, now};
      prev_we = 1'b1;
      prev_wa = {die_bits, edit_blk};
      prev_wd = sel_tail;
    end
  end

  // Move heads and tails
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nonempty_q <= {NUM_DIES * NLISTS{1'b0}};
    end else begin
      if ((edit_remove || edit_pop) && is_head && is_tail) begin
        nonempty_q[edit_die*NLISTS+edit_list] <= 1'b0;
      end
      if (edit_insert && !sel_nonempty) begin
        nonempty_q[edit_die*NLISTS+edit_list] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (edit_remove || edit_pop) begin
      if (is_head && !is_tail) begin
        head_q[edit_die*NLISTS+edit_list] <= next_blk;
        stamp_q[(edit_die*NLISTS+edit_list)*STAMP_W+:STAMP_W] <= next_stamp;
      end else if (!is_head && is_tail) begin
        tail_q[edit_die*NLISTS+edit_list] <= prev_rd;
      end
    end
    if (edit_insert) begin
      tail_q[edit_die*NLISTS+edit_list] <= edit_blk;
      if (!sel_nonempty) begin
        head_q[edit_die*NLISTS+edit_list] <= edit_blk;
        stamp_q[(edit_die*NLISTS+edit_list)*STAMP_W+:STAMP_W] <= now;
      end
    end
  end

endmodule
