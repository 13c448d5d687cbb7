// One-port RAM unit test

module tb_ram_sp;

  parameter int DEPTH = 64;
  parameter int WIDTH = 32;

  localparam int ADDR_WIDTH = $clog2(DEPTH);
  localparam int HOT_ADDRESSES = 8;

  logic                  clk;
  logic                  en;
  logic                  we;
  logic [ADDR_WIDTH-1:0] addr;
  logic [     WIDTH-1:0] wdata;
  logic [     WIDTH-1:0] rdata;

  iol_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  logic [WIDTH-1:0] shadow[DEPTH];
  logic [WIDTH-1:0] expected;
  logic expected_valid;
  int seed;
  int cycles;
  int cycle;
  int errors;
  int reads;
  int writes;
  int checks;

  // Report a mismatch
  task automatic fail(input string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
    if (errors >= 10) $fatal(1, "FAIL tb_ram_sp: too many errors");
  endtask

  // Wide random word
  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int i = 0; i < WIDTH; i += 32) word[i+:32] = $urandom;
    return word[WIDTH-1:0];
  endfunction

  // Pick an address, often from a small hot set
  function automatic logic [ADDR_WIDTH-1:0] random_address();
    if ($urandom_range(1))
      return ADDR_WIDTH'($urandom_range(HOT_ADDRESSES - 1) * (DEPTH / HOT_ADDRESSES));
    return ADDR_WIDTH'($urandom_range(DEPTH - 1));
  endfunction

  // Clock
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Score and drive on each edge
  always @(posedge clk) begin
    cycle <= cycle + 1;

    // Read data holds until the next read
    if (expected_valid) begin
      if (rdata != expected) fail($sformatf("rdata %h, expected %h", rdata, expected));
      checks++;
    end

    if (en && we) begin
      shadow[addr] = wdata;
      writes++;
    end else if (en) begin
      expected <= shadow[addr];
      expected_valid <= 1'b1;
      reads++;
    end

    // Fill every word first, then mix
    if (cycle < DEPTH) begin
      en   <= 1'b1;
      we   <= 1'b1;
      addr <= ADDR_WIDTH'(cycle);
    end else begin
      en   <= ($urandom_range(99) < 70);
      we   <= ($urandom_range(99) < 40);
      addr <= random_address();
    end
    wdata <= random_word();
  end

  // Sequence the test
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    process::self().srandom(seed);
    $display("tb_ram_sp: DEPTH %0d WIDTH %0d seed %0d cycles %0d", DEPTH, WIDTH, seed, cycles);
    cycle = 0;
    errors = 0;
    reads = 0;
    writes = 0;
    checks = 0;
    expected_valid = 1'b0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;

    while (cycle < cycles + DEPTH) begin
      repeat (5000) @(negedge clk);
      $display("tb_ram_sp: cycle %0d, %0d writes, %0d reads, %0d checks", cycle, writes, reads,
               checks);
    end

    if (reads < cycles / 4) fail($sformatf("only %0d reads", reads));
    if (errors == 0) begin
      $display("PASS tb_ram_sp: %0d writes, %0d reads, %0d checks", writes, reads, checks);
    end else begin
      $fatal(1, "FAIL tb_ram_sp: %0d errors", errors);
    end
    $finish;
  end

endmodule
