// Line mask population count

module iol_dir_popcount (
    bits,
    count
);

  localparam WIDTH = 64;
  localparam COUNT_W = 7;

  input [WIDTH-1:0] bits;
  output [COUNT_W-1:0] count;

  wire [32*2-1:0] sum1;
  wire [16*3-1:0] sum2;
  wire [ 8*4-1:0] sum3;
  wire [ 4*5-1:0] sum4;
  wire [ 2*6-1:0] sum5;

  // Add in a balanced tree
  genvar index;
  generate
    for (index = 0; index < 32; index = index + 1) begin : g_level1
      assign sum1[index*2+:2] = {1'b0, bits[2*index]} + {1'b0, bits[2*index+1]};
    end
    for (index = 0; index < 16; index = index + 1) begin : g_level2
      assign sum2[index*3+:3] = {1'b0, sum1[(2*index)*2+:2]} + {1'b0, sum1[(2*index+1)*2+:2]};
    end
    for (index = 0; index < 8; index = index + 1) begin : g_level3
      assign sum3[index*4+:4] = {1'b0, sum2[(2*index)*3+:3]} + {1'b0, sum2[(2*index+1)*3+:3]};
    end
    for (index = 0; index < 4; index = index + 1) begin : g_level4
      assign sum4[index*5+:5] = {1'b0, sum3[(2*index)*4+:4]} + {1'b0, sum3[(2*index+1)*4+:4]};
    end
    for (index = 0; index < 2; index = index + 1) begin : g_level5
      assign sum5[index*6+:6] = {1'b0, sum4[(2*index)*5+:5]} + {1'b0, sum4[(2*index+1)*5+:5]};
    end
  endgenerate

  assign count = {1'b0, sum5[5:0]} + {1'b0, sum5[11:6]};

endmodule
