// Checkpoint writer

module iol_power_ckpt (
    clk,
    rst_n,
    // region bases and rate
    reg_base_seq,
    reg_base_staging,
    reg_ckpt_rate,
    // operation
    ckpt_active,
    pwr_stop,
    ckpt_all_live,
    ckpt_round_first,
    seq_base,
    map_jrn_pos,
    map_jrn_written,
    // segment marks
    map_seg_valid,
    map_seg_index,
    // rounds
    ckpt_round_done,
    ckpt_commit_valid,
    ckpt_commit_round,
    ckpt_commit_pos,
    ckpt_open_valid,
    ckpt_open_pfa,
    ckpt_open_round,
    // mapping line reads
    ckpt_map_valid,
    map_ckpt_ready,
    ckpt_map_lfn,
    ckpt_map_tag,
    map_ckpt_rsp_valid,
    map_ckpt_rsp_tag,
    map_ckpt_rsp_line,
    // DRAM
    ckpt_dmq_valid,
    drm_ckpt_dmq_ready,
    ckpt_dmq_write,
    ckpt_dmq_addr,
    ckpt_dmq_len,
    ckpt_dmq_tag,
    ckpt_dmw_valid,
    drm_ckpt_dmw_ready,
    ckpt_dmw_data,
    ckpt_dmw_strb,
    ckpt_dmw_last,
    drm_ckpt_dmr_valid,
    drm_ckpt_dmr_data,
    drm_ckpt_dmr_tag,
    drm_ckpt_dmb_valid,
    // page pairs
    ckpt_alloc_valid,
    blk_ckpt_alloc_ready,
    ckpt_alloc_die,
    blk_ckpt_alloc_rsp_valid,
    blk_ckpt_alloc_rsp_ok,
    blk_ckpt_alloc_rsp_pfa,
    // system page engine
    ckpt_sys_valid,
    sys_ckpt_ready,
    ckpt_sys_pfa,
    ckpt_sys_job,
    ckpt_sys_abort,
    sys_ckpt_fetch_index,
    ckpt_sys_fetch_addr,
    ckpt_sys_fetch_zero,
    sys_ckpt_build_index,
    ckpt_sys_spare0,
    ckpt_sys_spare1,
    ckpt_sys_halves,
    sys_ckpt_streamed_valid,
    sys_ckpt_done_valid,
    sys_ckpt_done_job,
    sys_ckpt_done_pass
);

  parameter NUM_DIES = 16;
  parameter LOGICAL_FRAMES = 472446402;

  `include "iol_defs.vh"
  `include "iol_nand.vh"

  localparam BASE_W = DRAM_ADDR_W - 12;
  localparam MLINE_W = 2 * DATA_W;
  localparam SEG_LSB = 11;
  localparam SEG_W = LFN_W - SEG_LSB;
  localparam ROUND_W = 32;
  localparam POS_W = 64;
  localparam RATE_W = 16;
  localparam HALVES_W = 9;
  localparam STAGE_SLOT_W = 6;
  localparam [STAGE_SLOT_W-1:0] FIRST_STAGE_SLOT = 6'd48;
  localparam [HALVES_W-1:0] ALL_HALVES = 9'd256;

  // Segment state RAM: live, dirty and round parity of 16 segments a word
  localparam SEGMENTS = (LOGICAL_FRAMES + 2047) / 2048;
  localparam SEGS_PER_WORD = 16;
  localparam SEG_SLOT_W = 4;
  localparam STATE_W = 3;
  localparam ST_LIVE = 0;
  localparam ST_DIRTY = 1;
  localparam ST_PARITY = 2;
  localparam WORD_W = SEGS_PER_WORD * STATE_W;
  localparam WORDS = (SEGMENTS + SEGS_PER_WORD - 1) / SEGS_PER_WORD;
  localparam RAM_DEPTH = (WORDS > 1) ? WORDS : 2;
  localparam WORD_INDEX_W = $clog2(RAM_DEPTH);
  localparam [31:0] LAST_WORD_WIDE = WORDS - 1;
  localparam [WORD_INDEX_W-1:0] LAST_WORD = LAST_WORD_WIDE[WORD_INDEX_W-1:0];
  localparam LAST_WORD_SLOTS = SEGMENTS - (WORDS - 1) * SEGS_PER_WORD;

  // Staging jobs: two segment copies, the round commit record uses job 0 once both are free
  localparam JOBS = 2;
  localparam JS_W = 2;
  localparam [JS_W-1:0] JS_FREE = 2'd0;
  localparam [JS_W-1:0] JS_FILL = 2'd1;
  localparam [JS_W-1:0] JS_WANT = 2'd2;
  localparam [JS_W-1:0] JS_PROG = 2'd3;

  // Program steps
  localparam PS_W = 2;
  localparam [PS_W-1:0] PS_IDLE = 2'd0;
  localparam [PS_W-1:0] PS_ALLOC = 2'd1;
  localparam [PS_W-1:0] PS_ALLOC_WAIT = 2'd2;
  localparam [PS_W-1:0] PS_SEND = 2'd3;

  // Round steps
  localparam RS_W = 2;
  localparam [RS_W-1:0] RS_CLEAR = 2'd0;
  localparam [RS_W-1:0] RS_PASS = 2'd1;
  localparam [RS_W-1:0] RS_SETTLE = 2'd2;
  localparam [RS_W-1:0] RS_COMMIT = 2'd3;

  localparam [31:0] LAST_DIE_WIDE = NUM_DIES - 1;
  localparam [DIE_W-1:0] LAST_DIE = LAST_DIE_WIDE[DIE_W-1:0];

  input clk;
  input rst_n;

  input [BASE_W-1:0] reg_base_seq;
  input [BASE_W-1:0] reg_base_staging;
  input [RATE_W-1:0] reg_ckpt_rate;

  input ckpt_active;
  input pwr_stop;
  input ckpt_all_live;
  input [ROUND_W-1:0] ckpt_round_first;
  input [SEQ_W-1:0] seq_base;
  input [POS_W-1:0] map_jrn_pos;
  input [POS_W-1:0] map_jrn_written;

  input map_seg_valid;
  input [SEG_W-1:0] map_seg_index;

  output [ROUND_W-1:0] ckpt_round_done;
  output ckpt_commit_valid;
  output [ROUND_W-1:0] ckpt_commit_round;
  output [POS_W-1:0] ckpt_commit_pos;
  output ckpt_open_valid;
  output [PFA_W-1:0] ckpt_open_pfa;
  output [ROUND_W-1:0] ckpt_open_round;

  output ckpt_map_valid;
  input map_ckpt_ready;
  output [LFN_W-1:0] ckpt_map_lfn;
  output [TAG_W-1:0] ckpt_map_tag;
  input map_ckpt_rsp_valid;
  input [TAG_W-1:0] map_ckpt_rsp_tag;
  input [MLINE_W-1:0] map_ckpt_rsp_line;

  output ckpt_dmq_valid;
  input drm_ckpt_dmq_ready;
  output ckpt_dmq_write;
  output [DRAM_ADDR_W-1:0] ckpt_dmq_addr;
  output [DLEN_W-1:0] ckpt_dmq_len;
  output [TAG_W-1:0] ckpt_dmq_tag;
  output ckpt_dmw_valid;
  input drm_ckpt_dmw_ready;
  output [DATA_W-1:0] ckpt_dmw_data;
  output [STRB_W-1:0] ckpt_dmw_strb;
  output ckpt_dmw_last;
  input drm_ckpt_dmr_valid;
  input [DATA_W-1:0] drm_ckpt_dmr_data;
  input [TAG_W-1:0] drm_ckpt_dmr_tag;
  input drm_ckpt_dmb_valid;

  output ckpt_alloc_valid;
  input blk_ckpt_alloc_ready;
  output [DIE_W-1:0] ckpt_alloc_die;
  input blk_ckpt_alloc_rsp_valid;
  input blk_ckpt_alloc_rsp_ok;
  input [PFA_W-1:0] blk_ckpt_alloc_rsp_pfa;

  output ckpt_sys_valid;
  input sys_ckpt_ready;
  output [PFA_W-1:0] ckpt_sys_pfa;
  output ckpt_sys_job;
  output ckpt_sys_abort;
  input [FRAME_IDX_W-1:0] sys_ckpt_fetch_index;
  output [DRAM_ADDR_W-1:0] ckpt_sys_fetch_addr;
  output ckpt_sys_fetch_zero;
  input [FRAME_IDX_W-1:0] sys_ckpt_build_index;
  output [DATA_W-1:0] ckpt_sys_spare0;
  output [DATA_W-1:0] ckpt_sys_spare1;
  output [HALVES_W-1:0] ckpt_sys_halves;
  input sys_ckpt_streamed_valid;
  input sys_ckpt_done_valid;
  input sys_ckpt_done_job;
  input sys_ckpt_done_pass;

  integer job_index;
  integer slot_index;

  // Round state
  reg [RS_W-1:0] round_step_q;
  reg started_q;
  reg [ROUND_W-1:0] round_q;
  reg [ROUND_W-1:0] round_done_q;
  reg [POS_W-1:0] round_pos_q;
  reg all_live_q;
  reg copied_q;
  reg mark_seen_q;
  reg [WORD_INDEX_W-1:0] clear_word_q;
  reg [WORD_INDEX_W-1:0] visit_word_q;
  reg [SEG_SLOT_W-1:0] visit_slot_q;
  reg visit_wait_q;
  reg pass_end_q;

  // Staging jobs
  reg [JS_W-1:0] job_state_q[0:JOBS-1];
  reg [SEG_W-1:0] job_seg_q[0:JOBS-1];
  reg [RATE_W-1:0] rate_wait_q;

  // Copy start resources: the copy unit idle, a free job and the rate spent
  wire copy_busy;
  wire copy_done;
  wire job0_free = (job_state_q[0] == JS_FREE);
  wire job1_free = (job_state_q[1] == JS_FREE);
  wire start_job = job0_free ? 1'b0 : 1'b1;
  wire start_ok = ckpt_active && !pwr_stop && !copy_busy && (job0_free || job1_free) &&
      (rate_wait_q == {RATE_W{1'b0}});

  // Segment marks
  reg mark_valid_q;
  reg [SEG_W-1:0] mark_index_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_valid_q <= 1'b0;
    end else begin
      mark_valid_q <= map_seg_valid;
    end
  end

  always @(posedge clk) begin
    mark_index_q <= map_seg_index;
  end

  // Read stage: marks first, then the round visit
  wire clearing = (round_step_q == RS_CLEAR) && !started_q;
  wire r_mark = mark_valid_q && !clearing;
  // A pass reads nothing before every entry below J_k has its sequence table write answered
  wire pos_written = (map_jrn_written >= round_pos_q);
  wire visit_want = (round_step_q == RS_PASS) && !pass_end_q && !visit_wait_q && start_ok &&
      pos_written;
  wire r_visit = !r_mark && visit_want;
  wire [WORD_INDEX_W-1:0] mark_word = mark_index_q[WORD_INDEX_W+SEG_SLOT_W-1:SEG_SLOT_W];
  wire [WORD_INDEX_W-1:0] r_word = r_mark ? mark_word : visit_word_q;

  reg m_valid_q;
  reg m_mark_q;
  reg [WORD_INDEX_W-1:0] m_word_q;
  reg [SEG_SLOT_W-1:0] m_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_valid_q <= 1'b0;
      m_mark_q  <= 1'b0;
    end else begin
      m_valid_q <= r_mark || r_visit;
      m_mark_q  <= r_mark;
    end
  end

  always @(posedge clk) begin
    m_word_q <= r_word;
    m_slot_q <= r_mark ? mark_index_q[SEG_SLOT_W-1:0] : visit_slot_q;
  end

  // Modify stage, with the write of the previous cycle forwarded
  wire [WORD_W-1:0] ram_word;
  reg last_wr_valid_q;
  reg [WORD_INDEX_W-1:0] last_wr_word_q;
  reg [WORD_W-1:0] last_wr_data_q;

  wire [WORD_W-1:0] m_data = (last_wr_valid_q && (last_wr_word_q == m_word_q)) ? last_wr_data_q : ram_word;

  // Segments of the visited word that this round copies, from the visit slot on. Only the last
  // word can hold slots past the last segment.
  reg [SEGS_PER_WORD-1:0] need;

  always @(*) begin
    for (slot_index = 0; slot_index < SEGS_PER_WORD; slot_index = slot_index + 1) begin
      need[slot_index] = ((m_word_q != LAST_WORD) || (slot_index < LAST_WORD_SLOTS)) &&
          (slot_index[SEG_SLOT_W-1:0] >= m_slot_q) &&
          (all_live_q || (m_data[slot_index*STATE_W+ST_LIVE] &&
          (m_data[slot_index*STATE_W+ST_DIRTY] ||
          (m_data[slot_index*STATE_W+ST_PARITY] == round_q[0]))));
    end
  end

  reg [SEG_SLOT_W-1:0] need_pick;

  always @(*) begin
    need_pick = {SEG_SLOT_W{1'b0}};
    for (slot_index = SEGS_PER_WORD - 1; slot_index >= 0; slot_index = slot_index - 1) begin
      if (need[slot_index]) begin
        need_pick = slot_index[SEG_SLOT_W-1:0];
      end
    end
  end

  wire m_visit = m_valid_q && !m_mark_q;
  wire need_any = |need;
  wire copy_start = m_visit && need_any && start_ok;
  wire visit_last_slot = (need_pick == {SEG_SLOT_W{1'b1}});
  wire word_last = (m_word_q == LAST_WORD);

  // Written state: marks set live and dirty, a copy start clears dirty and takes the round parity
  reg [WORD_W-1:0] m_new;

  always @(*) begin
    m_new = m_data;
    if (m_mark_q) begin
      m_new[m_slot_q*STATE_W+ST_LIVE]  = 1'b1;
      m_new[m_slot_q*STATE_W+ST_DIRTY] = 1'b1;
    end else begin
      m_new[need_pick*STATE_W+ST_LIVE]   = 1'b1;
      m_new[need_pick*STATE_W+ST_DIRTY]  = 1'b0;
      m_new[need_pick*STATE_W+ST_PARITY] = round_q[0];
    end
  end

  wire m_write = m_valid_q && (m_mark_q || copy_start);
  wire ram_wr_en = clearing || m_write;
  wire [WORD_INDEX_W-1:0] ram_wr_addr = clearing ? clear_word_q : m_word_q;
  wire [WORD_W-1:0] ram_wr_data = clearing ? {WORD_W{1'b0}} : m_new;

  iol_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(WORD_W)
  ) u_state_ram (
      .clk(clk),
      .rd_en(r_mark || r_visit),
      .rd_addr(r_word),
      .rd_data(ram_word),
      .wr_en(ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_wr_valid_q <= 1'b0;
    end else begin
      last_wr_valid_q <= m_write;
    end
  end

  always @(posedge clk) begin
    last_wr_word_q <= m_word_q;
    last_wr_data_q <= m_new;
  end

  // Rounds: the commit record is the only request in flight while the round commits
  wire jobs_free = job0_free && job1_free;
  wire pass_settled = pass_end_q && jobs_free && !copy_busy;
  wire commit_sent;
  wire commit_result = sys_ckpt_done_valid && (round_step_q == RS_COMMIT) && commit_sent;
  wire commit_pass = commit_result && sys_ckpt_done_pass;
  reg commit_valid_q;
  reg [POS_W-1:0] commit_pos_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_step_q <= RS_CLEAR;
      started_q <= 1'b0;
      round_q <= {ROUND_W{1'b0}};
      round_done_q <= {ROUND_W{1'b0}};
      round_pos_q <= {POS_W{1'b0}};
      all_live_q <= 1'b0;
      copied_q <= 1'b0;
      mark_seen_q <= 1'b0;
      clear_word_q <= {WORD_INDEX_W{1'b0}};
      visit_word_q <= {WORD_INDEX_W{1'b0}};
      visit_slot_q <= {SEG_SLOT_W{1'b0}};
      visit_wait_q <= 1'b0;
      pass_end_q <= 1'b0;
      commit_valid_q <= 1'b0;
      commit_pos_q <= {POS_W{1'b0}};
    end else begin
      commit_valid_q <= 1'b0;
      if (mark_valid_q) begin
        mark_seen_q <= 1'b1;
      end
      if (r_visit) begin
        visit_wait_q <= 1'b1;
      end

      // Visit result
      if (m_visit) begin
        visit_wait_q <= 1'b0;
        if (copy_start) begin
          copied_q <= 1'b1;
          visit_slot_q <= need_pick + 1'b1;
          if (visit_last_slot) begin
            visit_word_q <= visit_word_q + 1'b1;
            pass_end_q   <= word_last;
          end
        end else if (need_any) begin
          visit_slot_q <= need_pick;
        end else begin
          visit_slot_q <= {SEG_SLOT_W{1'b0}};
          visit_word_q <= visit_word_q + 1'b1;
          pass_end_q   <= word_last;
        end
      end

      case (round_step_q)
        // Clear the state RAM after reset, then wait for the port to open
        RS_CLEAR: begin
          if (!started_q) begin
            clear_word_q <= clear_word_q + 1'b1;
            if (clear_word_q == LAST_WORD) begin
              started_q <= 1'b1;
            end
          end else if (ckpt_active && !pwr_stop) begin
            round_step_q <= RS_PASS;
            round_q <= (ckpt_round_first == {ROUND_W{1'b0}}) ? {{(ROUND_W - 1) {1'b0}}, 1'b1} :
                ckpt_round_first;
            round_pos_q <= map_jrn_pos;
            all_live_q <= ckpt_all_live;
            copied_q <= 1'b0;
            mark_seen_q <= 1'b0;
            visit_word_q <= {WORD_INDEX_W{1'b0}};
            visit_slot_q <= {SEG_SLOT_W{1'b0}};
            pass_end_q <= 1'b0;
          end
        end

        // Visit every segment once
        RS_PASS: begin
          if (pass_end_q) begin
            round_step_q <= RS_SETTLE;
            all_live_q   <= 1'b0;
          end
        end

        // Commit once every copy has passed, or start a pass after a mark when nothing was copied
        RS_SETTLE: begin
          if (pass_settled && copied_q) begin
            round_step_q <= RS_COMMIT;
          end else if (pass_settled && mark_seen_q && !pwr_stop) begin
            round_step_q <= RS_PASS;
            round_pos_q  <= map_jrn_pos;
            mark_seen_q  <= 1'b0;
            visit_word_q <= {WORD_INDEX_W{1'b0}};
            visit_slot_q <= {SEG_SLOT_W{1'b0}};
            pass_end_q   <= 1'b0;
          end
        end

        // Round commit record. The next round waits for an update since this one started, so
        // an idle mapping is not copied again and again.
        default: begin
          if (commit_pass) begin
            round_step_q <= RS_SETTLE;
            commit_pos_q <= round_pos_q;
            round_done_q <= round_q;
            round_q <= round_q + 1'b1;
            commit_valid_q <= 1'b1;
            copied_q <= 1'b0;
          end
        end
      endcase
    end
  end

  // Rate: a copy starts at most once per CKPT_RATE cycles
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_wait_q <= {RATE_W{1'b0}};
    end else if (copy_start) begin
      rate_wait_q <= (reg_ckpt_rate == {RATE_W{1'b0}}) ? {RATE_W{1'b0}} : reg_ckpt_rate - 1'b1;
    end else if (rate_wait_q != {RATE_W{1'b0}}) begin
      rate_wait_q <= rate_wait_q - 1'b1;
    end
  end

  // Segment copy into the job's staging slot
  reg fill_job_q;
  wire [SEG_W-1:0] start_segment = {
    {(SEG_W - WORD_INDEX_W - SEG_SLOT_W) {1'b0}}, m_word_q, need_pick
  };

  iol_power_ckpt_copy #(
      .LOGICAL_FRAMES(LOGICAL_FRAMES)
  ) u_copy (
      .clk(clk),
      .rst_n(rst_n),
      .reg_base_seq(reg_base_seq),
      .reg_base_staging(reg_base_staging),
      .copy_start(copy_start),
      .copy_segment(start_segment),
      .copy_slot(FIRST_STAGE_SLOT | {{(STAGE_SLOT_W - 1) {1'b0}}, start_job}),
      .copy_stop(pwr_stop),
      .copy_busy(copy_busy),
      .copy_done(copy_done),
      .cpy_map_valid(ckpt_map_valid),
      .map_cpy_ready(map_ckpt_ready),
      .cpy_map_lfn(ckpt_map_lfn),
      .cpy_map_tag(ckpt_map_tag),
      .map_cpy_rsp_valid(map_ckpt_rsp_valid),
      .map_cpy_rsp_tag(map_ckpt_rsp_tag),
      .map_cpy_rsp_line(map_ckpt_rsp_line),
      .cpy_dmq_valid(ckpt_dmq_valid),
      .drm_cpy_dmq_ready(drm_ckpt_dmq_ready),
      .cpy_dmq_write(ckpt_dmq_write),
      .cpy_dmq_addr(ckpt_dmq_addr),
      .cpy_dmq_len(ckpt_dmq_len),
      .cpy_dmq_tag(ckpt_dmq_tag),
      .cpy_dmw_valid(ckpt_dmw_valid),
      .drm_cpy_dmw_ready(drm_ckpt_dmw_ready),
      .cpy_dmw_data(ckpt_dmw_data),
      .cpy_dmw_strb(ckpt_dmw_strb),
      .cpy_dmw_last(ckpt_dmw_last),
      .drm_cpy_dmr_valid(drm_ckpt_dmr_valid),
      .drm_cpy_dmr_data(drm_ckpt_dmr_data),
      .drm_cpy_dmr_tag(drm_ckpt_dmr_tag),
      .drm_cpy_dmb_valid(drm_ckpt_dmb_valid)
  );

  // Program sequencer: one page pair at a time through allocation and the engine
  reg [PS_W-1:0] prog_step_q;
  reg prog_job_q;
  reg prog_commit_q;
  reg [PFA_W-1:0] prog_pfa_q;
  reg [SEQ_W-1:0] prog_seq_q;
  reg [SEG_W-1:0] prog_seg_q;
  reg seq_used_q;
  reg [SEQ_W-1:0] seq_last_q;
  reg [DIE_W-1:0] die_q;
  reg alloc_offered_q;
  reg sys_offered_q;
  reg commit_sent_q;

  wire job0_want = (job_state_q[0] == JS_WANT);
  wire job1_want = (job_state_q[1] == JS_WANT);
  wire commit_want = (round_step_q == RS_COMMIT) && !commit_sent_q && jobs_free;
  wire prog_pick = (prog_step_q == PS_IDLE) && !pwr_stop && (job0_want || job1_want || commit_want);
  wire pick_job = !job0_want && job1_want;

  assign ckpt_alloc_valid = (prog_step_q == PS_ALLOC) && (!pwr_stop || alloc_offered_q);
  assign ckpt_alloc_die = die_q;
  assign ckpt_sys_valid = (prog_step_q == PS_SEND) && (!pwr_stop || sys_offered_q);
  assign ckpt_sys_pfa = prog_pfa_q;
  assign ckpt_sys_job = prog_job_q;
  assign ckpt_sys_abort = pwr_stop;
  assign commit_sent = commit_sent_q;

  wire alloc_take = ckpt_alloc_valid && blk_ckpt_alloc_ready;
  wire sys_take = ckpt_sys_valid && sys_ckpt_ready;
  wire [SEQ_W-1:0] seq_next = seq_last_q + 1'b1;
  wire [SEQ_W-1:0] sys_seq = (seq_used_q && (seq_next > seq_base)) ? seq_next : seq_base;
  wire alloc_ok = blk_ckpt_alloc_rsp_valid && blk_ckpt_alloc_rsp_ok && (prog_step_q == PS_ALLOC_WAIT);
  reg streamed_wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prog_step_q <= PS_IDLE;
      prog_job_q <= 1'b0;
      prog_commit_q <= 1'b0;
      seq_used_q <= 1'b0;
      seq_last_q <= {SEQ_W{1'b0}};
      die_q <= {DIE_W{1'b0}};
      alloc_offered_q <= 1'b0;
      sys_offered_q <= 1'b0;
      commit_sent_q <= 1'b0;
      streamed_wait_q <= 1'b0;
    end else begin
      alloc_offered_q <= ckpt_alloc_valid && !blk_ckpt_alloc_ready;
      sys_offered_q   <= ckpt_sys_valid && !sys_ckpt_ready;
      if (commit_valid_q) begin
        commit_sent_q <= 1'b0;
      end
      if (sys_ckpt_streamed_valid) begin
        streamed_wait_q <= 1'b0;
      end
      case (prog_step_q)
        PS_IDLE: begin
          if (prog_pick && !streamed_wait_q) begin
            prog_step_q <= PS_ALLOC;
            prog_commit_q <= !(job0_want || job1_want);
            prog_job_q <= (job0_want || job1_want) ? pick_job : 1'b0;
            if (!(job0_want || job1_want)) begin
              commit_sent_q <= 1'b1;
            end
          end
        end
        PS_ALLOC: begin
          if (alloc_take) begin
            prog_step_q <= PS_ALLOC_WAIT;
          end else if (pwr_stop && !alloc_offered_q) begin
            prog_step_q <= PS_IDLE;
          end
        end
        PS_ALLOC_WAIT: begin
          if (blk_ckpt_alloc_rsp_valid) begin
            die_q <= (die_q == LAST_DIE) ? {DIE_W{1'b0}} : die_q + 1'b1;
            prog_step_q <= blk_ckpt_alloc_rsp_ok ? PS_SEND : PS_ALLOC;
            if (blk_ckpt_alloc_rsp_ok) begin
              seq_used_q <= 1'b1;
              seq_last_q <= sys_seq;
            end
          end
        end
        default: begin
          if (sys_take) begin
            prog_step_q <= PS_IDLE;
            streamed_wait_q <= 1'b1;
          end else if (pwr_stop && !sys_offered_q) begin
            prog_step_q <= PS_IDLE;
          end
        end
      endcase
      // A failed commit record is sent again
      if (commit_result && !sys_ckpt_done_pass) begin
        commit_sent_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (alloc_ok) begin
      prog_pfa_q <= blk_ckpt_alloc_rsp_pfa;
      prog_seq_q <= sys_seq;
      prog_seg_q <= job_seg_q[prog_job_q];
    end
  end

  // Jobs: filled, waiting for their program, programming; a failed program is sent again
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (job_index = 0; job_index < JOBS; job_index = job_index + 1) begin
        job_state_q[job_index] <= JS_FREE;
      end
      fill_job_q <= 1'b0;
    end else begin
      if (copy_start) begin
        job_state_q[start_job] <= JS_FILL;
        fill_job_q <= start_job;
      end
      if (copy_done) begin
        job_state_q[fill_job_q] <= JS_WANT;
      end
      if ((prog_step_q == PS_IDLE) && prog_pick && !streamed_wait_q && (job0_want || job1_want)) begin
        job_state_q[pick_job] <= JS_PROG;
      end
      if ((prog_step_q == PS_ALLOC) && pwr_stop && !alloc_offered_q && !prog_commit_q) begin
        job_state_q[prog_job_q] <= JS_WANT;
      end
      if (sys_ckpt_done_valid && !commit_result) begin
        job_state_q[sys_ckpt_done_job] <= sys_ckpt_done_pass ? JS_FREE : JS_WANT;
      end
    end
  end

  always @(posedge clk) begin
    if (copy_start) begin
      job_seg_q[start_job] <= start_segment;
    end
  end

  // Frame fields of the request held by the engine
  wire [DRAM_ADDR_W-1:0] stage_base = {reg_base_staging, 12'd0};
  wire [STAGE_SLOT_W-1:0] fetch_slot = FIRST_STAGE_SLOT | {{(STAGE_SLOT_W - 1) {1'b0}}, prog_job_q};

  assign ckpt_sys_fetch_addr = stage_base +
      {{(DRAM_ADDR_W - STAGE_SLOT_W - 15) {1'b0}}, fetch_slot, sys_ckpt_fetch_index, 12'd0};
  assign ckpt_sys_fetch_zero = prog_commit_q;
  assign ckpt_sys_halves = ALL_HALVES;

  wire [31:0] spare_lfn = prog_commit_q ? 32'hFFFF_FFFF : {{(32 - SEG_W) {1'b0}}, prog_seg_q};
  wire [63:0] spare_round = {{(64 - ROUND_W) {1'b0}}, round_q};

  assign ckpt_sys_spare0 = {88'd0, spare_round, PTYPE_SEGMENT, prog_seq_q, spare_lfn};
  assign ckpt_sys_spare1 = {64'd0, round_pos_q, 128'd0};

  // Block openings for retention, and the round results
  assign ckpt_open_valid = alloc_ok && (blk_ckpt_alloc_rsp_pfa[PFA_BLK_LSB-1:PFA_PAGE_LSB] == {PAGE_W{1'b0}});
  assign ckpt_open_pfa = blk_ckpt_alloc_rsp_pfa;
  assign ckpt_open_round = round_q;
  assign ckpt_round_done = round_done_q;
  assign ckpt_commit_valid = commit_valid_q;
  assign ckpt_commit_round = round_done_q;
  assign ckpt_commit_pos = commit_pos_q;

  wire unused_inputs = ^{sys_ckpt_build_index, mark_index_q};

endmodule
