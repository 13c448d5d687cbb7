// CRC-32C of one 256-bit beat

module iol_crc32c_256 (
    input  wire [ 31:0] crc_in,
    input  wire [255:0] data,
    output wire [ 31:0] crc_out
);

  localparam [31:0] POLY_REFLECTED = 32'h82F6_3B78;
  localparam CRC_WIDTH = 32;
  localparam DATA_WIDTH = 256;
  localparam IN_WIDTH = DATA_WIDTH + CRC_WIDTH;

  // Shift in data bits, LSB of byte 0 first
  function [CRC_WIDTH-1:0] next_crc;
    input [CRC_WIDTH-1:0] crc;
    input [DATA_WIDTH-1:0] beat;
    integer bit_index;
    reg feedback;
    begin
      next_crc = crc;
      for (bit_index = 0; bit_index < DATA_WIDTH; bit_index = bit_index + 1) begin
        feedback = next_crc[0] ^ beat[bit_index];
        next_crc = {1'b0, next_crc[CRC_WIDTH-1:1]} ^ (POLY_REFLECTED & {CRC_WIDTH{feedback}});
      end
    end
  endfunction

  // Find which CRC bits each input bit flips
  // The step is linear, so every output bit is the parity of a constant set of inputs. Writing it
  // that way gives synthesis a balanced XOR tree instead of a 256-step chain.
  function [IN_WIDTH*CRC_WIDTH-1:0] flip_table;
    input integer unused;
    integer column;
    reg [IN_WIDTH-1:0] one_hot;
    begin
      flip_table = 0;
      for (column = 0; column < IN_WIDTH; column = column + 1) begin
        one_hot = {{(IN_WIDTH - 1) {1'b0}}, 1'b1} << column;
        flip_table[column*CRC_WIDTH+:CRC_WIDTH] =
            next_crc(one_hot[IN_WIDTH-1:DATA_WIDTH], one_hot[DATA_WIDTH-1:0]);
      end
    end
  endfunction

  localparam [IN_WIDTH*CRC_WIDTH-1:0] FLIPS = flip_table(0);

  wire [IN_WIDTH-1:0] inputs = {crc_in, data};

  // Take the parity of each output bit's inputs
  genvar out_bit;
  genvar in_bit;
  generate
    for (out_bit = 0; out_bit < CRC_WIDTH; out_bit = out_bit + 1) begin : g_out
      wire [IN_WIDTH-1:0] taps;

      for (in_bit = 0; in_bit < IN_WIDTH; in_bit = in_bit + 1) begin : g_in
        assign taps[in_bit] = FLIPS[in_bit*CRC_WIDTH+out_bit];
      end

      assign crc_out[out_bit] = ^(inputs & taps);
    end
  endgenerate

endmodule
