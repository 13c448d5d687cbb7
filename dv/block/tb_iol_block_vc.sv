// Count events for one block at the mapping's full rate

module tb_iol_block_vc;

  `include "iol_defs.vh"
  `include "iol_nand.vh"

  localparam int NUM_DIES = 2;
  localparam int BLOCKS = 16;
  localparam int PAGES = 4;
  localparam int GC_RESERVE = 2;
  localparam int DELTA_W = 2;
  localparam int SUB_W = BLOCK_ID_W + 2 * DELTA_W + 1;
  localparam int JOB_W = 2 * SUB_W;
  localparam logic [DELTA_W-1:0] UP = 2'd1;
  localparam logic [DELTA_W-1:0] DOWN = 2'd2;
  localparam logic [DELTA_W-1:0] KEEP = 2'd0;
  localparam int ERASE_TIME = 20;
  localparam int WATCHDOG = 20000;
  localparam int TABLE_LIST_LSB = VCOUNT_W + 2;
  localparam int VC_DEPTH = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1 clk = ~clk;

  // Mapping counts
  logic job_valid;
  logic [JOB_W-1:0] job_data;
  logic job_ready;
  logic [3:0] job_count;
  logic clear_start;
  logic clear_done;
  logic count_vc_valid;
  logic [BLOCK_ID_W-1:0] count_vc_block;
  logic [VCOUNT_W-1:0] count_vc_count;
  logic count_vc_idle;
  logic count_vc_ready;
  logic [VCOUNT_W-1:0] unused_query_vcount;

  // Count events at the block manager, from the mapping's count unit or straight from the testbench
  logic direct = 1'b0;
  logic drive_valid;
  logic [BLOCK_ID_W-1:0] drive_block;
  logic [VCOUNT_W-1:0] drive_count;
  logic drive_idle;
  logic vc_valid;
  logic [BLOCK_ID_W-1:0] vc_block;
  logic [VCOUNT_W-1:0] vc_count;
  logic vc_idle;
  logic vc_ready;

  assign vc_valid = direct ? drive_valid : count_vc_valid;
  assign vc_block = direct ? drive_block : count_vc_block;
  assign vc_count = direct ? drive_count : count_vc_count;
  assign vc_idle = direct ? drive_idle : count_vc_idle;
  assign count_vc_ready = !direct && vc_ready;

  iol_map_count #(
      .NUM_DIES(NUM_DIES),
      .BLOCKS  (BLOCKS)
  ) u_count (
      .clk(clk),
      .rst_n(rst_n),
      .job_valid(job_valid),
      .job_data(job_data),
      .job_ready(job_ready),
      .job_count(job_count),
      .clear_start(clear_start),
      .clear_done(clear_done),
      .map_blk_vc_valid(count_vc_valid),
      .map_blk_vc_block(count_vc_block),
      .map_blk_vc_count(count_vc_count),
      .map_blk_vc_idle(count_vc_idle),
      .blk_map_vc_ready(count_vc_ready),
      .reg_query_block('0),
      .map_query_vcount(unused_query_vcount)
  );

  // Block manager
  logic alloc_valid;
  logic alloc_ready;
  logic alloc_rsp_valid;
  logic alloc_rsp_ok;
  logic [PFA_W-1:0] alloc_rsp_pfa;
  logic pres_valid;
  logic [PFA_W-1:0] pres_pfa;
  logic ers_valid;
  logic [PFA_W-1:0] ers_pfa;
  logic [NTAG_W-1:0] ers_tag;
  logic cpl_valid;
  logic [NTAG_W-1:0] cpl_tag;
  logic blk_ready;
  logic unused_pwr_alloc_ready;
  logic unused_pwr_rsp_valid;
  logic unused_pwr_rsp_ok;
  logic [PFA_W-1:0] unused_pwr_rsp_pfa;
  logic unused_vic_ready;
  logic unused_vic_rsp_valid;
  logic unused_vic_rsp_ok;
  logic [PFA_W-1:0] unused_vic_rsp_pfa;
  logic unused_table_ready;
  logic unused_mark_ready;
  logic [NUM_DIES-1:0] unused_gc_need;
  logic [BLOCK_ID_W:0] unused_free_blocks;
  logic unused_reserve_low;
  logic [3:0] unused_query_state;
  logic [11:0] unused_query_ecount;
  logic unused_err_valid;
  logic [ERR_CODE_W-1:0] unused_err_code;
  logic [ERR_INFO_W-1:0] unused_err_info;

  iol_block #(
      .NUM_DIES(NUM_DIES),
      .BLOCKS  (BLOCKS),
      .PAGES   (PAGES)
  ) u_block (
      .clk(clk),
      .rst_n(rst_n),
      .reg_gc_low(12'd4),
      .reg_gc_high(12'd8),
      .reg_gc_reserve(12'(GC_RESERVE)),
      .reg_wear_delta(16'd256),
      .reg_wear_enable(1'b0),
      .reg_gc_enable(1'b1),
      .pgw_alloc_valid(alloc_valid),
      .blk_pgw_alloc_ready(alloc_ready),
      .pgw_alloc_stream(STREAM_HOST),
      .pgw_alloc_die('0),
      .blk_pgw_alloc_rsp_valid(alloc_rsp_valid),
      .blk_pgw_alloc_rsp_ok(alloc_rsp_ok),
      .blk_pgw_alloc_rsp_pfa(alloc_rsp_pfa),
      .pgw_pres_valid(pres_valid),
      .pgw_pres_pfa(pres_pfa),
      .pgw_pres_pass(1'b1),
      .pwr_alloc_valid(1'b0),
      .blk_pwr_alloc_ready(unused_pwr_alloc_ready),
      .pwr_alloc_stream(STREAM_DRAIN),
      .pwr_alloc_die('0),
      .blk_pwr_alloc_rsp_valid(unused_pwr_rsp_valid),
      .blk_pwr_alloc_rsp_ok(unused_pwr_rsp_ok),
      .blk_pwr_alloc_rsp_pfa(unused_pwr_rsp_pfa),
      .pwr_pres_valid(1'b0),
      .pwr_pres_pfa('0),
      .pwr_pres_pass(1'b0),
      .map_blk_vc_valid(vc_valid),
      .map_blk_vc_block(vc_block),
      .map_blk_vc_count(vc_count),
      .map_blk_vc_idle(vc_idle),
      .blk_map_vc_ready(vc_ready),
      .blk_ers_valid(ers_valid),
      .sch_ers_ready(1'b1),
      .blk_ers_pfa(ers_pfa),
      .blk_ers_tag(ers_tag),
      .sch_blk_cpl_valid(cpl_valid),
      .sch_blk_cpl_tag(cpl_tag),
      .sch_blk_cpl_pass(1'b1),
      .gc_vic_valid(1'b0),
      .blk_gc_vic_ready(unused_vic_ready),
      .gc_vic_die('0),
      .gc_vic_policy(1'b0),
      .blk_gc_vic_rsp_valid(unused_vic_rsp_valid),
      .blk_gc_vic_rsp_ok(unused_vic_rsp_ok),
      .blk_gc_vic_rsp_pfa(unused_vic_rsp_pfa),
      .gc_vic_done_valid(1'b0),
      .gc_vic_done_pfa('0),
      .blk_table_ready(unused_table_ready),
      .pwr_blk_go(1'b1),
      .pwr_mark_valid(1'b0),
      .blk_pwr_mark_ready(unused_mark_ready),
      .pwr_mark_block('0),
      .pwr_mark_kind('0),
      .pwr_mark_entry('0),
      .pwr_tab_rd_valid(1'b0),
      .blk_tab_rd_ready(),
      .pwr_tab_rd_block('0),
      .blk_tab_rsp_valid(),
      .blk_tab_rsp_entry(),
      .blk_tab_change(),
      .blk_erase_busy(),
      .blk_gc_need(unused_gc_need),
      .blk_gc_room(),
      .blk_gc_slot(),
      .pgw_host_busy('0),
      .blk_free_blocks(unused_free_blocks),
      .blk_reserve_low(unused_reserve_low),
      .blk_ready(blk_ready),
      .reg_query_block('0),
      .blk_query_state(unused_query_state),
      .blk_query_ecount(unused_query_ecount),
      .blk_err_valid(unused_err_valid),
      .blk_err_code(unused_err_code),
      .blk_err_info(unused_err_info)
  );

  int errors = 0;
  int cycle = 0;
  int progress = 0;
  int stalls = 0;
  int delivered = 0;
  int peak_level = 0;

  task automatic fail(input string what);
    errors++;
    $display("FAIL: %s (cycle %0d)", what, cycle);
    if (errors > 10) $fatal(1, "FAIL: too many errors");
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && cycle - progress > WATCHDOG) $fatal(1, "FAIL: watchdog, no progress");
  end

  // Scheduler stand-in: every erase passes after ERASE_TIME cycles
  int erase_due[$];
  logic [NTAG_W-1:0] erase_tag_q[$];

  always @(posedge clk) begin
    cpl_valid <= 1'b0;
    if (rst_n && ers_valid) begin
      erase_due.push_back(cycle + ERASE_TIME);
      erase_tag_q.push_back(ers_tag);
    end
    if (rst_n && erase_due.size() != 0 && erase_due[0] <= cycle) begin
      void'(erase_due.pop_front());
      cpl_valid <= 1'b1;
      cpl_tag   <= erase_tag_q.pop_front();
    end
  end

  // Reference counts of every block, and the events the mapping owes in order
  int vcount[int];
  int rcount[int];
  int expect_block[$];
  int expect_count[$];
  bit expect_idle[$];

  function automatic logic [BLOCK_ID_W-1:0] block_id(int index);
    return BLOCK_ID_W'(((index / BLOCKS) << BLK_W) | (index % BLOCKS));
  endfunction

  function automatic logic [SUB_W-1:0] change(int index, logic [DELTA_W-1:0] vdelta,
                                              logic [DELTA_W-1:0] rdelta);
    vcount[index] += (vdelta == UP) ? 1 : ((vdelta == DOWN) ? -1 : 0);
    rcount[index] += (rdelta == UP) ? 1 : ((rdelta == DOWN) ? -1 : 0);
    expect_block.push_back(index);
    expect_count.push_back(vcount[index]);
    expect_idle.push_back(vcount[index] == 0 && rcount[index] == 0);
    return {block_id(index), vdelta, rdelta, 1'b1};
  endfunction

  // Check every event the block manager takes, and that a stalled one holds
  logic held_valid_q = 1'b0;
  logic [BLOCK_ID_W+VCOUNT_W:0] held_event_q;

  always @(posedge clk) begin
    if (rst_n) begin
      if (held_valid_q && !(vc_valid && {vc_block, vc_count, vc_idle} == held_event_q))
        fail("a stalled count event changed before it was taken");
      held_valid_q <= vc_valid && !vc_ready;
      held_event_q <= {vc_block, vc_count, vc_idle};
      if (vc_valid && !vc_ready) stalls++;
      if (int'(u_block.unused_vc_level) > peak_level) peak_level = int'(u_block.unused_vc_level);
      if (int'(u_block.unused_vc_level) > VC_DEPTH)
        fail(
            $sformatf(
            "count queue holds %0d events, above its %0d entries", u_block.unused_vc_level, VC_DEPTH
            ));
      if (int'(u_block.unused_vc_level) == VC_DEPTH && vc_ready)
        fail("count queue full but the block manager is ready for another event");
      if (vc_valid && vc_ready) begin
        progress = cycle;
        delivered++;
        if (expect_block.size() == 0) fail("count event without a change");
        else begin
          automatic int block = expect_block.pop_front();
          automatic int value = expect_count.pop_front();
          automatic bit idle = expect_idle.pop_front();
          if (vc_block !== block_id(block) || int'(vc_count) != value || vc_idle !== idle)
            fail($sformatf(
                 "event block %0h count %0d idle %0b, expected %0h count %0d idle %0b",
                 vc_block,
                 vc_count,
                 vc_idle,
                 block_id(
                     block
                 ),
                 value,
                 idle
                 ));
        end
      end
    end
  end

  // Offer a job every cycle while the burst runs
  int burst_jobs = 0;
  int burst_block = 0;
  bit burst = 0;

  function automatic logic [DELTA_W-1:0] valid_step(int index);
    // Settle on a bin boundary, so that nearly every change moves the block between two lists
    if (vcount[index] < 2 * PAGES) return UP;
    if ($urandom_range(0, 7) == 0) return KEEP;
    return (vcount[index] % PAGES == 0) ? DOWN : UP;
  endfunction

  function automatic logic [DELTA_W-1:0] reader_step(int index);
    if (rcount[index] == 0) return $urandom_range(0, 1) ? UP : KEEP;
    if (rcount[index] >= 8) return DOWN;
    return $urandom_range(0, 2) == 0 ? KEEP : ($urandom_range(0, 1) ? UP : DOWN);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      job_valid <= 1'b0;
    end else if (!job_valid || job_ready) begin
      job_valid <= burst && burst_jobs > 0;
      if (burst && burst_jobs > 0) begin
        automatic logic [SUB_W-1:0] first;
        automatic logic [SUB_W-1:0] second;
        first  = change(burst_block, valid_step(burst_block), reader_step(burst_block));
        second = change(burst_block, valid_step(burst_block), reader_step(burst_block));
        job_data <= {first, second};
        burst_jobs--;
      end
    end
  end

  // Offer an event every cycle in direct mode, and hold one the block manager stalls
  int direct_events = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      drive_valid <= 1'b0;
    end else if (!drive_valid || vc_ready) begin
      drive_valid <= direct && direct_events > 0;
      if (direct && direct_events > 0) begin
        void'(change(burst_block, valid_step(burst_block), reader_step(burst_block)));
        drive_block <= block_id(burst_block);
        drive_count <= VCOUNT_W'(vcount[burst_block]);
        drive_idle  <= vcount[burst_block] == 0 && rcount[burst_block] == 0;
        direct_events--;
      end
    end
  end

  // Wait until every offered event is in the block table, then compare its count and list
  task automatic check_table(input int index, input string what);
    int entry;
    while (direct_events > 0 || drive_valid || job_count != 0 || expect_block.size() != 0)
      @(posedge clk);
    while (u_block.vc_valid || u_block.unused_vc_level != 0) @(posedge clk);
    repeat (20) @(posedge clk);
    entry = u_block.u_table_ram.g_flop.storage[index][TABLE_LIST_LSB+:4];
    if (int'(u_block.u_table_ram.g_flop.storage[index][VCOUNT_W-1:0]) != vcount[index])
      fail($sformatf(
           "%s: block table holds count %0d, expected %0d",
           what,
           u_block.u_table_ram.g_flop.storage[index][VCOUNT_W-1:0],
           vcount[index]
           ));
    if (entry != bin_of(vcount[index]))
      fail($sformatf("%s: block in list %0d, expected bin %0d", what, entry, bin_of(vcount[index])
           ));
  endtask

  // Fill one block with pages and counts, then close it
  task automatic open_and_close(output int index);
    int die;
    int blk;
    pres_valid = 1'b0;
    for (int page = 0; page < PAGES; page++) begin
      alloc_valid <= 1'b1;
      do @(posedge clk); while (!alloc_ready);
      alloc_valid <= 1'b0;
      do @(posedge clk); while (!alloc_rsp_valid);
      if (!alloc_rsp_ok) fail("allocation refused with free blocks");
      die = int'(alloc_rsp_pfa[PFA_W-1:PFA_DIE_LSB]);
      blk = int'(alloc_rsp_pfa[PFA_BLK_LSB+:BLK_W]);
      if (int'(alloc_rsp_pfa[PFA_PAGE_LSB+:PAGE_W]) != page) fail("pages out of order");
      index = die * BLOCKS + blk;
    end
    burst_block = index;
    burst_jobs = 3 * PAGES;
    burst = 1;
    while (burst_jobs > 0 || job_count != 0) @(posedge clk);
    burst = 0;
    repeat (20) @(posedge clk);
    for (int page = 0; page < PAGES; page++) begin
      pres_pfa   <= {DIE_W'(die), BLK_W'(blk), PAGE_W'(page), 3'd0};
      pres_valid <= 1'b1;
      @(posedge clk);
      pres_valid <= 1'b0;
      @(posedge clk);
    end
    repeat (200) @(posedge clk);
  endtask

  function automatic int bin_of(int count);
    return (count >= 8 * PAGES) ? 7 : count / PAGES;
  endfunction

  initial begin
    int index;
    int jobs;
    int entry;
    int direct_total;
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 4000;
    if (!$value$plusargs("direct=%d", direct_total)) direct_total = 0;
    #1 rst_n = 1'b0;
    alloc_valid = 1'b0;
    pres_valid  = 1'b0;
    clear_start = 1'b0;
    job_valid   = 1'b0;
    for (int i = 0; i < NUM_DIES * BLOCKS; i++) begin
      vcount[i] = 0;
      rcount[i] = 0;
    end
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    clear_start = 1'b1;
    while (!clear_done || !blk_ready) @(posedge clk);
    progress = cycle;
    $display("tb_iol_block_vc: counts cleared and block manager ready at cycle %0d", cycle);

    open_and_close(index);
    entry = u_block.u_table_ram.g_flop.storage[index][TABLE_LIST_LSB+:4];
    if (entry != bin_of(vcount[index]))
      fail($sformatf("closed block in list %0d, expected bin %0d", entry, bin_of(vcount[index])));
    $display("tb_iol_block_vc: block %0d closed with %0d valid frames, burst of %0d jobs follows",
             index, vcount[index], jobs);

    // Two changes a cycle for the same closed block, each moving it between bins
    burst_jobs = jobs;
    burst = 1;
    while (burst_jobs > 0 || job_count != 0 || expect_block.size() != 0) @(posedge clk);
    burst = 0;
    while (u_block.vc_valid) @(posedge clk);
    repeat (20) @(posedge clk);

    entry = u_block.u_table_ram.g_flop.storage[index][TABLE_LIST_LSB+:4];
    if (int'(u_block.u_table_ram.g_flop.storage[index][VCOUNT_W-1:0]) != vcount[index])
      fail($sformatf(
           "block table holds count %0d, expected %0d",
           u_block.u_table_ram.g_flop.storage[index][VCOUNT_W-1:0],
           vcount[index]
           ));
    if (entry != bin_of(vcount[index]))
      fail($sformatf("block in list %0d, expected bin %0d", entry, bin_of(vcount[index])));
    if (stalls == 0) fail("the block manager never held off a count event");
    if (expect_block.size() != 0) fail($sformatf("%0d count events missing", expect_block.size()));
    $display(
        "tb_iol_block_vc: %0d events taken over %0d stalled cycles, count queue peak %0d of %0d",
        delivered, stalls, peak_level, VC_DEPTH);

    // One event a cycle straight into the block manager, in runs of random length
    if (direct_total > 0) begin
      automatic int segments = 0;
      automatic int start_delivered = delivered;
      automatic int start_stalls = stalls;
      automatic int start_cycle = cycle;
      peak_level = 0;
      direct = 1'b1;
      $display(
          "tb_iol_block_vc: %0d events at one a cycle for block %0d, straight from the testbench",
          direct_total, index);
      for (int sent = 0; sent < direct_total; segments++) begin
        automatic int run = $urandom_range(1, 64);
        if (run > direct_total - sent) run = direct_total - sent;
        direct_events = run;
        sent += run;
        check_table(index, $sformatf("after run %0d of %0d events", segments, run));
        if (segments % 20 == 0)
          $display(
              "tb_iol_block_vc: cycle %0d, %0d of %0d events sent, count %0d",
              cycle,
              sent,
              direct_total,
              vcount[index]
          );
      end
      direct = 1'b0;
      if (peak_level != VC_DEPTH)
        fail($sformatf(
             "the count queue peaked at %0d, so one event a cycle never filled it", peak_level));
      $display(
          "tb_iol_block_vc: %0d events in %0d runs taken over %0d cycles, %0d stalled, count queue peak %0d of %0d",
          delivered - start_delivered, segments, cycle - start_cycle, stalls - start_stalls,
          peak_level, VC_DEPTH);
    end
    if (errors == 0) $display("PASS tb_iol_block_vc");
    else $fatal(1, "FAIL tb_iol_block_vc: %0d errors", errors);
    $finish;
  end

endmodule
