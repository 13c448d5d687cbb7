// Frame directory checker

module iol_dir_chk #(
    parameter int NUM_SETS = 2048
) (
    input logic clk,
    input logic rst_n,
    input logic init_busy_q,
    input logic hst_dop_valid,
    input logic hst_dop_ready,
    input logic hst_dop_write,
    input logic [28:0] hst_dop_lfn,
    input logic [5:0] hst_dop_line,
    input logic [7:0] hst_dop_tag,
    input logic [63:0] hst_dop_bmask,
    input logic mis_dop_valid,
    input logic mis_dop_ready,
    input logic [3:0] mis_dop_code,
    input logic [28:0] mis_dop_lfn,
    input logic evc_dop_valid,
    input logic evc_dop_ready,
    input logic [3:0] evc_dop_code,
    input logic [28:0] evc_dop_lfn,
    input logic pgw_dop_valid,
    input logic pgw_dop_ready,
    input logic [3:0] pgw_dop_code,
    input logic [28:0] pgw_dop_lfn,
    input logic gc_dop_valid,
    input logic gc_dop_ready,
    input logic [3:0] gc_dop_code,
    input logic [28:0] gc_dop_lfn,
    input logic pwr_dop_valid,
    input logic pwr_dop_ready,
    input logic [3:0] pwr_dop_code,
    input logic [28:0] pwr_dop_lfn,
    input logic dir_hst_rsp_valid,
    input logic [2:0] dir_hst_rsp_code,
    input logic dir_mis_rsp_valid,
    input logic dir_evc_rsp_valid,
    input logic dir_pgw_rsp_valid,
    input logic dir_gc_rsp_valid,
    input logic dir_pwr_rsp_valid,
    input logic dir_mis_valid,
    input logic [2:0] dir_mis_code,
    input logic dir_drd_valid,
    input logic dir_dwr_valid,
    input logic dir_evc_demand_valid,
    input logic s2_valid_q,
    input logic [15:0] match_s2,
    input logic [28:0] s2_lfn_q,
    input logic report_s2,
    input logic [28:0] rsp_lfn_s2,
    input logic [134+29-$clog2(NUM_SETS):0] word_new_s2
);

  localparam int SET_BITS = $clog2(NUM_SETS);
  localparam int TAG_LSB = 134;

  localparam logic [2:0] DRSP_HIT = 3'd0;
  localparam logic [2:0] DRSP_MISS = 3'd1;
  localparam logic [2:0] DRSP_AROUND = 3'd2;
  localparam logic [2:0] DRSP_REFUSED = 3'd3;
  localparam logic [2:0] MEV_READ_AROUND = 3'd2;

  logic [4:0] bg_valid;
  logic [4:0] bg_ready;
  logic [4:0] bg_take;
  logic hst_take;
  logic any_ready;
  logic any_output;

  assign bg_valid = {pwr_dop_valid, gc_dop_valid, pgw_dop_valid, evc_dop_valid, mis_dop_valid};
  assign bg_ready = {pwr_dop_ready, gc_dop_ready, pgw_dop_ready, evc_dop_ready, mis_dop_ready};
  assign bg_take = bg_valid & bg_ready;
  assign hst_take = hst_dop_valid && hst_dop_ready;
  assign any_ready = hst_dop_ready || (|bg_ready);
  assign any_output = dir_hst_rsp_valid || dir_mis_rsp_valid || dir_evc_rsp_valid ||
      dir_pgw_rsp_valid || dir_gc_rsp_valid || dir_pwr_rsp_valid || dir_mis_valid ||
      dir_drd_valid || dir_dwr_valid || dir_evc_demand_valid;

  // Nothing moves in reset or before the ways are cleared
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !any_ready && !any_output);
  a_closed_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) init_busy_q |-> !any_ready);

  // One operation per cycle, host first
  a_one_take :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({hst_take, bg_take}));
  a_host_first :
  assert property (@(posedge clk) disable iff (!rst_n) hst_take |-> bg_ready == 5'b0);

  // Every operation is answered three cycles later on its own port
  a_hst_answer :
  assert property (@(posedge clk) disable iff (!rst_n) hst_take |-> ##3 dir_hst_rsp_valid);
  a_mis_answer :
  assert property (@(posedge clk) disable iff (!rst_n) bg_take[0] |-> ##3 dir_mis_rsp_valid);
  a_evc_answer :
  assert property (@(posedge clk) disable iff (!rst_n) bg_take[1] |-> ##3 dir_evc_rsp_valid);
  a_pgw_answer :
  assert property (@(posedge clk) disable iff (!rst_n) bg_take[2] |-> ##3 dir_pgw_rsp_valid);
  a_gc_answer :
  assert property (@(posedge clk) disable iff (!rst_n) bg_take[3] |-> ##3 dir_gc_rsp_valid);
  a_pwr_answer :
  assert property (@(posedge clk) disable iff (!rst_n) bg_take[4] |-> ##3 dir_pwr_rsp_valid);
  a_hst_asked :
  assert property (@(posedge clk) disable iff (!rst_n) dir_hst_rsp_valid |-> $past(hst_take, 3));

  // Side effects belong to host results
  a_read_is_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_drd_valid |-> dir_hst_rsp_valid && dir_hst_rsp_code == DRSP_HIT);
  a_write_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_dwr_valid |-> dir_hst_rsp_valid &&
      (dir_hst_rsp_code == DRSP_HIT || dir_hst_rsp_code == DRSP_MISS));
  a_one_dram_request :
  assert property (@(posedge clk) disable iff (!rst_n) !(dir_drd_valid && dir_dwr_valid));
  a_event_from_host :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_mis_valid |-> dir_hst_rsp_valid &&
      (dir_hst_rsp_code == DRSP_MISS || dir_hst_rsp_code == DRSP_AROUND));
  a_around_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_hst_rsp_valid && dir_hst_rsp_code == DRSP_AROUND |->
      dir_mis_valid && dir_mis_code == MEV_READ_AROUND);
  a_demand_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_evc_demand_valid |-> dir_hst_rsp_valid &&
      (dir_hst_rsp_code == DRSP_REFUSED || dir_hst_rsp_code == DRSP_AROUND));

  // A frame sits in at most one way of its set
  a_one_match :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid_q |-> $onehot0(match_s2));

  // A response names the frame of the word it reports, else the frame it was given
  a_rsp_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid_q |-> rsp_lfn_s2 == (report_s2 ?
      {word_new_s2[TAG_LSB+:29-SET_BITS], s2_lfn_q[SET_BITS-1:0]} : s2_lfn_q));

  // Requests hold until taken
  a_hst_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      hst_dop_valid && !hst_dop_ready |=> hst_dop_valid &&
      $stable(
      {hst_dop_write, hst_dop_lfn, hst_dop_line, hst_dop_tag, hst_dop_bmask}
  ));
  a_mis_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mis_dop_valid && !mis_dop_ready |=> mis_dop_valid && $stable(
      {mis_dop_code, mis_dop_lfn}
  ));
  a_evc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      evc_dop_valid && !evc_dop_ready |=> evc_dop_valid && $stable(
      {evc_dop_code, evc_dop_lfn}
  ));
  a_pgw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      pgw_dop_valid && !pgw_dop_ready |=> pgw_dop_valid && $stable(
      {pgw_dop_code, pgw_dop_lfn}
  ));
  a_gc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_dop_valid && !gc_dop_ready |=> gc_dop_valid && $stable(
      {gc_dop_code, gc_dop_lfn}
  ));
  a_pwr_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwr_dop_valid && !pwr_dop_ready |=> pwr_dop_valid && $stable(
      {pwr_dop_code, pwr_dop_lfn}
  ));

  // Controls are known
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {any_ready, any_output, hst_take, bg_take}
  ));

endmodule

bind iol_dir iol_dir_chk #(.NUM_SETS(NUM_SETS)) u_iol_dir_chk (.*);
