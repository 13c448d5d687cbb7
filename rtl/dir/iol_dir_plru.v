// Directory pseudo-LRU tree

module iol_dir_plru (
    plru,
    candidates,
    victim,
    victim_onehot,
    touch_way,
    plru_touched
);

  localparam WAYS = 16;
  localparam WAY_BITS = 4;
  localparam NODES = WAYS - 1;

  input [NODES-1:0] plru;
  input [WAYS-1:0] candidates;
  output [WAY_BITS-1:0] victim;
  output [WAYS-1:0] victim_onehot;
  input [WAY_BITS-1:0] touch_way;
  output [NODES-1:0] plru_touched;

  wire [7:0] pair_any;
  wire [3:0] quad_any;
  wire [1:0] half_any;
  wire [WAYS-1:0] chosen;
  reg [WAY_BITS-1:0] victim_code;

  // Find which subtrees hold a candidate
  genvar index;
  generate
    for (index = 0; index < 8; index = index + 1) begin : g_pair
      assign pair_any[index] = candidates[2*index] || candidates[2*index+1];
    end
    for (index = 0; index < 4; index = index + 1) begin : g_quad
      assign quad_any[index] = pair_any[2*index] || pair_any[2*index+1];
    end
    for (index = 0; index < 2; index = index + 1) begin : g_half
      assign half_any[index] = quad_any[2*index] || quad_any[2*index+1];
    end
  endgenerate

  // Test every way at once: the walk reaches a candidate when each node on its path points
  // toward it or has no candidate on the other side.
  generate
    for (index = 0; index < WAYS; index = index + 1) begin : g_way
      localparam [WAY_BITS-1:0] WAY_ID = index;
      wire [2:0] up3 = WAY_ID[3:1];
      wire [1:0] up2 = WAY_ID[3:2];
      wire up1 = WAY_ID[3];
      wire level0 = (plru[0] == WAY_ID[3]) || !half_any[!WAY_ID[3]];
      wire level1 = (plru[1+up1] == WAY_ID[2]) || !quad_any[{up1, !WAY_ID[2]}];
      wire level2 = (plru[3+up2] == WAY_ID[1]) || !pair_any[{up2, !WAY_ID[1]}];
      wire level3 = (plru[7+up3] == WAY_ID[0]) || !candidates[{up3, !WAY_ID[0]}];
      assign chosen[index] = candidates[index] && level0 && level1 && level2 && level3;
    end
  endgenerate

  // Encode the chosen way
  integer way;
  always @(*) begin
    victim_code = {WAY_BITS{1'b0}};
    for (way = 0; way < WAYS; way = way + 1) begin
      if (chosen[way]) begin
        victim_code = victim_code | way[WAY_BITS-1:0];
      end
    end
  end

  assign victim = victim_code;
  assign victim_onehot = chosen;

  // Point every node on the path away from the touched way
  reg [NODES-1:0] touched;
  always @(*) begin
    touched = plru;
    touched[0] = !touch_way[3];
    touched[1+touch_way[3]] = !touch_way[2];
    touched[3+touch_way[3:2]] = !touch_way[1];
    touched[7+touch_way[3:1]] = !touch_way[0];
  end

  assign plru_touched = touched;

endmodule
