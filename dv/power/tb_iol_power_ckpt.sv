// Checkpoint writer testbench

module tb_iol_power_ckpt;

  localparam int NUM_DIES = 4;
  parameter int LOGICAL_FRAMES = 41060;
  localparam int SEGMENTS = (LOGICAL_FRAMES + 2047) / 2048;
  localparam int SEG_FRAMES = 2048;
  localparam int WATCHDOG = 200000;

  `include "iol_defs.vh"

  localparam int BASE_W = DRAM_ADDR_W - 12;
  localparam int BASE_SEQ = 'h20000;
  localparam int BASE_STAGING = 'h10800;
  localparam longint SEQ_BYTE = longint'(BASE_SEQ) * 4096;
  localparam longint STAGE_BYTE = longint'(BASE_STAGING) * 4096;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;
  initial #1 rst_n = 1'b0;

  int seed = 1;
  int rounds_wanted = 6;
  int rate = 300;
  bit all_live = 0;
  int errors = 0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors > 20) $fatal(1, "FAIL: too many errors");
  endfunction

  // Ports
  logic active = 1'b0;
  logic pwr_stop = 1'b0;
  logic [SEQ_W-1:0] seq_base = 64'd5000;
  logic [63:0] jrn_pos = 64'd0;
  logic [63:0] jrn_written = 64'd0;
  logic seg_valid = 1'b0;
  logic [LFN_W-12:0] seg_index = '0;
  logic [31:0] round_done;
  logic commit_valid;
  logic [31:0] commit_round;
  logic [63:0] commit_pos;
  logic open_valid;
  logic [PFA_W-1:0] open_pfa;
  logic [31:0] open_round;
  logic map_valid;
  logic map_ready = 1'b0;
  logic [LFN_W-1:0] map_lfn;
  logic [TAG_W-1:0] map_tag;
  logic map_rsp_valid = 1'b0;
  logic [TAG_W-1:0] map_rsp_tag;
  logic [2*DATA_W-1:0] map_rsp_line;
  logic dmq_valid;
  logic dmq_ready = 1'b0;
  logic dmq_write;
  logic [DRAM_ADDR_W-1:0] dmq_addr;
  logic [DLEN_W-1:0] dmq_len;
  logic [TAG_W-1:0] dmq_tag;
  logic dmw_valid;
  logic dmw_ready = 1'b0;
  logic [DATA_W-1:0] dmw_data;
  logic [STRB_W-1:0] dmw_strb;
  logic dmw_last;
  logic dmr_valid = 1'b0;
  logic [DATA_W-1:0] dmr_data;
  logic [TAG_W-1:0] dmr_tag;
  logic dmb_valid = 1'b0;
  logic alloc_valid;
  logic alloc_ready = 1'b0;
  logic [DIE_W-1:0] alloc_die;
  logic alloc_rsp_valid = 1'b0;
  logic alloc_rsp_ok = 1'b0;
  logic [PFA_W-1:0] alloc_rsp_pfa;
  logic sys_valid;
  logic sys_ready = 1'b0;
  logic [PFA_W-1:0] sys_pfa;
  logic sys_job;
  logic sys_abort;
  logic [FRAME_IDX_W-1:0] fetch_index = '0;
  logic [DRAM_ADDR_W-1:0] fetch_addr;
  logic fetch_zero;
  logic [FRAME_IDX_W-1:0] build_index = '0;
  logic [DATA_W-1:0] spare0;
  logic [DATA_W-1:0] spare1;
  logic [8:0] halves;
  logic streamed_valid = 1'b0;
  logic done_valid = 1'b0;
  logic done_job = 1'b0;
  logic done_pass = 1'b0;

  iol_power_ckpt #(
      .NUM_DIES(NUM_DIES),
      .LOGICAL_FRAMES(LOGICAL_FRAMES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .reg_base_seq(BASE_W'(BASE_SEQ)),
      .reg_base_staging(BASE_W'(BASE_STAGING)),
      .reg_ckpt_rate(16'(rate)),
      .ckpt_active(active),
      .pwr_stop(pwr_stop),
      .ckpt_all_live(all_live),
      .ckpt_round_first(32'd0),
      .seq_base(seq_base),
      .map_jrn_pos(jrn_pos),
      .map_jrn_written(jrn_written),
      .map_seg_valid(seg_valid),
      .map_seg_index(seg_index),
      .ckpt_round_done(round_done),
      .ckpt_commit_valid(commit_valid),
      .ckpt_commit_round(commit_round),
      .ckpt_commit_pos(commit_pos),
      .ckpt_open_valid(open_valid),
      .ckpt_open_pfa(open_pfa),
      .ckpt_open_round(open_round),
      .ckpt_map_valid(map_valid),
      .map_ckpt_ready(map_ready),
      .ckpt_map_lfn(map_lfn),
      .ckpt_map_tag(map_tag),
      .map_ckpt_rsp_valid(map_rsp_valid),
      .map_ckpt_rsp_tag(map_rsp_tag),
      .map_ckpt_rsp_line(map_rsp_line),
      .ckpt_dmq_valid(dmq_valid),
      .drm_ckpt_dmq_ready(dmq_ready),
      .ckpt_dmq_write(dmq_write),
      .ckpt_dmq_addr(dmq_addr),
      .ckpt_dmq_len(dmq_len),
      .ckpt_dmq_tag(dmq_tag),
      .ckpt_dmw_valid(dmw_valid),
      .drm_ckpt_dmw_ready(dmw_ready),
      .ckpt_dmw_data(dmw_data),
      .ckpt_dmw_strb(dmw_strb),
      .ckpt_dmw_last(dmw_last),
      .drm_ckpt_dmr_valid(dmr_valid),
      .drm_ckpt_dmr_data(dmr_data),
      .drm_ckpt_dmr_tag(dmr_tag),
      .drm_ckpt_dmb_valid(dmb_valid),
      .ckpt_alloc_valid(alloc_valid),
      .blk_ckpt_alloc_ready(alloc_ready),
      .ckpt_alloc_die(alloc_die),
      .blk_ckpt_alloc_rsp_valid(alloc_rsp_valid),
      .blk_ckpt_alloc_rsp_ok(alloc_rsp_ok),
      .blk_ckpt_alloc_rsp_pfa(alloc_rsp_pfa),
      .ckpt_sys_valid(sys_valid),
      .sys_ckpt_ready(sys_ready),
      .ckpt_sys_pfa(sys_pfa),
      .ckpt_sys_job(sys_job),
      .ckpt_sys_abort(sys_abort),
      .sys_ckpt_fetch_index(fetch_index),
      .ckpt_sys_fetch_addr(fetch_addr),
      .ckpt_sys_fetch_zero(fetch_zero),
      .sys_ckpt_build_index(build_index),
      .ckpt_sys_spare0(spare0),
      .ckpt_sys_spare1(spare1),
      .ckpt_sys_halves(halves),
      .sys_ckpt_streamed_valid(streamed_valid),
      .sys_ckpt_done_valid(done_valid),
      .sys_ckpt_done_job(done_job),
      .sys_ckpt_done_pass(done_pass)
  );

  // Reference mapping: L2P word and sequence number of every LFN, and the journal
  logic [31:0] l2p[LOGICAL_FRAMES];
  logic [63:0] seqt[LOGICAL_FRAMES];
  longint last_pos[LOGICAL_FRAMES];
  typedef struct {
    int lfn;
    logic [31:0] word;
    logic [63:0] seq;
  } entry_t;
  entry_t journal[$];
  logic [63:0] next_seq = 64'd100;

  // DRAM model: byte-strobed beats, reads answered in order, writes answered after their data
  logic [DATA_W-1:0] mem[longint];

  function automatic logic [DATA_W-1:0] mem_read(longint beat);
    if (mem.exists(beat)) return mem[beat];
    return {8{32'hDEAD_BEEF ^ 32'(beat)}};
  endfunction

  function automatic void mem_write(longint beat, logic [DATA_W-1:0] data, logic [STRB_W-1:0] strb);
    logic [DATA_W-1:0] old = mem_read(beat);
    for (int i = 0; i < STRB_W; i++) if (strb[i]) old[i*8+:8] = data[i*8+:8];
    mem[beat] = old;
  endfunction

  function automatic void seq_store(int lfn, logic [63:0] value);
    longint byte_addr = SEQ_BYTE + longint'(lfn) * 8;
    logic [DATA_W-1:0] beat = '0;
    logic [STRB_W-1:0] strb = '0;
    beat[(byte_addr%32)*8+:64] = value;
    strb[byte_addr%32+:8] = 8'hFF;
    mem_write(byte_addr / 32, beat, strb);
  endfunction

  typedef struct {
    longint beat;
    int len;
  } wreq_t;
  wreq_t wreq_q[$];
  int wbeat = 0;
  typedef struct {
    longint due;
    logic [DATA_W-1:0] data[16];
    int len;
    int beat;
    logic [TAG_W-1:0] tag;
  } rreq_t;
  rreq_t rreq_q[$];
  int rbeat = 0;
  longint bresp_q[$];
  longint writes_in_flight[longint];

  always @(posedge clk) begin
    if (rst_n) begin
      if (dmq_valid && dmq_ready) begin
        automatic longint first = longint'(dmq_addr) / 32;
        if (dmq_addr[4:0] != 0) fail("DRAM request not beat aligned");
        if ((dmq_addr % 4096) + (longint'(dmq_len) + 1) * 32 > 4096) fail("DRAM burst crosses 4 KiB");
        if (dmq_write) begin
          wreq_q.push_back('{first, int'(dmq_len)});
          if (dmq_tag[7] || !dmq_tag[6]) fail("checkpoint DRAM tag without bit 6");
        end else begin
          automatic rreq_t r;
          r.due = cycle + $urandom_range(10, 80);
          r.len = int'(dmq_len);
          r.beat = 0;
          r.tag = dmq_tag;
          for (int b = 0; b <= r.len; b++) begin
            if (writes_in_flight.exists(first + b)) fail("DRAM read of a beat with a write in flight");
            r.data[b] = mem_read(first + b);
          end
          rreq_q.push_back(r);
        end
      end
      if (dmw_valid && dmw_ready) begin
        if (wreq_q.size() == 0) fail("write beat without a request");
        else begin
          mem_write(wreq_q[0].beat + wbeat, dmw_data, dmw_strb);
          if (dmw_last != (wbeat == wreq_q[0].len)) fail("write last beat mismatch");
          if (wbeat == wreq_q[0].len) begin
            bresp_q.push_back(cycle + $urandom_range(2, 30));
            void'(wreq_q.pop_front());
            wbeat = 0;
          end else wbeat++;
        end
      end
      dmq_ready <= ($urandom_range(0, 3) != 0);
      dmw_ready <= ($urandom_range(0, 3) != 0);
      // Reads return in any order, their beats interleaved
      dmr_valid <= 1'b0;
      begin
        automatic int pick = -1;
        foreach (rreq_q[k]) if (rreq_q[k].due <= cycle && (pick < 0 || $urandom_range(0, 1) == 0)) pick = k;
        if (pick >= 0) begin
          dmr_valid <= 1'b1;
          dmr_data  <= rreq_q[pick].data[rreq_q[pick].beat];
          dmr_tag   <= rreq_q[pick].tag;
          if (rreq_q[pick].beat == rreq_q[pick].len) rreq_q.delete(pick);
          else rreq_q[pick].beat++;
        end
      end
      dmb_valid <= 1'b0;
      if (bresp_q.size() != 0 && bresp_q[0] <= cycle) begin
        dmb_valid <= 1'b1;
        void'(bresp_q.pop_front());
      end
    end
  end

  // Mapping model: line reads answered out of order with the line as it is at the answer
  typedef struct {
    longint due;
    logic [TAG_W-1:0] tag;
    int lfn;
  } lread_t;
  lread_t lread_q[$];
  int line_reads = 0;
  int line_reads_after_stop = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      map_ready <= map_valid && ($urandom_range(0, 2) != 0) && !map_ready;
      if (map_valid && map_ready) begin
        if (map_lfn[3:0] != 0) fail("line read of an LFN that is not the first of its line");
        if (int'(map_lfn) >= LOGICAL_FRAMES) fail("line read past the last LFN");
        foreach (lread_q[k]) if (lread_q[k].tag == map_tag) fail("line read tag reused");
        lread_q.push_back('{cycle + $urandom_range(2, 60), map_tag, int'(map_lfn)});
        line_reads++;
        if (pwr_stop) line_reads_after_stop++;
      end
      map_rsp_valid <= 1'b0;
      foreach (lread_q[k]) begin
        if (lread_q[k].due <= cycle) begin
          automatic logic [2*DATA_W-1:0] line = '0;
          for (int w = 0; w < 16; w++) begin
            automatic int x = lread_q[k].lfn + w;
            line[w*32+:32] = (x < LOGICAL_FRAMES) ? l2p[x] : 32'd0;
          end
          map_rsp_valid <= 1'b1;
          map_rsp_tag <= lread_q[k].tag;
          map_rsp_line <= line;
          lread_q.delete(k);
          break;
        end
      end
    end
  end

  // Updates: a hot set of segments that moves, plus scattered LFNs
  int hot_base = 0;
  int update_gap = 40;
  bit updates_on = 0;
  longint first_mark[SEGMENTS];
  longint dirty_since[SEGMENTS];

  // Sequence table writes land late and in order, as the mapping's appends do, and the
  // written position follows them
  typedef struct {
    int lfn;
    logic [63:0] seq;
    longint due;
  } seq_write_t;
  seq_write_t seq_pending[$];
  longint seq_due = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      seq_due = cycle + (($urandom_range(0, 1) == 0) ? $urandom_range(1000, 4000) : $urandom_range(5, 400));
      if (seq_pending.size() != 0 && seq_due < seq_pending[$].due) seq_due = seq_pending[$].due;
      if (seq_pending.size() != 0 && seq_pending[0].due <= cycle) begin
        seq_store(seq_pending[0].lfn, seq_pending[0].seq);
        void'(seq_pending.pop_front());
        jrn_written <= jrn_written + 1;
      end
    end
  end

  always @(posedge clk) begin
    seg_valid <= 1'b0;
    if (rst_n && updates_on && $urandom_range(0, update_gap) == 0) begin
      automatic int seg = ($urandom_range(0, 3) != 0) ? (hot_base + $urandom_range(0, 2)) % SEGMENTS :
          $urandom_range(0, SEGMENTS - 1);
      automatic int lfn = seg * SEG_FRAMES + $urandom_range(0, SEG_FRAMES - 1);
      if (lfn < LOGICAL_FRAMES) begin
        automatic logic [31:0] word;
        word = ($urandom_range(0, 9) != 0) ? {1'b1, 2'b00, 29'($urandom())} : 32'd0;
        l2p[lfn] = word;
        seqt[lfn] = next_seq;
        seq_pending.push_back('{lfn, next_seq, seq_due});
        last_pos[lfn] = journal.size();
        journal.push_back('{lfn, word, next_seq});
        next_seq = next_seq + 64'd1 + 64'($urandom_range(0, 3));
        jrn_pos <= jrn_pos + 1;
        seg_valid <= 1'b1;
        seg_index <= (LFN_W - 11)'(lfn / SEG_FRAMES);
        if (first_mark[lfn/SEG_FRAMES] < 0) first_mark[lfn/SEG_FRAMES] = cycle;
        if (dirty_since[lfn/SEG_FRAMES] < 0) dirty_since[lfn/SEG_FRAMES] = cycle;
      end
    end
  end

  // Page allocation model
  int alloc_page[NUM_DIES];
  int alloc_block[NUM_DIES];

  always @(posedge clk) begin
    if (rst_n) begin
      alloc_ready <= alloc_valid && ($urandom_range(0, 2) != 0) && !alloc_ready;
      alloc_rsp_valid <= 1'b0;
      if (alloc_valid && alloc_ready) begin
        automatic int d = int'(alloc_die);
        automatic logic [PFA_W-1:0] pfa = '0;
        alloc_rsp_valid <= 1'b1;
        alloc_rsp_ok <= ($urandom_range(0, 9) != 0);
        pfa[PFA_DIE_LSB+:DIE_W] = DIE_W'(d);
        pfa[PFA_BLK_LSB+:BLK_W] = BLK_W'(alloc_block[d]);
        pfa[PFA_PAGE_LSB+:PAGE_W] = PAGE_W'(alloc_page[d]);
        alloc_rsp_pfa <= pfa;
        alloc_page[d]++;
        if (alloc_page[d] == 8) begin
          alloc_page[d] = 0;
          alloc_block[d]++;
        end
      end
    end
  end

  // Programs seen by the system page engine model
  typedef struct {
    bit commit;
    int segment;
    int round;
    logic [63:0] pos;
    logic [63:0] seq;
    logic [DATA_W-1:0] frames[8][128];
    longint start;
  } prog_t;
  prog_t current;
  bit current_valid = 0;
  prog_t passed_copies[int][int];  // round, segment
  int copies_passed_in_round[int];
  int copy_starts_in_round[int];
  int commit_pos_of[int];
  logic [63:0] last_seq = 0;
  logic [63:0] seq_base_before = 64'd5000;
  int programs = 0;
  int program_fails = 0;
  int sys_after_stop = 0;

  function automatic void snapshot(ref prog_t p);
    for (int f = 0; f < 8; f++) begin
      for (int b = 0; b < 128; b++) begin
        p.frames[f][b] = p.commit ? '0 : mem_read(longint'(STAGE_BYTE / 32) + longint'(48 + int'(sys_job)) * 1024 +
                                               f * 128 + b);
      end
    end
  endfunction

  task automatic take_fields(ref prog_t p);
    logic [DATA_W-1:0] first_spare0;
    for (int f = 0; f < 8; f++) begin
      fetch_index = FRAME_IDX_W'(f);
      build_index = FRAME_IDX_W'(f);
      #1;
      if (f == 0) first_spare0 = spare0;
      if (spare0 !== first_spare0) fail("spare beat 0 differs between frames");
      if (halves != 9'd256) fail("checkpoint frame with fewer than 256 halves");
      if (fetch_zero != (spare0[31:0] == 32'hFFFF_FFFF)) fail("zero data only for the commit record");
      if (!fetch_zero && fetch_addr !== DRAM_ADDR_W'(STAGE_BYTE + longint'(48 + int'(sys_job)) * 32768 + f * 4096))
        fail($sformatf("frame %0d fetched from %h", f, fetch_addr));
    end
    p.commit = (spare0[31:0] == 32'hFFFF_FFFF);
    p.segment = int'(spare0[31:0]);
    p.seq = spare0[95:32];
    p.round = int'(spare0[167:104]);
    p.pos = spare1[191:128];
    if (spare0[103:96] != 8'h04) fail("page type is not 04h");
    if (spare0[255:168] != 0 || spare1[127:0] != 0 || spare1[255:192] != 0) fail("reserved spare bits set");
    if (!p.commit && p.segment >= SEGMENTS) fail($sformatf("copy of segment %0d", p.segment));
    if (p.seq < seq_base_before) fail("sequence number below the page writer's next number");
    if (programs != 0 && p.seq <= last_seq) fail("sequence number not above the previous system page");
    last_seq = p.seq;
  endtask

  // Check a copy against the reference at the time of its program request
  int stale_records = 0;
  function automatic void check_copy(prog_t p);
    for (int i = 0; i < SEG_FRAMES; i++) begin
      automatic int x = p.segment * SEG_FRAMES + i;
      automatic logic [127:0] rec = p.frames[i/256][(i%256)/2][(i%2)*128+:128];
      if (int'(rec[31:0]) != x) fail($sformatf("record %0d of segment %0d names LFN %0d", i, p.segment, rec[31:0]));
      if (x >= LOGICAL_FRAMES) begin
        if (rec[63:32] != 0) fail($sformatf("record of LFN %0d past the end is mapped", x));
      end else if (rec[63:32] != l2p[x] || (l2p[x][31] && rec[127:64] != seqt[x])) begin
        // Only an LFN updated at or after J_k may differ, because the replay from J_k covers it
        stale_records++;
        if (last_pos[x] < longint'(p.pos))
          fail($sformatf("segment %0d record of LFN %0d is %h seq %0d, updated last at %0d below J %0d to %h seq %0d",
                         p.segment, x, rec[63:32], rec[127:64], last_pos[x], p.pos, l2p[x], seqt[x]));
      end
    end
  endfunction

  task automatic sys_model();
    forever begin
      @(posedge clk);
      sys_ready <= 1'b0;
      if (!rst_n || !sys_valid) continue;
      repeat ($urandom_range(0, 5)) @(posedge clk);
      if (!sys_valid) continue;
      sys_ready <= 1'b1;
      @(posedge clk);
      sys_ready <= 1'b0;
      #1;
      if (pwr_stop) sys_after_stop++;
      take_fields(current);
      if (current.commit && int'(sys_job) != 0) fail("commit record on job 1");
      snapshot(current);
      current.start = cycle;
      if (!current.commit) check_copy(current);
      if (current.commit) begin
        if (copies_passed_in_round[current.round] != copy_starts_in_round[current.round])
          fail($sformatf("commit of round %0d with %0d of %0d copies passed", current.round,
                         copies_passed_in_round[current.round], copy_starts_in_round[current.round]));
      end
      programs++;
      repeat ($urandom_range(20, 200)) @(posedge clk);
      // The requester must keep the staging data until the packets have left
      begin
        prog_t again = current;
        snapshot(again);
        if (again.frames != current.frames) fail("staging data changed before the packets left");
      end
      streamed_valid <= 1'b1;
      @(posedge clk);
      streamed_valid <= 1'b0;
      fork
        automatic prog_t done = current;
        automatic bit job = sys_job;
        automatic bit forced_fail = (programs == 2);
        begin
          repeat ($urandom_range(50, 400)) @(posedge clk);
          while (done_valid) @(posedge clk);
          done_valid <= 1'b1;
          done_job <= job;
          // The second program always fails, so every run sends a copy again
          done_pass <= !forced_fail && ($urandom_range(0, 7) != 0);
          @(posedge clk);
          done_valid <= 1'b0;
          if (!done_pass) program_fails++;
          else if (!done.commit) begin
            passed_copies[done.round][done.segment] = done;
            copies_passed_in_round[done.round]++;
          end else begin
            commit_pos_of[done.round] = int'(done.pos);
          end
        end
      join_none
    end
  endtask

  // Copy starts: the rate, and the count of copies per round
  longint last_start = -1;
  int copy_round_of_start[int];
  int copies = 0;
  always @(posedge clk) begin
    if (rst_n && dut.copy_start) begin
      if (last_start >= 0 && cycle - last_start < rate)
        fail($sformatf("copies started %0d cycles apart, rate %0d", cycle - last_start, rate));
      last_start = cycle;
      copy_starts_in_round[int'(dut.round_q)]++;
      dirty_since[int'(dut.start_segment)] = -1;
      copies++;
      if (pwr_stop) fail("copy started after pwr_stop");
    end
  end

  // At each commit: the round rule and the recovery rule against the reference
  longint round_start[int];
  int last_copy_round[SEGMENTS];
  int commits = 0;
  always @(posedge clk) begin
    if (rst_n && dut.round_step_q == 2'd1 && !dut.pass_end_q && !round_start.exists(int'(dut.round_q)))
      round_start[int'(dut.round_q)] = cycle;
  end

  task automatic check_round(int k);
    logic [31:0] rec_word[LOGICAL_FRAMES];
    logic [63:0] rec_seq[LOGICAL_FRAMES];
    bit rec_set[LOGICAL_FRAMES];
    int first_pos;
    int loaded = 0;
    // Round rule: a segment live before the round started has a copy from this round or the one
    // before, and one dirty at the start has a copy from this round
    for (int s = 0; s < SEGMENTS; s++) begin
      automatic bit live = all_live || (first_mark[s] >= 0 && first_mark[s] < round_start[k] - 4);
      if (passed_copies.exists(k) && passed_copies[k].exists(s)) last_copy_round[s] = k;
      if (live && (last_copy_round[s] < k - 1))
        fail($sformatf("live segment %0d last copied in round %0d at the commit of round %0d", s,
                       last_copy_round[s], k));
      if (dirty_since[s] >= 0 && dirty_since[s] < round_start[k] - 4)
        fail($sformatf("segment %0d dirty since cycle %0d was not copied in round %0d", s,
                       dirty_since[s], k));
    end
    // Recovery rule: copies of rounds k-1 and k in order, then the journal from J(k-1)
    for (int x = 0; x < LOGICAL_FRAMES; x++) begin
      rec_word[x] = 32'd0;
      rec_seq[x] = 64'd0;
      rec_set[x] = !all_live;
    end
    for (int r = k - 1; r <= k; r++) begin
      if (!passed_copies.exists(r)) continue;
      foreach (passed_copies[r][s]) begin
        for (int i = 0; i < SEG_FRAMES; i++) begin
          automatic int x = s * SEG_FRAMES + i;
          automatic logic [127:0] rec = passed_copies[r][s].frames[i/256][(i%256)/2][(i%2)*128+:128];
          if (x < LOGICAL_FRAMES) begin
            rec_word[x] = rec[63:32];
            rec_seq[x] = rec[127:64];
            rec_set[x] = 1'b1;
          end
        end
        loaded++;
      end
    end
    first_pos = (k >= 2) ? commit_pos_of[k-1] : 0;
    for (int p = first_pos; p < journal.size(); p++) begin
      rec_word[journal[p].lfn] = journal[p].word;
      rec_seq[journal[p].lfn] = journal[p].seq;
      rec_set[journal[p].lfn] = 1'b1;
    end
    for (int x = 0; x < LOGICAL_FRAMES; x++) begin
      if (!rec_set[x] || rec_word[x] != l2p[x] || (l2p[x][31] && rec_seq[x] != seqt[x]))
        fail($sformatf("round %0d replay gives LFN %0d word %h seq %0d, reference %h seq %0d", k, x,
                       rec_word[x], rec_seq[x], l2p[x], seqt[x]));
    end
    $display("round %0d: %0d copies in %0d cycles, %0d copies loaded from rounds %0d and %0d, journal replayed from %0d of %0d, mapping matches",
             k, copy_starts_in_round[k], cycle - round_start[k], loaded, k - 1, k, first_pos, journal.size());
  endtask

  always @(posedge clk) begin
    if (rst_n && commit_valid) begin
      commits++;
      if (int'(commit_round) != commits) fail($sformatf("commit of round %0d, expected %0d", commit_round, commits));
      if (round_done != commit_round) fail("round done differs from the commit");
      if (int'(commit_pos) != commit_pos_of[int'(commit_round)]) fail("commit position differs from the record");
      if (commit_pos > jrn_pos) fail("commit position ahead of the journal");
      check_round(int'(commit_round));
    end
  end

  // Block openings
  int opens = 0;
  always @(posedge clk) if (rst_n && open_valid) begin
    opens++;
    if (open_pfa[PFA_BLK_LSB-1:PFA_PAGE_LSB] != 0) fail("block opening on a page other than the first");
  end

  // Watchdog
  longint last_progress = 0;
  always @(posedge clk) begin
    if (dut.copy_start || commit_valid) last_progress = cycle;
    if (active && !pwr_stop && cycle - last_progress > WATCHDOG) $fatal(1, "FAIL: watchdog, no copy or commit");
  end

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("rounds=%d", rounds_wanted));
    void'($value$plusargs("rate=%d", rate));
    void'($value$plusargs("gap=%d", update_gap));
    all_live = $test$plusargs("all_live");
    void'($urandom(seed));
    for (int x = 0; x < LOGICAL_FRAMES; x++) begin
      l2p[x] = all_live && ($urandom_range(0, 3) == 0) ? {1'b1, 2'b00, 29'($urandom())} : 32'd0;
      seqt[x] = 64'(x);
      last_pos[x] = -1;
      if (l2p[x][31]) seq_store(x, seqt[x]);
    end
    for (int s = 0; s < SEGMENTS; s++) begin
      first_mark[s] = -1;
      dirty_since[s] = -1;
      last_copy_round[s] = 0;
    end
    fork
      sys_model();
    join_none
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (50) @(posedge clk);
    $display("reset released, %0d segments, rate %0d, all live %0d", SEGMENTS, rate, all_live);
    active <= 1'b1;
    updates_on = 1;
    while (commits < rounds_wanted) begin
      repeat (1000) @(posedge clk);
      if ($urandom_range(0, 20) == 0) hot_base = $urandom_range(0, SEGMENTS - 1);
      seq_base_before = seq_base;
      seq_base <= seq_base + 64'($urandom_range(0, 40));
    end
    // Stop in the middle of a round
    repeat ($urandom_range(100, 3000)) @(posedge clk);
    $display("pwr_stop after %0d commits, %0d copies", commits, copies);
    pwr_stop <= 1'b1;
    @(posedge clk);
    line_reads_after_stop = 0;
    sys_after_stop = 0;
    repeat (5000) @(posedge clk);
    if (line_reads_after_stop > 1) fail($sformatf("%0d line reads after pwr_stop", line_reads_after_stop));
    if (sys_after_stop > 1) fail($sformatf("%0d programs requested after pwr_stop", sys_after_stop));
    $display("%0d copies, %0d programs (%0d failed), %0d line reads, %0d block openings, %0d records that differ from the reference at the program request (updated at or after J)",
             copies, programs, program_fails, line_reads, opens, stale_records);
    if (program_fails == 0) fail("no program failed");
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
