// Block manager erase-count extremes

module iol_block_wear (
    clk,
    rst_n,
    // settings
    reg_wear_delta,
    reg_wear_enable,
    // table initialization
    init_busy,
    init_addr,
    // block changes from stage 1
    event_die,
    event_blk,
    event_count,
    event_push,
    event_pop,
    event_enter,
    event_leave,
    // free-pool rule
    worn_die,
    worn_count,
    worn,
    // forced victims
    cold_die,
    cold_blk,
    wear_need
);

  parameter NUM_DIES = 16;
  parameter BLOCKS = 2048;
  parameter ECOUNT_W = 16;

  `include "iol_defs.vh"

  localparam BLK_IDX_W = $clog2(BLOCKS);
  localparam DIE_IDX_W = (NUM_DIES > 1) ? $clog2(NUM_DIES) : 1;
  localparam TBL_ADDR_W = DIE_IDX_W + BLK_IDX_W;
  localparam TBL_DEPTH = NUM_DIES * BLOCKS;
  localparam DELTA_W = 16;
  localparam CMP_W = DELTA_W + 1;
  localparam PTR_W = BLK_IDX_W + 1;
  localparam [31:0] BLOCKS_WIDE = BLOCKS;
  localparam [PTR_W-1:0] PTR_END = BLOCKS_WIDE[PTR_W-1:0];
  localparam [BLK_IDX_W-1:0] LAST_BLK = {BLK_IDX_W{1'b1}};
  localparam [31:0] LAST_DIE_WIDE = NUM_DIES - 1;
  localparam [DIE_W-1:0] LAST_DIE = LAST_DIE_WIDE[DIE_W-1:0];

  // Shadow word: free, closed in a bin, erase count
  localparam SW_W = ECOUNT_W + 2;
  localparam SW_FREE_BIT = ECOUNT_W + 1;
  localparam SW_CLOSED_BIT = ECOUNT_W;

  input clk;
  input rst_n;

  input [DELTA_W-1:0] reg_wear_delta;
  input reg_wear_enable;

  input init_busy;
  input [TBL_ADDR_W-1:0] init_addr;

  input [DIE_W-1:0] event_die;
  input [BLK_IDX_W-1:0] event_blk;
  input [ECOUNT_W-1:0] event_count;
  input event_push;
  input event_pop;
  input event_enter;
  input event_leave;

  input [DIE_W-1:0] worn_die;
  input [ECOUNT_W-1:0] worn_count;
  output worn;

  input [DIE_W-1:0] cold_die;
  output [BLK_IDX_W-1:0] cold_blk;
  output [NUM_DIES-1:0] wear_need;

  // Register the block changes, which arrive late in stage 1
  reg ev_push_q;
  reg ev_pop_q;
  reg ev_enter_q;
  reg ev_leave_q;
  reg [DIE_W-1:0] ev_die_q;
  reg [BLK_IDX_W-1:0] ev_blk_q;
  reg [ECOUNT_W-1:0] ev_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_push_q  <= 1'b0;
      ev_pop_q   <= 1'b0;
      ev_enter_q <= 1'b0;
      ev_leave_q <= 1'b0;
    end else begin
      ev_push_q  <= event_push;
      ev_pop_q   <= event_pop;
      ev_enter_q <= event_enter;
      ev_leave_q <= event_leave;
    end
  end

  always @(posedge clk) begin
    ev_die_q   <= event_die;
    ev_blk_q   <= event_blk;
    ev_count_q <= event_count;
  end

  wire ev_any = ev_push_q || ev_pop_q || ev_enter_q || ev_leave_q;

  // Keep a shadow of every block for the walker
  wire shadow_we = init_busy || ev_any;
  wire [TBL_ADDR_W-1:0] shadow_wa = init_busy ? init_addr : {ev_die_q[DIE_IDX_W-1:0], ev_blk_q};
  wire [SW_W-1:0] shadow_wd = init_busy ? {SW_W{1'b0}} : {ev_push_q, ev_enter_q, ev_count_q};

  reg walk_active_q;
  reg [DIE_W-1:0] walk_die_q;
  reg [PTR_W-1:0] walk_ptr_q;
  wire walk_issue = walk_active_q && (walk_ptr_q != PTR_END);
  wire [TBL_ADDR_W-1:0] walk_addr = {walk_die_q[DIE_IDX_W-1:0], walk_ptr_q[BLK_IDX_W-1:0]};
  wire [SW_W-1:0] shadow_rd;

  iol_ram_1r1w #(
      .DEPTH(TBL_DEPTH),
      .WIDTH(SW_W)
  ) u_shadow_ram (
      .clk(clk),
      .rd_en(walk_issue),
      .rd_addr(walk_addr),
      .rd_data(shadow_rd),
      .wr_en(shadow_we),
      .wr_addr(shadow_wa),
      .wr_data(shadow_wd)
  );

  // Bypass a write to the block read in the same cycle
  reg read_valid_q;
  reg [BLK_IDX_W-1:0] read_blk_q;
  reg bypass_q;
  reg [SW_W-1:0] bypass_word_q;

  always @(posedge clk) begin
    read_blk_q <= walk_ptr_q[BLK_IDX_W-1:0];
    bypass_word_q <= shadow_wd;
  end

  wire [SW_W-1:0] read_word = bypass_q ? bypass_word_q : shadow_rd;

  // Register the word before it is folded, to keep the RAM output off the extremes. A write to
  // the block in this register replaces its word, because the fold also takes that write as an
  // event of a block already read.
  reg fold_valid_q;
  reg [BLK_IDX_W-1:0] fold_blk_q;
  reg [SW_W-1:0] fold_word_q;
  wire fold_hit = shadow_we && (shadow_wa == {walk_die_q[DIE_IDX_W-1:0], read_blk_q});

  always @(posedge clk) begin
    fold_blk_q <= read_blk_q;
    fold_word_q <= fold_hit ? shadow_wd : read_word;
  end

  wire [ECOUNT_W-1:0] fold_count = fold_word_q[ECOUNT_W-1:0];

  // Per-die extremes and whether a departure made them stale
  reg [NUM_DIES-1:0] free_valid_q;
  reg [NUM_DIES-1:0] free_stale_q;
  reg [ECOUNT_W-1:0] free_min_q[0:NUM_DIES-1];
  reg [ECOUNT_W-1:0] free_max_q[0:NUM_DIES-1];
  reg [NUM_DIES-1:0] closed_valid_q;
  reg [NUM_DIES-1:0] closed_stale_q;
  reg [ECOUNT_W-1:0] closed_min_q[0:NUM_DIES-1];
  reg [BLK_IDX_W-1:0] closed_blk_q[0:NUM_DIES-1];

  // Extremes of the die being walked
  reg run_free_valid_q;
  reg [ECOUNT_W-1:0] run_free_min_q;
  reg [ECOUNT_W-1:0] run_free_max_q;
  reg run_closed_valid_q;
  reg [ECOUNT_W-1:0] run_closed_min_q;
  reg [BLK_IDX_W-1:0] run_closed_blk_q;

  // Fold the word read, then a change to a block already read
  reg next_free_valid;
  reg [ECOUNT_W-1:0] next_free_min;
  reg [ECOUNT_W-1:0] next_free_max;
  reg next_closed_valid;
  reg [ECOUNT_W-1:0] next_closed_min;
  reg [BLK_IDX_W-1:0] next_closed_blk;
  reg restart;
  wire event_passed = walk_active_q && (ev_die_q == walk_die_q) &&
      ({1'b0, ev_blk_q} < walk_ptr_q);

  always @(*) begin
    next_free_valid = run_free_valid_q;
    next_free_min = run_free_min_q;
    next_free_max = run_free_max_q;
    next_closed_valid = run_closed_valid_q;
    next_closed_min = run_closed_min_q;
    next_closed_blk = run_closed_blk_q;
    restart = 1'b0;

    if (fold_valid_q && fold_word_q[SW_FREE_BIT]) begin
      if (!next_free_valid || (fold_count < next_free_min)) begin
        next_free_min = fold_count;
      end
      if (!next_free_valid || (fold_count > next_free_max)) begin
        next_free_max = fold_count;
      end
      next_free_valid = 1'b1;
    end
    if (fold_valid_q && fold_word_q[SW_CLOSED_BIT]) begin
      if (!next_closed_valid || (fold_count < next_closed_min)) begin
        next_closed_min = fold_count;
        next_closed_blk = fold_blk_q;
      end
      next_closed_valid = 1'b1;
    end

    if (event_passed && ev_push_q) begin
      if (!next_free_valid || (ev_count_q < next_free_min)) begin
        next_free_min = ev_count_q;
      end
      if (!next_free_valid || (ev_count_q > next_free_max)) begin
        next_free_max = ev_count_q;
      end
      next_free_valid = 1'b1;
    end
    if (event_passed && ev_enter_q) begin
      if (!next_closed_valid || (ev_count_q < next_closed_min)) begin
        next_closed_min = ev_count_q;
        next_closed_blk = ev_blk_q;
      end
      next_closed_valid = 1'b1;
    end

    // A departure that may take an extreme away starts the walk again
    if (event_passed && ev_pop_q && next_free_valid &&
        ((ev_count_q == next_free_min) || (ev_count_q == next_free_max))) begin
      restart = 1'b1;
    end
    if (event_passed && ev_leave_q && next_closed_valid && (ev_blk_q == next_closed_blk)) begin
      restart = 1'b1;
    end
  end

  wire [NUM_DIES-1:0] die_stale = free_stale_q | closed_stale_q;
  wire walk_start = !walk_active_q && die_stale[walk_die_q];
  wire publish = walk_active_q && fold_valid_q && (fold_blk_q == LAST_BLK) && !restart;
  wire [DIE_W-1:0] walk_next_die = (walk_die_q == LAST_DIE) ? {DIE_W{1'b0}} : walk_die_q + 1'b1;

  // Walk one stale die at a time, one block per cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b0;
      walk_die_q <= {DIE_W{1'b0}};
      walk_ptr_q <= {PTR_W{1'b0}};
      read_valid_q <= 1'b0;
      fold_valid_q <= 1'b0;
      bypass_q <= 1'b0;
      run_free_valid_q <= 1'b0;
      run_closed_valid_q <= 1'b0;
    end else begin
      read_valid_q <= walk_issue && !restart;
      fold_valid_q <= read_valid_q && !restart;
      bypass_q <= walk_issue && shadow_we && (shadow_wa == walk_addr);
      if (!walk_active_q) begin
        walk_ptr_q <= {PTR_W{1'b0}};
        run_free_valid_q <= 1'b0;
        run_closed_valid_q <= 1'b0;
        if (walk_start) begin
          walk_active_q <= 1'b1;
        end else begin
          walk_die_q <= walk_next_die;
        end
      end else if (restart) begin
        walk_ptr_q <= {PTR_W{1'b0}};
        run_free_valid_q <= 1'b0;
        run_closed_valid_q <= 1'b0;
      end else begin
        run_free_valid_q <= next_free_valid;
        run_closed_valid_q <= next_closed_valid;
        if (walk_issue) begin
          walk_ptr_q <= walk_ptr_q + 1'b1;
        end
        if (publish) begin
          walk_active_q <= 1'b0;
          walk_die_q <= walk_next_die;
        end
      end
    end
  end

  always @(posedge clk) begin
    run_free_min_q <= next_free_min;
    run_free_max_q <= next_free_max;
    run_closed_min_q <= next_closed_min;
    run_closed_blk_q <= next_closed_blk;
  end

  // Update the extremes of the die that changed, or publish a finished walk
  integer die_index;
  wire [ECOUNT_W-1:0] ev_free_min = free_min_q[ev_die_q];
  wire [ECOUNT_W-1:0] ev_free_max = free_max_q[ev_die_q];
  wire ev_free_valid = free_valid_q[ev_die_q];
  wire ev_closed_valid = closed_valid_q[ev_die_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q <= {NUM_DIES{1'b0}};
      free_stale_q <= {NUM_DIES{1'b0}};
      closed_valid_q <= {NUM_DIES{1'b0}};
      closed_stale_q <= {NUM_DIES{1'b0}};
      for (die_index = 0; die_index < NUM_DIES; die_index = die_index + 1) begin
        free_min_q[die_index]   <= {ECOUNT_W{1'b0}};
        free_max_q[die_index]   <= {ECOUNT_W{1'b0}};
        closed_min_q[die_index] <= {ECOUNT_W{1'b0}};
        closed_blk_q[die_index] <= {BLK_IDX_W{1'b0}};
      end
    end else begin
      if (ev_push_q) begin
        free_valid_q[ev_die_q] <= 1'b1;
        if (!ev_free_valid || (ev_count_q < ev_free_min)) begin
          free_min_q[ev_die_q] <= ev_count_q;
        end
        if (!ev_free_valid || (ev_count_q > ev_free_max)) begin
          free_max_q[ev_die_q] <= ev_count_q;
        end
      end
      if (ev_pop_q && ev_free_valid && ((ev_count_q == ev_free_min) || (ev_count_q == ev_free_max))) begin
        free_stale_q[ev_die_q] <= 1'b1;
      end
      if (ev_enter_q) begin
        closed_valid_q[ev_die_q] <= 1'b1;
        if (!ev_closed_valid || (ev_count_q < closed_min_q[ev_die_q])) begin
          closed_min_q[ev_die_q] <= ev_count_q;
          closed_blk_q[ev_die_q] <= ev_blk_q;
        end
      end
      if (ev_leave_q && ev_closed_valid && (ev_blk_q == closed_blk_q[ev_die_q])) begin
        closed_stale_q[ev_die_q] <= 1'b1;
      end
      if (publish) begin
        free_valid_q[walk_die_q] <= next_free_valid;
        free_stale_q[walk_die_q] <= 1'b0;
        free_min_q[walk_die_q] <= next_free_min;
        free_max_q[walk_die_q] <= next_free_max;
        closed_valid_q[walk_die_q] <= next_closed_valid;
        closed_stale_q[walk_die_q] <= 1'b0;
        closed_min_q[walk_die_q] <= next_closed_min;
        closed_blk_q[walk_die_q] <= next_closed_blk;
      end
    end
  end

  // Compare counts with the delta at a common width
  function [CMP_W-1:0] widen;
    input [ECOUNT_W-1:0] count;
    begin
      widen = {{(CMP_W - ECOUNT_W) {1'b0}}, count};
    end
  endfunction

  wire [CMP_W-1:0] delta_wide = {1'b0, reg_wear_delta};

  // Force a victim only from exact extremes
  reg [NUM_DIES-1:0] need_q;
  integer need_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      need_q <= {NUM_DIES{1'b0}};
    end else begin
      for (need_index = 0; need_index < NUM_DIES; need_index = need_index + 1) begin
        need_q[need_index] <= reg_wear_enable && free_valid_q[need_index] &&
            closed_valid_q[need_index] && !die_stale[need_index] &&
            (widen(free_max_q[need_index]) > (widen(closed_min_q[need_index]) + delta_wide));
      end
    end
  end

  assign wear_need = need_q;
  assign cold_blk = closed_blk_q[cold_die];

  // Keep each die's free minimum plus the delta in a register, written with the minimum, so that
  // stage 1 compares without an adder between the die select and the pool decision. A published
  // walk reaches it a cycle late, because the walker's fold already fills the cycle. The stale
  // minimum it replaces is never above the published one, so the pool rule errs toward holding
  // blocks back for that cycle.
  reg [CMP_W-1:0] free_limit_q[0:NUM_DIES-1];
  integer limit_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (limit_index = 0; limit_index < NUM_DIES; limit_index = limit_index + 1) begin
        free_limit_q[limit_index] <= {CMP_W{1'b0}};
      end
    end else begin
      for (limit_index = 0; limit_index < NUM_DIES; limit_index = limit_index + 1) begin
        if (ev_push_q && (ev_die_q == limit_index[DIE_W-1:0]) &&
            (!ev_free_valid || (ev_count_q < ev_free_min))) begin
          free_limit_q[limit_index] <= widen(ev_count_q) + delta_wide;
        end else begin
          free_limit_q[limit_index] <= widen(free_min_q[limit_index]) + delta_wide;
        end
      end
    end
  end

  // A stale minimum is low, so the rule errs toward keeping blocks back
  assign worn = free_valid_q[worn_die] && (widen(worn_count) > free_limit_q[worn_die]);

endmodule
