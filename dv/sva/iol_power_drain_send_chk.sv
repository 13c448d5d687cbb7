// Drain send checker

module iol_power_drain_send_chk (
    input logic clk,
    input logic rst_n,
    input logic crcq_push,
    input logic crcq_in_ready,
    input logic crc_buf_done,
    input logic sendq_in_ready,
    input logic prg_valid,
    input logic prg_ready,
    input logic [28:0] prg_pfa,
    input logic [7:0] prg_tag,
    input logic wd_valid,
    input logic wd_ready,
    input logic [255:0] wd_data,
    input logic wd_last,
    input logic drain_done,
    input logic alloc_valid,
    input logic die_pending
);

  // Program commands and data hold while stalled
  a_prg_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      prg_valid && !prg_ready |=> prg_valid && $stable({prg_pfa, prg_tag}));
  a_wd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      wd_valid && !wd_ready |=> wd_valid && $stable({wd_data, wd_last}));

  // Six buffers, the empty slot and the commit record fit the CRC queue, and a
  // buffer enters the send queue once
  a_crcq_room :
  assert property (@(posedge clk) disable iff (!rst_n) crcq_push |-> crcq_in_ready);
  a_sendq_room :
  assert property (@(posedge clk) disable iff (!rst_n) crc_buf_done |-> sendq_in_ready);

  // A die takes one unfinished drain page pair at a time
  a_one_pair_per_die :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !die_pending);

  // Nothing is programmed once the drain is done
  a_quiet_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) drain_done |-> !prg_valid && !wd_valid);

endmodule

bind iol_power_drain_send iol_power_drain_send_chk u_iol_power_drain_send_chk (.*);
