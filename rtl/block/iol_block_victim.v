// Block manager victim choice

module iol_block_victim (
    clk,
    rst_n,
    // request
    start,
    start_die,
    start_policy,
    // list state of every die
    list_nonempty,
    list_stamp,
    now,
    // chosen list
    done,
    done_die,
    done_list
);

  parameter NUM_DIES = 16;

  `include "iol_defs.vh"

  localparam NBINS = 8;
  localparam LIST_W = 4;
  localparam LIST_RETIRE = NBINS + 1;
  localparam NLISTS = NBINS + 2;
  localparam [LIST_W-1:0] LIST_NONE = 4'd15;
  localparam AGE_W = 16;
  localparam WEIGHT_W = 8;
  localparam SCORE_W = AGE_W + WEIGHT_W;

  input clk;
  input rst_n;

  input start;
  input [DIE_W-1:0] start_die;
  input start_policy;

  input [NUM_DIES*NLISTS-1:0] list_nonempty;
  input [NUM_DIES*NLISTS*AGE_W-1:0] list_stamp;
  input [AGE_W-1:0] now;

  output done;
  output [DIE_W-1:0] done_die;
  output [LIST_W-1:0] done_list;

  // Benefit over cost of each bin, (1 - u) / u at the bin middle, scaled by 16
  function [WEIGHT_W-1:0] bin_weight;
    input integer bin;
    begin
      case (bin)
        0: bin_weight = 8'd240;
        1: bin_weight = 8'd69;
        2: bin_weight = 8'd35;
        3: bin_weight = 8'd21;
        4: bin_weight = 8'd12;
        5: bin_weight = 8'd7;
        6: bin_weight = 8'd4;
        default: bin_weight = 8'd1;
      endcase
    end
  endfunction

  // Stage 1: take the die's lists and the age of each bin head
  wire [NLISTS*AGE_W-1:0] die_stamp = list_stamp[start_die*NLISTS*AGE_W+:NLISTS*AGE_W];
  integer age_index;
  reg v1_valid_q;
  reg [DIE_W-1:0] v1_die_q;
  reg v1_policy_q;
  reg [NLISTS-1:0] v1_nonempty_q;
  reg [NBINS*AGE_W-1:0] v1_age_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v1_valid_q <= 1'b0;
    end else begin
      v1_valid_q <= start;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      v1_die_q      <= start_die;
      v1_policy_q   <= start_policy;
      v1_nonempty_q <= list_nonempty[start_die*NLISTS+:NLISTS];
    end
    for (age_index = 0; age_index < NBINS; age_index = age_index + 1) begin
      if (start) begin
        v1_age_q[age_index*AGE_W+:AGE_W] <= now - die_stamp[age_index*AGE_W+:AGE_W];
      end
    end
  end

  // Stage 2: scores by constant multiplication
  reg v2_valid_q;
  reg [DIE_W-1:0] v2_die_q;
  reg v2_policy_q;
  reg [NLISTS-1:0] v2_nonempty_q;
  reg [NBINS*SCORE_W-1:0] v2_score_q;
  integer score_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v2_valid_q <= 1'b0;
    end else begin
      v2_valid_q <= v1_valid_q;
    end
  end

  always @(posedge clk) begin
    v2_die_q      <= v1_die_q;
    v2_policy_q   <= v1_policy_q;
    v2_nonempty_q <= v1_nonempty_q;
    for (score_index = 0; score_index < NBINS; score_index = score_index + 1) begin
      v2_score_q[score_index*SCORE_W+:SCORE_W] <= v1_age_q[score_index*AGE_W+:AGE_W] *
          bin_weight(score_index);
    end
  end

  // Retiring blocks first, then the lowest bin or the best score
  reg [(SCORE_W+1)*NBINS-1:0] level1_score;
  reg [3:0] level2_pick;
  reg [(SCORE_W+1)*4-1:0] level2_score;
  reg [1:0] level3_pick;
  reg [2*2-1:0] level3_bin;
  reg [(SCORE_W+1)*2-1:0] level3_score;
  reg [2:0] best_bin;
  reg best_found;
  integer pair_index;
  reg [LIST_W-1:0] greedy_list;
  integer bin_index;
  reg [LIST_W-1:0] best_list;

  always @(*) begin
    greedy_list = LIST_NONE;
    for (bin_index = NBINS - 1; bin_index >= 0; bin_index = bin_index - 1) begin
      if (v2_nonempty_q[bin_index]) begin
        greedy_list = bin_index[LIST_W-1:0];
      end
    end
    for (bin_index = 0; bin_index < NBINS; bin_index = bin_index + 1) begin
      level1_score[bin_index*(SCORE_W+1)+:SCORE_W+1] = v2_nonempty_q[bin_index] ?
          {1'b1, v2_score_q[bin_index*SCORE_W+:SCORE_W]} : {(SCORE_W + 1) {1'b0}};
    end
  end


  // Compare in a tree of pairs, the lower bin winning a tie
  always @(*) begin
    for (pair_index = 0; pair_index < 4; pair_index = pair_index + 1) begin
      level2_pick[pair_index] = level1_score[(2*pair_index+1)*(SCORE_W+1)+:SCORE_W+1] >
          level1_score[2*pair_index*(SCORE_W+1)+:SCORE_W+1];
      level2_score[pair_index*(SCORE_W+1)+:SCORE_W+1] = level2_pick[pair_index] ?
          level1_score[(2*pair_index+1)*(SCORE_W+1)+:SCORE_W+1] :
          level1_score[2*pair_index*(SCORE_W+1)+:SCORE_W+1];
    end
  end

  // Stage 3: first level of the tree and the greedy choice
  reg v3_valid_q;
  reg [DIE_W-1:0] v3_die_q;
  reg v3_policy_q;
  reg v3_retire_q;
  reg [LIST_W-1:0] v3_greedy_q;
  reg [3:0] v3_pick_q;
  reg [(SCORE_W+1)*4-1:0] v3_score_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v3_valid_q <= 1'b0;
    end else begin
      v3_valid_q <= v2_valid_q;
    end
  end

  always @(posedge clk) begin
    v3_die_q    <= v2_die_q;
    v3_policy_q <= v2_policy_q;
    v3_retire_q <= v2_nonempty_q[LIST_RETIRE];
    v3_greedy_q <= greedy_list;
    v3_pick_q   <= level2_pick;
    v3_score_q  <= level2_score;
  end

  // Stage 4: rest of the tree
  always @(*) begin
    for (pair_index = 0; pair_index < 2; pair_index = pair_index + 1) begin
      level3_pick[pair_index] = v3_score_q[(2*pair_index+1)*(SCORE_W+1)+:SCORE_W+1] >
          v3_score_q[2*pair_index*(SCORE_W+1)+:SCORE_W+1];
      level3_score[pair_index*(SCORE_W+1)+:SCORE_W+1] = level3_pick[pair_index] ?
          v3_score_q[(2*pair_index+1)*(SCORE_W+1)+:SCORE_W+1] :
          v3_score_q[2*pair_index*(SCORE_W+1)+:SCORE_W+1];
      level3_bin[pair_index*2+:2] = level3_pick[pair_index] ?
          {1'b1, v3_pick_q[2*pair_index+1]} : {1'b0, v3_pick_q[2*pair_index]};
    end
    if (level3_score[(SCORE_W+1)+:SCORE_W+1] > level3_score[0+:SCORE_W+1]) begin
      best_bin   = {1'b1, level3_bin[3:2]};
      best_found = level3_score[2*(SCORE_W+1)-1];
    end else begin
      best_bin   = {1'b0, level3_bin[1:0]};
      best_found = level3_score[SCORE_W];
    end
    best_list = best_found ? {1'b0, best_bin} : LIST_NONE;
  end

  reg done_q;
  reg [DIE_W-1:0] done_die_q;
  reg [LIST_W-1:0] done_list_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= v3_valid_q;
    end
  end

  always @(posedge clk) begin
    done_die_q <= v3_die_q;
    if (v3_retire_q) begin
      done_list_q <= LIST_RETIRE[LIST_W-1:0];
    end else if (v3_policy_q) begin
      done_list_q <= best_list;
    end else begin
      done_list_q <= v3_greedy_q;
    end
  end

  assign done = done_q;
  assign done_die = done_die_q;
  assign done_list = done_list_q;

endmodule
