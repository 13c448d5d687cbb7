// CRC-32C unit test

module tb_crc32c_256;

  localparam int BEAT_BYTES = 32;

  logic [ 31:0] crc_in;
  logic [255:0] data;
  logic [ 31:0] crc_out;

  iol_crc32c_256 dut (
      .crc_in (crc_in),
      .data   (data),
      .crc_out(crc_out)
  );

  bit [31:0] table_entry[256];
  int seed;
  int messages;
  int errors;
  int beats;

  // Report a mismatch
  task automatic fail(input string what);
    errors++;
    $display("ERROR: %s", what);
    if (errors >= 10) $fatal(1, "FAIL tb_crc32c_256: too many errors");
  endtask

  // Build the byte table of the reflected polynomial
  function automatic void build_table();
    for (int value = 0; value < 256; value++) begin
      bit [31:0] entry = 32'(value);
      for (int step = 0; step < 8; step++) begin
        entry = entry[0] ? ((entry >> 1) ^ 32'h82F6_3B78) : (entry >> 1);
      end
      table_entry[value] = entry;
    end
  endfunction

  // Reference CRC-32C, one byte per table lookup
  function automatic bit [31:0] reference_crc(input byte unsigned message[]);
    bit [31:0] crc = 32'hFFFF_FFFF;
    foreach (message[i]) begin
      crc = (crc >> 8) ^ table_entry[(crc[7:0]^message[i])];
    end
    return ~crc;
  endfunction

  // Run a message through the design, one beat at a time
  task automatic design_crc(input byte unsigned message[], output bit [31:0] result);
    bit [31:0] crc = 32'hFFFF_FFFF;
    for (int beat = 0; beat < message.size() / BEAT_BYTES; beat++) begin
      for (int i = 0; i < BEAT_BYTES; i++) begin
        data[8*i+:8] = message[beat*BEAT_BYTES+i];
      end
      crc_in = crc;
      #1;
      crc = crc_out;
      beats++;
    end
    result = ~crc;
  endtask

  // Compare the design with an expected value
  task automatic check_message(input string name, input byte unsigned message[],
                               input bit [31:0] expected);
    bit [31:0] result;
    design_crc(message, result);
    if (result != expected) fail($sformatf("%s: design %h, expected %h", name, result, expected));
  endtask

  initial begin
    byte unsigned message[];
    string check_string;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("messages=%d", messages)) messages = 2000;
    process::self().srandom(seed);
    $display("tb_crc32c_256: seed %0d messages %0d", seed, messages);
    errors = 0;
    beats  = 0;
    build_table();

    // Check the reference against the standard check value
    check_string = "123456789";
    message = new[check_string.len()];
    foreach (message[i]) message[i] = check_string[i];
    if (reference_crc(message) != 32'hE306_9283) begin
      fail($sformatf("reference check value %h", reference_crc(message)));
    end

    // Check the design on the published 32-byte vectors
    message = new[BEAT_BYTES];
    foreach (message[i]) message[i] = 8'h00;
    check_message("32 bytes of 00", message, 32'h8A91_36AA);
    foreach (message[i]) message[i] = 8'hFF;
    check_message("32 bytes of FF", message, 32'h62A8_AB43);
    foreach (message[i]) message[i] = 8'(i);
    check_message("32 rising bytes", message, 32'h46DD_794E);
    foreach (message[i]) message[i] = 8'(31 - i);
    check_message("32 falling bytes", message, 32'h113F_DB5C);
    $display("tb_crc32c_256: standard vectors done");

    // Random messages of one to sixteen beats against the reference
    for (int m = 0; m < messages; m++) begin
      message = new[BEAT_BYTES * (1 + $urandom_range(15))];
      foreach (message[i]) message[i] = 8'($urandom);
      check_message($sformatf("message %0d", m), message, reference_crc(message));
      if (m % 500 == 0) $display("tb_crc32c_256: %0d messages, %0d beats", m, beats);
    end

    if (errors == 0) begin
      $display("PASS tb_crc32c_256: %0d messages, %0d beats", messages, beats);
    end else begin
      $fatal(1, "FAIL tb_crc32c_256: %0d errors", errors);
    end
    $finish;
  end

endmodule
