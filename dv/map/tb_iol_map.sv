// Mapping testbench

module tb_iol_map;

  localparam int NUM_DIES = 16;
  localparam int BLOCKS = 32;
  localparam int PAGES = 32;
  parameter int MAP_LINES = 4;
  parameter int LOGICAL_FRAMES = 200;
  localparam int NCLIENT = 4;
  localparam int EPOCHS = 4;
  localparam int OPS_PER_EPOCH = 3000;
  localparam int WATCHDOG = 20000;
  localparam int JOURNAL_ENTRIES = 4096;

  `include "iol_defs.vh"

  localparam int BASE_W = DRAM_ADDR_W - 12;
  localparam int BASE_L2P = 'h100;
  localparam int BASE_P2L = 'h800;
  localparam int BASE_JOURNAL = 'h400;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // Client ports, index 0 miss handler, 1 page writer, 2 GC, 3 power-loss unit
  logic [NCLIENT-1:0] req_valid;
  logic [NCLIENT-1:0] req_ready;
  logic [MOP_W-1:0] req_code[NCLIENT];
  logic [LFN_W-1:0] req_lfn[NCLIENT];
  logic [PFA_W-1:0] req_pfa[NCLIENT];
  logic [PFA_W-1:0] req_old[NCLIENT];
  logic req_mapped[NCLIENT];
  logic [SEQ_W-1:0] req_seq[NCLIENT];
  logic [TAG_W-1:0] req_tag[NCLIENT];
  logic [NCLIENT-1:0] rsp_valid;
  logic [TAG_W-1:0] rsp_tag[NCLIENT];
  logic rsp_mapped[NCLIENT];
  logic [PFA_W-1:0] rsp_pfa[NCLIENT];
  logic rsp_ok[NCLIENT];

  // DRAM port
  logic dmq_valid;
  logic dmq_ready;
  logic dmq_write;
  logic [DRAM_ADDR_W-1:0] dmq_addr;
  logic [DLEN_W-1:0] dmq_len;
  logic [TAG_W-1:0] dmq_tag;
  logic dmw_valid;
  logic dmw_ready;
  logic [DATA_W-1:0] dmw_data;
  logic [STRB_W-1:0] dmw_strb;
  logic dmw_last;
  logic dmr_valid;
  logic [DATA_W-1:0] dmr_data;
  logic dmr_last;
  logic [TAG_W-1:0] dmr_tag;
  logic dmb_valid;
  logic [TAG_W-1:0] dmb_tag;

  logic vc_valid;
  logic [BLOCK_ID_W-1:0] vc_block;
  logic [VCOUNT_W-1:0] vc_count;
  logic vc_idle;
  logic map_ready;
  logic [BLOCK_ID_W-1:0] query_block;
  logic [VCOUNT_W-1:0] query_vcount;
  logic err_valid;
  logic [ERR_CODE_W-1:0] err_code;
  logic [ERR_INFO_W-1:0] err_info;

  iol_map #(
      .NUM_DIES(NUM_DIES),
      .BLOCKS(BLOCKS),
      .PAGES(PAGES),
      .MAP_LINES(MAP_LINES),
      .LOGICAL_FRAMES(LOGICAL_FRAMES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .reg_base_l2p(BASE_W'(BASE_L2P)),
      .reg_base_p2l(BASE_W'(BASE_P2L)),
      .reg_base_journal(BASE_W'(BASE_JOURNAL)),
      .mis_map_valid(req_valid[0]),
      .map_mis_ready(req_ready[0]),
      .mis_map_code(req_code[0]),
      .mis_map_lfn(req_lfn[0]),
      .mis_map_pfa(req_pfa[0]),
      .mis_map_old(req_old[0]),
      .mis_map_mapped(req_mapped[0]),
      .mis_map_seq(req_seq[0]),
      .mis_map_tag(req_tag[0]),
      .map_mis_rsp_valid(rsp_valid[0]),
      .map_mis_rsp_tag(rsp_tag[0]),
      .map_mis_rsp_mapped(rsp_mapped[0]),
      .map_mis_rsp_pfa(rsp_pfa[0]),
      .map_mis_rsp_ok(rsp_ok[0]),
      .pgw_map_valid(req_valid[1]),
      .map_pgw_ready(req_ready[1]),
      .pgw_map_code(req_code[1]),
      .pgw_map_lfn(req_lfn[1]),
      .pgw_map_pfa(req_pfa[1]),
      .pgw_map_old(req_old[1]),
      .pgw_map_mapped(req_mapped[1]),
      .pgw_map_seq(req_seq[1]),
      .pgw_map_tag(req_tag[1]),
      .map_pgw_rsp_valid(rsp_valid[1]),
      .map_pgw_rsp_tag(rsp_tag[1]),
      .map_pgw_rsp_mapped(rsp_mapped[1]),
      .map_pgw_rsp_pfa(rsp_pfa[1]),
      .map_pgw_rsp_ok(rsp_ok[1]),
      .gc_map_valid(req_valid[2]),
      .map_gc_ready(req_ready[2]),
      .gc_map_code(req_code[2]),
      .gc_map_lfn(req_lfn[2]),
      .gc_map_pfa(req_pfa[2]),
      .gc_map_old(req_old[2]),
      .gc_map_mapped(req_mapped[2]),
      .gc_map_seq(req_seq[2]),
      .gc_map_tag(req_tag[2]),
      .map_gc_rsp_valid(rsp_valid[2]),
      .map_gc_rsp_tag(rsp_tag[2]),
      .map_gc_rsp_mapped(rsp_mapped[2]),
      .map_gc_rsp_pfa(rsp_pfa[2]),
      .map_gc_rsp_ok(rsp_ok[2]),
      .pwr_map_valid(req_valid[3]),
      .map_pwr_ready(req_ready[3]),
      .pwr_map_code(req_code[3]),
      .pwr_map_lfn(req_lfn[3]),
      .pwr_map_pfa(req_pfa[3]),
      .pwr_map_old(req_old[3]),
      .pwr_map_mapped(req_mapped[3]),
      .pwr_map_seq(req_seq[3]),
      .pwr_map_tag(req_tag[3]),
      .map_pwr_rsp_valid(rsp_valid[3]),
      .map_pwr_rsp_tag(rsp_tag[3]),
      .map_pwr_rsp_mapped(rsp_mapped[3]),
      .map_pwr_rsp_pfa(rsp_pfa[3]),
      .map_pwr_rsp_ok(rsp_ok[3]),
      .pwr_cnt_valid(1'b0),
      .map_pwr_cnt_ready(),
      .pwr_cnt_old_valid(1'b0),
      .pwr_cnt_old_block('0),
      .pwr_cnt_new_block('0),
      .map_dmq_valid(dmq_valid),
      .drm_map_dmq_ready(dmq_ready),
      .map_dmq_write(dmq_write),
      .map_dmq_addr(dmq_addr),
      .map_dmq_len(dmq_len),
      .map_dmq_tag(dmq_tag),
      .map_dmw_valid(dmw_valid),
      .drm_map_dmw_ready(dmw_ready),
      .map_dmw_data(dmw_data),
      .map_dmw_strb(dmw_strb),
      .map_dmw_last(dmw_last),
      .drm_map_dmr_valid(dmr_valid),
      .drm_map_dmr_data(dmr_data),
      .drm_map_dmr_last(dmr_last),
      .drm_map_dmr_tag(dmr_tag),
      .drm_map_dmb_valid(dmb_valid),
      .drm_map_dmb_tag(dmb_tag),
      .map_blk_vc_valid(vc_valid),
      .map_blk_vc_block(vc_block),
      .map_blk_vc_count(vc_count),
      .map_blk_vc_idle(vc_idle),
      .blk_map_vc_ready(1'b1),
      .map_ready(map_ready),
      .map_count_idle(),
      .reg_query_block(query_block),
      .map_query_vcount(query_vcount),
      .map_err_valid(err_valid),
      .map_err_code(err_code),
      .map_err_info(err_info)
  );

  // Test state
  int cycle = 0;
  int idle_cycles = 0;
  int errors = 0;
  int issued = 0;
  int responses = 0;
  int hits_during_fill = 0;
  int out_of_order = 0;
  int wb_waits = 0;
  bit traffic_on = 0;
  bit backpressure = 1;
  bit debug = $test$plusargs("debug");
  bit wb_hold = $test$plusargs("wb_hold");
  bit rate_mode = $test$plusargs("rate");
  int read_latency_min = 20;
  int read_latency_max = 120;

  function automatic void fail(input string what);
    $display("FAIL: %s (cycle %0d)", what, cycle);
    errors++;
    $fatal(1, "FAIL: %s", what);
  endfunction

  // DRAM stand-in: reads return after their own latency, so they may pass each
  // other; writes land in order and are answered in order.
  logic [DATA_W-1:0] mem[longint];
  typedef struct {
    longint beat;
    int len;
    logic [TAG_W-1:0] tag;
  } wreq_t;
  typedef struct {
    int due;
    logic [DATA_W-1:0] data[2];
    int len;
    logic [TAG_W-1:0] tag;
  } rreq_t;
  wreq_t wreq_q[$];
  rreq_t rreq_q[$];
  logic [DATA_W-1:0] wbeat_data_q[$];
  logic [STRB_W-1:0] wbeat_strb_q[$];
  bit wbeat_last_q[$];
  int wbeat_index = 0;
  int pending_write[longint];
  typedef struct {
    int due;
    logic [TAG_W-1:0] tag;
    longint beat;
    int len;
  } bresp_t;
  bresp_t bresp_q[$];
  int read_beat = 0;
  int fills = 0;
  int writebacks = 0;
  int reads_in_flight = 0;
  int most_reads_in_flight = 0;

  function automatic logic [DATA_W-1:0] mem_read(longint beat);
    if (mem.exists(beat)) return mem[beat];
    return {8{32'hDEAD_0000 ^ 32'(beat)}};
  endfunction

  function automatic void mem_write(longint beat, logic [DATA_W-1:0] data, logic [STRB_W-1:0] strb);
    logic [DATA_W-1:0] old = mem_read(beat);
    for (int i = 0; i < STRB_W; i++) begin
      if (strb[i]) old[i*8+:8] = data[i*8+:8];
    end
    mem[beat] = old;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      wreq_q.delete();
      rreq_q.delete();
      wbeat_data_q.delete();
      wbeat_strb_q.delete();
      wbeat_last_q.delete();
      bresp_q.delete();
      pending_write.delete();
      wbeat_index = 0;
      read_beat = 0;
      reads_in_flight = 0;
      dmq_ready <= 1'b0;
      dmw_ready <= 1'b0;
      dmr_valid <= 1'b0;
      dmb_valid <= 1'b0;
    end else begin
      // Accept requests and write beats
      if (dmq_valid && dmq_ready) begin
        automatic longint first = longint'(dmq_addr >> 5);
        if (dmq_addr[4:0] != 0) fail("DRAM request not beat aligned");
        if ((dmq_addr & 34'hFFF) + (34'(dmq_len) + 1) * 32 > 4096) fail("DRAM burst crosses 4 KiB");
        if (dmq_write) begin
          if (dmq_len == 4'd1) writebacks++;
          wreq_q.push_back('{first, int'(dmq_len), dmq_tag});
          for (int b = 0; b <= int'(dmq_len); b++) begin
            if (!pending_write.exists(first + b)) pending_write[first+b] = 0;
            pending_write[first+b]++;
          end
        end else begin
          automatic rreq_t req;
          fills++;
          for (int b = 0; b <= int'(dmq_len); b++) begin
            if (pending_write.exists(first + b))
              fail($sformatf("line read at %h passed its pending write", dmq_addr));
          end
          if (dmq_len != 4'd1) fail("mapping read is not one line");
          req.due = cycle + (rate_mode ? 100 : $urandom_range(read_latency_min, read_latency_max));
          req.data[0] = mem_read(first);
          req.data[1] = mem_read(first + 1);
          req.len = int'(dmq_len);
          req.tag = dmq_tag;
          rreq_q.push_back(req);
          reads_in_flight++;
          if (reads_in_flight > most_reads_in_flight) most_reads_in_flight = reads_in_flight;
        end
      end
      if (dmw_valid && dmw_ready) begin
        wbeat_data_q.push_back(dmw_data);
        wbeat_strb_q.push_back(dmw_strb);
        wbeat_last_q.push_back(dmw_last);
      end
      dmq_ready <= backpressure ? ($urandom_range(0, 3) != 0) : 1'b1;
      dmw_ready <= backpressure ? ($urandom_range(0, 3) != 0) : 1'b1;

      // Land the oldest write's beats
      if (wreq_q.size() != 0 && wbeat_data_q.size() != 0) begin
        if (wbeat_last_q[0] != (wbeat_index == wreq_q[0].len)) fail("write last beat mismatch");
        mem_write(wreq_q[0].beat + wbeat_index, wbeat_data_q[0], wbeat_strb_q[0]);
        void'(wbeat_data_q.pop_front());
        void'(wbeat_strb_q.pop_front());
        void'(wbeat_last_q.pop_front());
        if (wbeat_index == wreq_q[0].len) begin
          bresp_q.push_back('{cycle + (wb_hold ? $urandom_range(300, 600) : $urandom_range(2, 20)),
                              wreq_q[0].tag, wreq_q[0].beat, wreq_q[0].len});
          void'(wreq_q.pop_front());
          wbeat_index = 0;
        end else begin
          wbeat_index++;
        end
      end

      // Send the beats of the read that is due first
      dmr_valid <= 1'b0;
      if (rreq_q.size() != 0) begin
        automatic int pick = -1;
        foreach (rreq_q[k]) if (rreq_q[k].due <= cycle && (pick < 0 || rreq_q[k].due < rreq_q[pick].due)) pick = k;
        if (read_beat != 0) pick = 0;
        if (pick >= 0) begin
          automatic rreq_t req = rreq_q[pick];
          dmr_valid <= 1'b1;
          dmr_data  <= req.data[read_beat];
          dmr_tag   <= req.tag;
          dmr_last  <= (read_beat == req.len);
          rreq_q.delete(pick);
          if (read_beat != req.len) begin
            rreq_q.push_front(req);
            read_beat = read_beat + 1;
          end else begin
            read_beat = 0;
            reads_in_flight--;
          end
        end
      end

      // Write responses in order, with the request's tag
      dmb_valid <= 1'b0;
      if (bresp_q.size() != 0 && bresp_q[0].due <= cycle) begin
        dmb_valid <= 1'b1;
        dmb_tag   <= bresp_q[0].tag;
        for (int b = 0; b <= bresp_q[0].len; b++) begin
          pending_write[bresp_q[0].beat+b]--;
          if (pending_write[bresp_q[0].beat+b] == 0) pending_write.delete(bresp_q[0].beat + b);
        end
        void'(bresp_q.pop_front());
      end
    end
  end

  // Reference model. Operations take effect in the order the ports accept them,
  // so the expected answer of each one is fixed at its handshake.
  typedef struct packed {
    logic mapped;
    logic [PFA_W-1:0] pfa;
  } entry_t;
  entry_t l2p[LOGICAL_FRAMES];
  int vcount[int];
  int rcount[int];
  typedef struct {
    int block;
    int count;
    bit idle;
  } vc_t;
  vc_t vc_expect[$];
  typedef struct {
    logic [LFN_W-1:0] lfn;
    logic [31:0] word;
    logic [SEQ_W-1:0] seq;
  } jentry_t;
  jentry_t journal[$];
  logic [LFN_W-1:0] p2l[longint];
  logic [PFA_W-1:0] release_q[$];

  typedef struct {
    logic [MOP_W-1:0] code;
    logic [LFN_W-1:0] lfn;
    logic [PFA_W-1:0] pfa;
    logic [PFA_W-1:0] old;
    logic mapped;
    logic [SEQ_W-1:0] seq;
    logic [TAG_W-1:0] tag;
    entry_t prior;
    int accepted;
  } op_t;
  op_t outstanding[NCLIENT][$];
  logic [TAG_W-1:0] next_tag[NCLIENT];
  logic [SEQ_W-1:0] next_seq = 64'h1000;
  int sweep_lfn = -1;
  bit query_traffic;
  bit dense;
  initial query_traffic = $test$plusargs("query_traffic");
  initial dense = $test$plusargs("dense");

  function automatic int block_of(logic [PFA_W-1:0] pfa);
    return int'(pfa[PFA_W-1:PFA_BLK_LSB]);
  endfunction

  function automatic void count_change(int block, int dv, int dr);
    if (!vcount.exists(block)) vcount[block] = 0;
    if (!rcount.exists(block)) rcount[block] = 0;
    vcount[block] += dv;
    rcount[block] += dr;
    if (vcount[block] < 0 || rcount[block] < 0) begin
      $display("FAIL: model count below zero for block %0h", block);
      $fatal(1, "FAIL: model count below zero");
    end
    vc_expect.push_back('{block, vcount[block], (vcount[block] == 0) && (rcount[block] == 0)});
  endfunction

  function automatic bit cas_ok(op_t op);
    return (op.code != MOP_CAS) || (op.prior.mapped && op.prior.pfa == op.old);
  endfunction

  function automatic void model_reset();
    for (int i = 0; i < LOGICAL_FRAMES; i++) l2p[i] = '0;
    vcount.delete();
    rcount.delete();
    vc_expect.delete();
    journal.delete();
    p2l.delete();
    release_q.delete();
    for (int c = 0; c < NCLIENT; c++) outstanding[c].delete();
  endfunction

  // A small set of blocks keeps counts moving through zero
  function automatic logic [PFA_W-1:0] random_pfa();
    logic [PFA_W-1:0] pfa = '0;
    pfa[PFA_W-1:PFA_DIE_LSB] = DIE_W'($urandom_range(0, 3));
    pfa[PFA_BLK_LSB+:5] = 5'($urandom_range(0, 3));
    pfa[PFA_PAGE_LSB+:5] = 5'($urandom_range(0, PAGES - 1));
    pfa[2:0] = 3'($urandom_range(0, 7));
    return pfa;
  endfunction

  function automatic op_t random_op(int client);
    op_t op;
    int  pick = $urandom_range(0, 99);
    op.lfn = LFN_W'($urandom_range(0, LOGICAL_FRAMES - 1));
    op.pfa = random_pfa();
    op.old = random_pfa();
    op.mapped = dense || ($urandom_range(0, 9) != 0);
    op.seq = next_seq;
    op.code = MOP_LOOKUP;
    case (client)
      0: begin
        if (sweep_lfn >= 0) begin
          op.lfn = LFN_W'(sweep_lfn);
        end else if (pick < 45) begin
          op.code = MOP_LOOKUP_READ;
        end else if (pick < 80 && release_q.size() != 0) begin
          op.code = MOP_RELEASE;
          op.pfa  = release_q.pop_front();
        end
      end
      1, 3: begin
        if (pick < 70) op.code = MOP_UPDATE;
      end
      default: begin
        if (pick < 60) begin
          op.code = MOP_CAS;
          if (l2p[op.lfn].mapped && $urandom_range(0, 3) != 0) op.old = l2p[op.lfn].pfa;
        end
      end
    endcase
    // Dense traffic: every background request changes two valid counts
    if (dense && client == 1) op.code = MOP_UPDATE;
    if (dense && client == 3) op.code = MOP_UPDATE;
    return op;
  endfunction

  // Apply an accepted operation to the model and keep its expected answer
  function automatic void accept(int c, op_t op);
    op.prior = l2p[op.lfn];
    op.accepted = cycle;
    if ((op.code == MOP_UPDATE || op.code == MOP_CAS) && cas_ok(op)) begin
      entry_t new_entry;
      new_entry.mapped = op.mapped;
      new_entry.pfa = op.mapped ? op.pfa : '0;
      l2p[op.lfn] = new_entry;
    end
    foreach (outstanding[c][k])
      if (outstanding[c][k].tag == op.tag) fail($sformatf("client %0d tag %0d reused", c, op.tag));
    outstanding[c].push_back(op);
  endfunction

  // Drive the clients; valid may rise in the first cycle after reset
  bit rate_drive = 0;
  int rate_next = 0;
  int rate_count = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NCLIENT; c++) begin
        req_valid[c] <= (c == 0) && !rate_mode;
        req_code[c] <= MOP_LOOKUP;
        req_lfn[c] <= '0;
        req_pfa[c] <= '0;
        req_old[c] <= '0;
        req_mapped[c] <= 1'b0;
        req_seq[c] <= '0;
        req_tag[c] <= '0;
        next_tag[c] = 8'd1;
      end
    end else begin
      for (int c = 0; c < NCLIENT; c++) begin
        bit take;
        take = req_valid[c] && req_ready[c];
        if (req_ready[c] && !map_ready) fail("ready prior map_ready");
        if (take) begin
          if (debug)
            $display(
                "%0d take c%0d code %0d lfn %0d tag %0d",
                cycle,
                c,
                req_code[c],
                req_lfn[c],
                req_tag[c]
            );
          accept(c, '{req_code[c], req_lfn[c], req_pfa[c], req_old[c], req_mapped[c], req_seq[c],
                      req_tag[c], '0, 0});
          issued++;
          if (c == 0 && sweep_lfn >= 0) sweep_lfn++;
          if (sweep_lfn >= LOGICAL_FRAMES) sweep_lfn = -1;
        end
        if (take || !req_valid[c]) begin
          bit want;
          want = traffic_on && (issued < OPS_PER_EPOCH || sweep_lfn >= 0) &&
              (dense || c != 3 || $urandom_range(0, 7) == 0) &&
              (dense || !backpressure || $urandom_range(0, 2) != 0);
          if (c != 0 && sweep_lfn >= 0) want = 0;
          if (rate_drive) want = (c == 0) && (rate_next < rate_count);
          if (want) begin
            op_t op;
            op = random_op(c);
            if (rate_drive) begin
              op.code = MOP_LOOKUP;
              op.lfn = LFN_W'(rate_next * 16);
              rate_next++;
            end
            req_valid[c] <= 1'b1;
            req_code[c] <= op.code;
            req_lfn[c] <= op.lfn;
            req_pfa[c] <= op.pfa;
            req_old[c] <= op.old;
            req_mapped[c] <= op.mapped;
            req_seq[c] <= op.seq;
            req_tag[c] <= next_tag[c];
            next_tag[c] = next_tag[c] + 1;
            next_seq = next_seq + 64'd3;
          end else begin
            req_valid[c] <= 1'b0;
          end
        end
      end
    end
  end

  // Check each response against the answer fixed at its handshake; count,
  // journal and P2L changes follow in response order
  int last_response = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      int seen;
      seen = 0;
      for (int c = 0; c < NCLIENT; c++) begin
        if (rsp_valid[c]) begin
          op_t op;
          int found;
          bit ok;
          seen++;
          if (debug) $display("%0d rsp c%0d tag %0d", cycle, c, rsp_tag[c]);
          found = -1;
          foreach (outstanding[c][k]) if (outstanding[c][k].tag == rsp_tag[c]) found = k;
          if (found < 0) fail($sformatf("client %0d response with unknown tag %0d", c, rsp_tag[c]));
          if (found != 0) out_of_order++;
          op = outstanding[c][found];
          outstanding[c].delete(found);
          responses++;
          last_response = cycle;
          if (|dut.u_miss.valid_q) hits_during_fill++;
          idle_cycles = 0;
          if (rsp_mapped[c] != op.prior.mapped || (op.prior.mapped && rsp_pfa[c] != op.prior.pfa))
            fail($sformatf(
                 "client %0d lfn %0d old entry %0b/%0h, expected %0b/%0h",
                 c,
                 op.lfn,
                 rsp_mapped[c],
                 rsp_pfa[c],
                 op.prior.mapped,
                 op.prior.pfa
                 ));
          ok = cas_ok(op);
          if (rsp_ok[c] != ok)
            fail($sformatf("client %0d CAS result %0b, expected %0b", c, rsp_ok[c], ok));
          case (op.code)
            MOP_LOOKUP_READ: begin
              if (op.prior.mapped) begin
                count_change(block_of(op.prior.pfa), 0, 1);
                release_q.push_back(op.prior.pfa);
              end
            end
            MOP_RELEASE: count_change(block_of(op.pfa), 0, -1);
            MOP_UPDATE, MOP_CAS: begin
              if (ok) begin
                if (op.prior.mapped) count_change(block_of(op.prior.pfa), -1, 0);
                if (op.mapped) count_change(block_of(op.pfa), 1, 0);
                journal.push_back('{op.lfn, {op.mapped, 2'b00, op.mapped ? op.pfa : PFA_W'(0)},
                                    op.seq});
                if (op.mapped) p2l[longint'(op.pfa)] = op.lfn;
              end
            end
            default: ;
          endcase
        end
      end
      if (seen > 1) fail("two responses in one cycle");
      if (dut.s2_evict && dut.wb_look_match) wb_waits++;
    end
  end

  // Check valid-count events in order
  int vc_seen = 0;
  always @(posedge clk) begin
    if (rst_n && vc_valid) begin
      vc_t exp;
      if (vc_expect.size() == 0) fail("unexpected valid-count event");
      exp = vc_expect.pop_front();
      vc_seen++;
      if (int'(vc_block) != exp.block || int'(vc_count) != exp.count || vc_idle != exp.idle)
        fail($sformatf(
             "vc event block %0h count %0d idle %0b, expected %0h %0d %0b",
             vc_block,
             vc_count,
             vc_idle,
             exp.block,
             exp.count,
             exp.idle
             ));
    end
    if (rst_n && err_valid) fail("unexpected error log entry");
  end

  // Watchdog and cycle count
  always @(posedge clk) begin
    cycle++;
    if ((outstanding[0].size() + outstanding[1].size() + outstanding[2].size() +
         outstanding[3].size()) != 0)
      idle_cycles++;
    if (idle_cycles > WATCHDOG) fail("watchdog: no response progress");
    if (cycle > 2000000) fail("watchdog: test too long");
  end

  // Check DRAM contents once traffic has drained
  task automatic check_dram();
    int first = (journal.size() > JOURNAL_ENTRIES) ? journal.size() - JOURNAL_ENTRIES : 0;
    for (int i = first; i < journal.size(); i++) begin
      automatic longint addr = longint'(BASE_JOURNAL) * 4096 + longint'(i % JOURNAL_ENTRIES) * 16;
      automatic logic [DATA_W-1:0] beat = mem_read(addr >> 5);
      automatic logic [127:0] got = addr[4] ? beat[255:128] : beat[127:0];
      automatic logic [127:0] exp = {journal[i].seq, journal[i].word, 3'b000, journal[i].lfn};
      if (got !== exp) fail($sformatf("journal entry %0d is %h, expected %h", i, got, exp));
    end
    foreach (p2l[pfa]) begin
      automatic longint addr = longint'(BASE_P2L) * 4096 + pfa * 4;
      automatic logic [DATA_W-1:0] beat = mem_read(addr >> 5);
      automatic logic [31:0] got = beat[(addr[4:2])*32+:32];
      if (got !== {3'b000, p2l[pfa]})
        fail($sformatf("P2L of %h is %h, expected %h", pfa, got, p2l[pfa]));
    end
    $display("  journal %0d entries and %0d P2L entries match", journal.size() - first, p2l.size());
  endtask

  task automatic check_format();
    for (int lfn = 0; lfn < LOGICAL_FRAMES; lfn++) begin
      automatic longint addr = longint'(BASE_L2P) * 4096 + lfn * 4;
      automatic logic [DATA_W-1:0] beat = mem_read(addr >> 5);
      if (beat[(addr[4:2])*32+:32] !== 32'd0) fail($sformatf("L2P entry %0d not formatted", lfn));
    end
  endtask

  task automatic drain();
    traffic_on = 0;
    while ((outstanding[0].size() + outstanding[1].size() + outstanding[2].size() +
            outstanding[3].size()) != 0 || req_valid != 0)
      @(posedge clk);
    repeat (300) @(posedge clk);
    if (vc_expect.size() != 0) fail("valid-count events missing");
  endtask

  // Query a busy block and then one that traffic never touches, while counts
  // keep changing: the new block's count must show within 16 cycles.
  localparam int QUIET_BLOCK = (15 << BLK_W) | 31;
  bit query_busy = 0;
  int queries_under_traffic = 0;



  always begin
    @(posedge clk);
    if (query_traffic && traffic_on && map_ready && rst_n) begin
      automatic int busiest = -1;
      automatic int most = 0;
      foreach (vcount[block]) if (vcount[block] > most) begin
        most = vcount[block];
        busiest = block;
      end
      if (busiest >= 0) begin
        query_busy = 1;
        query_block = BLOCK_ID_W'(busiest);
        repeat (20) @(posedge clk);
        query_block = BLOCK_ID_W'(QUIET_BLOCK);
        repeat (16) @(posedge clk);
        if (rst_n && int'(query_vcount) != 0)
          fail($sformatf("query of an idle block under traffic shows %0d", query_vcount));
        queries_under_traffic++;
        query_busy = 0;
        repeat (100) @(posedge clk);
      end
    end
  end

  task automatic check_query();
    while (query_busy) @(posedge clk);
    foreach (vcount[block]) begin
      query_block = BLOCK_ID_W'(block);
      repeat (16) @(posedge clk);
      if (int'(query_vcount) != vcount[block])
        fail($sformatf(
             "query of block %0h shows %0d, expected %0d", block, query_vcount, vcount[block]));
    end
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    model_reset();
    rst_n <= 1'b1;
  endtask

  // Lookups of distinct lines that all miss, from the miss handler alone
  task automatic rate_check();
    int count = 64;
    int first;
    int limit;
    void'($value$plusargs("rate_n=%d", count));
    backpressure = 0;
    do_reset();
    while (!map_ready) @(posedge clk);
    $display("rate: %0d lookups of distinct lines, DRAM round trip 100 cycles", count);
    first = cycle;
    rate_count = count;
    rate_next = 0;
    rate_drive = 1;
    while (responses < count) @(posedge clk);
    rate_drive = 0;
    limit = count * 120 / 16;
    $display("rate: %0d lookups took %0d cycles, %0d line reads at most in flight, about %0d expected",
             count, last_response - first, most_reads_in_flight, limit);
    if (most_reads_in_flight < 16) fail("fewer than 16 line reads in flight");
    if (last_response - first > limit + limit / 4) fail("lookups slower than 16 fills in flight");
    drain();
  endtask

  initial begin
    #1 rst_n = 1'b0;
    query_block = '0;
    model_reset();
    if (rate_mode) begin
      rate_check();
      $display("PASS");
      $finish;
    end
    for (int epoch = 0; epoch < EPOCHS; epoch++) begin
      backpressure = (epoch != 1);
      do_reset();
      $display("epoch %0d: reset released, waiting for format", epoch);
      while (!map_ready) @(posedge clk);
      check_format();
      $display("epoch %0d: L2P formatted", epoch);
      issued = 0;
      traffic_on = 1;
      if (epoch == EPOCHS - 1) begin
        // Reset in mid-traffic, then run again
        repeat ($urandom_range(500, 3000)) @(posedge clk);
        $display("epoch %0d: reset in mid-traffic after %0d requests", epoch, issued);
        do_reset();
        while (!map_ready) @(posedge clk);
        check_format();
        issued = 0;
        traffic_on = 1;
      end
      while (issued < OPS_PER_EPOCH) @(posedge clk);
      sweep_lfn = 0;
      while (sweep_lfn >= 0) @(posedge clk);
      drain();
      $display("epoch %0d: %0d requests, %0d responses, %0d vc events, %0d fills, %0d write-backs",
               epoch, issued, responses, vc_seen, fills, writebacks);
      check_dram();
      check_query();
    end
    $display("%0d of %0d responses came while a line fill was outstanding", hits_during_fill,
             responses);
    if (hits_during_fill == 0) fail("no response while a line fill was outstanding");
    $display("%0d responses came out of request order within their client", out_of_order);
    if (out_of_order == 0) fail("no response came out of order");
    $display("%0d line fills waited for the write-back of their line, %0d line reads at most in flight",
             wb_waits, most_reads_in_flight);
    if (wb_hold && wb_waits == 0) fail("no line fill met its own pending write-back");
    $display("%0d queries checked under traffic", queries_under_traffic);
    if (query_traffic && queries_under_traffic == 0) fail("no query checked under traffic");
    $display("PASS");
    $finish;
  end

endmodule
