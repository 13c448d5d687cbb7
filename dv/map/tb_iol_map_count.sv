// Valid-count unit test under back-to-back changes

module tb_iol_map_count;

  `include "iol_defs.vh"

  localparam int NUM_DIES = 2;
  localparam int BLOCKS = 4;
  localparam int DELTA_W = 2;
  localparam int SUB_W = BLOCK_ID_W + 2 * DELTA_W + 1;
  localparam int JOB_W = 2 * SUB_W;
  localparam logic [DELTA_W-1:0] UP = 2'd1;
  localparam logic [DELTA_W-1:0] DOWN = 2'd2;
  localparam int QUIET = 7;
  localparam int WATCHDOG = 5000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1 clk = ~clk;

  logic job_valid;
  logic [JOB_W-1:0] job_data;
  logic job_ready;
  logic [3:0] job_count;
  logic clear_start;
  logic clear_done;
  logic vc_valid;
  logic [BLOCK_ID_W-1:0] vc_block;
  logic [VCOUNT_W-1:0] vc_count;
  logic vc_idle;
  logic [BLOCK_ID_W-1:0] query_block;
  logic [VCOUNT_W-1:0] query_vcount;

  iol_map_count #(
      .NUM_DIES(NUM_DIES),
      .BLOCKS(BLOCKS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .job_valid(job_valid),
      .job_data(job_data),
      .job_ready(job_ready),
      .job_count(job_count),
      .clear_start(clear_start),
      .clear_done(clear_done),
      .map_blk_vc_valid(vc_valid),
      .map_blk_vc_block(vc_block),
      .map_blk_vc_count(vc_count),
      .map_blk_vc_idle(vc_idle),
      .blk_map_vc_ready(1'b1),
      .reg_query_block(query_block),
      .map_query_vcount(query_vcount)
  );

  int errors = 0;
  int cycle = 0;
  int last_event = 0;
  int count[int];
  int expect_block[$];
  int expect_count[$];
  int events = 0;
  int queries = 0;

  task automatic fail(input string what);
    errors++;
    $display("FAIL: %s (cycle %0d)", what, cycle);
    if (errors > 10) $fatal(1, "FAIL: too many errors");
  endtask

  function automatic logic [BLOCK_ID_W-1:0] block_id(int index);
    return BLOCK_ID_W'(((index / BLOCKS) << BLK_W) | (index % BLOCKS));
  endfunction

  // One change of a job, with its expected count event
  function automatic logic [SUB_W-1:0] change(int index, bit up);
    count[index] += up ? 1 : -1;
    expect_block.push_back(index);
    expect_count.push_back(count[index]);
    return {block_id(index), up ? UP : DOWN, 2'b00, 1'b1};
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && cycle - last_event > WATCHDOG) $fatal(1, "FAIL: watchdog, no count event");
  end

  // Check every count event in order
  always @(posedge clk) begin
    if (rst_n && vc_valid) begin
      last_event = cycle;
      events++;
      if (expect_block.size() == 0) fail("count event without a change");
      else begin
        automatic int block = expect_block.pop_front();
        automatic int value = expect_count.pop_front();
        if (vc_block !== block_id(block) || int'(vc_count) != value)
          fail($sformatf("event block %0h count %0d, expected %0h count %0d", vc_block, vc_count,
                         block_id(block), value));
      end
    end
  end

  // Keep the job queue full: every cycle a job is offered, two changes each
  bit traffic = 0;
  int phase_up = 0;
  int sub_index = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      job_valid <= 1'b0;
    end else if (!job_valid || job_ready) begin
      job_valid <= traffic;
      if (traffic) begin
        automatic logic [SUB_W-1:0] first;
        automatic logic [SUB_W-1:0] second;
        if (phase_up < 120) begin
          first = change(phase_up % 6, 1);
          second = change((phase_up + 3) % 6, 1);
          phase_up++;
        end else begin
          // Six blocks in turn, so no two nearby changes share a block; the
          // direction flips every round, so counts stay near their start
          first = change(sub_index % 6, ((sub_index / 6) % 2 == 0) == (sub_index % 2 == 0));
          sub_index++;
          second = change(sub_index % 6, ((sub_index / 6) % 2 == 0) == (sub_index % 2 == 0));
          sub_index++;
        end
        job_data <= {first, second};
      end
    end
  end

  initial begin
    int cycles;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    rst_n = 1'b0;
    for (int i = 0; i < NUM_DIES * BLOCKS; i++) count[i] = 0;
    job_valid = 1'b0;
    clear_start = 1'b0;
    query_block = block_id(0);
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    clear_start = 1'b1;
    while (!clear_done) @(posedge clk);
    $display("tb_iol_map_count: counts cleared, changes every cycle for %0d cycles", cycles);
    last_event = cycle;
    traffic = 1;
    repeat (400) @(posedge clk);

    // A query must show its block within 16 cycles while changes never pause
    for (int round = 0; round < cycles / 64; round++) begin
      query_block = block_id($urandom_range(0, 5));
      repeat (24) @(posedge clk);
      query_block = block_id(QUIET);
      repeat (16) @(posedge clk);
      if (query_vcount != 0) fail($sformatf("query of an idle block shows %0d", query_vcount));
      if (job_count == 0) fail("the job queue ran dry, so the check proves nothing");
      queries++;
    end
    traffic = 0;
    repeat (200) @(posedge clk);
    if (expect_block.size() != 0) fail($sformatf("%0d count events missing", expect_block.size()));
    $display("tb_iol_map_count: %0d events, %0d queries under traffic", events, queries);
    if (errors == 0) $display("PASS tb_iol_map_count");
    else $fatal(1, "FAIL tb_iol_map_count: %0d errors", errors);
    $finish;
  end

endmodule
