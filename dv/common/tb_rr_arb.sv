// Round-robin arbiter unit test

module tb_rr_arb;

  parameter int N = 5;

  logic         clk;
  logic         rst_n;
  logic [N-1:0] req;
  logic         advance;
  logic [N-1:0] grant;

  iol_rr_arb #(
      .N(N)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .advance(advance),
      .grant  (grant)
  );

  int seed;
  int cycles;
  int cycle;
  int errors;
  int next_index;
  int grants[N];
  int req_pct;

  // Report a mismatch
  task automatic fail(input string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
    if (errors >= 10) $fatal(1, "FAIL tb_rr_arb: too many errors");
  endtask

  // Reference grant: first requester at or after the next index
  function automatic logic [N-1:0] expected_grant(input logic [N-1:0] requests, input int start);
    expected_grant = '0;
    for (int step = 0; step < N; step++) begin
      if (requests[(start+step)%N]) begin
        expected_grant[(start+step)%N] = 1'b1;
        break;
      end
    end
  endfunction

  // Clock
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Drive, score and check on each edge
  always @(posedge clk) begin
    logic [N-1:0] expected;
    cycle <= cycle + 1;
    if (!rst_n) begin
      next_index <= 0;
    end else begin
      expected = expected_grant(req, next_index);
      if (grant != expected) begin
        fail($sformatf("req %b from %0d: grant %b, expected %b", req, next_index, grant, expected));
      end
      if (advance && (|expected)) begin
        for (int i = 0; i < N; i++) begin
          if (expected[i]) begin
            next_index <= (i + 1) % N;
            grants[i]++;
          end
        end
      end
    end

    // Requesters hold until served, then may drop
    req_pct = ((cycle / 1000) % 2 == 0) ? 40 : 90;
    for (int i = 0; i < N; i++) begin
      if (!req[i] || (advance && grant[i])) begin
        req[i] <= ($urandom_range(99) < req_pct);
      end
    end
    advance <= ($urandom_range(99) < 70);
  end

  // Sequence the test
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    process::self().srandom(seed);
    $display("tb_rr_arb: N %0d seed %0d cycles %0d", N, seed, cycles);
    cycle = 0;
    errors = 0;
    next_index = 0;
    req = '0;
    advance = 1'b0;
    for (int i = 0; i < N; i++) grants[i] = 0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    while (cycle < cycles) begin
      // Reset in mid-traffic now and then
      repeat ($urandom_range(3000, 1000)) @(negedge clk);
      #(1 + $urandom_range(3));
      rst_n = 1'b0;
      repeat ($urandom_range(3, 1)) @(negedge clk);
      rst_n = 1'b1;
      $display("tb_rr_arb: cycle %0d, reset", cycle);
    end

    for (int i = 0; i < N; i++) begin
      $display("tb_rr_arb: requester %0d won %0d times", i, grants[i]);
      if (grants[i] < cycles / (4 * N))
        fail($sformatf("requester %0d won only %0d times", i, grants[i]));
    end
    if (errors == 0) begin
      $display("PASS tb_rr_arb: %0d cycles", cycle);
    end else begin
      $fatal(1, "FAIL tb_rr_arb: %0d errors", errors);
    end
    $finish;
  end

endmodule
