// Block manager host pacing per die

module iol_block_pace (
    clk,
    rst_n,
    reg_gc_enable,
    reg_gc_low,
    // stage 1 events
    die,
    gc_grant,
    host_grant,
    victim_start,
    victim_end,
    // free blocks of every die
    free_counts,
    host_hold
);

  parameter NUM_DIES = 16;
  parameter BLOCKS = 2048;

  `include "iol_defs.vh"

  localparam BLK_IDX_W = $clog2(BLOCKS);
  localparam FREE_CNT_W = BLK_IDX_W + 1;
  localparam PAIRS_W = BLK_W + 1;
  localparam SUM_W = PAIRS_W + 1;
  localparam VICTIMS_W = 2;

  input clk;
  input rst_n;
  input reg_gc_enable;
  input [BLK_W:0] reg_gc_low;

  input [DIE_W-1:0] die;
  input gc_grant;
  input host_grant;
  input victim_start;
  input victim_end;

  input [NUM_DIES*FREE_CNT_W-1:0] free_counts;
  output [NUM_DIES-1:0] host_hold;

  // GC page pairs since the last host page pair, and victims in progress
  reg [PAIRS_W-1:0] gc_pairs_q[0:NUM_DIES-1];
  reg [VICTIMS_W-1:0] victims_q[0:NUM_DIES-1];
  reg [NUM_DIES-1:0] hold_q;
  integer die_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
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
    end
  end

  // Hold host page pairs while the GC pairs and free blocks together stay below GC_LOW
  reg [NUM_DIES-1:0] hold_next;
  reg [SUM_W-1:0] paced_sum;
  integer hold_index;

  always @(*) begin
    for (hold_index = 0; hold_index < NUM_DIES; hold_index = hold_index + 1) begin
      paced_sum = {1'b0, gc_pairs_q[hold_index]} +
          {{(SUM_W - FREE_CNT_W) {1'b0}}, free_counts[hold_index*FREE_CNT_W+:FREE_CNT_W]};
      hold_next[hold_index] = reg_gc_enable && (victims_q[hold_index] != {VICTIMS_W{1'b0}}) &&
          (paced_sum < {1'b0, reg_gc_low});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= {NUM_DIES{1'b0}};
    end else begin
      hold_q <= hold_next;
    end
  end

  assign host_hold = hold_q;

endmodule
