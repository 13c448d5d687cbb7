// Block table copy and restore testbench

module tb_iol_power_table;

  localparam int NUM_DIES = 4;
  localparam int BLOCKS = 32;
  localparam int PAGES = 4;
  localparam int TAB_BEATS = BLOCKS / 16;
  localparam int FLUSHES = 6;
  localparam int CHANGES = 30;
  localparam int WATCHDOG = 400000;
  localparam int FAIL_PERCENT = 10;

  `include "iol_defs.vh"
  `include "iol_nand.vh"

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;
  initial #1 rst_n = 1'b0;

  int seed = 1;
  int errors = 0;
  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // Writer ports
  logic tab_active = 1'b0;
  logic pwr_stop = 1'b0;
  logic flush_start = 1'b0;
  logic flush_done;
  logic [NUM_DIES-1:0] tab_change = '0;
  logic [NUM_DIES-1:0] erase_busy = '0;
  logic count_idle = 1'b1;
  logic [SEQ_W-1:0] seq_base = 64'd1000;
  logic rd_valid;
  logic rd_ready;
  logic nrd_ready;
  logic mark_ready;
  logic [BLOCK_ID_W-1:0] rd_block;
  logic rsp_valid = 1'b0;
  logic [TAB_ENTRY_W-1:0] rsp_entry;
  logic alloc_valid;
  logic alloc_ready;
  logic [DIE_W-1:0] alloc_die;
  logic alloc_rsp_valid = 1'b0;
  logic alloc_rsp_ok = 1'b1;
  logic [PFA_W-1:0] alloc_rsp_pfa;
  logic pres_valid;
  logic [PFA_W-1:0] pres_pfa;
  logic pres_pass;
  logic prg_valid;
  logic prg_ready;
  logic [PFA_W-1:0] prg_pfa;
  logic [NTAG_W-1:0] prg_tag;
  logic pull_valid = 1'b0;
  logic [NTAG_W-1:0] pull_tag;
  logic pull_ready;
  logic wd_valid;
  logic wd_ready;
  logic [DATA_W-1:0] wd_data;
  logic wd_last;
  logic cpl_valid = 1'b0;
  logic [NTAG_W-1:0] cpl_tag;
  logic cpl_pass;
  logic err_valid;
  logic [ERR_CODE_W-1:0] err_code;
  logic [ERR_INFO_W-1:0] err_info;

  iol_power_table_write #(
      .NUM_DIES(NUM_DIES),
      .BLOCKS  (BLOCKS),
      .PAGES   (PAGES)
  ) u_write (
      .clk(clk),
      .rst_n(rst_n),
      .tab_active(tab_active),
      .pwr_stop(pwr_stop),
      .flush_start(flush_start),
      .flush_done(flush_done),
      .blk_tab_change(tab_change),
      .blk_erase_busy(erase_busy),
      .map_count_idle(count_idle),
      .seq_base(seq_base),
      .tab_rd_valid(rd_valid),
      .tab_rd_ready(rd_ready),
      .tab_rd_block(rd_block),
      .tab_rsp_valid(rsp_valid),
      .tab_rsp_entry(rsp_entry),
      .tab_alloc_valid(alloc_valid),
      .tab_alloc_ready(alloc_ready),
      .tab_alloc_die(alloc_die),
      .tab_alloc_rsp_valid(alloc_rsp_valid),
      .tab_alloc_rsp_ok(alloc_rsp_ok),
      .tab_alloc_rsp_pfa(alloc_rsp_pfa),
      .tab_pres_valid(pres_valid),
      .tab_pres_pfa(pres_pfa),
      .tab_pres_pass(pres_pass),
      .tab_prg_valid(prg_valid),
      .tab_prg_ready(prg_ready),
      .tab_prg_pfa(prg_pfa),
      .tab_prg_tag(prg_tag),
      .tab_pull_valid(pull_valid),
      .tab_pull_tag(pull_tag),
      .tab_pull_ready(pull_ready),
      .tab_wd_valid(wd_valid),
      .tab_wd_ready(wd_ready),
      .tab_wd_data(wd_data),
      .tab_wd_last(wd_last),
      .tab_cpl_valid(cpl_valid),
      .tab_cpl_tag(cpl_tag),
      .tab_cpl_pass(cpl_pass),
      .tab_err_valid(err_valid),
      .tab_err_code(err_code),
      .tab_err_info(err_info)
  );

  // Reference CRC-32C
  bit [31:0] crc_table[256];
  function automatic void build_crc_table();
    for (int value = 0; value < 256; value++) begin
      bit [31:0] entry = 32'(value);
      for (int step = 0; step < 8; step++) entry = entry[0] ? ((entry >> 1) ^ 32'h82F6_3B78) : (entry >> 1);
      crc_table[value] = entry;
    end
  endfunction

  function automatic bit [31:0] frame_crc(input logic [DATA_W-1:0] beats[PACKET_BEATS]);
    bit [31:0] crc = 32'hFFFF_FFFF;
    for (int beat = 0; beat < PACKET_BEATS; beat++) begin
      logic [DATA_W-1:0] word = beats[beat];
      if (beat == 1) word[SP1_CRC_LSB+:CRC_W] = '0;
      for (int i = 0; i < DATA_W / 8; i++) crc = (crc >> 8) ^ crc_table[crc[7:0]^word[8*i+:8]];
    end
    return ~crc;
  endfunction

  // Block manager model: entries change at random, and each read answers two cycles later
  logic [TAB_ENTRY_W-1:0] table_entry[NUM_DIES][BLOCKS];
  logic [TAB_ENTRY_W-1:0] answered[NUM_DIES][$];
  logic rsp_pipe_valid = 1'b0;
  logic [TAB_ENTRY_W-1:0] rsp_pipe_entry;

  always @(posedge clk) begin
    rd_ready <= ($urandom_range(99) < 60);
    prg_ready <= ($urandom_range(99) < 50);
    wd_ready <= ($urandom_range(99) < 80);
    nrd_ready <= ($urandom_range(99) < 50);
    mark_ready <= ($urandom_range(99) < 60);
    alloc_open <= ($urandom_range(99) < 70);
    if ($urandom_range(99) < 5) begin
      table_entry[$urandom_range(NUM_DIES-1)][$urandom_range(BLOCKS-1)] <= 16'($urandom);
    end
    rsp_pipe_valid <= rd_valid && rd_ready;
    rsp_valid <= rsp_pipe_valid;
    rsp_entry <= rsp_pipe_entry;
    if (rst_n && rd_valid && rd_ready) begin
      automatic int die = int'(rd_block[BLOCK_ID_W-1:BLK_W]);
      automatic int blk = int'(rd_block[BLK_W-1:0]);
      rsp_pipe_entry <= table_entry[die][blk];
      if (blk == 0) answered[die].delete();
      answered[die].push_back(table_entry[die][blk]);
      if (blk != answered[die].size() - 1) fail($sformatf("die %0d read block %0d out of order", die, blk));
    end
  end

  // Page model: one open system block per die, handed out page by page
  int open_blk[NUM_DIES];
  int next_page[NUM_DIES];
  int next_blk = 0;
  int alloc_wait = 0;
  logic [DIE_W-1:0] alloc_die_q;
  logic alloc_open = 1'b0;
  assign alloc_ready = (alloc_wait == 0) && alloc_open;

  function automatic logic [PFA_W-1:0] pfa_of(input int die, input int blk, input int page, input int frame);
    return {DIE_W'(die), BLK_W'(blk), PAGE_W'(page), FRAME_IDX_W'(frame)};
  endfunction

  always @(posedge clk) begin
    alloc_rsp_valid <= 1'b0;
    if (rst_n && alloc_valid && alloc_ready) begin
      alloc_wait  <= 3;
      alloc_die_q <= alloc_die;
    end else if (alloc_wait > 1) begin
      alloc_wait <= alloc_wait - 1;
    end else if (alloc_wait == 1) begin
      automatic int die = int'(alloc_die_q);
      alloc_wait <= 0;
      if (next_page[die] == PAGES || open_blk[die] < 0) begin
        open_blk[die]  = next_blk;
        next_blk       = next_blk + 1;
        next_page[die] = 0;
      end
      alloc_rsp_valid <= 1'b1;
      alloc_rsp_pfa <= pfa_of(die, open_blk[die], next_page[die], 0);
      next_page[die] = next_page[die] + 1;
    end
  end

  // Scheduler model: commands, pulls, data and completions
  typedef struct {
    logic [PFA_W-1:0] pfa;
    logic [NTAG_W-1:0] tag;
  } command_t;
  command_t commands[$];
  int die_busy[NUM_DIES];
  longint unsigned passed_seq[NUM_DIES][$];
  longint unsigned last_seq[NUM_DIES];
  longint unsigned stored_seq[logic [PFA_W-1:0]];
  logic [DATA_W-1:0] frame_store[logic [PFA_W+7:0]];
  logic [PFA_W-1:0] good_pfa[$];
  int copies_passed = 0;
  int copies_failed = 0;
  int last_pages = 0;

  // Error log: one program-failure entry for each failed copy, with its page pair
  logic [ERR_INFO_W-1:0] entry_expect[$];
  int entries_seen = 0;

  always @(posedge clk) begin
    if (rst_n && err_valid) begin
      entries_seen++;
      if (err_code != ERR_PROGRAM_FAIL) fail($sformatf("log entry with code %0d", err_code));
      if (entry_expect.size() == 0) begin
        fail($sformatf("log entry %h without a failed copy", err_info));
      end else begin
        if (err_info != entry_expect[0])
          fail($sformatf("log entry %h, expected %h", err_info, entry_expect[0]));
        void'(entry_expect.pop_front());
      end
    end
  end


  always @(posedge clk) begin
    if (rst_n && prg_valid && prg_ready) begin
      command_t c;
      automatic int die = int'(prg_pfa[PFA_W-1:PFA_DIE_LSB]);
      c.pfa = prg_pfa;
      c.tag = prg_tag;
      commands.push_back(c);
      if (prg_tag != {NCLIENT_POWER, 1'b0, DIE_W'(die)}) fail($sformatf("program tag %h for die %0d", prg_tag, die));
      if (die_busy[die] != 0) fail($sformatf("second program on die %0d", die));
      die_busy[die] = 1;
    end
  end

  // Take each frame of a page pair and check it against the answers of its copy
  task automatic stream_program(input command_t c, output bit pass);
    logic [DATA_W-1:0] frame[8][PACKET_BEATS];
    int die = int'(c.pfa[PFA_W-1:PFA_DIE_LSB]);
    int page = int'(c.pfa[PFA_PAGE_LSB+:PAGE_W]);
    longint unsigned seq;
    repeat ($urandom_range(20)) @(posedge clk);
    pull_valid <= 1'b1;
    pull_tag   <= c.tag;
    do @(posedge clk); while (!pull_ready);
    pull_valid <= 1'b0;
    for (int slot = 0; slot < 8; slot++) begin
      for (int beat = 0; beat < PACKET_BEATS; beat++) begin
        do @(posedge clk); while (!(wd_valid && wd_ready));
        frame[slot][beat] = wd_data;
        if (wd_last != (beat == PACKET_BEATS - 1)) fail("tlast not on the last beat of a frame");
      end
    end
    seq = longint'(frame[0][0][SP0_SEQ_LSB+:SEQ_W]);
    for (int slot = 0; slot < 8; slot++) begin
      if (frame[slot] != frame[0]) fail($sformatf("slot %0d differs from slot 0", slot));
    end
    if (frame[0][0][SP0_TYPE_LSB+:SP0_TYPE_W] != PTYPE_BLOCKTAB) fail("page type is not 05h");
    if (frame[0][0][SP0_LFN_LSB+:SP0_LFN_W] != 32'(die)) fail("LFN field is not the die");
    if (frame[0][1][SP1_CRC_LSB+:CRC_W] != frame_crc(frame[0])) fail($sformatf("die %0d CRC wrong", die));
    for (int blk = 0; blk < BLOCKS; blk++) begin
      if (frame[0][2+blk/16][16*(blk%16)+:16] != answered[die][blk])
        fail($sformatf("die %0d block %0d entry %h, read %h", die, blk, frame[0][2+blk/16][16*(blk%16)+:16],
                       answered[die][blk]));
    end
    for (int beat = 2 + TAB_BEATS; beat < PACKET_BEATS; beat++) begin
      if (frame[0][beat] != '0) fail("beat past the table is not zero");
    end

    // The last page of a block carries a copy that already passed on a newer block
    if (page == PAGES - 1) begin
      last_pages++;
      if (passed_seq[die].size() == 0 || passed_seq[die][$] != seq)
        fail($sformatf("die %0d last page programmed before its copy passed elsewhere", die));
    end else if (seq < last_seq[die]) begin
      fail($sformatf("die %0d copy number %0d not above %0d", die, seq, last_seq[die]));
    end
    last_seq[die] = seq;
    stored_seq[c.pfa] = seq;
    for (int beat = 0; beat < PACKET_BEATS; beat++) frame_store[{c.pfa, 8'(beat)}] = frame[0][beat];
    pass = ($urandom_range(99) >= FAIL_PERCENT);
    if (pass) passed_seq[die].push_back(seq);
  endtask

  initial begin
    bit pass;
    wait (rst_n);
    forever begin
      command_t c;
      wait (commands.size() > 0);
      c = commands.pop_front();
      stream_program(c, pass);
      fork
        begin
          automatic command_t done = c;
          automatic bit done_pass = pass;
          automatic int die = int'(done.pfa[PFA_W-1:PFA_DIE_LSB]);
          repeat (50 + $urandom_range(200)) @(posedge clk);
          while (cpl_valid) @(posedge clk);
          cpl_valid <= 1'b1;
          cpl_tag   <= done.tag;
          cpl_pass  <= done_pass;
          @(posedge clk);
          cpl_valid <= 1'b0;
          die_busy[die] = 0;
          if (done_pass) begin
            copies_passed++;
            good_pfa.push_back(done.pfa);
          end else begin
            copies_failed++;
            entry_expect.push_back(ERR_INFO_W'({done.pfa[PFA_W-1:FRAME_IDX_W], FRAME_IDX_W'(0)}));
          end
          @(posedge clk);
          if (!pres_valid || pres_pfa != done.pfa || pres_pass != done_pass) fail("program result wrong");
          if (err_valid != !done_pass)
            fail($sformatf("die %0d copy %s a log entry in the cycle of its result", die,
                           done_pass ? "passed with" : "failed without"));
        end
      join_none
    end
  end

  // Restore from the copies that passed
  logic scn_valid = 1'b0;
  logic [SEQ_W-1:0] scn_seq;
  logic [PFA_W-1:0] scn_pfa;
  logic restore_start = 1'b0;
  logic restore_done;
  logic restore_error;
  logic nrd_valid;
  logic [PFA_W-1:0] nrd_pfa;
  logic [FRAMES_PER_PAIR-1:0] nrd_fmask;
  logic [NTAG_W-1:0] nrd_tag;
  logic rd_data_valid = 1'b0;
  logic rd_data_ready;
  logic [DATA_W-1:0] rd_data;
  logic rd_last;
  logic [NRD_USER_W-1:0] rd_user;
  logic mark_valid;
  logic [BLOCK_ID_W-1:0] mark_block;
  logic [MARK_W-1:0] mark_kind;
  logic [TAB_ENTRY_W-1:0] mark_entry;

  iol_power_table_restore #(
      .NUM_DIES(NUM_DIES),
      .BLOCKS  (BLOCKS)
  ) u_restore (
      .clk(clk),
      .rst_n(rst_n),
      .scn_tab_valid(scn_valid),
      .scn_tab_seq(scn_seq),
      .scn_tab_pfa(scn_pfa),
      .restore_start(restore_start),
      .restore_stop(1'b0),
      .restore_done(restore_done),
      .restore_error(restore_error),
      .tab_nrd_valid(nrd_valid),
      .tab_nrd_ready(nrd_ready),
      .tab_nrd_pfa(nrd_pfa),
      .tab_nrd_fmask(nrd_fmask),
      .tab_nrd_tag(nrd_tag),
      .tab_rd_valid(rd_data_valid),
      .tab_rd_ready(rd_data_ready),
      .tab_rd_data(rd_data),
      .tab_rd_last(rd_last),
      .tab_rd_user(rd_user),
      .tab_mark_valid(mark_valid),
      .tab_mark_ready(mark_ready),
      .tab_mark_block(mark_block),
      .tab_mark_kind(mark_kind),
      .tab_mark_entry(mark_entry)
  );


  // Expected marks per die, from the newest passed copy
  logic [PFA_W-1:0] newest_pfa[NUM_DIES];
  bit has_copy[NUM_DIES];
  int uncorr_die = NUM_DIES - 1;
  int marks_seen[NUM_DIES];
  bit keep_seen[NUM_DIES];

  always @(posedge clk) begin
    if (rst_n && mark_valid && mark_ready) begin
      automatic int die = int'(mark_block[BLOCK_ID_W-1:BLK_W]);
      automatic int blk = int'(mark_block[BLK_W-1:0]);
      if (!has_copy[die] || die == uncorr_die) begin
        fail($sformatf("mark for die %0d, which has no readable copy", die));
      end else if (mark_kind == MARK_RESTORE) begin
        automatic logic [DATA_W-1:0] word = frame_store[{newest_pfa[die], 8'(2 + blk / 16)}];
        automatic logic [TAB_ENTRY_W-1:0] want = word[16*(blk%16)+:16];
        if (blk != marks_seen[die]) fail($sformatf("die %0d restore of block %0d out of order", die, blk));
        if (mark_entry != want) fail($sformatf("die %0d block %0d restored %h, copy holds %h", die, blk, mark_entry, want));
        marks_seen[die]++;
      end else if (mark_kind == MARK_KEEP) begin
        if (mark_block != newest_pfa[die][PFA_W-1:PFA_BLK_LSB]) fail($sformatf("die %0d keeps the wrong block", die));
        if (marks_seen[die] != BLOCKS) fail($sformatf("die %0d kept after %0d restores", die, marks_seen[die]));
        keep_seen[die] = 1;
      end else begin
        fail($sformatf("unexpected mark kind %0d", mark_kind));
      end
    end
  end

  // Return the stored frame of each read, with the uncorrectable flag on one die
  initial begin
    wait (rst_n);
    forever begin
      logic [PFA_W-1:0] pfa;
      do @(posedge clk); while (!(nrd_valid && nrd_ready));
      pfa = {nrd_pfa[PFA_W-1:FRAME_IDX_W], FRAME_IDX_W'(0)};
      if (nrd_fmask != 8'h01 << nrd_pfa[FRAME_IDX_W-1:0]) fail("read frame mask wrong");
      if (nrd_pfa != newest_pfa[int'(nrd_pfa[PFA_W-1:PFA_DIE_LSB])]) fail("read of a copy that is not the newest");
      repeat ($urandom_range(30)) @(posedge clk);
      for (int beat = 0; beat < PACKET_BEATS; beat++) begin
        rd_data_valid <= 1'b1;
        rd_data <= frame_store[{pfa, 8'(beat)}];
        rd_last <= (beat == PACKET_BEATS - 1);
        rd_user <= '0;
        rd_user[NRD_UNCORR_BIT] <= (int'(nrd_pfa[PFA_W-1:PFA_DIE_LSB]) == uncorr_die);
        do @(posedge clk); while (!rd_data_ready);
      end
      rd_data_valid <= 1'b0;
    end
  end

  // Stimulus
  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    build_crc_table();
    for (int die = 0; die < NUM_DIES; die++) begin
      open_blk[die] = -1;
      next_page[die] = 0;
      die_busy[die] = 0;
      last_seq[die] = 0;
      for (int blk = 0; blk < BLOCKS; blk++) table_entry[die][blk] = 16'($urandom);
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    tab_active <= 1'b1;
    $display("copying block tables: %0d flushes and %0d retirements", FLUSHES, CHANGES);
    for (int round = 0; round < FLUSHES; round++) begin
      automatic longint unsigned started = cycle;
      for (int change = 0; change < CHANGES / FLUSHES; change++) begin
        @(posedge clk);
        tab_change <= NUM_DIES'(1) << $urandom_range(NUM_DIES - 1);
        @(posedge clk);
        tab_change <= '0;
        repeat ($urandom_range(2000)) @(posedge clk);
      end
      erase_busy <= NUM_DIES'($urandom);
      count_idle <= 1'b0;
      seq_base <= seq_base + 64'($urandom_range(50));
      @(posedge clk);
      flush_start <= 1'b1;
      @(posedge clk);
      flush_start <= 1'b0;
      repeat (3) @(posedge clk);
      if (flush_done) fail("flush done before its copies");
      repeat (500) @(posedge clk);
      count_idle <= 1'b1;
      repeat (500) @(posedge clk);
      erase_busy <= '0;
      while (!flush_done) begin
        @(posedge clk);
        if (cycle - started > WATCHDOG) begin
          fail("flush never done");
          break;
        end
      end
      $display("cycle %0d: flush %0d done, %0d copies passed, %0d failed", cycle, round, copies_passed, copies_failed);
    end
    while (u_write.step_q != 0 || u_write.want_q != 0 || u_write.busy_q != 0) @(posedge clk);
    repeat (400) @(posedge clk);

    // Report every passed copy in a shuffled order, then restore
    good_pfa.shuffle();
    foreach (good_pfa[i]) begin
      automatic int die = int'(good_pfa[i][PFA_W-1:PFA_DIE_LSB]);
      if (!has_copy[die] || stored_seq[good_pfa[i]] > stored_seq[newest_pfa[die]]) begin
        has_copy[die] = 1;
        newest_pfa[die] = good_pfa[i];
      end
      scn_valid <= 1'b1;
      scn_seq <= stored_seq[good_pfa[i]];
      scn_pfa <= good_pfa[i];
      @(posedge clk);
      scn_valid <= 1'b0;
      repeat (3) @(posedge clk);
    end
    restore_start <= 1'b1;
    @(posedge clk);
    restore_start <= 1'b0;
    while (!restore_done) begin
      @(posedge clk);
      if (cycle > 10 * WATCHDOG) begin
        fail("restore never done");
        break;
      end
    end
    for (int die = 0; die < NUM_DIES; die++) begin
      automatic bit want_keep = has_copy[die] && (die != uncorr_die);
      if (keep_seen[die] != want_keep) fail($sformatf("die %0d keep %0d, expected %0d", die, keep_seen[die], want_keep));
    end
    if (restore_error != has_copy[uncorr_die]) fail("restore error flag wrong");
    if (copies_failed == 0 || last_pages == 0) fail("no failed copy or no last page was exercised");
    if (entry_expect.size() != 0) fail($sformatf("%0d failed copies were not logged", entry_expect.size()));
    $display("%0d program-failure log entries for %0d failed copies", entries_seen, copies_failed);
    $display("%0d copies passed, %0d failed, %0d last pages, restore of %0d dies checked", copies_passed,
             copies_failed, last_pages, NUM_DIES);
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

  initial begin
    #(10 * 50 * WATCHDOG);
    $display("FAIL: watchdog");
    $finish;
  end

endmodule
