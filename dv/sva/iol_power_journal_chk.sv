// Journal writer checker

module iol_power_journal_chk (
    input logic clk,
    input logic rst_n,
    input logic [63:0] map_jrn_pos,
    input logic [63:0] map_jrn_written,
    input logic [63:0] durable_q,
    input logic [63:0] first_q,
    input logic [63:0] cut_q,
    input logic [12:0] count_q,
    input logic [63:0] mark_q,
    input logic [2:0] st_q,
    input logic jrn_alloc_valid,
    input logic jrn_alloc_ready,
    input logic [3:0] jrn_alloc_die,
    input logic jrn_req_valid,
    input logic jrn_req_ready,
    input logic [28:0] jrn_req_pfa,
    input logic rec_jrn_load_valid
);

  // Page and engine requests hold while stalled
  a_alloc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      jrn_alloc_valid && !jrn_alloc_ready |=> jrn_alloc_valid && $stable(jrn_alloc_die));
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      jrn_req_valid && !jrn_req_ready |=> jrn_req_valid && $stable(jrn_req_pfa));

  // Positions: durable never passes written, written never passes assigned, and the ring never
  // holds more than it has slots
  a_durable_written :
  assert property (@(posedge clk) disable iff (!rst_n || rec_jrn_load_valid) durable_q <= map_jrn_written);
  a_written_assigned :
  assert property (@(posedge clk) disable iff (!rst_n || rec_jrn_load_valid) map_jrn_written <= map_jrn_pos);
  a_ring_slots :
  assert property (@(posedge clk) disable iff (!rst_n || rec_jrn_load_valid) map_jrn_pos - durable_q <= 64'd4096);

  // A cut past the settle step holds 1 to 2,048 entries from the durable position
  a_cut_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      st_q >= 3'd2 |-> first_q == durable_q && cut_q == first_q + {51'd0, count_q} &&
      count_q != 13'd0 && count_q <= 13'd2048);
  a_mark_below_cut :
  assert property (@(posedge clk) disable iff (!rst_n) st_q >= 3'd2 |-> mark_q <= map_jrn_pos);

endmodule

bind iol_power_journal iol_power_journal_chk u_iol_power_journal_chk (.*);
