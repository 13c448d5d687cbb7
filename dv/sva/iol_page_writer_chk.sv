// Page writer checker

module iol_page_writer_chk (
    input logic clk,
    input logic rst_n,
    input logic pwr_stop,
    input logic pgw_alloc_valid,
    input logic blk_pgw_alloc_ready,
    input logic [1:0] pgw_alloc_stream,
    input logic [3:0] pgw_alloc_die,
    input logic pgw_prg_valid,
    input logic sch_pgw_prg_ready,
    input logic [28:0] pgw_prg_pfa,
    input logic pgw_dop_valid,
    input logic pgw_dop_ready,
    input logic pgw_map_valid,
    input logic map_pgw_ready,
    input logic pgw_wd_valid,
    input logic sch_pgw_wd_ready,
    input logic pgw_wd_last,
    input logic sch_pgw_cpl_valid,
    input logic [7:0] sch_pgw_cpl_tag,
    input logic host_open_q,
    input logic [3:0] host_desc_q,
    input logic gc_open_q,
    input logic [3:0] gc_desc_q,
    input logic pull_take,
    input logic [3:0] pull_desc,
    input logic [15:0] pulled_q,
    input logic [3:0] prog_desc,
    input logic [15:0] dmove_q,
    input logic [15:0] offer_oldest,
    input logic [15:0] fail_match,
    input logic al_stale,
    input logic sch_pgw_rd_valid,
    input logic pgw_rd_ready,
    input logic sch_pgw_rd_last,
    input logic [11:0] sch_pgw_rd_user
);

  // Track the user field of each hole packet's first beat
  logic rd_in_packet_q;
  logic [11:0] rd_first_user_q;
  wire rd_take = sch_pgw_rd_valid && pgw_rd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_in_packet_q  <= 1'b0;
      rd_first_user_q <= '0;
    end else if (rd_take) begin
      rd_in_packet_q <= !sch_pgw_rd_last;
      if (!rd_in_packet_q) begin
        rd_first_user_q <= sch_pgw_rd_user;
      end
    end
  end

  // Requests hold until accepted
  a_alloc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pgw_alloc_valid && !blk_pgw_alloc_ready |=> pgw_alloc_valid && $stable(pgw_alloc_stream) &&
      $stable(pgw_alloc_die));
  a_prg_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pgw_prg_valid && !sch_pgw_prg_ready |=> pgw_prg_valid && $stable(pgw_prg_pfa));
  a_dop_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pgw_dop_valid && !pgw_dop_ready |=> pgw_dop_valid);
  a_wd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pgw_wd_valid && !sch_pgw_wd_ready |=> pgw_wd_valid && $stable(pgw_wd_last));

  // Programs are aligned to page pairs
  a_prg_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) pgw_prg_valid |-> pgw_prg_pfa[2:0] == 3'd0);

  // Each program the scheduler took is pulled once
  a_pull_once :
  assert property (@(posedge clk) disable iff (!rst_n) pull_take |-> !pulled_q[pull_desc]);

  // Nothing new is offered or requested once the stop has been seen
  a_no_offer_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwr_stop && $past(pwr_stop) && pgw_prg_valid |-> $past(pgw_prg_valid && !sch_pgw_prg_ready));
  a_no_alloc_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwr_stop && $past(pwr_stop) && pgw_alloc_valid |-> $past(pgw_alloc_valid));

  // The host and GC streams never share a descriptor
  a_open_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_open_q && gc_open_q |-> host_desc_q != gc_desc_q);

  // At most one offered page pair is the oldest, which the offer's address select relies on
  a_oldest_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(offer_oldest));

  // A page pair on a block whose program failed is never offered
  a_no_offer_moved :
  assert property (@(posedge clk) disable iff (!rst_n) pgw_prg_valid |-> !dmove_q[prog_desc]);

  // Later beats of a hole packet repeat the first beat's user field, which the writer keeps
  a_rd_user_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_take && rd_in_packet_q |-> sch_pgw_rd_user == rd_first_user_q);

  c_pair_moved :
  cover property (@(posedge clk) disable iff (!rst_n) fail_match != '0);
  c_failed_block_grant :
  cover property (@(posedge clk) disable iff (!rst_n) al_stale);

endmodule

bind iol_page_writer iol_page_writer_chk u_iol_page_writer_chk (.*);
