// Garbage collector checkers

module iol_gc_chk #(
    parameter int VICTIMS = 4,
    parameter int PAIRS   = 4,
    parameter int FRAMES  = 32
) (
    input logic clk,
    input logic rst_n,
    input logic burst_open,
    input logic [$clog2(VICTIMS)-1:0] burst_next,
    input logic [VICTIMS-1:0] victim_room,
    input logic gc_vic_valid,
    input logic blk_gc_vic_ready,
    input logic [3:0] gc_vic_die,
    input logic gc_vic_policy,
    input logic gc_dmq_valid,
    input logic drm_gc_dmq_ready,
    input logic [33:0] gc_dmq_addr,
    input logic [7:0] gc_dmq_tag,
    input logic drm_gc_dmr_valid,
    input logic [7:0] drm_gc_dmr_tag,
    input logic gc_map_valid,
    input logic map_gc_ready,
    input logic [2:0] gc_map_code,
    input logic [28:0] gc_map_lfn,
    input logic [28:0] gc_map_pfa,
    input logic [7:0] gc_map_tag,
    input logic gc_dop_valid,
    input logic gc_dop_ready,
    input logic [3:0] gc_dop_code,
    input logic [28:0] gc_dop_lfn,
    input logic [3:0] gc_dop_way,
    input logic [3:0] gc_dop_flags,
    input logic dir_gc_rsp_valid,
    input logic dop_queue_ready,
    input logic dop_queue_valid,
    input logic gc_job_valid,
    input logic pgw_gc_job_ready,
    input logic [28:0] gc_job_lfn,
    input logic [3:0] gc_job_way,
    input logic [63:0] gc_job_vmask,
    input logic gc_job_clean,
    input logic gc_job_src_valid,
    input logic [28:0] gc_job_src_pfa,
    input logic gc_job_seq_valid,
    input logic [63:0] gc_job_seq,
    input logic gc_nrd_valid,
    input logic sch_gc_nrd_ready,
    input logic [28:0] gc_nrd_pfa,
    input logic [7:0] gc_nrd_fmask,
    input logic [7:0] gc_nrd_tag,
    input logic sch_gc_rd_valid,
    input logic sch_gc_rd_last,
    input logic [PAIRS-1:0] pair_busy,
    input logic [FRAMES-1:0] frame_busy,
    input logic emit_go,
    input logic emit_duplicate,
    input logic pwr_stop,
    input logic [FRAMES-1:0] frame_job_req,
    input logic job_load
);

  // Requests held until accepted
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_vic_valid && !blk_gc_vic_ready |=> gc_vic_valid && $stable(
      {gc_vic_die, gc_vic_policy}
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_dmq_valid && !drm_gc_dmq_ready |=> gc_dmq_valid && $stable(
      {gc_dmq_addr, gc_dmq_tag}
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_map_valid && !map_gc_ready |=>
      gc_map_valid && $stable(
      {gc_map_code, gc_map_lfn, gc_map_pfa, gc_map_tag}
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_dop_valid && !gc_dop_ready |=>
      gc_dop_valid && $stable(
      {gc_dop_code, gc_dop_lfn, gc_dop_way, gc_dop_flags}
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_job_valid && !pgw_gc_job_ready |=> gc_job_valid && $stable(
      {gc_job_lfn, gc_job_way, gc_job_vmask, gc_job_clean, gc_job_src_pfa, gc_job_seq_valid, gc_job_seq}
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_nrd_valid && !sch_gc_nrd_ready |=> gc_nrd_valid && $stable(
      {gc_nrd_pfa, gc_nrd_fmask, gc_nrd_tag}
  ));

  // Directory responses always find their requester
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_dop_valid && gc_dop_ready |-> dop_queue_ready);
  assert property (@(posedge clk) disable iff (!rst_n) dir_gc_rsp_valid |-> dop_queue_valid);

  // DRAM and NAND data reach a busy pair context
  assert property (@(posedge clk) disable iff (!rst_n)
      drm_gc_dmr_valid |-> drm_gc_dmr_tag < PAIRS && pair_busy[drm_gc_dmr_tag[$clog2(
      PAIRS
  )-1:0]]);
  assert property (@(posedge clk) disable iff (!rst_n) sch_gc_rd_valid && sch_gc_rd_last |-> |pair_busy);

  // A job hands over the reader count, and a merge takes a fresh number
  assert property (@(posedge clk) disable iff (!rst_n) gc_job_valid |-> gc_job_src_valid);
  assert property (@(posedge clk) disable iff (!rst_n) gc_job_valid && gc_job_clean |-> !gc_job_seq_valid);

  // A job burst starts only for a victim whose die can take a GC page pair
  assert property (@(posedge clk) disable iff (!rst_n) burst_open |-> victim_room[burst_next]);

  // A frame enters a context only when no other context holds its LFN
  assert property (@(posedge clk) disable iff (!rst_n) emit_go |-> !emit_duplicate && !(&frame_busy));

  // After pwr_stop a waiting job leaves within STOP_JOB_WAIT cycles, because the page writer
  // releases every job then, and the drain waits for the ways the job's frame pins or cleans
  localparam int STOP_JOB_WAIT = 16384;
  logic [14:0] stop_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_wait_q <= '0;
    end else if (!pwr_stop || !(|frame_job_req) || job_load) begin
      stop_wait_q <= '0;
    end else if (stop_wait_q != '1) begin
      stop_wait_q <= stop_wait_q + 1'b1;
    end
  end

  a_jobs_leave_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n) stop_wait_q < STOP_JOB_WAIT);

endmodule

module iol_gc_victim_chk #(
    parameter int VICTIMS  = 4,
    parameter int NUM_DIES = 16
) (
    input logic clk,
    input logic rst_n,
    input logic gc_vic_done_valid,
    input logic [VICTIMS-1:0] victim_in_flight,
    input logic [VICTIMS-1:0] victim_done_pulse,
    input logic gc_vic_valid,
    input logic [3:0] gc_vic_die,
    input logic [NUM_DIES-1:0] die_active,
    input logic [VICTIMS-1:0] scan_grant,
    input logic [VICTIMS-1:0] slot_q
);

  // A victim reads its next page pair only while pacing leaves its die a program slot
  assert property (@(posedge clk) disable iff (!rst_n) (scan_grant & ~slot_q) == '0);

  // A victim is released only with nothing of it in flight, one per cycle
  assert property (@(posedge clk) disable iff (!rst_n) gc_vic_done_valid |-> $onehot(
      victim_done_pulse
  ) && !(|(victim_done_pulse & victim_in_flight)));

  // A die is never asked for a second victim while one is in progress
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      gc_vic_valid
  ) |-> !die_active[gc_vic_die]);

