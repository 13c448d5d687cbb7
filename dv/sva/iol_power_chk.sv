// Power-loss unit checker

module iol_power_chk (
    input logic clk,
    input logic rst_n,
    input logic pwr_stop,
    input logic drain_done,
    input logic pwr_open,
    input logic img_stop,
    input logic img_rcv_start_q,
    input logic scan_start_q,
    input logic blk_go_q,
    input logic scn_mark_valid,
    input logic scn_nrd_valid,
    input logic rebuilt,
    // channels toward the bridge
    input logic pwr_nrd_valid,
    input logic sch_pwr_nrd_ready,
    input logic [28:0] pwr_nrd_pfa,
    input logic [7:0] pwr_nrd_fmask,
    input logic [7:0] pwr_nrd_tag,
    input logic pwr_map_valid,
    input logic map_pwr_ready,
    input logic [2:0] pwr_map_code,
    input logic [28:0] pwr_map_lfn,
    input logic [7:0] pwr_map_tag,
    input logic pwr_dmq_valid,
    input logic drm_pwr_dmq_ready,
    input logic pwr_dmq_write,
    input logic [33:0] pwr_dmq_addr,
    input logic [3:0] pwr_dmq_len,
    input logic [7:0] pwr_dmq_tag,
    input logic pwr_dmw_valid,
    input logic drm_pwr_dmw_ready,
    input logic [255:0] pwr_dmw_data,
    input logic [31:0] pwr_dmw_strb,
    input logic pwr_dmw_last,
    input logic [3:0] wr_pending_q,
    input logic dmq_take,
    input logic dmw_take_last,
    input logic dmq_hold_q,
    input logic dmq_hold_img_q,
    input logic img_dmq_valid,
    input logic apl_dmq_valid,
    input logic nrd_hold_q,
    input logic nrd_hold_img_q,
    input logic img_nrd_valid,
    input logic rec_nrd_valid,
    input logic pwr_cnt_valid,
    input logic pwr_mark_valid,
    input logic blk_pwr_mark_ready,
    input logic [14:0] pwr_mark_block,
    input logic [2:0] pwr_mark_kind,
    input logic [15:0] pwr_mark_entry,
    // block table copies
    input logic evc_flush_ack,
    input logic flush_ack,
    input logic restore_busy,
    input logic tab_mark_valid,
    input logic pwr_tab_rd_valid,
    input logic blk_tab_rd_ready,
    input logic [14:0] pwr_tab_rd_block,
    input logic pwr_alloc_valid,
    input logic blk_pwr_alloc_ready,
    input logic [1:0] pwr_alloc_stream,
    input logic [3:0] pwr_alloc_die,
    input logic tab_alloc_valid,
    input logic tab_alloc_wait_q,
    input logic img_alloc_valid,
    input logic pwr_prg_valid,
    input logic sch_pwr_prg_ready,
    input logic [28:0] pwr_prg_pfa,
    input logic [7:0] pwr_prg_tag,
    input logic tab_prg_valid,
    input logic tab_wd_valid,
    input logic img_wd_valid,
    input logic tab_pres_valid,
    input logic img_pres_valid,
    // program failures
    input logic sch_pwr_cpl_valid,
    input logic [7:0] sch_pwr_cpl_tag,
    input logic sch_pwr_cpl_pass,
    input logic pwr_err_valid,
    input logic [3:0] pwr_err_code,
    input logic [31:0] pwr_err_info
);

  // Requests hold while stalled
  a_nrd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwr_nrd_valid && !sch_pwr_nrd_ready |=> pwr_nrd_valid && $stable(
      {pwr_nrd_pfa, pwr_nrd_fmask, pwr_nrd_tag}
  ));
  a_map_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwr_map_valid && !map_pwr_ready |=> pwr_map_valid && $stable(
      {pwr_map_code, pwr_map_lfn, pwr_map_tag}
  ));
  a_dmq_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwr_dmq_valid && !drm_pwr_dmq_ready |=> pwr_dmq_valid && $stable(
      {pwr_dmq_write, pwr_dmq_addr, pwr_dmq_len, pwr_dmq_tag}
  ));
  // A held grant still has its source's request behind it, so the fields above come from that request
  a_dmq_source_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dmq_hold_q |-> (dmq_hold_img_q ? img_dmq_valid : apl_dmq_valid));
  a_nrd_source_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      nrd_hold_q |-> (nrd_hold_img_q ? img_nrd_valid : rec_nrd_valid));
  a_dmw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwr_dmw_valid && !drm_pwr_dmw_ready |=> pwr_dmw_valid && $stable(
      {pwr_dmw_data, pwr_dmw_strb, pwr_dmw_last}
  ));
  a_mark_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwr_mark_valid && !blk_pwr_mark_ready |=> pwr_mark_valid && $stable(
      {pwr_mark_block, pwr_mark_kind, pwr_mark_entry}
  ));
  a_tab_rd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwr_tab_rd_valid && !blk_tab_rd_ready |=> pwr_tab_rd_valid && $stable(
      pwr_tab_rd_block
  ));
  a_alloc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwr_alloc_valid && !blk_pwr_alloc_ready |=> pwr_alloc_valid && $stable(
      {pwr_alloc_stream, pwr_alloc_die}
  ));
  a_prg_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwr_prg_valid && !sch_pwr_prg_ready |=> pwr_prg_valid && $stable(
      {pwr_prg_pfa, pwr_prg_tag}
  ));

  // The table writer and the image half never share a page request, a data beat or a result
  a_one_alloc_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      tab_alloc_wait_q |-> !tab_alloc_valid && !(pwr_alloc_valid && pwr_alloc_stream == 2'd3));
  a_table_on_system_stream :
  assert property (@(posedge clk) disable iff (!rst_n) tab_alloc_valid |-> pwr_alloc_stream == 2'd2);
  a_one_data_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(tab_wd_valid && img_wd_valid));
  a_one_result :
  assert property (@(posedge clk) disable iff (!rst_n) !(tab_pres_valid && img_pres_valid));
  a_table_programs_before_stop :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      tab_prg_valid
  ) |-> !pwr_stop && pwr_open);
  a_table_tag :
  assert property (@(posedge clk) disable iff (!rst_n) tab_prg_valid |-> pwr_prg_tag[7:4] == 4'b1000);

  // Every failed program of the unit gives exactly one program-failure entry in the next cycle,
  // with the page pair of its command, and no entry comes without a failed program
  logic [28:0] program_pfa_q [256];
  logic [31:0] failed_info_q;

  always_ff @(posedge clk) begin
    if (pwr_prg_valid && sch_pwr_prg_ready) program_pfa_q[pwr_prg_tag] <= pwr_prg_pfa;
    failed_info_q <= {3'b000, program_pfa_q[sch_pwr_cpl_tag][28:3], 3'b000};
  end

  a_program_fail_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_pwr_cpl_valid && !sch_pwr_cpl_pass |=> pwr_err_valid && pwr_err_code == 4'd3 &&
      pwr_err_info == failed_info_q);
  a_program_log_after_fail :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_err_valid |-> $past(
      sch_pwr_cpl_valid && !sch_pwr_cpl_pass
  ));
  c_program_fail_logged :
  cover property (@(posedge clk) disable iff (!rst_n) pwr_err_valid);

  // Restores reach the block manager only before its erases start, and a flush waits for its copies
  a_restore_before_go :
  assert property (@(posedge clk) disable iff (!rst_n) tab_mark_valid |-> restore_busy && !blk_go_q);
  a_flush_ack_after_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) flush_ack |-> evc_flush_ack);
  a_table_reads_open :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_tab_rd_valid |-> pwr_open);

  // Power-loss NAND reads carry the power client
  a_nrd_client :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_nrd_valid |-> pwr_nrd_tag[7:5] == 3'd4);

  // Write data only follow a granted write request, and the count never wraps
  a_dmw_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_dmw_valid |-> wr_pending_q != 4'd0);
  a_pending_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      dmq_take && pwr_dmq_write && !dmw_take_last |-> wr_pending_q != 4'hF);

  // Recovery order: scan, block states, image reload, then the port
  a_one_scan_start :
  assert property (@(posedge clk) disable iff (!rst_n) scan_start_q |=> always !scan_start_q);
  a_reload_after_rebuild :
  assert property (@(posedge clk) disable iff (!rst_n) img_rcv_start_q |-> rebuilt && !blk_go_q);
  a_marks_before_go :
  assert property (@(posedge clk) disable iff (!rst_n) scn_mark_valid |-> !blk_go_q);
  a_open_after_go :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_open |-> blk_go_q);

  // Recovery writes L2P in DRAM only while no mapping operation can cache it
  a_rebuild_without_map_ops :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_cnt_valid |-> !pwr_map_valid && !pwr_open);

  // A power failure before the port opens leaves NAND alone
  a_no_scan_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(scn_nrd_valid) |-> !pwr_stop);
  a_image_stop_only_open :
  assert property (@(posedge clk) disable iff (!rst_n) img_stop |-> pwr_open);
  a_no_open_while_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(pwr_open) |-> !pwr_stop);
  a_drain_done_held :
  assert property (@(posedge clk) disable iff (!rst_n) drain_done |=> drain_done);
  a_drain_done_needs_stop :
  assert property (@(posedge clk) disable iff (!rst_n) drain_done |-> pwr_stop);

  // Controls are known
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        pwr_nrd_valid,
        pwr_map_valid,
        pwr_dmq_valid,
        pwr_dmw_valid,
        pwr_mark_valid,
        drain_done,
        pwr_open
      }
  ));

  c_stop_before_open :
  cover property (@(posedge clk) disable iff (!rst_n) pwr_stop && !pwr_open);
  c_opened :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(pwr_open));
  c_table_restored :
  cover property (@(posedge clk) disable iff (!rst_n) tab_mark_valid && pwr_mark_kind == 3'd3);
  c_table_program :
  cover property (@(posedge clk) disable iff (!rst_n) tab_prg_valid && sch_pwr_prg_ready);

endmodule

bind iol_power iol_power_chk u_iol_power_chk (.*);
