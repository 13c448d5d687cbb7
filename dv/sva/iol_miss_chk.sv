// Miss handler checker

module iol_miss_chk #(
    parameter int MISS_ENTRIES = 32
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input logic         dir_mis_valid,
    input logic [  2:0] dir_mis_code,
    input logic         mis_dir_space,
    input logic         mis_dir_credit,
    input logic         mis_dop_valid,
    input logic         mis_dop_ready,
    input logic [  3:0] mis_dop_code,
    input logic [ 28:0] mis_dop_lfn,
    input logic [  3:0] mis_dop_way,
    input logic [ 63:0] mis_dop_mask,
    input logic [ 63:0] mis_dop_mask2,
    input logic [  3:0] mis_dop_flags,
    input logic         dir_mis_rsp_valid,
    input logic         mis_hst_replay_valid,
    input logic         mis_hrd_valid,
    input logic         mis_hrd_ready,
    input logic [  6:0] mis_hrd_tag,
    input logic         mis_hrd_beat,
    input logic [255:0] mis_hrd_data,
    input logic         mis_hrd_err,
    input logic         mis_map_valid,
    input logic         map_mis_ready,
    input logic [  2:0] mis_map_code,
    input logic [ 28:0] mis_map_lfn,
    input logic [ 28:0] mis_map_pfa,
    input logic [  7:0] mis_map_tag,
    input logic         mis_nrd_valid,
    input logic         sch_mis_nrd_ready,
    input logic [ 28:0] mis_nrd_pfa,
    input logic [  7:0] mis_nrd_fmask,
    input logic [  7:0] mis_nrd_tag,
    input logic         sch_mis_rd_valid,
    input logic         mis_rd_ready,
    input logic         sch_mis_rd_last,
    input logic [ 11:0] sch_mis_rd_user,
    input logic         mis_dmq_valid,
    input logic         drm_mis_dmq_ready,
    input logic [ 33:0] mis_dmq_addr,
    input logic [  3:0] mis_dmq_len,
    input logic [  7:0] mis_dmq_tag,
    input logic         mis_dmw_valid,
    input logic         drm_mis_dmw_ready,
    input logic [255:0] mis_dmw_data,
    input logic [ 31:0] mis_dmw_strb,
    input logic         mis_dmw_last,
    input logic         drm_mis_dmb_valid,
    input logic [  7:0] drm_mis_dmb_tag,
    input logic         mis_err_valid,

    // Internals
    input logic                            evq_in_ready,
    input logic                            arq_in_ready,
    input logic                            evq_pop,
    input logic [                     2:0] s0_code,
    input logic                            s0_new,
    input logic                            s0_hit,
    input logic [$clog2(MISS_ENTRIES)-1:0] s0_hit_id,
    input logic [        MISS_ENTRIES-1:0] ent_free_vec,
    input logic [                     3:0] ent_state_q    [MISS_ENTRIES],
    input logic                            s1_wait,
    input logic [                     6:0] s1_rtag_q,
    input logic                            s1_orphan,
    input logic                            s2_bypass_q,
    input logic                            s2_part_q,
    input logic [                   127:0] wt_valid_q,
    input logic [                   127:0] rp_match,
    input logic                            rp_done,
    input logic                            rp_fire,
    input logic [                     6:0] rp_tag,
    input logic                            rx_active,
    input logic [                     7:0] rx_beat,
    input logic [                     7:0] rx_tag,
    input logic                            dop_wait,
    input logic [                     6:0] ctx_out0,
    input logic [                     6:0] ctx_out1,
    input logic                            rx_head_valid,
    input logic [$clog2(MISS_ENTRIES)-1:0] head_id,
    input logic [        MISS_ENTRIES-1:0] ent_release_q,
    input logic [        MISS_ENTRIES-1:0] ent_early_q,
    input logic                            fill_read,
    input logic                            fill_arrived,
    input logic                            fill_free,
    input logic                            fill_free_buf,
    input logic [                     1:0] rx_buf_busy,
    input logic [        MISS_ENTRIES-1:0] ent_lookup_vec,
    input logic [        MISS_ENTRIES-1:0] ent_nrd_vec,
    input logic [        MISS_ENTRIES-1:0] lookup_oldest,
    input logic [        MISS_ENTRIES-1:0] nrd_oldest,
    input logic [        MISS_ENTRIES-1:0] lookup_pick_q,
    input logic [        MISS_ENTRIES-1:0] nrd_pick_q,
    input logic [        MISS_ENTRIES-1:0] ent_nrd_held_q,
    input logic                            lookup_take,
    input logic                            nrd_take_ent,
    input logic [        MISS_ENTRIES-1:0] ent_finding_vec,
    input logic [                    11:0] ent_age_q      [MISS_ENTRIES],
    input logic [                    31:0] aro_finding_vec,
    input logic [                    31:0] as_nrd_held_q,
    input logic [                    31:0] as_nrd_grant,
    input logic [                    11:0] as_age_q       [          32],
    input logic [                     2:0] as_state_q     [          32],
    input logic                            aro_nrd_take

);

  localparam logic [2:0] MEV_READ_AROUND = 3'd2;
  localparam logic [2:0] MEV_PART_MERGE = 3'd3;
  localparam logic [3:0] ES_NAND_WAIT = 4'd4;
  localparam logic [3:0] ES_WRITING = 4'd10;
  localparam logic [3:0] DOP_FILL_CLOSE = 4'd3;
  localparam int DFLAG_POISON = 1;
  localparam int PACKET_BEATS = 130;

  // Nothing leaves the unit in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !mis_dop_valid && !mis_map_valid && !mis_nrd_valid &&
      !mis_dmq_valid && !mis_dmw_valid && !mis_hrd_valid && !mis_hst_replay_valid &&
      !mis_dir_credit && !mis_rd_ready && !mis_err_valid && !mis_dir_space);

  // Requests hold while stalled
  a_dop_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mis_dop_valid && !mis_dop_ready |=> mis_dop_valid &&
      $stable(
      {mis_dop_code, mis_dop_lfn, mis_dop_way, mis_dop_mask, mis_dop_mask2, mis_dop_flags}
  ));
  a_map_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mis_map_valid && !map_mis_ready |=> mis_map_valid &&
      $stable(
      {mis_map_code, mis_map_lfn, mis_map_pfa, mis_map_tag}
  ));
  a_nrd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mis_nrd_valid && !sch_mis_nrd_ready |=> mis_nrd_valid &&
      $stable(
      {mis_nrd_pfa, mis_nrd_fmask, mis_nrd_tag}
  ));
  // Entry ages form one order, so exactly one waiting entry is the oldest
  a_lookup_oldest_one :
  assert property (@(posedge clk) disable iff (!rst_n) (|ent_lookup_vec) |-> $onehot(
      lookup_oldest
  ));
  a_nrd_oldest_one :
  assert property (@(posedge clk) disable iff (!rst_n) (|ent_nrd_vec) |-> $onehot(nrd_oldest));

  // The registered pick that goes out is the oldest waiting entry of this cycle
  a_lookup_pick_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_take |-> lookup_pick_q == lookup_oldest);
  a_nrd_pick_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) nrd_take_ent |-> nrd_pick_q == nrd_oldest);

  // An entry held behind an older lookup sends no NAND read
  a_nrd_not_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      nrd_take_ent |-> (nrd_pick_q & ent_nrd_held_q) == '0);

  // Recompute the NAND read holds from the event stamps of both kinds
  // An entry and a read-around stamped in the same cycle count the entry as older.
  function automatic logic stamp_before(input logic [11:0] first, input logic [11:0] second);
    logic [11:0] gap;
    gap = second - first;
    return !gap[11] && gap != 12'd0;
  endfunction

  logic [MISS_ENTRIES-1:0] ent_blocked_q;
  logic [31:0] aro_blocked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_blocked_q <= '0;
      aro_blocked_q <= '0;
    end else begin
      for (int e = 0; e < MISS_ENTRIES; e++) begin
        ent_blocked_q[e] <= 1'b0;
        for (int f = 0; f < MISS_ENTRIES; f++) begin
          if (ent_finding_vec[f] && stamp_before(ent_age_q[f], ent_age_q[e])) begin
            ent_blocked_q[e] <= 1'b1;
          end
        end
        for (int s = 0; s < 32; s++) begin
          if (aro_finding_vec[s] && stamp_before(as_age_q[s], ent_age_q[e])) begin
            ent_blocked_q[e] <= 1'b1;
          end
        end
      end
      for (int s = 0; s < 32; s++) begin
        aro_blocked_q[s] <= 1'b0;
        for (int t = 0; t < 32; t++) begin
          if (aro_finding_vec[t] && stamp_before(as_age_q[t], as_age_q[s])) begin
            aro_blocked_q[s] <= 1'b1;
          end
        end
        for (int e = 0; e < MISS_ENTRIES; e++) begin
          if (ent_finding_vec[e] && !stamp_before(as_age_q[s], ent_age_q[e])) begin
            aro_blocked_q[s] <= 1'b1;
          end
        end
      end
    end
  end

  // No NAND read leaves while an older entry or read-around looks up its address
  a_nrd_entry_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      nrd_take_ent |-> (nrd_pick_q & ent_blocked_q) == '0);
  a_aro_nrd_not_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      aro_nrd_take |-> (as_nrd_grant & as_nrd_held_q) == '0);
  a_aro_nrd_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      aro_nrd_take |-> (as_nrd_grant & aro_blocked_q) == '0);

  // Count the held reads of each kind
  localparam logic [3:0] ES_READ = 4'd3;
  localparam logic [2:0] AS_READ = 3'd3;
  logic [31:0] aro_waiting;
  logic [MISS_ENTRIES-1:0] ent_reading;
  longint unsigned aro_sent = 0;
  longint unsigned aro_held_cycles = 0;
  longint unsigned aro_held_by_entry_cycles = 0;
  longint unsigned entry_held_by_aro_cycles = 0;
  logic [31:0] aro_held_by_entry_vec;
  logic [MISS_ENTRIES-1:0] entry_held_by_aro_vec;

  always_comb begin
    for (int s = 0; s < 32; s++) aro_waiting[s] = as_state_q[s] == AS_READ;
    for (int e = 0; e < MISS_ENTRIES; e++) ent_reading[e] = ent_state_q[e] == ES_READ;
    for (int s = 0; s < 32; s++) begin
      aro_held_by_entry_vec[s] = 1'b0;
      for (int e = 0; e < MISS_ENTRIES; e++) begin
        if (ent_finding_vec[e] && !stamp_before(as_age_q[s], ent_age_q[e])) begin
          aro_held_by_entry_vec[s] = 1'b1;
        end
      end
    end
    for (int e = 0; e < MISS_ENTRIES; e++) begin
      entry_held_by_aro_vec[e] = 1'b0;
      for (int s = 0; s < 32; s++) begin
        if (aro_finding_vec[s] && stamp_before(as_age_q[s], ent_age_q[e])) begin
          entry_held_by_aro_vec[e] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (aro_nrd_take) aro_sent <= aro_sent + 1;
      aro_held_cycles <= aro_held_cycles + longint'($countones(as_nrd_held_q & aro_waiting));
      aro_held_by_entry_cycles <= aro_held_by_entry_cycles + longint'($countones(
          aro_held_by_entry_vec & aro_waiting
      ));
      entry_held_by_aro_cycles <= entry_held_by_aro_cycles + longint'($countones(
          entry_held_by_aro_vec & ent_reading
      ));
    end
  end

  final begin
    $display("miss checker: %0d read-around NAND reads, held %0d slot cycles (%0d behind entries)",
             aro_sent, aro_held_cycles, aro_held_by_entry_cycles);
    $display("miss checker: entry NAND reads held %0d entry cycles behind read-arounds",
             entry_held_by_aro_cycles);
  end

  a_dmq_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mis_dmq_valid && !drm_mis_dmq_ready |=> mis_dmq_valid &&
      $stable(
      {mis_dmq_addr, mis_dmq_len, mis_dmq_tag}
  ));
  a_dmw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mis_dmw_valid && !drm_mis_dmw_ready |=> mis_dmw_valid &&
      $stable(
      {mis_dmw_data, mis_dmw_strb, mis_dmw_last}
  ));
  a_hrd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mis_hrd_valid && !mis_hrd_ready |=> mis_hrd_valid &&
      $stable(
      {mis_hrd_tag, mis_hrd_beat, mis_hrd_data, mis_hrd_err}
  ));

  // Read-around lines go out as two beats
  a_hrd_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      mis_hrd_valid && mis_hrd_ready && !mis_hrd_beat |=> mis_hrd_valid && mis_hrd_beat &&
      $stable(
      mis_hrd_tag
  ));

  // One frame per NAND read, from its own address
  a_nrd_one_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      mis_nrd_valid |-> mis_nrd_fmask == (8'h01 << mis_nrd_pfa[2:0]));

  // The directory never overruns the event queues
  a_event_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_mis_valid |-> ((dir_mis_code == MEV_READ_AROUND) ? arq_in_ready : evq_in_ready));

  // A new entry always finds a free one, because the directory holds credits
  a_new_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) evq_pop && s0_new |-> |ent_free_vec);

  // A merge always finds its entry, and never one whose byte masks are being written
  a_merge_hits :
  assert property (@(posedge clk) disable iff (!rst_n)
      evq_pop && s0_code == MEV_PART_MERGE |-> s0_hit);
  a_no_merge_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      evq_pop && s0_code == MEV_PART_MERGE && s0_hit |-> ent_state_q[s0_hit_id] != ES_WRITING);

  // A read tag waits at most once, and is replayed once
  a_waiter_unique :
  assert property (@(posedge clk) disable iff (!rst_n) s1_wait |-> !wt_valid_q[s1_rtag_q]);
  a_replay_waiter :
  assert property (@(posedge clk) disable iff (!rst_n) rp_fire |-> wt_valid_q[rp_tag]);
  a_free_without_waiters :
  assert property (@(posedge clk) disable iff (!rst_n) rp_done |-> !(|rp_match));
  a_credit_after_free :
  assert property (@(posedge clk) disable iff (!rst_n) rp_done |=> mis_dir_credit);

  // Packets are 130 beats with one tag
  a_packet_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_mis_rd_valid && rx_active |-> sch_mis_rd_user[7:0] == rx_tag);
  a_packet_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_mis_rd_valid && mis_rd_ready && sch_mis_rd_last |-> rx_beat == 8'(PACKET_BEATS - 1));

  // Responses only for requests in flight
  a_dop_response :
  assert property (@(posedge clk) disable iff (!rst_n) dir_mis_rsp_valid |-> dop_wait);
  a_write_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      drm_mis_dmb_valid |-> (drm_mis_dmb_tag[0] ? ctx_out1 : ctx_out0) != 0);

  // A fill starts at a packet head only for an entry that waits for that packet
  a_head_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_head_valid |-> ent_state_q[head_id] == ES_NAND_WAIT);

  // The fill reads only frame buffer beats that have arrived, and frees only a busy buffer
  a_fill_reads_arrived :
  assert property (@(posedge clk) disable iff (!rst_n) fill_read |-> fill_arrived);
  a_fill_frees_busy :
  assert property (@(posedge clk) disable iff (!rst_n) fill_free |-> rx_buf_busy[fill_free_buf]);

  // An early fill releases its reader count before the entry can be freed
  a_release_before_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      ent_release_q != 0 |-> (ent_release_q & ent_free_vec) == 0);
  a_release_early_only :
  assert property (@(posedge clk) disable iff (!rst_n) (ent_release_q & ~ent_early_q) == 0);

  // Controls are known
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        mis_dop_valid,
        mis_map_valid,
        mis_nrd_valid,
        mis_dmq_valid,
        mis_dmw_valid,
        mis_hrd_valid,
        mis_hst_replay_valid,
        mis_dir_credit,
        mis_rd_ready,
        mis_err_valid,
        mis_dir_space
      }
  ));

  c_read_around :
  cover property (@(posedge clk) disable iff (!rst_n) mis_hrd_valid && mis_hrd_ready);
  c_read_around_error :
  cover property (@(posedge clk) disable iff (!rst_n) mis_hrd_valid && mis_hrd_err);
  c_poison_close :
  cover property (@(posedge clk) disable iff (!rst_n)
      mis_dop_valid && mis_dop_code == DOP_FILL_CLOSE && mis_dop_flags[DFLAG_POISON]);
  c_orphan_replay :
  cover property (@(posedge clk) disable iff (!rst_n) s1_orphan);
  c_mask_bypass :
  cover property (@(posedge clk) disable iff (!rst_n) s2_part_q && s2_bypass_q);
  c_both_contexts_writing :
  cover property (@(posedge clk) disable iff (!rst_n) ctx_out0 != 0 && ctx_out1 != 0);

