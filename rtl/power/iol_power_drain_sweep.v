// Drain directory sweep

module iol_power_drain_sweep (
    clk,
    rst_n,
    active,
    sweep_done,
    // directory
    dop_valid,
    dop_ready,
    dop_code,
    dop_lfn,
    dop_way,
    rsp_valid,
    rsp_code,
    rsp_way,
    rsp_lfn,
    rsp_dmask,
    rsp_flags,
    // picked frames
    pick_valid,
    pick_pop,
    pick_lfn,
    pick_way,
    pick_dmask,
    pick_poison,
    // frames whose reads are issued
    frame_end,
    frame_id,
    clean_room
);

  parameter NUM_SETS = 2048;

  `include "iol_defs.vh"

  localparam SET_IDX_W = $clog2(NUM_SETS);
  localparam CACHE_IDX_W = SET_IDX_W + WAY_W;
  localparam PICK_DEPTH = 8;
  localparam PICK_CNT_W = 4;
  localparam SCAN_MAX = 4;
  localparam INFLIGHT_DEPTH = 8;

  input clk;
  input rst_n;
  input active;
  output sweep_done;

  output dop_valid;
  input dop_ready;
  output [DOP_W-1:0] dop_code;
  output [LFN_W-1:0] dop_lfn;
  output [WAY_W-1:0] dop_way;
  input rsp_valid;
  input [DRSP_W-1:0] rsp_code;
  input [WAY_W-1:0] rsp_way;
  input [LFN_W-1:0] rsp_lfn;
  input [LINE_MASK_W-1:0] rsp_dmask;
  input [WFLAG_W-1:0] rsp_flags;

  output pick_valid;
  input pick_pop;
  output [LFN_W-1:0] pick_lfn;
  output [WAY_W-1:0] pick_way;
  output [LINE_MASK_W-1:0] pick_dmask;
  output pick_poison;

  input frame_end;
  input [CACHE_IDX_W-1:0] frame_id;
  output clean_room;

  // Unused FIFO status
  wire [3:0] inflight_count;
  wire again_in_ready;
  wire [3:0] again_count;
  wire picks_in_ready;
  wire [2:0] clean_count;

  // Directory sweep
  reg sweep_done_q;
  reg [SET_IDX_W:0] cursor_q;
  reg declined_q;
  reg [2:0] scan_count_q;

  wire [PICK_CNT_W-1:0] pick_count;
  wire again_valid;
  wire [SET_IDX_W-1:0] again_set;
  wire again_pop;
  wire again_push;
  wire [SET_IDX_W-1:0] again_push_set;
  wire clean_valid;
  wire [CACHE_IDX_W-1:0] clean_frame;
  wire clean_pop;
  wire inflight_valid;
  wire [SET_IDX_W:0] inflight_entry;
  wire inflight_in_ready;

  wire cursor_live = active && !sweep_done_q && (cursor_q != NUM_SETS[SET_IDX_W:0]);
  wire scan_room = (scan_count_q < SCAN_MAX[2:0]) &&
      ({1'b0, pick_count} + {2'b0, scan_count_q} < PICK_DEPTH[PICK_CNT_W:0]);
  wire fresh_clean = clean_valid && inflight_in_ready;
  wire fresh_again = !fresh_clean && again_valid && scan_room && inflight_in_ready;
  wire fresh_cursor = !fresh_clean && !again_valid && cursor_live && scan_room && inflight_in_ready;

  // Keep the choice while the directory holds ready low
  reg dop_hold_q;
  reg [2:0] dop_choice_q;
  wire issue_clean = dop_hold_q ? dop_choice_q[2] : fresh_clean;
  wire issue_again = dop_hold_q ? dop_choice_q[1] : fresh_again;
  wire issue_cursor = dop_hold_q ? dop_choice_q[0] : fresh_cursor;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dop_hold_q   <= 1'b0;
      dop_choice_q <= 3'd0;
    end else begin
      dop_hold_q   <= dop_valid && !dop_ready;
      dop_choice_q <= {issue_clean, issue_again, issue_cursor};
    end
  end

  assign dop_valid = issue_clean || issue_again || issue_cursor;
  assign dop_code = issue_clean ? DOP_CLEAN_DONE : DOP_FLUSH_SCAN;
  assign dop_lfn = issue_clean ? {{(LFN_W - SET_IDX_W) {1'b0}}, clean_frame[WAY_W+:SET_IDX_W]} :
      issue_again ? {{(LFN_W - SET_IDX_W) {1'b0}}, again_set} :
      {{(LFN_W - SET_IDX_W) {1'b0}}, cursor_q[SET_IDX_W-1:0]};
  assign dop_way = issue_clean ? clean_frame[WAY_W-1:0] : {WAY_W{1'b0}};

  wire dop_fire = dop_valid && dop_ready;
  wire scan_fire = dop_fire && !issue_clean;
  assign again_pop = dop_fire && issue_again;
  assign clean_pop = dop_fire && issue_clean;

  // Remember each operation until its response
  iol_fifo #(
      .WIDTH(SET_IDX_W + 1),
      .DEPTH(INFLIGHT_DEPTH)
  ) u_inflight (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(dop_fire),
      .in_ready(inflight_in_ready),
      .in_data({issue_clean, dop_lfn[SET_IDX_W-1:0]}),
      .out_valid(inflight_valid),
      .out_ready(rsp_valid),
      .out_data(inflight_entry),
      .count(inflight_count)
  );

  wire rsp_scan = rsp_valid && inflight_valid && !inflight_entry[SET_IDX_W];
  wire [SET_IDX_W-1:0] rsp_set = inflight_entry[SET_IDX_W-1:0];
  wire rsp_pick = rsp_scan && (rsp_code == DRSP_DONE);
  assign again_push = rsp_scan && ((rsp_code == DRSP_DONE) || (rsp_code == DRSP_REFUSED));
  assign again_push_set = rsp_set;

  iol_fifo #(
      .WIDTH(SET_IDX_W),
      .DEPTH(INFLIGHT_DEPTH)
  ) u_again (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(again_push),
      .in_ready(again_in_ready),
      .in_data(again_push_set),
      .out_valid(again_valid),
      .out_ready(again_pop),
      .out_data(again_set),
      .count(again_count)
  );

  // Step the cursor and repeat the pass while sets declined
  wire pass_end = cursor_live == 1'b0 && active && !sweep_done_q && !again_valid &&
      (scan_count_q == 3'd0) && !again_push;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cursor_q <= {(SET_IDX_W + 1) {1'b0}};
      declined_q <= 1'b0;
      scan_count_q <= 3'd0;
      sweep_done_q <= 1'b0;
    end else begin
      scan_count_q <= scan_count_q + {2'b0, scan_fire} - {2'b0, rsp_scan};
      if (dop_fire && issue_cursor) begin
        cursor_q <= cursor_q + 1'b1;
      end
      if (rsp_scan && (rsp_code == DRSP_DECLINED)) begin
        declined_q <= 1'b1;
      end
      if (pass_end) begin
        if (declined_q) begin
          cursor_q   <= {(SET_IDX_W + 1) {1'b0}};
          declined_q <= 1'b0;
        end else begin
          sweep_done_q <= 1'b1;
        end
      end
    end
  end

  // Queue picked frames
  iol_fifo #(
      .WIDTH(LFN_W + WAY_W + LINE_MASK_W + 1),
      .DEPTH(PICK_DEPTH)
  ) u_picks (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rsp_pick),
      .in_ready(picks_in_ready),
      .in_data({rsp_lfn, rsp_way, rsp_dmask, rsp_flags[WFLAG_POISON]}),
      .out_valid(pick_valid),
      .out_ready(pick_pop),
      .out_data({pick_lfn, pick_way, pick_dmask, pick_poison}),
      .count(pick_count)
  );

  // Hand each finished frame back to the directory
  iol_fifo #(
      .WIDTH(CACHE_IDX_W),
      .DEPTH(4)
  ) u_clean (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(frame_end),
      .in_ready(clean_room),
      .in_data(frame_id),
      .out_valid(clean_valid),
      .out_ready(clean_pop),
      .out_data(clean_frame),
      .count(clean_count)
  );


  assign sweep_done = sweep_done_q;

  wire unused_sweep = &{1'b0, inflight_count, again_in_ready, again_count, picks_in_ready, clean_count};

endmodule
