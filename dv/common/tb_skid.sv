// Skid buffer unit test

module tb_skid;

  parameter int WIDTH = 16;

  localparam int DEPTH = 2;
  localparam int PHASE_CYCLES = 2000;
  localparam int WATCHDOG_CYCLES = 5000;

  logic             clk;
  logic             rst_n;
  logic             in_valid;
  logic             in_ready;
  logic [WIDTH-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [WIDTH-1:0] out_data;

  iol_skid #(
      .WIDTH(WIDTH)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  logic [WIDTH-1:0] model[$];
  int seed;
  int cycles;
  int cycle;
  int errors;
  int pushes;
  int pops;
  int idle_cycles;
  int in_pct;
  int out_pct;
  int reset_cycle;
  int full_rate_pops;

  // Report a mismatch
  task automatic fail(input string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
    if (errors >= 10) $fatal(1, "FAIL tb_skid: too many errors");
  endtask

  // Clock
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Pick traffic mix per phase
  always_comb begin
    case ((cycle / PHASE_CYCLES) % 5)
      0: begin
        in_pct  = 50;
        out_pct = 50;
      end
      1: begin
        in_pct  = 100;
        out_pct = 100;
      end
      2: begin
        in_pct  = 100;
        out_pct = 15;
      end
      3: begin
        in_pct  = 15;
        out_pct = 100;
      end
      default: begin
        in_pct  = 80;
        out_pct = 60;
      end
    endcase
  end

  // Drive, score and check on each edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      model.delete();
    end else begin
      if (out_valid != (model.size() != 0)) begin
        fail($sformatf("out_valid %0b with %0d entries", out_valid, model.size()));
      end
      if (cycle != reset_cycle && in_ready != (model.size() < DEPTH)) begin
        fail($sformatf("in_ready %0b with %0d entries", in_ready, model.size()));
      end
      if (out_valid && out_ready) begin
        if (out_data != model[0]) begin
          fail($sformatf("out_data %h, expected %h", out_data, model[0]));
        end
        void'(model.pop_front());
        pops++;
        if (in_pct == 100 && out_pct == 100) full_rate_pops++;
        idle_cycles <= 0;
      end else if (model.size() != 0) begin
        idle_cycles <= idle_cycles + 1;
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
        pushes++;
      end
    end

    // Offer an entry in the first cycle after each reset
    if (!rst_n) begin
      in_valid <= 1'b1;
      in_data  <= WIDTH'($urandom);
    end else if (!in_valid || in_ready) begin
      in_valid <= ($urandom_range(99) < in_pct);
      in_data  <= WIDTH'($urandom);
    end
    out_ready <= ($urandom_range(99) < out_pct);
  end

  // Watchdog
  always @(posedge clk) begin
    if (idle_cycles > WATCHDOG_CYCLES)
      $fatal(1, "FAIL tb_skid: no output for %0d cycles", idle_cycles);
  end

  // Sequence the test
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 10 * PHASE_CYCLES;
    process::self().srandom(seed);
    $display("tb_skid: WIDTH %0d seed %0d cycles %0d", WIDTH, seed, cycles);
    cycle = 0;
    errors = 0;
    pushes = 0;
    pops = 0;
    idle_cycles = 0;
    reset_cycle = -10;
    full_rate_pops = 0;
    in_valid = 1'b1;
    in_data = '0;
    out_ready = 1'b0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    reset_cycle = cycle;

    while (cycle < cycles) begin
      // Reset in mid-traffic now and then
      repeat ($urandom_range(1500, 500)) @(negedge clk);
      #(1 + $urandom_range(3));
      rst_n = 1'b0;
      repeat ($urandom_range(3, 1)) @(negedge clk);
      rst_n = 1'b1;
      reset_cycle = cycle;
      $display("tb_skid: cycle %0d, %0d pushed, %0d popped, reset", cycle, pushes, pops);
    end

    if (pops < cycles / 10) fail($sformatf("only %0d entries came out", pops));

    // Full-rate phases must move one entry per cycle, less reset and refill
    if (full_rate_pops < (cycles / 5) * 9 / 10) begin
      fail($sformatf("only %0d entries in %0d full-rate cycles", full_rate_pops, cycles / 5));
    end
    if (errors == 0) begin
      $display("PASS tb_skid: %0d pushed, %0d popped", pushes, pops);
    end else begin
      $fatal(1, "FAIL tb_skid: %0d errors", errors);
    end
    $finish;
  end

endmodule
