// Reset synchronizer unit test

module tb_rst_sync;

  logic clk;
  logic rst_n_in;
  logic rst_n_out;

  iol_rst_sync dut (
      .clk      (clk),
      .rst_n_in (rst_n_in),
      .rst_n_out(rst_n_out)
  );

  int seed;
  int resets;
  int edges_released;
  int cycle;
  int errors;
  int checks;

  // Report a mismatch
  task automatic fail(input string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
    if (errors >= 10) $fatal(1, "FAIL tb_rst_sync: too many errors");
  endtask

  // Clock
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Count edges since release
  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      edges_released <= 0;
    end else begin
      cycle <= cycle + 1;
      if (edges_released < 2) edges_released <= edges_released + 1;
    end
  end

  // Output is low until two edges have seen the input high
  always @(negedge clk) begin
    if (rst_n_out != (rst_n_in && edges_released >= 2)) begin
      fail($sformatf("rst_n_out %b, input %b, %0d edges", rst_n_out, rst_n_in, edges_released));
    end
    checks++;
  end

  // Sequence the test
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("resets=%d", resets)) resets = 200;
    process::self().srandom(seed);
    $display("tb_rst_sync: seed %0d resets %0d", seed, resets);
    cycle = 0;
    errors = 0;
    checks = 0;
    rst_n_in = 1'b1;
    #1 rst_n_in = 1'b0;

    for (int i = 0; i < resets; i++) begin
      // Release before and assert after the falling edge, away from both edges
      repeat (1 + $urandom_range(3)) @(posedge clk);
      #(1 + $urandom_range(3));
      rst_n_in = 1'b1;
      repeat ($urandom_range(6)) @(posedge clk);
      #(6 + $urandom_range(3));
      rst_n_in = 1'b0;
      #1;
      if (rst_n_out !== 1'b0) fail("output did not assert with the input");
      if (i % 50 == 0) $display("tb_rst_sync: %0d resets, %0d checks", i, checks);
    end

    if (errors == 0) begin
      $display("PASS tb_rst_sync: %0d resets, %0d checks", resets, checks);
    end else begin
      $fatal(1, "FAIL tb_rst_sync: %0d errors", errors);
    end
    $finish;
  end

endmodule
