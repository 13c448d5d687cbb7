// Round-robin arbiter

module iol_rr_arb #(
    parameter N = 4
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] req,
    input  wire         advance,
    output wire [N-1:0] grant
);

  // Requesters at or above the pointer go first
  reg  [N-1:0] priority_mask_q;
  reg  [N-1:0] priority_mask_next;

  wire [N-1:0] masked_req = req & priority_mask_q;
  wire [N-1:0] masked_grant = masked_req & (~masked_req + {{(N - 1) {1'b0}}, 1'b1});
  wire [N-1:0] plain_grant = req & (~req + {{(N - 1) {1'b0}}, 1'b1});

  assign grant = (|masked_req) ? masked_grant : plain_grant;

  // Move the pointer past the winner
  integer i;
  always @(*) begin
    priority_mask_next[0] = 1'b0;
    for (i = 1; i < N; i = i + 1) begin
      priority_mask_next[i] = priority_mask_next[i-1] | grant[i-1];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_mask_q <= {N{1'b1}};
    end else if (advance && (|req)) begin
      priority_mask_q <= priority_mask_next;
    end
  end

endmodule
