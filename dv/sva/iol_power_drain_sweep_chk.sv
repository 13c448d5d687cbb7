// Drain sweep checker

module iol_power_drain_sweep_chk (
    input logic clk,
    input logic rst_n,
    input logic dop_valid,
    input logic dop_ready,
    input logic [3:0] dop_code,
    input logic [28:0] dop_lfn,
    input logic [3:0] dop_way,
    input logic rsp_pick,
    input logic picks_in_ready,
    input logic again_push,
    input logic again_in_ready,
    input logic frame_end,
    input logic clean_room
);

  // Directory operations hold while stalled
  a_dop_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dop_valid && !dop_ready |=> dop_valid && $stable({dop_code, dop_lfn, dop_way}));

  // The sweep's queues never overflow, because a scan starts only with room for its pick
  a_picks_room :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_pick |-> picks_in_ready);
  a_again_room :
  assert property (@(posedge clk) disable iff (!rst_n) again_push |-> again_in_ready);
  a_clean_room :
  assert property (@(posedge clk) disable iff (!rst_n) frame_end |-> clean_room);

endmodule

bind iol_power_drain_sweep iol_power_drain_sweep_chk u_iol_power_drain_sweep_chk (.*);
