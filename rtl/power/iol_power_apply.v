// Recovery mapping rebuild

module iol_power_apply (
    clk,
    rst_n,
    reg_base_l2p,
    reg_base_p2l,
    reg_base_seq,
    map_ready,
    // data frames found by the scan
    scn_frame_valid,
    apl_frame_ready,
    scn_frame_lfn,
    scn_frame_seq,
    scn_frame_pfa,
    apl_idle,
    // valid counts
    pwr_cnt_valid,
    map_pwr_cnt_ready,
    pwr_cnt_old_valid,
    pwr_cnt_old_block,
    pwr_cnt_new_block,
    // DRAM
    apl_dmq_valid,
    drm_apl_dmq_ready,
    apl_dmq_write,
    apl_dmq_addr,
    apl_dmq_len,
    apl_dmq_tag,
    apl_dmw_valid,
    drm_apl_dmw_ready,
    apl_dmw_data,
    apl_dmw_strb,
    apl_dmw_last,
    drm_apl_dmr_valid,
    drm_apl_dmr_data,
    drm_apl_dmr_tag,
    drm_apl_dmb_valid
);

  `include "iol_defs.vh"

  localparam BASE_W = DRAM_ADDR_W - 12;

  input clk;
  input rst_n;
  input [BASE_W-1:0] reg_base_l2p;
  input [BASE_W-1:0] reg_base_p2l;
  input [BASE_W-1:0] reg_base_seq;
  input map_ready;

  input scn_frame_valid;
  output apl_frame_ready;
  input [LFN_W-1:0] scn_frame_lfn;
  input [SEQ_W-1:0] scn_frame_seq;
  input [PFA_W-1:0] scn_frame_pfa;
  output apl_idle;

  output pwr_cnt_valid;
  input map_pwr_cnt_ready;
  output pwr_cnt_old_valid;
  output [BLOCK_ID_W-1:0] pwr_cnt_old_block;
  output [BLOCK_ID_W-1:0] pwr_cnt_new_block;

  output apl_dmq_valid;
  input drm_apl_dmq_ready;
  output apl_dmq_write;
  output [DRAM_ADDR_W-1:0] apl_dmq_addr;
  output [DLEN_W-1:0] apl_dmq_len;
  output [TAG_W-1:0] apl_dmq_tag;
  output apl_dmw_valid;
  input drm_apl_dmw_ready;
  output [DATA_W-1:0] apl_dmw_data;
  output [STRB_W-1:0] apl_dmw_strb;
  output apl_dmw_last;
  input drm_apl_dmr_valid;
  input [DATA_W-1:0] drm_apl_dmr_data;
  input [TAG_W-1:0] drm_apl_dmr_tag;
  input drm_apl_dmb_valid;

  // Frames in flight, each with its own read tags
  localparam CONTEXTS = 8;
  localparam CTX_W = 3;
  localparam ENTRY_W = 32;
  localparam BEAT_ADDR_W = DRAM_ADDR_W - 5;
  localparam PENDING_W = 6;
  localparam TAG_SEQ_BIT = 3;

  // Write steps of one frame
  localparam WS_W = 2;
  localparam [WS_W-1:0] WS_L2P = 2'd0;
  localparam [WS_W-1:0] WS_SEQ = 2'd1;
  localparam [WS_W-1:0] WS_P2L = 2'd2;

  reg [CONTEXTS-1:0] busy_q;
  reg [CONTEXTS-1:0] got_l2p_q;
  reg [CONTEXTS-1:0] got_seq_q;
  reg [LFN_W-1:0] lfn_q[0:CONTEXTS-1];
  reg [SEQ_W-1:0] seq_q[0:CONTEXTS-1];
  reg [PFA_W-1:0] pfa_q[0:CONTEXTS-1];
  reg [ENTRY_W-1:0] old_word_q[0:CONTEXTS-1];
  reg [SEQ_W-1:0] old_seq_q[0:CONTEXTS-1];

  // A frame waits while an older copy of its LFN is in flight
  reg [CONTEXTS-1:0] same_lfn;
  reg [CTX_W-1:0] free_slot;
  reg any_free;
  integer find_index;

  always @(*) begin
    any_free  = 1'b0;
    free_slot = {CTX_W{1'b0}};
    for (find_index = CONTEXTS - 1; find_index >= 0; find_index = find_index - 1) begin
      same_lfn[find_index] = busy_q[find_index] && (lfn_q[find_index] == scn_frame_lfn);
      if (!busy_q[find_index]) begin
        any_free  = 1'b1;
        free_slot = find_index[CTX_W-1:0];
      end
    end
  end

  // Read issue: the L2P word, then the sequence table entry
  reg rd_active_q;
  reg rd_second_q;
  reg [CTX_W-1:0] rd_slot_q;

  wire take_frame = map_ready && scn_frame_valid && !rd_active_q && any_free && !(|same_lfn);
  assign apl_frame_ready = take_frame;

  // Write issue: one frame at a time, three words and one count change
  reg wr_active_q;
  reg [CTX_W-1:0] wr_slot_q;
  reg [WS_W-1:0] wr_step_q;
  reg wr_req_sent_q;
  reg cnt_sent_q;

  reg [CONTEXTS-1:0] answered;
  reg [CTX_W-1:0] answered_slot;
  reg any_answered;
  integer ans_index;

  always @(*) begin
    any_answered  = 1'b0;
    answered_slot = {CTX_W{1'b0}};
    for (ans_index = CONTEXTS - 1; ans_index >= 0; ans_index = ans_index - 1) begin
      answered[ans_index] = busy_q[ans_index] && got_l2p_q[ans_index] && got_seq_q[ans_index];
      if (answered[ans_index] && !(wr_active_q && (wr_slot_q == ans_index[CTX_W-1:0]))) begin
        any_answered  = 1'b1;
        answered_slot = ans_index[CTX_W-1:0];
      end
    end
  end

  // Keep the copy only if the LFN is unmapped or the copy is strictly newer
  wire [ENTRY_W-1:0] judge_word = old_word_q[answered_slot];
  wire judge_newer = !judge_word[L2P_MAPPED_BIT] || (seq_q[answered_slot] > old_seq_q[answered_slot]);
  wire judge = !wr_active_q && any_answered;
  wire drop = judge && !judge_newer;
  wire start_write = judge && judge_newer;

  // DRAM request: writes first, so slots drain, but a read once offered stays until taken
  reg rd_offered_q;
  wire wr_req_want = wr_active_q && !wr_req_sent_q;
  wire pick_rd = rd_active_q && (rd_offered_q || !wr_req_want);
  wire wr_req_valid = wr_req_want && !pick_rd;
  wire rd_req_valid = pick_rd;
  wire dmq_take = apl_dmq_valid && drm_apl_dmq_ready;
  wire dmw_take = apl_dmw_valid && drm_apl_dmw_ready;
  wire cnt_take = pwr_cnt_valid && map_pwr_cnt_ready;
  wire cnt_done = cnt_sent_q || cnt_take;
  reg p2l_done_q;
  wire p2l_beat = wr_active_q && (wr_step_q == WS_P2L) && dmw_take;
  wire frame_written = wr_active_q && (p2l_done_q || p2l_beat) && cnt_done;

  wire [LFN_W-1:0] rd_lfn = lfn_q[rd_slot_q];
  wire unused_rd_lfn = ^rd_lfn[1:0];
  wire [LFN_W-1:0] wr_lfn = lfn_q[wr_slot_q];
  wire [PFA_W-1:0] wr_pfa = pfa_q[wr_slot_q];
  wire [SEQ_W-1:0] wr_seq = seq_q[wr_slot_q];
  wire [ENTRY_W-1:0] wr_old = old_word_q[wr_slot_q];

  // Copy the table bases into local registers. The bases are fixed from reset on, and every
  // clock edge in reset loads them, so the copies are equal to the inputs whenever they are read.
  reg [BASE_W-1:0] base_l2p_q;
  reg [BASE_W-1:0] base_p2l_q;
  reg [BASE_W-1:0] base_seq_q;

  always @(posedge clk) begin
    base_l2p_q <= reg_base_l2p;
    base_p2l_q <= reg_base_p2l;
    base_seq_q <= reg_base_seq;
  end

  // Beat addresses of the three tables
  wire [BEAT_ADDR_W-1:0] l2p_beat_rd = {base_l2p_q, 7'd0} + {{(BEAT_ADDR_W - LFN_W + 3) {1'b0}}, rd_lfn[LFN_W-1:3]};
  wire [BEAT_ADDR_W-1:0] seq_beat_rd = {base_seq_q, 7'd0} + {{(BEAT_ADDR_W - LFN_W + 2) {1'b0}}, rd_lfn[LFN_W-1:2]};
  wire [BEAT_ADDR_W-1:0] l2p_beat_wr = {base_l2p_q, 7'd0} + {{(BEAT_ADDR_W - LFN_W + 3) {1'b0}}, wr_lfn[LFN_W-1:3]};
  wire [BEAT_ADDR_W-1:0] seq_beat_wr = {base_seq_q, 7'd0} + {{(BEAT_ADDR_W - LFN_W + 2) {1'b0}}, wr_lfn[LFN_W-1:2]};
  wire [BEAT_ADDR_W-1:0] p2l_beat_wr = {base_p2l_q, 7'd0} + {{(BEAT_ADDR_W - PFA_W + 3) {1'b0}}, wr_pfa[PFA_W-1:3]};

  reg [BEAT_ADDR_W-1:0] wr_beat;
  reg [DATA_W-1:0] wr_data;
  reg [STRB_W-1:0] wr_strb;
  wire [ENTRY_W-1:0] new_word = {1'b1, {(ENTRY_W - PFA_W - 1) {1'b0}}, wr_pfa};
  wire [ENTRY_W-1:0] p2l_word = {{(ENTRY_W - LFN_W) {1'b0}}, wr_lfn};

  always @(*) begin
    case (wr_step_q)
      WS_L2P: begin
        wr_beat = l2p_beat_wr;
        wr_data = {(DATA_W / ENTRY_W) {new_word}};
        wr_strb = {{(STRB_W - 4) {1'b0}}, 4'hF} << {wr_lfn[2:0], 2'b00};
      end
      WS_SEQ: begin
        wr_beat = seq_beat_wr;
        wr_data = {(DATA_W / SEQ_W) {wr_seq}};
        wr_strb = {{(STRB_W - 8) {1'b0}}, 8'hFF} << {wr_lfn[1:0], 3'b000};
      end
      default: begin
        wr_beat = p2l_beat_wr;
        wr_data = {(DATA_W / ENTRY_W) {p2l_word}};
        wr_strb = {{(STRB_W - 4) {1'b0}}, 4'hF} << {wr_pfa[2:0], 2'b00};
      end
    endcase
  end

  assign apl_dmq_valid = wr_req_valid || rd_req_valid;
  assign apl_dmq_write = wr_req_valid;
  assign apl_dmq_addr = wr_req_valid ? {wr_beat, 5'd0} : {(rd_second_q ? seq_beat_rd : l2p_beat_rd), 5'd0};
  assign apl_dmq_len = {DLEN_W{1'b0}};
  // Give writes a fixed tag, because a new frame can change the read slot while a write waits
  assign apl_dmq_tag = wr_req_valid ? {TAG_W{1'b0}} : {{(TAG_W - CTX_W - 1) {1'b0}}, rd_second_q, rd_slot_q};
  assign apl_dmw_valid = wr_active_q && wr_req_sent_q && !p2l_done_q;
  assign apl_dmw_data = wr_data;
  assign apl_dmw_strb = wr_strb;
  assign apl_dmw_last = 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_offered_q <= 1'b0;
    end else begin
      rd_offered_q <= rd_req_valid && !drm_apl_dmq_ready;
    end
  end

  // Count change of the kept copy
  assign pwr_cnt_valid = wr_active_q && !cnt_sent_q;
  assign pwr_cnt_old_valid = wr_old[L2P_MAPPED_BIT];
  assign pwr_cnt_old_block = wr_old[PFA_W-1:PFA_BLK_LSB];
  assign pwr_cnt_new_block = wr_pfa[PFA_W-1:PFA_BLK_LSB];

  // Read answers
  wire [CTX_W-1:0] ans_slot = drm_apl_dmr_tag[CTX_W-1:0];
  wire ans_seq = drm_apl_dmr_tag[TAG_SEQ_BIT];
  wire [2:0] ans_lane = lfn_q[ans_slot][2:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= {CONTEXTS{1'b0}};
      got_l2p_q <= {CONTEXTS{1'b0}};
      got_seq_q <= {CONTEXTS{1'b0}};
      rd_active_q <= 1'b0;
      rd_second_q <= 1'b0;
      rd_slot_q <= {CTX_W{1'b0}};
      wr_active_q <= 1'b0;
      wr_slot_q <= {CTX_W{1'b0}};
      wr_step_q <= WS_L2P;
      wr_req_sent_q <= 1'b0;
      cnt_sent_q <= 1'b0;
    end else begin
      // Take a frame into a free slot
      if (take_frame) begin
        busy_q[free_slot] <= 1'b1;
        got_l2p_q[free_slot] <= 1'b0;
        got_seq_q[free_slot] <= 1'b0;
        rd_active_q <= 1'b1;
        rd_second_q <= 1'b0;
        rd_slot_q <= free_slot;
      end else if (rd_req_valid && dmq_take) begin
        rd_second_q <= 1'b1;
        if (rd_second_q) begin
          rd_active_q <= 1'b0;
        end
      end

      // Note each answer
      if (drm_apl_dmr_valid) begin
        if (ans_seq) begin
          got_seq_q[ans_slot] <= 1'b1;
        end else begin
          got_l2p_q[ans_slot] <= 1'b1;
        end
      end

      // Judge one answered frame per cycle
      if (drop) begin
        busy_q[answered_slot] <= 1'b0;
      end
      if (start_write) begin
        wr_active_q <= 1'b1;
        wr_slot_q <= answered_slot;
        wr_step_q <= WS_L2P;
        wr_req_sent_q <= 1'b0;
        cnt_sent_q <= 1'b0;
      end

      // Write the three words, each request followed by its beat
      if (wr_active_q) begin
        if (wr_req_valid && dmq_take) begin
          wr_req_sent_q <= 1'b1;
        end
        if (cnt_take) begin
          cnt_sent_q <= 1'b1;
        end
        if (dmw_take && (wr_step_q != WS_P2L)) begin
          wr_step_q <= wr_step_q + 1'b1;
          wr_req_sent_q <= 1'b0;
        end
        if (frame_written) begin
          wr_active_q <= 1'b0;
          busy_q[wr_slot_q] <= 1'b0;
        end
      end
    end
  end

  // The last beat may go before the count change
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2l_done_q <= 1'b0;
    end else if (start_write) begin
      p2l_done_q <= 1'b0;
    end else if (p2l_beat) begin
      p2l_done_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (take_frame) begin
      lfn_q[free_slot] <= scn_frame_lfn;
      seq_q[free_slot] <= scn_frame_seq;
      pfa_q[free_slot] <= scn_frame_pfa;
    end
    if (drm_apl_dmr_valid) begin
      if (ans_seq) begin
        old_seq_q[ans_slot] <= drm_apl_dmr_data[ans_lane[1:0]*SEQ_W+:SEQ_W];
      end else begin
        old_word_q[ans_slot] <= drm_apl_dmr_data[ans_lane*ENTRY_W+:ENTRY_W];
      end
    end
  end

  // Count table writes until their completions return
  reg [PENDING_W-1:0] writes_pending_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_pending_q <= {PENDING_W{1'b0}};
    end else if ((dmq_take && apl_dmq_write) && !drm_apl_dmb_valid) begin
      writes_pending_q <= writes_pending_q + 1'b1;
    end else if (!(dmq_take && apl_dmq_write) && drm_apl_dmb_valid) begin
      writes_pending_q <= writes_pending_q - 1'b1;
    end
  end

  assign apl_idle = !(|busy_q) && !rd_active_q && !wr_active_q && !scn_frame_valid &&
      (writes_pending_q == {PENDING_W{1'b0}});

endmodule
