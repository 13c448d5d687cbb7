// System page pair writer

module iol_power_sys_write (
    clk,
    rst_n,
    // requests
    sys_req_valid,
    sys_req_ready,
    sys_req_pfa,
    sys_req_tag,
    sys_req_wrap,
    sys_abort,
    sys_cur_tag,
    // frame fields of the current request
    sys_fetch_index,
    sys_fetch_addr,
    sys_fetch_zero,
    sys_build_index,
    sys_build_spare0,
    sys_build_spare1,
    sys_build_halves,
    // results
    sys_streamed_valid,
    sys_streamed_tag,
    sys_done_valid,
    sys_done_tag,
    sys_done_pass,
    // dies with a power-unit program in flight
    sys_die_hold,
    sys_die_busy,
    // DRAM reads
    sys_dmq_valid,
    sys_dmq_ready,
    sys_dmq_addr,
    sys_dmq_len,
    sys_dmq_tag,
    sys_dmr_valid,
    sys_dmr_data,
    sys_dmr_tag,
    // program
    sys_prg_valid,
    sys_prg_ready,
    sys_prg_pfa,
    sys_prg_tag,
    sys_pull_valid,
    sys_pull_tag,
    sys_pull_ready,
    sys_wd_valid,
    sys_wd_ready,
    sys_wd_data,
    sys_wd_last,
    sys_cpl_valid,
    sys_cpl_tag,
    sys_cpl_pass,
    // program results to the block manager
    sys_pres_valid,
    sys_pres_pfa,
    sys_pres_pass
);

  parameter NUM_DIES = 16;

  `include "iol_defs.vh"
  `include "iol_nand.vh"

  localparam SYS_TAG_W = 2;
  localparam HALF_W = DATA_W / 2;
  localparam HALVES_W = 9;
  localparam BEAT_IDX_W = 7;
  localparam STEP_W = 8;
  localparam JOB_W = 4;
  localparam NUM_BUFS = 2;
  localparam BURST_IDX_W = 4;
  localparam BURST_BEATS = 16;
  localparam RECV_W = 8;
  localparam REL_W = 9;
  localparam OUT_DEPTH = 4;
  localparam OUT_COUNT_W = 3;
  localparam [CRC_W-1:0] CRC_INIT = {CRC_W{1'b1}};
  localparam [STEP_W-1:0] LAST_STEP = PACKET_BEATS - 1;

  // DRAM tag: bit 6 names this engine, bit 4 the buffer, bits 3:0 the burst
  localparam TAG_BUF_BIT = 4;

  // Request steps
  localparam ST_W = 3;
  localparam [ST_W-1:0] ST_IDLE = 3'd0;
  localparam [ST_W-1:0] ST_CRC = 3'd1;
  localparam [ST_W-1:0] ST_CMD = 3'd2;
  localparam [ST_W-1:0] ST_PULL = 3'd3;
  localparam [ST_W-1:0] ST_STREAM = 3'd4;
  localparam [ST_W-1:0] ST_DRAIN = 3'd5;

  // Buffer states
  localparam [1:0] BUF_FREE = 2'd0;
  localparam [1:0] BUF_FILL = 2'd1;
  localparam [1:0] BUF_READY = 2'd2;

  input clk;
  input rst_n;

  input sys_req_valid;
  output sys_req_ready;
  input [PFA_W-1:0] sys_req_pfa;
  input [SYS_TAG_W-1:0] sys_req_tag;
  input [DRAM_ADDR_W-1:0] sys_req_wrap;
  input sys_abort;
  output [SYS_TAG_W-1:0] sys_cur_tag;

  output [FRAME_IDX_W-1:0] sys_fetch_index;
  input [DRAM_ADDR_W-1:0] sys_fetch_addr;
  input sys_fetch_zero;
  output [FRAME_IDX_W-1:0] sys_build_index;
  input [DATA_W-1:0] sys_build_spare0;
  input [DATA_W-1:0] sys_build_spare1;
  input [HALVES_W-1:0] sys_build_halves;

  output sys_streamed_valid;
  output [SYS_TAG_W-1:0] sys_streamed_tag;
  output sys_done_valid;
  output [SYS_TAG_W-1:0] sys_done_tag;
  output sys_done_pass;

  input [NUM_DIES-1:0] sys_die_hold;
  output [NUM_DIES-1:0] sys_die_busy;

  output sys_dmq_valid;
  input sys_dmq_ready;
  output [DRAM_ADDR_W-1:0] sys_dmq_addr;
  output [DLEN_W-1:0] sys_dmq_len;
  output [TAG_W-1:0] sys_dmq_tag;
  input sys_dmr_valid;
  input [DATA_W-1:0] sys_dmr_data;
  input [TAG_W-1:0] sys_dmr_tag;

  output sys_prg_valid;
  input sys_prg_ready;
  output [PFA_W-1:0] sys_prg_pfa;
  output [NTAG_W-1:0] sys_prg_tag;
  input sys_pull_valid;
  input [NTAG_W-1:0] sys_pull_tag;
  output sys_pull_ready;
  output sys_wd_valid;
  input sys_wd_ready;
  output [DATA_W-1:0] sys_wd_data;
  output sys_wd_last;
  input sys_cpl_valid;
  input [NTAG_W-1:0] sys_cpl_tag;
  input sys_cpl_pass;

  output sys_pres_valid;
  output [PFA_W-1:0] sys_pres_pfa;
  output sys_pres_pass;

  integer b;
  integer m;
  integer die_index;

  // Request state
  reg [ST_W-1:0] st_q;
  reg [PFA_W-1:0] pfa_q;
  reg [SYS_TAG_W-1:0] tag_q;
  reg [DRAM_ADDR_W-1:0] wrap_q;
  reg aborted_q;
  reg [CRC_W-1:0] frame_crc_q[0:FRAMES_PER_PAIR-1];

  wire [DIE_W-1:0] die = pfa_q[PFA_DIE_LSB+:DIE_W];
  wire [NTAG_W-1:0] my_ptag = {NCLIENT_POWER, 1'b0, die};

  assign sys_req_ready = (st_q == ST_IDLE);
  assign sys_cur_tag = tag_q;
  wire req_take = sys_req_valid && sys_req_ready;

  // Buffers
  reg [1:0] buf_state_q[0:NUM_BUFS-1];
  reg buf_zero_q[0:NUM_BUFS-1];
  reg buf_odd_q[0:NUM_BUFS-1];
  reg [BURST_IDX_W-1:0] buf_skip_q[0:NUM_BUFS-1];
  reg [RECV_W-1:0] buf_recv_q[0:NUM_BUFS-1];
  reg [RECV_W-1:0] buf_need_q[0:NUM_BUFS-1];
  reg [BURST_IDX_W-1:0] burst_beat_q[0:NUM_BUFS-1][0:BURST_BEATS-1];

  // Fetch: load the frame fields, then issue the bursts that cover the frame
  localparam FE_W = 2;
  localparam [FE_W-1:0] FE_IDLE = 2'd0;
  localparam [FE_W-1:0] FE_LOAD = 2'd1;
  localparam [FE_W-1:0] FE_ISSUE = 2'd2;

  reg [FE_W-1:0] fe_q;
  reg [JOB_W:0] fe_job_q;
  reg fe_buf_q;
  reg [DRAM_ADDR_W-1:0] fe_base_q;
  reg [BURST_IDX_W-1:0] fe_burst_q;
  reg [BURST_IDX_W-1:0] fe_last_q;
  reg fe_abort_q;

  wire fe_free = (buf_state_q[fe_buf_q] == BUF_FREE);
  wire fe_more = !fe_job_q[JOB_W] && (st_q != ST_IDLE) && (st_q != ST_DRAIN);
  wire [BURST_IDX_W-1:0] load_skip = sys_fetch_addr[8:5];
  wire load_odd = sys_fetch_addr[4];
  wire load_extra = (load_skip != {BURST_IDX_W{1'b0}}) || load_odd;

  assign sys_fetch_index = fe_job_q[FRAME_IDX_W-1:0];

  // Burst addresses wrap inside the request's window
  wire [DRAM_ADDR_W-1:0] burst_offset = {{(DRAM_ADDR_W - BURST_IDX_W - 9) {1'b0}}, fe_burst_q, 9'd0};
  wire [DRAM_ADDR_W-1:0] burst_addr = (fe_base_q & ~wrap_q) | ((fe_base_q + burst_offset) & wrap_q);

  assign sys_dmq_valid = (fe_q == FE_ISSUE);
  assign sys_dmq_addr = burst_addr;
  assign sys_dmq_len = 4'd15;
  assign sys_dmq_tag = {2'b01, 1'b0, fe_buf_q, fe_burst_q};
  wire burst_take = sys_dmq_valid && sys_dmq_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_q <= FE_IDLE;
      fe_job_q <= {(JOB_W + 1) {1'b0}};
      fe_buf_q <= 1'b0;
      fe_base_q <= {DRAM_ADDR_W{1'b0}};
      fe_burst_q <= {BURST_IDX_W{1'b0}};
      fe_last_q <= {BURST_IDX_W{1'b0}};
    end else begin
      case (fe_q)
        FE_IDLE: begin
          if (req_take) begin
            fe_job_q <= {(JOB_W + 1) {1'b0}};
            fe_buf_q <= 1'b0;
          end else if (fe_more && fe_free && !fe_abort_q) begin
            fe_q <= FE_LOAD;
          end
        end
        FE_LOAD: begin
          fe_base_q <= {sys_fetch_addr[DRAM_ADDR_W-1:9], 9'd0};
          fe_burst_q <= {BURST_IDX_W{1'b0}};
          fe_last_q <= load_extra ? 4'd8 : 4'd7;
          if (sys_fetch_zero) begin
            fe_job_q <= fe_job_q + 1'b1;
            fe_buf_q <= !fe_buf_q;
            fe_q <= FE_IDLE;
          end else begin
            fe_q <= FE_ISSUE;
          end
        end
        default: begin
          if (burst_take) begin
            fe_burst_q <= fe_burst_q + 1'b1;
            if (fe_burst_q == fe_last_q) begin
              fe_job_q <= fe_job_q + 1'b1;
              fe_buf_q <= !fe_buf_q;
              fe_q <= FE_IDLE;
            end
          end
        end
      endcase
    end
  end

  // Register the DRAM read return
  reg dmr_valid_q;
  reg [TAG_W-1:0] dmr_tag_q;
  reg [DATA_W-1:0] dmr_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dmr_valid_q <= 1'b0;
      dmr_tag_q   <= {TAG_W{1'b0}};
    end else begin
      dmr_valid_q <= sys_dmr_valid;
      if (sys_dmr_valid) begin
        dmr_tag_q <= sys_dmr_tag;
      end
    end
  end

  always @(posedge clk) begin
    if (sys_dmr_valid) begin
      dmr_data_q <= sys_dmr_data;
    end
  end

  // Place each returned beat: an odd start moves every 16-byte half down by one
  wire ret_buf = dmr_tag_q[TAG_BUF_BIT];
  wire [BURST_IDX_W-1:0] ret_burst = dmr_tag_q[BURST_IDX_W-1:0];
  wire [BURST_IDX_W-1:0] ret_beat = burst_beat_q[ret_buf][ret_burst];
  wire ret_odd = buf_odd_q[ret_buf];
  wire [REL_W-1:0] ret_pos = {1'b0, ret_burst, ret_beat};
  wire [REL_W-1:0] ret_skip = {{(REL_W - BURST_IDX_W) {1'b0}}, buf_skip_q[ret_buf]};
  wire ret_inside = (ret_pos >= ret_skip);
  wire [REL_W-1:0] ret_rel = ret_pos - ret_skip;
  wire ret_low = ret_inside && (ret_rel < 9'd128);
  wire ret_high = ret_inside && (ret_odd ? ((ret_rel != 9'd0) && (ret_rel <= 9'd128)) : (ret_rel < 9'd128));
  wire [REL_W-1:0] ret_high_rel = ret_odd ? ret_rel - 1'b1 : ret_rel;

  wire lo_wr_en = dmr_valid_q && ret_low;
  wire [BEAT_IDX_W-1:0] lo_wr_addr = ret_rel[BEAT_IDX_W-1:0];
  wire [HALF_W-1:0] lo_wr_data = ret_odd ? dmr_data_q[DATA_W-1:HALF_W] : dmr_data_q[HALF_W-1:0];
  wire hi_wr_en = dmr_valid_q && ret_high;
  wire [BEAT_IDX_W-1:0] hi_wr_addr = ret_high_rel[BEAT_IDX_W-1:0];
  wire [HALF_W-1:0] hi_wr_data = ret_odd ? dmr_data_q[HALF_W-1:0] : dmr_data_q[DATA_W-1:HALF_W];

  // Generator: spare beats, then the data beats of the head buffer
  reg [JOB_W:0] gen_job_q;
  reg gen_buf_q;
  reg gen_active_q;
  reg [STEP_W-1:0] gen_step_q;
  reg [DATA_W-1:0] gen_spare0_q;
  reg [DATA_W-1:0] gen_spare1_q;
  reg [HALVES_W-1:0] gen_halves_q;
  reg gen_zero_q;
  reg gen_load_q;
  wire out_in_ready;
  wire [OUT_COUNT_W-1:0] out_count;
  reg g1_valid_q;

  wire gen_pass2 = gen_job_q[FRAME_IDX_W];
  wire [FRAME_IDX_W-1:0] gen_frame = gen_job_q[FRAME_IDX_W-1:0];
  wire head_ready = (buf_state_q[gen_buf_q] == BUF_READY) && !gen_job_q[JOB_W];
  wire gen_may_start = head_ready && !gen_active_q && !gen_load_q &&
      (!gen_pass2 || (st_q == ST_STREAM));
  wire out_room = out_count < (OUT_DEPTH[OUT_COUNT_W-1:0] - 3'd1 - {2'd0, g1_valid_q});
  wire gen_step = gen_active_q && (!gen_pass2 || out_room);
  wire gen_end = gen_step && (gen_step_q == LAST_STEP);
  wire gen_data = (gen_step_q >= 8'd2);
  wire [BEAT_IDX_W-1:0] gen_beat = gen_step_q[BEAT_IDX_W-1:0] - 7'd2;
  wire [HALVES_W-1:0] gen_half = {1'b0, gen_beat, 1'b0};

  assign sys_build_index = gen_frame;

  wire [HALF_W-1:0] lo_rd_data[0:NUM_BUFS-1];
  wire [HALF_W-1:0] hi_rd_data[0:NUM_BUFS-1];

  genvar g;
  generate
    for (g = 0; g < NUM_BUFS; g = g + 1) begin : g_buf
      iol_ram_1r1w #(
          .DEPTH(BEATS_PER_FRAME),
          .WIDTH(HALF_W)
      ) u_low (
          .clk(clk),
          .rd_en(gen_step && gen_data && (gen_buf_q == g)),
          .rd_addr(gen_beat),
          .rd_data(lo_rd_data[g]),
          .wr_en(lo_wr_en && (ret_buf == g)),
          .wr_addr(lo_wr_addr),
          .wr_data(lo_wr_data)
      );

      iol_ram_1r1w #(
          .DEPTH(BEATS_PER_FRAME),
          .WIDTH(HALF_W)
      ) u_high (
          .clk(clk),
          .rd_en(gen_step && gen_data && (gen_buf_q == g)),
          .rd_addr(gen_beat),
          .rd_data(hi_rd_data[g]),
          .wr_en(hi_wr_en && (ret_buf == g)),
          .wr_addr(hi_wr_addr),
          .wr_data(hi_wr_data)
      );
    end
  endgenerate

  // Stage 1: the beat read, with its fill of ones past the last half
  reg g1_pass2_q;
  reg g1_first_q;
  reg g1_last_q;
  reg g1_spare0_q;
  reg g1_spare1_q;
  reg g1_zero_q;
  reg g1_buf_q;
  reg g1_ones_lo_q;
  reg g1_ones_hi_q;
  reg [FRAME_IDX_W-1:0] g1_frame_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g1_valid_q <= 1'b0;
      g1_pass2_q <= 1'b0;
      g1_first_q <= 1'b0;
      g1_last_q <= 1'b0;
      g1_spare0_q <= 1'b0;
      g1_spare1_q <= 1'b0;
      g1_zero_q <= 1'b0;
      g1_buf_q <= 1'b0;
      g1_ones_lo_q <= 1'b0;
      g1_ones_hi_q <= 1'b0;
      g1_frame_q <= {FRAME_IDX_W{1'b0}};
    end else begin
      g1_valid_q <= gen_step;
      g1_pass2_q <= gen_pass2;
      g1_first_q <= (gen_step_q == 8'd0);
      g1_last_q <= (gen_step_q == LAST_STEP);
      g1_spare0_q <= (gen_step_q == 8'd0);
      g1_spare1_q <= (gen_step_q == 8'd1);
      g1_zero_q <= gen_zero_q;
      g1_buf_q <= gen_buf_q;
      g1_ones_lo_q <= (gen_half >= gen_halves_q);
      g1_ones_hi_q <= (gen_half + 1'b1 >= gen_halves_q);
      g1_frame_q <= gen_frame;
    end
  end

  reg [DATA_W-1:0] g1_spare1;
  reg [DATA_W-1:0] g1_beat;

  always @(*) begin
    g1_spare1 = gen_spare1_q;
    g1_spare1[SP1_CRC_LSB+:CRC_W] = g1_pass2_q ? frame_crc_q[g1_frame_q] : {CRC_W{1'b0}};
    if (g1_spare0_q) begin
      g1_beat = gen_spare0_q;
    end else if (g1_spare1_q) begin
      g1_beat = g1_spare1;
    end else if (g1_zero_q) begin
      g1_beat = {DATA_W{1'b0}};
    end else begin
      g1_beat = {
        g1_ones_hi_q ? {HALF_W{1'b1}} : hi_rd_data[g1_buf_q],
        g1_ones_lo_q ? {HALF_W{1'b1}} : lo_rd_data[g1_buf_q]
      };
    end
  end

  // Stage 2 of the first pass: CRC-32C of the packet, spare beats first
  reg crc_valid_q;
  reg crc_first_q;
  reg crc_last_q;
  reg [FRAME_IDX_W-1:0] crc_frame_q;
  reg [DATA_W-1:0] crc_beat_q;
  reg [CRC_W-1:0] crc_q;
  wire [CRC_W-1:0] crc_next;

  iol_crc32c_256 u_crc (
      .crc_in(crc_first_q ? CRC_INIT : crc_q),
      .data(crc_beat_q),
      .crc_out(crc_next)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_valid_q <= 1'b0;
      crc_first_q <= 1'b0;
      crc_last_q <= 1'b0;
      crc_frame_q <= {FRAME_IDX_W{1'b0}};
      crc_q <= CRC_INIT;
      for (b = 0; b < FRAMES_PER_PAIR; b = b + 1) begin
        frame_crc_q[b] <= {CRC_W{1'b0}};
      end
    end else begin
      crc_valid_q <= g1_valid_q && !g1_pass2_q;
      crc_first_q <= g1_first_q;
      crc_last_q  <= g1_last_q;
      crc_frame_q <= g1_frame_q;
      if (crc_valid_q) begin
        crc_q <= crc_next;
      end
      if (crc_valid_q && crc_last_q) begin
        frame_crc_q[crc_frame_q] <= ~crc_next;
      end
    end
  end

  always @(posedge clk) begin
    crc_beat_q <= g1_beat;
  end

  wire crc_idle = !gen_active_q && !gen_load_q && !g1_valid_q && !crc_valid_q;

  // Stage 2 of the second pass: the program data queue
  iol_fifo #(
      .WIDTH(DATA_W + 1),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(g1_valid_q && g1_pass2_q),
      .in_ready(out_in_ready),
      .in_data({g1_beat, g1_last_q}),
      .out_valid(sys_wd_valid),
      .out_ready(sys_wd_ready),
      .out_data({sys_wd_data, sys_wd_last}),
      .count(out_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_job_q <= {(JOB_W + 1) {1'b0}};
      gen_buf_q <= 1'b0;
      gen_active_q <= 1'b0;
      gen_load_q <= 1'b0;
      gen_step_q <= {STEP_W{1'b0}};
      gen_zero_q <= 1'b0;
      gen_halves_q <= {HALVES_W{1'b0}};
    end else begin
      if (req_take) begin
        gen_job_q <= {(JOB_W + 1) {1'b0}};
        gen_buf_q <= 1'b0;
      end
      if (gen_may_start && !fe_abort_q) begin
        gen_load_q <= 1'b1;
      end
      if (gen_load_q) begin
        gen_load_q <= 1'b0;
        gen_active_q <= 1'b1;
        gen_step_q <= {STEP_W{1'b0}};
        gen_zero_q <= buf_zero_q[gen_buf_q];
        gen_halves_q <= sys_build_halves;
      end
      if (gen_step) begin
        gen_step_q <= gen_step_q + 1'b1;
      end
      if (gen_end) begin
        gen_active_q <= 1'b0;
        gen_job_q <= gen_job_q + 1'b1;
        gen_buf_q <= !gen_buf_q;
      end
    end
  end

  always @(posedge clk) begin
    if (gen_load_q) begin
      gen_spare0_q <= sys_build_spare0;
      gen_spare1_q <= sys_build_spare1;
    end
  end

  // Buffer states and beats received
  reg [NUM_BUFS-1:0] fill_start;

  always @(*) begin
    for (b = 0; b < NUM_BUFS; b = b + 1) begin
      fill_start[b] = (fe_q == FE_LOAD) && (fe_buf_q == b[0]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (b = 0; b < NUM_BUFS; b = b + 1) begin
        buf_state_q[b] <= BUF_FREE;
        buf_zero_q[b] <= 1'b0;
        buf_odd_q[b] <= 1'b0;
        buf_skip_q[b] <= {BURST_IDX_W{1'b0}};
        buf_recv_q[b] <= {RECV_W{1'b0}};
        buf_need_q[b] <= {RECV_W{1'b0}};
        for (m = 0; m < BURST_BEATS; m = m + 1) begin
          burst_beat_q[b][m] <= {BURST_IDX_W{1'b0}};
        end
      end
    end else begin
      for (b = 0; b < NUM_BUFS; b = b + 1) begin
        if (fill_start[b]) begin
          buf_state_q[b] <= sys_fetch_zero ? BUF_READY : BUF_FILL;
          buf_zero_q[b] <= sys_fetch_zero;
          buf_odd_q[b] <= load_odd;
          buf_skip_q[b] <= load_skip;
          buf_recv_q[b] <= {RECV_W{1'b0}};
          buf_need_q[b] <= load_extra ? 8'd144 : 8'd128;
          for (m = 0; m < BURST_BEATS; m = m + 1) begin
            burst_beat_q[b][m] <= {BURST_IDX_W{1'b0}};
          end
        end else if ((buf_state_q[b] == BUF_FILL) && (buf_recv_q[b] == buf_need_q[b])) begin
          buf_state_q[b] <= BUF_READY;
        end
        if (gen_end && (gen_buf_q == b[0])) begin
          buf_state_q[b] <= BUF_FREE;
        end
        if (st_q == ST_DRAIN) begin
          buf_state_q[b] <= BUF_FREE;
        end
      end
      if (dmr_valid_q) begin
        buf_recv_q[ret_buf] <= buf_recv_q[ret_buf] + 1'b1;
        burst_beat_q[ret_buf][ret_burst] <= ret_beat + 1'b1;
      end
    end
  end

  // Reads in flight, so that an abandoned request lets its beats land first
  localparam PENDING_W = 10;
  reg [PENDING_W-1:0] pending_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= {PENDING_W{1'b0}};
    end else begin
      pending_q <= pending_q + (burst_take ? 10'd16 : 10'd0) - {{(PENDING_W - 1) {1'b0}}, dmr_valid_q};
    end
  end

  // Per-die programs in flight
  reg [NUM_DIES-1:0] busy_q;
  reg [PFA_W-1:0] busy_pfa_q[0:NUM_DIES-1];
  reg [SYS_TAG_W-1:0] busy_tag_q[0:NUM_DIES-1];

  assign sys_die_busy = busy_q;
  assign sys_prg_valid = (st_q == ST_CMD) && !busy_q[die] && !sys_die_hold[die];
  assign sys_prg_pfa = pfa_q;
  assign sys_prg_tag = my_ptag;
  assign sys_pull_ready = (st_q == ST_PULL) && sys_pull_valid && (sys_pull_tag == my_ptag);
  wire prg_take = sys_prg_valid && sys_prg_ready;
  wire [DIE_W-1:0] cpl_die = sys_cpl_tag[DIE_W-1:0];
  wire stream_end = (st_q == ST_STREAM) && gen_job_q[JOB_W] && !g1_valid_q &&
      (out_count == {OUT_COUNT_W{1'b0}});

  // Request steps. An abort is taken only before the program command.
  reg prg_offered_q;
  wire abort_now = sys_abort && ((st_q == ST_CRC) || ((st_q == ST_CMD) && !sys_prg_valid && !prg_offered_q));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prg_offered_q <= 1'b0;
    end else begin
      prg_offered_q <= sys_prg_valid && !sys_prg_ready;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_q <= ST_IDLE;
      pfa_q <= {PFA_W{1'b0}};
      tag_q <= {SYS_TAG_W{1'b0}};
      wrap_q <= {DRAM_ADDR_W{1'b0}};
      aborted_q <= 1'b0;
      fe_abort_q <= 1'b0;
    end else begin
      case (st_q)
        ST_IDLE: begin
          aborted_q <= 1'b0;
          fe_abort_q <= 1'b0;
          if (req_take) begin
            pfa_q <= sys_req_pfa;
            tag_q <= sys_req_tag;
            wrap_q <= sys_req_wrap;
            st_q <= ST_CRC;
          end
        end
        ST_CRC: begin
          if (abort_now) begin
            fe_abort_q <= 1'b1;
            st_q <= ST_DRAIN;
          end else if (gen_job_q[FRAME_IDX_W] && crc_idle) begin
            st_q <= ST_CMD;
          end
        end
        ST_CMD: begin
          if (abort_now) begin
            fe_abort_q <= 1'b1;
            st_q <= ST_DRAIN;
          end else if (prg_take) begin
            st_q <= ST_PULL;
          end
        end
        ST_PULL: begin
          if (sys_pull_ready) begin
            st_q <= ST_STREAM;
          end
        end
        ST_STREAM: begin
          if (stream_end) begin
            st_q <= ST_IDLE;
          end
        end

        // Let the reads of an abandoned request land
        default: begin
          aborted_q <= 1'b1;
          if ((fe_q == FE_IDLE) && (pending_q == {PENDING_W{1'b0}}) && !dmr_valid_q && !gen_active_q &&
              !gen_load_q && !g1_valid_q && aborted_q) begin
            st_q <= ST_IDLE;
          end
        end
      endcase
    end
  end

  assign sys_streamed_valid = stream_end;
  assign sys_streamed_tag = tag_q;

  // Program results, and the answer of an abandoned request
  reg done_valid_q;
  reg [SYS_TAG_W-1:0] done_tag_q;
  reg done_pass_q;
  reg pres_valid_q;
  reg [PFA_W-1:0] pres_pfa_q;
  reg pres_pass_q;
  reg abort_owed_q;
  reg [SYS_TAG_W-1:0] abort_tag_q;
  wire abort_end = (st_q == ST_DRAIN) && (fe_q == FE_IDLE) && (pending_q == {PENDING_W{1'b0}}) &&
      !dmr_valid_q && !gen_active_q && !gen_load_q && !g1_valid_q && aborted_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= {NUM_DIES{1'b0}};
      for (die_index = 0; die_index < NUM_DIES; die_index = die_index + 1) begin
        busy_pfa_q[die_index] <= {PFA_W{1'b0}};
        busy_tag_q[die_index] <= {SYS_TAG_W{1'b0}};
      end
      done_valid_q <= 1'b0;
      done_tag_q <= {SYS_TAG_W{1'b0}};
      done_pass_q <= 1'b0;
      pres_valid_q <= 1'b0;
      pres_pfa_q <= {PFA_W{1'b0}};
      pres_pass_q <= 1'b0;
      abort_owed_q <= 1'b0;
      abort_tag_q <= {SYS_TAG_W{1'b0}};
    end else begin
      // An abandoned request is answered in a cycle without a program result
      if (abort_end) begin
        abort_owed_q <= 1'b1;
        abort_tag_q  <= tag_q;
      end else if (!sys_cpl_valid) begin
        abort_owed_q <= 1'b0;
      end
      done_valid_q <= sys_cpl_valid || abort_owed_q;
      done_tag_q   <= sys_cpl_valid ? busy_tag_q[cpl_die] : abort_tag_q;
      done_pass_q  <= sys_cpl_valid && sys_cpl_pass;
      pres_valid_q <= sys_cpl_valid;
      pres_pfa_q   <= busy_pfa_q[cpl_die];
      pres_pass_q  <= sys_cpl_pass;
      if (prg_take) begin
        busy_q[die] <= 1'b1;
        busy_pfa_q[die] <= pfa_q;
        busy_tag_q[die] <= tag_q;
      end
      if (sys_cpl_valid) begin
        busy_q[cpl_die] <= 1'b0;
      end
    end
  end

  assign sys_done_valid = done_valid_q;
  assign sys_done_tag = done_tag_q;
  assign sys_done_pass = done_pass_q;
  assign sys_pres_valid = pres_valid_q;
  assign sys_pres_pfa = pres_pfa_q;
  assign sys_pres_pass = pres_pass_q;

  // The room check keeps the queue from overflowing
  wire unused_sys = &{1'b0, out_in_ready, sys_cpl_tag[NTAG_W-1:DIE_W], sys_dmr_tag[TAG_W-1:TAG_BUF_BIT+1],
      sys_fetch_addr[3:0],
      ret_high_rel[REL_W-1:BEAT_IDX_W]};

endmodule
