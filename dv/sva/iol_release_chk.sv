// Release after mapping update checker

module iol_release_chk (
    input logic clk,
    input logic rst_n,
    // page writer at the mapping
    input logic pgw_map_valid,
    input logic map_pgw_ready,
    input logic [2:0] pgw_map_code,
    input logic [28:0] pgw_map_lfn,
    input logic [7:0] pgw_map_tag,
    input logic map_pgw_rsp_valid,
    input logic [7:0] map_pgw_rsp_tag,
    // directory operations that clear dirty bits or release a pin
    input logic pgw_dop_valid,
    input logic [3:0] pgw_dop_code,
    input logic [28:0] pgw_dop_lfn,
    input logic [3:0] pgw_dop_flags,
    input logic gc_dop_valid,
    input logic [3:0] gc_dop_code,
    input logic [28:0] gc_dop_lfn
);

  localparam logic [2:0] MOP_UPDATE = 3'd2;
  localparam logic [2:0] MOP_CAS = 3'd3;
  localparam logic [3:0] DOP_CLEAN_DONE = 4'd6;
  localparam logic [3:0] DOP_UNPIN = 4'd8;
  localparam int KEEP_DIRTY = 0;

  // Track the page writer's updates and CAS operations by tag
  logic [255:0] pending_q;
  logic [255:0] pending_cas_q;
  logic [28:0] pending_lfn_q[256];
  logic answered_q;
  logic [28:0] answered_lfn_q;

  wire send = pgw_map_valid && map_pgw_ready &&
      (pgw_map_code == MOP_UPDATE || pgw_map_code == MOP_CAS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      pending_cas_q <= '0;
      answered_q <= 1'b0;
    end else begin
      if (map_pgw_rsp_valid && pending_q[map_pgw_rsp_tag]) begin
        pending_q[map_pgw_rsp_tag] <= 1'b0;
        answered_q <= 1'b1;
      end
      if (send) begin
        pending_q[pgw_map_tag] <= 1'b1;
        pending_cas_q[pgw_map_tag] <= (pgw_map_code == MOP_CAS);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (send) pending_lfn_q[pgw_map_tag] <= pgw_map_lfn;
    if (map_pgw_rsp_valid && pending_q[map_pgw_rsp_tag])
      answered_lfn_q <= pending_lfn_q[map_pgw_rsp_tag];
  end

  // Frames with an update or CAS still unanswered
  logic clean_pending;
  logic unpin_pending;
  always_comb begin
    clean_pending = 1'b0;
    unpin_pending = 1'b0;
    for (int t = 0; t < 256; t++) begin
      if (pending_q[t] && pending_lfn_q[t] == pgw_dop_lfn) clean_pending = 1'b1;
      if (pending_q[t] && pending_cas_q[t] && pending_lfn_q[t] == gc_dop_lfn) unpin_pending = 1'b1;
    end
  end

  wire clean_done = pgw_dop_valid && pgw_dop_code == DOP_CLEAN_DONE && !pgw_dop_flags[KEEP_DIRTY];

  // Dirty bits and CLEANING clear only after the mapping has answered the frame's update
  a_clean_after_update :
  assert property (@(posedge clk) disable iff (!rst_n) clean_done |-> !clean_pending);
  a_clean_follows_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      clean_done |-> answered_q && answered_lfn_q == pgw_dop_lfn);

  // A relocation's pin is released only after its CAS is answered
  a_unpin_after_cas :
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_dop_valid && gc_dop_code == DOP_UNPIN |-> !unpin_pending);

  c_clean_done :
  cover property (@(posedge clk) disable iff (!rst_n) clean_done);
  c_unpin :
  cover property (@(posedge clk) disable iff (!rst_n) gc_dop_valid && gc_dop_code == DOP_UNPIN);

endmodule

bind iol_top iol_release_chk u_iol_release_chk (.*);
