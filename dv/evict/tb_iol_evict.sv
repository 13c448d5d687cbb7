// Evictor unit test

module tb_iol_evict;

  `include "iol_defs.vh"

  localparam int NUM_SETS = 64;
  localparam int SET_BITS = 6;
  localparam int WATCHDOG = 40000;
  localparam int FRAME_HIGH = 100;
  localparam int FRAME_BUDGET = 150;
  localparam int LINE_HIGH = 3000;
  localparam int LINE_BUDGET = 4000;

  // Slack for picks already decided when a condition changes
  localparam int PICK_SLACK = 64;
  localparam int DEMAND_SLACK = 8;
  localparam int DEMAND_LIMIT = 600;
  localparam int START_LIMIT = 600;
  localparam int FLUSH_LIMIT = 30000;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  // DUT ports
  logic [FRAME_ID_W:0] reg_frame_budget;
  logic [FRAME_ID_W:0] reg_frame_high;
  logic [FRAME_ID_W+LINE_W:0] reg_line_budget;
  logic [FRAME_ID_W+LINE_W:0] reg_line_high;
  logic [FRAME_ID_W:0] dir_dirty_frames;
  logic [FRAME_ID_W+LINE_W:0] dir_dirty_lines;
  logic dir_evc_demand_valid;
  logic [SET_W-1:0] dir_evc_demand_set;
  logic evc_dop_valid;
  logic evc_dop_ready;
  logic [DOP_W-1:0] evc_dop_code;
  logic [LFN_W-1:0] evc_dop_lfn;
  logic [WAY_W-1:0] evc_dop_way;
  logic [LINE_MASK_W-1:0] evc_dop_mask;
  logic [LINE_MASK_W-1:0] evc_dop_mask2;
  logic [DFLAG_W-1:0] evc_dop_flags;
  logic dir_evc_rsp_valid;
  logic [DRSP_W-1:0] dir_evc_rsp_code;
  logic [WAY_W-1:0] dir_evc_rsp_way;
  logic [LFN_W-1:0] dir_evc_rsp_lfn;
  logic [LINE_MASK_W-1:0] dir_evc_rsp_vmask;
  logic [LINE_MASK_W-1:0] dir_evc_rsp_dmask;
  logic [WFLAG_W-1:0] dir_evc_rsp_flags;
  logic evc_job_valid;
  logic pgw_evc_job_ready;
  logic [LFN_W-1:0] evc_job_lfn;
  logic [WAY_W-1:0] evc_job_way;
  logic [LINE_MASK_W-1:0] evc_job_vmask;
  logic evc_job_src_valid;
  logic [PFA_W-1:0] evc_job_src_pfa;
  logic evc_job_seq_valid;
  logic [SEQ_W-1:0] evc_job_seq;
  logic [DIE_W-1:0] evc_job_die;
  logic evc_job_poison;
  logic pgw_evc_done_valid;
  logic [LFN_W-1:0] pgw_evc_done_lfn;
  logic pgw_evc_done_ok;
  logic flush_req;
  logic evc_flush_ack;
  logic pwr_stop;

  iol_evict #(
      .NUM_SETS(NUM_SETS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .reg_frame_budget(reg_frame_budget),
      .reg_frame_high(reg_frame_high),
      .reg_line_budget(reg_line_budget),
      .reg_line_high(reg_line_high),
      .dir_dirty_frames(dir_dirty_frames),
      .dir_dirty_lines(dir_dirty_lines),
      .dir_evc_demand_valid(dir_evc_demand_valid),
      .dir_evc_demand_set(dir_evc_demand_set),
      .evc_dop_valid(evc_dop_valid),
      .evc_dop_ready(evc_dop_ready),
      .evc_dop_code(evc_dop_code),
      .evc_dop_lfn(evc_dop_lfn),
      .evc_dop_way(evc_dop_way),
      .evc_dop_mask(evc_dop_mask),
      .evc_dop_mask2(evc_dop_mask2),
      .evc_dop_flags(evc_dop_flags),
      .dir_evc_rsp_valid(dir_evc_rsp_valid),
      .dir_evc_rsp_code(dir_evc_rsp_code),
      .dir_evc_rsp_way(dir_evc_rsp_way),
      .dir_evc_rsp_lfn(dir_evc_rsp_lfn),
      .dir_evc_rsp_vmask(dir_evc_rsp_vmask),
      .dir_evc_rsp_dmask(dir_evc_rsp_dmask),
      .dir_evc_rsp_flags(dir_evc_rsp_flags),
      .evc_job_valid(evc_job_valid),
      .pgw_evc_job_ready(pgw_evc_job_ready),
      .evc_job_lfn(evc_job_lfn),
      .evc_job_way(evc_job_way),
      .evc_job_vmask(evc_job_vmask),
      .evc_job_src_valid(evc_job_src_valid),
      .evc_job_src_pfa(evc_job_src_pfa),
      .evc_job_seq_valid(evc_job_seq_valid),
      .evc_job_seq(evc_job_seq),
      .evc_job_die(evc_job_die),
      .evc_job_poison(evc_job_poison),
      .pgw_evc_done_valid(pgw_evc_done_valid),
      .pgw_evc_done_lfn(pgw_evc_done_lfn),
      .pgw_evc_done_ok(pgw_evc_done_ok),
      .flush_req(flush_req),
      .evc_flush_ack(evc_flush_ack),
      .pwr_stop(pwr_stop)
  );

  int errors = 0;
  int cycle = 0;
  int last_progress = 0;
  int checks = 0;

  function automatic void fail(input string what);
    errors++;
    $display("FAIL: %s (cycle %0d)", what, cycle);
    if (errors > 20) $fatal(1, "FAIL tb_iol_evict: too many errors");
  endfunction

  // Directory model: every way holds a frame; host writes make lines dirty
  typedef struct {
    int lfn;
    logic [63:0] vmask;
    logic [63:0] dmask;
    bit fillq;
    bit cleaning;
    bit redirty;
    int last_use;
    int write_gen;
    int covered_gen;
    int persisted_gen;
  } way_t;
  way_t ways[NUM_SETS][NUM_WAYS];
  int dirty_frames = 0;
  int dirty_lines = 0;
  int write_gen = 0;

  function automatic void set_dirty(int s, int w, logic [63:0] dmask);
    if (ways[s][w].dmask != 0) dirty_frames--;
    dirty_lines -= $countones(ways[s][w].dmask);
    ways[s][w].dmask = dmask;
    if (dmask != 0) dirty_frames++;
    dirty_lines += $countones(dmask);
  endfunction

  // Host write of a few lines, within the budgets
  int host_writes = 0;
  int fill_ends[$];
  int fill_set[$];
  int fill_way[$];
  function automatic void host_write(int s, int w, int lines);
    automatic logic [63:0] add = '0;
    automatic logic [63:0] next;
    for (int i = 0; i < lines; i++) add[$urandom_range(0, 63)] = 1;
    next = ways[s][w].dmask | add;
    if (ways[s][w].dmask == 0 && dirty_frames + 1 > FRAME_BUDGET) return;
    if (dirty_lines + $countones(next) - $countones(ways[s][w].dmask) > LINE_BUDGET) return;
    if (ways[s][w].fillq) return;
    set_dirty(s, w, next);
    ways[s][w].vmask |= add;
    write_gen++;
    ways[s][w].write_gen = write_gen;
    ways[s][w].last_use  = cycle;
    if (ways[s][w].cleaning) ways[s][w].redirty = 1;
    host_writes++;
    // Open a fill now and then; the frame cannot be cleaned until it closes
    if (!ways[s][w].cleaning && $urandom_range(0, 11) == 0) begin
      ways[s][w].fillq = 1;
      fill_ends.push_back(cycle + $urandom_range(100, 1500));
      fill_set.push_back(s);
      fill_way.push_back(w);
    end
  endfunction

  // Directory answers
  typedef struct {
    int due;
    logic [DRSP_W-1:0] code;
    int way;
    int lfn;
    logic [63:0] vmask;
    logic [63:0] dmask;
    bit poison;
  } rsp_t;
  rsp_t rsp_q[$];
  int rsp_last_due = 0;

  // Picks waiting for their job, jobs at the page writer
  typedef struct {
    int set;
    int way;
    int due;
  } job_t;
  bit picked[int];
  bit picked_poison[int];
  int n_poison_jobs = 0;
  job_t jobs_q[$];
  int n_picks = 0, n_scans = 0, n_absent = 0, n_declined = 0, n_refused = 0, n_jobs = 0, n_done = 0;
  int n_demands = 0, n_flushes = 0, n_redirty = 0;

  // Watermark and demand tracking
  int above_since = -1;
  int last_above = -100000;
  int last_pick = -100000;
  bit start_reported = 0;
  typedef struct {
    int set;
    int cycle;
    bit served;
  } demand_t;
  demand_t demands[$];
  bit in_flush = 0;
  bit trace = 0;
  int pwr_stop_cycle = -1;

  // Host traffic control
  int host_rate = 0;
  int host_lines = 4;
  int frame_target = 0;
  bit demand_on = 0;
  logic job_ready_hold = 0;

  function automatic int pick_way(int s, bit scan, output bit declined);
    automatic int best = -1;
    declined = 0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (ways[s][w].dmask == 0) continue;
      // Decline a scan on a frame still being cleaned, as the directory does, because
      // a frame written again during its cleaning stays dirty when the job ends
      if (ways[s][w].fillq || ways[s][w].cleaning) begin
        declined = 1;
        continue;
      end
      if (best < 0 || ways[s][w].last_use < ways[s][best].last_use) best = w;
    end
    if (!scan) declined = 0;
    return best;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && cycle - last_progress > WATCHDOG)
      $fatal(1, "FAIL tb_iol_evict: watchdog, no progress for %0d cycles", WATCHDOG);
    if (!rst_n) begin
      evc_dop_ready <= 0;
      dir_evc_rsp_valid <= 0;
      pgw_evc_job_ready <= 0;
      pgw_evc_done_valid <= 0;
      dir_evc_demand_valid <= 0;
      last_progress <= cycle;
    end else begin
      // Close fills
      for (int i = fill_ends.size() - 1; i >= 0; i--)
      if (fill_ends[i] <= cycle) begin
        ways[fill_set[i]][fill_way[i]].fillq = 0;
        fill_ends.delete(i);
        fill_set.delete(i);
        fill_way.delete(i);
      end

      // Host writes
      if (host_rate > 0 && $urandom_range(1, 100) <= host_rate) begin
        automatic int s = $urandom_range(0, NUM_SETS - 1);
        automatic int w = $urandom_range(0, NUM_WAYS - 1);
        if (ways[s][w].dmask != 0 || dirty_frames < frame_target)
          host_write(s, w, $urandom_range(1, host_lines));
      end

      // Watermarks as the evictor sees them
      dir_dirty_frames <= (FRAME_ID_W + 1)'(dirty_frames);
      dir_dirty_lines  <= (FRAME_ID_W + LINE_W + 1)'(dirty_lines);
      if (dirty_frames > FRAME_HIGH || dirty_lines > LINE_HIGH) begin
        if (above_since < 0) above_since = cycle;
        last_above = cycle;
      end else begin
        above_since = -1;
        start_reported = 0;
      end
      if (above_since >= 0 && pwr_stop_cycle < 0 && !start_reported &&
          cycle - above_since > START_LIMIT && last_pick < above_since) begin
        fail($sformatf(
             "dirty %0d frames, %0d lines for %0d cycles and no CLEAN_PICK",
             dirty_frames,
             dirty_lines,
             START_LIMIT
             ));
        start_reported = 1;
      end

      // Demand events for sets with a cleanable frame
      dir_evc_demand_valid <= 0;
      if (demand_on && pwr_stop_cycle < 0 && demands.size() < 2 && $urandom_range(
              0, 399
          ) == 0) begin
        automatic int s = $urandom_range(0, NUM_SETS - 1);
        automatic bit declined;
        if (pick_way(s, 0, declined) >= 0) begin
          dir_evc_demand_valid <= 1;
          dir_evc_demand_set   <= SET_W'(s);
          demands.push_back('{set: s, cycle: cycle + 1, served: 0});
          n_demands++;
        end
      end
      foreach (demands[i])
      if (cycle - demands[i].cycle > DEMAND_LIMIT) begin
        if (!demands[i].served)
          fail($sformatf("demand for set %0d not served in %0d cycles", demands[i].set, DEMAND_LIMIT
               ));
        demands.delete(i);
        break;
      end

      // Directory operations
      evc_dop_ready <= ($urandom_range(0, 3) != 0);
      if (evc_dop_valid && evc_dop_ready) begin
        automatic int   s = int'(evc_dop_lfn[SET_BITS-1:0]);
        automatic rsp_t rsp;
        automatic bit   declined = 0;
        automatic bit   scan = (evc_dop_code == DOP_FLUSH_SCAN);
        automatic bit   demanded = 0;
        checks++;
        if (evc_dop_code != DOP_CLEAN_PICK && evc_dop_code != DOP_FLUSH_SCAN)
          fail($sformatf("unexpected directory operation %0d", evc_dop_code));
        if (pwr_stop_cycle >= 0 && cycle > pwr_stop_cycle + 2)
          fail($sformatf("operation %0d for set %0d after pwr_stop", evc_dop_code, s));
        foreach (demands[i]) if (demands[i].set == s) demanded = 1;
        if (!scan) begin
          n_picks++;
          last_pick = cycle;
          if (!demanded) begin
            foreach (demands[i])
            if (!demands[i].served && cycle - demands[i].cycle > DEMAND_SLACK) begin
              fail($sformatf(
                   "CLEAN_PICK of set %0d while set %0d has waited %0d cycles on demand",
                   s,
                   demands[i].set,
                   cycle - demands[i].cycle
                   ));
              break;
            end
            if (!in_flush && cycle - last_above > PICK_SLACK)
              fail($sformatf(
                   {
                     "CLEAN_PICK of set %0d with %0d frames and %0d lines dirty, ",
                     "below the high marks"
                   },
                   s,
                   dirty_frames,
                   dirty_lines
                   ));
          end
        end else begin
          n_scans++;
          if (!in_flush) fail($sformatf("FLUSH_SCAN of set %0d without a flush request", s));
        end

        rsp.lfn = 0;
        rsp.way = 0;
        rsp.vmask = '0;
        rsp.dmask = '0;
        rsp.poison = 0;
        if ($urandom_range(0, 15) == 0) begin
          rsp.code = DRSP_REFUSED;
          n_refused++;
        end else begin
          automatic int w = pick_way(s, scan, declined);
          if (w >= 0) begin
            ways[s][w].cleaning = 1;
            ways[s][w].redirty = 0;
            ways[s][w].covered_gen = ways[s][w].write_gen;
            rsp.code = DRSP_DONE;
            rsp.way = w;
            rsp.lfn = ways[s][w].lfn;
            rsp.vmask = ways[s][w].vmask;
            rsp.dmask = ways[s][w].dmask;
            picked[s*NUM_WAYS+w] = 1;
            rsp.poison = ($urandom_range(0, 3) == 0);
            picked_poison[s*NUM_WAYS+w] = rsp.poison;
          end else if (declined) begin
            rsp.code = DRSP_DECLINED;
            n_declined++;
          end else begin
            rsp.code = DRSP_ABSENT;
            n_absent++;
          end
        end
        if (!scan && rsp.code != DRSP_REFUSED)
          foreach (demands[i]) if (demands[i].set == s) demands[i].served = 1;
        if (trace)
          $display(
              "%0d %s set %0d: code %0d way %0d",
              cycle,
              scan ? "scan" : "pick",
              s,
              rsp.code,
              rsp.way
          );
        rsp.due = (rsp_last_due > cycle ? rsp_last_due : cycle) + $urandom_range(2, 6);
        rsp_last_due = rsp.due;
        rsp_q.push_back(rsp);
      end
      dir_evc_rsp_valid <= 0;
      if (rsp_q.size() != 0 && rsp_q[0].due <= cycle) begin
        automatic rsp_t rsp = rsp_q.pop_front();
        dir_evc_rsp_valid <= 1;
        dir_evc_rsp_code <= rsp.code;
        dir_evc_rsp_way <= WAY_W'(rsp.way);
        dir_evc_rsp_lfn <= LFN_W'(rsp.lfn);
        dir_evc_rsp_vmask <= rsp.vmask;
        dir_evc_rsp_dmask <= rsp.dmask;
        dir_evc_rsp_flags <= (rsp.code == DRSP_DONE) ?
            (WFLAG_W'(1 << WFLAG_CLEANING) | (WFLAG_W'(rsp.poison) << WFLAG_POISON)) : '0;
      end

      // Page writer: take jobs, finish them later
      pgw_evc_job_ready <= !job_ready_hold && ($urandom_range(0, 3) != 0);
      if (evc_job_valid && pgw_evc_job_ready) begin
        automatic int s = int'(evc_job_lfn[SET_BITS-1:0]);
        automatic int w = int'(evc_job_way);
        checks++;
        n_jobs++;
        if (!picked.exists(s * NUM_WAYS + w))
          fail($sformatf(
               "job for LFN %h way %0d that was not picked, or picked twice", evc_job_lfn, w));
        else begin
          picked.delete(s * NUM_WAYS + w);
          if (evc_job_lfn != LFN_W'(ways[s][w].lfn))
            fail($sformatf("job LFN %h, picked %h", evc_job_lfn, ways[s][w].lfn));
          if (evc_job_vmask != ways[s][w].vmask && !ways[s][w].redirty)
            fail($sformatf(
                 "job LFN %h: vmask %h, picked %h", evc_job_lfn, evc_job_vmask, ways[s][w].vmask));
          if (evc_job_src_valid || evc_job_seq_valid)
            fail($sformatf("cleaning job LFN %h marked as a relocation", evc_job_lfn));
          if (evc_job_poison != picked_poison[s*NUM_WAYS+w])
            fail($sformatf(
                 "job LFN %h: poison flag %0d, way flag %0d",
                 evc_job_lfn,
                 evc_job_poison,
                 picked_poison[s*NUM_WAYS+w]
                 ));
          if (evc_job_poison) n_poison_jobs++;
        end
        jobs_q.push_back('{set: s, way: w, due: cycle + $urandom_range(50, 1200)});
      end
      pgw_evc_done_valid <= 0;
      foreach (jobs_q[i])
      if (jobs_q[i].due <= cycle) begin
        automatic int s = jobs_q[i].set;
        automatic int w = jobs_q[i].way;
        // CLEAN_DONE as the page writer would send it
        ways[s][w].cleaning = 0;
        ways[s][w].persisted_gen = ways[s][w].covered_gen;
        if (ways[s][w].redirty) n_redirty++;
        else set_dirty(s, w, '0);
        ways[s][w].redirty = 0;
        pgw_evc_done_valid <= 1;
        pgw_evc_done_lfn <= LFN_W'(ways[s][w].lfn);
        pgw_evc_done_ok <= 1;
        jobs_q.delete(i);
        n_done++;
        last_progress = cycle;
        break;
      end
    end
  end

  task automatic print_progress(string phase);
    $display("%0d %s: dirty %0d frames %0d lines, picks %0d, scans %0d, jobs %0d, done %0d", cycle,
             phase, dirty_frames, dirty_lines, n_picks, n_scans, n_jobs, n_done);
  endtask

  task automatic run(int cycles, string phase);
    for (int i = 0; i < cycles; i++) begin
      @(posedge clk);
      if (i % 5000 == 4999) print_progress(phase);
    end
  endtask

  // Run one flush handshake and check every frame dirty at the request
  task automatic flush(string name);
    int need[NUM_SETS][NUM_WAYS];
    int jobs_before[$];
    int start;
    int missing;
    $display("%0d flush: %s, %0d frames dirty", cycle, name, dirty_frames);
    for (int s = 0; s < NUM_SETS; s++)
      for (int w = 0; w < NUM_WAYS; w++)
        need[s][w] = ways[s][w].dmask != 0 ? ways[s][w].write_gen : 0;
    flush_req <= 1;
    in_flush = 1;
    n_flushes++;
    start = cycle;
    @(posedge clk);
    while (!evc_flush_ack) begin
      @(posedge clk);
      last_progress = cycle;
      if ((cycle - start) % 10000 == 0) print_progress("flush");
      if (cycle - start == FLUSH_LIMIT && host_rate != 0) begin
        // Report the starvation, then stop host writes so that the handshake can finish
        fail($sformatf(
             "flush_ack not raised %0d cycles after flush_req under steady host writes", FLUSH_LIMIT
             ));
        host_rate = 0;
      end
      if (cycle - start > 4 * FLUSH_LIMIT)
        $fatal(1, "FAIL tb_iol_evict: flush_ack never rose, even without host writes");
    end
    missing = 0;
    for (int s = 0; s < NUM_SETS; s++)
      for (int w = 0; w < NUM_WAYS; w++)
        if (need[s][w] != 0 && ways[s][w].persisted_gen < need[s][w]) begin
          if (missing < 4)
            fail($sformatf(
                 "flush_ack with set %0d way %0d (LFN %h) not cleaned since the request",
                 s,
                 w,
                 ways[s][w].lfn
                 ));
          missing++;
        end
    checks++;
    $display("%0d flush: acknowledged after %0d cycles, %0d frames missed", cycle, cycle - start,
             missing);
    repeat ($urandom_range(
        0, 50
    )) begin
      @(posedge clk);
      if (!evc_flush_ack) begin
        fail("flush_ack fell while flush_req was high");
        break;
      end
    end
    flush_req <= 0;
    start = cycle;
    @(posedge clk);
    while (evc_flush_ack) begin
      @(posedge clk);
      if (cycle - start > 100) begin
        fail("flush_ack still high 100 cycles after flush_req fell");
        break;
      end
    end
    in_flush = 0;
  endtask

  initial begin
    trace = $test$plusargs("trace");
    rst_n = 1'b0;
    flush_req = 0;
    pwr_stop = 0;
    dir_dirty_frames = '0;
    dir_dirty_lines = '0;
    reg_frame_budget = (FRAME_ID_W + 1)'(FRAME_BUDGET);
    reg_frame_high = (FRAME_ID_W + 1)'(FRAME_HIGH);
    reg_line_budget = (FRAME_ID_W + LINE_W + 1)'(LINE_BUDGET);
    reg_line_high = (FRAME_ID_W + LINE_W + 1)'(LINE_HIGH);
    for (int s = 0; s < NUM_SETS; s++)
    for (int w = 0; w < NUM_WAYS; w++) begin
      ways[s][w].lfn = ($urandom_range(0, 4095) << SET_BITS) | s;
      ways[s][w].vmask = {$urandom(), $urandom()};
      ways[s][w].dmask = '0;
      ways[s][w].fillq = 0;
      ways[s][w].cleaning = 0;
      ways[s][w].redirty = 0;
      ways[s][w].last_use = $urandom_range(0, 1000) - 1000;
      ways[s][w].write_gen = 0;
      ways[s][w].covered_gen = 0;
      ways[s][w].persisted_gen = 0;
    end
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (20) @(posedge clk);

    // Below both high marks nothing is picked
    $display("tb_iol_evict: dirty frames and lines below the high marks");
    host_rate = 30;
    host_lines = 4;
    frame_target = FRAME_HIGH - 10;
    run(8000, "below");
    if (n_picks != 0) $display("note: %0d picks below the high marks", n_picks);

    // Above the frame mark cleaning starts and holds the count near the mark
    $display("tb_iol_evict: dirty frames above FRAME_HIGH");
    frame_target = FRAME_BUDGET;
    run(20000, "frames");
    if (n_jobs == 0) fail("no job above the frame high mark");

    // Above the line mark with few frames
    $display("tb_iol_evict: dirty lines above LINE_HIGH");
    host_rate = 0;
    run(6000, "settle");
    host_rate = 60;
    host_lines = 64;
    frame_target = FRAME_HIGH - 40;
    run(15000, "lines");

    // Demands with the counts below the marks
    $display("tb_iol_evict: demands for single sets");
    host_lines = 3;
    host_rate = 20;
    frame_target = FRAME_HIGH - 20;
    run(4000, "settle");
    demand_on = 1;
    run(30000, "demand");

    // Persistence flush under traffic, with fills open and page writer stalls
    $display("tb_iol_evict: persistence flushes");
    demand_on = 0;
    frame_target = FRAME_BUDGET;
    host_lines = 8;
    run(3000, "before flush");
    flush("under traffic");
    host_rate = 30;
    run(2000, "after flush");
    host_rate = 0;
    job_ready_hold = 1;
    fork
      begin
        repeat (3000) @(posedge clk);
        job_ready_hold = 0;
      end
      flush("page writer stalled");
    join
    host_rate = 0;
    run(3000, "quiet");
    flush("quiet");

    // After pwr_stop nothing is picked
    $display("tb_iol_evict: pwr_stop with dirty frames above the marks");
    host_rate = 60;
    frame_target = FRAME_BUDGET;
    run(5000, "before stop");
    pwr_stop <= 1;
    pwr_stop_cycle = cycle;
    run(6000, "stopped");

    if (n_picks < 50 || n_jobs < 50 || n_demands < 5 || n_flushes < 3 || n_scans < NUM_SETS ||
        n_declined == 0 || n_refused == 0 || n_redirty == 0 || n_poison_jobs == 0)
      fail("a stimulus class was never exercised");
    $display("tb_iol_evict: %0d picks, %0d scans, %0d absent, %0d declined, %0d refused", n_picks,
             n_scans, n_absent, n_declined, n_refused);
    $display("tb_iol_evict: %0d jobs, %0d done, %0d redirtied", n_jobs, n_done, n_redirty);
    $display("tb_iol_evict: %0d demands, %0d flushes, %0d host writes", n_demands, n_flushes,
             host_writes);
    if (errors == 0) $display("PASS tb_iol_evict: %0d checks", checks);
    else $fatal(1, "FAIL tb_iol_evict: %0d errors", errors);
    $finish;
  end

endmodule
