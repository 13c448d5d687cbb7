// Two-port RAM unit test

module tb_ram_1r1w;

  parameter int DEPTH = 64;
  parameter int WIDTH = 32;

  localparam int ADDR_WIDTH = $clog2(DEPTH);
  localparam int HOT_ADDRESSES = 8;

  logic                  clk;
  logic                  rd_en;
  logic [ADDR_WIDTH-1:0] rd_addr;
  logic [     WIDTH-1:0] rd_data;
  logic                  wr_en;
  logic [ADDR_WIDTH-1:0] wr_addr;
  logic [     WIDTH-1:0] wr_data;

  iol_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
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
  int collisions;
  int checks;

  // Report a mismatch
  task automatic fail(input string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
    if (errors >= 10) $fatal(1, "FAIL tb_ram_1r1w: too many errors");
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
      if (rd_data != expected) fail($sformatf("rd_data %h, expected %h", rd_data, expected));
      checks++;
    end

    // A read beside a write to the same word sees the old word
    if (rd_en) begin
      expected <= shadow[rd_addr];
      expected_valid <= 1'b1;
      reads++;
      if (wr_en && wr_addr == rd_addr) collisions++;
    end
    if (wr_en) begin
      shadow[wr_addr] = wr_data;
      writes++;
    end

    // Fill every word first, then mix
    if (cycle < DEPTH) begin
      wr_en   <= 1'b1;
      wr_addr <= ADDR_WIDTH'(cycle);
      rd_en   <= 1'b0;
    end else begin
      wr_en   <= ($urandom_range(99) < 50);
      wr_addr <= random_address();
      rd_en   <= ($urandom_range(99) < 60);
      rd_addr <= random_address();
    end
    wr_data <= random_word();
  end

  // Sequence the test
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    process::self().srandom(seed);
    $display("tb_ram_1r1w: DEPTH %0d WIDTH %0d seed %0d cycles %0d", DEPTH, WIDTH, seed, cycles);
    cycle = 0;
    errors = 0;
    reads = 0;
    writes = 0;
    collisions = 0;
    checks = 0;
    expected_valid = 1'b0;
    rd_en = 1'b0;
    wr_en = 1'b0;
    rd_addr = '0;
    wr_addr = '0;
    wr_data = '0;

    while (cycle < cycles + DEPTH) begin
      repeat (5000) @(negedge clk);
      $display("tb_ram_1r1w: cycle %0d, %0d writes, %0d reads, %0d same-word, %0d checks", cycle,
               writes, reads, collisions, checks);
    end

    if (reads < cycles / 4) fail($sformatf("only %0d reads", reads));
    if (collisions == 0) fail("no read met a write to the same word");
    if (errors == 0) begin
      $display("PASS tb_ram_1r1w: %0d writes, %0d reads, %0d same-word, %0d checks", writes, reads,
               collisions, checks);
    end else begin
      $fatal(1, "FAIL tb_ram_1r1w: %0d errors", errors);
    end
    $finish;
  end

endmodule
