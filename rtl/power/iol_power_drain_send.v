// Drain CRC pass and program stream

module iol_power_drain_send (
    clk,
    rst_n,
    active,
    start_pulse,
    image_seq,
    sweep_done,
    tail_done,
    drain_done,
    // buffer hand-over
    fill_idle,
    filling_any,
    complete_any,
    complete_buf,
    crc_done,
    crc_buf,
    crc_hdr_index,
    crc_packed,
    crc_lfn,
    crc_lmask,
    crc_poison,
    crc_count,
    crc_headers,
    gen_release,
    gen_buf,
    gen_hdr_index,
    gen_packed,
    gen_lfn,
    gen_lmask,
    gen_poison,
    gen_count,
    gen_headers,
    stream_starved,
    // frame buffer RAM reads
    crc_rd_en,
    crc_rd_addr,
    crc_rd_data,
    send_rd_en,
    send_rd_addr,
    send_rd_data,
    // pages
    alloc_valid,
    alloc_ready,
    alloc_die,
    alloc_rsp_valid,
    alloc_rsp_ok,
    alloc_rsp_pfa,
    pres_valid,
    pres_pfa,
    pres_pass,
    // program
    prg_valid,
    prg_ready,
    prg_pfa,
    prg_tag,
    pull_valid,
    pull_tag,
    pull_ready,
    wd_valid,
    wd_ready,
    wd_data,
    wd_last,
    cpl_valid,
    cpl_tag,
    cpl_pass,
    die_idle,
    // error log
    err_valid,
    err_code,
    err_info
);

  parameter NUM_DIES = 16;

  `include "iol_defs.vh"
  `include "iol_nand.vh"

  // Frame buffers and packing
  localparam NUM_BUFS = 6;
  localparam BUF_W = 3;
  localparam BEAT_IDX_W = 7;
  localparam RAM_ADDR_W = BUF_W + BEAT_IDX_W;
  localparam POS_W = 6;
  localparam HDR_FIRST_BEAT = 112;
  localparam HDR_BEATS = 14;
  localparam HDR_W = 35;
  localparam [SP0_LFN_W-1:0] PACKED_LFN = 32'h8000_0000;

  // Program tags
  localparam NUM_PTAGS = 16;
  localparam PTAG_W = 4;

  // CRC jobs
  localparam JOB_W = 2;
  localparam [JOB_W-1:0] JOB_BUF = 2'd0;
  localparam [JOB_W-1:0] JOB_EMPTY = 2'd1;
  localparam [JOB_W-1:0] JOB_COMMIT = 2'd2;

  // Program engine states
  localparam IST_W = 3;
  localparam [IST_W-1:0] IST_IDLE = 3'd0;
  localparam [IST_W-1:0] IST_ALLOC = 3'd1;
  localparam [IST_W-1:0] IST_ALLOC_WAIT = 3'd2;
  localparam [IST_W-1:0] IST_CMD = 3'd3;
  localparam [IST_W-1:0] IST_ISSUED = 3'd4;

  // Stream engine states
  localparam SST_W = 2;
  localparam [SST_W-1:0] SST_IDLE = 2'd0;
  localparam [SST_W-1:0] SST_PULL = 2'd1;
  localparam [SST_W-1:0] SST_STREAM = 2'd2;

  localparam [CRC_W-1:0] CRC_INIT = 32'hFFFF_FFFF;

  input clk;
  input rst_n;
  input active;
  input start_pulse;
  input [SEQ_W-1:0] image_seq;
  input sweep_done;
  input tail_done;
  output drain_done;

  input fill_idle;
  input filling_any;
  input complete_any;
  input [BUF_W-1:0] complete_buf;
  output crc_done;
  output [BUF_W-1:0] crc_buf;
  output [3:0] crc_hdr_index;
  input crc_packed;
  input [LFN_W-1:0] crc_lfn;
  input [LINE_MASK_W-1:0] crc_lmask;
  input [POISON_W-1:0] crc_poison;
  input [POS_W-1:0] crc_count;
  input [4*HDR_W-1:0] crc_headers;
  output gen_release;
  output [BUF_W-1:0] gen_buf;
  output [3:0] gen_hdr_index;
  input gen_packed;
  input [LFN_W-1:0] gen_lfn;
  input [LINE_MASK_W-1:0] gen_lmask;
  input [POISON_W-1:0] gen_poison;
  input [POS_W-1:0] gen_count;
  input [4*HDR_W-1:0] gen_headers;
  output stream_starved;

  output crc_rd_en;
  output [RAM_ADDR_W-1:0] crc_rd_addr;
  input [DATA_W-1:0] crc_rd_data;
  output send_rd_en;
  output [RAM_ADDR_W-1:0] send_rd_addr;
  input [DATA_W-1:0] send_rd_data;

  output alloc_valid;
  input alloc_ready;
  output [DIE_W-1:0] alloc_die;
  input alloc_rsp_valid;
  input alloc_rsp_ok;
  input [PFA_W-1:0] alloc_rsp_pfa;
  output pres_valid;
  output [PFA_W-1:0] pres_pfa;
  output pres_pass;

  output prg_valid;
  input prg_ready;
  output [PFA_W-1:0] prg_pfa;
  output [NTAG_W-1:0] prg_tag;
  input pull_valid;
  input [NTAG_W-1:0] pull_tag;
  output pull_ready;
  output wd_valid;
  input wd_ready;
  output [DATA_W-1:0] wd_data;
  output wd_last;
  input cpl_valid;
  input [NTAG_W-1:0] cpl_tag;
  input cpl_pass;
  input [NUM_DIES-1:0] die_idle;

  output err_valid;
  output [ERR_CODE_W-1:0] err_code;
  output [ERR_INFO_W-1:0] err_info;

  integer i;
  integer b;

  // Declared ahead of their first use
  wire crc_finish;
  wire gen_slot_end;

  // Unused FIFO status
  wire crcq_in_ready;
  wire [3:0] crcq_count;
  wire sendq_in_ready;
  wire [2:0] sendq_count;

  // Image state
  reg image_done_q;
  reg commit_queued_q;
  reg commit_ready_q;
  reg commit_sent_q;
  reg done_q;
  reg error_q;
  reg [31:0] frame_total_q;

  // Build spare beat 0
  function [DATA_W-1:0] spare0;
    input [SP0_LFN_W-1:0] lfn;
    input [SEQ_W-1:0] seq;
    input [SP0_TYPE_W-1:0] ptype;
    input [LINE_MASK_W-1:0] lmask;
    begin
      spare0 = {DATA_W{1'b0}};
      spare0[SP0_LFN_LSB+:SP0_LFN_W] = lfn;
      spare0[SP0_SEQ_LSB+:SEQ_W] = seq;
      spare0[SP0_TYPE_LSB+:SP0_TYPE_W] = ptype;
      spare0[SP0_LMASK_LSB+:LINE_MASK_W] = lmask;
    end
  endfunction

  // Build spare beat 1
  function [DATA_W-1:0] spare1;
    input [POISON_W-1:0] poison;
    input [CRC_W-1:0] crc;
    begin
      spare1 = {DATA_W{1'b0}};
      spare1[SP1_POISON_LSB+:POISON_W] = poison;
      spare1[SP1_CRC_LSB+:CRC_W] = crc;
    end
  endfunction

  // CRC pass

  wire crcq_valid;
  wire [JOB_W+BUF_W-1:0] crcq_entry;
  wire crcq_pop;
  reg empty_job_q;
  wire commit_job;
  wire crcq_push = complete_any || empty_job_q || commit_job;
  wire commit_taken = commit_job && !complete_any && !empty_job_q;
  wire [JOB_W+BUF_W-1:0] crcq_in = complete_any ? {JOB_BUF, complete_buf} :
      empty_job_q ? {JOB_EMPTY, {BUF_W{1'b0}}} : {JOB_COMMIT, {BUF_W{1'b0}}};

  iol_fifo #(
      .WIDTH(JOB_W + BUF_W),
      .DEPTH(NUM_BUFS + 2)
  ) u_crcq (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(crcq_push),
      .in_ready(crcq_in_ready),
      .in_data(crcq_in),
      .out_valid(crcq_valid),
      .out_ready(crcq_pop),
      .out_data(crcq_entry),
      .count(crcq_count)
  );

  reg crc_busy_q;
  reg [JOB_W-1:0] crc_job_q;
  reg [BUF_W-1:0] crc_buf_q;
  reg [7:0] crc_step_q;
  reg [CRC_W-1:0] crc_q;
  reg [CRC_W-1:0] empty_crc_q;
  reg empty_crc_valid_q;
  reg [CRC_W-1:0] commit_crc_q;

  assign crcq_pop = crcq_valid && (!crc_busy_q || crc_finish);

  // Describe a frame by its job
  function [DATA_W-1:0] job_spare0;
    input [JOB_W-1:0] job;
    input packed_frame;
    input [LFN_W-1:0] lfn;
    input [LINE_MASK_W-1:0] lmask;
    input [POS_W-1:0] count;
    input [SEQ_W-1:0] seq;
    input [31:0] frames;
    begin
      case (job)
        JOB_EMPTY:
        job_spare0 = spare0({SP0_LFN_W{1'b1}}, {SEQ_W{1'b0}}, PTYPE_EMPTY, {LINE_MASK_W{1'b0}});
        JOB_COMMIT: job_spare0 = spare0(frames, seq + 1'b1, PTYPE_COMMIT, seq);
        default: begin
          if (packed_frame) begin
            job_spare0 = spare0(PACKED_LFN, seq, PTYPE_IMAGE, (64'd1 << count) - 64'd1);
          end else begin
            job_spare0 = spare0({{(SP0_LFN_W - LFN_W) {1'b0}}, lfn}, seq, PTYPE_IMAGE, lmask);
          end
        end
      endcase
    end
  endfunction

  // Gather one header beat of a packed buffer
  function [DATA_W-1:0] header_beat;
    input [4*HDR_W-1:0] headers;
    input [POS_W-1:0] count;
    input [3:0] index;
    integer k;
    reg [POS_W:0] pos;
    begin
      header_beat = {DATA_W{1'b0}};
      for (k = 0; k < 4; k = k + 1) begin
        pos = {index, 2'b00} + k[POS_W:0];
        if (pos < {1'b0, count}) begin
          header_beat[64*k+:LFN_W] = headers[HDR_W*k+:LFN_W];
          header_beat[64*k+32+:LINE_W] = headers[HDR_W*k+LFN_W+:LINE_W];
          header_beat[64*k+63] = 1'b1;
        end
      end
    end
  endfunction

  // Decide whether the line of a data beat is carried
  function beat_carried;
    input [JOB_W-1:0] job;
    input packed_frame;
    input [LINE_MASK_W-1:0] lmask;
    input [POS_W-1:0] count;
    input [LINE_W-1:0] line;
    begin
      if (job != JOB_BUF) begin
        beat_carried = 1'b0;
      end else if (packed_frame) begin
        beat_carried = (line < count);
      end else begin
        beat_carried = lmask[line];
      end
    end
  endfunction

  wire [BEAT_IDX_W-1:0] crc_beat_idx = crc_step_q[BEAT_IDX_W-1:0] - 7'd2;
  wire crc_is_header = (crc_job_q == JOB_BUF) && crc_packed &&
      (crc_beat_idx >= HDR_FIRST_BEAT[BEAT_IDX_W-1:0]) &&
      (crc_beat_idx < HDR_FIRST_BEAT[BEAT_IDX_W-1:0] + HDR_BEATS[BEAT_IDX_W-1:0]);
  wire [BEAT_IDX_W-1:0] crc_hdr_offset = crc_beat_idx - HDR_FIRST_BEAT[BEAT_IDX_W-1:0];
  wire [3:0] crc_hdr_index = crc_hdr_offset[3:0];

  assign crc_rd_en   = crc_busy_q && (crc_step_q >= 8'd1) && (crc_step_q <= 8'd128);
  assign crc_rd_addr = {crc_buf_q, crc_step_q[BEAT_IDX_W-1:0] - 7'd1};

  reg [DATA_W-1:0] crc_beat;
  always @(*) begin
    if (crc_step_q == 8'd0) begin
      crc_beat = job_spare0(crc_job_q, crc_packed, crc_lfn, crc_lmask, crc_count, image_seq,
                            frame_total_q);
    end else if (crc_step_q == 8'd1) begin
      crc_beat = spare1((crc_job_q == JOB_BUF) ? crc_poison : {POISON_W{1'b0}}, {CRC_W{1'b0}});
    end else if (crc_is_header) begin
      crc_beat = header_beat(crc_headers, crc_count, crc_hdr_index);
    end else if (beat_carried(
            crc_job_q, crc_packed, crc_lmask, crc_count, crc_beat_idx[BEAT_IDX_W-1:1]
        )) begin
      crc_beat = crc_rd_data;
    end else begin
      crc_beat = {DATA_W{1'b0}};
    end
  end

  assign crc_finish = crc_busy_q && (crc_step_q == PACKET_BEATS[7:0] - 8'd1);

  // Register each beat ahead of the CRC, to keep the buffer read off the CRC tree
  reg crcp_valid_q;
  reg crcp_first_q;
  reg crcp_last_q;
  reg [JOB_W-1:0] crcp_job_q;
  reg [BUF_W-1:0] crcp_buf_q;
  reg [DATA_W-1:0] crcp_beat_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crcp_valid_q <= 1'b0;
      crcp_first_q <= 1'b0;
      crcp_last_q  <= 1'b0;
      crcp_job_q   <= JOB_BUF;
      crcp_buf_q   <= {BUF_W{1'b0}};
    end else begin
      crcp_valid_q <= crc_busy_q;
      crcp_first_q <= crc_busy_q && (crc_step_q == 8'd0);
      crcp_last_q  <= crc_finish;
      crcp_job_q   <= crc_job_q;
      crcp_buf_q   <= crc_buf_q;
    end
  end

  always @(posedge clk) begin
    crcp_beat_q <= crc_beat;
  end

  wire [CRC_W-1:0] crc_next;
  iol_crc32c_256 u_crc (
      .crc_in(crcp_first_q ? CRC_INIT : crc_q),
      .data(crcp_beat_q),
      .crc_out(crc_next)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_busy_q <= 1'b0;
      crc_job_q <= JOB_BUF;
      crc_buf_q <= {BUF_W{1'b0}};
      crc_step_q <= 8'd0;
      crc_q <= CRC_INIT;
      empty_crc_q <= {CRC_W{1'b0}};
      empty_crc_valid_q <= 1'b0;
      commit_crc_q <= {CRC_W{1'b0}};
    end else begin
      if (crc_busy_q) begin
        crc_step_q <= crc_step_q + 8'd1;
      end
      if (crc_finish) begin
        crc_busy_q <= 1'b0;
      end

      // Finish a job one cycle after its last beat was read
      if (crcp_valid_q) begin
        crc_q <= crc_next;
      end
      if (crcp_last_q) begin
        if (crcp_job_q == JOB_EMPTY) begin
          empty_crc_q <= ~crc_next;
          empty_crc_valid_q <= 1'b1;
        end else if (crcp_job_q == JOB_COMMIT) begin
          commit_crc_q <= ~crc_next;
        end
      end

      // Start the next job in the cycle the last one finishes
      if (crcq_pop) begin
        crc_busy_q <= 1'b1;
        crc_job_q  <= crcq_entry[BUF_W+:JOB_W];
        crc_buf_q  <= crcq_entry[BUF_W-1:0];
        crc_step_q <= 8'd0;
      end
    end
  end

  wire crc_buf_done = crcp_last_q && (crcp_job_q == JOB_BUF);

  // CRC of each buffer for its spare beat
  reg [CRC_W-1:0] buf_crc_q[0:NUM_BUFS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (b = 0; b < NUM_BUFS; b = b + 1) begin
        buf_crc_q[b] <= {CRC_W{1'b0}};
      end
    end else if (crc_buf_done) begin
      buf_crc_q[crcp_buf_q] <= ~crc_next;
    end
  end

  // Send queue in CRC completion order
  wire sendq_valid;
  wire [BUF_W-1:0] sendq_buf;
  wire sendq_pop;

  iol_fifo #(
      .WIDTH(BUF_W),
      .DEPTH(NUM_BUFS)
  ) u_sendq (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(crc_buf_done),
      .in_ready(sendq_in_ready),
      .in_data(crcp_buf_q),
      .out_valid(sendq_valid),
      .out_ready(sendq_pop),
      .out_data(sendq_buf),
      .count(sendq_count)
  );

  // ---------------------------------------------------------------------------
  // Allocate, program and stream page pairs

  reg [IST_W-1:0] iss_q;
  reg [SST_W-1:0] str_q;
  reg iss_commit_q;
  reg str_commit_q;
  reg commit_issued_q;
  reg [PTAG_W-1:0] str_tag_q;
  reg [DIE_W-1:0] die_q;
  reg [PFA_W-1:0] pair_pfa_q;
  reg [PTAG_W-1:0] ptag_q;
  reg ptag_busy_q[0:NUM_PTAGS-1];
  reg [PFA_W-1:0] ptag_pfa_q[0:NUM_PTAGS-1];
  reg [4:0] ptag_count_q;

  // Beat generator
  reg [2:0] gen_slot_q;
  reg [3:0] gen_next_q;
  reg [7:0] gen_beat_q;
  reg gen_have_q;
  reg [JOB_W-1:0] gen_job_q;
  reg [BUF_W-1:0] gen_buf_q;
  reg gen_done_q;

  wire last_die = (die_q == NUM_DIES[DIE_W-1:0] - 1'b1);
  wire [NTAG_W-1:0] my_ptag = {NCLIENT_POWER, 1'b1, ptag_q};
  wire [NTAG_W-1:0] stream_ptag = {NCLIENT_POWER, 1'b1, str_tag_q};
  wire pipeline_empty = fill_idle && !filling_any && !crc_busy_q && !crcp_valid_q && !crcq_valid;
  wire image_idle = sweep_done && pipeline_empty;

  // Skip a die that still has an unfinished page pair of the drain. A second page pair
  // of its block could otherwise reach the channel after the first had failed, and a
  // block whose program failed takes no further program.
  reg [NUM_DIES-1:0] die_pending_mask;
  integer pending_index;
  always @(*) begin
    die_pending_mask = {NUM_DIES{1'b0}};
    for (pending_index = 0; pending_index < NUM_PTAGS; pending_index = pending_index + 1) begin
      if (ptag_busy_q[pending_index]) begin
        die_pending_mask[ptag_pfa_q[pending_index][PFA_DIE_LSB+:DIE_W]] = 1'b1;
      end
    end
  end

  // Also skip a die that is busy with a kept program or with reads while another die is
  // idle. The stream waits for the pull of its page pair, so one die that holds the
  // pair back would stall the whole image.
  wire [NUM_DIES-1:0] die_free_mask = die_idle & ~die_pending_mask;
  wire die_pending = die_pending_mask[die_q];
  wire die_skip = die_pending || (!die_idle[die_q] && (|die_free_mask));

  assign alloc_valid = (iss_q == IST_ALLOC) && !die_skip;
  assign alloc_die   = die_q;
  // Take any free tag, because programs complete out of order when a die was still busy
  reg tag_free_any;
  reg [PTAG_W-1:0] tag_free;
  always @(*) begin
    tag_free_any = 1'b0;
    tag_free = {PTAG_W{1'b0}};
    for (i = NUM_PTAGS - 1; i >= 0; i = i - 1) begin
      if (!ptag_busy_q[i]) begin
        tag_free_any = 1'b1;
        tag_free = i[PTAG_W-1:0];
      end
    end
  end
  reg tag_ok_q;

  assign prg_valid = (iss_q == IST_CMD) && tag_ok_q;
  assign prg_pfa = pair_pfa_q;
  assign prg_tag = my_ptag;
  assign pull_ready = (str_q == SST_PULL) && pull_valid && (pull_tag == stream_ptag);

  // Output skid: beats are read one cycle ahead
  wire out_in_ready;
  wire [2:0] out_count;
  localparam OUT_DEPTH = 4;
  reg gen_rd_q;
  reg [DATA_W-1:0] gen_fixed_q;
  reg gen_use_ram_q;
  reg gen_last_q;

  // Decide the source of the next slot
  wire slot_start = (str_q == SST_STREAM) && !gen_next_q[3] && (!gen_have_q || gen_slot_end);
  wire slot_from_buf = slot_start && !str_commit_q && sendq_valid;
  wire slot_empty = slot_start && (str_commit_q ? (gen_next_q != 4'd0) :
      (!sendq_valid && pipeline_empty));
  wire slot_commit = slot_start && str_commit_q && (gen_next_q == 4'd0);
  assign sendq_pop = slot_from_buf;
  assign stream_starved = slot_start && !str_commit_q && !sendq_valid && !filling_any &&
      !crc_busy_q && !crcp_valid_q && !crcq_valid;

  // Generate one beat per cycle while the skid has room
  wire gen_step = gen_have_q && (out_count + {2'b0, gen_rd_q} < 3'd3);
  wire [BEAT_IDX_W-1:0] gen_data_beat = gen_beat_q[BEAT_IDX_W-1:0] - 7'd2;
  assign gen_slot_end = gen_step && (gen_beat_q == PACKET_BEATS[7:0] - 8'd1);
  wire gen_is_header = (gen_job_q == JOB_BUF) && gen_packed &&
      (gen_data_beat >= HDR_FIRST_BEAT[BEAT_IDX_W-1:0]) &&
      (gen_data_beat < HDR_FIRST_BEAT[BEAT_IDX_W-1:0] + HDR_BEATS[BEAT_IDX_W-1:0]);
  wire [BEAT_IDX_W-1:0] gen_hdr_offset = gen_data_beat - HDR_FIRST_BEAT[BEAT_IDX_W-1:0];
  wire [3:0] gen_hdr_index = gen_hdr_offset[3:0];
  wire gen_carried = (gen_beat_q >= 8'd2) && beat_carried(
      gen_job_q, gen_packed, gen_lmask, gen_count, gen_data_beat[BEAT_IDX_W-1:1]
  );
  wire [CRC_W-1:0] gen_crc = (gen_job_q == JOB_BUF) ? buf_crc_q[gen_buf_q] :
      (gen_job_q == JOB_COMMIT) ? commit_crc_q : empty_crc_q;

  reg [DATA_W-1:0] gen_fixed;
  always @(*) begin
    if (gen_beat_q == 8'd0) begin
      gen_fixed = job_spare0(gen_job_q, gen_packed, gen_lfn, gen_lmask, gen_count, image_seq,
                             frame_total_q);
    end else if (gen_beat_q == 8'd1) begin
      gen_fixed = spare1((gen_job_q == JOB_BUF) ? gen_poison : {POISON_W{1'b0}}, gen_crc);
    end else if (gen_is_header) begin
      gen_fixed = header_beat(gen_headers, gen_count, gen_hdr_index);
    end else begin
      gen_fixed = {DATA_W{1'b0}};
    end
  end

  assign send_rd_en   = gen_step && gen_carried;
  assign send_rd_addr = {gen_buf_q, gen_data_beat};

  wire [DATA_W-1:0] out_beat = gen_use_ram_q ? send_rd_data : gen_fixed_q;

  iol_fifo #(
      .WIDTH(DATA_W + 1),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(gen_rd_q),
      .in_ready(out_in_ready),
      .in_data({out_beat, gen_last_q}),
      .out_valid(wd_valid),
      .out_ready(wd_ready),
      .out_data({wd_data, wd_last}),
      .count(out_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_rd_q <= 1'b0;
      gen_fixed_q <= {DATA_W{1'b0}};
      gen_use_ram_q <= 1'b0;
      gen_last_q <= 1'b0;
    end else begin
      gen_rd_q <= gen_step;
      gen_fixed_q <= gen_fixed;
      gen_use_ram_q <= gen_carried && !gen_is_header;
      gen_last_q <= gen_slot_end;
    end
  end

  wire alloc_ok = (iss_q == IST_ALLOC_WAIT) && alloc_rsp_valid && alloc_rsp_ok;
  wire alloc_fail = (iss_q == IST_ALLOC_WAIT) && alloc_rsp_valid && !alloc_rsp_ok;
  wire prg_fire = prg_valid && prg_ready;

  // Issue the next command while slot 7 of the current pair streams, so that its pull follows at once
  wire slot7_bound = (str_q == SST_STREAM) && !str_commit_q && (gen_slot_q == 3'd7) && gen_have_q;
  wire issue_image = active && empty_crc_valid_q && sendq_valid && ((str_q == SST_IDLE) || slot7_bound);
  wire issue_commit = image_done_q && commit_ready_q && !commit_issued_q && tail_done && (str_q == SST_IDLE);
  wire handoff = (iss_q == IST_ISSUED) && (str_q == SST_IDLE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_q <= IST_IDLE;
      str_q <= SST_IDLE;
      die_q <= {DIE_W{1'b0}};
      pair_pfa_q <= {PFA_W{1'b0}};
      iss_commit_q <= 1'b0;
      str_commit_q <= 1'b0;
      commit_issued_q <= 1'b0;
      ptag_q <= {PTAG_W{1'b0}};
      tag_ok_q <= 1'b0;
      str_tag_q <= {PTAG_W{1'b0}};
      gen_slot_q <= 3'd0;
      gen_next_q <= 4'd0;
      gen_beat_q <= 8'd0;
      gen_have_q <= 1'b0;
      gen_job_q <= JOB_BUF;
      gen_buf_q <= {BUF_W{1'b0}};
      gen_done_q <= 1'b0;
      commit_sent_q <= 1'b0;
    end else begin
      // Allocate and command page pairs
      case (iss_q)
        IST_IDLE: begin
          if (issue_image || issue_commit) begin
            iss_commit_q <= !issue_image;
            commit_issued_q <= commit_issued_q || !issue_image;
            iss_q <= IST_ALLOC;
          end
        end
        IST_ALLOC: begin
          if (die_skip) begin
            die_q <= last_die ? {DIE_W{1'b0}} : die_q + 1'b1;
          end else if (alloc_ready) begin
            iss_q <= IST_ALLOC_WAIT;
          end
        end
        IST_ALLOC_WAIT: begin
          if (alloc_ok) begin
            pair_pfa_q <= alloc_rsp_pfa;
            iss_q <= IST_CMD;
          end else if (alloc_fail) begin
            die_q <= last_die ? {DIE_W{1'b0}} : die_q + 1'b1;
            iss_q <= IST_ALLOC;
          end
        end
        IST_CMD: begin
          if (!tag_ok_q) begin
            ptag_q   <= tag_free;
            tag_ok_q <= tag_free_any;
          end
          if (prg_fire) begin
            tag_ok_q <= 1'b0;
            die_q <= last_die ? {DIE_W{1'b0}} : die_q + 1'b1;
            iss_q <= IST_ISSUED;
          end
        end
        default: begin
          if (handoff) begin
            iss_q <= IST_IDLE;
          end
        end
      endcase

      // Stream the commanded pair
      case (str_q)
        SST_IDLE: begin
          if (handoff) begin
            str_q <= SST_PULL;
            str_tag_q <= ptag_q;
            str_commit_q <= iss_commit_q;
          end
        end
        SST_PULL: begin
          if (pull_ready) begin
            str_q <= SST_STREAM;
            gen_next_q <= 4'd0;
            gen_done_q <= 1'b0;
          end
        end
        default: begin
          if (gen_done_q && !gen_rd_q && (out_count == 3'd0)) begin
            str_q <= SST_IDLE;
            if (str_commit_q) begin
              commit_sent_q <= 1'b1;
            end
          end
        end
      endcase

      // Bind a source to each slot, back to back with the slot before
      if (slot_from_buf || slot_empty || slot_commit) begin
        gen_have_q <= 1'b1;
        gen_job_q  <= slot_from_buf ? JOB_BUF : slot_commit ? JOB_COMMIT : JOB_EMPTY;
        gen_buf_q  <= sendq_buf;
        gen_beat_q <= 8'd0;
        gen_slot_q <= gen_next_q[2:0];
        gen_next_q <= gen_next_q + 4'd1;
      end else if (gen_step) begin
        gen_beat_q <= gen_beat_q + 8'd1;
        if (gen_slot_end) begin
          gen_have_q <= 1'b0;
          if (gen_next_q[3]) begin
            gen_done_q <= 1'b1;
          end
        end
      end
    end
  end

  // Count image frames and hand the commit record to the CRC pass
  assign commit_job = image_done_q && !commit_queued_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_total_q <= 32'd0;
      image_done_q <= 1'b0;
      commit_queued_q <= 1'b0;
      commit_ready_q <= 1'b0;
      empty_job_q <= 1'b0;
    end else begin
      empty_job_q <= start_pulse;
      if (slot_from_buf) begin
        frame_total_q <= frame_total_q + 32'd1;
      end
      if (image_idle && !sendq_valid && (iss_q == IST_IDLE) && (str_q == SST_IDLE) && active &&
          !image_done_q) begin
        image_done_q <= 1'b1;
      end
      if (commit_taken) begin
        commit_queued_q <= 1'b1;
      end
      if (crcp_last_q && (crcp_job_q == JOB_COMMIT)) begin
        commit_ready_q <= 1'b1;
      end
    end
  end

  // Program results
  wire [PTAG_W-1:0] cpl_index = cpl_tag[PTAG_W-1:0];
  reg pres_valid_q;
  reg [PFA_W-1:0] pres_pfa_q;
  reg pres_pass_q;

  assign pres_valid = pres_valid_q;
  assign pres_pfa = pres_pfa_q;
  assign pres_pass = pres_pass_q;

  // Log a failed image page pair or commit record with its page pair
  assign err_valid = pres_valid_q && !pres_pass_q;
  assign err_code = ERR_PROGRAM_FAIL;
  assign err_info = {
    {(ERR_INFO_W - PFA_W) {1'b0}}, pres_pfa_q[PFA_W-1:FRAME_IDX_W], {FRAME_IDX_W{1'b0}}
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_PTAGS; i = i + 1) begin
        ptag_busy_q[i] <= 1'b0;
        ptag_pfa_q[i]  <= {PFA_W{1'b0}};
      end
      ptag_count_q <= 5'd0;
      pres_valid_q <= 1'b0;
      pres_pfa_q <= {PFA_W{1'b0}};
      pres_pass_q <= 1'b0;
      error_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      pres_valid_q <= cpl_valid;
      pres_pfa_q   <= ptag_pfa_q[cpl_index];
      pres_pass_q  <= cpl_pass;
      ptag_count_q <= ptag_count_q + {4'd0, prg_fire} - {4'd0, cpl_valid};
      if (cpl_valid) begin
        ptag_busy_q[cpl_index] <= 1'b0;
        if (!cpl_pass) begin
          error_q <= 1'b1;
        end
      end
      if (prg_fire) begin
        ptag_busy_q[ptag_q] <= 1'b1;
        ptag_pfa_q[ptag_q]  <= pair_pfa_q;
      end
      if (commit_sent_q && (ptag_count_q == 5'd0) && (str_q == SST_IDLE)) begin
        done_q <= 1'b1;
      end
    end
  end


  assign drain_done = done_q;
  // The buffer is marked once its last beat is read, and the send queue waits for the CRC itself
  assign crc_done = crc_finish && (crc_job_q == JOB_BUF);
  assign crc_buf = crc_buf_q;
  assign gen_release = gen_slot_end && (gen_job_q == JOB_BUF);
  assign gen_buf = gen_buf_q;

  wire unused_send = &{1'b0, crcq_in_ready, crcq_count, sendq_in_ready, sendq_count, out_in_ready,
      error_q, cpl_tag[NTAG_W-1:PTAG_W], crc_hdr_offset[BEAT_IDX_W-1:4],
      gen_hdr_offset[BEAT_IDX_W-1:4]};

endmodule
