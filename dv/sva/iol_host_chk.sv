// Host interface checker

module iol_host_chk #(
    parameter int HOST_ID_W = 8
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 s_axi_awvalid,
    input logic                 s_axi_awready,
    input logic                 s_axi_wvalid,
    input logic                 s_axi_wready,
    input logic                 s_axi_wlast,
    input logic [HOST_ID_W-1:0] s_axi_bid,
    input logic [          1:0] s_axi_bresp,
    input logic                 s_axi_bvalid,
    input logic                 s_axi_bready,
    input logic                 s_axi_arvalid,
    input logic                 s_axi_arready,
    input logic [HOST_ID_W-1:0] s_axi_rid,
    input logic [        255:0] s_axi_rdata,
    input logic [          1:0] s_axi_rresp,
    input logic                 s_axi_rlast,
    input logic                 s_axi_rvalid,
    input logic                 s_axi_rready,
    input logic                 hst_open,
    input logic                 hst_dop_valid,
    input logic                 hst_dop_ready,
    input logic                 hst_dop_write,
    input logic [         28:0] hst_dop_lfn,
    input logic [          5:0] hst_dop_line,
    input logic [          7:0] hst_dop_tag,
    input logic [         63:0] hst_dop_bmask,
    input logic                 dir_hst_rsp_valid,
    input logic [          2:0] dir_hst_rsp_code,
    input logic [          7:0] dir_hst_rsp_tag,
    input logic                 drm_hrd_valid,
    input logic [          6:0] drm_hrd_tag,
    input logic                 dram_beat_valid,
    input logic                 dram_beat_index,
    input logic                 drm_hwr_valid,
    input logic [          5:0] drm_hwr_tag,
    input logic                 mis_hst_replay_valid,
    input logic [          6:0] mis_hst_replay_tag,
    input logic                 mis_hrd_valid,
    input logic                 mis_hrd_ready,
    input logic [          6:0] mis_hrd_tag,
    input logic                 mis_hrd_beat,
    input logic [          3:0] hst_err_valid,
    input logic [         15:0] hst_err_code,
    input logic                 hst_rlop_valid,
    input logic [          6:0] hst_rlop_buf,
    input logic                 hst_wlop_valid,
    input logic [          5:0] hst_wlop_buf,
    input logic                 hst_lat_valid,
    input logic [          1:0] hst_lat_path,
    input logic [        127:0] hst_rline_busy,
    input logic [         63:0] hst_wline_busy,
    input logic                 hst_wfull_valid,
    input logic [          5:0] hst_wfull_idx,
    input logic                 w_last,
    input logic                 w_err,
    input logic                 w_line_ready,
    input logic [          8:0] w_alloc_seq,
    input logic [          8:0] w_line_seq,
    input logic                 r_acc,
    input logic                 r_acc_pending,
    input logic                 r_wait,
    input logic                 w_acc,
    input logic                 w_acc_pending,
    input logic                 w_wait,
    input logic                 retry_take,
    input logic                 retry_flagged,
    input logic                 rptr_moved,
    input logic [          1:0] rd_need_drm,
    input logic                 rd_own,
    input logic                 rd_own_valid,
    input logic                 rd_show_fast,
    input logic [          1:0] rd_fast_count,
    input logic                 rd_fast_push,
    input logic                 rd_fast_pop
);

  localparam logic [2:0] DRSP_AROUND = 3'd2;

  // Nothing moves in reset
  a_quiet_in_reset :
  assert property (@(posedge clk)
      !rst_n |-> !s_axi_awready && !s_axi_arready && !s_axi_wready && !s_axi_rvalid &&
                 !s_axi_bvalid && !hst_dop_valid && !hst_err_valid && !mis_hrd_ready);

  // A closed port takes no request
  a_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      !hst_open |-> !s_axi_awready && !s_axi_arready && !s_axi_wready);

  // Outputs hold while stalled
  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid && !s_axi_rready |=>
      s_axi_rvalid && $stable(
      {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}
  ));
  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      {s_axi_bid, s_axi_bresp}
  ));
  a_dop_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      hst_dop_valid && !hst_dop_ready |=>
      hst_dop_valid && $stable(
      {hst_dop_write, hst_dop_lfn, hst_dop_line, hst_dop_tag, hst_dop_bmask}
  ));

  // Tag forms of the directory channel
  a_dop_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      hst_dop_valid |-> (hst_dop_write ? (hst_dop_tag[7:6] == 2'b10) : !hst_dop_tag[7]));

  // Neighbors answer only what is in flight
  a_hrd_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      drm_hrd_valid |-> hst_rline_busy[drm_hrd_tag]);
  a_mis_hrd_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      mis_hrd_valid |-> hst_rline_busy[mis_hrd_tag]);
  a_hwr_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      drm_hwr_valid |-> hst_wline_busy[drm_hwr_tag]);
  a_replay_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      mis_hst_replay_valid |-> hst_rline_busy[mis_hst_replay_tag]);
  a_rsp_write_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_hst_rsp_valid && dir_hst_rsp_tag[7] |-> dir_hst_rsp_code != DRSP_AROUND);
  a_mis_hrd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mis_hrd_valid && !mis_hrd_ready |=> mis_hrd_valid && $stable(
      {mis_hrd_tag, mis_hrd_beat}
  ));

  // Buffer lines are taken only when free
  a_rline_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      hst_rlop_valid |-> !hst_rline_busy[hst_rlop_buf]);
  a_wline_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      hst_wlop_valid |-> !hst_wline_busy[hst_wlop_buf]);
  a_rline_taken :
  assert property (@(posedge clk) disable iff (!rst_n) hst_rlop_valid |=> hst_rline_busy[$past(
      hst_rlop_buf
  )]);

  // A burst position is reused only after its burst is split
  a_rpos_free :
  assert property (@(posedge clk) disable iff (!rst_n) r_acc |-> !r_acc_pending);
  a_wpos_free :
  assert property (@(posedge clk) disable iff (!rst_n) w_acc |-> !w_acc_pending);

  // The DRAM port sends only beats that a line still wants
  a_hrd_wanted :
  assert property (@(posedge clk) disable iff (!rst_n)
      dram_beat_valid |-> rd_need_drm[dram_beat_index]);

  // A beat acts only on the burst that still holds its line
  a_rd_owner_live :
  assert property (@(posedge clk) disable iff (!rst_n) rd_own |-> rd_own_valid);

  // The first-beat queue is shown only when it holds a beat
  a_rd_fast_shown :
  assert property (@(posedge clk) disable iff (!rst_n) rd_show_fast |-> rd_fast_count != 2'd0);

  // A first beat is shown in the next cycle when R moves and no other first beat waits
  a_rd_fast_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_fast_push && !(s_axi_rvalid && !s_axi_rready) &&
      ((rd_fast_count == 2'd0) || ((rd_fast_count == 2'd1) && rd_fast_pop)) |=>
      rd_show_fast && (rd_fast_count == 2'd1));

  // Retries keep their spacing
  a_retry_gap :
  assert property (@(posedge clk) disable iff (!rst_n) retry_take |=> !retry_take [* 7]);

  // A retry takes an entry that is still flagged as refused
  a_retry_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) retry_take |-> retry_flagged);

  // The read allocation pointer moves only in the cycle after a read line is allocated
  a_rptr_after_lop :
  assert property (@(posedge clk) disable iff (!rst_n) rptr_moved |-> $past(hst_rlop_valid));

  // Latency events name a defined path
  a_lat_path :
  assert property (@(posedge clk) disable iff (!rst_n) hst_lat_valid |-> hst_lat_path != 2'd3);

  // Write data lands only in a line in flight
  a_wfull_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      hst_wfull_valid |-> hst_wline_busy[hst_wfull_idx]);

  // WLAST agrees with AWLEN
  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_wvalid && s_axi_wready |-> s_axi_wlast == w_last);

  // The early judgement of the write line matches the allocation pointer
  logic [8:0] w_line_gap;
  assign w_line_gap = w_alloc_seq - w_line_seq;

  a_wline_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_line_ready == (!w_line_gap[8] && (w_line_gap != 9'd0)));

  // Error log codes
  for (genvar lane = 0; lane < 4; lane++) begin : g_err_lane
    a_err_code :
    assert property (@(posedge clk) disable iff (!rst_n)
        hst_err_valid[lane] |->
        (hst_err_code[4*lane+:4] == 4'd7) || (hst_err_code[4*lane+:4] == 4'd8));
  end

  // Controls are known
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        s_axi_awready,
        s_axi_arready,
        s_axi_wready,
        s_axi_rvalid,
        s_axi_bvalid,
        hst_dop_valid,
        hst_err_valid,
        mis_hrd_ready
      }
  ));

  c_rlines_full :
  cover property (@(posedge clk) disable iff (!rst_n) &hst_rline_busy);
  c_wlines_full :
  cover property (@(posedge clk) disable iff (!rst_n) &hst_wline_busy);
  c_w_err_burst :
  cover property (@(posedge clk) disable iff (!rst_n) s_axi_wvalid && s_axi_wready && w_err);
  c_b_stall :
  cover property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid && !s_axi_bready);
  c_read_waits_for_write :
  cover property (@(posedge clk) disable iff (!rst_n) r_wait);
  c_write_waits_for_read :
  cover property (@(posedge clk) disable iff (!rst_n) w_wait);
  c_lines_together :
  cover property (@(posedge clk) disable iff (!rst_n) hst_rlop_valid && hst_wlop_valid);
  c_rd_fast_behind :
  cover property (@(posedge clk) disable iff (!rst_n) rd_fast_push && s_axi_rvalid && !rd_show_fast);
  c_rd_fast_full :
  cover property (@(posedge clk) disable iff (!rst_n) rd_fast_count == 2'd2);

endmodule

bind iol_host iol_host_chk #(
    .HOST_ID_W(HOST_ID_W)
) u_iol_host_chk (
    .w_last(u_wr.w_last),
    .w_err(u_wr.wi_err),
    .w_line_ready(u_wr.line_ready),
    .w_alloc_seq(u_wr.hst_walloc_seq),
    .w_line_seq(u_wr.w_line_q),
    .r_acc(u_rsplit.acc),
    .r_acc_pending(u_rsplit.pend_q[u_rsplit.acc_slot]),
    .r_wait(u_rsplit.cur_valid_q && u_rsplit.conflict),
    .w_acc(u_wsplit.acc),
    .w_acc_pending(u_wsplit.pend_q[u_wsplit.acc_slot]),
    .w_wait(u_wsplit.cur_valid_q && u_wsplit.conflict),
    .retry_take(u_table.take_retry),
    .retry_flagged(u_table.take_retry_write ? u_table.w_refused_q[u_table.w_retry_sel] :
        u_table.r_refused_q[u_table.r_retry_sel]),
    .rptr_moved(u_table.r_ptr_step != 7'd0),
    .dram_beat_valid(u_rd.dram_beat_valid),
    .dram_beat_index(u_rd.dram_beat_index),
    .rd_need_drm(u_rd.l_need_q[drm_hrd_tag]),
    .rd_own(u_rd.s1_own_q),
    .rd_own_valid(u_rd.b_valid_q[u_rd.s1_owner_q]),
    .rd_show_fast(u_rd.show_fast_q),
    .rd_fast_count(u_rd.fastq_count_q),
    .rd_fast_push(u_rd.bypass_to_fast),
    .rd_fast_pop(u_rd.fastq_pop),
    .*
);
