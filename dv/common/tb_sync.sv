// Synchronizer unit test

module tb_sync;

  parameter int WIDTH = 3;
  parameter int STAGES = 2;

  logic             clk;
  logic             rst_n;
  logic [WIDTH-1:0] d;
  logic [WIDTH-1:0] q;

  iol_sync #(
      .WIDTH (WIDTH),
      .STAGES(STAGES)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (d),
      .q    (q)
  );

  logic [WIDTH-1:0] history[$];
  int seed;
  int cycles;
  int cycle;
  int errors;
  int checks;

  // Report a mismatch
  task automatic fail(input string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
    if (errors >= 10) $fatal(1, "FAIL tb_sync: too many errors");
  endtask

  // Clock
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Compare with the input seen STAGES edges ago, zeros after reset
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      history.delete();
      for (int i = 0; i < STAGES; i++) history.push_back('0);
    end else begin
      if (q != history[0]) fail($sformatf("q %b, expected %b", q, history[0]));
      checks++;
      void'(history.pop_front());
      history.push_back(d);
    end
    d <= WIDTH'($urandom);
  end

  // Check the output in reset
  always @(negedge clk) begin
    if (!rst_n && q != '0) fail($sformatf("q %b in reset", q));
  end

  // Sequence the test
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 5000;
    process::self().srandom(seed);
    $display("tb_sync: WIDTH %0d STAGES %0d seed %0d cycles %0d", WIDTH, STAGES, seed, cycles);
    cycle = 0;
    errors = 0;
    checks = 0;
    d = '0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    while (cycle < cycles) begin
      // Reset now and then
      repeat ($urandom_range(700, 100)) @(negedge clk);
      #(1 + $urandom_range(3));
      rst_n = 1'b0;
      repeat ($urandom_range(3, 1)) @(negedge clk);
      rst_n = 1'b1;
      $display("tb_sync: cycle %0d, %0d checks, reset", cycle, checks);
    end

    if (errors == 0) begin
      $display("PASS tb_sync: %0d checks", checks);
    end else begin
      $fatal(1, "FAIL tb_sync: %0d errors", errors);
    end
    $finish;
  end

endmodule
