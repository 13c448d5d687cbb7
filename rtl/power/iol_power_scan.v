// Recovery block scan

module iol_power_scan (
    clk,
    rst_n,
    // control
    scan_start,
    scan_stop,
    scan_done,
    scan_used,
    scan_error,
    scan_seq_max,
    // NAND reads
    scn_nrd_valid,
    scn_nrd_ready,
    scn_nrd_pfa,
    scn_nrd_fmask,
    scn_nrd_tag,
    scn_rd_valid,
    scn_rd_ready,
    scn_rd_data,
    scn_rd_last,
    scn_rd_user,
    // data frames found
    scn_frame_valid,
    scn_frame_ready,
    scn_frame_lfn,
    scn_frame_seq,
    scn_frame_pfa,
    // block states found
    scn_mark_valid,
    scn_mark_ready,
    scn_mark_block,
    scn_mark_drain,
    // block table copies found
    scn_tab_valid,
    scn_tab_seq,
    scn_tab_pfa
);

  parameter NUM_DIES = 16;
  parameter BLOCKS = 2048;
  parameter PAGES = 2048;

  `include "iol_defs.vh"
  `include "iol_nand.vh"

  input clk;
  input rst_n;

  input scan_start;
  input scan_stop;
  output scan_done;
  output scan_used;
  output scan_error;
  output [SEQ_W-1:0] scan_seq_max;

  output scn_nrd_valid;
  input scn_nrd_ready;
  output [PFA_W-1:0] scn_nrd_pfa;
  output [FRAMES_PER_PAIR-1:0] scn_nrd_fmask;
  output [NTAG_W-1:0] scn_nrd_tag;
  input scn_rd_valid;
  output scn_rd_ready;
  input [DATA_W-1:0] scn_rd_data;
  input scn_rd_last;
  input [NRD_USER_W-1:0] scn_rd_user;

  output scn_frame_valid;
  input scn_frame_ready;
  output [LFN_W-1:0] scn_frame_lfn;
  output [SEQ_W-1:0] scn_frame_seq;
  output [PFA_W-1:0] scn_frame_pfa;

  output scn_mark_valid;
  input scn_mark_ready;
  output [BLOCK_ID_W-1:0] scn_mark_block;
  output scn_mark_drain;

  output scn_tab_valid;
  output [SEQ_W-1:0] scn_tab_seq;
  output [PFA_W-1:0] scn_tab_pfa;

  // Geometry
  localparam BLK_IDX_W = $clog2(BLOCKS);
  localparam PAGE_IDX_W = $clog2(PAGES);
  localparam [BLK_IDX_W-1:0] LAST_BLK = {BLK_IDX_W{1'b1}};
  localparam [PAGE_IDX_W-1:0] LAST_PAGE = {PAGE_IDX_W{1'b1}};
  localparam [31:0] LAST_DIE_WIDE = NUM_DIES - 1;
  localparam [DIE_W-1:0] LAST_DIE = LAST_DIE_WIDE[DIE_W-1:0];
  localparam [CRC_W-1:0] CRC_INIT = {CRC_W{1'b1}};
  localparam PKT_IDX_W = 8;
  localparam FRAME_FIFO_DEPTH = 16;
  localparam FRAME_REC_W = LFN_W + SEQ_W + PFA_W;
  localparam [FRAMES_PER_PAIR-1:0] PROBE_MASK = 8'h01;
  localparam [FRAMES_PER_PAIR-1:0] PAGE_MASK = 8'hFF;
  localparam [FRAME_IDX_W:0] PAGE_FRAMES = FRAMES_PER_PAIR;

  // Scan progress per die
  reg running_q;
  reg [NUM_DIES-1:0] die_busy_q;
  reg [NUM_DIES-1:0] die_done_q;
  reg [NUM_DIES-1:0] die_probe_q;
  reg [NUM_DIES-1:0] die_drain_q;
  reg [BLK_IDX_W-1:0] die_blk_q[0:NUM_DIES-1];
  reg [PAGE_IDX_W-1:0] die_page_q[0:NUM_DIES-1];
  reg [FRAME_IDX_W:0] die_packets_q[0:NUM_DIES-1];
  reg [NUM_DIES-1:0] die_erased_q;
  reg [NUM_DIES-1:0] die_all_bad_q;
  reg [NUM_DIES-1:0] die_any_bad_q;
  reg [NUM_DIES-1:0] die_prev_bad_q;

  // Issue reads round robin over the dies
  reg [DIE_W-1:0] issue_die_q;
  wire issue_idle = !die_busy_q[issue_die_q] && !die_done_q[issue_die_q];

  // A power failure stops new reads, but a read already offered stays until taken
  reg offered_q;
  assign scn_nrd_valid = running_q && issue_idle && (!scan_stop || offered_q);
  assign scn_nrd_pfa = {
    issue_die_q,
    {(BLK_W - BLK_IDX_W) {1'b0}},
    die_blk_q[issue_die_q],
    {(PAGE_W - PAGE_IDX_W) {1'b0}},
    die_page_q[issue_die_q],
    {(PLANE_W + SLOT_W) {1'b0}}
  };
  assign scn_nrd_fmask = die_probe_q[issue_die_q] ? PROBE_MASK : PAGE_MASK;
  assign scn_nrd_tag = {NCLIENT_POWER, 1'b0, issue_die_q};

  wire issue_take = scn_nrd_valid && scn_nrd_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_die_q <= {DIE_W{1'b0}};
      offered_q   <= 1'b0;
    end else begin
      offered_q <= scn_nrd_valid && !scn_nrd_ready;
      if (!scn_nrd_valid || scn_nrd_ready) begin
        issue_die_q <= (issue_die_q == LAST_DIE) ? {DIE_W{1'b0}} : issue_die_q + 1'b1;
      end
    end
  end

  // Packets return whole, so one beat counter serves every die
  wire frame_room;
  reg  mark_valid_q;
  assign scn_rd_ready = frame_room && !mark_valid_q;
  wire beat_take = scn_rd_valid && scn_rd_ready;

  reg [PKT_IDX_W-1:0] beat_q;
  reg [LFN_W-1:0] pkt_lfn_q;
  reg [SEQ_W-1:0] pkt_seq_q;
  reg [SP0_TYPE_W-1:0] pkt_type_q;
  reg [CRC_W-1:0] pkt_crc_field_q;
  reg [CRC_W-1:0] pkt_crc_q;
  reg pkt_uncorr_q;

  // CRC with the CRC field taken as zero
  reg [DATA_W-1:0] crc_beat;
  wire [CRC_W-1:0] crc_next;
  wire pkt_first = (beat_q == {PKT_IDX_W{1'b0}});

  always @(*) begin
    crc_beat = scn_rd_data;
    if (beat_q == 1) begin
      crc_beat[SP1_CRC_LSB+:CRC_W] = {CRC_W{1'b0}};
    end
  end

  iol_crc32c_256 u_crc (
      .crc_in(pkt_first ? CRC_INIT : pkt_crc_q),
      .data(crc_beat),
      .crc_out(crc_next)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= {PKT_IDX_W{1'b0}};
      pkt_crc_q <= CRC_INIT;
      pkt_uncorr_q <= 1'b0;
    end else if (beat_take) begin
      beat_q <= scn_rd_last ? {PKT_IDX_W{1'b0}} : beat_q + 1'b1;
      pkt_crc_q <= crc_next;
      if (pkt_first) begin
        pkt_uncorr_q <= scn_rd_user[NRD_UNCORR_BIT];
      end
    end
  end

  always @(posedge clk) begin
    if (beat_take && pkt_first) begin
      pkt_lfn_q  <= scn_rd_data[SP0_LFN_LSB+:LFN_W];
      pkt_seq_q  <= scn_rd_data[SP0_SEQ_LSB+:SEQ_W];
      pkt_type_q <= scn_rd_data[SP0_TYPE_LSB+:SP0_TYPE_W];
    end
    if (beat_take && (beat_q == 1)) begin
      pkt_crc_field_q <= scn_rd_data[SP1_CRC_LSB+:CRC_W];
    end
  end

  // Judge the packet on its last beat
  wire pkt_end = beat_take && scn_rd_last;
  wire [DIE_W-1:0] pkt_die = scn_rd_user[NRD_TAG_LSB+:DIE_W];
  wire [FRAME_IDX_W-1:0] pkt_frame = scn_rd_user[NRD_FRAME_LSB+:FRAME_IDX_W];
  wire pkt_good = !pkt_uncorr_q && (~crc_next == pkt_crc_field_q);
  wire pkt_erased = !pkt_uncorr_q && (pkt_type_q == PTYPE_ERASED);
  wire pkt_drain = (pkt_type_q == PTYPE_IMAGE) || (pkt_type_q == PTYPE_COMMIT) ||
      (pkt_type_q == PTYPE_MASKS);
  wire pkt_is_data = pkt_good && (pkt_type_q == PTYPE_DATA) && !die_probe_q[pkt_die];
  wire [PFA_W-1:0] pkt_pfa = {
    pkt_die,
    {(BLK_W - BLK_IDX_W) {1'b0}},
    die_blk_q[pkt_die],
    {(PAGE_W - PAGE_IDX_W) {1'b0}},
    die_page_q[pkt_die],
    pkt_frame
  };

  // Frames of data wait here for the mapping
  wire frame_fifo_ready;
  wire [$clog2(FRAME_FIFO_DEPTH+1)-1:0] unused_frame_count;
  wire [FRAME_REC_W-1:0] frame_rec;

  assign frame_room = frame_fifo_ready;

  iol_fifo #(
      .WIDTH(FRAME_REC_W),
      .DEPTH(FRAME_FIFO_DEPTH)
  ) u_frame_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(pkt_end && pkt_is_data),
      .in_ready(frame_fifo_ready),
      .in_data({pkt_lfn_q, pkt_seq_q, pkt_pfa}),
      .out_valid(scn_frame_valid),
      .out_ready(scn_frame_ready),
      .out_data(frame_rec),
      .count(unused_frame_count)
  );

  // Report every good block table frame of a page read
  reg tab_valid_q;
  reg [SEQ_W-1:0] tab_seq_q;
  reg [PFA_W-1:0] tab_pfa_q;
  wire pkt_is_table = pkt_good && (pkt_type_q == PTYPE_BLOCKTAB) && !die_probe_q[pkt_die];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tab_valid_q <= 1'b0;
    end else begin
      tab_valid_q <= pkt_end && pkt_is_table;
    end
  end

  always @(posedge clk) begin
    tab_seq_q <= pkt_seq_q;
    tab_pfa_q <= pkt_pfa;
  end

  assign scn_tab_valid = tab_valid_q;
  assign scn_tab_seq   = tab_seq_q;
  assign scn_tab_pfa   = tab_pfa_q;

  assign scn_frame_lfn = frame_rec[FRAME_REC_W-1:SEQ_W+PFA_W];
  assign scn_frame_seq = frame_rec[SEQ_W+PFA_W-1:PFA_W];
  assign scn_frame_pfa = frame_rec[PFA_W-1:0];

  // A read is complete with its last packet
  wire [FRAME_IDX_W:0] pkt_expected = die_probe_q[pkt_die] ? {{FRAME_IDX_W{1'b0}}, 1'b1} : PAGE_FRAMES;
  wire read_end = pkt_end && (die_packets_q[pkt_die] + 1'b1 == pkt_expected);

  // Frame 0 decides whether the page is erased
  wire page_erased = (pkt_frame == {FRAME_IDX_W{1'b0}}) ? pkt_erased : die_erased_q[pkt_die];
  wire block_last_page = (die_page_q[pkt_die] == LAST_PAGE);

  // A page whose every frame is unreadable was cut by a reset, and two in a row mean a cut erase
  wire first_packet = (die_packets_q[pkt_die] == {(FRAME_IDX_W + 1) {1'b0}});
  wire page_all_bad = pkt_uncorr_q && (first_packet || die_all_bad_q[pkt_die]);
  wire page_any_bad = pkt_uncorr_q || (!first_packet && die_any_bad_q[pkt_die]);
  wire block_cut = page_all_bad && die_prev_bad_q[pkt_die];

  // Stop at the first frame of a drain block, because the image reload reads its pages itself
  wire drain_probe = read_end && die_probe_q[pkt_die] && pkt_good && pkt_drain;
  wire block_end = (read_end && !die_probe_q[pkt_die] && (page_erased || block_last_page || block_cut)) ||
      drain_probe;
  wire block_skip = read_end && die_probe_q[pkt_die] && page_erased;
  wire next_block = block_end || block_skip;

  // Walk the pages and blocks of every die
  integer die_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      die_busy_q <= {NUM_DIES{1'b0}};
      die_done_q <= {NUM_DIES{1'b0}};
      die_probe_q <= {NUM_DIES{1'b1}};
      die_drain_q <= {NUM_DIES{1'b0}};
      die_erased_q <= {NUM_DIES{1'b0}};
      die_all_bad_q <= {NUM_DIES{1'b0}};
      die_any_bad_q <= {NUM_DIES{1'b0}};
      die_prev_bad_q <= {NUM_DIES{1'b0}};
      for (die_index = 0; die_index < NUM_DIES; die_index = die_index + 1) begin
        die_blk_q[die_index] <= {BLK_IDX_W{1'b0}};
        die_page_q[die_index] <= {PAGE_IDX_W{1'b0}};
        die_packets_q[die_index] <= {(FRAME_IDX_W + 1) {1'b0}};
      end
    end else begin
      if (scan_start) begin
        running_q <= 1'b1;
      end
      if (issue_take) begin
        die_busy_q[issue_die_q] <= 1'b1;
      end

      // Count packets and keep what frame 0 showed
      if (pkt_end) begin
        die_packets_q[pkt_die] <= read_end ? {(FRAME_IDX_W + 1) {1'b0}} : die_packets_q[pkt_die] + 1'b1;
        die_all_bad_q[pkt_die] <= page_all_bad;
        die_any_bad_q[pkt_die] <= page_any_bad;
        if (pkt_frame == {FRAME_IDX_W{1'b0}}) begin
          die_erased_q[pkt_die] <= pkt_erased;
          if (die_probe_q[pkt_die]) begin
            die_drain_q[pkt_die] <= pkt_drain;
          end
        end
      end

      // Move to the next page or block
      if (read_end) begin
        die_busy_q[pkt_die] <= 1'b0;
        if (!die_probe_q[pkt_die]) begin
          die_prev_bad_q[pkt_die] <= page_all_bad && !next_block;
        end
        if (next_block) begin
          die_probe_q[pkt_die] <= 1'b1;
          die_page_q[pkt_die]  <= {PAGE_IDX_W{1'b0}};
          die_blk_q[pkt_die]   <= die_blk_q[pkt_die] + 1'b1;
          if (die_blk_q[pkt_die] == LAST_BLK) begin
            die_done_q[pkt_die] <= 1'b1;
          end
        end else if (die_probe_q[pkt_die]) begin
          die_probe_q[pkt_die] <= 1'b0;
        end else begin
          die_page_q[pkt_die] <= die_page_q[pkt_die] + 1'b1;
        end
      end
    end
  end

  // Report each used block once its scan ends
  reg [BLOCK_ID_W-1:0] mark_block_q;
  reg mark_drain_q;
  reg used_q;
  reg error_q;
  reg [SEQ_W-1:0] seq_max_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_valid_q <= 1'b0;
      mark_block_q <= {BLOCK_ID_W{1'b0}};
      mark_drain_q <= 1'b0;
      used_q <= 1'b0;
      error_q <= 1'b0;
      seq_max_q <= {SEQ_W{1'b0}};
    end else begin
      if (scn_mark_ready) begin
        mark_valid_q <= 1'b0;
      end
      if (block_end) begin
        mark_valid_q <= 1'b1;
        mark_block_q <= {pkt_die, {(BLK_W - BLK_IDX_W) {1'b0}}, die_blk_q[pkt_die]};
        mark_drain_q <= drain_probe || die_drain_q[pkt_die];
        used_q <= 1'b1;
      end
      // Frames lost on a page that was otherwise read are a media error
      if (read_end && !die_probe_q[pkt_die] && page_any_bad && !page_all_bad) begin
        error_q <= 1'b1;
      end
      if (pkt_end && pkt_good && (pkt_seq_q > seq_max_q)) begin
        seq_max_q <= pkt_seq_q;
      end
    end
  end

  assign scn_mark_valid = mark_valid_q;
  assign scn_mark_block = mark_block_q;
  assign scn_mark_drain = mark_drain_q;
  assign scan_done = running_q && (&die_done_q) && !mark_valid_q;
  assign scan_used = used_q;
  assign scan_error = error_q;
  assign scan_seq_max = seq_max_q;

endmodule
