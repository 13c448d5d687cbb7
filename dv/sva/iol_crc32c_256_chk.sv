// CRC checker

module iol_crc32c_256_chk (
    input logic [ 31:0] crc_in,
    input logic [255:0] data,
    input logic [ 31:0] crc_out
);

  // Known inputs give a known result
  always_comb begin
    if (!$isunknown({crc_in, data})) begin
      a_known : assert (!$isunknown(crc_out));
    end
  end

endmodule

bind iol_crc32c_256 iol_crc32c_256_chk u_iol_crc32c_256_chk (.*);
