// Masked one-port RAM checker

module iol_ram_sp_mask_chk #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64
) (
    input logic                     clk,
    input logic                     en,
    input logic                     we,
    input logic [$clog2(DEPTH)-1:0] addr,
    input logic [        WIDTH-1:0] wmask
);

  // Access stays inside the array
  a_addr_range :
  assert property (@(posedge clk) en |-> int'(addr) < DEPTH);

  // Controls are known
  a_known_enable :
  assert property (@(posedge clk) !$isunknown(en));
  a_known_access :
  assert property (@(posedge clk) en |-> !$isunknown({we, addr}));
  a_known_mask :
  assert property (@(posedge clk) en && we |-> !$isunknown(wmask));

endmodule

bind iol_ram_sp_mask iol_ram_sp_mask_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_iol_ram_sp_mask_chk (.*);
