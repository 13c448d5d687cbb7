// Miss handler waiters and replay

module iol_miss_replay (
    clk,
    rst_n,
    // waiters from the event pipeline
    rp_wait_valid,
    rp_wait_tag,
    rp_wait_entry,
    rp_orphan_valid,
    rp_orphan_tag,
    // closed entries
    rp_closed,
    rp_start,
    rp_pick,
    rp_done,
    rp_id,
    // host replay and directory credit
    mis_hst_replay_valid,
    mis_hst_replay_tag,
    mis_dir_credit
);

  parameter MISS_ENTRIES = 32;

  `include "iol_defs.vh"

  localparam EID_W = $clog2(MISS_ENTRIES);
  localparam NUM_RTAGS = 1 << RTAG_W;

  // Replay states
  localparam RP_W = 2;
  localparam [RP_W-1:0] RP_IDLE = 2'd0;
  localparam [RP_W-1:0] RP_SNAP = 2'd1;
  localparam [RP_W-1:0] RP_RUN = 2'd2;

  input clk;
  input rst_n;

  input rp_wait_valid;
  input [RTAG_W-1:0] rp_wait_tag;
  input [EID_W-1:0] rp_wait_entry;
  input rp_orphan_valid;
  input [RTAG_W-1:0] rp_orphan_tag;

  input [MISS_ENTRIES-1:0] rp_closed;
  output rp_start;
  output [EID_W-1:0] rp_pick;
  output rp_done;
  output [EID_W-1:0] rp_id;

  output mis_hst_replay_valid;
  output [RTAG_W-1:0] mis_hst_replay_tag;
  output mis_dir_credit;

  // Waiters by read tag
  reg [NUM_RTAGS-1:0] wt_valid_q;
  reg [EID_W-1:0] wt_entry_q[0:NUM_RTAGS-1];

  reg [RP_W-1:0] rp_state_q;
  reg [EID_W-1:0] rp_id_q;
  reg [NUM_RTAGS-1:0] rp_snap_q;
  reg replay_valid_q;
  reg [RTAG_W-1:0] replay_tag_q;
  reg credit_q;
  reg [NUM_RTAGS-1:0] rp_match;

  integer t;

  // Find the lowest set bit of an entry vector
  function [EID_W-1:0] lowest_entry;
    input [MISS_ENTRIES-1:0] vec;
    integer i;
    begin
      lowest_entry = {EID_W{1'b0}};
      for (i = MISS_ENTRIES - 1; i >= 0; i = i - 1) begin
        if (vec[i]) begin
          lowest_entry = i[EID_W-1:0];
        end
      end
    end
  endfunction

  // Find the lowest set bit of a tag vector
  function [RTAG_W-1:0] lowest_tag;
    input [NUM_RTAGS-1:0] vec;
    integer i;
    begin
      lowest_tag = {RTAG_W{1'b0}};
      for (i = NUM_RTAGS - 1; i >= 0; i = i - 1) begin
        if (vec[i]) begin
          lowest_tag = i[RTAG_W-1:0];
        end
      end
    end
  endfunction

  // Match waiters of the entry being replayed
  always @(*) begin
    for (t = 0; t < NUM_RTAGS; t = t + 1) begin
      rp_match[t] = wt_valid_q[t] && wt_entry_q[t] == rp_id_q;
    end
  end

  wire rp_start_now = rp_state_q == RP_IDLE && (|rp_closed);
  wire rp_done_now = rp_state_q == RP_RUN && !(|rp_snap_q);
  wire rp_fire = rp_state_q == RP_RUN && (|rp_snap_q) && !rp_orphan_valid;
  wire [RTAG_W-1:0] rp_tag = lowest_tag(rp_snap_q);

  // Take the snapshot one cycle after the pick, so waiters matched just before the close are in it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_state_q     <= RP_IDLE;
      rp_id_q        <= {EID_W{1'b0}};
      rp_snap_q      <= {NUM_RTAGS{1'b0}};
      replay_valid_q <= 1'b0;
      replay_tag_q   <= {RTAG_W{1'b0}};
      credit_q       <= 1'b0;
      wt_valid_q     <= {NUM_RTAGS{1'b0}};
    end else begin
      credit_q       <= rp_done_now;
      replay_valid_q <= rp_orphan_valid || rp_fire;
      if (rp_orphan_valid) begin
        replay_tag_q <= rp_orphan_tag;
      end else if (rp_fire) begin
        replay_tag_q <= rp_tag;
      end

      case (rp_state_q)
        RP_IDLE: begin
          if (rp_start_now) begin
            rp_state_q <= RP_SNAP;
            rp_id_q    <= rp_pick;
          end
        end
        RP_SNAP: begin
          rp_state_q <= RP_RUN;
          rp_snap_q  <= rp_match;
        end
        default: begin
          if (rp_done_now) begin
            rp_state_q <= RP_IDLE;
          end
          if (rp_fire) begin
            rp_snap_q[rp_tag] <= 1'b0;
          end
        end
      endcase

      // Record and retire waiters
      if (rp_fire) begin
        wt_valid_q[rp_tag] <= 1'b0;
      end
      if (rp_wait_valid) begin
        wt_valid_q[rp_wait_tag] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rp_wait_valid) begin
      wt_entry_q[rp_wait_tag] <= rp_wait_entry;
    end
  end

  assign rp_start             = rp_start_now;
  assign rp_pick              = lowest_entry(rp_closed);
  assign rp_done              = rp_done_now;
  assign rp_id                = rp_id_q;
  assign mis_hst_replay_valid = replay_valid_q;
  assign mis_hst_replay_tag   = replay_tag_q;
  assign mis_dir_credit       = credit_q;

endmodule
