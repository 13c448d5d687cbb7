// Block manager testbench

module tb_iol_block;

  localparam int NUM_DIES = 4;
  localparam int BLOCKS = 16;
  localparam int PAGES = 8;
  localparam int GC_RESERVE = 2;
  localparam int GC_LOW = 4;
  localparam int GC_HIGH = 6;
  localparam int FRAMES = 8;
  localparam int VALID_LIMIT = 160;
  localparam int EPOCHS = 3;
  localparam int PAGES_PER_EPOCH = 900;
  localparam int WATCHDOG = 30000;
  localparam int WEAR_PAGES = 2500;
  localparam int WEAR_SETTLE = 1000;

  `include "iol_defs.vh"
  `include "iol_nand.vh"

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [15:0] wear_delta = 16'd256;
  logic wear_enable = 1'b0;
  logic gc_enable = 1'b0;
  logic [11:0] gc_reserve = 12'(GC_RESERVE);
  logic [11:0] gc_low = 12'(GC_LOW);
  logic [11:0] gc_high = 12'(GC_HIGH);

  always #5 clk = ~clk;

  // Ports
  logic pgw_alloc_valid;
  logic pgw_alloc_ready;
  logic [STREAM_W-1:0] pgw_alloc_stream;
  logic [DIE_W-1:0] pgw_alloc_die;
  logic pgw_rsp_valid;
  logic pgw_rsp_ok;
  logic [PFA_W-1:0] pgw_rsp_pfa;
  logic pgw_pres_valid;
  logic [PFA_W-1:0] pgw_pres_pfa;
  logic pgw_pres_pass;
  logic pwr_alloc_valid;
  logic pwr_alloc_ready;
  logic [STREAM_W-1:0] pwr_alloc_stream;
  logic [DIE_W-1:0] pwr_alloc_die;
  logic pwr_rsp_valid;
  logic pwr_rsp_ok;
  logic [PFA_W-1:0] pwr_rsp_pfa;
  logic pwr_pres_valid;
  logic [PFA_W-1:0] pwr_pres_pfa;
  logic pwr_pres_pass;
  logic vc_valid;
  logic [BLOCK_ID_W-1:0] vc_block;
  logic [VCOUNT_W-1:0] vc_count;
  logic vc_idle;
  logic vc_ready;
  logic ers_valid;
  logic ers_ready;
  logic [PFA_W-1:0] ers_pfa;
  logic [NTAG_W-1:0] ers_tag;
  logic cpl_valid;
  logic [NTAG_W-1:0] cpl_tag;
  logic cpl_pass;
  logic vic_valid;
  logic vic_ready;
  logic [DIE_W-1:0] vic_die;
  logic vic_policy;
  logic vic_rsp_valid;
  logic vic_rsp_ok;
  logic [PFA_W-1:0] vic_rsp_pfa;
  logic vic_done_valid;
  logic [PFA_W-1:0] vic_done_pfa;
  logic [NUM_DIES-1:0] gc_need;
  logic [BLOCK_ID_W:0] free_blocks;
  logic blk_ready;
  logic [BLOCK_ID_W-1:0] query_block;
  logic [3:0] query_state;
  logic [11:0] query_ecount;
  logic err_valid;
  logic [ERR_CODE_W-1:0] err_code;
  logic [ERR_INFO_W-1:0] err_info;

  iol_block #(
      .NUM_DIES(NUM_DIES),
      .BLOCKS(BLOCKS),
      .PAGES(PAGES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .reg_gc_low(gc_low),
      .reg_gc_high(gc_high),
      .reg_gc_reserve(gc_reserve),
      .reg_wear_delta(wear_delta),
      .reg_wear_enable(wear_enable),
      .reg_gc_enable(gc_enable),
      .pgw_alloc_valid(pgw_alloc_valid),
      .blk_pgw_alloc_ready(pgw_alloc_ready),
      .pgw_alloc_stream(pgw_alloc_stream),
      .pgw_alloc_die(pgw_alloc_die),
      .blk_pgw_alloc_rsp_valid(pgw_rsp_valid),
      .blk_pgw_alloc_rsp_ok(pgw_rsp_ok),
      .blk_pgw_alloc_rsp_pfa(pgw_rsp_pfa),
      .pgw_pres_valid(pgw_pres_valid),
      .pgw_pres_pfa(pgw_pres_pfa),
      .pgw_pres_pass(pgw_pres_pass),
      .pwr_alloc_valid(pwr_alloc_valid),
      .blk_pwr_alloc_ready(pwr_alloc_ready),
      .pwr_alloc_stream(pwr_alloc_stream),
      .pwr_alloc_die(pwr_alloc_die),
      .blk_pwr_alloc_rsp_valid(pwr_rsp_valid),
      .blk_pwr_alloc_rsp_ok(pwr_rsp_ok),
      .blk_pwr_alloc_rsp_pfa(pwr_rsp_pfa),
      .pwr_pres_valid(pwr_pres_valid),
      .pwr_pres_pfa(pwr_pres_pfa),
      .pwr_pres_pass(pwr_pres_pass),
      .map_blk_vc_valid(vc_valid),
      .map_blk_vc_block(vc_block),
      .map_blk_vc_count(vc_count),
      .map_blk_vc_idle(vc_idle),
      .blk_map_vc_ready(vc_ready),
      .blk_ers_valid(ers_valid),
      .sch_ers_ready(ers_ready),
      .blk_ers_pfa(ers_pfa),
      .blk_ers_tag(ers_tag),
      .sch_blk_cpl_valid(cpl_valid),
      .sch_blk_cpl_tag(cpl_tag),
      .sch_blk_cpl_pass(cpl_pass),
      .gc_vic_valid(vic_valid),
      .blk_gc_vic_ready(vic_ready),
      .gc_vic_die(vic_die),
      .gc_vic_policy(vic_policy),
      .blk_gc_vic_rsp_valid(vic_rsp_valid),
      .blk_gc_vic_rsp_ok(vic_rsp_ok),
      .blk_gc_vic_rsp_pfa(vic_rsp_pfa),
      .gc_vic_done_valid(vic_done_valid),
      .gc_vic_done_pfa(vic_done_pfa),
      .blk_gc_need(gc_need),
      .blk_gc_room(),
      .blk_gc_slot(),
      .pgw_host_busy('0),
      .blk_table_ready(),
      .pwr_blk_go(1'b1),
      .pwr_mark_valid(1'b0),
      .blk_pwr_mark_ready(),
      .pwr_mark_block(15'd0),
      .pwr_mark_kind(3'd0),
      .pwr_mark_entry('0),
      .pwr_tab_rd_valid(1'b0),
      .blk_tab_rd_ready(),
      .pwr_tab_rd_block('0),
      .blk_tab_rsp_valid(),
      .blk_tab_rsp_entry(),
      .blk_tab_change(),
      .blk_erase_busy(),
      .blk_free_blocks(free_blocks),
      .blk_reserve_low(),
      .blk_ready(blk_ready),
      .reg_query_block(query_block),
      .blk_query_state(query_state),
      .blk_query_ecount(query_ecount),
      .blk_err_valid(err_valid),
      .blk_err_code(err_code),
      .blk_err_info(err_info)
  );

  int cycle = 0;
  int progress = 0;
  bit traffic_on = 0;
  bit debug = $test$plusargs("debug");

  function automatic void fail(input string what);
    $display("FAIL: %s (cycle %0d)", what, cycle);
    $fatal(1, "FAIL: %s", what);
  endfunction

  // Reference model of every block
  typedef enum int {
    M_UNKNOWN,
    M_ERASED,
    M_OPEN,
    M_CLOSED,
    M_RETIRING,
    M_BAD,
    M_ERASING
  } mstate_t;
  mstate_t state[NUM_DIES][BLOCKS];
  int vcount[NUM_DIES][BLOCKS];
  int rcount[NUM_DIES][BLOCKS];
  int next_page[NUM_DIES][BLOCKS];
  bit held[NUM_DIES][BLOCKS];
  int retire_cycle[NUM_DIES][BLOCKS];
  int cur_block[NUM_DIES][4];
  int ecount[NUM_DIES][BLOCKS];
  bit cold_data[NUM_DIES][BLOCKS];
  bit wear_traffic = 0;
  int erasing_block[NUM_DIES];
  int stats_erase = 0;
  int stats_bad = 0;
  int stats_alloc = 0;
  int stats_refused = 0;
  int stats_victims = 0;
  int stats_retired = 0;
  int trailing = 0;

  function automatic bit factory_bad(int die, int blk);
    return (die == 1 && blk == 3) || (die == 2 && blk == 7);
  endfunction

  function automatic int erased_count(int die);
    int n = 0;
    for (int b = 0; b < BLOCKS; b++) if (state[die][b] == M_ERASED) n++;
    return n;
  endfunction

  function automatic int total_valid();
    int n = 0;
    for (int d = 0; d < NUM_DIES; d++) for (int b = 0; b < BLOCKS; b++) n += vcount[d][b];
    return n;
  endfunction

  // Erase-count extremes of a die in the model: erased blocks, and closed blocks holding data
  function automatic bit wear_candidate(int die, int blk);
    return state[die][blk] == M_CLOSED && !held[die][blk] && vcount[die][blk] + rcount[die][blk] != 0;
  endfunction

  function automatic int free_min(int die);
    int n = -1;
    for (int b = 0; b < BLOCKS; b++)
    if (state[die][b] == M_ERASED && (n < 0 || ecount[die][b] < n)) n = ecount[die][b];
    return n;
  endfunction

  function automatic int free_max(int die);
    int n = -1;
    for (int b = 0; b < BLOCKS; b++)
    if (state[die][b] == M_ERASED && ecount[die][b] > n) n = ecount[die][b];
    return n;
  endfunction

  function automatic int closed_min(int die);
    int n = -1;
    for (int b = 0; b < BLOCKS; b++)
    if (wear_candidate(die, b) && (n < 0 || ecount[die][b] < n)) n = ecount[die][b];
    return n;
  endfunction

  // Spread that static wear leveling compares with the delta, or -1 without both kinds of block
  function automatic int wear_spread(int die);
    if (free_max(die) < 0 || closed_min(die) < 0) return -1;
    return free_max(die) - closed_min(die);
  endfunction

  // Count events and program results, serialized like the page writer and mapping would
  typedef struct {
    bit pres;
    bit from_pwr;
    int die;
    int blk;
    int page;
    bit pass;
    int dv;
    int dr;
  } action_t;
  action_t actions[$];
  typedef struct {
    int die;
    int blk;
    int page;
    bit from_pwr;
    int due;
  } program_t;
  program_t programs[NUM_DIES][$];
  int releases[$];
  int victim_die = -1;
  int victim_blk = -1;
  int victim_due = 0;
  bit victim_wait = 0;

  function automatic void model_reset();
    for (int d = 0; d < NUM_DIES; d++) begin
      for (int b = 0; b < BLOCKS; b++) begin
        state[d][b] = M_UNKNOWN;
        vcount[d][b] = 0;
        rcount[d][b] = 0;
        next_page[d][b] = 0;
        held[d][b] = 0;
        ecount[d][b] = 0;
        cold_data[d][b] = 0;
      end
      for (int s = 0; s < 4; s++) cur_block[d][s] = -1;
      erasing_block[d] = -1;
      programs[d].delete();
    end
    actions.delete();
    releases.delete();
    victim_die  = -1;
    victim_wait = 0;
  endfunction

  // Emit an action every other cycle at most, the update rate of the mapping
  bit action_gap = 0;

  // A count event the block manager holds off stays on the port, and the next action waits
  always @(posedge clk) begin
    automatic bit vc_stalled = vc_valid && !vc_ready;
    if (!vc_stalled) vc_valid <= 1'b0;
    pgw_pres_valid <= 1'b0;
    pwr_pres_valid <= 1'b0;
    action_gap = !action_gap;
    if (rst_n && blk_ready && actions.size() != 0 && action_gap && !vc_stalled) begin
      action_t a;
      a = actions.pop_front();
      if (a.pres) begin
        if (a.from_pwr) begin
          pwr_pres_valid <= 1'b1;
          pwr_pres_pfa   <= {DIE_W'(a.die), BLK_W'(a.blk), PAGE_W'(a.page), 3'd0};
          pwr_pres_pass  <= a.pass;
        end else begin
          pgw_pres_valid <= 1'b1;
          pgw_pres_pfa   <= {DIE_W'(a.die), BLK_W'(a.blk), PAGE_W'(a.page), 3'd0};
          pgw_pres_pass  <= a.pass;
        end
        if (state[a.die][a.blk] == M_OPEN) begin
          if (!a.pass) begin
            state[a.die][a.blk] = M_RETIRING;
            retire_cycle[a.die][a.blk] = cycle;
            stats_retired++;
            for (int s = 0; s < 4; s++) if (cur_block[a.die][s] == a.blk) cur_block[a.die][s] = -1;
          end else if (a.page == PAGES - 1) begin
            state[a.die][a.blk] = M_CLOSED;
          end
        end
      end else if (a.dv != 0 || a.dr != 0) begin
        if (a.dv > 0 && state[a.die][a.blk] != M_OPEN && state[a.die][a.blk] != M_CLOSED &&
            state[a.die][a.blk] != M_RETIRING)
          fail($sformatf(
               "valid data counted into block %0d.%0d in state %0d",
               a.die,
               a.blk,
               state[a.die][a.blk]
               ));
        vcount[a.die][a.blk] += a.dv;
        rcount[a.die][a.blk] += a.dr;
        if (vcount[a.die][a.blk] < 0 || rcount[a.die][a.blk] < 0) fail("model count below zero");
        vc_valid <= 1'b1;
        vc_block <= {DIE_W'(a.die), BLK_W'(a.blk)};
        vc_count <= VCOUNT_W'(vcount[a.die][a.blk]);
        vc_idle  <= (vcount[a.die][a.blk] == 0) && (rcount[a.die][a.blk] == 0);
      end
    end
  end

  function automatic void queue_count(int die, int blk, int dv, int dr);
    actions.push_back('{0, 0, die, blk, 0, 0, dv, dr});
  endfunction

  // Pending counts, so invalidations never take a count below zero
  function automatic int pending_valid(int die, int blk);
    int n = vcount[die][blk];
    foreach (actions[i])
    if (!actions[i].pres && actions[i].die == die && actions[i].blk == blk) n += actions[i].dv;
    return n;
  endfunction

  // Allocation requests and responses
  int pgw_pending = 0;
  int pwr_pending = 0;
  typedef struct {
    int die;
    int stream;
    int taken;
  } areq_t;
  areq_t pgw_req_q[$];
  areq_t pwr_req_q[$];
  int directed_stream = -1;
  int directed_die = 0;
  int directed_ok = 0;
  int directed_refused = 0;
  bit pool_check = 0;
  int pool_kept_back = 0;
  int pool_worn_given = 0;

  // The drain reserve is kept apart from the pool, so the pool rule does not count it
  function automatic bit is_reserve(int die, int blk);
    return dut.u_pool.reserve_valid_q[die] &&
        int'(dut.u_pool.reserve_entry_q[die][$clog2(BLOCKS)-1:0]) == blk;
  endfunction

  // A block whose count exceeds the lowest free count by more than the delta goes out last
  function automatic void check_pool_rule(int die, int blk);
    int limit = free_min(die) + int'(wear_delta);
    bit other_fresh = 0;
    bit worn_waiting = 0;
    for (int b = 0; b < BLOCKS; b++) begin
      if (b == blk || state[die][b] != M_ERASED || is_reserve(die, b)) continue;
      if (ecount[die][b] <= limit) other_fresh = 1;
      else worn_waiting = 1;
    end
    if (debug)
      $display("  opened %0d.%0d erases %0d limit %0d fresh left %0b worn left %0b", die, blk,
               ecount[die][blk], limit, other_fresh, worn_waiting);
    if (ecount[die][blk] > limit) begin
      if (other_fresh)
        fail($sformatf(
             "worn block %0d.%0d (erase count %0d, limit %0d) handed out while a fresher one is free",
             die,
             blk,
             ecount[die][blk],
             limit
             ));
      pool_worn_given++;
    end else if (worn_waiting) begin
      pool_kept_back++;
    end
  endfunction

  // Host pacing model: GC page pairs since the last host page pair, and a victim in progress.
  // Below GC_LOW a host page pair waits for four GC page pairs per free block of deficit.
  localparam int PACE_PAIRS_PER_BLOCK = 4;
  bit pace_check = 0;
  int pace_die = -1;
  bit pace_victim = 0;
  int pace_pairs = 0;
  int pace_held = 0;
  int pace_released = 0;

  function automatic int pool_free(int die);
    int n = 0;
    for (int b = 0; b < BLOCKS; b++) if (state[die][b] == M_ERASED && !is_reserve(die, b)) n++;
    return n;
  endfunction

  function automatic void check_pace(int die, int stream, bit ok);
    int deficit = (pool_free(die) < int'(gc_low)) ? int'(gc_low) - pool_free(die) : 0;
    bit hold = gc_enable && pace_victim && (pace_pairs < PACE_PAIRS_PER_BLOCK * deficit);
    bit room = (cur_block[die][stream] >= 0) || (pool_free(die) > int'(gc_reserve));
    if (stream == STREAM_HOST) begin
      if (ok != (room && !hold))
        fail($sformatf(
             "host page pair on die %0d %s with %0d GC pairs, %0d free, GC_LOW %0d, victim %0b",
             die,
             ok ? "granted" : "refused",
             pace_pairs,
             pool_free(die),
             gc_low,
             pace_victim
             ));
      if (!ok && hold) pace_held++;
      if (ok && pace_victim && pool_free(die) < int'(gc_low)) pace_released++;
      if (ok) pace_pairs = 0;
    end else if (stream == STREAM_GC && ok) begin
      pace_pairs = (pace_pairs < 16383) ? pace_pairs + 1 : pace_pairs;
    end
  endfunction

  function automatic void check_alloc(int die, int stream, bit ok, logic [PFA_W-1:0] pfa,
                                      bit from_pwr, int taken);
    int d = int'(pfa[PFA_W-1:PFA_DIE_LSB]);
    int b = int'(pfa[PFA_BLK_LSB+:BLK_W]);
    int p = int'(pfa[PFA_PAGE_LSB+:PAGE_W]);
    progress = cycle;
    if (pace_check && die == pace_die && !from_pwr) begin
      check_pace(die, stream, ok);
      if (!ok) begin
        stats_refused++;
        return;
      end
    end
    if (!ok) begin
      stats_refused++;
      if (cur_block[die][stream] >= 0)
        fail($sformatf("die %0d stream %0d refused with pages left", die, stream));
      return;
    end
    stats_alloc++;
    if (d != die || pfa[2:0] != 0) fail("allocation on the wrong die or with plane and slot bits");
    if (p == 0) begin
      automatic int e = erased_count(die);
      if (state[d][b] != M_ERASED)
        fail($sformatf("block %0d.%0d opened while in state %0d", d, b, state[d][b]));
      if (stream == STREAM_HOST && e <= GC_RESERVE) fail("host stream took the GC reserve");
      if (cur_block[die][stream] >= 0) fail("new block while the stream still has pages");
      for (int s = 0; s < 4; s++) if (cur_block[d][s] == b) fail("block open in two streams");
      if (pool_check && !from_pwr) check_pool_rule(d, b);
      state[d][b] = M_OPEN;
      next_page[d][b] = 0;
      cur_block[die][stream] = b;
    end
    // A page may still come from a failed block only for a request taken before the failure
    if (state[d][b] == M_RETIRING && taken <= retire_cycle[d][b] + 2 && cur_block[die][stream] < 0 &&
        next_page[d][b] == p) begin
      next_page[d][b] = p + 1;
      if (directed_stream < 0)
        programs[d].push_back('{d, b, p, from_pwr, cycle + $urandom_range(5, 60)});
      return;
    end
    if (cur_block[die][stream] != b)
      fail($sformatf(
           "page %0d.%0d.%0d stream %0d, stream block is %0d, state %0d next %0d retired at %0d",
           d,
           b,
           p,
           stream,
           cur_block[die][stream],
           state[d][b],
           next_page[d][b],
           retire_cycle[d][b]
           ));
    if (state[d][b] != M_OPEN) fail("page of a block that is not open");
    if (next_page[d][b] != p)
      fail($sformatf("block %0d.%0d page %0d out of order, expected %0d", d, b, p, next_page[d][b]
           ));
    next_page[d][b] = p + 1;
    if (p == PAGES - 1) cur_block[die][stream] = -1;
    if (directed_stream < 0)
      programs[d].push_back('{d, b, p, from_pwr, cycle + $urandom_range(5, 60)});
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      pgw_alloc_valid <= 1'b1;
      pwr_alloc_valid <= 1'b0;
      pgw_alloc_die <= '0;
      pgw_alloc_stream <= STREAM_HOST;
      pwr_alloc_stream <= STREAM_DRAIN;
      pwr_alloc_die <= '0;
      pgw_req_q.delete();
      pwr_req_q.delete();
    end else begin
      if (pgw_alloc_ready && !blk_ready) fail("allocation ready before blk_ready");
      if (pgw_alloc_valid && pgw_alloc_ready)
        pgw_req_q.push_back('{int'(pgw_alloc_die), int'(pgw_alloc_stream), cycle});
      if (pwr_alloc_valid && pwr_alloc_ready)
        pwr_req_q.push_back('{int'(pwr_alloc_die), int'(pwr_alloc_stream), cycle});
      if (pgw_rsp_valid) begin
        areq_t r;
        if (pgw_req_q.size() == 0) fail("allocation response without request");
        r = pgw_req_q.pop_front();
        check_alloc(r.die, r.stream, pgw_rsp_ok, pgw_rsp_pfa, 0, r.taken);
        if (directed_stream >= 0) begin
          if (pgw_rsp_ok) directed_ok++;
          else directed_refused++;
        end
      end
      if (pwr_rsp_valid) begin
        areq_t r;
        if (pwr_req_q.size() == 0) fail("drain allocation response without request");
        r = pwr_req_q.pop_front();
        check_alloc(r.die, r.stream, pwr_rsp_ok, pwr_rsp_pfa, 1, r.taken);
        if (directed_stream >= 0) begin
          if (pwr_rsp_ok) directed_ok++;
          else directed_refused++;
        end
      end

      // New requests
      if (!pgw_alloc_valid || pgw_alloc_ready) begin
        if (directed_stream >= 0 && directed_stream != STREAM_DRAIN) begin
          pgw_alloc_valid <= (pgw_req_q.size() == 0) && !pgw_alloc_valid && !pgw_rsp_valid;
          pgw_alloc_die <= DIE_W'(directed_die);
          pgw_alloc_stream <= STREAM_W'(directed_stream);
        end else if (traffic_on && directed_stream < 0 && $urandom_range(
                0, 3
            ) == 0 && total_valid() < VALID_LIMIT * NUM_DIES) begin
          automatic int pick = $urandom_range(0, 9);
          pgw_alloc_valid <= 1'b1;
          pgw_alloc_die <= DIE_W'($urandom_range(0, NUM_DIES - 1));
          pgw_alloc_stream <= (pick < 7) ? STREAM_HOST : ((pick < 9) ? STREAM_GC : STREAM_SYS);
        end else begin
          pgw_alloc_valid <= 1'b0;
        end
      end
      if (!pwr_alloc_valid || pwr_alloc_ready) begin
        if (directed_stream == STREAM_DRAIN) begin
          pwr_alloc_valid <= (pwr_req_q.size() == 0) && !pwr_alloc_valid && !pwr_rsp_valid;
          pwr_alloc_die   <= DIE_W'(directed_die);
        end else begin
          pwr_alloc_valid <= traffic_on && directed_stream < 0 && ($urandom_range(0, 40) == 0);
          pwr_alloc_die   <= DIE_W'($urandom_range(0, NUM_DIES - 1));
        end
        pwr_alloc_stream <= STREAM_DRAIN;
      end
    end
  end

  // Page writer and mapping stand-ins: program, count, invalidate, read
  always @(posedge clk) begin
    if (rst_n && blk_ready && directed_stream < 0) begin
      for (int d = 0; d < NUM_DIES; d++) begin
        if (programs[d].size() != 0 && programs[d][0].due <= cycle && actions.size() < 8) begin
          program_t p;
          bit pass;
          p = programs[d].pop_front();
          pass = ($urandom_range(0, 99) != 0);
          if (state[p.die][p.blk] != M_OPEN) pass = 0;
          if (pass && p.page == PAGES - 1 && pending_valid(
                  p.die, p.blk
              ) <= 6 && $urandom_range(
                  0, 3
              ) != 0) begin
            // Let the last page's counts trail its result by up to 28 cycles, as the mapping's
            // may, with an idle count for the block's older data in between
            automatic int old_valid = pending_valid(p.die, p.blk);
            actions.push_back('{1, p.from_pwr, p.die, p.blk, p.page, pass, 0, 0});
            repeat (old_valid) queue_count(p.die, p.blk, -1, 0);
            repeat (6) queue_count(p.die, p.blk, 0, 0);
            queue_count(p.die, p.blk, $urandom_range(1, FRAMES), 0);
            trailing++;
          end else begin
            if (pass) queue_count(p.die, p.blk, $urandom_range(1, FRAMES), 0);
            actions.push_back('{1, p.from_pwr, p.die, p.blk, p.page, pass, 0, 0});
          end
        end
      end

      // Invalidate older copies to keep space turning over
      if (traffic_on && actions.size() < 4 && $urandom_range(0, 1) == 0) begin
        automatic int d = $urandom_range(0, NUM_DIES - 1);
        automatic int b = $urandom_range(0, BLOCKS - 1);
        if (pending_valid(d, b) > 0 && !(held[d][b]) && !cold_data[d][b]) queue_count(d, b, -1, 0);
      end

      // Reads raise and later drop reader counts
      if (traffic_on && actions.size() < 4 && $urandom_range(0, 15) == 0) begin
        automatic int d = $urandom_range(0, NUM_DIES - 1);
        automatic int b = $urandom_range(0, BLOCKS - 1);
        if (pending_valid(d, b) > 0) begin
          queue_count(d, b, 0, 1);
          releases.push_back(d * BLOCKS + b);
        end
      end
      if (releases.size() != 0 && $urandom_range(0, 20) == 0 && actions.size() < 4) begin
        automatic int id = releases.pop_front();
        queue_count(id / BLOCKS, id % BLOCKS, 0, -1);
      end
    end
  end

  // Greedy victims must come from the lowest bin, retiring blocks first
  int enum_die = -1;
  bit enum_done = 0;
  int enum_count = 0;
  int enum_return[$];
  int enum_held[$];

  function automatic int bin_of(int count);
    return (count / PAGES > 7) ? 7 : count / PAGES;
  endfunction

  // Victim start rule: the GC stream of the die has room for the most frames of the bin,
  // in the pages left in its open block or in a free block while GC_RESERVE is nonzero
  function automatic bit victim_fits(int die, int bin);
    int most = (bin + 1) * PAGES;
    int gc_block = cur_block[die][STREAM_GC];
    int pages_left = (gc_block >= 0) ? PAGES - next_page[die][gc_block] : 0;
    if (pool_free(die) > 0 && gc_reserve != 0) return 1;
    return most <= FRAMES_PER_PAIR * pages_left;
  endfunction

  function automatic void check_greedy(bit ok, logic [PFA_W-1:0] pfa);
    int d = enum_die;
    int low_bin = 99;
    bit retiring_left = 0;
    bit fits;
    for (int b = 0; b < BLOCKS; b++) begin
      if (held[d][b]) continue;
      if (state[d][b] == M_CLOSED && bin_of(vcount[d][b]) < low_bin) low_bin = bin_of(vcount[d][b]);
      if (state[d][b] == M_RETIRING && vcount[d][b] + rcount[d][b] != 0) retiring_left = 1;
    end
    fits = victim_fits(d, retiring_left ? 7 : low_bin);
    if (ok && !fits) fail($sformatf("victim on die %0d without room in its GC stream", d));
    if (!ok) begin
      if ((low_bin != 99 || retiring_left) && fits) begin
        if (debug)
          for (int b = 0; b < BLOCKS; b++)
          if (!held[d][b] && (state[d][b] == M_CLOSED || state[d][b] == M_RETIRING))
            $display(
                "  left %0d.%0d state %0d vc %0d rc %0d table %h",
                d,
                b,
                state[d][b],
                vcount[d][b],
                rcount[d][b],
                dut.u_table_ram.g_flop.storage[d*BLOCKS+b]
            );
        fail($sformatf("no victim, but bin %0d or a retiring block is left", low_bin));
      end
      enum_done = 1;
      while (enum_held.size() != 0) enum_return.push_back(enum_held.pop_front());
    end else begin
      int vd = int'(pfa[PFA_W-1:PFA_DIE_LSB]);
      int b = int'(pfa[PFA_BLK_LSB+:BLK_W]);
      if (vd != d || held[d][b]) fail("greedy victim on the wrong die or held");
      if (retiring_left && state[d][b] != M_RETIRING)
        fail("victim taken ahead of a retiring block");
      if (state[d][b] == M_CLOSED && !retiring_left && bin_of(vcount[d][b]) != low_bin) begin
        if (debug)
          for (int k = 0; k < BLOCKS; k++)
          if (!held[d][k] && (state[d][k] == M_CLOSED || state[d][k] == M_RETIRING))
            $display(
                "  cand %0d.%0d state %0d vc %0d rc %0d table %h",
                d,
                k,
                state[d][k],
                vcount[d][k],
                rcount[d][k],
                dut.u_table_ram.g_flop.storage[d*BLOCKS+k]
            );
        fail($sformatf(
             "greedy victim %0d from bin %0d, lowest is %0d", b, bin_of(vcount[d][b]), low_bin));
      end
      if (state[d][b] != M_CLOSED && state[d][b] != M_RETIRING) fail("greedy victim not closed");
      held[d][b] = 1;
      enum_count++;
      enum_held.push_back(d * BLOCKS + b);
    end
  endfunction

  // A forced victim is a retiring block with data, else a closed block of the lowest erase count
  int wear_ask_die = -1;
  bit pace_ask = 0;
  bit wear_answered = 0;
  int forced_victims = 0;
  int wear_no_room = 0;

  function automatic void check_cold(int die, bit ok, logic [PFA_W-1:0] pfa);
    int b = int'(pfa[PFA_BLK_LSB+:BLK_W]);
    int coldest = closed_min(die);
    bit retiring_left = 0;
    for (int k = 0; k < BLOCKS; k++)
    if (state[die][k] == M_RETIRING && !held[die][k] && vcount[die][k] + rcount[die][k] != 0)
      retiring_left = 1;
    if (!ok && victim_fits(die, 7))
      fail($sformatf("die %0d is due for wear leveling, but its victim request was refused", die));
    if (!ok) begin
      wear_no_room++;
      return;
    end
    if (int'(pfa[PFA_W-1:PFA_DIE_LSB]) != die) fail("forced victim on the wrong die");
    if (retiring_left) begin
      if (state[die][b] != M_RETIRING) fail("forced victim taken ahead of a retiring block");
      return;
    end
    if (!wear_candidate(die, b))
      fail($sformatf("forced victim %0d.%0d is not a closed block with data (state %0d)", die, b,
                     state[die][b]));
    if (ecount[die][b] != coldest)
      fail($sformatf(
           "forced victim %0d.%0d has erase count %0d, the coldest closed block has %0d",
           die,
           b,
           ecount[die][b],
           coldest
           ));
    forced_victims++;
  endfunction

  // GC stand-in: ask for victims, move their data, hand them back
  always @(posedge clk) begin
    if (!rst_n) begin
      vic_valid <= 1'b0;
      vic_done_valid <= 1'b0;
    end else begin
      vic_done_valid <= 1'b0;
      if (vic_valid && vic_ready) begin
        vic_valid <= 1'b0;
        victim_wait = 1;
      end else if (!vic_valid && !victim_wait && enum_die >= 0 && !enum_done) begin
        vic_valid <= 1'b1;
        vic_die <= DIE_W'(enum_die);
        vic_policy <= 1'b0;
      end else if (!vic_valid && !victim_wait && victim_die < 0 && pace_ask) begin
        vic_valid  <= 1'b1;
        vic_die    <= DIE_W'(pace_die);
        vic_policy <= 1'b0;
        pace_ask   = 0;
      end else if (!vic_valid && !victim_wait && victim_die < 0 && wear_ask_die >= 0 && !wear_answered) begin
        vic_valid  <= 1'b1;
        vic_die    <= DIE_W'(wear_ask_die);
        vic_policy <= 1'($urandom_range(0, 1));
      end else if (!vic_valid && !victim_wait && victim_die < 0 && blk_ready && traffic_on &&
                   !wear_traffic && directed_stream < 0 && $urandom_range(
              0, 150
          ) == 0) begin
        vic_valid <= 1'b1;
        vic_die <= DIE_W'($urandom_range(0, NUM_DIES - 1));
        vic_policy <= 1'($urandom_range(0, 1));
      end
      if (vic_rsp_valid && enum_die >= 0) begin
        victim_wait = 0;
        check_greedy(vic_rsp_ok, vic_rsp_pfa);
      end else if (vic_rsp_valid) begin
        victim_wait = 0;
        if (wear_ask_die >= 0) begin
          check_cold(wear_ask_die, vic_rsp_ok, vic_rsp_pfa);
          wear_answered = 1;
        end
        if (vic_rsp_ok) begin
          automatic int d = int'(vic_rsp_pfa[PFA_W-1:PFA_DIE_LSB]);
          automatic int b = int'(vic_rsp_pfa[PFA_BLK_LSB+:BLK_W]);
          stats_victims++;
          if (d != int'(vic_die)) fail("victim on the wrong die");
          if (state[d][b] != M_CLOSED && state[d][b] != M_RETIRING)
            fail($sformatf("victim %0d.%0d in state %0d", d, b, state[d][b]));
          for (int s = 0; s < 4; s++) if (cur_block[d][s] == b) fail("victim is an open block");
          if (held[d][b]) fail("victim given twice");
          held[d][b] = 1;
          victim_die = d;
          victim_blk = b;
          victim_due = pace_check ? cycle + 10000000 : cycle + $urandom_range(50, 400);
          if (pace_check) pace_victim = 1;
        end
      end
      if (enum_return.size() != 0) begin
        automatic int id = enum_return.pop_front();
        vic_done_valid <= 1'b1;
        vic_done_pfa   <= {DIE_W'(id / BLOCKS), BLK_W'(id % BLOCKS), 14'd0};
        held[id/BLOCKS][id%BLOCKS] = 0;
      end else if (victim_die >= 0) begin
        automatic int left = pending_valid(victim_die, victim_blk);
        if (left > 0 && actions.size() < 4) begin
          queue_count(victim_die, victim_blk, -1, 0);
        end else if (left == 0 && cycle >= victim_due && actions.size() == 0) begin
          vic_done_valid <= 1'b1;
          vic_done_pfa   <= {DIE_W'(victim_die), BLK_W'(victim_blk), 14'd0};
          held[victim_die][victim_blk] = 0;
          if (victim_die == pace_die) pace_victim = 0;
          victim_die = -1;
        end
      end
    end
  end

  // Scheduler stand-in for erases
  int erase_due [NUM_DIES];
  bit erase_pass[NUM_DIES];

  always @(posedge clk) begin
    if (!rst_n) begin
      ers_ready <= 1'b0;
      cpl_valid <= 1'b0;
    end else begin
      ers_ready <= ($urandom_range(0, 2) != 0);
      cpl_valid <= 1'b0;
      if (ers_valid && ers_ready) begin
        automatic int d = int'(ers_pfa[PFA_W-1:PFA_DIE_LSB]);
        automatic int b = int'(ers_pfa[PFA_BLK_LSB+:BLK_W]);
        if (ers_tag != {NCLIENT_ERASE, 1'b0, DIE_W'(d)})
          fail($sformatf("erase tag %h for die %0d pfa %h", ers_tag, d, ers_pfa));
        if (ers_pfa[PFA_BLK_LSB-1:0] != 0) fail("erase address has page bits");
        if (erasing_block[d] >= 0) fail("two erases in flight on one die");
        if (state[d][b] == M_CLOSED) begin
          if (vcount[d][b] != 0 || rcount[d][b] != 0 || held[d][b])
            fail($sformatf(
                 "erase of busy block %0d.%0d vc %0d rc %0d held %0b",
                 d,
                 b,
                 vcount[d][b],
                 rcount[d][b],
                 held[d][b]
                 ));
        end else if (state[d][b] != M_UNKNOWN) begin
          fail($sformatf("erase of block %0d.%0d in state %0d", d, b, state[d][b]));
        end
        for (int s = 0; s < 4; s++) if (cur_block[d][s] == b) fail("erase of an open block");
        state[d][b] = M_ERASING;
        erasing_block[d] = b;
        erase_due[d] = cycle + $urandom_range(20, 120);
        erase_pass[d] = !factory_bad(d, b) && ($urandom_range(0, 49) != 0);
        stats_erase++;
      end
      for (int d = 0; d < NUM_DIES; d++) begin
        if (erasing_block[d] >= 0 && erase_due[d] <= cycle && !cpl_valid) begin
          automatic int b = erasing_block[d];
          cpl_valid <= 1'b1;
          cpl_tag   <= {NCLIENT_ERASE, 1'b0, DIE_W'(d)};
          cpl_pass  <= erase_pass[d];
          state[d][b] = erase_pass[d] ? M_ERASED : M_BAD;
          ecount[d][b]++;
          if (!erase_pass[d]) stats_bad++;
          erasing_block[d] = -1;
          break;
        end
      end
      if (err_valid) begin
        if (err_code != ERR_ERASE_FAIL) fail("error code");
      end
    end
  end



  // The result queues have no ready, so they must never be full when written
  always @(posedge clk)
    if (rst_n && ((pgw_pres_valid && !dut.unused_pres_pgw_in_ready) ||
                  (pwr_pres_valid && !dut.unused_pres_pwr_in_ready)))
      fail("event queue overflow");

  // Walk every list of the DUT and compare membership with its block table
  localparam int BLK_BITS = $clog2(BLOCKS);
  localparam int LIST_LSB = VCOUNT_W + 2;

  always @(negedge clk) begin
    if (rst_n && !dut.init_busy_q) begin
      for (int d = 0; d < NUM_DIES; d++) begin
        int member[BLOCKS];
        for (int b = 0; b < BLOCKS; b++) member[b] = 15;
        for (int l = 0; l < 10; l++) begin
          if (dut.u_lists.nonempty_q[d*10+l]) begin
            automatic int b = dut.u_lists.head_q[d*10+l];
            for (int n = 0; n <= BLOCKS; n++) begin
              if (member[b] != 15) fail($sformatf("die %0d list %0d revisits block %0d", d, l, b));
              member[b] = l;
              if (b == dut.u_lists.tail_q[d*10+l]) break;
              b = dut.u_lists.u_next_ram.g_flop.storage[d*BLOCKS+b][16+:BLK_BITS];
            end
          end
        end
        for (int b = 0; b < BLOCKS; b++) begin
          automatic int in_table = dut.u_table_ram.g_flop.storage[d*BLOCKS+b][LIST_LSB+:4];
          automatic
          bit
          inserting = (dut.reinsert_q && dut.reinsert_die_q == d && dut.reinsert_blk_q == b) ||
              (dut.p1_valid_q && dut.p1_code_q == 7 && dut.p1_die_q == d && dut.p1_blk_q == b);
          if (member[b] != in_table && !inserting)
            fail($sformatf(
                 "block %0d.%0d linked in list %0d, its table entry says %0d",
                 d,
                 b,
                 member[b],
                 in_table
                 ));
        end
      end
    end
  end

  // Watchdog
  always @(posedge clk) begin
    cycle++;
    if (debug && cycle % 2000 == 0)
      $display(
          "%0d: erasing %b cplq %0b vcq %0b p1 %0b init %0d erased %0d %0d %0d %0d erases %0d ready %0b free %0d",
          cycle,
          dut.erasing_q,
          dut.cpl_valid,
          dut.vc_valid,
          dut.p1_valid_q,
          dut.init_ptr_q[0],
          erased_count(
              0
          ),
          erased_count(
              1
          ),
          erased_count(
              2
          ),
          erased_count(
              3
          ),
          stats_erase,
          blk_ready,
          free_blocks
      );
    if (traffic_on && cycle - progress > WATCHDOG) fail("watchdog: no allocation progress");
    if (cycle > 3000000) fail("watchdog: test too long");
  end

  task automatic do_reset();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    model_reset();
    rst_n <= 1'b1;
  endtask

  task automatic wait_ready();
    while (!blk_ready) @(posedge clk);
    for (int d = 0; d < NUM_DIES; d++)
      if (erased_count(d) < GC_RESERVE + 3)
        fail($sformatf("blk_ready with %0d erased blocks on die %0d", erased_count(d), d));
  endtask

  // BLOCK_INFO state of every block, 16 cycles after selecting it
  task automatic check_block_info();
    for (int d = 0; d < NUM_DIES; d++) begin
      for (int b = 0; b < BLOCKS; b++) begin
        int expect_state;
        query_block = {DIE_W'(d), BLK_W'(b)};
        repeat (16) @(posedge clk);
        case (state[d][b])
          M_UNKNOWN: expect_state = 6;
          M_ERASED: expect_state = 0;
          M_OPEN: expect_state = 1;
          M_CLOSED: expect_state = 2;
          M_RETIRING: expect_state = 4;
          M_BAD: expect_state = 5;
          default: expect_state = 3;
        endcase
        if (int'(query_ecount) != ((ecount[d][b] > 4095) ? 4095 : ecount[d][b]))
          fail($sformatf(
               "BLOCK_INFO of %0d.%0d shows erase count %0d, expected %0d",
               d,
               b,
               query_ecount,
               ecount[d][b]
               ));
        if (int'(query_state) != expect_state &&
            !(state[d][b] == M_RETIRING && query_state == 4'd5 && vcount[d][b] + rcount[d][b] == 0))
          fail(
              $sformatf(
              "BLOCK_INFO of %0d.%0d shows state %0d, expected %0d", d, b, query_state, expect_state
              ));
      end
    end
    $display("  BLOCK_INFO states and erase counts of all %0d blocks match", NUM_DIES * BLOCKS);
  endtask

  // Stop traffic and wait until every count, victim and erase has settled
  task automatic quiesce();
    traffic_on = 0;
    while (actions.size() != 0 || victim_die >= 0 || victim_wait || pgw_req_q.size() != 0 ||
           pwr_req_q.size() != 0 || programs[0].size() + programs[1].size() + programs[2].size() +
           programs[3].size() != 0)
      @(posedge clk);
    for (int quiet = 0; quiet < 300; quiet++) begin
      @(posedge clk);
      if (ers_valid || cpl_valid || erasing_block[0] + erasing_block[1] + erasing_block[2] +
          erasing_block[3] != -4)
        quiet = 0;
    end
  endtask

  // Exhaust one die stream by stream and check each reserve
  task automatic directed_reserves();
    int die = 0;
    int total = 0;
    int expect_pool = 0;

    // Raise GC_HIGH over the die size, so every block not yet erased is erased before the count
    gc_high = 12'(BLOCKS + 1);
    quiesce();
    for (int d = 0; d < NUM_DIES; d++) begin
      total += erased_count(d);
      if (erased_count(d) > 0) expect_pool += erased_count(d) - 1;
    end
    if (debug)
      for (int d = 0; d < NUM_DIES; d++)
        $display(
            "  die %0d: erased %0d dut pool %0d reserve %0b erasing %0b blk %0d model erasing %0d cplq %0b p1 %0d/%0d",
            d,
            erased_count(
                d
            ),
            dut.u_pool.count_q[d],
            dut.u_pool.reserve_valid_q[d],
            dut.erasing_q[d],
            dut.erasing_blk_q[d],
            erasing_block[d],
            dut.cpl_valid,
            dut.p1_code_q,
            dut.p1_die_q
        );
    if (int'(free_blocks) != expect_pool)
      fail($sformatf("free blocks %0d, expected %0d", free_blocks, expect_pool));
    check_block_info();
    for (int d = 0; d < NUM_DIES; d++) begin
      enum_count = 0;
      enum_done  = 0;
      enum_die   = d;
      while (!enum_done) @(posedge clk);
      enum_die = -1;
      $display("  die %0d: %0d greedy victims in bin order", d, enum_count);
      while (enum_return.size() != 0) @(posedge clk);
    end
    repeat (100) @(posedge clk);
    for (int quiet = 0; quiet < 300; quiet++) begin
      @(posedge clk);
      if (ers_valid || cpl_valid || erasing_block[0] + erasing_block[1] + erasing_block[2] +
          erasing_block[3] != -4)
        quiet = 0;
    end
    for (int d = 1; d < NUM_DIES; d++) if (erased_count(d) > erased_count(die)) die = d;
    $display("  die %0d: %0d erased blocks before the reserve test", die, erased_count(die));
    directed_die = die;
    for (int s = 0; s < 3; s++) begin
      automatic int stream = (s == 0) ? STREAM_HOST : ((s == 1) ? STREAM_GC : STREAM_DRAIN);
      automatic int expect_left = (s == 0) ? GC_RESERVE + 1 : ((s == 1) ? 1 : 0);
      if (expect_left > erased_count(die)) expect_left = erased_count(die);
      progress = cycle;
      directed_ok = 0;
      directed_refused = 0;
      directed_stream = stream;
      while (directed_refused == 0) @(posedge clk);
      directed_stream = -1;
      repeat (10) @(posedge clk);
      if (erased_count(die) != expect_left)
        fail($sformatf(
             "stream %0d refused with %0d erased blocks, expected %0d",
             stream,
             erased_count(
                 die
             ),
             expect_left
             ));
      $display("  stream %0d: %0d pages, refused at %0d erased blocks", stream, directed_ok,
               erased_count(die));
    end
    if (!gc_need[die]) fail("gc_need low on an empty die");
  endtask

  // Static wear leveling: off, forced cold victims, then the free-pool rule
  task automatic wear_level_test();
    int die = -1;
    int top_spread = -1;
    int rounds = 0;
    do_reset();
    wait_ready();
    $display("wear: blk_ready at cycle %0d, running traffic", cycle);
    progress = cycle;
    wear_traffic = 1;
    traffic_on = 1;

    // Keep the data of the first closed blocks of each die, so they stay cold
    while (stats_alloc < WEAR_PAGES / 8) @(posedge clk);
    for (int d = 0; d < NUM_DIES; d++) begin
      int pinned = 0;
      for (int b = 0; b < BLOCKS && pinned < 2; b++) begin
        if (state[d][b] == M_CLOSED && vcount[d][b] != 0) begin
          cold_data[d][b] = 1;
          pinned++;
        end
      end
    end
    while (stats_alloc < WEAR_PAGES) @(posedge clk);
    quiesce();
    wear_traffic = 0;

    // Drop every reader and all data outside the pinned blocks, so the hot blocks are erased.
    // Counts of one block are sent 4 cycles apart, because the unit takes one block's counts
    // every other cycle at best and the count queue has no ready.
    $display("wear: traffic stopped at cycle %0d, dropping the hot data", cycle);
    while (releases.size() != 0) begin
      automatic int id = releases.pop_front();
      queue_count(id / BLOCKS, id % BLOCKS, 0, -1);
      repeat (4) @(posedge clk);
    end
    for (int d = 0; d < NUM_DIES; d++)
    for (int b = 0; b < BLOCKS; b++)
    if ((state[d][b] == M_CLOSED || state[d][b] == M_RETIRING) && !cold_data[d][b])
      while (pending_valid(d, b) > 0) begin
        queue_count(d, b, -1, 0);
        repeat (4) @(posedge clk);
      end
    quiesce();
    if (debug)
      for (int d = 0; d < NUM_DIES; d++)
      for (int b = 0; b < BLOCKS; b++)
      $display("  block %0d.%0d state %0d vc %0d rc %0d erases %0d", d, b, state[d][b], vcount[d][b],
               rcount[d][b], ecount[d][b]);
    for (int d = 0; d < NUM_DIES; d++) begin
      $display("wear: die %0d free counts %0d to %0d, coldest closed block %0d", d, free_min(d),
               free_max(d), closed_min(d));
      if (wear_spread(d) > top_spread) begin
        top_spread = wear_spread(d);
        die = d;
      end
    end
    if (top_spread < 1) fail("the traffic left no erase-count spread to level");

    // Clear the enable with the spread over the delta, and the GC watermarks out of the way
    gc_low = 12'd0;
    gc_high = 12'd0;
    wear_delta = 16'(top_spread - 1);
    wear_enable = 1'b0;
    for (int i = 0; i < WEAR_SETTLE; i++) begin
      @(posedge clk);
      if (i > 10 && gc_need != '0) fail("gc_need raised with static wear leveling disabled");
    end
    enum_count = 0;
    enum_done  = 0;
    enum_die   = die;
    while (!enum_done) @(posedge clk);
    enum_die = -1;
    while (enum_return.size() != 0) @(posedge clk);
    quiesce();
    $display("wear: enable clear, delta %0d: gc_need low, %0d victims of die %0d in policy order",
             wear_delta, enum_count, die);

    // Set the enable and check which dies are due
    wear_enable = 1'b1;
    repeat (WEAR_SETTLE) @(posedge clk);
    for (int d = 0; d < NUM_DIES; d++)
    if (gc_need[d] != (wear_spread(d) > int'(wear_delta)))
      fail($sformatf("die %0d spread %0d, delta %0d, but gc_need is %0b", d, wear_spread(d),
                     wear_delta, gc_need[d]));

    // Take forced victims until the die is level
    while (gc_need[die]) begin
      if (rounds > BLOCKS) fail("static wear leveling does not converge");
      wear_answered = 0;
      wear_ask_die  = die;
      while (!wear_answered) @(posedge clk);
      wear_ask_die = -1;
      quiesce();
      repeat (WEAR_SETTLE) @(posedge clk);
      rounds++;
    end
    if (forced_victims == 0) fail("no cold block was forced");
    if (wear_spread(die) > int'(wear_delta))
      fail($sformatf("gc_need fell on die %0d with spread %0d over delta %0d", die, wear_spread(die),
                     wear_delta));
    $display("wear: enable set: %0d cold victims of die %0d in %0d requests, %0d refused for room, spread now %0d",
             forced_victims, die, rounds, wear_no_room, wear_spread(die));

    // Lower the delta so that the most-erased pool block is worn, and drain the pool with host pages
    begin
      int pool_max = -1;
      for (int b = 0; b < BLOCKS; b++)
      if (state[die][b] == M_ERASED && !is_reserve(die, b) && ecount[die][b] > pool_max)
        pool_max = ecount[die][b];
      if (pool_max - free_min(die) < 1) fail("no worn pool block to keep back");
      wear_delta = 16'(pool_max - free_min(die) - 1);
    end
    if (debug)
      for (int b = 0; b < BLOCKS; b++)
      if (state[die][b] == M_ERASED)
        $display("  free block %0d.%0d erases %0d reserve %0b", die, b, ecount[die][b], is_reserve(die, b));
    pool_check = 1;
    progress = cycle;
    directed_die = die;
    directed_ok = 0;
    directed_refused = 0;
    directed_stream = STREAM_HOST;
    while (directed_refused == 0) @(posedge clk);
    directed_stream = -1;
    pool_check = 0;
    repeat (10) @(posedge clk);
    if (pool_kept_back == 0) fail("the pool never kept a worn block back");
    $display("wear: pool rule at delta %0d: %0d blocks opened ahead of a worn one, %0d worn as the last",
             wear_delta, pool_kept_back, pool_worn_given);
    check_block_info();
  endtask

  // One allocation on the pacing die, checked against the model when it is answered
  task automatic pace_alloc(int stream);
    int answered = directed_ok + directed_refused;
    directed_die = pace_die;
    directed_stream = stream;
    while (directed_ok + directed_refused == answered) @(posedge clk);
    directed_stream = -1;
    repeat (4) @(posedge clk);
    while (pgw_req_q.size() != 0 || pgw_alloc_valid) @(posedge clk);
  endtask

  // Host pacing on the die with the most closed data, with a victim held in progress
  task automatic pace_test();
    int most = 0;
    int wait_cycles = 0;
    gc_high = 12'(BLOCKS + 1);
    quiesce();
    for (int d = 0; d < NUM_DIES; d++) begin
      int closed = 0;
      for (int b = 0; b < BLOCKS; b++) if (wear_candidate(d, b)) closed++;
      $display("pace: die %0d has %0d closed data blocks and %0d free", d, closed, pool_free(d));
      if (closed > 0 && pool_free(d) > most) begin
        most = pool_free(d);
        pace_die = d;
      end
    end
    if (pace_die < 0) begin
      fail("no die with closed data and free blocks for the pacing test");
      return;
    end
    gc_low = 12'(pool_free(pace_die) + 3);
    gc_enable = 1'b1;
    pace_check = 1;
    $display("pace: die %0d, %0d free blocks, GC_LOW %0d", pace_die, pool_free(pace_die), gc_low);

    // Without a victim in progress nothing is held, and the host page pair clears the count
    pace_alloc(STREAM_HOST);
    pace_pairs = 0;
    pace_ask = 1;
    while (!pace_victim && wait_cycles < 5000) begin
      @(posedge clk);
      wait_cycles++;
    end
    if (!pace_victim) begin
      fail("the pacing die got no victim");
      return;
    end

    // Alternate GC and host page pairs, so that the host waits for the deficit every round
    pace_alloc(STREAM_HOST);
    for (int step = 0; step < 24; step++) begin
      pace_alloc(STREAM_GC);
      pace_alloc(STREAM_HOST);
    end
    gc_enable = 1'b0;
    pace_alloc(STREAM_HOST);
    gc_enable = 1'b1;
    victim_due = cycle;
    while (pace_victim) @(posedge clk);
    repeat (50) @(posedge clk);
    pace_alloc(STREAM_HOST);
    pace_check = 0;
    $display("pace: %0d host page pairs held, %0d granted after the GC deficit was met", pace_held,
             pace_released);
    if (pace_held == 0) fail("no host page pair was held");
    if (pace_released == 0) fail("no host page pair followed the GC deficit");
    gc_enable = 1'b0;
    gc_low = 12'(GC_LOW);
    gc_high = 12'(GC_HIGH);
  endtask

  initial begin
    #1 rst_n = 1'b0;
    query_block = '0;
    pgw_pres_valid = 1'b0;
    pwr_pres_valid = 1'b0;
    vc_valid = 1'b0;
    model_reset();
    if ($test$plusargs("wear")) begin
      wear_level_test();
      $display("PASS");
      $finish;
    end
    if ($test$plusargs("pace")) begin
      do_reset();
      wait_ready();
      progress   = cycle;
      traffic_on = 1;
      // Leave most blocks free, so that the pacing die can still open blocks for both streams
      while (stats_alloc < PAGES_PER_EPOCH / 6) @(posedge clk);
      $display("pace: %0d pages of random traffic, %0d victims", stats_alloc, stats_victims);
      pace_test();
      $display("PASS");
      $finish;
    end
    for (int epoch = 0; epoch < EPOCHS; epoch++) begin
      do_reset();
      $display("epoch %0d: reset released, erasing", epoch);
      wait_ready();
      $display("epoch %0d: blk_ready at cycle %0d", epoch, cycle);
      progress   = cycle;
      traffic_on = 1;
      if (epoch == 1) begin
        repeat ($urandom_range(2000, 6000)) @(posedge clk);
        $display("epoch %0d: reset in mid-traffic", epoch);
        traffic_on = 0;
        do_reset();
        wait_ready();
        progress   = cycle;
        traffic_on = 1;
      end
      while (stats_alloc < PAGES_PER_EPOCH * (epoch + 1)) @(posedge clk);
      $display("epoch %0d: %0d pages, %0d refused, %0d erases, %0d bad, %0d victims, %0d retired",
               epoch, stats_alloc, stats_refused, stats_erase, stats_bad, stats_victims,
               stats_retired);
      if (epoch == EPOCHS - 1) directed_reserves();
    end
    $display("%0d last pages had their counts trail the program result", trailing);
    $display("PASS");
    $finish;
  end

endmodule
