// DRAM port unit test

module tb_iol_dram;

  `include "iol_defs.vh"

  localparam int DRAM_ID_W = 8;
  localparam int BASE_W = DRAM_ADDR_W - 12;
  localparam int NUM_BG = 5;
  localparam int WATCHDOG = 20000;
  localparam logic [BASE_W-1:0] CACHE_BASE = 22'h10_0000;
  localparam logic [BASE_W-1:0] POISON_BASE = 22'h10_8400;
  localparam int RO_FRAMES = 32;
  localparam int HW_FRAME0 = 32;
  localparam int HW_FRAMES = 16;
  localparam int BG_FRAME0 = 48;
  localparam int BG_FRAMES = 16;
  localparam int BG_TAGS = 64;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  // DUT ports
  logic [DRAM_ID_W-1:0] awid, arid, bid, rid;
  logic [DRAM_ADDR_W-1:0] awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic awvalid, awready, wlast, wvalid, wready, bvalid, bready;
  logic arvalid, arready, rlast, rvalid, rready;
  logic [DATA_W-1:0] wdata, rdata;
  logic [STRB_W-1:0] wstrb;

  logic drd_valid, drd_ready, drd_poison, dwr_valid, dwr_ready, dwr_poison;
  logic [FRAME_ID_W-1:0] drd_frame, dwr_frame;
  logic [LINE_W-1:0] drd_line, dwr_line;
  logic [RTAG_W-1:0] drd_tag;
  logic [WTAG_W-1:0] dwr_tag;
  logic hrd_valid, hrd_beat, hrd_poison, hwr_valid, hwr_err;
  logic hrd_any;
  logic [(1 << RTAG_W)-1:0] next_map, next_beat, next_poison;
  logic [RTAG_W-1:0] hrd_tag;
  logic [DATA_W-1:0] hrd_data;
  logic [WTAG_W-1:0] hwr_tag;
  logic wbuf_rd_en, wbuf_rd_beat;
  logic [WTAG_W-1:0] wbuf_rd_tag;
  logic [DATA_W-1:0] wbuf_rd_data;
  logic [STRB_W-1:0] wbuf_rd_strb;
  logic [(1 << RTAG_W)-1:0] rline_beat;
  logic [(1 << RTAG_W)-1:0] rline_one;

  logic [NUM_BG-1:0] q_valid, q_ready, q_write, w_valid, w_ready, w_last;
  logic [NUM_BG-1:0] r_valid, r_last, b_valid;
  logic [DRAM_ADDR_W-1:0] q_addr[NUM_BG];
  logic [DLEN_W-1:0] q_len[NUM_BG];
  logic [TAG_W-1:0] q_tag[NUM_BG], r_tag[NUM_BG], b_tag[NUM_BG];
  logic [DATA_W-1:0] w_data[NUM_BG], r_data[NUM_BG];
  logic [STRB_W-1:0] w_strb[NUM_BG];
  logic rd_err_valid, wr_err_valid;
  logic [ERR_INFO_W-1:0] rd_err_info, wr_err_info;

  iol_dram dut (
      .clk(clk),
      .rst_n(rst_n),
      .m_axi_awid(awid),
      .m_axi_awaddr(awaddr),
      .m_axi_awlen(awlen),
      .m_axi_awsize(awsize),
      .m_axi_awburst(awburst),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_wdata(wdata),
      .m_axi_wstrb(wstrb),
      .m_axi_wlast(wlast),
      .m_axi_wvalid(wvalid),
      .m_axi_wready(wready),
      .m_axi_bid(bid),
      .m_axi_bresp(bresp),
      .m_axi_bvalid(bvalid),
      .m_axi_bready(bready),
      .m_axi_arid(arid),
      .m_axi_araddr(araddr),
      .m_axi_arlen(arlen),
      .m_axi_arsize(arsize),
      .m_axi_arburst(arburst),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_rid(rid),
      .m_axi_rdata(rdata),
      .m_axi_rresp(rresp),
      .m_axi_rlast(rlast),
      .m_axi_rvalid(rvalid),
      .m_axi_rready(rready),
      .reg_base_cache(CACHE_BASE),
      .reg_base_poison(POISON_BASE),
      .dir_drd_valid(drd_valid),
      .drm_drd_ready(drd_ready),
      .dir_drd_frame(drd_frame),
      .dir_drd_line(drd_line),
      .dir_drd_tag(drd_tag),
      .dir_drd_poison(drd_poison),
      .dir_dwr_valid(dwr_valid),
      .drm_dwr_ready(dwr_ready),
      .dir_dwr_frame(dwr_frame),
      .dir_dwr_line(dwr_line),
      .dir_dwr_tag(dwr_tag),
      .dir_dwr_poison(dwr_poison),
      .drm_hrd_valid(hrd_any),
      .drm_hrd_tag(hrd_tag),
      .drm_hrd_data(hrd_data),
      .drm_rline_map(next_map),
      .drm_rline_beat(next_beat),
      .drm_rline_poison(next_poison),
      .drm_hwr_valid(hwr_valid),
      .drm_hwr_tag(hwr_tag),
      .drm_hwr_err(hwr_err),
      .drm_wbuf_rd_en(wbuf_rd_en),
      .drm_wbuf_rd_tag(wbuf_rd_tag),
      .drm_wbuf_rd_beat(wbuf_rd_beat),
      .hst_wbuf_rd_data(wbuf_rd_data),
      .hst_wbuf_rd_strb(wbuf_rd_strb),
      .hst_rline_beat(rline_beat),
      .hst_rline_one(rline_one),
      .mis_dmq_valid(q_valid[0]),
      .drm_mis_dmq_ready(q_ready[0]),
      .mis_dmq_write(q_write[0]),
      .mis_dmq_addr(q_addr[0]),
      .mis_dmq_len(q_len[0]),
      .mis_dmq_tag(q_tag[0]),
      .mis_dmw_valid(w_valid[0]),
      .drm_mis_dmw_ready(w_ready[0]),
      .mis_dmw_data(w_data[0]),
      .mis_dmw_strb(w_strb[0]),
      .mis_dmw_last(w_last[0]),
      .drm_mis_dmr_valid(r_valid[0]),
      .drm_mis_dmr_data(r_data[0]),
      .drm_mis_dmr_last(r_last[0]),
      .drm_mis_dmr_tag(r_tag[0]),
      .drm_mis_dmb_valid(b_valid[0]),
      .drm_mis_dmb_tag(b_tag[0]),
      .pgw_dmq_valid(q_valid[1]),
      .drm_pgw_dmq_ready(q_ready[1]),
      .pgw_dmq_write(q_write[1]),
      .pgw_dmq_addr(q_addr[1]),
      .pgw_dmq_len(q_len[1]),
      .pgw_dmq_tag(q_tag[1]),
      .pgw_dmw_valid(w_valid[1]),
      .drm_pgw_dmw_ready(w_ready[1]),
      .pgw_dmw_data(w_data[1]),
      .pgw_dmw_strb(w_strb[1]),
      .pgw_dmw_last(w_last[1]),
      .drm_pgw_dmr_valid(r_valid[1]),
      .drm_pgw_dmr_data(r_data[1]),
      .drm_pgw_dmr_last(r_last[1]),
      .drm_pgw_dmr_tag(r_tag[1]),
      .drm_pgw_dmb_valid(b_valid[1]),
      .drm_pgw_dmb_tag(b_tag[1]),
      .map_dmq_valid(q_valid[2]),
      .drm_map_dmq_ready(q_ready[2]),
      .map_dmq_write(q_write[2]),
      .map_dmq_addr(q_addr[2]),
      .map_dmq_len(q_len[2]),
      .map_dmq_tag(q_tag[2]),
      .map_dmw_valid(w_valid[2]),
      .drm_map_dmw_ready(w_ready[2]),
      .map_dmw_data(w_data[2]),
      .map_dmw_strb(w_strb[2]),
      .map_dmw_last(w_last[2]),
      .drm_map_dmr_valid(r_valid[2]),
      .drm_map_dmr_data(r_data[2]),
      .drm_map_dmr_last(r_last[2]),
      .drm_map_dmr_tag(r_tag[2]),
      .drm_map_dmb_valid(b_valid[2]),
      .drm_map_dmb_tag(b_tag[2]),
      .gc_dmq_valid(q_valid[3]),
      .drm_gc_dmq_ready(q_ready[3]),
      .gc_dmq_write(q_write[3]),
      .gc_dmq_addr(q_addr[3]),
      .gc_dmq_len(q_len[3]),
      .gc_dmq_tag(q_tag[3]),
      .gc_dmw_valid(w_valid[3]),
      .drm_gc_dmw_ready(w_ready[3]),
      .gc_dmw_data(w_data[3]),
      .gc_dmw_strb(w_strb[3]),
      .gc_dmw_last(w_last[3]),
      .drm_gc_dmr_valid(r_valid[3]),
      .drm_gc_dmr_data(r_data[3]),
      .drm_gc_dmr_last(r_last[3]),
      .drm_gc_dmr_tag(r_tag[3]),
      .drm_gc_dmb_valid(b_valid[3]),
      .drm_gc_dmb_tag(b_tag[3]),
      .pwr_dmq_valid(q_valid[4]),
      .drm_pwr_dmq_ready(q_ready[4]),
      .pwr_dmq_write(q_write[4]),
      .pwr_dmq_addr(q_addr[4]),
      .pwr_dmq_len(q_len[4]),
      .pwr_dmq_tag(q_tag[4]),
      .pwr_dmw_valid(w_valid[4]),
      .drm_pwr_dmw_ready(w_ready[4]),
      .pwr_dmw_data(w_data[4]),
      .pwr_dmw_strb(w_strb[4]),
      .pwr_dmw_last(w_last[4]),
      .drm_pwr_dmr_valid(r_valid[4]),
      .drm_pwr_dmr_data(r_data[4]),
      .drm_pwr_dmr_last(r_last[4]),
      .drm_pwr_dmr_tag(r_tag[4]),
      .drm_pwr_dmb_valid(b_valid[4]),
      .drm_pwr_dmb_tag(b_tag[4]),
      .drm_rd_err_valid(rd_err_valid),
      .drm_rd_err_info(rd_err_info),
      .drm_wr_err_valid(wr_err_valid),
      .drm_wr_err_info(wr_err_info)
  );

  // Take a host beat as the host does, by the port's tables for its tag
  assign hrd_valid = hrd_any && !next_map[hrd_tag];
  assign hrd_beat = next_beat[hrd_tag];
  assign hrd_poison = next_poison[hrd_tag];

  int errors = 0;
  int cycle = 0;
  int last_progress = 0;
  int checks = 0;

  task automatic fail(input string what);
    errors++;
    $display("FAIL: %s (cycle %0d)", what, cycle);
    if (errors > 10) $fatal(1, "FAIL: too many errors");
  endtask

  // DRAM memory, initial contents derived from the address
  logic [DATA_W-1:0] mem[longint];
  function automatic logic [DATA_W-1:0] initial_beat(longint beat);
    logic [DATA_W-1:0] value;
    for (int i = 0; i < 8; i++) value[i*32+:32] = 32'(beat * 32'h9E37_79B1 + i * 7 + 13);
    return value;
  endfunction
  function automatic logic [DATA_W-1:0] mem_read(longint beat);
    return mem.exists(beat) ? mem[beat] : initial_beat(beat);
  endfunction
  function automatic logic [DATA_W-1:0] merge(
      logic [DATA_W-1:0] old_value, logic [DATA_W-1:0] new_value, logic [STRB_W-1:0] strb);
    for (int i = 0; i < STRB_W; i++) if (strb[i]) old_value[i*8+:8] = new_value[i*8+:8];
    return old_value;
  endfunction

  // Slave bursts in flight
  typedef struct {
    logic [DRAM_ID_W-1:0] id;
    longint beat;
    int len;
    int done;
    int due;
    bit err;
  } burst_t;
  burst_t reads[$];
  burst_t writes[$];
  int sending;
  logic [DATA_W-1:0] wq_data[$];
  logic [STRB_W-1:0] wq_strb[$];
  bit wq_last[$];

  // Error responses: a beat of a read or a write burst gets SLVERR or DECERR now and then, and
  // the port must log one entry per such burst with the burst's address bits 33:2
  localparam int ERR_DEADLINE = 6;
  typedef struct {
    logic [ERR_INFO_W-1:0] info;
    int due;
  } err_t;
  err_t rd_err_expect[$];
  err_t wr_err_expect[$];
  int rd_err_entries = 0;
  int wr_err_entries = 0;
  bit errors_on;
  function automatic logic [1:0] error_resp(int one_in);
    if (!errors_on || $urandom_range(0, one_in - 1) != 0) return 2'b00;
    return $urandom_range(0, 1) ? 2'b10 : 2'b11;
  endfunction
  function automatic err_t error_entry(longint beat);
    err_t entry;
    entry.info = ERR_INFO_W'(beat << 3);
    entry.due  = cycle + ERR_DEADLINE;
    return entry;
  endfunction

  // Directed phase: every AR handshake with its cycle, and a fixed DRAM latency
  localparam int DIRECTED_LATENCY = 10;
  bit directed;
  int directed_latency;
  bit force_map_error;
  int ar_log_cycle[$];
  logic [DRAM_ID_W-1:0] ar_log_id[$];
  logic [DRAM_ADDR_W-1:0] ar_log_addr[$];
  int ar_log_len[$];
  int r_log_cycle[$];
  logic [DRAM_ID_W-1:0] r_log_id[$];

  function automatic bit overlaps(longint a_beat, int a_len, longint b_beat, int b_len);
    longint a_first = a_beat >> 1;
    longint a_last = (a_beat + a_len - 1) >> 1;
    longint b_first = b_beat >> 1;
    longint b_last = (b_beat + b_len - 1) >> 1;
    return !(a_last < b_first || b_last < a_first);
  endfunction

  assign bready = 1'b1;

  // Slave model
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle - last_progress > WATCHDOG) $fatal(1, "FAIL: watchdog, no progress");
    if (!rst_n) begin
      reads.delete();
      writes.delete();
      sending = -1;
      wq_data.delete();
      wq_strb.delete();
      wq_last.delete();
      rvalid <= 1'b0;
      bvalid <= 1'b0;
    end else begin
      // Check that a read never passes a write to its line, nor the reverse
      if (arvalid && arready) begin
        automatic burst_t burst;
        burst.id   = arid;
        burst.beat = longint'(araddr) >> 5;
        burst.len  = int'(arlen) + 1;
        burst.done = 0;
        burst.err  = 0;
        burst.due  = cycle + (directed ? directed_latency : 10 + $urandom_range(0, 40));
        if (directed) begin
          ar_log_cycle.push_back(cycle);
          ar_log_id.push_back(arid);
          ar_log_addr.push_back(araddr);
          ar_log_len.push_back(int'(arlen) + 1);
        end
        foreach (writes[i])
        if (overlaps(burst.beat, burst.len, writes[i].beat, writes[i].len))
          fail($sformatf("read %h issued over a write in flight", araddr));
        reads.push_back(burst);
      end
      if (awvalid && awready) begin
        automatic burst_t burst;
        burst.id   = awid;
        burst.beat = longint'(awaddr) >> 5;
        burst.len  = int'(awlen) + 1;
        burst.done = 0;
        burst.err  = 0;
        burst.due  = 0;
        foreach (reads[i])
        if (overlaps(burst.beat, burst.len, reads[i].beat, reads[i].len))
          fail($sformatf("write %h issued over a read in flight", awaddr));
        writes.push_back(burst);
      end
      // Write data may come before its address, as AXI allows, and waits for it here
      if (wvalid && wready) begin
        wq_data.push_back(wdata);
        wq_strb.push_back(wstrb);
        wq_last.push_back(wlast);
        if (wq_data.size() > 64) fail("write data far ahead of its address");
      end
      while (wq_data.size() > 0) begin
        automatic int index = 0;
        while (index < writes.size() && writes[index].done == writes[index].len) index++;
        if (index == writes.size()) break;
        begin
          automatic longint beat = writes[index].beat + writes[index].done;
          mem[beat] = merge(mem_read(beat), wq_data[0], wq_strb[0]);
          writes[index].done++;
          if (wq_last[0] != (writes[index].done == writes[index].len)) fail("wlast misplaced");
          if (writes[index].done == writes[index].len)
            writes[index].due = cycle + 3 + $urandom_range(0, 10);
          void'(wq_data.pop_front());
          void'(wq_strb.pop_front());
          void'(wq_last.pop_front());
        end
      end
      // Write responses in order
      if (bvalid) begin
        void'(writes.pop_front());
        bvalid <= 1'b0;
      end else if (writes.size() > 0 && writes[0].done == writes[0].len &&
                   writes[0].due <= cycle) begin
        automatic logic [1:0] resp = error_resp(12);
        bvalid <= 1'b1;
        bid <= writes[0].id;
        bresp <= resp;
        if (resp != 2'b00) wr_err_expect.push_back(error_entry(writes[0].beat));
      end
      // Read data: any due burst without an older one of its ID, and in random traffic a burst
      // may stop between beats for one of another ID, as AXI allows
      if (rvalid && rlast) begin
        reads.delete(sending);
        sending = -1;
      end
      if (sending < 0 || (!directed && $urandom_range(0, 2) == 0)) begin
        automatic int pick = sending;
        foreach (reads[i]) begin
          automatic bit older = 0;
          for (int j = 0; j < i; j++) if (reads[j].id == reads[i].id) older = 1;
          if (!older && reads[i].due <= cycle && (pick < 0 || $urandom_range(0, 1) == 1)) pick = i;
        end
        sending = pick;
      end
      if (sending >= 0) begin
        automatic logic [1:0] resp = error_resp(40);
        automatic int index = reads[sending].done;
        if (force_map_error && !reads[sending].id[DRAM_ID_W-1] &&
            reads[sending].beat >= longint'(POISON_BASE) << 7)
          resp = 2'b10;
        rvalid <= 1'b1;
        rid <= reads[sending].id;
        rdata <= resp == 2'b00 ? mem_read(
            reads[sending].beat + index
        ) : error_data(
            reads[sending].id, reads[sending].beat + index
        );
        rlast <= index == reads[sending].len - 1;
        rresp <= resp;
        if (resp != 2'b00) reads[sending].err = 1;
        if (reads[sending].err && index == reads[sending].len - 1)
          rd_err_expect.push_back(error_entry(reads[sending].beat));
        if (directed && index == 0) begin
          r_log_cycle.push_back(cycle + 1);
          r_log_id.push_back(reads[sending].id);
        end
        reads[sending].done++;
      end else begin
        rvalid <= 1'b0;
      end
    end
  end

  always @(negedge clk) begin
    awready <= directed || $urandom_range(0, 3) != 0;
    arready <= directed || $urandom_range(0, 3) != 0;
    wready  <= directed || $urandom_range(0, 3) != 0;
  end

  // Check the error log entries against the bursts that got an error response
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_err_expect.delete();
      wr_err_expect.delete();
    end else begin
      if (rd_err_valid) begin
        if (rd_err_expect.size() == 0)
          fail($sformatf("read error entry %h for no burst", rd_err_info));
        else begin
          automatic err_t entry = rd_err_expect.pop_front();
          if (rd_err_info !== entry.info)
            fail($sformatf("read error entry %h, expected %h", rd_err_info, entry.info));
          rd_err_entries++;
          checks++;
        end
      end
      if (wr_err_valid) begin
        if (wr_err_expect.size() == 0)
          fail($sformatf("write error entry %h for no burst", wr_err_info));
        else begin
          automatic err_t entry = wr_err_expect.pop_front();
          if (wr_err_info !== entry.info)
            fail($sformatf("write error entry %h, expected %h", wr_err_info, entry.info));
          wr_err_entries++;
          checks++;
        end
      end
      if (rd_err_expect.size() != 0 && rd_err_expect[0].due < cycle) begin
        fail($sformatf("no error entry %h for a read burst", rd_err_expect[0].info));
        void'(rd_err_expect.pop_front());
      end
      if (wr_err_expect.size() != 0 && wr_err_expect[0].due < cycle) begin
        fail($sformatf("no error entry %h for a write burst", wr_err_expect[0].info));
        void'(wr_err_expect.pop_front());
      end
    end
  end

  // Host write buffer
  logic [DATA_W-1:0] wbuf_data[64][2];
  logic [STRB_W-1:0] wbuf_strb[64][2];
  always @(posedge clk) begin
    if (wbuf_rd_en) begin
      wbuf_rd_data <= wbuf_data[wbuf_rd_tag][wbuf_rd_beat];
      wbuf_rd_strb <= wbuf_strb[wbuf_rd_tag][wbuf_rd_beat];
    end
  end

  // Reference: line contents as the testbench expects them
  function automatic longint cache_beat(int frame, int line, int beat);
    return ((longint'(CACHE_BASE) + frame) << 7) + line * 2 + beat;
  endfunction
  function automatic longint poison_beat(int frame);
    return ((longint'(POISON_BASE) << 12) + (longint'(frame) << 4)) >> 5;
  endfunction

  logic [DATA_W-1:0] model[longint];
  function automatic logic [DATA_W-1:0] model_read(longint beat);
    return model.exists(beat) ? model[beat] : initial_beat(beat);
  endfunction

  // Lines busy with a request of the testbench
  int busy[longint];
  function automatic bit line_free(longint beat);
    return !busy.exists(beat >> 1) || busy[beat>>1] == 0;
  endfunction
  function automatic void mark(longint beat, int len, int delta);
    for (longint l = beat >> 1; l <= (beat + len - 1) >> 1; l++) begin
      if (!busy.exists(l)) busy[l] = 0;
      busy[l] += delta;
    end
  endfunction

  // Host reads in flight by tag
  bit rtag_busy[128];
  logic [DATA_W-1:0] rtag_expect[128][2];
  bit rtag_poison[128][2];
  longint rtag_beat[128];
  int rtag_beats[128];
  bit rtag_got[128][2];
  bit rtag_order[128];
  bit wtag_busy[64];
  longint wtag_beat[64];
  bit wtag_poisoned[64];
  bit wtag_expect_err[64];

  // Background requests in flight by client and tag
  bit bg_busy[NUM_BG][BG_TAGS];
  bit bg_write[NUM_BG][BG_TAGS];
  longint bg_beat[NUM_BG][BG_TAGS];
  int bg_len[NUM_BG][BG_TAGS];
  int bg_got[NUM_BG][BG_TAGS];
  logic [DATA_W-1:0] bg_wdata[NUM_BG][$];
  logic [STRB_W-1:0] bg_wstrb[NUM_BG][$];
  bit bg_wlast[NUM_BG][$];

  // Poison map bits of the read-only frames, set once
  logic [POISON_W-1:0] poison_map[RO_FRAMES + HW_FRAMES];
  function automatic bit poisoned_frame(int frame);
    return frame < 8 || frame == HW_FRAME0 || frame == HW_FRAME0 + 1;
  endfunction
  function automatic void store_map(int frame);
    automatic longint beat = poison_beat(frame);
    automatic logic [DATA_W-1:0] value = model_read(beat);
    value[(frame%2)*128+:128] = poison_map[frame];
    model[beat] = value;
  endfunction

  int host_reads = 0;
  int host_writes = 0;
  int bg_ops = 0;
  int poison_hits = 0;
  int dropped_writes = 0;
  int empty_poisoned = 0;
  int line_rereads = 0;
  int split_lines = 0;
  int split_plain = 0;
  int single_lines[2] = '{0, 0};
  int map_reads = 0;
  int cached_hits = 0;
  int map_writes = 0;
  int map_rereads = 0;
  int damaged_maps = 0;
  bit stimulus_on;

  // DRAM reads that each host line must get, in order, by tag
  longint rtag_read_beat[128][2];
  int rtag_read_len[128][2];
  int rtag_reads[128];
  int rtag_sent[128];
  int rtag_maps[128];
  int rtag_wanted[128];
  int rtag_frame[128];
  bit rtag_need_map[128];
  bit rtag_either[128];
  bit rtag_poison_alt[128][2];

  // Map writes of the background to the read-only poisoned frames
  // Reads of a frame wait while its map beat is being written. A read in flight when the write
  // is requested may see either map. The first read of a frame after the write must read the
  // map again, unless a read in flight across the write may have brought the new map in.
  bit map_write_open[RO_FRAMES];
  bit map_dirty[RO_FRAMES];
  bit map_crossed[RO_FRAMES];
  int map_readers[RO_FRAMES];
  bit bg_map[NUM_BG][BG_TAGS];
  int bg_map_pair[NUM_BG][BG_TAGS];

  // Start a host read hit of one line, which the host wants whole or one beat of
  // A line wanted whole from beat 1 is read as beat 1 then beat 0, a whole line from beat 0 as
  // one 2-beat read, and a single beat as one single-beat read of that beat.
  task automatic start_read(input int tag, input int frame, input int line, input bit one,
                            input bit first);
    automatic longint beat = cache_beat(frame, line, 0);
    automatic bit poison = poisoned_frame(frame);
    rline_beat[tag] <= first;
    rline_one[tag]  <= one;
    rtag_order[tag]  = first;
    rtag_wanted[tag] = one ? 1 : 2;
    if (one) begin
      single_lines[first]++;
      rtag_reads[tag] = 1;
      rtag_read_beat[tag][0] = beat + first;
      rtag_read_len[tag][0] = 1;
    end else if (first) begin
      if (poison) split_lines++;
      else split_plain++;
      rtag_reads[tag] = 2;
      rtag_read_beat[tag] = '{beat + 1, beat};
      rtag_read_len[tag] = '{1, 1};
    end else begin
      rtag_reads[tag] = 1;
      rtag_read_beat[tag][0] = beat;
      rtag_read_len[tag][0] = 2;
    end
    rtag_sent[tag] = 0;
    rtag_maps[tag] = 0;
    rtag_frame[tag] = frame;
    rtag_either[tag] = 0;
    rtag_need_map[tag] = 0;
    if (poison && frame < RO_FRAMES) begin
      rtag_need_map[tag] = map_dirty[frame];
      map_dirty[frame]   = 0;
      map_readers[frame]++;
    end
    drd_valid <= 1'b1;
    drd_frame <= FRAME_ID_W'(frame);
    drd_line <= LINE_W'(line);
    drd_tag <= RTAG_W'(tag);
    drd_poison <= poison;
    rtag_busy[tag]  = 1;
    rtag_beat[tag]  = beat;
    rtag_beats[tag] = 0;
    rtag_got[tag]   = '{0, 0};
    for (int b = 0; b < 2; b++) begin
      rtag_expect[tag][b] = model_read(beat + b);
      rtag_poison[tag][b] = poison && poison_map[frame][line*2+b];
    end
    mark(beat, 2, 1);
  endtask

  // Check every DRAM read of a host tag against the reads its line must get: at most one map
  // read of a poisoned frame ahead of the line reads, then the line reads in order, none twice
  always @(posedge clk)
    if (rst_n && arvalid && arready && !arid[DRAM_ID_W-1]) begin
      automatic int tag = arid[RTAG_W-1:0];
      automatic longint beat = longint'(araddr) >> 5;
      automatic int len = int'(arlen) + 1;
      automatic int sent = rtag_sent[tag];
      if (!rtag_busy[tag]) fail($sformatf("DRAM read %h for idle host tag %0d", araddr, tag));
      else if (poisoned_frame(
              rtag_frame[tag]
          ) && beat == poison_beat(
              rtag_frame[tag]
          ) && len == 1) begin
        if (rtag_maps[tag] != 0 || sent != 0)
          fail($sformatf("map read of host tag %0d out of place", tag));
        rtag_maps[tag]++;
        map_reads++;
      end else if (sent >= rtag_reads[tag]) begin
        line_rereads++;
        fail($sformatf("host tag %0d reads %h, %0d beats, past its line reads", tag, araddr, len));
      end else if (beat != rtag_read_beat[tag][sent] || len != rtag_read_len[tag][sent]) begin
        fail($sformatf(
             "host tag %0d read %0d is %h, %0d beats, expected %h, %0d beats",
             tag,
             sent,
             araddr,
             len,
             rtag_read_beat[tag][sent] << 5,
             rtag_read_len[tag][sent]
             ));
        rtag_sent[tag]++;
      end else begin
        rtag_sent[tag]++;
      end
    end

  // Data of a beat with an error response: a read hit's map beat comes back damaged, so that
  // the hit may see any bits and a cache of map entries must not keep them
  function automatic logic [DATA_W-1:0] error_data(logic [DRAM_ID_W-1:0] id, longint beat);
    automatic int tag = id[RTAG_W-1:0];
    automatic int frame = rtag_frame[tag];
    automatic logic [DATA_W-1:0] data = mem_read(beat);
    if (!id[DRAM_ID_W-1] && rtag_busy[tag] && poisoned_frame(
            frame
        ) && beat == poison_beat(
            frame
        )) begin
      automatic int line = int'((rtag_beat[tag] - cache_beat(frame, 0, 0)) >> 1);
      data = data ^ {8{$urandom()}};
      rtag_either[tag] = 1;
      for (int b = 0; b < 2; b++) rtag_poison_alt[tag][b] = data[(frame%2)*128+line*2+b];
      damaged_maps++;
    end
    return data;
  endfunction

  // Write the map beat of a pair of read-only poisoned frames whole with new bits
  // Offer a background request and note it as in flight
  function automatic void start_request(int c, int tag, bit write, longint beat, int len);
    q_valid[c] <= 1'b1;
    q_write[c] <= write;
    q_addr[c]  <= DRAM_ADDR_W'(beat << 5);
    q_len[c]   <= DLEN_W'(len - 1);
    q_tag[c]   <= TAG_W'(tag);
    bg_busy[c][tag]  = 1;
    bg_write[c][tag] = write;
    bg_beat[c][tag]  = beat;
    bg_len[c][tag]   = len;
    bg_got[c][tag]   = 0;
  endfunction

  function automatic void start_map_write(int tag, int pair);
    automatic longint beat = poison_beat(pair);
    automatic logic [DATA_W-1:0] data = {8{$urandom()}};
    start_request(0, tag, 1'b1, beat, 1);
    bg_map[0][tag] = 1;
    bg_map_pair[0][tag] = pair;
    bg_wdata[0].push_back(data);
    bg_wstrb[0].push_back('1);
    bg_wlast[0].push_back(1'b1);
    model[beat] = data;
    map_writes++;
    for (int f = pair; f < pair + 2; f++) begin
      map_write_open[f] = 1;
      map_crossed[f] = map_readers[f] != 0;
      poison_map[f] = data[(f%2)*128+:128];
      foreach (rtag_busy[t])
      if (rtag_busy[t] && rtag_frame[t] == f) begin
        automatic int line = int'((rtag_beat[t] - cache_beat(f, 0, 0)) >> 1);
        rtag_either[t] = 1;
        for (int b = 0; b < 2; b++) rtag_poison_alt[t][b] = poison_map[f][line*2+b];
      end
    end
  endfunction

  // Directed stream of one-line reads on one client
  localparam int RATE_CLIENT = 4;
  localparam int RATE_LINES = 256;
  localparam int RATE_LATENCY = 40;
  localparam int RATE_MARGIN = 16;
  int rate_left;
  int rate_tag;

  // Directed request and its timing
  typedef struct {
    int tag;
    int frame;
    int line;
    bit one;
    bit first;
  } directed_t;
  directed_t directed_q[$];
  bit directed_map_go;
  int directed_map_pair;
  int directed_drd_cycle[128];
  int directed_host_cycle[128][2];
  always @(posedge clk)
    if (rst_n && directed) begin
      if (drd_valid) directed_drd_cycle[drd_tag] = cycle;
      if (hrd_valid && directed_host_cycle[hrd_tag][hrd_beat] < 0)
        directed_host_cycle[hrd_tag][hrd_beat] = cycle;
    end

  // Stimulus
  always @(posedge clk) begin
    if (!rst_n) begin
      drd_valid <= 1'b0;
      dwr_valid <= 1'b0;
      q_valid   <= '0;
    end else begin
      // Host read
      // Hit requests are pulses, sent only while the port shows room
      drd_valid <= 1'b0;
      if (directed_q.size() > 0) begin
        automatic directed_t hit = directed_q.pop_front();
        start_read(hit.tag, hit.frame, hit.line, hit.one, hit.first);
      end else if (stimulus_on && drd_ready && $urandom_range(0, 2) == 0) begin
        automatic int tag = $urandom_range(0, 127);
        automatic int frame = $urandom_range(0, RO_FRAMES + HW_FRAMES - 1);
        automatic int line = $urandom_range(0, 63);
        automatic bit one = $urandom_range(0, 1);
        automatic bit first = $urandom_range(0, 1);
        if (!rtag_busy[tag] && line_free(
                cache_beat(frame, line, 0)
            ) && !(frame < RO_FRAMES && map_write_open[frame]))
          start_read(tag, frame, line, one, first);
      end
      // Host write, with poison flag on the first two write frames
      dwr_valid <= 1'b0;
      if (stimulus_on && dwr_ready && $urandom_range(0, 3) == 0) begin
        automatic int tag = $urandom_range(0, 63);
        automatic int frame = HW_FRAME0 + $urandom_range(0, HW_FRAMES - 1);
        automatic int line = $urandom_range(0, 63);
        automatic longint beat = cache_beat(frame, line, 0);
        if (!wtag_busy[tag] && line_free(beat)) begin
          for (int b = 0; b < 2; b++) begin
            wbuf_data[tag][b] = {8{$urandom()}};
            case ($urandom_range(
                0, 2
            ))
              0: wbuf_strb[tag][b] = '1;
              1: wbuf_strb[tag][b] = STRB_W'($urandom());
              default: wbuf_strb[tag][b] = '0;
            endcase
          end
          dwr_valid <= 1'b1;
          dwr_frame <= FRAME_ID_W'(frame);
          dwr_line <= LINE_W'(line);
          dwr_tag <= WTAG_W'(tag);
          dwr_poison <= poisoned_frame(frame);
          wtag_busy[tag] = 1;
          wtag_beat[tag] = beat;
          wtag_expect_err[tag] = 0;
          for (int b = 0; b < 2; b++) begin
            automatic bit hit = poisoned_frame(frame) && poison_map[frame][line*2+b];
            automatic bit full = wbuf_strb[tag][b] == '1;
            automatic bit empty = wbuf_strb[tag][b] == '0;
            // Partial writes into poisoned beats are dropped; full beats clear poison; a beat
            // with no strobe writes nothing, keeps its poison and is no error
            if (hit && !full && !empty) wtag_expect_err[tag] = 1;
            else model[beat+b] = merge(model_read(beat + b), wbuf_data[tag][b], wbuf_strb[tag][b]);
            if (hit && full) poison_map[frame][line*2+b] = 1'b0;
            if (hit && empty) empty_poisoned++;
          end
          if (poisoned_frame(frame)) store_map(frame);
          mark(beat, 2, 1);
        end
      end
      // Background clients: miss handler writes of lines and of the map, page writer and mapping
      // read and write
      for (int c = 0; c < 3; c++) begin
        if (q_valid[c] && q_ready[c]) q_valid[c] <= 1'b0;
        if (stimulus_on && c == 0 && (!q_valid[c] || q_ready[c]) && $urandom_range(
                0, 199
            ) == 0) begin
          automatic int tag = $urandom_range(0, 15);
          automatic int pair = 2 * $urandom_range(0, 3);
          if (!bg_busy[c][tag] && !map_write_open[pair]) start_map_write(tag, pair);
        end else if (stimulus_on && (!q_valid[c] || q_ready[c]) && $urandom_range(0, 4) == 0) begin
          automatic int tag = $urandom_range(0, 15);
          automatic bit write = (c == 0) ? 1'b1 : $urandom_range(0, 1);
          automatic int frame = BG_FRAME0 + $urandom_range(0, BG_FRAMES - 1);
          automatic int first = $urandom_range(0, 127);
          automatic int len = (c == 0) ? 2 : $urandom_range(1, 16);
          longint beat;
          automatic bit free = 1;
          if (first + len > 128) first = 128 - len;
          if (!write && $urandom_range(0, 1))
            frame = $urandom_range(RO_FRAMES, RO_FRAMES + HW_FRAMES - 1);
          beat = cache_beat(frame, 0, 0) + first;
          for (longint l = beat >> 1; l <= (beat + len - 1) >> 1; l++)
          if (busy.exists(l) && busy[l] != 0) free = 0;
          if (!bg_busy[c][tag] && free && (write || bg_wdata[c].size() == 0)) begin
            start_request(c, tag, write, beat, len);
            mark(beat, len, 1);
            if (write) begin
              for (int b = 0; b < len; b++) begin
                automatic logic [DATA_W-1:0] data = {8{$urandom()}};
                automatic logic [STRB_W-1:0] strb = $urandom_range(0, 1) ? '1 : STRB_W'($urandom());
                bg_wdata[c].push_back(data);
                bg_wstrb[c].push_back(strb);
                bg_wlast[c].push_back(b == len - 1);
                model[beat+b] = merge(model_read(beat + b), data, strb);
              end
            end
          end
        end
      end
      // Directed stream of one-line reads, each on the lowest free tag
      if (q_valid[RATE_CLIENT] && q_ready[RATE_CLIENT]) q_valid[RATE_CLIENT] <= 1'b0;
      rate_tag = -1;
      for (int t = BG_TAGS - 1; t >= 0; t--) if (!bg_busy[RATE_CLIENT][t]) rate_tag = t;
      if (rate_left > 0 && (!q_valid[RATE_CLIENT] || q_ready[RATE_CLIENT]) && rate_tag >= 0) begin
        automatic int line = RATE_LINES - rate_left;
        automatic longint beat = cache_beat(BG_FRAME0 + (line / 64) % BG_FRAMES, line % 64, 0);
        start_request(RATE_CLIENT, rate_tag, 1'b0, beat, 2);
        mark(beat, 2, 1);
        rate_left = rate_left - 1;
      end
      if (directed_map_go && !q_valid[0]) begin
        directed_map_go = 0;
        start_map_write(0, directed_map_pair);
      end
    end
  end

  // Background write data, in request order per client
  for (genvar c = 0; c < NUM_BG; c++) begin : g_wdata
    assign w_valid[c] = bg_wdata[c].size() > 0;
    assign w_data[c]  = bg_wdata[c].size() > 0 ? bg_wdata[c][0] : '0;
    assign w_strb[c]  = bg_wstrb[c].size() > 0 ? bg_wstrb[c][0] : '0;
    assign w_last[c]  = bg_wlast[c].size() > 0 ? bg_wlast[c][0] : 1'b0;
    always @(posedge clk) begin
      if (w_valid[c] && w_ready[c]) begin
        void'(bg_wdata[c].pop_front());
        void'(bg_wstrb[c].pop_front());
        void'(bg_wlast[c].pop_front());
      end
    end
  end

  // Check responses
  always @(posedge clk)
    if ($test$plusargs("trace") && rst_n) begin
      if (dwr_valid && dwr_ready)
        $display("%0d dwr tag %0d frame %0d line %0d", cycle, dwr_tag, dwr_frame, dwr_line);
      if (hwr_valid) $display("%0d hwr tag %0d", cycle, hwr_tag);
      if (awvalid && awready) $display("%0d AW %h len %0d", cycle, awaddr, awlen);
      if (bvalid) $display("%0d B", cycle);
      for (int c = 0; c < 3; c++)
      if (q_valid[c] && q_ready[c])
        $display(
            "%0d q%0d w%0d tag %0d addr %h len %0d",
            cycle,
            c,
            q_write[c],
            q_tag[c],
            q_addr[c],
            q_len[c]
        );
    end
  always @(posedge clk) begin
    if (rst_n) begin
      if (hrd_valid) begin
        automatic int tag = hrd_tag;
        automatic int b = hrd_beat;
        if (!rtag_busy[tag]) fail($sformatf("host read data for idle tag %0d", tag));
        else begin
          if (hrd_data !== rtag_expect[tag][b])
            fail($sformatf("host read tag %0d beat %0d data", tag, b));
          if (hrd_poison !== rtag_poison[tag][b] &&
              !(rtag_either[tag] && hrd_poison === rtag_poison_alt[tag][b]))
            fail($sformatf("host read tag %0d beat %0d poison", tag, b));
          if (hrd_poison) poison_hits++;
          if (rtag_got[tag][b]) fail($sformatf("host read tag %0d beat %0d twice", tag, b));
          if (rtag_wanted[tag] == 1 && b != int'(rtag_order[tag]))
            fail($sformatf("host read tag %0d gets beat %0d, which it does not want", tag, b));
          if (rtag_beats[tag] == 0 && b != int'(rtag_order[tag]))
            fail($sformatf("host read tag %0d starts at beat %0d", tag, b));
          rtag_got[tag][b] = 1;
          rtag_beats[tag]++;
          if (rtag_beats[tag] == rtag_wanted[tag]) begin
            automatic int frame = rtag_frame[tag];
            if (rtag_sent[tag] != rtag_reads[tag])
              fail($sformatf(
                   "host tag %0d done after %0d of its %0d line reads",
                   tag,
                   rtag_sent[tag],
                   rtag_reads[tag]
                   ));
            if (rtag_need_map[tag] && rtag_maps[tag] == 0)
              fail($sformatf("read of frame %0d after a map write sent no map read", frame));
            if (rtag_need_map[tag]) map_rereads++;
            if (poisoned_frame(frame) && rtag_maps[tag] == 0) cached_hits++;
            if (poisoned_frame(frame) && frame < RO_FRAMES) map_readers[frame]--;
            rtag_busy[tag] = 0;
            mark(rtag_beat[tag], 2, -1);
            host_reads++;
            last_progress = cycle;
          end
          checks++;
        end
      end
      if (hwr_valid) begin
        automatic int tag = hwr_tag;
        if (!wtag_busy[tag]) fail($sformatf("host write done for idle tag %0d", tag));
        else begin
          if (hwr_err !== wtag_expect_err[tag])
            fail($sformatf("host write tag %0d error flag", tag));
          if (hwr_err) dropped_writes++;
          wtag_busy[tag] = 0;
          mark(wtag_beat[tag], 2, -1);
          host_writes++;
          last_progress = cycle;
        end
      end
      for (int c = 0; c < NUM_BG; c++) begin
        if (r_valid[c]) begin
          automatic int tag = r_tag[c];
          if (!bg_busy[c][tag] || bg_write[c][tag])
            fail($sformatf("client %0d read data for tag %0d", c, tag));
          else begin
            if (r_data[c] !== model_read(bg_beat[c][tag] + bg_got[c][tag]))
              fail($sformatf("client %0d tag %0d beat %0d data", c, tag, bg_got[c][tag]));
            bg_got[c][tag]++;
            if (r_last[c] != (bg_got[c][tag] == bg_len[c][tag])) fail("client read last misplaced");
            if (r_last[c]) begin
              bg_busy[c][tag] = 0;
              mark(bg_beat[c][tag], bg_len[c][tag], -1);
              bg_ops++;
              last_progress = cycle;
            end
            checks++;
          end
        end
        if (b_valid[c]) begin
          automatic int tag = b_tag[c];
          if (!bg_busy[c][tag] || !bg_write[c][tag])
            fail($sformatf("client %0d write done for tag %0d", c, tag));
          else begin
            if (bg_map[c][tag]) begin
              for (int f = bg_map_pair[c][tag]; f < bg_map_pair[c][tag] + 2; f++) begin
                map_write_open[f] = 0;
                map_dirty[f] = !map_crossed[f];
              end
              bg_map[c][tag] = 0;
            end
            bg_busy[c][tag] = 0;
            mark(bg_beat[c][tag], bg_len[c][tag], -1);
            bg_ops++;
            last_progress = cycle;
          end
        end
      end
    end
  end

  // Quiet check: every request answered, memory equals the model
  // The poison path serves one access at a time, so the queues of a busy run can take several
  // hundred cycles to drain. The wait ends when all is answered or nothing moved for 400 cycles.
  function automatic bit requests_open();
    foreach (rtag_busy[t]) if (rtag_busy[t]) return 1;
    foreach (wtag_busy[t]) if (wtag_busy[t]) return 1;
    for (int c = 0; c < NUM_BG; c++) for (int t = 0; t < BG_TAGS; t++) if (bg_busy[c][t]) return 1;
    return 0;
  endfunction

  task automatic drain_and_compare();
    automatic int start = cycle;
    stimulus_on   = 0;
    last_progress = cycle;
    while (requests_open() && cycle - last_progress < 400) @(posedge clk);
    repeat (20) @(posedge clk);
    $display("tb_iol_dram: queues drained in %0d cycles", cycle - start);
    foreach (rtag_busy[t]) if (rtag_busy[t]) fail($sformatf("host read tag %0d never answered", t));
    foreach (wtag_busy[t])
      if (wtag_busy[t]) fail($sformatf("host write tag %0d never answered", t));
    for (int c = 0; c < NUM_BG; c++)
      for (int t = 0; t < BG_TAGS; t++)
        if (bg_busy[c][t]) fail($sformatf("client %0d tag %0d never answered", c, t));
    foreach (model[beat])
      if (mem_read(beat) !== model[beat]) fail($sformatf("memory beat %0h differs", beat));
  endtask

  // Time hits on a quiet port, sent one per cycle: from each request to its first wanted beat
  // on drm_hrd, less the DRAM latency of the read that carried that beat (its AR to its first R
  // beat), against a budget, and count the DRAM reads of each
  task automatic directed_hits(input directed_t hits[$], input int budget[$], input int reads[$]);
    automatic int start = cycle;
    automatic bit open = 1;
    ar_log_cycle.delete();
    ar_log_id.delete();
    ar_log_addr.delete();
    ar_log_len.delete();
    r_log_cycle.delete();
    r_log_id.delete();
    foreach (hits[h]) begin
      directed_drd_cycle[hits[h].tag]  = -1;
      directed_host_cycle[hits[h].tag] = '{-1, -1};
      directed_q.push_back(hits[h]);
    end
    @(posedge clk);
    while (open && cycle - start < 500) begin
      @(posedge clk);
      open = directed_q.size() > 0;
      foreach (hits[h]) if (rtag_busy[hits[h].tag]) open = 1;
    end
    foreach (hits[h]) begin
      automatic directed_t hit = hits[h];
      automatic longint line_beat = cache_beat(hit.frame, hit.line, 0);
      automatic longint wanted = line_beat + hit.first;
      automatic int burst = -1;
      automatic int latency = -1;
      automatic int ar_index[$];
      automatic int r_index[$];
      automatic int extra;
      automatic string kind = poisoned_frame(hit.frame) ? "poisoned way" : "plain way";
      automatic string shape = hit.one ? "beat" : "whole line from beat";
      if (rtag_busy[hit.tag]) begin
        fail($sformatf("directed read of frame %0d line %0d never answered", hit.frame, hit.line));
        continue;
      end

      // Find the read of the wanted beat; the reads of one ID return in order
      foreach (ar_log_id[i]) if (ar_log_id[i] == DRAM_ID_W'(hit.tag)) ar_index.push_back(i);
      foreach (r_log_id[i]) if (r_log_id[i] == DRAM_ID_W'(hit.tag)) r_index.push_back(i);
      if (ar_index.size() != r_index.size()) fail("directed reads and their data differ in number");
      foreach (ar_index[k]) begin
        automatic int i = ar_index[k];
        automatic longint beat = longint'(ar_log_addr[i]) >> 5;
        if (burst < 0 && wanted >= beat && wanted < beat + ar_log_len[i] && k < r_index.size())
        begin
          burst   = k;
          latency = r_log_cycle[r_index[k]] - ar_log_cycle[i];
        end
      end
      if (burst < 0 || latency < 0 || directed_host_cycle[hit.tag][hit.first] < 0 ||
          directed_drd_cycle[hit.tag] < 0) begin
        fail("directed read not seen on every port");
        continue;
      end
      extra = directed_host_cycle[hit.tag][hit.first] - directed_drd_cycle[hit.tag] - latency;
      $display("directed hit, %s, %s %0d: request %0d, %0d DRAM reads, wanted beat at the host %0d",
               kind, shape, hit.first, directed_drd_cycle[hit.tag], ar_index.size(),
               directed_host_cycle[hit.tag][hit.first]);
      $display("directed hit, %s, %s %0d: %0d cycles beyond the DRAM latency of %0d, budget %0d",
               kind, shape, hit.first, extra, latency, budget[h]);
      if (extra > budget[h])
        fail($sformatf(
             "hit of frame %0d, %s %0d took %0d cycles beyond the DRAM, budget %0d",
             hit.frame,
             shape,
             hit.first,
             extra,
             budget[h]
             ));
      if (ar_index.size() != reads[h])
        fail($sformatf(
             "hit of frame %0d, %s %0d sent %0d DRAM reads, expected %0d",
             hit.frame,
             shape,
             hit.first,
             ar_index.size(),
             reads[h]
             ));
      checks++;
    end
  endtask

  task automatic directed_hit(input int tag, input int frame, input int line, input bit one,
                              input bit first, input int budget, input int reads);
    automatic directed_t hit = '{tag, frame, line, one, first};
    directed_hits('{hit}, '{budget}, '{reads});
  endtask

  // Fill the map cache with frames 0 to 7, then hit frame 0, the oldest entry, a given number
  // of cycles after a hit on frame 32, whose map then replaces it; the late hit must get the
  // bits of frame 0 whichever cycle the replacement takes
  task automatic directed_fill_race(input int offset);
    automatic int start;
    directed_map_write(0);
    for (int f = 0; f < 8; f++) directed_hit(30 + f, f, 40 + offset, 0, 0, 2, 2);
    start = cycle;
    directed_q.push_back('{40, HW_FRAME0, offset, 0, 0});
    repeat (offset) @(posedge clk);
    directed_q.push_back('{41, 0, 20 + offset, 1, offset % 2});
    @(posedge clk);
    while ((directed_q.size() > 0 || rtag_busy[40] || rtag_busy[41]) && cycle - start < 500)
      @(posedge clk);
    if (rtag_busy[40] || rtag_busy[41]) fail("directed hits of a cache fill never answered");
    checks++;
  endtask

  // Stream one-line reads of one client on a quiet port with a round trip of RATE_LATENCY
  // cycles. The port must take them at the rate of the R channel, one line every two cycles.
  task automatic directed_line_rate();
    automatic int start;
    automatic int took;
    automatic int bound = 2 * RATE_LINES + RATE_LATENCY + RATE_MARGIN;
    automatic bit open = 1;
    directed_latency = RATE_LATENCY;
    @(posedge clk);
    start = cycle;
    rate_left = RATE_LINES;
    while (open && cycle - start < 4 * bound) begin
      @(posedge clk);
      open = rate_left > 0;
      for (int t = 0; t < BG_TAGS; t++) if (bg_busy[RATE_CLIENT][t]) open = 1;
    end
    took = cycle - start;
    directed_latency = DIRECTED_LATENCY;
    $display("tb_iol_dram: %0d one-line reads of client %0d in %0d cycles, bound %0d", RATE_LINES,
             RATE_CLIENT, took, bound);
    if (open) fail("directed line reads never answered");
    else if (took > bound)
      fail($sformatf("%0d one-line reads took %0d cycles, bound %0d", RATE_LINES, took, bound));
    checks++;
  endtask

  // Write a map beat on a quiet port and wait for its response
  task automatic directed_map_write(input int pair);
    automatic int start = cycle;
    directed_map_pair = pair;
    directed_map_go   = 1;
    @(posedge clk);
    while ((directed_map_go || bg_busy[0][0]) && cycle - start < 500) @(posedge clk);
    if (bg_busy[0][0])
      fail($sformatf("directed map write of frames %0d and %0d never answered", pair, pair + 1));
  endtask

  initial begin
    int cycles;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    rst_n = 1'b0;
    stimulus_on = 0;
    errors_on = 1;
    directed = 0;
    directed_latency = DIRECTED_LATENCY;
    rate_left = 0;
    force_map_error = 0;
    directed_map_go = 0;
    rline_beat = '0;
    rline_one = '0;
    // Poison map: random bits for the first eight frames
    for (int f = 0; f < RO_FRAMES + HW_FRAMES; f++) begin
      poison_map[f] = '0;
      if (poisoned_frame(f)) poison_map[f] = {4{$urandom()}};
      begin
        automatic longint beat = poison_beat(f);
        automatic logic [DATA_W-1:0] value = mem_read(beat);
        value[(f%2)*128+:128] = poison_map[f];
        mem[beat] = value;
        model[beat] = value;
      end
    end
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    $display("tb_iol_dram: random traffic for %0d cycles", cycles);
    stimulus_on = 1;
    repeat (cycles) @(posedge clk);
    drain_and_compare();
    $display("tb_iol_dram: %0d host reads, %0d host writes, %0d client bursts, %0d poisoned beats",
             host_reads, host_writes, bg_ops, poison_hits);
    // Reset in mid-traffic, then traffic again right after
    stimulus_on = 1;
    repeat (500) @(posedge clk);
    rst_n = 1'b0;
    foreach (rtag_busy[t]) rtag_busy[t] = 0;
    foreach (wtag_busy[t]) wtag_busy[t] = 0;
    for (int c = 0; c < NUM_BG; c++) begin
      for (int t = 0; t < BG_TAGS; t++) bg_busy[c][t] = 0;
      bg_wdata[c].delete();
      bg_wstrb[c].delete();
      bg_wlast[c].delete();
    end
    busy.delete();
    foreach (map_readers[f]) begin
      map_readers[f] = 0;
      map_write_open[f] = 0;
    end
    foreach (bg_map[c, t]) bg_map[c][t] = 0;
    // Lines written in flight may or may not have landed
    model = mem;
    // Poison bits of writes cut by the reset may or may not have landed
    for (int f = 0; f < RO_FRAMES + HW_FRAMES; f++)
    if (poisoned_frame(f)) poison_map[f] = mem_read(poison_beat(f)) [(f%2)*128+:128];
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    $display("tb_iol_dram: traffic after a reset in mid-traffic");
    last_progress = cycle;
    repeat (3000) @(posedge clk);
    drain_and_compare();
    $display("tb_iol_dram: %0d read and %0d write error entries, %0d lines read again",
             rd_err_entries, wr_err_entries, line_rereads);
    $display("tb_iol_dram: %0d beats with no strobe over a poisoned beat", empty_poisoned);
    $display("tb_iol_dram: %0d poisoned and %0d plain lines wanted from beat 1", split_lines,
             split_plain);
    $display("tb_iol_dram: %0d and %0d single-beat lines of beat 0 and 1", single_lines[0],
             single_lines[1]);
    $display("tb_iol_dram: %0d map reads, %0d poisoned hits with a cached map, %0d map writes,",
             map_reads, cached_hits, map_writes);
    $display("tb_iol_dram: %0d reads that had to read the map again after a map write",
             map_rereads);
    $display("tb_iol_dram: %0d map beats of read hits damaged with an error response",
             damaged_maps);

    // The port's share of the hit latency on a quiet port: one cycle from the request to the
    // read of the wanted beat and the data passed on in the cycle it arrives. A poisoned way
    // whose map is not cached reads its map first and takes one more, whatever beat it starts
    // at. Once its map is cached it reads only the beats wanted, as a plain way does.
    errors_on = 0;
    directed  = 1;
    repeat (20) @(posedge clk);
    directed_hit(5, 20, 9, 0, 0, 1, 1);
    directed_hit(8, 20, 10, 0, 1, 1, 2);
    directed_hit(11, 20, 11, 1, 0, 1, 1);
    directed_hit(12, 20, 12, 1, 1, 1, 1);
    directed_map_write(2);
    directed_hit(6, 3, 9, 0, 0, 2, 2);
    directed_hit(7, 3, 40, 0, 0, 1, 1);
    directed_hit(9, 3, 41, 0, 1, 1, 2);
    directed_hit(13, 3, 42, 1, 1, 1, 1);
    directed_hit(14, 2, 43, 1, 0, 2, 2);
    directed_hit(15, 2, 44, 1, 0, 1, 1);
    directed_map_write(4);
    directed_hit(10, 5, 12, 0, 1, 2, 3);
    directed_hit(16, 5, 13, 1, 1, 1, 1);
    directed_hit(17, 4, 14, 1, 0, 2, 2);

    // A line wanted whole from beat 1 and a first line right behind it: the beat-0 read of the
    // first waits, and neither takes more than a plain hit
    directed_hits('{'{20, 20, 20, 0, 1}, '{21, 21, 21, 0, 0}}, '{1, 1}, '{2, 1});
    directed_hits('{'{22, 20, 22, 0, 1}, '{23, 21, 23, 0, 1}, '{24, 22, 24, 1, 1}}, '{1, 1, 1},
                  '{2, 2, 1});
    directed_hits('{'{25, 5, 25, 0, 1}, '{26, 20, 26, 0, 0}}, '{1, 1}, '{2, 1});

    // A map beat with an error response fills no cache entry, so the next hit reads it again
    directed_map_write(6);
    force_map_error = 1;
    directed_hit(27, 7, 30, 0, 0, 2, 2);
    force_map_error = 0;
    directed_hit(28, 7, 31, 0, 0, 2, 2);
    directed_hit(29, 7, 32, 0, 0, 1, 1);
    for (int offset = 8; offset < 18; offset++) directed_fill_race(offset);

    // Background line reads at the rate of the R channel
    directed_line_rate();
    directed = 0;

    if (host_reads < 100 || host_writes < 50 || bg_ops < 50) fail("too little traffic");
    if (poison_hits == 0) fail("no poisoned beat seen");
    if (dropped_writes == 0) fail("no dropped partial write seen");
    if (empty_poisoned == 0) fail("no beat with no strobe over a poisoned beat");
    if (rd_err_entries == 0 || wr_err_entries == 0) fail("no read or no write error entry seen");
    if (line_rereads != 0) fail($sformatf("%0d lines read twice from DRAM", line_rereads));
    if (split_lines == 0 || split_plain == 0)
      fail("no poisoned or no plain line wanted from beat 1");
    if (single_lines[0] == 0 || single_lines[1] == 0) fail("no single-beat read of each beat");
    if (map_writes == 0 || map_rereads == 0) fail("no map write, or no read after one");
    if (damaged_maps == 0) fail("no damaged map beat of a read hit");
    if (cached_hits == 0 || map_reads == 0)
      fail("no poisoned hit with a cached map, or none without");
    if (errors == 0) $display("PASS tb_iol_dram: %0d checks", checks);
    else $fatal(1, "FAIL tb_iol_dram: %0d errors", errors);
    $finish;
  end

endmodule
