// Frame directory unit test

module tb_iol_dir;

  parameter int NUM_SETS = 4;
  parameter int MISS_ENTRIES = 4;
  parameter int CYCLES = 200000;

  `include "iol_defs.vh"

  localparam int SET_BITS = $clog2(NUM_SETS);
  localparam int TAG_BITS = LFN_W - SET_BITS;
  localparam int NUM_BG = 5;
  localparam int PORT_HST = 5;
  localparam int NUM_PORTS = 6;
  localparam int LATENCY = 3;
  localparam int AGE_LIMIT = 16;
  localparam int DEMAND_HOLD = 32;
  localparam logic [5:0] BUSY_FLAGS = 6'b011111;
  localparam int ACTIVE_SETS = (NUM_SETS < 8) ? NUM_SETS : 8;
  localparam int MISS_CNT_W = $clog2(MISS_ENTRIES + 1);

  // Ports
  logic clk;
  logic rst_n;

  logic hst_dop_valid;
  logic hst_dop_ready;
  logic hst_dop_write;
  logic [LFN_W-1:0] hst_dop_lfn;
  logic [LINE_W-1:0] hst_dop_line;
  logic [TAG_W-1:0] hst_dop_tag;
  logic [BYTE_MASK_W-1:0] hst_dop_bmask;
  logic dir_hst_rsp_valid;
  logic [DRSP_W-1:0] dir_hst_rsp_code;
  logic [TAG_W-1:0] dir_hst_rsp_tag;

  logic [NUM_BG-1:0] bg_valid;
  logic [NUM_BG-1:0] bg_ready;
  logic [DOP_W-1:0] bg_code[NUM_BG];
  logic [LFN_W-1:0] bg_lfn[NUM_BG];
  logic [WAY_W-1:0] bg_way[NUM_BG];
  logic [LINE_MASK_W-1:0] bg_mask[NUM_BG];
  logic [LINE_MASK_W-1:0] bg_mask2[NUM_BG];
  logic [DFLAG_W-1:0] bg_flags[NUM_BG];
  logic [NUM_BG-1:0] rsp_valid;
  logic [DRSP_W-1:0] rsp_code[NUM_BG];
  logic [WAY_W-1:0] rsp_way[NUM_BG];
  logic [LFN_W-1:0] rsp_lfn[NUM_BG];
  logic [LINE_MASK_W-1:0] rsp_vmask[NUM_BG];
  logic [LINE_MASK_W-1:0] rsp_dmask[NUM_BG];
  logic [WFLAG_W-1:0] rsp_flags[NUM_BG];

  logic dir_mis_valid;
  logic [MEV_W-1:0] dir_mis_code;
  logic [LFN_W-1:0] dir_mis_lfn;
  logic [WAY_W-1:0] dir_mis_way;
  logic [LINE_W-1:0] dir_mis_line;
  logic [TAG_W-1:0] dir_mis_tag;
  logic [BYTE_MASK_W-1:0] dir_mis_bmask;
  logic mis_dir_space;
  logic mis_dir_credit;

  logic dir_drd_valid;
  logic drm_drd_ready;
  logic [FRAME_ID_W-1:0] dir_drd_frame;
  logic [LINE_W-1:0] dir_drd_line;
  logic [RTAG_W-1:0] dir_drd_tag;
  logic dir_drd_poison;
  logic dir_dwr_valid;
  logic drm_dwr_ready;
  logic [FRAME_ID_W-1:0] dir_dwr_frame;
  logic [LINE_W-1:0] dir_dwr_line;
  logic [WTAG_W-1:0] dir_dwr_tag;
  logic dir_dwr_poison;

  logic dir_evc_demand_valid;
  logic [SET_W-1:0] dir_evc_demand_set;

  logic [FRAME_ID_W:0] reg_frame_budget;
  logic [FRAME_ID_W+LINE_W:0] reg_line_budget;
  logic [FRAME_ID_W:0] dir_dirty_frames;
  logic [FRAME_ID_W+LINE_W:0] dir_dirty_lines;

  iol_dir #(
      .NUM_SETS(NUM_SETS),
      .MISS_ENTRIES(MISS_ENTRIES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .hst_dop_valid(hst_dop_valid),
      .hst_dop_ready(hst_dop_ready),
      .hst_dop_write(hst_dop_write),
      .hst_dop_lfn(hst_dop_lfn),
      .hst_dop_line(hst_dop_line),
      .hst_dop_tag(hst_dop_tag),
      .hst_dop_bmask(hst_dop_bmask),
      .dir_hst_rsp_valid(dir_hst_rsp_valid),
      .dir_hst_rsp_code(dir_hst_rsp_code),
      .dir_hst_rsp_tag(dir_hst_rsp_tag),
      .mis_dop_valid(bg_valid[0]),
      .mis_dop_ready(bg_ready[0]),
      .mis_dop_code(bg_code[0]),
      .mis_dop_lfn(bg_lfn[0]),
      .mis_dop_way(bg_way[0]),
      .mis_dop_mask(bg_mask[0]),
      .mis_dop_mask2(bg_mask2[0]),
      .mis_dop_flags(bg_flags[0]),
      .dir_mis_rsp_valid(rsp_valid[0]),
      .dir_mis_rsp_code(rsp_code[0]),
      .dir_mis_rsp_way(rsp_way[0]),
      .dir_mis_rsp_lfn(rsp_lfn[0]),
      .dir_mis_rsp_vmask(rsp_vmask[0]),
      .dir_mis_rsp_dmask(rsp_dmask[0]),
      .dir_mis_rsp_flags(rsp_flags[0]),
      .evc_dop_valid(bg_valid[1]),
      .evc_dop_ready(bg_ready[1]),
      .evc_dop_code(bg_code[1]),
      .evc_dop_lfn(bg_lfn[1]),
      .evc_dop_way(bg_way[1]),
      .evc_dop_mask(bg_mask[1]),
      .evc_dop_mask2(bg_mask2[1]),
      .evc_dop_flags(bg_flags[1]),
      .dir_evc_rsp_valid(rsp_valid[1]),
      .dir_evc_rsp_code(rsp_code[1]),
      .dir_evc_rsp_way(rsp_way[1]),
      .dir_evc_rsp_lfn(rsp_lfn[1]),
      .dir_evc_rsp_vmask(rsp_vmask[1]),
      .dir_evc_rsp_dmask(rsp_dmask[1]),
      .dir_evc_rsp_flags(rsp_flags[1]),
      .pgw_dop_valid(bg_valid[2]),
      .pgw_dop_ready(bg_ready[2]),
      .pgw_dop_code(bg_code[2]),
      .pgw_dop_lfn(bg_lfn[2]),
      .pgw_dop_way(bg_way[2]),
      .pgw_dop_mask(bg_mask[2]),
      .pgw_dop_mask2(bg_mask2[2]),
      .pgw_dop_flags(bg_flags[2]),
      .dir_pgw_rsp_valid(rsp_valid[2]),
      .dir_pgw_rsp_code(rsp_code[2]),
      .dir_pgw_rsp_way(rsp_way[2]),
      .dir_pgw_rsp_lfn(rsp_lfn[2]),
      .dir_pgw_rsp_vmask(rsp_vmask[2]),
      .dir_pgw_rsp_dmask(rsp_dmask[2]),
      .dir_pgw_rsp_flags(rsp_flags[2]),
      .gc_dop_valid(bg_valid[3]),
      .gc_dop_ready(bg_ready[3]),
      .gc_dop_code(bg_code[3]),
      .gc_dop_lfn(bg_lfn[3]),
      .gc_dop_way(bg_way[3]),
      .gc_dop_mask(bg_mask[3]),
      .gc_dop_mask2(bg_mask2[3]),
      .gc_dop_flags(bg_flags[3]),
      .dir_gc_rsp_valid(rsp_valid[3]),
      .dir_gc_rsp_code(rsp_code[3]),
      .dir_gc_rsp_way(rsp_way[3]),
      .dir_gc_rsp_lfn(rsp_lfn[3]),
      .dir_gc_rsp_vmask(rsp_vmask[3]),
      .dir_gc_rsp_dmask(rsp_dmask[3]),
      .dir_gc_rsp_flags(rsp_flags[3]),
      .pwr_dop_valid(bg_valid[4]),
      .pwr_dop_ready(bg_ready[4]),
      .pwr_dop_code(bg_code[4]),
      .pwr_dop_lfn(bg_lfn[4]),
      .pwr_dop_way(bg_way[4]),
      .pwr_dop_mask(bg_mask[4]),
      .pwr_dop_mask2(bg_mask2[4]),
      .pwr_dop_flags(bg_flags[4]),
      .dir_pwr_rsp_valid(rsp_valid[4]),
      .dir_pwr_rsp_code(rsp_code[4]),
      .dir_pwr_rsp_way(rsp_way[4]),
      .dir_pwr_rsp_lfn(rsp_lfn[4]),
      .dir_pwr_rsp_vmask(rsp_vmask[4]),
      .dir_pwr_rsp_dmask(rsp_dmask[4]),
      .dir_pwr_rsp_flags(rsp_flags[4]),
      .dir_mis_valid(dir_mis_valid),
      .dir_mis_code(dir_mis_code),
      .dir_mis_lfn(dir_mis_lfn),
      .dir_mis_way(dir_mis_way),
      .dir_mis_line(dir_mis_line),
      .dir_mis_tag(dir_mis_tag),
      .dir_mis_bmask(dir_mis_bmask),
      .mis_dir_space(mis_dir_space),
      .mis_dir_credit(mis_dir_credit),
      .dir_drd_valid(dir_drd_valid),
      .drm_drd_ready(drm_drd_ready),
      .dir_drd_frame(dir_drd_frame),
      .dir_drd_line(dir_drd_line),
      .dir_drd_tag(dir_drd_tag),
      .dir_drd_poison(dir_drd_poison),
      .dir_dwr_valid(dir_dwr_valid),
      .drm_dwr_ready(drm_dwr_ready),
      .dir_dwr_frame(dir_dwr_frame),
      .dir_dwr_line(dir_dwr_line),
      .dir_dwr_tag(dir_dwr_tag),
      .dir_dwr_poison(dir_dwr_poison),
      .dir_evc_demand_valid(dir_evc_demand_valid),
      .dir_evc_demand_set(dir_evc_demand_set),
      .reg_frame_budget(reg_frame_budget),
      .reg_line_budget(reg_line_budget),
      .dir_dirty_frames(dir_dirty_frames),
      .dir_dirty_lines(dir_dirty_lines)
  );

  // Operation and expected result records
  typedef struct {
    int                     port;
    logic [DOP_W-1:0]       code;
    logic [LFN_W-1:0]       lfn;
    logic [LINE_W-1:0]      line;
    logic [TAG_W-1:0]       tag;
    logic [LINE_MASK_W-1:0] mask;
    logic [LINE_MASK_W-1:0] mask2;
    logic [DFLAG_W-1:0]     flags;
    logic [WAY_W-1:0]       way;
    longint                 not_before;
  } op_t;

  typedef struct {
    longint                 due;
    int                     port;
    logic [DOP_W-1:0]       op_code;
    logic [DRSP_W-1:0]      code;
    logic [TAG_W-1:0]       tag;
    logic [WAY_W-1:0]       way;
    logic [LFN_W-1:0]       lfn;
    logic [LINE_MASK_W-1:0] vmask;
    logic [LINE_MASK_W-1:0] dmask;
    logic [WFLAG_W-1:0]     wflags;
    bit                     drd;
    bit                     dwr;
    logic [FRAME_ID_W-1:0]  frame;
    logic [LINE_W-1:0]      line;
    bit                     poison;
    bit                     event_valid;
    logic [MEV_W-1:0]       event_code;
    logic [LFN_W-1:0]       event_lfn;
    logic [WAY_W-1:0]       event_way;
    logic [BYTE_MASK_W-1:0] event_bmask;
    bit                     demand;
    int                     set;
    int                     frames;
    int                     lines;
  } expect_t;

  // Reference directory state
  typedef struct {
    bit                     present;
    logic [TAG_BITS-1:0]    tag;
    logic [5:0]             flags;
    logic [LINE_MASK_W-1:0] vmask;
    logic [LINE_MASK_W-1:0] dmask;
  } way_t;

  way_t           m_way              [         NUM_SETS] [NUM_WAYS];
  logic    [14:0] m_plru             [         NUM_SETS];
  int             m_credits;
  int             m_frames;
  int             m_lines;
  // Lines the operation just ahead may add beyond its true change, which a write's line budget
  // check counts, because the design counts that operation's change a stage later
  int             line_slack_ahead;
  int             line_slack_next;
  int             line_slack_prev;

  // Bench state
  longint         cycle;
  int             seed;
  int             errors;
  expect_t        expect_q           [                $];
  op_t            port_q             [        NUM_PORTS] [       $];
  op_t            current            [        NUM_PORTS];
  bit             driving            [        NUM_PORTS];
  longint         credit_due         [                $];
  longint         last_demand_cycle;
  int             last_demand_set;
  int             wait_hosts         [           NUM_BG];
  longint         last_take_cycle;
  longint         reset_at           [                $];
  int             reset_left;
  int             host_pause;
  int             tags_per_set;
  int             host_rate;
  int             ready_pct;
  int             ops_done;
  int             resets_done;
  int             reload_tag;
  bit             lines_check;
  bit             lines_check_next;
  bit             frames_check;
  int             lines_expected_next;
  bit             trace;
  int             lines_expected;
  int             frames_expected;
  int             seen_redirty_close;
  int             seen_partial_pin;
  int             run_cycles;
  bit             reset_seen;

  // Miss stand-in: open entries by frame index
  bit             entry_open         [NUM_SETS*NUM_WAYS];
  logic    [63:0] entry_partial      [NUM_SETS*NUM_WAYS];
  logic    [63:0] entry_invalid      [NUM_SETS*NUM_WAYS];
  bit             pinned             [NUM_SETS*NUM_WAYS];

  // Coverage tallies
  int             seen_rsp           [               16] [       8];
  int             seen_event         [                8];
  int             seen_demand;
  int             seen_bypass;
  int             seen_budget_refuse;

  // Report a mismatch
  task automatic fail(input string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
    if (errors >= 10) $fatal(1, "FAIL: tb_iol_dir: too many errors");
  endtask

  function automatic int set_of(input logic [LFN_W-1:0] lfn);
    return int'(lfn) % NUM_SETS;
  endfunction

  function automatic logic [TAG_BITS-1:0] tag_of(input logic [LFN_W-1:0] lfn);
    return lfn[LFN_W-1:SET_BITS];
  endfunction

  function automatic int popcount(input logic [63:0] bits);
    int count = 0;
    for (int i = 0; i < 64; i++) count += bits[i];
    return count;
  endfunction

  // Pseudo-LRU: a node bit of 1 sends the victim search right
  function automatic logic [14:0] plru_touch(input logic [14:0] plru, input int way);
    for (int level = 0; level < 4; level++) begin
      int node = (1 << level) - 1 + (way >> (4 - level));
      plru[node] = !((way >> (3 - level)) & 1);
    end
    return plru;
  endfunction

  function automatic int plru_victim(input logic [14:0] plru, input logic [15:0] candidates);
    int group = 0;
    for (int level = 0; level < 4; level++) begin
      int span = 16 >> level;
      int base = group * span;
      int node = (1 << level) - 1 + group;
      bit left_any = 0;
      bit right_any = 0;
      for (int i = 0; i < span / 2; i++) begin
        left_any |= candidates[base+i];
        right_any |= candidates[base+span/2+i];
      end
      group = 2 * group + (plru[node] ? int'(right_any) : int'(!left_any));
    end
    return group;
  endfunction

  // Ways a new frame may take: empty ones first, then clean idle ones
  function automatic logic [15:0] spare_ways(input int set);
    logic [15:0] empty = '0;
    logic [15:0] spare = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      empty[w] = !m_way[set][w].present;
      spare[w] = !m_way[set][w].present ||
          (m_way[set][w].dmask == 0 && (m_way[set][w].flags & BUSY_FLAGS) == 0);
    end
    return (empty != 0) ? empty : spare;
  endfunction

  function automatic int find_way(input int set, input logic [TAG_BITS-1:0] tag);
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (m_way[set][w].present && m_way[set][w].tag == tag) return w;
    end
    return -1;
  endfunction

  // Fill in the report fields from a way
  function automatic void report(inout expect_t e, input int set, input int way);
    e.way = way[WAY_W-1:0];
    e.lfn = {m_way[set][way].tag, set[SET_BITS-1:0]};
    e.vmask = m_way[set][way].vmask;
    e.dmask = m_way[set][way].dmask;
    e.wflags = {1'b0, m_way[set][way].flags};
  endfunction

  function automatic logic [FRAME_ID_W-1:0] frame_of(input int set, input int way);
    return FRAME_ID_W'(set * NUM_WAYS + way);
  endfunction

  // Apply one operation to the reference state
  function automatic expect_t model(input op_t op, input bit drd_ok, input bit dwr_ok,
                                    input bit space_ok);
    expect_t e;
    int set = set_of(op.lfn);
    logic [TAG_BITS-1:0] tag = tag_of(op.lfn);
    int hit = find_way(set, tag);
    e = '{default: 0};
    e.port = op.port;
    e.op_code = op.code;
    e.tag = op.tag;
    e.code = DRSP_REFUSED;
    e.way = op.way;
    e.lfn = op.lfn;
    e.set = set;
    e.line = op.line;
    e.event_lfn = op.lfn;

    if (op.port != PORT_HST && (op.code == DOP_HREAD || op.code == DOP_HWRITE)) begin
      op.code = DOP_W'(15);
    end

    case (op.code)
      DOP_HREAD: begin
        bit line_valid = (hit >= 0) && m_way[set][hit].vmask[op.line];
        logic [15:0] spare = spare_ways(set);
        if (line_valid) begin
          if (drd_ok) begin
            e.code = DRSP_HIT;
            e.drd = 1;
            e.frame = frame_of(set, hit);
            e.poison = m_way[set][hit].flags[WFLAG_POISON];
            m_plru[set] = plru_touch(m_plru[set], hit);
          end
        end else if (hit >= 0 && m_way[set][hit].flags[WFLAG_FILLQ]) begin
          if (space_ok) begin
            e.code = DRSP_MISS;
            e.event_valid = 1;
            e.event_code = MEV_READ_WAIT;
            e.event_way = hit;
            m_plru[set] = plru_touch(m_plru[set], hit);
          end
        end else if (!space_ok) begin
          e.code = DRSP_REFUSED;
        end else if (m_credits == 0 || (hit < 0 && spare == 0)) begin
          // Goes around with no free entry, or with no way to take in a full set
          e.code = DRSP_AROUND;
          e.event_valid = 1;
          e.event_code = MEV_READ_AROUND;
          e.event_way = 0;
          e.demand = (hit < 0) && (spare == 0);
        end else begin
          int way = hit;
          if (way < 0) begin
            way = plru_victim(m_plru[set], spare);
            m_way[set][way] = '{present: 1, tag: tag, flags: 0, vmask: 0, dmask: 0};
          end
          m_way[set][way].flags[WFLAG_FILLQ] = 1;
          e.code = DRSP_MISS;
          e.event_valid = 1;
          e.event_code = MEV_READ_NEW;
          e.event_way = way;
          m_credits--;
          m_plru[set] = plru_touch(m_plru[set], way);
        end
      end

      DOP_HWRITE: begin
        bit full = &op.mask;
        bit line_valid = (hit >= 0) && m_way[set][hit].vmask[op.line];
        bit line_dirty = (hit >= 0) && m_way[set][hit].dmask[op.line];
        bit frame_dirty = (hit >= 0) && (m_way[set][hit].dmask != 0);
        bit fillq = (hit >= 0) && m_way[set][hit].flags[WFLAG_FILLQ];
        bit filling = (hit >= 0) && m_way[set][hit].flags[WFLAG_FILLING];
        bit partial_new = !full && !line_valid;
        logic [15:0] spare = spare_ways(set);
        bit budget_refuse = (!line_dirty && m_lines + line_slack_ahead >= int'(reg_line_budget)) ||
            (!frame_dirty && m_frames >= int'(reg_frame_budget));
        e.demand = (hit < 0) && (spare == 0);
        if ((filling && !line_valid) || e.demand || !dwr_ok || (partial_new && !space_ok) ||
            (partial_new && !fillq && m_credits == 0) || budget_refuse) begin
          e.code = DRSP_REFUSED;
          if (budget_refuse) seen_budget_refuse++;
        end else begin
          int way = hit;
          if (way < 0) begin
            way = plru_victim(m_plru[set], spare);
            m_way[set][way] = '{present: 1, tag: tag, flags: 0, vmask: 0, dmask: 0};
          end
          e.dwr = 1;
          e.frame = frame_of(set, way);
          e.poison = (hit >= 0) && m_way[set][hit].flags[WFLAG_POISON];
          m_way[set][way].dmask[op.line] = 1;
          if (partial_new) begin
            e.code = DRSP_MISS;
            e.event_valid = 1;
            e.event_way = way;
            e.event_bmask = op.mask;
            if (fillq) begin
              e.event_code = MEV_PART_MERGE;
            end else begin
              e.event_code = MEV_PART_NEW;
              m_credits--;
            end
            m_way[set][way].flags[WFLAG_FILLQ] = 1;
          end else begin
            e.code = DRSP_HIT;
            m_way[set][way].vmask[op.line] = 1;
            if (m_way[set][way].flags[WFLAG_CLEANING]) begin
              m_way[set][way].flags[WFLAG_REDIRTY] = 1;
            end
          end
          m_lines += int'(!line_dirty);
          m_frames += int'(!frame_dirty);
          m_plru[set] = plru_touch(m_plru[set], way);
        end
      end

      DOP_FILL_COMMIT: begin
        m_way[set][op.way].flags[WFLAG_FILLING] = 1;
        e.code = DRSP_DONE;
        report(e, set, op.way);
      end

      DOP_FILL_CLOSE: begin
        logic [63:0] old_dirty = m_way[set][op.way].dmask;
        m_way[set][op.way].vmask |= op.mask | op.mask2;
        m_way[set][op.way].dmask |= op.mask2;
        m_way[set][op.way].flags[WFLAG_FILLQ]   = 0;
        m_way[set][op.way].flags[WFLAG_FILLING] = 0;
        if (m_way[set][op.way].flags[WFLAG_CLEANING] && op.mask2 != 0) begin
          m_way[set][op.way].flags[WFLAG_REDIRTY] = 1;
          seen_redirty_close++;
        end
        if (op.flags[DFLAG_POISON]) m_way[set][op.way].flags[WFLAG_POISON] = 1;
        m_lines += popcount(op.mask2 & ~old_dirty);
        line_slack_next = popcount(op.mask2 & old_dirty);
        m_frames += int'(old_dirty == 0 && op.mask2 != 0);
        e.code = DRSP_DONE;
        report(e, set, op.way);
      end

      DOP_CLEAN_PICK, DOP_FLUSH_SCAN: begin
        logic [15:0] cleanable = '0;
        bit stuck = 0;
        for (int w = 0; w < NUM_WAYS; w++) begin
          bit dirty = m_way[set][w].present && m_way[set][w].dmask != 0;
          bit busy = (m_way[set][w].flags & BUSY_FLAGS) != 0;
          cleanable[w] = dirty && !busy;
          stuck |= dirty && busy;
        end
        if (cleanable != 0) begin
          int way = plru_victim(m_plru[set], cleanable);
          m_way[set][way].flags[WFLAG_CLEANING] = 1;
          m_way[set][way].flags[WFLAG_REDIRTY] = 0;
          e.code = DRSP_DONE;
          report(e, set, way);
        end else if (op.code == DOP_FLUSH_SCAN && stuck) begin
          e.code = DRSP_DECLINED;
        end else begin
          e.code = DRSP_ABSENT;
        end
      end

      DOP_CLEAN_START: begin
        if (hit < 0 || m_way[set][hit].dmask == 0) begin
          e.code = DRSP_ABSENT;
        end else if ((m_way[set][hit].flags & BUSY_FLAGS) != 0) begin
          e.code = DRSP_REFUSED;
        end else begin
          m_way[set][hit].flags[WFLAG_CLEANING] = 1;
          m_way[set][hit].flags[WFLAG_REDIRTY] = 0;
          e.code = DRSP_DONE;
          report(e, set, hit);
        end
      end

      DOP_CLEAN_DONE: begin
        way_t w = m_way[set][op.way];
        bit   keep = w.flags[WFLAG_REDIRTY] || op.flags[DFLAG_KEEP_DIRTY];
        w.flags[WFLAG_CLEANING] = 0;
        w.flags[WFLAG_REDIRTY]  = 0;
        if (!keep) begin
          logic [63:0] cleaned = w.dmask & w.vmask;
          m_lines -= popcount(cleaned);
          line_slack_next = popcount(cleaned);
          m_frames -= int'(w.dmask != 0 && (w.dmask & ~w.vmask) == 0);
          w.dmask = w.dmask & ~w.vmask;
        end
        m_way[set][op.way] = w;
        e.code = DRSP_DONE;
        report(e, set, op.way);
      end

      DOP_PROBE: begin
        if (hit < 0) begin
          e.code = DRSP_ABSENT;
        end else begin
          way_t w = m_way[set][hit];
          if (op.flags[DFLAG_PIN] && w.dmask == 0 && (w.flags & BUSY_FLAGS) == 0) begin
            m_way[set][hit].flags[WFLAG_PINNED] = 1;
            if (!(&w.vmask)) seen_partial_pin++;
          end
          e.code = DRSP_DONE;
          report(e, set, hit);
        end
      end

      DOP_UNPIN: begin
        m_way[set][op.way].flags[WFLAG_PINNED] = 0;
        e.code = DRSP_DONE;
        report(e, set, op.way);
      end

      DOP_RELOAD: begin
        logic [63:0] old_dirty = m_way[set][op.way].dmask;
        m_way[set][op.way] = '{
            present: 1,
            tag: tag,
            flags: 0,
            vmask: op.mask | op.mask2,
            dmask: op.mask2
        };
        m_way[set][op.way].flags[WFLAG_POISON] = op.flags[DFLAG_POISON];
        m_lines += popcount(op.mask2) - popcount(old_dirty);
        line_slack_next = popcount(old_dirty);
        m_frames += int'(op.mask2 != 0) - int'(old_dirty != 0);
        e.code = DRSP_DONE;
        report(e, set, op.way);
      end

      default: e.code = DRSP_REFUSED;
    endcase

    e.event_way = e.event_valid ? e.event_way : '0;
    e.frames = m_frames;
    e.lines = m_lines;
    return e;
  endfunction

  // Clear the reference state as reset does
  task automatic model_reset();
    for (int s = 0; s < NUM_SETS; s++) begin
      m_plru[s] = '0;
      for (int w = 0; w < NUM_WAYS; w++) begin
        m_way[s][w] = '{present: 0, tag: '0, flags: '0, vmask: '0, dmask: '0};
      end
    end
    m_credits = MISS_ENTRIES;
    m_frames  = 0;
    m_lines   = 0;
  endtask

  // Compare the outputs of one cycle with the oldest due result
  task automatic check_outputs();
    expect_t e;
    bit due = (expect_q.size() != 0) && (expect_q[0].due == cycle);
    if (frames_check && int'(dir_dirty_frames) != frames_expected) begin
      fail($sformatf("dirty frames %0d, expected %0d", dir_dirty_frames, frames_expected));
    end
    if (lines_check && int'(dir_dirty_lines) != lines_expected) begin
      fail($sformatf("dirty lines %0d, expected %0d", dir_dirty_lines, lines_expected));
    end
    frames_check = 0;
    lines_check = lines_check_next;
    lines_expected = lines_expected_next;
    lines_check_next = 0;
    if (expect_q.size() != 0 && expect_q[0].due < cycle) begin
      fail($sformatf("result of port %0d op %0d overdue", expect_q[0].port, expect_q[0].op_code));
      void'(expect_q.pop_front());
    end
    if (!due) begin
      if (dir_hst_rsp_valid || rsp_valid != 0 || dir_drd_valid || dir_dwr_valid ||
          dir_mis_valid || dir_evc_demand_valid) begin
        fail("output valid with no operation due");
      end
      return;
    end
    e = expect_q.pop_front();
    seen_rsp[e.op_code][e.code]++;

    // Response on the right port only
    if (e.port == PORT_HST) begin
      if (!dir_hst_rsp_valid || rsp_valid != 0) fail("host response missing");
      else if (dir_hst_rsp_code != e.code || dir_hst_rsp_tag != e.tag) begin
        fail($sformatf(
             "host op %0d tag %h: code %0d, expected %0d (tag %h)",
             e.op_code,
             e.tag,
             dir_hst_rsp_code,
             e.code,
             dir_hst_rsp_tag
             ));
      end
    end else begin
      if (dir_hst_rsp_valid || rsp_valid != (NUM_BG'(1) << e.port)) begin
        fail($sformatf("port %0d response missing (valid %b)", e.port, rsp_valid));
      end else if (rsp_code[e.port] != e.code || rsp_way[e.port] != e.way ||
                   rsp_lfn[e.port] != e.lfn || rsp_vmask[e.port] != e.vmask ||
                   rsp_dmask[e.port] != e.dmask || rsp_flags[e.port] != e.wflags) begin
        fail($sformatf(
             "port %0d op %0d: code %0d way %0d lfn %h v %h d %h f %b, expected %0d %0d %h %h %h %b",
             e.port,
             e.op_code,
             rsp_code[e.port],
             rsp_way[e.port],
             rsp_lfn[e.port],
             rsp_vmask[e.port],
             rsp_dmask[e.port],
             rsp_flags[e.port],
             e.code,
             e.way,
             e.lfn,
             e.vmask,
             e.dmask,
             e.wflags
             ));
      end
    end

    // DRAM requests
    if (dir_drd_valid != e.drd || dir_dwr_valid != e.dwr) begin
      fail($sformatf(
           "DRAM request drd %b dwr %b, expected %b %b", dir_drd_valid, dir_dwr_valid, e.drd, e.dwr
           ));
    end
    if (e.drd && (dir_drd_frame != e.frame || dir_drd_line != e.line ||
                  dir_drd_tag != e.tag[RTAG_W-1:0] || dir_drd_poison != e.poison)) begin
      fail($sformatf(
           "DRAM read frame %h line %0d tag %h poison %b, expected %h %0d %h %b",
           dir_drd_frame,
           dir_drd_line,
           dir_drd_tag,
           dir_drd_poison,
           e.frame,
           e.line,
           e.tag[RTAG_W-1:0],
           e.poison
           ));
    end
    if (e.dwr && (dir_dwr_frame != e.frame || dir_dwr_line != e.line ||
                  dir_dwr_tag != e.tag[WTAG_W-1:0] || dir_dwr_poison != e.poison)) begin
      fail($sformatf(
           "DRAM write frame %h line %0d tag %h poison %b, expected %h %0d %h %b",
           dir_dwr_frame,
           dir_dwr_line,
           dir_dwr_tag,
           dir_dwr_poison,
           e.frame,
           e.line,
           e.tag[WTAG_W-1:0],
           e.poison
           ));
    end

    // Miss event
    if (dir_mis_valid != e.event_valid) begin
      fail($sformatf("miss event %b, expected %b", dir_mis_valid, e.event_valid));
    end else if (e.event_valid) begin
      seen_event[e.event_code]++;
      if (dir_mis_code != e.event_code || dir_mis_lfn != e.event_lfn ||
          dir_mis_way != e.event_way || dir_mis_line != e.line || dir_mis_tag != e.tag ||
          dir_mis_bmask != e.event_bmask) begin
        fail($sformatf(
             "miss event code %0d lfn %h way %0d line %0d, expected %0d %h %0d %0d",
             dir_mis_code,
             dir_mis_lfn,
             dir_mis_way,
             dir_mis_line,
             e.event_code,
             e.event_lfn,
             e.event_way,
             e.line
             ));
      end
    end

    // Demand, spaced per set
    if (dir_evc_demand_valid) begin
      if (!e.demand || dir_evc_demand_set != SET_W'(e.set)) fail("unexpected demand");
      if (last_demand_set == e.set && cycle - last_demand_cycle <= DEMAND_HOLD) begin
        fail($sformatf("demand for set %0d repeated within %0d cycles", e.set, DEMAND_HOLD));
      end
      last_demand_cycle = cycle;
      last_demand_set   = e.set;
      seen_demand++;
    end else if (e.demand) begin
      if (last_demand_set != e.set || cycle - last_demand_cycle > DEMAND_HOLD) begin
        fail($sformatf("demand for set %0d missing", e.set));
      end
    end

    // Dirty counts after this operation, which settle one cycle later
    lines_check_next = 1;
    lines_expected_next = e.lines;
    frames_check = 1;
    frames_expected = e.frames;

    // Stand-ins react to what they saw
    react(e);
  endtask

  // Queue a background operation
  task automatic push_op(input int port, input logic [DOP_W-1:0] code, input int set, input int way,
                         input logic [63:0] mask, input logic [63:0] mask2,
                         input logic [DFLAG_W-1:0] flags, input int delay);
    op_t op;
    op = '{default: 0};
    op.port = port;
    op.code = code;
    op.lfn = LFN_W'($urandom_range(7) * NUM_SETS + set);
    op.way = way[WAY_W-1:0];
    op.mask = mask;
    op.mask2 = mask2;
    op.flags = flags;
    op.not_before = cycle + delay;
    port_q[port].push_back(op);
  endtask

  // Some cleanings take long, so that fills and host writes land while they run
  function automatic int clean_delay();
    return ($urandom_range(3) == 0) ? $urandom_range(400) : $urandom_range(60);
  endfunction

  // Stand-ins for the miss handler, page writer and garbage collector
  task automatic react(input expect_t e);
    int index;
    if (e.event_valid && (e.event_code == MEV_READ_NEW || e.event_code == MEV_PART_NEW)) begin
      index = e.set * NUM_WAYS + e.event_way;
      entry_open[index] = 1;
      entry_partial[index] = '0;
      push_op(0, DOP_FILL_COMMIT, e.set, e.event_way, '0, '0, '0, $urandom_range(40));
    end
    if (e.event_valid && (e.event_code == MEV_PART_NEW || e.event_code == MEV_PART_MERGE)) begin
      index = e.set * NUM_WAYS + e.event_way;
      entry_partial[index][e.line] = 1;
    end
    if (e.port == 0 && e.op_code == DOP_FILL_COMMIT) begin
      index = e.set * NUM_WAYS + e.way;
      entry_invalid[index] = ~e.vmask;
      push_op(0, DOP_FILL_CLOSE, e.set, e.way, ~e.vmask, entry_partial[index], ($urandom_range(19
              ) == 0) ? DFLAG_W'(1 << DFLAG_POISON) : '0, $urandom_range(30));
    end
    if (e.port == 0 && e.op_code == DOP_FILL_CLOSE) begin
      index = e.set * NUM_WAYS + e.way;
      if (entry_open[index]) begin
        entry_open[index] = 0;
        credit_due.push_back(cycle + $urandom_range(1, 20));
        credit_due.sort();
      end
    end
    if (e.port == 1 && e.code == DRSP_DONE) begin
      push_op(2, DOP_CLEAN_DONE, e.set, e.way, '0, '0, ($urandom_range(9
              ) == 0) ? DFLAG_W'(1 << DFLAG_KEEP_DIRTY) : '0, clean_delay());
    end
    if (e.port == 3 && e.op_code == DOP_CLEAN_START && e.code == DRSP_DONE) begin
      push_op(3, DOP_CLEAN_DONE, e.set, e.way, '0, '0, '0, clean_delay());
    end
    if (e.port == 3 && e.op_code == DOP_PROBE && e.code == DRSP_DONE && e.wflags[WFLAG_PINNED]) begin
      index = e.set * NUM_WAYS + e.way;
      if (!pinned[index]) begin
        pinned[index] = 1;
        push_op(3, DOP_UNPIN, e.set, e.way, '0, '0, '0, $urandom_range(80));
      end
    end
    if (e.port == 3 && e.op_code == DOP_UNPIN) begin
      pinned[e.set*NUM_WAYS+e.way] = 0;
    end
  endtask

  // Traffic goes to a few sets spread over the whole index range
  function automatic int pick_set();
    return $urandom_range(ACTIVE_SETS - 1) * (NUM_SETS / ACTIVE_SETS);
  endfunction

  function automatic logic [LFN_W-1:0] pick_lfn();
    return LFN_W'($urandom_range(tags_per_set - 1) * NUM_SETS + pick_set());
  endfunction

  // Make up traffic of the requesters that start work on their own
  task automatic make_traffic();
    // Evictor
    if (port_q[1].size() < 2 && $urandom_range(99) < 6) begin
      push_op(1, ($urandom_range(3) == 0) ? DOP_FLUSH_SCAN : DOP_CLEAN_PICK, pick_set(), 0, '0, '0,
              '0, 0);
    end
    // Garbage collector
    if (port_q[3].size() < 2 && $urandom_range(99) < 4) begin
      op_t op;
      op = '{default: 0};
      op.port = 3;
      op.code = ($urandom_range(2) == 0) ? DOP_CLEAN_START : DOP_PROBE;
      op.lfn = pick_lfn();
      op.way = WAY_W'($urandom);
      op.flags = $urandom_range(1) ? DFLAG_W'(1 << DFLAG_PIN) : '0;
      op.not_before = cycle;
      port_q[3].push_back(op);
    end
    // Power-loss unit reloads empty ways, and now and then an unknown code
    if (port_q[4].size() == 0 && $urandom_range(999) < 3) begin
      int set = pick_set();
      int way = $urandom_range(NUM_WAYS - 1);
      if (!m_way[set][way].present) begin
        logic [63:0] valid = {$urandom, $urandom};
        logic [63:0] dirty = {$urandom, $urandom} & valid;
        op_t op;
        op = '{default: 0};
        op.port = 4;
        op.code = DOP_RELOAD;
        reload_tag++;
        op.lfn = LFN_W'((reload_tag + 40) * NUM_SETS + set);
        op.way = WAY_W'(way);
        op.mask = valid;
        op.mask2 = dirty;
        op.flags = ($urandom_range(4) == 0) ? DFLAG_W'(1 << DFLAG_POISON) : '0;
        op.not_before = cycle;
        port_q[4].push_back(op);
      end
    end
    if (port_q[4].size() == 0 && $urandom_range(999) < 2) begin
      push_op(4, ($urandom_range(1) == 0) ? DOP_W'(11 + $urandom_range(4)) : DOP_HREAD, pick_set(),
              $urandom_range(15), '0, '0, '0, 0);
    end
  endtask

  // Make up a host line operation
  function automatic op_t host_op();
    op_t op;
    op = '{default: 0};
    op.port = PORT_HST;
    op.lfn = pick_lfn();
    op.line = LINE_W'(($urandom_range(3) == 0) ? $urandom_range(63) : 56 + $urandom_range(7));
    if ($urandom_range(99) < 45) begin
      op.code = DOP_HWRITE;
      op.tag  = {2'b10, 6'($urandom)};
      case ($urandom_range(
          3
      ))
        0: op.mask = {$urandom, $urandom};
        1: op.mask = {64{1'b1}} ^ (64'b1 << $urandom_range(63));
        default: op.mask = {64{1'b1}};
      endcase
    end else begin
      op.code = DOP_HREAD;
      op.tag  = {1'b0, 7'($urandom)};
      op.mask = {$urandom, $urandom};
    end
    return op;
  endfunction

  // Queue a directed host operation on one frame of set 0
  task automatic host_directed(input bit write, input int tag_index, input int line,
                               input logic [63:0] mask);
    op_t op;
    op = '{default: 0};
    op.port = PORT_HST;
    op.code = write ? DOP_HWRITE : DOP_HREAD;
    op.lfn = LFN_W'(tag_index * NUM_SETS);
    op.line = LINE_W'(line);
    op.tag = write ? {2'b10, 6'(port_q[PORT_HST].size())} : {1'b0, 7'(port_q[PORT_HST].size())};
    op.mask = mask;
    port_q[PORT_HST].push_back(op);
  endtask

  // Back-to-back operations on one set from the first cycle after reset, so that every
  // forwarding path is used: a miss, reads behind it one, two and three cycles later, a
  // write and a partial write to the new frame, then a second frame of the same set.
  task automatic directed();
    host_directed(0, 1, 0, '0);
    host_directed(0, 1, 0, '0);
    host_directed(0, 1, 1, '0);
    host_directed(1, 1, 2, '1);
    host_directed(1, 1, 3, 64'h00ff);
    host_directed(0, 1, 2, '0);
    host_directed(1, 1, 2, 64'hff00);
    host_directed(0, 2, 0, '0);
    host_directed(1, 2, 5, '1);
    host_directed(1, 3, 6, '1);
    host_directed(0, 3, 6, '0);
    for (int i = 0; i < 20; i++) host_directed(i % 2, 4 + i, i % 8, (i % 4 == 1) ? 64'h0f : '1);
    $display("cycle %0d: directed operations queued", cycle);
  endtask

  // Drive one requester's port from its current operation
  task automatic drive_port(input int port, input bit valid, input op_t op);
    if (port == PORT_HST) begin
      hst_dop_valid <= valid;
      hst_dop_write <= (op.code == DOP_HWRITE);
      hst_dop_lfn   <= op.lfn;
      hst_dop_line  <= op.line;
      hst_dop_tag   <= op.tag;
      hst_dop_bmask <= op.mask;
    end else begin
      bg_valid[port] <= valid;
      bg_code[port]  <= op.code;
      bg_lfn[port]   <= op.lfn;
      bg_way[port]   <= op.way;
      bg_mask[port]  <= op.mask;
      bg_mask2[port] <= op.mask2;
      bg_flags[port] <= op.flags;
    end
  endtask

  // Drop all traffic state at reset
  task automatic bench_reset();
    model_reset();
    expect_q.delete();
    credit_due.delete();
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_q[p].delete();
      driving[p] = 0;
    end
    for (int i = 0; i < NUM_SETS * NUM_WAYS; i++) begin
      entry_open[i] = 0;
      pinned[i] = 0;
    end
    for (int p = 0; p < NUM_BG; p++) wait_hosts[p] = 0;
    last_demand_cycle = -1000;
    last_demand_set = -1;
    lines_check = 0;
    lines_check_next = 0;
    frames_check = 0;
    line_slack_prev = 0;
  endtask

  // Clock
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Sample, check and drive on every edge
  always @(posedge clk) begin
    int takes;
    int taken_port;
    op_t op;
    expect_t e;
    cycle++;

    if (!rst_n) begin
      // Quiet while in reset
      if (hst_dop_ready || bg_ready != 0 || dir_hst_rsp_valid || rsp_valid != 0 ||
          dir_drd_valid || dir_dwr_valid || dir_mis_valid || dir_evc_demand_valid) begin
        fail("activity in reset");
      end
      // Drop the traffic once, so that requests stay put across the release
      if (!reset_seen) bench_reset();
      reset_seen = 1;
      reset_left--;
      if (reset_left == 0) begin
        rst_n <= 1'b1;
        reset_seen = 0;
        last_take_cycle = cycle;
        if (resets_done == 0) directed();
      end
    end else begin
      // Results of operations accepted three cycles ago
      check_outputs();

      // Credits returned this cycle count for operations taken this cycle
      if (mis_dir_credit) m_credits++;
      if (m_credits > MISS_ENTRIES) fail("bench returned too many credits");

      // Find the operation taken this cycle
      takes = 0;
      taken_port = -1;
      if (hst_dop_valid && hst_dop_ready) begin
        takes++;
        taken_port = PORT_HST;
      end
      for (int p = 0; p < NUM_BG; p++) begin
        if (bg_valid[p] && bg_ready[p]) begin
          takes++;
          taken_port = p;
        end
      end
      if (takes > 1) fail("more than one operation taken");
      if (hst_dop_valid && hst_dop_ready && bg_ready != 0) fail("background ready beside host");

      // Age limit: no background port waits past 16 host operations
      for (int p = 0; p < NUM_BG; p++) begin
        if (!bg_valid[p] || bg_ready[p]) wait_hosts[p] = 0;
        else if (hst_dop_valid && hst_dop_ready) wait_hosts[p]++;
        if (wait_hosts[p] > AGE_LIMIT) fail($sformatf("port %0d waited past the age limit", p));
      end

      if (taken_port >= 0) begin
        op = current[taken_port];
        driving[taken_port] = 0;
        if (expect_q.size() != 0 && expect_q[$].set == set_of(op.lfn)) seen_bypass++;
        line_slack_ahead = (last_take_cycle == cycle - 1) ? line_slack_prev : 0;
        line_slack_next = 0;
        e = model(op, drm_drd_ready, drm_dwr_ready, mis_dir_space);
        line_slack_prev = line_slack_next;
        e.due = cycle + LATENCY;
        if (trace) begin
          $display("cycle %0d: port %0d op %0d lfn %h line %0d -> %0d", cycle, op.port, op.code,
                   op.lfn, op.line, e.code);
        end
        expect_q.push_back(e);
        last_take_cycle = cycle;
        ops_done++;
      end

      if (cycle - last_take_cycle > 2000 + NUM_SETS)
        $fatal(1, "FAIL: tb_iol_dir: watchdog, no progress");

      // Plan a reset
      if (reset_at.size() != 0 && cycle >= reset_at[0]) begin
        void'(reset_at.pop_front());
        rst_n <= 1'b0;
        reset_left = $urandom_range(2, 5);
        resets_done++;
        $display("cycle %0d: reset in mid-traffic after %0d operations", cycle, ops_done);
      end
    end

    // Phase changes every few thousand cycles
    if (cycle % 4000 == 0) begin
      host_pause = 8;
      tags_per_set = ($urandom_range(2) == 0) ? 4 : (($urandom_range(1) == 0) ? 12 : 30);
      host_rate = $urandom_range(30, 100);
      ready_pct = ($urandom_range(2) == 0) ? 60 : 95;
      $display("cycle %0d: %0d operations, %0d frames per set, host rate %0d%%", cycle, ops_done,
               tags_per_set, host_rate);
    end
    if (host_pause == 4) begin
      // Change budgets only while no host operation is in flight
      reg_frame_budget <= ($urandom_range(2) == 0) ? 16'(ACTIVE_SETS * 4) : 16'(NUM_SETS * 16);
      reg_line_budget  <= ($urandom_range(2) == 0) ? 22'(ACTIVE_SETS * 12) : 22'(NUM_SETS * 1024);
    end

    // Port conditions
    drm_drd_ready <= ($urandom_range(99) < ready_pct);
    drm_dwr_ready <= ($urandom_range(99) < ready_pct);
    mis_dir_space <= ($urandom_range(99) < ready_pct);

    // Credits come back one per cycle
    if (rst_n && credit_due.size() != 0 && credit_due[0] <= cycle) begin
      mis_dir_credit <= 1'b1;
      void'(credit_due.pop_front());
    end else begin
      mis_dir_credit <= 1'b0;
    end

    // Requesters
    make_traffic();
    if (host_pause > 0 && !driving[PORT_HST]) host_pause--;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!driving[p]) begin
        if (p == PORT_HST) begin
          if (port_q[p].size() != 0) begin
            // Directed operations go back to back
            current[p] = port_q[p].pop_front();
            driving[p] = 1;
          end else if (host_pause == 0 && $urandom_range(99) < host_rate) begin
            current[p] = host_op();
            driving[p] = 1;
          end
        end else if (port_q[p].size() != 0 && port_q[p][0].not_before <= cycle && $urandom_range(
                99
            ) < 70) begin
          current[p] = port_q[p].pop_front();
          driving[p] = 1;
        end
      end
      drive_port(p, driving[p], current[p]);
    end
  end

  // Run
  initial begin
    op_t idle;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = CYCLES;
    void'($urandom(seed));
    idle = '{default: 0};
    errors = 0;
    cycle = 0;
    ops_done = 0;
    resets_done = 0;
    tags_per_set = 12;
    host_rate = 70;
    ready_pct = 95;
    host_pause = 0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    reset_left = 3;
    hst_dop_valid = 0;
    bg_valid = '0;
    mis_dir_credit = 0;
    drm_drd_ready = 1;
    drm_dwr_ready = 1;
    mis_dir_space = 1;
    reg_frame_budget = 16'(NUM_SETS * 16);
    reg_line_budget = 22'(NUM_SETS * 1024);
    for (int p = 0; p < NUM_PORTS; p++) begin
      current[p] = idle;
      driving[p] = 0;
    end
    for (int i = 1; i <= 3; i++)
    reset_at.push_back(longint'(i) * run_cycles / 4 + $urandom_range(999));
    $display("tb_iol_dir: seed %0d, %0d sets, %0d miss entries, %0d cycles", seed, NUM_SETS,
             MISS_ENTRIES, run_cycles);

    repeat (run_cycles) @(posedge clk);
    #1;

    // Every kind of result must have happened
    $display("host read: hit %0d miss %0d around %0d refused %0d", seen_rsp[DOP_HREAD][DRSP_HIT],
             seen_rsp[DOP_HREAD][DRSP_MISS], seen_rsp[DOP_HREAD][DRSP_AROUND],
             seen_rsp[DOP_HREAD][DRSP_REFUSED]);
    $display("host write: hit %0d miss %0d refused %0d (budget %0d)",
             seen_rsp[DOP_HWRITE][DRSP_HIT], seen_rsp[DOP_HWRITE][DRSP_MISS],
             seen_rsp[DOP_HWRITE][DRSP_REFUSED], seen_budget_refuse);
    $display("clean pick done %0d absent %0d, flush scan declined %0d, clean start %0d/%0d",
             seen_rsp[DOP_CLEAN_PICK][DRSP_DONE], seen_rsp[DOP_CLEAN_PICK][DRSP_ABSENT],
             seen_rsp[DOP_FLUSH_SCAN][DRSP_DECLINED], seen_rsp[DOP_CLEAN_START][DRSP_DONE],
             seen_rsp[DOP_CLEAN_START][DRSP_REFUSED]);
    $display(
        "fills %0d (%0d redirty), probes %0d (%0d pins of partly valid ways), reloads %0d, demands %0d, same-set neighbours %0d, resets %0d",
        seen_rsp[DOP_FILL_CLOSE][DRSP_DONE], seen_redirty_close, seen_rsp[DOP_PROBE][DRSP_DONE], seen_partial_pin,
        seen_rsp[DOP_RELOAD][DRSP_DONE], seen_demand, seen_bypass, resets_done);
    if (seen_rsp[DOP_HREAD][DRSP_HIT] == 0 || seen_rsp[DOP_HREAD][DRSP_MISS] == 0 ||
        seen_rsp[DOP_HWRITE][DRSP_HIT] == 0 || seen_rsp[DOP_HWRITE][DRSP_MISS] == 0 ||
        seen_rsp[DOP_CLEAN_PICK][DRSP_DONE] == 0 || seen_rsp[DOP_FILL_CLOSE][DRSP_DONE] == 0 ||
        resets_done == 0) begin
      fail("basic result kinds never occurred");
    end
    if ((seen_rsp[DOP_HREAD][DRSP_AROUND] == 0 || seen_budget_refuse == 0 ||
        seen_rsp[DOP_CLEAN_PICK][DRSP_DONE] == 0 || seen_rsp[DOP_FILL_CLOSE][DRSP_DONE] == 0 ||
        seen_rsp[DOP_CLEAN_DONE][DRSP_DONE] == 0 || seen_demand == 0 || seen_redirty_close == 0 ||
        seen_event[MEV_PART_MERGE] == 0 || seen_event[MEV_READ_WAIT] == 0 ||
        seen_rsp[DOP_CLEAN_START][DRSP_DONE] == 0 || seen_rsp[DOP_UNPIN][DRSP_DONE] == 0 ||
        seen_partial_pin == 0 ||
        seen_rsp[DOP_FLUSH_SCAN][DRSP_DECLINED] == 0 || seen_rsp[DOP_RELOAD][DRSP_DONE] == 0)) begin
      fail("some result kinds never occurred");
    end
    if (errors != 0) $fatal(1, "FAIL: tb_iol_dir: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
