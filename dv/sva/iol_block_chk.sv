// Block manager checker

module iol_block_chk #(
    parameter int NUM_DIES = 16,
    parameter int BLOCKS = 2048,
    parameter int BLK_IDX_W = 11,
    parameter int PAGES = 2048,
    parameter int PAGE_IDX_W = 11
) (
    input logic clk,
    input logic rst_n,
    input logic blk_ready,
    input logic blk_pgw_alloc_ready,
    input logic blk_pwr_alloc_ready,
    input logic blk_gc_vic_ready,
    input logic blk_pgw_alloc_rsp_valid,
    input logic blk_pwr_alloc_rsp_valid,
    // count events, held off by ready
    input logic map_blk_vc_valid,
    input logic blk_map_vc_ready,
    input logic [14:0] map_blk_vc_block,
    input logic [14:0] map_blk_vc_count,
    input logic map_blk_vc_idle,
    input logic [4:0] unused_vc_level,
    // queues without ready
    input logic pgw_pres_valid,
    input logic unused_pres_pgw_in_ready,
    input logic pwr_pres_valid,
    input logic unused_pres_pwr_in_ready,
    input logic sch_blk_cpl_valid,
    input logic unused_cpl_in_ready,
    input logic gc_vic_done_valid,
    input logic unused_vdone_in_ready,
    // erase port
    input logic blk_ers_valid,
    input logic sch_ers_ready,
    input logic [28:0] blk_ers_pfa,
    input logic [7:0] blk_ers_tag,
    // pipeline stage 1
    input logic p1_valid_q,
    input logic [3:0] p1_code_q,
    input logic [3:0] d1,
    input logic [BLK_IDX_W-1:0] p1_blk_q,
    input logic p1_flag_q,
    input logic [2:0] t_state,
    input logic t_idle,
    input logic t_held,
    input logic tbl_we,
    input logic [2:0] new_state,
    input logic erase_issue,
    input logic [BLK_IDX_W-1:0] p1_erase_blk,
    input logic [NUM_DIES-1:0] erasing_q,
    input logic free_we,
    input logic alloc_open,
    input logic [BLK_IDX_W-1:0] alloc_blk,
    input logic alloc_rsp,
    input logic alloc_ok,
    input logic vic_ok,
    input logic init_busy_q,
    input logic pwr_blk_go,
    input logic init_skip,
    input logic die_wants,
    // static wear leveling
    input logic [3:0] t_list,
    input logic retry_q,
    input logic take_alloc_pgw,
    input logic take_alloc_pwr,
    input logic p0_valid,
    input logic [3:0] p0_code,
    input logic [3:0] p0_die,
    input logic pool_read,
    input logic [3:0] pool_die,
    input logic pool_rotate,
    input logic [BLK_IDX_W:0] die_free,
    input logic [NUM_DIES-1:0] wear_need,
    input logic [NUM_DIES-1:0] blk_gc_need,
    // host pacing
    input logic [1:0] p1_stream,
    input logic [NUM_DIES-1:0] host_hold,
    // victim start rule
    input logic [14:0] t_vcount,
    input logic [11:0] reg_gc_reserve,
    input logic [NUM_DIES*4-1:0] open_valid_q,
    input logic [PAGE_IDX_W-1:0] open_page_q[NUM_DIES*4],
    // block table copies
    input logic [3:0] p1_list_q,
    input logic ecount_restore,
    input logic pwr_tab_rd_valid,
    input logic blk_tab_rd_ready,
    input logic blk_tab_rsp_valid
);

  localparam logic [2:0] ST_OPEN = 3'd1;
  localparam logic [2:0] ST_CLOSED = 3'd2;
  localparam logic [2:0] ST_RETIRING = 3'd4;
  localparam logic [2:0] ST_UNKNOWN = 3'd6;
  localparam logic [3:0] OPC_PRES = 4'd1;
  localparam logic [3:0] OPC_ERASE_DONE = 4'd4;
  localparam logic [3:0] OPC_VIC_PICK = 4'd5;
  localparam logic [3:0] OPC_ALLOC = 4'd2;
  localparam logic [3:0] OPC_RESERVE = 4'd8;
  localparam logic [3:0] LIST_BINS = 4'd8;
  localparam logic [1:0] STREAM_HOST = 2'd0;
  localparam int VC_DEPTH = 16;

  // Shadow of which blocks are erased and unused, and which are open
  bit free_shadow [NUM_DIES*BLOCKS];
  bit open_shadow [NUM_DIES*BLOCKS];
  int p1_index;
  int open_index;
  int erase_index;

  assign p1_index = int'(d1) * BLOCKS + int'(p1_blk_q);
  assign open_index = int'(d1) * BLOCKS + int'(alloc_blk);
  assign erase_index = int'(d1) * BLOCKS + int'(p1_erase_blk);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (free_shadow[i]) begin
        free_shadow[i] <= 1'b0;
        open_shadow[i] <= 1'b0;
      end
    end else begin
      if (free_we) free_shadow[p1_index] <= 1'b1;
      if (alloc_open) begin
        free_shadow[open_index] <= 1'b0;
        open_shadow[open_index] <= 1'b1;
      end
      if (p1_valid_q && p1_code_q == OPC_PRES && tbl_we) open_shadow[p1_index] <= 1'b0;
    end
  end

  // No block is ever both free and open
  a_open_from_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_open |-> free_shadow[open_index] && !open_shadow[open_index]);
  a_free_not_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_we |-> !open_shadow[p1_index] && !free_shadow[p1_index]);
  a_erase_not_free_or_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      erase_issue |-> !open_shadow[erase_index] && !free_shadow[erase_index]);

  // Erases: one per die, only of idle closed blocks once started, blank blocks while the die wants them
  a_one_erase_per_die :
  assert property (@(posedge clk) disable iff (!rst_n) erase_issue |-> !erasing_q[d1]);
  a_erase_idle_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      erase_issue && !p1_flag_q |-> t_state == ST_CLOSED && t_idle && !t_held);
  a_init_erase_unknown :
  assert property (@(posedge clk) disable iff (!rst_n)
      erase_issue && p1_flag_q |-> t_state == ST_UNKNOWN && pwr_blk_go);
  a_init_skip_used :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_skip && t_state == ST_UNKNOWN |-> !die_wants);
  a_erase_done_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      p1_valid_q && p1_code_q == OPC_ERASE_DONE |-> erasing_q[d1]);

  // Victims are closed or retiring, never open or held
  a_victim_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      vic_ok |-> (t_state == ST_CLOSED || t_state == ST_RETIRING) && !t_held);

  // A victim starts only when the GC stream of its die has room for all its valid frames,
  // in the rest of the GC open block or in a free block kept by the GC reserve
  int gc_slot;
  int gc_pages_left;
  assign gc_slot = int'(d1) * 4 + 1;
  assign gc_pages_left = open_valid_q[gc_slot] ? PAGES - int'(open_page_q[gc_slot]) : 0;

  a_victim_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      vic_ok |-> (die_free != 0 && reg_gc_reserve != 0) || (int'(t_vcount) <= 8 * gc_pages_left));

  // Static wear leveling: cold victims come from a bin, retries go first, rotation needs a spare
  a_cold_from_bin :
  assert property (@(posedge clk) disable iff (!rst_n)
      p1_valid_q && p1_code_q == OPC_VIC_PICK && p1_flag_q && vic_ok |->
      t_state == ST_CLOSED && t_list < LIST_BINS && !t_held);
  a_retry_first :
  assert property (@(posedge clk) disable iff (!rst_n) take_alloc_pgw || take_alloc_pwr |-> !retry_q);
  a_pool_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      p0_valid && (p0_code == OPC_ALLOC || p0_code == OPC_RESERVE) |-> pool_read && pool_die == p0_die);
  a_rotate_spare :
  assert property (@(posedge clk) disable iff (!rst_n) pool_rotate |-> die_free > 1);
  a_due_die_needs_gc :
  assert property (@(posedge clk) disable iff (!rst_n) blk_ready |-> (wear_need & ~blk_gc_need) == '0);

  // A program result leaves an open block only by closing or retiring it
  a_result_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      p1_valid_q && p1_code_q == OPC_PRES && tbl_we |->
      t_state == ST_OPEN && (new_state == ST_CLOSED || new_state == ST_RETIRING));

  // The count queue never overflows, and a stalled count event holds its data
  a_vc_level :
  assert property (@(posedge clk) disable iff (!rst_n) int'(unused_vc_level) <= VC_DEPTH);
  a_vc_full_stalls :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(unused_vc_level) == VC_DEPTH |-> !blk_map_vc_ready);
  a_vc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_blk_vc_valid && !blk_map_vc_ready |=> map_blk_vc_valid && $stable(
      {map_blk_vc_block, map_blk_vc_count, map_blk_vc_idle}
  ));

  // A held die gets no host page pair
  a_host_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      p1_valid_q && p1_code_q == OPC_ALLOC && p1_stream == STREAM_HOST && host_hold[d1] |->
      !alloc_ok);

  // Queues without ready never overflow
  a_pres_pgw_room :
  assert property (@(posedge clk) disable iff (!rst_n) pgw_pres_valid |-> unused_pres_pgw_in_ready);
  a_pres_pwr_room :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_pres_valid |-> unused_pres_pwr_in_ready);
  a_cpl_room :
  assert property (@(posedge clk) disable iff (!rst_n) sch_blk_cpl_valid |-> unused_cpl_in_ready);
  a_vdone_room :
  assert property (@(posedge clk) disable iff (!rst_n) gc_vic_done_valid |-> unused_vdone_in_ready);

  // Ports stay closed until the block manager is ready
  a_quiet_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      !blk_ready |-> !blk_pgw_alloc_ready && !blk_pwr_alloc_ready && !blk_gc_vic_ready);
  a_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) init_busy_q |-> !blk_ready);
  a_one_alloc_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(blk_pgw_alloc_rsp_valid && blk_pwr_alloc_rsp_valid));

  // Erase commands hold while stalled and carry the erase client tag
  a_ers_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      blk_ers_valid && !sch_ers_ready |=> blk_ers_valid && $stable(
      {blk_ers_pfa, blk_ers_tag}
  ));
  a_ers_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      blk_ers_valid |-> blk_ers_tag[7:5] == 3'd6 && blk_ers_tag[3:0] == blk_ers_pfa[28:25] &&
      blk_ers_pfa[13:0] == 14'd0);

  // Controls are known
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {blk_ready, blk_ers_valid, blk_pgw_alloc_rsp_valid, blk_pwr_alloc_rsp_valid}
  ));

  c_rotated :
  cover property (@(posedge clk) disable iff (!rst_n) pool_rotate);
  c_cold_victim :
  cover property (@(posedge clk) disable iff (!rst_n)
      p1_valid_q && p1_code_q == OPC_VIC_PICK && p1_flag_q && vic_ok);
  c_vc_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) map_blk_vc_valid && !blk_map_vc_ready);
  c_host_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      p1_valid_q && p1_code_q == OPC_ALLOC && p1_stream == STREAM_HOST && host_hold[d1]);
  c_refused :
  cover property (@(posedge clk) disable iff (!rst_n) alloc_rsp && !alloc_ok);
  c_erase_failed :
  cover property (@(posedge clk) disable iff (!rst_n)
      p1_valid_q && p1_code_q == OPC_ERASE_DONE && !p1_flag_q);

  // Table restores come only before the erase walk, and every table read is answered two cycles later
  a_restore_before_go :
  assert property (@(posedge clk) disable iff (!rst_n) ecount_restore |-> !pwr_blk_go && !blk_ready);
  a_restore_is_mark :
  assert property (@(posedge clk) disable iff (!rst_n)
      ecount_restore |-> p1_valid_q && p1_code_q == 4'd10 && p1_list_q == 4'd4);
  a_table_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwr_tab_rd_valid && blk_tab_rd_ready |-> ##2 blk_tab_rsp_valid);
  a_table_answer_asked :
  assert property (@(posedge clk) disable iff (!rst_n)
      blk_tab_rsp_valid |-> $past(pwr_tab_rd_valid && blk_tab_rd_ready, 2));

endmodule

bind iol_block iol_block_chk #(
    .NUM_DIES (NUM_DIES),
    .BLOCKS   (BLOCKS),
    .BLK_IDX_W(BLK_IDX_W),
    .PAGES(PAGES),
    .PAGE_IDX_W(PAGE_IDX_W)
) u_iol_block_chk (.*);