endmodule

module iol_gc_frame_chk (
    input logic clk,
    input logic rst_n,
    input logic [3:0] state_q,
    input logic pinned_q,
    input logic drop_q,
    input logic clean_q,
    input logic poison_q,
    input logic [63:0] vmask_q,
    input logic done_match,
    input logic map_rsp_valid,
    input logic recheck_hit,
    input logic job_seq_valid,
    input logic dop_req,
    input logic [3:0] dop_code
);

  localparam logic [3:0] FS_IDLE = 4'd0;
  localparam logic [3:0] FS_RECHECK_WAIT = 4'd6;
  localparam logic [3:0] FS_JOB = 4'd7;
  localparam logic [3:0] FS_PROGRAM = 4'd8;
  localparam logic [3:0] FS_UNPIN = 4'd9;
  localparam logic [3:0] DOP_CLEAN_DONE = 4'd6;

  // Only a pinned or cleaned way gives lines or poison to the copy
  assert property (@(posedge clk) disable iff (!rst_n) pinned_q |-> !clean_q);
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == FS_JOB && !pinned_q && !clean_q |-> vmask_q == '0 && !poison_q);
  assert property (@(posedge clk) disable iff (!rst_n)
      dop_req && dop_code == DOP_CLEAN_DONE |-> !pinned_q && clean_q);

  // Note a mapping check after the pin or CLEANING that found the frame at its source
  logic confirmed_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) confirmed_q <= 1'b0;
    else if (state_q == FS_IDLE) confirmed_q <= 1'b0;
    else if (state_q == FS_RECHECK_WAIT && map_rsp_valid && recheck_hit) confirmed_q <= 1'b1;
  end

  // A copy that takes lines from the cache was checked against the mapping after its pin
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == FS_JOB && (pinned_q || clean_q) |-> confirmed_q);
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == FS_JOB && (pinned_q || clean_q) |-> !job_seq_valid);
  assert property (@(posedge clk) disable iff (!rst_n) drop_q |-> pinned_q && state_q != FS_JOB &&
      state_q != FS_PROGRAM);

  // The pin is dropped only after the program and its CAS are done, or when the frame had moved
  assert property (@(posedge clk) disable iff (!rst_n) state_q == FS_UNPIN && $past(
      state_q
  ) != FS_UNPIN && $past(
      state_q
  ) != 4'd10 |-> ($past(
      state_q
  ) == FS_PROGRAM && $past(
      done_match
  )) || ($past(
      state_q
  ) == FS_RECHECK_WAIT && $past(
      map_rsp_valid
  ) && !$past(
      recheck_hit
  )));

  // A context in program leaves only on its completion
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == FS_PROGRAM && !done_match |=> state_q == FS_PROGRAM);

endmodule

bind iol_gc iol_gc_chk #(
    .VICTIMS(VICTIMS),
    .PAIRS  (PAIRS),
    .FRAMES (FRAMES)
) u_iol_gc_chk (.*);

bind iol_gc_victim iol_gc_victim_chk #(
    .VICTIMS (VICTIMS),
    .NUM_DIES(NUM_DIES)
) u_iol_gc_victim_chk (.*);

bind iol_gc_frame iol_gc_frame_chk u_iol_gc_frame_chk (.*);
