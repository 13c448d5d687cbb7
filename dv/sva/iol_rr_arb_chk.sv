// Round-robin arbiter checker

module iol_rr_arb_chk #(
    parameter int N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic         advance,
    input logic [N-1:0] grant
);

  int wait_count[N];

  // Count grants lost by each waiting requester
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < N; i++) begin
        wait_count[i] <= 0;
      end
    end else begin
      for (int i = 0; i < N; i++) begin
        if (!req[i] || (advance && grant[i])) begin
          wait_count[i] <= 0;
        end else if (advance) begin
          wait_count[i] <= wait_count[i] + 1;
        end
      end
    end
  end

  // Grant shape
  a_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  a_granted_requests :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0);
  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) |req |-> |grant);

  // Every requester wins within N grants
  for (genvar i = 0; i < N; i++) begin : g_fair
    a_fair :
    assert property (@(posedge clk) disable iff (!rst_n) wait_count[i] < N);
  end

  // Controls are known
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({req, advance, grant}));

endmodule

bind iol_rr_arb iol_rr_arb_chk #(.N(N)) u_iol_rr_arb_chk (.*);