endmodule

bind iol_miss iol_miss_chk #(
    .MISS_ENTRIES(MISS_ENTRIES)
) u_iol_miss_chk (
    .rx_active(u_rx.rx_active_q),
    .rx_beat  (u_rx.rx_beat_q),
    .rx_tag   ({u_rx.rx_client_q, u_rx.rx_index_q}),
    .dop_wait (u_fill.dop_wait_q),
    .ctx_out0 (u_fill.cx_out_q[0]),
    .ctx_out1 (u_fill.cx_out_q[1]),
    .wt_valid_q(u_replay.wt_valid_q),
    .rp_match (u_replay.rp_match),
    .rp_fire  (u_replay.rp_fire),
    .rp_tag   (u_replay.rp_tag),
    .evq_in_ready(u_events.evq_in_ready),
    .arq_in_ready(u_events.arq_in_ready),
    .evq_pop(u_events.evq_pop),
    .s0_code(u_events.s0_code),
    .s0_new(u_events.s0_new),
    .s0_hit(u_events.s0_hit),
    .s0_hit_id(u_events.s0_hit_id),
    .s2_bypass_q(u_events.s2_bypass_q),
    .fill_read(u_fill.fb_rd_en),
    .fill_arrived(u_fill.we_arrived),
    .fill_free(u_fill.fb_free_valid),
    .fill_free_buf(u_fill.fb_free_id),
    .rx_buf_busy(u_rx.rx_buf_busy_q),
    .as_nrd_held_q(u_around.as_nrd_held_q),
    .as_nrd_grant(u_around.as_nrd_grant),
    .as_age_q(u_around.as_age_q),
    .as_state_q(u_around.as_state_q),
    .*
);
