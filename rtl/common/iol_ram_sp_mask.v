// One-port RAM with bit write mask

module iol_ram_sp_mask #(
    parameter DEPTH = 64,
    parameter WIDTH = 64
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    input  wire [        WIDTH-1:0] wmask,
    output wire [        WIDTH-1:0] rdata
);

  localparam FLOP_MAX_BITS = 4096;

  // The one-port macros have no write mask, so only flop arrays are built.
  generate
    if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flop
      reg [WIDTH-1:0] storage [0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            storage[addr] <= (storage[addr] & ~wmask) | (wdata & wmask);
          end else begin
            rdata_q <= storage[addr];
          end
        end
      end

      assign rdata = rdata_q;
    end else begin : g_too_large
      // Stop elaboration with a module name that states the reason
      iol_ram_sp_mask_exceeds_flop_limit u_error ();
      assign rdata = {WIDTH{1'b0}};
    end
  endgenerate

endmodule
