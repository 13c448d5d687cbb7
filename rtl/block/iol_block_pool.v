// Block manager free pools

module iol_block_pool (
    clk,
    rst_n,
    // watermarks
    reg_gc_low,
    reg_gc_high,
    reg_gc_reserve,
    // pool read in stage 0
    read_en,
    read_die,
    // pool change in stage 1
    die,
    pop,
    push,
    push_entry,
    reserve_fill,
    reserve_take,
    pop_entry,
    die_free,
    die_host_room,
    die_any_free,
    die_two_free,
    free_counts,
    die_reserve_valid,
    die_reserve_entry,
    // drain reserve candidate
    candidate_die,
    candidate_needs_reserve,
    // erase candidate
    erase_die,
    erase_die_free,
    die_settled,
    // status
    blk_free_blocks,
    blk_reserve_low,
    blk_ready,
    blk_gc_need
);

  parameter NUM_DIES = 16;
  parameter BLOCKS = 2048;
  parameter ECOUNT_W = 16;

  `include "iol_defs.vh"

  localparam BLK_IDX_W = $clog2(BLOCKS);
  localparam DIE_IDX_W = (NUM_DIES > 1) ? $clog2(NUM_DIES) : 1;
  localparam FREE_CNT_W = BLK_IDX_W + 1;
  localparam ENTRY_W = ECOUNT_W + BLK_IDX_W;

  input clk;
  input rst_n;

  input [BLK_W:0] reg_gc_low;
  input [BLK_W:0] reg_gc_high;
  input [BLK_W:0] reg_gc_reserve;

  input read_en;
  input [DIE_W-1:0] read_die;

  input [DIE_W-1:0] die;
  input pop;
  input push;
  input [ENTRY_W-1:0] push_entry;
  input reserve_fill;
  input reserve_take;
  output [ENTRY_W-1:0] pop_entry;
  output [FREE_CNT_W-1:0] die_free;
  output die_host_room;
  output die_any_free;
  output die_two_free;
  output [NUM_DIES*FREE_CNT_W-1:0] free_counts;
  output die_reserve_valid;
  output [ENTRY_W-1:0] die_reserve_entry;

  input [DIE_W-1:0] candidate_die;
  output candidate_needs_reserve;

  input [DIE_W-1:0] erase_die;
  output [FREE_CNT_W-1:0] erase_die_free;
  input [NUM_DIES-1:0] die_settled;

  output [BLOCK_ID_W:0] blk_free_blocks;
  output blk_reserve_low;
  output blk_ready;
  output [NUM_DIES-1:0] blk_gc_need;

  // Free FIFO per die in one RAM, each entry with its erase count
  reg [BLK_IDX_W-1:0] head_q[0:NUM_DIES-1];
  reg [BLK_IDX_W-1:0] tail_q[0:NUM_DIES-1];
  reg [FREE_CNT_W-1:0] count_q[0:NUM_DIES-1];
  reg [BLOCK_ID_W:0] total_q;
  reg [NUM_DIES-1:0] reserve_valid_q;
  reg [ENTRY_W-1:0] reserve_entry_q[0:NUM_DIES-1];

  iol_ram_1r1w #(
      .DEPTH(NUM_DIES * BLOCKS),
      .WIDTH(ENTRY_W)
  ) u_free_ram (
      .clk(clk),
      .rd_en(read_en),
      .rd_addr({read_die[DIE_IDX_W-1:0], head_q[read_die]}),
      .rd_data(pop_entry),
      .wr_en(push),
      .wr_addr({die[DIE_IDX_W-1:0], tail_q[die]}),
      .wr_data(push_entry)
  );

  assign die_free = count_q[die];
  assign die_reserve_valid = reserve_valid_q[die];
  assign die_reserve_entry = reserve_entry_q[die];
  assign candidate_needs_reserve = !reserve_valid_q[candidate_die] &&
      (count_q[candidate_die] != {FREE_CNT_W{1'b0}});
  assign blk_free_blocks = total_q;
  assign erase_die_free = count_q[erase_die];

  // Pop, push and the drain reserve, where a pop with a push sends the head to the tail
  integer die_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_valid_q <= {NUM_DIES{1'b0}};
      for (die_index = 0; die_index < NUM_DIES; die_index = die_index + 1) begin
        head_q[die_index]  <= {BLK_IDX_W{1'b0}};
        tail_q[die_index]  <= {BLK_IDX_W{1'b0}};
        count_q[die_index] <= {FREE_CNT_W{1'b0}};
      end
    end else begin
      if (pop) begin
        head_q[die] <= head_q[die] + 1'b1;
      end
      if (push) begin
        tail_q[die] <= tail_q[die] + 1'b1;
      end
      if (pop && !push) begin
        count_q[die] <= count_q[die] - 1'b1;
      end
      if (push && !pop) begin
        count_q[die] <= count_q[die] + 1'b1;
      end
      if (reserve_fill) begin
        reserve_valid_q[die] <= 1'b1;
      end
      if (reserve_take) begin
        reserve_valid_q[die] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (reserve_fill) begin
      reserve_entry_q[die] <= pop_entry;
    end
  end

  // Count all dies a cycle after the change, because the pool decision arrives late in stage 1
  reg total_down_q;
  reg total_up_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_down_q <= 1'b0;
      total_up_q <= 1'b0;
      total_q <= {(BLOCK_ID_W + 1) {1'b0}};
    end else begin
      total_down_q <= pop && !push;
      total_up_q <= push && !pop;
      if (total_down_q) begin
        total_q <= total_q - 1'b1;
      end else if (total_up_q) begin
        total_q <= total_q + 1'b1;
      end
    end
  end

  // Raise ready once every die holds its reserves, and GC demand between the watermarks
  reg [NUM_DIES-1:0] die_stocked;
  reg [NUM_DIES-1:0] gc_need_q;
  reg [NUM_DIES-1:0] die_low;
  reg reserve_low_q;
  reg ready_q;
  integer stock_index;
  integer need_index;
  wire [BLK_W+1:0] stock_level = {1'b0, reg_gc_reserve} + {{BLK_W{1'b0}}, 2'd2};

  // A die whose recovery erases are over counts as stocked with its drain reserve alone, because
  // only the collector can free more blocks there and it starts once the block manager is ready.
  always @(*) begin
    for (stock_index = 0; stock_index < NUM_DIES; stock_index = stock_index + 1) begin
      die_stocked[stock_index] = reserve_valid_q[stock_index] &&
          (({{(BLK_W + 2 - FREE_CNT_W) {1'b0}}, count_q[stock_index]} >= stock_level) ||
          die_settled[stock_index]);
    end
  end

  integer low_index;

  always @(*) begin
    for (low_index = 0; low_index < NUM_DIES; low_index = low_index + 1) begin
      die_low[low_index] = ({{(BLK_W + 1 - FREE_CNT_W) {1'b0}}, count_q[low_index]} <= reg_gc_reserve);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      gc_need_q <= {NUM_DIES{1'b0}};
      reserve_low_q <= 1'b0;
    end else begin
      reserve_low_q <= ready_q && (|die_low);
      if (&die_stocked) begin
        ready_q <= 1'b1;
      end
      for (need_index = 0; need_index < NUM_DIES; need_index = need_index + 1) begin
        if ({{(BLK_W + 1 - FREE_CNT_W) {1'b0}}, count_q[need_index]} < reg_gc_low) begin
          gc_need_q[need_index] <= ready_q;
        end else if ({{(BLK_W + 1 - FREE_CNT_W) {1'b0}}, count_q[need_index]} >= reg_gc_high) begin
          gc_need_q[need_index] <= 1'b0;
        end
      end
    end
  end

  assign blk_ready = ready_q;

  // Compare every die with the reserve a cycle ahead. A die's count can change only through an
  // operation on that die in stage 1, which keeps the next allocation for the die out of stage 1,
  // so the registered compare is exact when an allocation reads it.
  reg [NUM_DIES-1:0] host_room_q;
  reg [NUM_DIES-1:0] any_free_q;
  reg [NUM_DIES-1:0] two_free_q;
  integer room_index;

  assign die_host_room = host_room_q[die];
  assign die_any_free = any_free_q[die];
  assign die_two_free = two_free_q[die];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_room_q <= {NUM_DIES{1'b0}};
      any_free_q  <= {NUM_DIES{1'b0}};
      two_free_q  <= {NUM_DIES{1'b0}};
    end else begin
      for (room_index = 0; room_index < NUM_DIES; room_index = room_index + 1) begin
        host_room_q[room_index] <= !die_low[room_index];
        any_free_q[room_index]  <= (count_q[room_index] != {FREE_CNT_W{1'b0}});
        two_free_q[room_index]  <= (count_q[room_index] > {{(FREE_CNT_W - 1) {1'b0}}, 1'b1});
      end
    end
  end

  genvar count_index;
  generate
    for (count_index = 0; count_index < NUM_DIES; count_index = count_index + 1) begin : g_counts
      assign free_counts[count_index*FREE_CNT_W+:FREE_CNT_W] = count_q[count_index];
    end
  endgenerate
  assign blk_reserve_low = reserve_low_q;
  assign blk_gc_need = gc_need_q;

endmodule
