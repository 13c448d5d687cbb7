// Mapping checker

module iol_map_chk #(
    parameter int NUM_DIES = 16,
    parameter int BLOCKS = 2048,
    parameter int MAP_LINES = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic map_ready,
    // client ports
    input logic map_mis_ready,
    input logic map_pgw_ready,
    input logic map_gc_ready,
    input logic map_pwr_ready,
    input logic map_mis_rsp_valid,
    input logic map_pgw_rsp_valid,
    input logic map_gc_rsp_valid,
    input logic map_pwr_rsp_valid,
    // DRAM port
    input logic map_dmq_valid,
    input logic drm_map_dmq_ready,
    input logic map_dmq_write,
    input logic [33:0] map_dmq_addr,
    input logic [3:0] map_dmq_len,
    input logic [7:0] map_dmq_tag,
    input logic map_dmw_valid,
    input logic drm_map_dmw_ready,
    input logic [255:0] map_dmw_data,
    input logic [31:0] map_dmw_strb,
    input logic map_dmw_last,
    input logic map_blk_vc_valid,
    input logic [14:0] map_blk_vc_block,
    input logic [14:0] map_blk_vc_count,
    input logic map_blk_vc_idle,
    // pipeline
    input logic s1_valid_q,
    input logic [1:0] s1_kind_q,
    input logic [1:0] s1_client_q,
    input logic s2_valid_q,
    input logic [1:0] s2_kind_q,
    input logic [1:0] s2_client_q,
    input logic s2_hit_q,
    input logic s2_write,
    input logic count_job_valid,
    input logic job_ready,
    input logic append_ready,
    input logic [3:0] parked_valid_q,
    input logic [3:0] parked_ready_q,
    input logic [3:0] eng_state_q,
    // count unit
    input logic count_step,
    input logic [1:0] count_vdelta,
    input logic [1:0] count_rdelta,
    input logic [14:0] count_vcount,
    input logic [7:0] count_rcount
);

  localparam logic [1:0] KIND_CLIENT = 2'd0;
  localparam logic [1:0] DELTA_UP = 2'd1;
  localparam logic [1:0] DELTA_DOWN = 2'd2;
  localparam logic [3:0] ENG_IDLE = 4'd0;

  logic [3:0] rsp_valid;
  assign rsp_valid = {map_pwr_rsp_valid, map_gc_rsp_valid, map_pgw_rsp_valid, map_mis_rsp_valid};

  // No transfer before initialization
  a_quiet_in_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !map_ready |-> !map_mis_ready && !map_pgw_ready && !map_gc_ready && !map_pwr_ready &&
      rsp_valid == 4'd0 && !map_blk_vc_valid);

  // One response per cycle from the single execute stage
  a_one_response :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rsp_valid));

  // One unresolved operation per client, so responses keep request order
  a_client_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_valid_q && s2_valid_q && s1_kind_q == KIND_CLIENT && s2_kind_q == KIND_CLIENT &&
      s1_client_q == s2_client_q |-> s2_hit_q);
  for (genvar c = 0; c < 4; c++) begin : g_parked
    a_parked_alone :
    assert property (@(posedge clk) disable iff (!rst_n)
        parked_valid_q[c] && !parked_ready_q[c] |->
        !(s1_valid_q && s1_kind_q == KIND_CLIENT && s1_client_q == c));
    a_ready_needs_park :
    assert property (@(posedge clk) disable iff (!rst_n) parked_ready_q[c] |-> parked_valid_q[c]);
  end

  // Queues behind the execute stage never overflow
  a_job_room :
  assert property (@(posedge clk) disable iff (!rst_n) count_job_valid |-> job_ready);
  a_append_room :
  assert property (@(posedge clk) disable iff (!rst_n) s2_write |-> append_ready);

  // Counts never wrap
  a_vcount_floor :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_step && count_vdelta == DELTA_DOWN |-> count_vcount != 0);
  a_rcount_floor :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_step && count_rdelta == DELTA_DOWN |-> count_rcount != 0);
  a_vcount_ceiling :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_step && count_vdelta == DELTA_UP |-> count_vcount != '1);
  a_rcount_ceiling :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_step && count_rdelta == DELTA_UP |-> count_rcount != '1);
  a_vc_block_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_blk_vc_valid |-> int'(map_blk_vc_block[14:11]) < NUM_DIES &&
      int'(map_blk_vc_block[10:0]) < BLOCKS);

  // DRAM requests hold while stalled, are beat aligned and stay inside 4 KiB
  a_dmq_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_dmq_valid && !drm_map_dmq_ready |=> map_dmq_valid &&
      $stable(
      {map_dmq_write, map_dmq_addr, map_dmq_len, map_dmq_tag}
  ));
  a_dmw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_dmw_valid && !drm_map_dmw_ready |=> map_dmw_valid &&
      $stable(
      {map_dmw_data, map_dmw_strb, map_dmw_last}
  ));
  a_dmq_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) map_dmq_valid |-> map_dmq_addr[4:0] == 5'd0);
  a_dmq_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_dmq_valid |-> int'(map_dmq_addr[11:5]) + int'(map_dmq_len) < 128);

  // Controls are known
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {map_ready, rsp_valid, map_dmq_valid, map_dmw_valid, map_blk_vc_valid}
  ));

  // Hits flow while a line fill is outstanding
  c_hit_during_fill :
  cover property (@(posedge clk) disable iff (!rst_n)
      eng_state_q != ENG_IDLE && s2_valid_q && s2_kind_q == KIND_CLIENT && s2_hit_q);
  c_two_parked :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(parked_valid_q) >= 2);

endmodule

bind iol_map iol_map_chk #(
    .NUM_DIES (NUM_DIES),
    .BLOCKS   (BLOCKS),
    .MAP_LINES(MAP_LINES)
) u_iol_map_chk (
    .*,
    .count_step  (u_count.step_c1_q),
    .count_vdelta(u_count.vdelta_c1_q),
    .count_rdelta(u_count.rdelta_c1_q),
    .count_vcount(u_count.vcount_c1),
    .count_rcount(u_count.rcount_c1)
);
