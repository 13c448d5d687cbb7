// Two-port RAM checker

module iol_ram_1r1w_chk #(
    parameter int DEPTH = 256
) (
    input logic                     clk,
    input logic                     rd_en,
    input logic [$clog2(DEPTH)-1:0] rd_addr,
    input logic                     wr_en,
    input logic [$clog2(DEPTH)-1:0] wr_addr
);

  // Accesses stay inside the array
  a_rd_addr_range :
  assert property (@(posedge clk) rd_en |-> int'(rd_addr) < DEPTH);
  a_wr_addr_range :
  assert property (@(posedge clk) wr_en |-> int'(wr_addr) < DEPTH);

  // Controls are known
  a_known_enables :
  assert property (@(posedge clk) !$isunknown({rd_en, wr_en}));
  a_known_rd_addr :
  assert property (@(posedge clk) rd_en |-> !$isunknown(rd_addr));
  a_known_wr_addr :
  assert property (@(posedge clk) wr_en |-> !$isunknown(wr_addr));

  c_same_address :
  cover property (@(posedge clk) rd_en && wr_en && rd_addr == wr_addr);

endmodule

bind iol_ram_1r1w iol_ram_1r1w_chk #(.DEPTH(DEPTH)) u_iol_ram_1r1w_chk (.*);
