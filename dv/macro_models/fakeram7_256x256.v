// Model of fakeram7_256x256

module fakeram7_256x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  7:0] addr_in,
    input  wire [255:0] wd_in,
    output reg  [255:0] rd_out
);

  reg [255:0] storage[0:255];

  // Access on the rising edge
  // A write leaves the output undefined, because the PDK states no read-during-write behavior.
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        storage[addr_in] <= wd_in;
        rd_out <= {256{1'bx}};
      end else begin
        rd_out <= storage[addr_in];
      end
    end
  end

endmodule
