// Synchronizer chain

module iol_sync #(
    parameter WIDTH  = 1,
    parameter STAGES = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] d,
    output wire [WIDTH-1:0] q
);

  localparam CHAIN_WIDTH = STAGES * WIDTH;

  reg [CHAIN_WIDTH-1:0] chain_q;

  // Shift toward the output
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_q <= {CHAIN_WIDTH{1'b0}};
    end else begin
      chain_q <= {chain_q[CHAIN_WIDTH-WIDTH-1:0], d};
    end
  end

  assign q = chain_q[CHAIN_WIDTH-1-:WIDTH];

endmodule
