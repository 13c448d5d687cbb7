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
    input logic s2_valid_q,
    input logic [1:0] s2_kind_q,
    input logic s2_replay_q,
    input logic s2_do,
    input logic s2_write,
    input logic s2_append,
    input logic s2_alloc,
    input logic s2_fg,
    input logic s2_retarget,
    input logic s2_resolve,
    input logic s2_evict,
    input logic wb_look_match,
    input logic count_job_valid,
    input logic job_ready,
    input logic append_ready,
    input logic take,
    input logic in_ready,
    input logic [3:0] unres_q,
    input logic [5:0] park_free,
    input logic [4:0] regs_free,
    input logic [4:0] bg_regs_free,
    // miss registers and write-back buffer
    input logic [23:0] reg_valid,
    input logic [23:0] reg_free_now,
    input logic [4:0] reg_bg_used,
    input logic [24:0] reg_line[0:23],
    input logic [2:0] reg_state[0:23],
    input logic fill_rd_valid,
    input logic fill_rd_ready,
    input logic [24:0] fill_rd_line,
    input logic [7:0] fill_rd_tag,
    input logic [7:0] wb_valid_q,
    input logic [24:0] wb_line_q[0:7],
    input logic [3:0] wb_count,
    // count unit
    input logic count_step,
    input logic [1:0] count_vdelta,
    input logic [1:0] count_rdelta,
    input logic [14:0] count_vcount,
    input logic [7:0] count_rcount
);

  localparam int INDEX_W = $clog2(MAP_LINES);
  localparam logic [2:0] ST_DATA = 3'd3;
  localparam logic [1:0] DELTA_UP = 2'd1;
  localparam logic [1:0] DELTA_DOWN = 2'd2;

  logic [3:0] rsp_valid;
  assign rsp_valid = {map_pwr_rsp_valid, map_gc_rsp_valid, map_pgw_rsp_valid, map_mis_rsp_valid};

  // No transfer before initialization
  a_quiet_in_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !map_ready |-> !map_mis_ready && !map_pgw_ready && !map_gc_ready && !map_pwr_ready &&
      rsp_valid == 4'd0 && !map_blk_vc_valid);

  // One acceptance and one response per cycle
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({map_mis_ready, map_pgw_ready, map_gc_ready, map_pwr_ready}));
  a_one_response :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rsp_valid));
  a_input_room :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> in_ready);
  a_resolve_counted :
  assert property (@(posedge clk) disable iff (!rst_n) s2_resolve |-> unres_q != 0);

  // A parking or allocating operation always finds its entry and register
  a_park_room :
  assert property (@(posedge clk) disable iff (!rst_n) s2_append |-> park_free != 0);
  a_reg_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_alloc |-> regs_free != 0 && (s2_fg || bg_regs_free != 0));
  a_bg_cap :
  assert property (@(posedge clk) disable iff (!rst_n) reg_bg_used <= 5'd8);
  a_one_free :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(reg_free_now));

  // At most one register owns an index
  logic index_shared;
  always_comb begin
    index_shared = 1'b0;
    for (int i = 0; i < 24; i++) begin
      for (int j = i + 1; j < 24; j++) begin
        if (reg_valid[i] && reg_valid[j] &&
            reg_line[i][INDEX_W-1:0] == reg_line[j][INDEX_W-1:0])
          index_shared = 1'b1;
      end
    end
  end
  a_index_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !index_shared);

  // No line read passes a write-back of the same line
  logic read_hits_wb;
  always_comb begin
    read_hits_wb = 1'b0;
    for (int e = 0; e < 8; e++) begin
      if (wb_valid_q[e] && wb_line_q[e] == fill_rd_line) read_hits_wb = 1'b1;
    end
  end
  a_read_after_wb :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_rd_valid && fill_rd_ready |-> !read_hits_wb);
  a_wb_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wb_count <= 4'd8);
  a_fill_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_rd_valid && !fill_rd_ready |=> fill_rd_valid &&
      $stable(
      {fill_rd_line, fill_rd_tag}
  ));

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

  logic [23:0] state_is_data;
  always_comb begin
    for (int r = 0; r < 24; r++) state_is_data[r] = reg_valid[r] && reg_state[r] == ST_DATA;
  end

  // Hits flow while line fills are outstanding
  c_hit_during_fill :
  cover property (@(posedge clk) disable iff (!rst_n)
      (|reg_valid) && s2_do && !s2_replay_q);
  c_two_parked :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(reg_valid) >= 2);
  c_sixteen_reads :
  cover property (@(posedge clk) disable iff (!rst_n)
      $countones(state_is_data) >= 16);
  c_wb_match :
  cover property (@(posedge clk) disable iff (!rst_n) s2_evict && wb_look_match);
  c_retarget :
  cover property (@(posedge clk) disable iff (!rst_n) s2_retarget);

endmodule

bind iol_map iol_map_chk #(
    .NUM_DIES (NUM_DIES),
    .BLOCKS   (BLOCKS),
    .MAP_LINES(MAP_LINES)
) u_iol_map_chk (
    .*,
    .take(u_in.take),
    .in_ready(u_in.in_ready),
    .unres_q(u_in.unres_q),
    .reg_valid(u_miss.valid_q),
    .reg_free_now(u_miss.free_now),
    .reg_bg_used(u_miss.bg_used_q),
    .reg_line(u_miss.line_q),
    .fill_rd_line(u_miss.line_q[u_miss.fill_reg_c]),
    .reg_state(u_miss.state_q),
    .wb_valid_q(u_wb.valid_q),
    .wb_line_q(u_wb.line_q),
    .count_step  (u_count.step_c1_q),
    .count_vdelta(u_count.vdelta_c1_q),
    .count_rdelta(u_count.rdelta_c1_q),
    .count_vcount(u_count.vcount_c1),
    .count_rcount(u_count.rcount_c1)
);
