// One-port RAM checker

module iol_ram_sp_chk #(
    parameter int DEPTH = 256
) (
    input logic                     clk,
    input logic                     en,
    input logic                     we,
    input logic [$clog2(DEPTH)-1:0] addr
);

  // Access stays inside the array
  a_addr_range :
  assert property (@(posedge clk) en |-> int'(addr) < DEPTH);

  // Controls are known
  a_known_enable :
  assert property (@(posedge clk) !$isunknown(en));
  a_known_access :
  assert property (@(posedge clk) en |-> !$isunknown({we, addr}));

endmodule

bind iol_ram_sp iol_ram_sp_chk #(.DEPTH(DEPTH)) u_iol_ram_sp_chk (.*);
