// Host interface unit test

module tb_iol_host;

  localparam int HOST_ID_W = 8;
  localparam int LOGICAL_FRAMES = 1000;
  localparam int RUN_CYCLES = 24000;
  localparam int RESET_CYCLE = 11000;
  localparam int CLOSE_START = 5000;
  localparam int CLOSE_END = 5200;
  localparam int DRAIN_CYCLES = 20000;
  localparam int WATCHDOG_CYCLES = 4000;
  parameter int NUM_IDS = 4;
  localparam int PRESSURE_START = 8000;
  localparam int LONG_START = 14000;
  localparam int LONG_END = 19000;
  localparam int BANDWIDTH_CYCLES = 3000;
  localparam int BANDWIDTH_WARMUP = 200;
  localparam int WITHHOLD_CYCLES = 1000;
  localparam int RETRY_GAP = 8;

  // Traffic phases
  localparam int PHASE_NORMAL = 0;
  localparam int PHASE_PRESSURE = 1;
  localparam int PHASE_LONG = 2;
  localparam int PHASE_BANDWIDTH = 3;
  localparam int PHASE_FIRST = 4;
  localparam int FIRST_CYCLES = 3000;
  localparam int FIRST_READY_MARGIN = 4;

  localparam logic [2:0] DRSP_HIT = 3'd0;
  localparam logic [2:0] DRSP_MISS = 3'd1;
  localparam logic [2:0] DRSP_AROUND = 3'd2;
  localparam logic [2:0] DRSP_REFUSED = 3'd3;
  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam logic [1:0] RESP_DECERR = 2'd3;

  logic clk;
  logic rst_n;

  logic [HOST_ID_W-1:0] awid;
  logic [47:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awvalid;
  logic awready;
  logic [255:0] wdata;
  logic [31:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [HOST_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [HOST_ID_W-1:0] arid;
  logic [47:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arvalid;
  logic arready;
  logic [HOST_ID_W-1:0] rid;
  logic [255:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;
  logic hst_open;
  logic dop_valid;
  logic dop_ready;
  logic dop_write;
  logic [28:0] dop_lfn;
  logic [5:0] dop_line;
  logic [7:0] dop_tag;
  logic [63:0] dop_bmask;
  logic rsp_valid;
  logic [2:0] rsp_code;
  logic [7:0] rsp_tag;
  logic hrd_valid;
  logic [6:0] hrd_tag;
  logic hrd_beat;
  logic [255:0] hrd_data;
  logic hrd_poison;
  logic hrd_map;
  int map_beats = 0;
  logic hwr_valid;
  logic [5:0] hwr_tag;
  logic hwr_err;
  logic wbuf_rd_en;
  logic [5:0] wbuf_rd_tag;
  logic wbuf_rd_beat;
  logic [255:0] wbuf_rd_data;
  logic [31:0] wbuf_rd_strb;
  logic replay_valid;
  logic [6:0] replay_tag;
  logic mhrd_valid;
  logic mhrd_ready;
  logic [6:0] mhrd_tag;
  logic mhrd_beat;
  logic [255:0] mhrd_data;
  logic mhrd_err;
  logic [3:0] err_valid;
  logic [15:0] err_code;
  logic [127:0] err_info;
  logic lat_valid;
  logic [1:0] lat_path;
  logic [23:0] lat_cycles;
  logic [127:0] rline_beat;
  logic [127:0] dut_rline_one;

  iol_host #(
      .HOST_ID_W(HOST_ID_W),
      .LOGICAL_FRAMES(LOGICAL_FRAMES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axi_awid(awid),
      .s_axi_awaddr(awaddr),
      .s_axi_awlen(awlen),
      .s_axi_awsize(awsize),
      .s_axi_awburst(awburst),
      .s_axi_awvalid(awvalid),
      .s_axi_awready(awready),
      .s_axi_wdata(wdata),
      .s_axi_wstrb(wstrb),
      .s_axi_wlast(wlast),
      .s_axi_wvalid(wvalid),
      .s_axi_wready(wready),
      .s_axi_bid(bid),
      .s_axi_bresp(bresp),
      .s_axi_bvalid(bvalid),
      .s_axi_bready(bready),
      .s_axi_arid(arid),
      .s_axi_araddr(araddr),
      .s_axi_arlen(arlen),
      .s_axi_arsize(arsize),
      .s_axi_arburst(arburst),
      .s_axi_arvalid(arvalid),
      .s_axi_arready(arready),
      .s_axi_rid(rid),
      .s_axi_rdata(rdata),
      .s_axi_rresp(rresp),
      .s_axi_rlast(rlast),
      .s_axi_rvalid(rvalid),
      .s_axi_rready(rready),
      .hst_open(hst_open),
      .hst_dop_valid(dop_valid),
      .hst_dop_ready(dop_ready),
      .hst_dop_write(dop_write),
      .hst_dop_lfn(dop_lfn),
      .hst_dop_line(dop_line),
      .hst_dop_tag(dop_tag),
      .hst_dop_bmask(dop_bmask),
      .dir_hst_rsp_valid(rsp_valid),
      .dir_hst_rsp_code(rsp_code),
      .dir_hst_rsp_tag(rsp_tag),
      .drm_hrd_valid(hrd_valid),
      .drm_hrd_tag(hrd_tag),
      .drm_hrd_data(hrd_data),
      .drm_rline_map({127'd0, hrd_map} << hrd_tag),
      .drm_rline_beat({128{hrd_beat}}),
      .drm_rline_poison({128{hrd_poison}}),
      .drm_hwr_valid(hwr_valid),
      .drm_hwr_tag(hwr_tag),
      .drm_hwr_err(hwr_err),
      .drm_wbuf_rd_en(wbuf_rd_en),
      .drm_wbuf_rd_tag(wbuf_rd_tag),
      .drm_wbuf_rd_beat(wbuf_rd_beat),
      .hst_wbuf_rd_data(wbuf_rd_data),
      .hst_wbuf_rd_strb(wbuf_rd_strb),
      .hst_rline_beat(rline_beat),
      .hst_rline_one(dut_rline_one),
      .mis_hst_replay_valid(replay_valid),
      .mis_hst_replay_tag(replay_tag),
      .mis_hrd_valid(mhrd_valid),
      .mis_hrd_ready(mhrd_ready),
      .mis_hrd_tag(mhrd_tag),
      .mis_hrd_beat(mhrd_beat),
      .mis_hrd_data(mhrd_data),
      .mis_hrd_err(mhrd_err),
      .hst_err_valid(err_valid),
      .hst_err_code(err_code),
      .hst_err_info(err_info),
      .hst_lat_valid(lat_valid),
      .hst_lat_path(lat_path),
      .hst_lat_cycles(lat_cycles)
  );

  // Shared state
  typedef struct {
    int seq;
    logic [255:0] data;
    logic [31:0] strb;
    bit have;
  } wrec_t;

  typedef struct {
    int seq;
    longint beats[$];
    logic [1:0] resp;
    bit write;
    int count;
    int wrec_idx[$];
  } burst_t;

  typedef struct {
    int due;
    logic [2:0] code;
    logic [7:0] tag;
  } rsp_t;

  typedef struct {
    int due;
    logic [6:0] tag;
    bit beat;
    bit second;
    longint line;
  } beat_t;

  typedef struct {
    int due;
    logic [5:0] tag;
    longint line;
    logic [63:0] bmask;
  } wjob_t;

  typedef struct {
    longint line;
    bit first;
    bit one;
    bit head;
    int key;
    int id;
  } rline_t;

  // Reference memory, by beat address: state at the last reset and the writes since
  bit err_infos[logic [35:0]];
  logic [255:0] init_mem[longint];
  bit init_poison[longint];
  wrec_t wrecs[longint][$];

  // Stand-in DRAM contents, by beat address
  logic [255:0] mem[longint];
  bit poison[longint];

  burst_t rd_q[NUM_IDS][$];
  burst_t wr_q[NUM_IDS][$];
  burst_t wdata_q[$];
  int w_beat_index;

  rsp_t rsp_pipe[$];
  beat_t drm_beats[$];
  beat_t mis_beats[$];
  rsp_t replays[$];
  wjob_t wjobs[$];
  rsp_t hwr_pipe[$];
  longint read_line[128];

  // Lines of each burst slot in the order the host takes them, with the beats each is wanted for
  rline_t rline_expect[64][$];
  int rline_k[64];
  int rline_base[64];
  bit rline_first[128];
  bit rline_one[128];
  bit rline_head[128];
  int rline_key[128];
  int rline_id[128];
  int rline_checked;
  int rline_odd;
  int line_shapes[3];
  int last_ar_slot;

  // DRAM beats in flight: a line's second beat waits for its first
  bit drm_first_due[128];

  // First beats: arrival from the DRAM by burst, and the cycle RREADY was last low
  int first_arrive[int];
  bit first_oldest[int];
  int last_rready_low;
  int first_checked;
  int first_direct;
  int first_waited;
  int first_behind;

  // Directed read-around with its beat 1 held back
  bit force_around;
  bit hold_late;
  bit late_held;
  beat_t late_beat;
  int stale_cases;

  int cycle;
  int seed;
  int errors;
  int last_progress;
  bit traffic_on;
  bit directed_mode;
  int phase;
  bit all_hit;
  int bw_beats;
  int bw_start;
  int max_reads_out;
  int long_bursts;
  int interleaves;
  logic [HOST_ID_W-1:0] last_rid;
  bit last_rlast;
  bit just_reset;
  bit trace;
  int reads_done;
  int writes_done;
  int beats_checked;
  int slverr_seen;
  int decerr_seen;
  int decerr_bursts;
  int decerr_logged;
  int hit_lat_ar;
  int hit_lat_dop;
  int hit_lat_hrd;
  int hit_lat_beat[2];
  int hit_lat_r;
  int dop_count;
  int refused_count;
  int replay_count;
  int around_count;
  bit hold_w;
  bit force_miss;
  bit miss_expected;
  bit b_shown;
  int refuse_pct;
  int rd_first_valid[int];
  int rd_start[NUM_IDS][$];
  int lat_expect_rd[$];
  int lat_expect_miss[$];
  int lat_expect_wr[$];
  int wr_start[NUM_IDS][$];
  int lat_events;
  int lat_drops;
  int lat_last_path;
  int retries_checked;
  int retry_worst[2];

  // Report a mismatch
  task automatic fail(input string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
    if (errors >= 10) $fatal(1, "FAIL: too many errors");
  endtask

  // Clock
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Beat addresses of a burst in transfer order
  function automatic void burst_beats(input logic [47:0] addr, input logic [7:0] len,
                                      input logic [1:0] kind, ref longint beats[$]);
    longint first;
    longint base;
    int n;
    beats.delete();
    first = longint'(addr >> 5);
    n = int'(len) + 1;
    for (int i = 0; i < n; i++) begin
      if (kind == 2'd2) begin
        base = first - (first % n);
        beats.push_back(base + ((first - base + i) % n));
      end else begin
        beats.push_back(first + i);
      end
    end
  endfunction

  // Expected response of a burst from the specification's table
  function automatic logic [1:0] burst_resp(input logic [47:0] addr, input logic [7:0] len,
                                            input logic [2:0] size, input logic [1:0] kind);
    longint beats[$];
    bit out_of_range;
    bit bad;
    longint last;
    out_of_range = 0;
    if (kind == 2'd1) begin
      last = longint'(addr) + (longint'(len) << size);
      if ((addr >> 41) != 0 || (last >> 41) != 0) out_of_range = 1;
      if ((addr >> 12) >= LOGICAL_FRAMES || (last >> 12) >= LOGICAL_FRAMES) out_of_range = 1;
    end else begin
      if ((addr >> 41) != 0 || ((addr >> 12) & 48'h1fffffff) >= LOGICAL_FRAMES) out_of_range = 1;
    end
    bad = (size != 3'd5) || (kind == 2'd0) || (kind == 2'd3);
    if (kind == 2'd2 && !(len == 1 || len == 3 || len == 7 || len == 15)) bad = 1;
    if (kind == 2'd2 && addr[4:0] != 0) bad = 1;
    if (out_of_range) return RESP_DECERR;
    if (bad) return RESP_SLVERR;
    return RESP_OKAY;
  endfunction

  // Value and poison of a beat as seen at an ordering point
  function automatic void fold(input longint a, input int seq, input bit inclusive,
                               output logic [255:0] value, output bit pois, output bit missing);
    value = init_mem.exists(a) ? init_mem[a] : '0;
    pois = init_poison.exists(a) ? init_poison[a] : 1'b0;
    missing = 0;
    if (!wrecs.exists(a)) return;
    for (int i = 0; i < wrecs[a].size(); i++) begin
      if (wrecs[a][i].seq < seq || (inclusive && wrecs[a][i].seq == seq)) begin
        if (!wrecs[a][i].have) begin
          missing = 1;
        end else if (wrecs[a][i].strb != 0) begin
          if (!(pois && wrecs[a][i].strb != '1)) begin
            for (int b = 0; b < 32; b++) begin
              if (wrecs[a][i].strb[b]) value[b*8+:8] = wrecs[a][i].data[b*8+:8];
            end
            if (wrecs[a][i].strb == '1) pois = 0;
          end
        end
      end
    end
  endfunction

  // Random burst shape
  task automatic random_burst(input bit long_mix, output logic [47:0] addr, output logic [7:0] len,
                              output logic [2:0] size, output logic [1:0] kind);
    int r;
    longint frame;
    int line;
    r = $urandom_range(0, 99);
    if (r < 75) frame = $urandom_range(0, 2);
    else if (r < 90) frame = LOGICAL_FRAMES - 1 - $urandom_range(0, 1);
    else if (r < 96) frame = LOGICAL_FRAMES + $urandom_range(0, 3);
    else if (r < 98) frame = 48'h020000000000 >> 12;
    else frame = 0;
    line = ($urandom_range(0, 99) < 70) ? $urandom_range(0, 3) : $urandom_range(60, 63);
    addr = 48'(frame << 12) | 48'(line << 6) | 48'($urandom_range(0, 1) << 5);
    r = $urandom_range(0, 99);
    size = 3'd5;
    if (r < 72) begin
      kind = 2'd1;
      r = $urandom_range(0, 99);
      if (r < 55) len = 8'($urandom_range(0, 1));
      else if (r < 85) len = 8'($urandom_range(2, 7));
      else if (r < (long_mix ? 80 : 98)) len = 8'($urandom_range(8, 40));
      else len = 8'($urandom_range(100, 255));
    end else if (r < 92) begin
      kind = 2'd2;
      case ($urandom_range(
          0, 3
      ))
        0: len = 8'd1;
        1: len = 8'd3;
        2: len = 8'd7;
        default: len = 8'd15;
      endcase
    end else if (r < 95) begin
      kind = 2'd0;
      len  = 8'($urandom_range(0, 3));
    end else if (r < 98) begin
      kind = 2'd1;
      size = 3'd4;
      len  = 8'($urandom_range(0, 5));
    end else begin
      kind = 2'd2;
      len  = 8'd2;
    end
  endtask

  // Read shapes of the first-beat phase: long bursts whose lines fill the output queue, among
  // short reads of either beat
  task automatic first_burst(output logic [47:0] addr, output logic [7:0] len,
                             output logic [2:0] size, output logic [1:0] kind);
    int r;
    addr = 48'($urandom_range(0, 2) << 12) | 48'($urandom_range(0, 47) << 6) |
        48'($urandom_range(0, 1) << 5);
    size = 3'd5;
    kind = 2'd1;
    r = $urandom_range(0, 99);
    if (r < 25) len = 8'($urandom_range(8, 31));
    else if (r < 60) len = 8'd0;
    else if (r < 80) len = 8'd1;
    else begin
      kind = 2'd2;
      addr[4:0] = 5'd0;
      len = ($urandom_range(0, 1) != 0) ? 8'd1 : 8'd3;
    end
  endtask

  // Drop every queue at reset; the reference restarts from the stand-in memory
  task automatic clear_state();
    for (int i = 0; i < NUM_IDS; i++) begin
      rd_q[i].delete();
      wr_q[i].delete();
      rd_start[i].delete();
      wr_start[i].delete();
    end
    lat_expect_rd.delete();
    lat_expect_miss.delete();
    lat_expect_wr.delete();
    rd_first_valid.delete();
    wdata_q.delete();
    w_beat_index = 0;
    rsp_pipe.delete();
    drm_beats.delete();
    mis_beats.delete();
    replays.delete();
    wjobs.delete();
    hwr_pipe.delete();
    wrecs.delete();
    init_mem = mem;
    init_poison = poison;
    for (int i = 0; i < 64; i++) begin
      rline_expect[i].delete();
      rline_k[i] = 0;
    end
    first_arrive.delete();
    first_oldest.delete();
    foreach (drm_first_due[i]) drm_first_due[i] = 0;
    late_held = 0;
  endtask

  function automatic bit outstanding();
    for (int i = 0; i < NUM_IDS; i++) begin
      if (rd_q[i].size() != 0 || wr_q[i].size() != 0) return 1;
    end
    return 0;
  endfunction

  // Host address channels
  always @(posedge clk) begin
    if (!rst_n) begin
      arvalid <= 1'b0;
      awvalid <= 1'b0;
    end else begin
      if (hst_open === 1'b0 && (arready || awready || wready))
        fail("ready while the port is closed");
      if (arvalid && arready) begin
        burst_t b;
        b.seq   = cycle;
        b.count = 0;
        b.write = 0;
        b.wrec_idx.delete();
        b.resp = burst_resp(araddr, arlen, arsize, arburst);
        burst_beats(araddr, arlen, arburst, b.beats);
        if (b.resp == RESP_DECERR) decerr_bursts++;
        if (b.resp != RESP_OKAY) err_infos[{(b.resp==RESP_DECERR)?4'd8 : 4'd7, araddr[43:12]}] = 1;
        if (b.beats.size() > 128) long_bursts++;
        last_ar_slot = int'(dut.hst_rd_free_idx);
        if (b.resp == RESP_OKAY) begin
          int count[longint];
          bit head;
          count.delete();
          foreach (b.beats[i]) begin
            if (!count.exists(b.beats[i] >> 1)) count[b.beats[i] >> 1] = 0;
            count[b.beats[i] >> 1]++;
          end
          head = 1;
          foreach (b.beats[i]) begin
            if (count[b.beats[i] >> 1] != 0) begin
              rline_t rl;
              rl.line = b.beats[i] >> 1;
              rl.first = b.beats[i][0];
              rl.one = (count[rl.line] == 1);
              rl.head = head;
              rl.key = b.seq;
              rl.id = int'(arid);
              rline_expect[last_ar_slot].push_back(rl);
              count[rl.line] = 0;
              head = 0;
            end
          end
        end
        rd_q[arid].push_back(b);
        rd_start[arid].push_back(cycle);
        if (directed_mode) hit_lat_ar = cycle;
        arvalid <= 1'b0;
      end
      if (awvalid && awready) begin
        burst_t b;
        b.seq   = cycle;
        b.count = 0;
        b.write = 1;
        b.wrec_idx.delete();
        b.resp = burst_resp(awaddr, awlen, awsize, awburst);
        burst_beats(awaddr, awlen, awburst, b.beats);
        if (b.resp == RESP_DECERR) decerr_bursts++;
        if (b.resp != RESP_OKAY) err_infos[{(b.resp==RESP_DECERR)?4'd8 : 4'd7, awaddr[43:12]}] = 1;
        if (b.resp == RESP_OKAY) begin
          foreach (b.beats[i]) begin
            wrec_t rec;
            rec.seq  = cycle;
            rec.have = 0;
            rec.data = '0;
            rec.strb = '0;
            wrecs[b.beats[i]].push_back(rec);
            b.wrec_idx.push_back(wrecs[b.beats[i]].size() - 1);
          end
        end
        wr_q[awid].push_back(b);
        wr_start[awid].push_back(cycle);
        wdata_q.push_back(b);
        awvalid <= 1'b0;
      end
      if (traffic_on && (!arvalid || arready) &&
          (just_reset || phase == PHASE_BANDWIDTH || phase == PHASE_FIRST || $urandom_range(
              0, 99
          ) < 30)) begin
        logic [47:0] a;
        logic [ 7:0] l;
        logic [ 2:0] s;
        logic [ 1:0] k;
        random_burst(phase == PHASE_LONG, a, l, s, k);
        if (phase == PHASE_BANDWIDTH) begin
          a = 48'($urandom_range(0, 2) << 12) | 48'($urandom_range(0, 63) << 6);
          l = 8'd1;
          s = 3'd5;
          k = 2'd1;
        end
        if (phase == PHASE_FIRST) first_burst(a, l, s, k);
        arvalid <= 1'b1;
        arid <= HOST_ID_W'($urandom_range(0, NUM_IDS - 1));
        // One read per ID in the first-beat phase, so that AXI order holds none of them back
        if (phase == PHASE_FIRST) begin
          int idle_ids[$];
          idle_ids.delete();
          for (int id = 0; id < NUM_IDS; id++) if (rd_q[id].size() == 0) idle_ids.push_back(id);
          if (idle_ids.size() == 0) arvalid <= 1'b0;
          else arid <= HOST_ID_W'(idle_ids[$urandom_range(0, idle_ids.size() - 1)]);
        end
        araddr <= a;
        arlen <= l;
        arsize <= s;
        arburst <= k;
      end
      if (traffic_on && phase != PHASE_BANDWIDTH && phase != PHASE_FIRST &&
          (!awvalid || awready) &&
          (just_reset || $urandom_range(
              0, 99
          ) < 25)) begin
        logic [47:0] a;
        logic [ 7:0] l;
        logic [ 2:0] s;
        logic [ 1:0] k;
        random_burst(phase == PHASE_LONG, a, l, s, k);
        awvalid <= 1'b1;
        awid <= HOST_ID_W'($urandom_range(0, NUM_IDS - 1));
        awaddr <= a;
        awlen <= l;
        awsize <= s;
        awburst <= k;
      end
    end
  end

  // Host write data
  always @(posedge clk) begin
    if (!rst_n) begin
      wvalid <= 1'b0;
    end else begin
      if ((!wvalid || wready) && hold_w) wvalid <= 1'b0;
      if (wvalid && wready) begin
        burst_t b;
        b = wdata_q[0];
        if (trace)
          $display(
              "%0d W for AW %0d beat %0d addr %0h",
              cycle,
              b.seq,
              w_beat_index,
              b.beats[w_beat_index]
          );
        if (b.resp == RESP_OKAY) begin
          wrecs[b.beats[w_beat_index]][b.wrec_idx[w_beat_index]].data = wdata;
          wrecs[b.beats[w_beat_index]][b.wrec_idx[w_beat_index]].strb = wstrb;
          wrecs[b.beats[w_beat_index]][b.wrec_idx[w_beat_index]].have = 1;
        end
        w_beat_index++;
        if (w_beat_index == b.beats.size()) begin
          void'(wdata_q.pop_front());
          w_beat_index = 0;
        end
        wvalid <= 1'b0;
      end
      if ((!wvalid || wready) && wdata_q.size() != 0 && !hold_w && (directed_mode || $urandom_range(
              0, 99
          ) < 70)) begin
        int r;
        wvalid <= 1'b1;
        for (int i = 0; i < 8; i++) wdata[i*32+:32] <= $urandom;
        r = $urandom_range(0, 99);
        if (r < 50) wstrb <= '1;
        else if (r < 80) wstrb <= $urandom;
        else if (r < 90) wstrb <= '0;
        else wstrb <= 32'h0000ffff;
        wlast <= (w_beat_index == wdata_q[0].beats.size() - 1);
      end
    end
  end

  // Host responses
  always @(posedge clk) begin
    if (!rst_n) begin
      rready <= 1'b0;
      bready <= 1'b0;
      b_shown = 1'b0;
    end else begin
      if (!rready) last_rready_low = cycle;
      note_latency();
      if (rvalid && rready) begin
        burst_t b;
        int i;
        logic [255:0] value_before;
        logic [255:0] value_after;
        bit pois_before;
        bit pois_after;
        bit missing;
        last_progress = cycle;
        if (phase == PHASE_BANDWIDTH && cycle >= bw_start && cycle < bw_start + BANDWIDTH_CYCLES)
          bw_beats++;
        if (!last_rlast && rid != last_rid) interleaves++;
        last_rid   = rid;
        last_rlast = rlast;
        if (rid >= NUM_IDS || rd_q[rid].size() == 0) begin
          fail($sformatf("R beat for ID %0d with nothing outstanding", rid));
        end else begin
          b = rd_q[rid][0];
          i = b.count;
          if (b.resp != RESP_OKAY) begin
            if (rresp != b.resp) fail($sformatf("R resp %0d, expected %0d", rresp, b.resp));
            if (rresp == RESP_DECERR) decerr_seen++;
          end else begin
            bit ok_before;
            bit ok_after;
            fold(b.beats[i], b.seq, 0, value_before, pois_before, missing);
            if (missing) fail("read returned before an older write had its data");
            fold(b.beats[i], b.seq, 1, value_after, pois_after, missing);
            ok_before = pois_before ? (rresp == RESP_SLVERR) : (rresp == RESP_OKAY && rdata == value_before);
            ok_after = pois_after ? (rresp == RESP_SLVERR) : (rresp == RESP_OKAY && rdata == value_after);
            if (!ok_before && !ok_after) begin
              fail($sformatf(
                   "R ID %0d beat %0h: resp %0d data %0h, expected poison %0d data %0h",
                   rid,
                   b.beats[i],
                   rresp,
                   rdata[63:0],
                   pois_before,
                   value_before[63:0]
                   ));
            end
            if (rresp == RESP_SLVERR) slverr_seen++;
            beats_checked++;
          end
          if (rlast != (i == b.beats.size() - 1)) fail("rlast misplaced");
          rd_q[rid][0].count++;
          if (i == b.beats.size() - 1) begin
            void'(rd_q[rid].pop_front());
            reads_done++;
          end
        end
      end
      if (bvalid && bready) begin
        burst_t b;
        logic [1:0] expect_resp;
        last_progress = cycle;
        if (bid >= NUM_IDS || wr_q[bid].size() == 0) begin
          fail($sformatf("B for ID %0d with nothing outstanding", bid));
        end else begin
          b = wr_q[bid].pop_front();
          expect_resp = b.resp;
          if (b.resp == RESP_OKAY) begin
            foreach (b.beats[i]) begin
              logic [255:0] value;
              bit pois;
              bit missing;
              wrec_t rec;
              rec = wrecs[b.beats[i]][b.wrec_idx[i]];
              fold(b.beats[i], b.seq, 0, value, pois, missing);
              if (!rec.have) fail("B before its write data");
              if (pois && rec.strb != '0 && rec.strb != '1) expect_resp = RESP_SLVERR;
            end
          end
          if (bresp != expect_resp) fail($sformatf("B resp %0d, expected %0d", bresp, expect_resp));
          writes_done++;
        end
      end
      if (all_hit) rready <= 1'b1;
      else if (phase == PHASE_PRESSURE) rready <= $urandom_range(0, 99) < 8;
      else rready <= $urandom_range(0, 99) < 75;
      bready <= $urandom_range(0, 99) < ((phase == PHASE_PRESSURE) ? 8 : 70);
    end
  end

  // Read buffer lines: each taken line is the next line of its burst, the lines of a burst follow
  // each other in the buffer, and the DRAM port is told the beats each line is wanted for
  always @(posedge clk) begin
    if (rst_n && dut.hst_rlop_valid) begin
      int slot;
      int buffer;
      slot   = int'(dut.hst_rlop_burst);
      buffer = int'(dut.hst_rlop_buf);
      if (rline_expect[slot].size() == 0) fail("read buffer line taken for no burst");
      else begin
        rline_t rl;
        rl = rline_expect[slot].pop_front();
        if (rline_k[slot] == 0) rline_base[slot] = buffer;
        else if (buffer != (rline_base[slot] + rline_k[slot]) % 128)
          fail($sformatf("read buffer line %0d taken for line %0d of a burst from line %0d",
                         buffer, rline_k[slot], rline_base[slot]));
        if (longint'(dut.hst_rlop_addr) != rl.line)
          fail($sformatf("read buffer line for %0h, expected %0h", dut.hst_rlop_addr, rl.line));
        rline_first[buffer] = rl.first;
        rline_one[buffer] = rl.one;
        rline_head[buffer] = rl.head;
        rline_key[buffer] = rl.key;
        rline_id[buffer] = rl.id;
        if (rl.first) rline_odd++;
        rline_k[slot] = (rline_expect[slot].size() == 0) ? 0 : rline_k[slot] + 1;
      end
    end
  end

  // Directory stand-in
  always @(posedge clk) begin
    if (!rst_n) begin
      dop_ready <= 1'b0;
      rsp_valid <= 1'b0;
      replay_valid <= 1'b0;
    end else begin
      rsp_valid <= 1'b0;
      replay_valid <= 1'b0;
      if (dop_valid && dop_ready) begin
        rsp_t r;
        int   pick;
        last_progress = cycle;
        dop_count++;
        if (directed_mode && hit_lat_dop < 0) hit_lat_dop = cycle;
        r.due = cycle + (all_hit ? 3 : $urandom_range(2, 30));
        if (rsp_pipe.size() != 0 && rsp_pipe[$].due > r.due) r.due = rsp_pipe[$].due;
        r.tag = dop_tag;
        pick  = $urandom_range(0, 99);
        if (dop_write) begin
          if (dop_tag[7:6] != 2'b10) fail("write tag form");
          r.code = (pick < 60 || all_hit) ? DRSP_HIT : (pick < 85) ? DRSP_MISS : DRSP_REFUSED;
          if (!all_hit && $urandom_range(0, 99) < refuse_pct) r.code = DRSP_REFUSED;
          if (r.code != DRSP_REFUSED) begin
            wjob_t j;
            j.due   = cycle + $urandom_range(0, 20);
            j.tag   = dop_tag[5:0];
            j.line  = longint'({dop_lfn, dop_line});
            j.bmask = dop_bmask;
            wjobs.push_back(j);
          end
        end else begin
          if (dop_tag[7] != 1'b0) fail("read tag form");
          read_line[dop_tag[6:0]] = longint'({dop_lfn, dop_line});
          if (rline_beat[dop_tag[6:0]] !== rline_first[dop_tag[6:0]])
            fail($sformatf("read line %0d first beat %0d, expected %0d", dop_tag[6:0],
                           rline_beat[dop_tag[6:0]], rline_first[dop_tag[6:0]]));
          if (rline_one[dop_tag[6:0]] !== dut_rline_one[dop_tag[6:0]])
            fail($sformatf("read line %0d wants one beat %0d, expected %0d", dop_tag[6:0],
                           dut_rline_one[dop_tag[6:0]], rline_one[dop_tag[6:0]]));
          rline_checked++;
          r.code = (pick < 55 || all_hit) ? DRSP_HIT :
              (pick < 70) ? DRSP_MISS : (pick < 82) ? DRSP_AROUND : DRSP_REFUSED;
          if (!all_hit && $urandom_range(0, 99) < refuse_pct) r.code = DRSP_REFUSED;
          if (force_miss) begin
            r.code = DRSP_MISS;
            force_miss = 0;
          end
          if (force_around) begin
            r.code = DRSP_AROUND;
            force_around = 0;
          end
          if (r.code == DRSP_HIT) begin
            beat_t bt;
            int lat;
            int gap;
            bit one;
            bit beat;
            // Read only the wanted beats, as the DRAM port does: one beat, or the whole line from
            // the beat it is wanted from
            lat = directed_mode ? 10 : (phase == PHASE_BANDWIDTH) ? 20 : $urandom_range(3, 40);
            gap = directed_mode ? 1 : ($urandom_range(0, 99) < 70) ? $urandom_range(0, 2) :
                $urandom_range(3, 20);
            one = dut_rline_one[dop_tag[6:0]];
            beat = rline_beat[dop_tag[6:0]];
            line_shapes[one ? 0 : beat ? 2 : 1]++;
            bt.tag = dop_tag[6:0];
            bt.line = read_line[dop_tag[6:0]];
            bt.due = cycle + lat;
            bt.beat = beat;
            bt.second = 0;
            drm_beats.push_back(bt);
            drm_first_due[bt.tag] = !one;
            if (!one) begin
              bt.due = cycle + lat + gap;
              bt.beat = !beat;
              bt.second = 1;
              drm_beats.push_back(bt);
            end
          end else if (r.code == DRSP_AROUND) begin
            beat_t bt;
            // The miss handler sends both beats of a line, beat 0 first
            around_count++;
            bt.tag  = dop_tag[6:0];
            bt.line = read_line[dop_tag[6:0]];
            bt.due  = cycle + (directed_mode ? 10 : $urandom_range(10, 60));
            bt.beat = 0;
            bt.second = 0;
            mis_beats.push_back(bt);
            bt.beat = 1;
            bt.second = 1;
            if (hold_late) begin
              late_beat = bt;
              late_held = 1;
              hold_late = 0;
            end else begin
              mis_beats.push_back(bt);
            end
          end else if (r.code == DRSP_MISS) begin
            rsp_t rp;
            rp.due  = cycle + $urandom_range(20, 150);
            rp.tag  = dop_tag;
            rp.code = DRSP_MISS;
            replays.push_back(rp);
          end
        end
        if (r.code == DRSP_REFUSED) refused_count++;
        rsp_pipe.push_back(r);
      end
      if (rsp_pipe.size() != 0 && rsp_pipe[0].due <= cycle) begin
        rsp_t r;
        r = rsp_pipe.pop_front();
        rsp_valid <= 1'b1;
        rsp_code  <= r.code;
        rsp_tag   <= r.tag;
      end
      foreach (replays[i]) begin
        if (replays[i].due <= cycle) begin
          replay_valid <= 1'b1;
          replay_tag   <= replays[i].tag[6:0];
          replays.delete(i);
          replay_count++;
          break;
        end
      end
      dop_ready <= all_hit || ($urandom_range(0, 99) < 80);
    end
  end

  // DRAM and miss handler read data stand-ins
  always @(posedge clk) begin
    if (!rst_n) begin
      hrd_valid  <= 1'b0;
      hrd_map    <= 1'b0;
      mhrd_valid <= 1'b0;
    end else begin
      hrd_valid <= 1'b0;
      hrd_map   <= 1'b0;
      begin
        int ready[$];
        // Any due beat may go next, except a line's second beat before its first
        ready.delete();
        foreach (drm_beats[i]) begin
          if (drm_beats[i].due <= cycle && !(drm_beats[i].second && drm_first_due[drm_beats[i].tag]))
            ready.push_back(i);
        end
        if (ready.size() != 0) begin
          int i;
          longint a;
          beat_t bt;
          i = ready[directed_mode ? 0 : $urandom_range(0, ready.size() - 1)];
          bt = drm_beats[i];
          a = bt.line * 2 + bt.beat;
          hrd_valid <= 1'b1;
          hrd_tag <= bt.tag;
          hrd_beat <= bt.beat;
          hrd_data <= mem.exists(a) ? mem[a] : '0;
          hrd_poison <= poison.exists(a) ? poison[a] : 1'b0;
          if (!bt.second) drm_first_due[bt.tag] = 0;
          if (directed_mode && hit_lat_hrd < 0) hit_lat_hrd = cycle + 1;
          if (directed_mode && hit_lat_beat[bt.beat] < 0) hit_lat_beat[bt.beat] = cycle + 1;
          // Note when the first beat of a burst reaches the host port
          if (rline_head[bt.tag] && !bt.second) begin
            int key;
            int id;
            key = rline_key[bt.tag];
            id  = rline_id[bt.tag];
            first_arrive[key] = cycle + 1;
            first_oldest[key] = rd_q[id].size() != 0 && rd_q[id][0].seq == key;
            if (dut.u_rd.outq_count_q != 0) first_behind++;
          end
          drm_beats.delete(i);
        end else if (!directed_mode && drm_beats.size() != 0 && $urandom_range(0, 99) < 10) begin
          // Send a poison map beat on the tag of a line in flight, which the host must drop
          hrd_valid <= 1'b1;
          hrd_map <= 1'b1;
          hrd_tag <= drm_beats[$urandom_range(0, drm_beats.size() - 1)].tag;
          hrd_beat <= 1'($urandom);
          hrd_data <= {8{$urandom}};
          hrd_poison <= 1'($urandom);
          map_beats++;
        end
      end
      if (mhrd_valid && mhrd_ready) begin
        void'(mis_beats.pop_front());
      end
      if (!mhrd_valid || mhrd_ready) begin
        mhrd_valid <= 1'b0;
        if (mis_beats.size() != 0 && mis_beats[0].due <= cycle &&
            (directed_mode || $urandom_range(0, 99) < 70)) begin
          longint a;
          a = mis_beats[0].line * 2 + mis_beats[0].beat;
          mhrd_valid <= 1'b1;
          mhrd_tag   <= mis_beats[0].tag;
          mhrd_beat  <= mis_beats[0].beat;
          mhrd_data  <= mem.exists(a) ? mem[a] : '0;
          mhrd_err   <= poison.exists(a) ? poison[a] : 1'b0;
        end
      end
    end
  end

  // DRAM write stand-in: reads the write buffer, merges, then completes
  int wjob_phase;
  wjob_t wjob_cur;
  logic [255:0] wjob_data[2];
  logic [31:0] wjob_strb[2];

  always @(posedge clk) begin
    if (!rst_n) begin
      wbuf_rd_en <= 1'b0;
      hwr_valid  <= 1'b0;
      wjob_phase = 0;
    end else begin
      wbuf_rd_en <= 1'b0;
      hwr_valid  <= 1'b0;
      case (wjob_phase)
        0: begin
          if (wjobs.size() != 0 && wjobs[0].due <= cycle) begin
            wjob_cur = wjobs.pop_front();
            wbuf_rd_en   <= 1'b1;
            wbuf_rd_tag  <= wjob_cur.tag;
            wbuf_rd_beat <= 1'b0;
            wjob_phase = 1;
          end
        end
        1: begin
          wbuf_rd_en   <= 1'b1;
          wbuf_rd_tag  <= wjob_cur.tag;
          wbuf_rd_beat <= 1'b1;
          wjob_phase = 2;
        end
        2: begin
          wjob_data[0] = wbuf_rd_data;
          wjob_strb[0] = wbuf_rd_strb;
          wjob_phase   = 3;
        end
        default: begin
          rsp_t h;
          bit   err;
          wjob_data[1] = wbuf_rd_data;
          wjob_strb[1] = wbuf_rd_strb;
          if ({wjob_strb[1], wjob_strb[0]} != wjob_cur.bmask)
            fail("dop byte mask differs from the buffer strobes");
          err = 0;
          for (int bt = 0; bt < 2; bt++) begin
            longint a;
            logic [255:0] v;
            a = wjob_cur.line * 2 + bt;
            if (wjob_strb[bt] != 0) begin
              if ((poison.exists(a) && poison[a]) && wjob_strb[bt] != '1) begin
                err = 1;
              end else begin
                v = mem.exists(a) ? mem[a] : '0;
                for (int b = 0; b < 32; b++)
                if (wjob_strb[bt][b]) v[b*8+:8] = wjob_data[bt][b*8+:8];
                mem[a] = v;
                if (wjob_strb[bt] == '1) poison[a] = 0;
              end
            end
          end
          h.due  = cycle + $urandom_range(1, 12);
          h.tag  = {2'b00, wjob_cur.tag};
          h.code = {2'b00, err};
          hwr_pipe.push_back(h);
          wjob_phase = 0;
        end
      endcase
      if (hwr_pipe.size() != 0 && hwr_pipe[0].due <= cycle) begin
        rsp_t h;
        h = hwr_pipe.pop_front();
        hwr_valid <= 1'b1;
        hwr_tag   <= h.tag[5:0];
        hwr_err   <= h.code[0];
      end
    end
  end


  // Latency events: expected values from the port timing of each burst

  // A first beat from the DRAM is shown on R in the cycle after it arrives when R is idle, and a
  // cycle later when R is busy, if RREADY has been high and no older read of its ID is left
  task automatic check_first_beat(input int key);
    int wait_cycles;
    if (!first_arrive.exists(key)) return;
    wait_cycles = cycle - first_arrive[key];
    if (first_oldest[key] && last_rready_low < first_arrive[key] - FIRST_READY_MARGIN) begin
      first_checked++;
      if (wait_cycles <= 1) first_direct++;
      else if (wait_cycles == 2) first_waited++;
      else
        fail($sformatf("first beat of the read of ID %0d shown %0d cycles after its data", rid,
                       wait_cycles));
    end
    first_arrive.delete(key);
    first_oldest.delete(key);
  endtask

  task automatic note_latency();
    if (rvalid && rid < NUM_IDS && rd_q[rid].size() != 0 && rd_q[rid][0].count == 0 &&
        !rd_first_valid.exists(
            int'(rid)
        )) begin
      rd_first_valid[int'(rid)] = cycle;
      check_first_beat(rd_q[rid][0].seq);
    end
    if (rvalid && rready && rlast && rid < NUM_IDS && rd_start[rid].size() != 0) begin
      if (!rd_first_valid.exists(int'(rid))) fail("R last beat without a first valid beat");
      else lat_expect_rd.push_back(rd_first_valid[int'(rid)] - rd_start[rid].pop_front());
      lat_expect_miss.push_back(all_hit ? int'(miss_expected) : -1);
      miss_expected = 0;
      rd_first_valid.delete(int'(rid));
    end
    if (bvalid && !b_shown && bid < NUM_IDS && wr_start[bid].size() != 0)
      lat_expect_wr.push_back(cycle - wr_start[bid].pop_front());
    b_shown = bvalid && !bready;
  endtask

  always @(posedge clk) begin
    if (rst_n && lat_valid) begin
      int want;
      lat_events++;
      lat_last_path = int'(lat_path);
      if (lat_path == 2'd2) begin
        if (lat_expect_wr.size() == 0) begin
          fail("write latency event with no write B");
        end else begin
          // Write events are dropped when their queue is full, so skip to a matching one
          for (int j = 0; j < 8 && j < lat_expect_wr.size(); j++) begin
            if (lat_expect_wr[j] == int'(lat_cycles)) begin
              lat_drops += j;
              repeat (j) void'(lat_expect_wr.pop_front());
              break;
            end
          end
          want = lat_expect_wr.pop_front();
          if (want != int'(lat_cycles))
            fail($sformatf("write latency %0d, expected %0d", lat_cycles, want));
        end
      end else if (lat_path == 2'd3) begin
        fail("latency event on path 3");
      end else if (lat_expect_rd.size() == 0) begin
        fail("read latency event with no read completed");
      end else begin
        int miss;
        want = lat_expect_rd.pop_front();
        miss = lat_expect_miss.pop_front();
        if (want != int'(lat_cycles))
          fail($sformatf("read latency %0d, expected %0d", lat_cycles, want));
        if (miss >= 0 && miss != int'(lat_path))
          fail($sformatf("read latency path %0d, expected %0d", lat_path, miss));
      end
    end
  end

  // Refused operations: oldest first by acceptance order, and a bounded wait
  // A read line's age is its burst's acceptance count and its index in the burst, because the
  // first lines of later bursts can be allocated before the other lines of an earlier one. Write
  // ages count line allocations. Stalls come from the directory channel.
  longint r_age[128];
  longint r_burst_acc[64];
  int r_burst_lines[64];
  longint ar_count;
  longint w_age[64];
  longint alloc_count;
  bit r_refused[int];
  bit w_refused[int];
  int retry_wait[2];

  function automatic int oldest_refused(input bit write);
    int best;
    longint best_age;
    best = -1;
    best_age = 0;
    if (write) begin
      foreach (w_refused[t])
      if (best < 0 || w_age[t] < best_age) begin
        best = t;
        best_age = w_age[t];
      end
    end else begin
      foreach (r_refused[t])
      if (best < 0 || r_age[t] < best_age) begin
        best = t;
        best_age = r_age[t];
      end
    end
    return best;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      r_refused.delete();
      w_refused.delete();
      retry_wait[0] = 0;
      retry_wait[1] = 0;
    end else begin
      bit stall;
      stall = (dop_valid && !dop_ready) || dut.u_table.fast_go;

      // Check a retry against the model's oldest refusal
      for (int k = 0; k < 2; k++) begin
        bit take;
        int idx;
        take = k ? dut.u_table.take_retry_write : dut.u_table.take_retry_read;
        idx  = k ? int'(dut.u_table.w_retry_sel) : int'(dut.u_table.r_retry_sel);
        if (take) begin
          int want;
          want = oldest_refused(k);
          retries_checked++;
          if (want < 0) fail($sformatf("retry of kind %0d with nothing refused", k));
          else if (idx != want)
            fail($sformatf("retry of kind %0d took tag %0h, oldest refused is %0h", k, idx, want));
          if (k) w_refused.delete(idx);
          else r_refused.delete(idx);
          if (retry_wait[k] > retry_worst[k]) retry_worst[k] = retry_wait[k];
          retry_wait[k] = 0;
        end else if ((k ? w_refused.size() : r_refused.size()) != 0 && !stall) begin
          retry_wait[k]++;
          if (retry_wait[k] > 2 * RETRY_GAP + 1)
            fail($sformatf("refused operation of kind %0d waited %0d cycles", k, retry_wait[k]));
        end
      end

      // Record refusals and allocations
      if (rsp_valid && rsp_code == DRSP_REFUSED) begin
        if (rsp_tag[7]) w_refused[int'(rsp_tag[5:0])] = 1;
        else r_refused[int'(rsp_tag[6:0])] = 1;
      end
      if (dut.hst_rlop_valid) begin
        r_age[dut.hst_rlop_buf] = r_burst_acc[dut.hst_rlop_burst] * 512 +
            r_burst_lines[dut.hst_rlop_burst];
        r_burst_lines[dut.hst_rlop_burst]++;
      end
      if (dut.hst_ar_acc) begin
        r_burst_acc[dut.hst_rd_free_idx] = ar_count;
        r_burst_lines[dut.hst_rd_free_idx] = 0;
        ar_count++;
      end
      if (dut.hst_wlop_valid) w_age[dut.hst_wlop_buf] = alloc_count;
      alloc_count++;
    end
  end

  // Error log
  always @(posedge clk) begin
    for (int lane = 0; lane < 4; lane++) begin
      if (rst_n && err_valid[lane]) begin
        automatic logic [3:0] code = err_code[lane*4+:4];
        automatic logic [31:0] info = err_info[lane*32+:32];
        if (code == 4'd8) decerr_logged++;
        else if (code != 4'd7) fail($sformatf("error log code %0d", code));
        if (code == 4'd8 && !err_infos.exists({code, info}))
          fail($sformatf("DECERR logged for %0h, no such burst", info));
      end
    end
  end

  // Directed latency probe: AR handshake to operation, DRAM data to R
  always @(posedge clk) begin
    if (rst_n && directed_mode && rvalid && hit_lat_r < 0) hit_lat_r = cycle;
  end

  // Event trace for debugging
  initial trace = $test$plusargs("trace");
  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (arvalid && arready)
        $display(
            "%0d AR id %0d addr %0h len %0d size %0d burst %0d",
            cycle,
            arid,
            araddr,
            arlen,
            arsize,
            arburst
        );
      if (awvalid && awready)
        $display(
            "%0d AW id %0d addr %0h len %0d size %0d burst %0d",
            cycle,
            awid,
            awaddr,
            awlen,
            awsize,
            awburst
        );
      if (wvalid && wready)
        $display("%0d W data %0h strb %0h last %0d", cycle, wdata[63:0], wstrb, wlast);
      if (dop_valid && dop_ready)
        $display(
            "%0d DOP write %0d line %0h tag %0h", cycle, dop_write, {dop_lfn, dop_line}, dop_tag
        );
      if (rsp_valid) $display("%0d RSP code %0d tag %0h", cycle, rsp_code, rsp_tag);
      if (hrd_valid)
        $display("%0d HRD tag %0h beat %0d data %0h", cycle, hrd_tag, hrd_beat, hrd_data[63:0]);
      if (mhrd_valid && mhrd_ready)
        $display("%0d MHRD tag %0h beat %0d data %0h", cycle, mhrd_tag, mhrd_beat, mhrd_data[63:0]);
      if (hwr_valid) $display("%0d HWR tag %0h err %0d", cycle, hwr_tag, hwr_err);
      if (replay_valid) $display("%0d REPLAY tag %0h", cycle, replay_tag);
      if (wbuf_rd_en) $display("%0d WBUF rd tag %0h beat %0d", cycle, wbuf_rd_tag, wbuf_rd_beat);
      if (rvalid && rready)
        $display("%0d R id %0d data %0h resp %0d last %0d", cycle, rid, rdata[63:0], rresp, rlast);
      if (bvalid && bready) $display("%0d B id %0d resp %0d", cycle, bid, bresp);
    end
  end

  // Cycle counter and watchdog
  assign all_hit = directed_mode || (phase == PHASE_BANDWIDTH) || (phase == PHASE_FIRST);

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      int reads_out;
      reads_out = 0;
      for (int i = 0; i < NUM_IDS; i++) reads_out += rd_q[i].size();
      if (reads_out > max_reads_out) max_reads_out = reads_out;
    end
    if (rst_n && outstanding() && (cycle - last_progress > WATCHDOG_CYCLES)) begin
      $fatal(1, "FAIL: watchdog, no response for %0d cycles", WATCHDOG_CYCLES);
    end
  end


  // Directed address requests
  task automatic send_aw(input logic [HOST_ID_W-1:0] id, input logic [47:0] addr,
                         input logic [7:0] len);
    @(negedge clk);
    awvalid = 1'b1;
    awid = id;
    awaddr = addr;
    awlen = len;
    awsize = 3'd5;
    awburst = 2'd1;
    @(posedge clk);
    while (awvalid) @(posedge clk);
  endtask

  task automatic send_ar(input logic [HOST_ID_W-1:0] id, input logic [47:0] addr,
                         input logic [7:0] len);
    @(negedge clk);
    arvalid = 1'b1;
    arid = id;
    araddr = addr;
    arlen = len;
    arsize = 3'd5;
    arburst = 2'd1;
    @(posedge clk);
    while (arvalid) @(posedge clk);
  endtask

  // One read hit on an idle port, timed from the wanted beat's arrival from the DRAM to the first
  // R beat
  task automatic directed_hit(input logic [HOST_ID_W-1:0] id, input logic [47:0] addr,
                              input logic [7:0] len, input logic [1:0] burst);
    int wanted_to_r;
    hit_lat_ar  = -1;
    hit_lat_dop = -1;
    hit_lat_hrd = -1;
    hit_lat_beat = '{-1, -1};
    hit_lat_r   = -1;
    @(negedge clk);
    arvalid = 1'b1;
    arid = id;
    araddr = addr;
    arlen = len;
    arsize = 3'd5;
    arburst = burst;
    @(posedge clk);
    while (arvalid) @(posedge clk);
    wait (rd_q[id].size() == 0 && hit_lat_r >= 0);
    repeat (5) @(posedge clk);
    wanted_to_r = hit_lat_r - hit_lat_beat[addr[5]];
    $display("directed hit at %0h, %s of %0d beats: AR to operation %0d, wanted beat to R %0d",
             addr, (burst == 2'd2) ? "WRAP" : "INCR", len + 1, hit_lat_dop - hit_lat_ar,
             wanted_to_r);
    if (hit_lat_dop - hit_lat_ar > 2) fail("AR to directory operation over 2 cycles");
    if (wanted_to_r > 1)
      fail($sformatf("wanted DRAM beat to R over 1 cycle for a read at %0h", addr));
  endtask

  // A 1-beat read of beat 0 is served by the miss handler and completes at that beat. Its line's
  // beat 1 is held back and arrives offset cycles after the AR of a 64-byte read hit that takes
  // the same burst slot, and must not mark that read ready or missed.
  task automatic directed_stale_slot(input int offset, input logic [47:0] old_addr,
                                     input logic [47:0] new_addr);
    int slot;
    int start;
    int ar_cycle;
    force_around = 1;
    hold_late = 1;
    miss_expected = 1;
    send_ar(8'd0, old_addr, 8'd0);
    slot = last_ar_slot;
    while (outstanding() || !late_held) @(posedge clk);

    // Find the slot on offer, release the held beat, then take the slot two offers later
    start = cycle;
    @(negedge clk);
    while (!(dut.hst_rd_free_valid && dut.hst_rd_free_idx == 6'(slot))) begin
      @(negedge clk);
      if (cycle - start > 50) begin
        fail($sformatf("burst slot %0d never offered again", slot));
        return;
      end
    end
    late_beat.due = cycle + 4 + offset;
    mis_beats.push_back(late_beat);
    late_held = 0;
    repeat (4) @(negedge clk);
    ar_cycle = cycle;
    arvalid = 1'b1;
    arid = 8'd0;
    araddr = new_addr;
    arlen = 8'd1;
    arsize = 3'd5;
    arburst = 2'd1;
    @(posedge clk);
    while (arvalid) @(posedge clk);
    if (last_ar_slot != slot) begin
      fail($sformatf("the read after the read-around took slot %0d, not %0d", last_ar_slot, slot));
    end
    last_progress = cycle;
    while (outstanding() || mis_beats.size() != 0) @(posedge clk);
    repeat (5) @(posedge clk);
    stale_cases++;
    $display("late beat %0d cycles after the AR of the read in reused slot %0d: AR at %0d",
             offset, slot, ar_cycle);
  endtask

  // Test sequence
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("refuse=%d", refuse_pct)) refuse_pct = 0;
    void'($urandom(seed));
    cycle = 0;
    errors = 0;
    traffic_on = 0;
    directed_mode = 0;
    phase = PHASE_NORMAL;
    last_rlast = 1;
    just_reset = 0;
    hit_lat_ar = -1;
    hit_lat_dop = -1;
    hit_lat_hrd = -1;
    hit_lat_beat = '{-1, -1};
    hit_lat_r = -1;
    rline_checked = 0;
    rline_odd = 0;
    line_shapes = '{0, 0, 0};
    last_rready_low = 0;
    first_checked = 0;
    first_direct = 0;
    first_waited = 0;
    first_behind = 0;
    force_around = 0;
    hold_late = 0;
    late_held = 0;
    stale_cases = 0;
    foreach (drm_first_due[i]) drm_first_due[i] = 0;
    hold_w = 0;
    force_miss = 0;
    miss_expected = 0;
    rst_n = 1'b1;
    hst_open = 1'b0;
    arvalid = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    rready = 1'b0;
    bready = 1'b0;
    dop_ready = 1'b0;
    rsp_valid = 1'b0;
    replay_valid = 1'b0;
    hrd_valid = 1'b0;
    mhrd_valid = 1'b0;
    wbuf_rd_en = 1'b0;
    hwr_valid = 1'b0;
    #1 rst_n = 1'b0;
    for (int i = 0; i < 24; i++) begin
      longint a;
      a = longint'($urandom_range(0, 2)) * 128 + longint'($urandom_range(0, 7));
      poison[a] = 1;
    end
    // Give every beat of the frames in use its own data, so that a beat of another line shows
    for (int f = 0; f < 5; f++) begin
      longint frame;
      frame = (f < 3) ? f : LOGICAL_FRAMES - 5 + f;
      for (int b = 0; b < 128; b++) begin
        longint a;
        a = frame * 128 + b;
        for (int w = 0; w < 8; w++) mem[a][w*32+:32] = 32'(a * 8 + w) ^ 32'h5a3c_96e1;
      end
    end
    clear_state();
    $display("tb_iol_host: seed %0d, %0d percent extra refusals", seed, refuse_pct);
    repeat (5) @(posedge clk);

    // Directed read hit in the first cycle after reset
    @(negedge clk);
    rst_n = 1'b1;
    hst_open = 1'b1;
    directed_mode = 1;
    arvalid = 1'b1;
    arid = 8'd0;
    araddr = 48'h0000_0000_0040;
    arlen = 8'd1;
    arsize = 3'd5;
    arburst = 2'd1;
    last_progress = cycle;
    wait (rd_q[0].size() == 0 && hit_lat_r >= 0);
    repeat (5) @(posedge clk);
    $display("directed hit: AR to operation %0d cycles, DRAM data to R %0d cycles",
             hit_lat_dop - hit_lat_ar, hit_lat_r - hit_lat_hrd);
    if (hit_lat_dop - hit_lat_ar > 2) fail("AR to directory operation over 2 cycles");
    if (hit_lat_r - hit_lat_hrd > 2) fail("DRAM data to R over 2 cycles");

    // A late beat of a finished read against a read in the same burst slot
    $display("late beats of finished reads");
    for (int offset = -3; offset <= 5; offset++) begin
      directed_stale_slot(offset, 48'h0000_0000_0500 + 48'((offset + 3) << 7),
                          48'h0000_0000_0540 + 48'((offset + 3) << 7));
    end

    // Directed hits of one beat of either half, of lines from beat 1 and of several lines, each
    // read as its wanted beats only
    directed_hit(8'd0, 48'h0000_0000_0260, 8'd0, 2'd1);
    directed_hit(8'd0, 48'h0000_0000_0280, 8'd0, 2'd1);
    directed_hit(8'd0, 48'h0000_0000_0360, 8'd1, 2'd2);
    directed_hit(8'd0, 48'h0000_0000_0460, 8'd3, 2'd2);
    directed_hit(8'd0, 48'h0000_0000_02a0, 8'd1, 2'd1);
    directed_hit(8'd0, 48'h0000_0000_0480, 8'd1, 2'd1);
    directed_hit(8'd0, 48'h0000_0000_04a0, 8'd4, 2'd1);
    if (rline_odd == 0) fail("no read buffer line wanted from beat 1");

    // Directed write to an idle port, then a read of it
    @(negedge clk);
    awvalid = 1'b1;
    awid = 8'd0;
    awaddr = 48'h0000_0000_1080;
    awlen = 8'd2;
    awsize = 3'd5;
    awburst = 2'd1;
    wait (wr_q[0].size() != 0);
    wait (wr_q[0].size() == 0);
    @(negedge clk);
    arvalid = 1'b1;
    arid = 8'd0;
    araddr = 48'h0000_0000_1080;
    arlen = 8'd2;
    arsize = 3'd5;
    arburst = 2'd1;
    wait (rd_q[0].size() != 0);
    wait (rd_q[0].size() == 0);
    $display("directed write and read back done");

    // Reads go ahead while the host holds back W data of older writes
    $display("write data held back behind later reads");
    hold_w = 1;
    send_aw(8'(1 % NUM_IDS), 48'h0000_0000_1000, 8'd127);
    send_aw(8'(2 % NUM_IDS), 48'h0000_0000_2000, 8'd127);
    send_ar(8'(3 % NUM_IDS), 48'h0000_0000_0140, 8'd1);
    begin
      int start;
      start = cycle;
      while (rd_q[3%NUM_IDS].size() != 0 && cycle - start < WITHHOLD_CYCLES) @(posedge clk);
      if (rd_q[3%NUM_IDS].size() != 0) fail("a read of another line waited for held write data");
      else $display("read of another line done in %0d cycles with W held", cycle - start);
    end
    send_ar(8'(3 % NUM_IDS), 48'h0000_0000_1080, 8'd1);
    repeat (200) @(posedge clk);
    if (rd_q[3%NUM_IDS].size() == 0)
      fail("a read of a line returned before the older write's data");
    hold_w = 0;
    last_progress = cycle;
    while (outstanding() || wdata_q.size() != 0) @(posedge clk);
    $display("held writes and the waiting read done");

    // A read that misses reports the miss path
    force_miss = 1;
    miss_expected = 1;
    send_ar(8'd0, 48'h0000_0000_0240, 8'd1);
    while (outstanding()) @(posedge clk);
    repeat (5) @(posedge clk);
    if (lat_last_path != 1) fail("a missed read did not report the miss path");
    $display("%0d latency events checked", lat_events);
    directed_mode = 0;

    // Random traffic with a closed-port window and a reset in the middle
    $display("random traffic");
    traffic_on = 1;
    while (cycle < RUN_CYCLES) begin
      @(posedge clk);
      if (cycle == PRESSURE_START) begin
        $display("response backpressure");
        phase = PHASE_PRESSURE;
      end
      if (cycle == LONG_START) begin
        $display("long bursts");
        phase = PHASE_LONG;
      end
      if (cycle == LONG_END) phase = PHASE_NORMAL;
      if (cycle == CLOSE_START) hst_open <= 1'b0;
      if (cycle == CLOSE_END) hst_open <= 1'b1;
      if (cycle % 2000 == 0) begin
        $display("cycle %0d: %0d reads, %0d writes, %0d beats checked, %0d ops, %0d refused",
                 cycle, reads_done, writes_done, beats_checked, dop_count, refused_count);
      end
      if (cycle == RESET_CYCLE) begin
        $display("reset in mid-traffic");
        @(negedge clk);
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        clear_state();
        phase = PHASE_NORMAL;
        just_reset = 1;
        rst_n = 1'b1;
        @(posedge clk);
        just_reset = 0;
        last_progress = cycle;
        $display("reset released");
      end
    end

    // Drain
    traffic_on = 0;
    $display("draining");
    last_progress = cycle;
    while (outstanding() || wdata_q.size() != 0) begin
      @(posedge clk);
      if (cycle > RUN_CYCLES + DRAIN_CYCLES) $fatal(1, "FAIL: drain did not finish");
    end
    repeat (20) @(posedge clk);

    // Back-to-back 64-byte read hits
    $display("read hit bandwidth");
    phase = PHASE_BANDWIDTH;
    bw_start = cycle + BANDWIDTH_WARMUP;
    traffic_on = 1;
    while (cycle < bw_start + BANDWIDTH_CYCLES) @(posedge clk);
    traffic_on = 0;
    while (outstanding()) begin
      @(posedge clk);
      if (cycle > bw_start + 2 * BANDWIDTH_CYCLES)
        $fatal(1, "FAIL: bandwidth drain did not finish");
    end
    $display("read hit bandwidth: %0d beats in %0d cycles", bw_beats, BANDWIDTH_CYCLES);
    if (bw_beats * 10 < BANDWIDTH_CYCLES * 9) fail("read hits below 90 percent of the port");

    // Read hits of mixed shapes at full rate, first beats among queued beats of long bursts
    $display("first beats among queued beats");
    phase = PHASE_FIRST;
    begin
      int first_end;
      first_end = cycle + FIRST_CYCLES;
      traffic_on = 1;
      while (cycle < first_end) @(posedge clk);
      traffic_on = 0;
      while (outstanding()) begin
        @(posedge clk);
        if (cycle > first_end + FIRST_CYCLES) $fatal(1, "FAIL: first-beat drain did not finish");
      end
    end

    $display("%0d reads, %0d writes, %0d beats checked, %0d SLVERR beats, %0d DECERR beats",
             reads_done, writes_done, beats_checked, slverr_seen, decerr_seen);
    $display("%0d operations, %0d refused, %0d replays, %0d read-arounds, %0d DECERR logged",
             dop_count, refused_count, replay_count, around_count, decerr_logged);
    $display("%0d reads outstanding at most, %0d bursts over 128 lines, %0d R interleaves",
             max_reads_out, long_bursts, interleaves);
    $display("%0d DECERR bursts accepted", decerr_bursts);
    $display("%0d read line shapes checked, %0d lines wanted from beat 1", rline_checked,
             rline_odd);
    $display("DRAM reads: %0d of one beat, %0d of a line from beat 0, %0d from beat 1",
             line_shapes[0], line_shapes[1], line_shapes[2]);
    $display("%0d first beats timed with RREADY high: %0d at once, %0d a cycle later, %0d %s",
             first_checked, first_direct, first_waited, first_behind,
             "arrived with beats queued");
    $display("%0d late beats of finished reads against a reused burst slot", stale_cases);
    $display("%0d poison map beats dropped", map_beats);
    $display("%0d latency events checked, %0d write events dropped", lat_events, lat_drops);
    $display("%0d retries checked oldest first, longest wait %0d and %0d cycles (bound %0d)",
             retries_checked, retry_worst[0], retry_worst[1], 2 * RETRY_GAP + 1);
    if (lat_events < 500) fail("too few latency events");
    if (retries_checked == 0) fail("no retry was checked");
    // Extra refusals slow the writes, so that run asks for half the traffic
    if (reads_done < ((refuse_pct > 0) ? 250 : 500) || writes_done < ((refuse_pct > 0) ? 200 : 400))
      fail("too little traffic");
    if (max_reads_out < 64) fail("the read burst limit was never reached");
    if (long_bursts == 0 || (NUM_IDS > 1 && interleaves == 0)) fail("a traffic case never ran");
    if (refused_count == 0 || replay_count == 0 || around_count == 0)
      fail("a response kind never ran");
    if (decerr_logged == 0) fail("no DECERR logged");
    if (line_shapes[0] == 0 || line_shapes[1] == 0 || line_shapes[2] == 0)
      fail("a DRAM read shape never ran");
    // With one ID a first beat is timed only when no older read of the ID is left
    if (first_checked < ((NUM_IDS > 1) ? 200 : 50) ||
        (NUM_IDS > 1 && (first_waited == 0 || first_behind == 0)))
      fail("too few first beats timed behind queued beats");
    if (stale_cases != 9) fail("a late-beat case did not run");
    if (map_beats == 0) fail("no poison map beat was sent");
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
