// Miss handler packet receiver

module iol_miss_rx (
    clk,
    rst_n,
    // NAND read data
    sch_mis_rd_valid,
    mis_rd_ready,
    sch_mis_rd_data,
    sch_mis_rd_last,
    sch_mis_rd_user,
    // expected frame and read-around line of the packet
    rx_index,
    rx_client,
    rx_exp_lfn,
    rx_around_line,
    rx_last_try,
    // early fill start
    rx_head_valid,
    rx_head_buf,
    rx_head_poison,
    rx_buf_full,
    rx_fill_active,
    rx_fill_buf,
    rx_fill_next,
    // packet outcome
    rx_done_valid,
    rx_done_client,
    rx_done_index,
    rx_done_buf,
    rx_done_kind,
    // frame buffers
    fb_rd_en,
    fb_rd_addr,
    fb_rd_data,
    fb_free_valid,
    fb_free_id,
    fb_poison0,
    fb_poison1,
    // read-around capture
    rx_capt_beat0,
    rx_capt_beat1,
    rx_capt_poison,
    rx_capt_release,
    // error log
    mis_err_valid,
    mis_err_code,
    mis_err_info
);

  `include "iol_defs.vh"
  `include "iol_nand.vh"

  localparam INDEX_W = NTAG_W - NCLIENT_W;
  localparam BEAT_W = 8;
  localparam FB_ADDR_W = 8;
  localparam FB_DEPTH = 256;
  localparam [BEAT_W-1:0] FIRST_DATA_BEAT = 8'd2;
  localparam [CRC_W-1:0] CRC_INIT = 32'hFFFF_FFFF;

  // Packet outcomes
  localparam RXK_W = 2;
  localparam [RXK_W-1:0] RXK_GOOD = 2'd0;
  localparam [RXK_W-1:0] RXK_POISON = 2'd1;
  localparam [RXK_W-1:0] RXK_STALE = 2'd2;

  input clk;
  input rst_n;

  input sch_mis_rd_valid;
  output mis_rd_ready;
  input [DATA_W-1:0] sch_mis_rd_data;
  input sch_mis_rd_last;
  input [NRD_USER_W-1:0] sch_mis_rd_user;

  output [INDEX_W-1:0] rx_index;
  output [NCLIENT_W-1:0] rx_client;
  input [LFN_W-1:0] rx_exp_lfn;
  input [LINE_W-1:0] rx_around_line;
  input rx_last_try;

  output rx_head_valid;
  output rx_head_buf;
  output rx_head_poison;
  output [1:0] rx_buf_full;
  output rx_fill_active;
  output rx_fill_buf;
  output [BEAT_W-1:0] rx_fill_next;
  output rx_done_valid;
  output [NCLIENT_W-1:0] rx_done_client;
  output [INDEX_W-1:0] rx_done_index;
  output rx_done_buf;
  output [RXK_W-1:0] rx_done_kind;

  input fb_rd_en;
  input [FB_ADDR_W-1:0] fb_rd_addr;
  output [DATA_W-1:0] fb_rd_data;
  input fb_free_valid;
  input fb_free_id;
  output [POISON_W-1:0] fb_poison0;
  output [POISON_W-1:0] fb_poison1;

  output [DATA_W-1:0] rx_capt_beat0;
  output [DATA_W-1:0] rx_capt_beat1;
  output [1:0] rx_capt_poison;
  input rx_capt_release;

  output mis_err_valid;
  output [ERR_CODE_W-1:0] mis_err_code;
  output [ERR_INFO_W-1:0] mis_err_info;

  reg rx_init_q;
  reg rx_active_q;
  reg [BEAT_W-1:0] rx_beat_q;
  reg [NCLIENT_W-1:0] rx_client_q;
  reg [INDEX_W-1:0] rx_index_q;
  reg rx_uncorr_q;
  reg rx_buf_q;
  reg [1:0] rx_buf_busy_q;
  reg rx_capt_busy_q;
  reg rx_check_q;
  reg rx_head_q;
  reg rx_early_q;
  reg [1:0] rx_buf_full_q;
  reg [CRC_W-1:0] rx_crc_q;
  reg [CRC_W-1:0] rx_crc_stored_q;
  reg [SP0_LFN_W-1:0] rx_lfn_q;
  reg [SP0_TYPE_W-1:0] rx_type_q;
  reg [DATA_W-1:0] rx_capt0_q;
  reg [DATA_W-1:0] rx_capt1_q;
  reg [1:0] rx_capt_poison_q;
  reg [POISON_W-1:0] rx_poison_q[0:1];

  reg rx_done_valid_q;
  reg [NCLIENT_W-1:0] rx_done_client_q;
  reg [INDEX_W-1:0] rx_done_index_q;
  reg rx_done_buf_q;
  reg [RXK_W-1:0] rx_done_kind_q;
  reg rx_err_valid_q;
  reg [ERR_CODE_W-1:0] rx_err_code_q;
  reg [ERR_INFO_W-1:0] rx_err_info_q;
  reg [RXK_W-1:0] rx_kind;
  reg [ERR_CODE_W-1:0] rx_code;

  wire rx_any_free = !(&rx_buf_busy_q);
  wire rx_free_pick = rx_buf_busy_q[0];
  wire rx_ready = rx_init_q && (rx_active_q || (rx_any_free && !rx_capt_busy_q));
  wire rx_beat = sch_mis_rd_valid && rx_ready;
  wire rx_first = rx_beat && !rx_active_q;
  wire [NCLIENT_W-1:0] rx_user_client = sch_mis_rd_user[NRD_TAG_LSB+INDEX_W+:NCLIENT_W];
  wire [INDEX_W-1:0] rx_user_index = sch_mis_rd_user[NRD_TAG_LSB+:INDEX_W];

  // Zero the CRC field of spare beat 1
  wire [    DATA_W-1:0] rx_crc_data = (rx_beat_q == 8'd1) ?
      {{CRC_W{1'b0}}, sch_mis_rd_data[SP1_CRC_LSB-1:0]} : sch_mis_rd_data;
  wire [CRC_W-1:0] rx_crc_seed = rx_active_q ? rx_crc_q : CRC_INIT;
  wire [CRC_W-1:0] rx_crc_next;

  iol_crc32c_256 u_crc (
      .crc_in (rx_crc_seed),
      .data   (rx_crc_data),
      .crc_out(rx_crc_next)
  );

  // Check the spare fields
  wire rx_crc_ok = (~rx_crc_q) == rx_crc_stored_q;
  wire rx_erased = rx_type_q == PTYPE_ERASED;
  wire rx_lfn_ok = rx_lfn_q == {{(SP0_LFN_W - LFN_W) {1'b0}}, rx_exp_lfn};
  wire rx_type_ok = rx_type_q == PTYPE_DATA;

  // Start a fill at the head of its packet unless a mismatch there may still mean a retry
  wire rx_head_match = rx_lfn_ok && rx_type_ok;
  wire rx_head_start = rx_head_q && rx_client_q == NCLIENT_FILL &&
      (rx_uncorr_q || rx_head_match || rx_last_try);

  // Track the packet
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_init_q      <= 1'b0;
      rx_active_q    <= 1'b0;
      rx_beat_q      <= {BEAT_W{1'b0}};
      rx_client_q    <= {NCLIENT_W{1'b0}};
      rx_index_q     <= {INDEX_W{1'b0}};
      rx_uncorr_q    <= 1'b0;
      rx_buf_q       <= 1'b0;
      rx_buf_busy_q  <= 2'b00;
      rx_capt_busy_q <= 1'b0;
      rx_check_q     <= 1'b0;
      rx_head_q      <= 1'b0;
      rx_early_q     <= 1'b0;
      rx_buf_full_q  <= 2'b00;
    end else begin
      rx_init_q  <= 1'b1;
      rx_check_q <= rx_beat && sch_mis_rd_last;
      rx_head_q  <= rx_first;
      if (rx_head_q) begin
        rx_early_q <= rx_head_start;
      end

      if (rx_beat) begin
        rx_active_q <= !sch_mis_rd_last;
        rx_beat_q   <= sch_mis_rd_last ? {BEAT_W{1'b0}} : rx_beat_q + 1'b1;
      end

      if (rx_first) begin
        rx_client_q <= rx_user_client;
        rx_index_q  <= rx_user_index;
        rx_uncorr_q <= sch_mis_rd_user[NRD_UNCORR_BIT];
      end

      // Free buffers of dropped packets and of finished writes
      if (rx_check_q && rx_client_q == NCLIENT_FILL && rx_kind != RXK_GOOD && !rx_early_q) begin
        rx_buf_busy_q[rx_buf_q] <= 1'b0;
      end
      if (fb_free_valid) begin
        rx_buf_busy_q[fb_free_id] <= 1'b0;
      end
      if (rx_first && rx_user_client == NCLIENT_FILL) begin
        rx_buf_q <= rx_free_pick;
        rx_buf_busy_q[rx_free_pick] <= 1'b1;
        rx_buf_full_q[rx_free_pick] <= 1'b0;
      end
      if (rx_beat && sch_mis_rd_last && rx_client_q == NCLIENT_FILL) begin
        rx_buf_full_q[rx_buf_q] <= 1'b1;
      end

      // Hold the read-around capture until it is sent
      if ((rx_check_q && rx_client_q == NCLIENT_AROUND && rx_kind == RXK_STALE) ||
          rx_capt_release) begin
        rx_capt_busy_q <= 1'b0;
      end
      if (rx_first && rx_user_client == NCLIENT_AROUND) begin
        rx_capt_busy_q <= 1'b1;
      end
    end
  end

  // Capture spare fields, CRC and the read-around line
  always @(posedge clk) begin
    if (rx_beat) begin
      rx_crc_q <= rx_crc_next;
    end
    if (rx_first) begin
      rx_lfn_q  <= sch_mis_rd_data[SP0_LFN_LSB+:SP0_LFN_W];
      rx_type_q <= sch_mis_rd_data[SP0_TYPE_LSB+:SP0_TYPE_W];
    end
    if (rx_beat && rx_active_q && rx_beat_q == 8'd1) begin
      rx_crc_stored_q <= sch_mis_rd_data[SP1_CRC_LSB+:CRC_W];
    end

    // Keep the spare poison mask with the frame buffer or the captured line
    if (rx_beat && rx_active_q && rx_beat_q == 8'd1 && rx_client_q == NCLIENT_FILL) begin
      rx_poison_q[rx_buf_q] <= sch_mis_rd_data[SP1_POISON_LSB+:POISON_W];
    end
    if (rx_beat && rx_active_q && rx_beat_q == 8'd1 && rx_client_q == NCLIENT_AROUND) begin
      rx_capt_poison_q <= sch_mis_rd_data[SP1_POISON_LSB+{rx_around_line, 1'b0}+:2];
    end
    if (rx_beat && rx_active_q && rx_client_q == NCLIENT_AROUND) begin
      if (rx_beat_q == FIRST_DATA_BEAT + {1'b0, rx_around_line, 1'b0}) begin
        rx_capt0_q <= sch_mis_rd_data;
      end
      if (rx_beat_q == FIRST_DATA_BEAT + {1'b0, rx_around_line, 1'b1}) begin
        rx_capt1_q <= sch_mis_rd_data;
      end
    end
  end

  // Store fill data beats
  wire                 fb_wr_en = rx_beat && rx_active_q && rx_client_q == NCLIENT_FILL &&
      rx_beat_q >= FIRST_DATA_BEAT;
  wire [FB_ADDR_W-2:0] fb_wr_beat = rx_beat_q[FB_ADDR_W-2:0] - FIRST_DATA_BEAT[FB_ADDR_W-2:0];
  wire [FB_ADDR_W-1:0] fb_wr_addr = {rx_buf_q, fb_wr_beat};

  iol_ram_1r1w #(
      .DEPTH(FB_DEPTH),
      .WIDTH(DATA_W)
  ) u_frame_buf (
      .clk    (clk),
      .rd_en  (fb_rd_en),
      .rd_addr(fb_rd_addr),
      .rd_data(fb_rd_data),
      .wr_en  (fb_wr_en),
      .wr_addr(fb_wr_addr),
      .wr_data(sch_mis_rd_data)
  );

  // Classify the finished packet
  wire rx_stale = rx_erased || (rx_crc_ok && !(rx_lfn_ok && rx_type_ok));

  // A stale packet on the last try ends the read as poisoned
  always @(*) begin
    rx_kind = RXK_GOOD;
    rx_code = ERR_UNCORRECTABLE;
    if (rx_uncorr_q) begin
      rx_kind = RXK_POISON;
    end else if (rx_stale) begin
      rx_kind = rx_last_try ? RXK_POISON : RXK_STALE;
      rx_code = ERR_STALE;
    end else if (!rx_crc_ok) begin
      rx_kind = RXK_POISON;
      rx_code = ERR_CRC;
    end
  end

  // Report the outcome and log errors
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_done_valid_q <= 1'b0;
      rx_err_valid_q  <= 1'b0;
    end else begin
      rx_done_valid_q <= rx_check_q &&
          (rx_client_q == NCLIENT_FILL || rx_client_q == NCLIENT_AROUND);
      rx_err_valid_q <= rx_check_q && rx_kind != RXK_GOOD && rx_kind != RXK_STALE;
    end
  end

  always @(posedge clk) begin
    if (rx_check_q) begin
      rx_done_client_q <= rx_client_q;
      rx_done_index_q  <= rx_index_q;
      rx_done_buf_q    <= rx_buf_q;
      rx_done_kind_q   <= rx_kind;
      rx_err_code_q    <= rx_code;
      rx_err_info_q    <= {{(ERR_INFO_W - LFN_W) {1'b0}}, rx_exp_lfn};
    end
  end

  assign mis_rd_ready   = rx_ready;
  assign rx_index       = rx_index_q;
  assign rx_client      = rx_client_q;
  assign rx_head_valid  = rx_head_start;
  assign rx_head_buf    = rx_buf_q;
  assign rx_head_poison = rx_uncorr_q || !rx_head_match;
  assign rx_buf_full    = rx_buf_full_q;
  assign rx_fill_active = rx_active_q && rx_client_q == NCLIENT_FILL;
  assign rx_fill_buf    = rx_buf_q;
  assign rx_fill_next   = rx_beat_q;
  assign rx_done_valid  = rx_done_valid_q;
  assign rx_done_client = rx_done_client_q;
  assign rx_done_index  = rx_done_index_q;
  assign rx_done_buf    = rx_done_buf_q;
  assign rx_done_kind   = rx_done_kind_q;
  assign rx_capt_beat0  = rx_capt0_q;
  assign rx_capt_beat1  = rx_capt1_q;
  assign rx_capt_poison = rx_capt_poison_q;
  assign fb_poison0     = rx_poison_q[0];
  assign fb_poison1     = rx_poison_q[1];
  assign mis_err_valid  = rx_err_valid_q;
  assign mis_err_code   = rx_err_code_q;
  assign mis_err_info   = rx_err_info_q;

endmodule
