// Reset synchronizer

module iol_rst_sync (
    input  wire clk,
    input  wire rst_n_in,
    output wire rst_n_out
);

  // Assert at once, release after two edges
  iol_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_sync (
      .clk  (clk),
      .rst_n(rst_n_in),
      .d    (1'b1),
      .q    (rst_n_out)
  );

endmodule
