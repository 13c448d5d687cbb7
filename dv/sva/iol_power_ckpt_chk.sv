// Checkpoint writer checker

module iol_power_ckpt_chk (
    input logic clk,
    input logic rst_n,
    input logic pwr_stop,
    input logic ckpt_active,
    input logic ckpt_map_valid,
    input logic map_ckpt_ready,
    input logic [28:0] ckpt_map_lfn,
    input logic [7:0] ckpt_map_tag,
    input logic ckpt_dmq_valid,
    input logic drm_ckpt_dmq_ready,
    input logic ckpt_dmq_write,
    input logic [33:0] ckpt_dmq_addr,
    input logic [3:0] ckpt_dmq_len,
    input logic [7:0] ckpt_dmq_tag,
    input logic ckpt_dmw_valid,
    input logic drm_ckpt_dmw_ready,
    input logic [255:0] ckpt_dmw_data,
    input logic [31:0] ckpt_dmw_strb,
    input logic ckpt_dmw_last,
    input logic ckpt_alloc_valid,
    input logic blk_ckpt_alloc_ready,
    input logic [3:0] ckpt_alloc_die,
    input logic ckpt_sys_valid,
    input logic sys_ckpt_ready,
    input logic [28:0] ckpt_sys_pfa,
    input logic ckpt_sys_job,
    input logic ckpt_commit_valid,
    input logic mark_valid_q,
    input logic clearing,
    input logic copy_start,
    input logic copy_busy,
    input logic [1:0] round_step_q,
    input logic [1:0] prog_step_q,
    input logic jobs_free,
    input logic commit_want,
    input logic prog_pick,
    input logic job0_want,
    input logic job1_want,
    input logic [1:0] job_state_q[2],
    input logic [15:0] rate_wait_q
);

  // Requests hold while stalled
  a_map_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ckpt_map_valid && !map_ckpt_ready |=> ckpt_map_valid && $stable(
      {ckpt_map_lfn, ckpt_map_tag}
  ));
  a_dmq_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ckpt_dmq_valid && !drm_ckpt_dmq_ready |=> ckpt_dmq_valid && $stable(
      {ckpt_dmq_write, ckpt_dmq_addr, ckpt_dmq_len, ckpt_dmq_tag}
  ));
  a_dmw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ckpt_dmw_valid && !drm_ckpt_dmw_ready |=> ckpt_dmw_valid && $stable(
      {ckpt_dmw_data, ckpt_dmw_strb, ckpt_dmw_last}
  ));
  a_alloc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ckpt_alloc_valid && !blk_ckpt_alloc_ready |=> ckpt_alloc_valid && $stable(
      ckpt_alloc_die
  ));
  a_sys_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ckpt_sys_valid && !sys_ckpt_ready |=> ckpt_sys_valid && $stable(
      {ckpt_sys_pfa, ckpt_sys_job}
  ));

  // Line reads name the first LFN of a line, and checkpoint tags carry bits 6 and 5
  a_line_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) ckpt_map_valid |-> ckpt_map_lfn[3:0] == 4'd0);
  a_map_tag :
  assert property (@(posedge clk) disable iff (!rst_n) ckpt_map_valid |-> ckpt_map_tag[7:5] == 3'b011);
  a_dmq_tag :
  assert property (@(posedge clk) disable iff (!rst_n) ckpt_dmq_valid |-> ckpt_dmq_tag[7:5] == 3'b011);

  // Marks never meet the clear of the state RAM, which ends long before the mapping is ready
  a_no_mark_while_clearing :
  assert property (@(posedge clk) disable iff (!rst_n) mark_valid_q |-> !clearing);

  // A copy starts only in a pass of an open port, with the copy unit idle and the rate spent
  a_copy_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_start |-> ckpt_active && !pwr_stop && !copy_busy && round_step_q == 2'd1 &&
      rate_wait_q == 16'd0);
  a_one_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(job_state_q[0] == 2'd1 && job_state_q[1] == 2'd1));
  a_fill_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (job_state_q[0] == 2'd1 || job_state_q[1] == 2'd1) |-> copy_busy || $past(
      copy_busy
  ));

  // The round commit record goes out only with every copy of the round passed
  a_commit_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      prog_step_q == 2'd0 && prog_pick && !job0_want && !job1_want |-> commit_want && jobs_free);
  a_commit_after_record :
  assert property (@(posedge clk) disable iff (!rst_n) ckpt_commit_valid |-> $past(
      round_step_q == 2'd3
  ));

  // Controls are known
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {ckpt_map_valid, ckpt_dmq_valid, ckpt_dmw_valid, ckpt_alloc_valid, ckpt_sys_valid, copy_start}
  ));

endmodule

bind iol_power_ckpt iol_power_ckpt_chk u_iol_power_ckpt_chk (.*);
