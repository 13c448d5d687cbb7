// Block manager pacing per die

module iol_block_pace (
    clk,
    rst_n,
    reg_gc_enable,
    reg_gc_low,
    reg_gc_reserve,
    // stage 1 events
    die,
    gc_grant,
    host_grant,
    victim_start,
    victim_cold,
    victim_end,
    // per-die state
    free_counts,
    gc_open,
    gc_open_page,
    wear_due,
    host_busy,
    host_hold,
    gc_room,
    gc_slot,
    gc_fit
);

  parameter NUM_DIES = 16;
  parameter BLOCKS = 2048;
  parameter PAGES = 2048;
  parameter NBINS = 8;

  `include "iol_defs.vh"

  // GC page pairs owed per host page pair for each free block below GC_LOW, as a shift
  localparam PACE_SHIFT = 2;

  localparam BLK_IDX_W = $clog2(BLOCKS);
  localparam PAGE_IDX_W = $clog2(PAGES);
  localparam FIT_W = PAGE_IDX_W + 1;
  localparam FREE_CNT_W = BLK_IDX_W + 1;
  localparam PAIRS_W = BLK_W + 1 + PACE_SHIFT;
  localparam SUM_W = BLK_W + 2;
  localparam VICTIMS_W = 2;

  input clk;
  input rst_n;
  input reg_gc_enable;
  input [BLK_W:0] reg_gc_low;
  input [BLK_W:0] reg_gc_reserve;

  input [DIE_W-1:0] die;
  input gc_grant;
  input host_grant;
  input victim_start;
  input victim_cold;
  input victim_end;

  input [NUM_DIES*FREE_CNT_W-1:0] free_counts;
  input [NUM_DIES-1:0] gc_open;
  input [NUM_DIES*PAGE_IDX_W-1:0] gc_open_page;
  input [NUM_DIES-1:0] wear_due;
  input [NUM_DIES-1:0] host_busy;
  output [NUM_DIES-1:0] host_hold;
  output [NUM_DIES-1:0] gc_room;
  output [NUM_DIES-1:0] gc_slot;
  output [NUM_DIES*NBINS-1:0] gc_fit;

  // GC page pairs since the last host page pair, victims in progress, and forced victims
  reg [PAIRS_W-1:0] gc_pairs_q[0:NUM_DIES-1];
  reg [VICTIMS_W-1:0] victims_q[0:NUM_DIES-1];
  reg [NUM_DIES-1:0] cold_q;
  integer die_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cold_q <= {NUM_DIES{1'b0}};
      for (die_index = 0; die_index < NUM_DIES; die_index = die_index + 1) begin
        gc_pairs_q[die_index] <= {PAIRS_W{1'b0}};
        victims_q[die_index]  <= {VICTIMS_W{1'b0}};
      end
    end else begin
      if (host_grant) begin
        gc_pairs_q[die] <= {PAIRS_W{1'b0}};
      end else if (gc_grant && !(&gc_pairs_q[die])) begin
        gc_pairs_q[die] <= gc_pairs_q[die] + 1'b1;
      end
      if (victim_start && !victim_end && !(&victims_q[die])) begin
        victims_q[die] <= victims_q[die] + 1'b1;
      end else if (victim_end && !victim_start && (victims_q[die] != {VICTIMS_W{1'b0}})) begin
        victims_q[die] <= victims_q[die] - 1'b1;
      end
      if (victim_start && victim_cold) begin
        cold_q[die] <= 1'b1;
      end else if (victim_end && (victims_q[die] == {{(VICTIMS_W - 1) {1'b0}}, 1'b1})) begin
        cold_q[die] <= 1'b0;
      end
    end
  end

  // Decide each die's hold, room and slot bits
  // The hold compares the GC page pairs with the deficit shifted up, written as
  // (pairs >> PACE_SHIFT) + free < GC_LOW so that no subtraction is needed.
  reg [NUM_DIES-1:0] hold_next;
  reg [NUM_DIES-1:0] room_next;
  reg [NUM_DIES-1:0] slot_next;
  reg [BLK_W:0] die_free;
  reg [SUM_W-1:0] paced_sum;
  reg below_low;
  reg forced;
  integer hold_index;

  always @(*) begin
    for (hold_index = 0; hold_index < NUM_DIES; hold_index = hold_index + 1) begin
      die_free = {
        {(BLK_W + 1 - FREE_CNT_W) {1'b0}}, free_counts[hold_index*FREE_CNT_W+:FREE_CNT_W]
      };
      below_low = die_free < reg_gc_low;
      forced = wear_due[hold_index] || cold_q[hold_index];
      paced_sum = {1'b0, gc_pairs_q[hold_index][PAIRS_W-1:PACE_SHIFT]} + {1'b0, die_free};

      // A die whose GC stream can take a page pair now, from its open block or the pool
      room_next[hold_index] = gc_open[hold_index] || (die_free != {(BLK_W + 1) {1'b0}});

      // Hold only a die with a victim in progress. A die due for wear leveling counts as one
      // block below GC_LOW, because idle program slots alone never come under hot traffic.
      hold_next[hold_index] = reg_gc_enable && (victims_q[hold_index] != {VICTIMS_W{1'b0}}) &&
          ((paced_sum < {1'b0, reg_gc_low}) ||
           (forced && (gc_pairs_q[hold_index][PAIRS_W-1:PACE_SHIFT] == {(PAIRS_W - PACE_SHIFT) {1'b0}})));

      // From GC_LOW up, collection scans only on a die that holds no host page pair
      slot_next[hold_index] = room_next[hold_index] &&
          (below_low || forced || !host_busy[hold_index]);
    end
  end

  reg [NUM_DIES-1:0] hold_q;
  reg [NUM_DIES-1:0] room_q;
  reg [NUM_DIES-1:0] slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= {NUM_DIES{1'b0}};
      room_q <= {NUM_DIES{1'b0}};
      slot_q <= {NUM_DIES{1'b0}};
    end else begin
      hold_q <= hold_next;
      room_q <= room_next;
      slot_q <= slot_next;
    end
  end

  // Victim start rule per die and valid-count bin. A bin's victim fits while the die has a
  // free block and GC_RESERVE is not zero, or when its most frames fit in the pages left
  // in the open GC block. Stage 1 reads the bits of a die only when the operation ahead
  // of it was on another die, so they are exact although registered.
  wire [NUM_DIES*NBINS-1:0] fit_next;
  reg  [NUM_DIES*NBINS-1:0] fit_q;
  genvar fit_die;
  genvar fit_bin;

  generate
    for (fit_die = 0; fit_die < NUM_DIES; fit_die = fit_die + 1) begin : g_fit_die
      wire [FIT_W-1:0] open_page = {1'b0, gc_open_page[fit_die*PAGE_IDX_W+:PAGE_IDX_W]};
      wire free_block = (free_counts[fit_die*FREE_CNT_W+:FREE_CNT_W] != {FREE_CNT_W{1'b0}}) &&
          (reg_gc_reserve != {(BLK_W + 1) {1'b0}});
      for (fit_bin = 0; fit_bin < NBINS; fit_bin = fit_bin + 1) begin : g_fit_bin
        localparam [31:0] NEED_PAIRS = ((fit_bin + 1) * PAGES + FRAMES_PER_PAIR - 1) / FRAMES_PER_PAIR;
        localparam [31:0] LEFT_PAIRS = (NEED_PAIRS >= PAGES) ? 0 : PAGES - NEED_PAIRS;
        localparam [FIT_W-1:0] FIT_PAGE = LEFT_PAIRS[FIT_W-1:0];
        assign fit_next[fit_die*NBINS+fit_bin] = free_block ||
            (gc_open[fit_die] && (open_page <= FIT_PAGE));
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_q <= {NUM_DIES * NBINS{1'b0}};
    end else begin
      fit_q <= fit_next;
    end
  end

  assign host_hold = hold_q;
  assign gc_fit = fit_q;
  assign gc_room = room_q;
  assign gc_slot = slot_q;

endmodule
