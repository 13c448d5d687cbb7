// Host line split checker

module iol_host_split_chk #(
    parameter int BUF_LINES = 128,
    parameter int BUF_IDX_W = 7
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [BUF_LINES-1:0] hst_line_busy,
    input logic                 hst_lop_valid,
    input logic [BUF_IDX_W-1:0] hst_lop_buf,
    input logic [          5:0] hst_lop_burst,
    input logic                 hst_info_valid,
    input logic [          5:0] hst_info_idx,
    input logic [          1:0] hst_info_resp,
    input logic [          8:0] hst_info_nlines,
    input logic                 hst_done_valid
);

  localparam int BURSTS = 64;

  // Lines each decided burst owes and has taken
  logic [BURSTS-1:0] decided_q;
  int owed_q[BURSTS];
  int taken_q[BURSTS];
  logic [BUF_IDX_W-1:0] base_q[BURSTS];

  // Count the lop of this cycle against a burst decided in the same cycle
  logic lop_fresh;
  int lop_taken;
  logic [BUF_IDX_W-1:0] lop_expect;
  logic lop_reserved;
  logic lop_known;

  always_comb begin
    lop_fresh = hst_info_valid && (hst_info_idx == hst_lop_burst);
    lop_taken = lop_fresh ? 0 : taken_q[hst_lop_burst];
    lop_known = lop_fresh || decided_q[hst_lop_burst];
    lop_expect = base_q[hst_lop_burst] + BUF_IDX_W'(lop_taken);
    lop_reserved = 1'b0;
    for (int j = 0; j < BURSTS; j++) begin
      if (decided_q[j] && (j != int'(hst_lop_burst)) && (taken_q[j] > 0) &&
          (taken_q[j] < owed_q[j])) begin
        if (int'(BUF_IDX_W'(hst_lop_buf - base_q[j] - BUF_IDX_W'(taken_q[j]))) <
            (owed_q[j] - taken_q[j])) begin
          lop_reserved = 1'b1;
        end
      end
    end
  end

  // Bursts are decided and done in acceptance order, so both count positions. A burst index
  // can be given out again once its burst has taken every line it owes, which may come before
  // the burst is done, so the done check follows positions.
  int decide_pos_q;
  int done_pos_q;
  int pos_of_q[BURSTS];
  int pos_owed_q[BURSTS];
  int pos_taken_q[BURSTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decided_q <= '0;
      decide_pos_q <= 0;
      done_pos_q <= 0;
      for (int j = 0; j < BURSTS; j++) begin
        owed_q[j]  <= 0;
        taken_q[j] <= 0;
        base_q[j]  <= '0;
        pos_of_q[j] <= 0;
        pos_owed_q[j] <= 0;
        pos_taken_q[j] <= 0;
      end
    end else begin
      if (hst_info_valid) begin
        decided_q[hst_info_idx] <= (hst_info_resp == 2'd0);
        owed_q[hst_info_idx] <= (hst_info_resp == 2'd0) ? int'(hst_info_nlines) : 0;
        taken_q[hst_info_idx] <= 0;
        pos_of_q[hst_info_idx] <= decide_pos_q;
        pos_owed_q[decide_pos_q] <= (hst_info_resp == 2'd0) ? int'(hst_info_nlines) : 0;
        pos_taken_q[decide_pos_q] <= (hst_lop_valid && lop_fresh) ? 1 : 0;
        decide_pos_q <= (decide_pos_q + 1) % BURSTS;
      end
      if (hst_done_valid) begin
        done_pos_q <= (done_pos_q + 1) % BURSTS;
      end
      if (hst_lop_valid) begin
        taken_q[hst_lop_burst] <= lop_taken + 1;
        if (lop_taken + 1 >= (lop_fresh ? int'(hst_info_nlines) : owed_q[hst_lop_burst])) begin
          decided_q[hst_lop_burst] <= 1'b0;
        end
        if (lop_taken == 0) begin
          base_q[hst_lop_burst] <= hst_lop_buf;
        end
        if (!lop_fresh) begin
          pos_taken_q[pos_of_q[hst_lop_burst]] <= pos_taken_q[pos_of_q[hst_lop_burst]] + 1;
        end
      end
    end
  end

  // A line is taken only when free
  a_lop_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      hst_lop_valid |-> !hst_line_busy[hst_lop_buf]);

  // A line goes only to a decided burst that still owes it
  a_lop_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      hst_lop_valid |-> lop_known && (lop_taken < (lop_fresh ? int'(hst_info_nlines) :
      owed_q[hst_lop_burst])));

  // The lines of a burst follow its first line around the ring
  a_lop_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      hst_lop_valid && (lop_taken > 0) |-> hst_lop_buf == lop_expect);

  // No line is taken that another burst has reserved
  a_lop_not_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) hst_lop_valid |-> !lop_reserved);

  // A burst index is decided again only once its burst has taken every line it owes
  a_info_once :
  assert property (@(posedge clk) disable iff (!rst_n) hst_info_valid |-> !decided_q[hst_info_idx]);

  // The oldest burst is done only once every line it owes is out
  logic done_fresh;
  int   done_owed;
  int   done_taken;

  always_comb begin
    done_fresh = hst_info_valid && (decide_pos_q == done_pos_q);
    done_owed = done_fresh ? ((hst_info_resp == 2'd0) ? int'(hst_info_nlines) : 0) :
        pos_owed_q[done_pos_q];
    done_taken = (done_fresh ? 0 : pos_taken_q[done_pos_q]) +
        ((hst_lop_valid && (lop_fresh ? done_fresh : (pos_of_q[hst_lop_burst] == done_pos_q))) ? 1 : 0);
  end

  a_done_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      hst_done_valid |-> (done_fresh || (done_pos_q != decide_pos_q)) && (done_taken == done_owed));

  c_lop_skip :
  cover property (@(posedge clk) disable iff (!rst_n)
      hst_lop_valid && (lop_taken == 0) && hst_line_busy[BUF_IDX_W'(hst_lop_buf - 1'b1)]);
  c_lop_interleave :
  cover property (@(posedge clk) disable iff (!rst_n)
      hst_lop_valid && (lop_taken == 0) && |(decided_q & ~(BURSTS'(1) << hst_lop_burst)));

endmodule

bind iol_host_split iol_host_split_chk #(
    .BUF_LINES(BUF_LINES),
    .BUF_IDX_W(BUF_IDX_W)
) u_iol_host_split_chk (
    .*
);
