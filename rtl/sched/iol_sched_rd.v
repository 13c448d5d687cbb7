// Scheduler read stream of one channel

module iol_sched_rd (
    clk,
    rst_n,
    reg_retry_limit,
    rd_tvalid,
    rd_tready,
    rd_tdata,
    rd_tlast,
    rd_tuser,
    slot_live,
    slot_tag,
    slot_level,
    slot_block,
    slot_page,
    slot_die,
    drop_valid,
    drop_slot,
    drop_frame,
    out_valid,
    out_ready,
    out_first,
    out_client,
    out_data,
    out_last,
    out_user,
    err_valid,
    err_ready,
    err_code,
    err_info
);

  parameter SLOTS = 8;

  `include "iol_defs.vh"
  `include "iol_nand.vh"

  localparam SLOT_INDEX_W = $clog2(SLOTS);
  localparam CLIENT_W = 2;
  localparam [CLIENT_W-1:0] CLIENT_MISS = 2'd0;
  localparam [CLIENT_W-1:0] CLIENT_PGW = 2'd1;
  localparam [CLIENT_W-1:0] CLIENT_GC = 2'd2;
  localparam [CLIENT_W-1:0] CLIENT_PWR = 2'd3;
  localparam BEAT_W = DATA_W + 1 + NRD_USER_W;
  localparam ERR_W = ERR_CODE_W + ERR_INFO_W;

  input clk;
  input rst_n;
  input [NCMD_RETRY_W-1:0] reg_retry_limit;

  input rd_tvalid;
  output rd_tready;
  input [DATA_W-1:0] rd_tdata;
  input rd_tlast;
  input [NRD_USER_W-1:0] rd_tuser;

  input [SLOTS-1:0] slot_live;
  input [SLOTS*NTAG_W-1:0] slot_tag;
  input [SLOTS*NCMD_RETRY_W-1:0] slot_level;
  input [SLOTS*BLK_W-1:0] slot_block;
  input [SLOTS*PAGE_W-1:0] slot_page;
  input [SLOTS*DIE_W-1:0] slot_die;

  output drop_valid;
  output [SLOT_INDEX_W-1:0] drop_slot;
  output [FRAME_IDX_W-1:0] drop_frame;

  output out_valid;
  input out_ready;
  output out_first;
  output [CLIENT_W-1:0] out_client;
  output [DATA_W-1:0] out_data;
  output out_last;
  output [NRD_USER_W-1:0] out_user;

  output err_valid;
  input err_ready;
  output [ERR_CODE_W-1:0] err_code;
  output [ERR_INFO_W-1:0] err_info;

  // Register the channel
  wire beat_valid;
  wire beat_ready;
  wire [BEAT_W-1:0] beat;
  iol_skid #(
      .WIDTH(BEAT_W)
  ) u_in (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rd_tvalid),
      .in_ready(rd_tready),
      .in_data({rd_tuser, rd_tlast, rd_tdata}),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data(beat)
  );

  wire [DATA_W-1:0] beat_data = beat[DATA_W-1:0];
  wire beat_last = beat[DATA_W];
  wire [NRD_USER_W-1:0] beat_user = beat[DATA_W+1+:NRD_USER_W];
  wire [NTAG_W-1:0] beat_tag = beat_user[NRD_TAG_LSB+:NTAG_W];
  wire [FRAME_IDX_W-1:0] beat_frame = beat_user[NRD_FRAME_LSB+:FRAME_IDX_W];
  wire beat_uncorr = beat_user[NRD_UNCORR_BIT];
  wire [NCLIENT_W-1:0] beat_owner = beat_tag[NTAG_W-1-:NCLIENT_W];

  // Keep the retry limit of the cycle in which each packet's first beat arrives, because the
  // beat can wait in the buffer behind a stalled client. A packet is 130 beats long, so its
  // first beat has left the buffer before the next packet arrives.
  reg arrive_packet_q;
  reg [NCMD_RETRY_W-1:0] arrive_limit_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrive_packet_q <= 1'b0;
      arrive_limit_q  <= {NCMD_RETRY_W{1'b0}};
    end else if (rd_tvalid && rd_tready) begin
      arrive_packet_q <= !rd_tlast;
      if (!arrive_packet_q) begin
        arrive_limit_q <= reg_retry_limit;
      end
    end
  end

  // Packet state
  reg packet_q;
  reg drop_q;
  reg [CLIENT_W-1:0] client_q;
  wire first = !packet_q;

  // Find the read slot of the packet
  reg [SLOTS-1:0] hit;
  reg [SLOT_INDEX_W-1:0] hit_slot;
  reg [NCMD_RETRY_W-1:0] hit_level;
  reg [BLK_W-1:0] hit_block;
  reg [PAGE_W-1:0] hit_page;
  reg [DIE_W-1:0] hit_die;
  integer s;
  always @(*) begin
    hit_slot  = {SLOT_INDEX_W{1'b0}};
    hit_level = {NCMD_RETRY_W{1'b0}};
    hit_block = {BLK_W{1'b0}};
    hit_page  = {PAGE_W{1'b0}};
    hit_die   = {DIE_W{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      hit[s] = slot_live[s] && (slot_tag[s*NTAG_W+:NTAG_W] == beat_tag);
      if (hit[s]) begin
        hit_slot  = hit_slot | s[SLOT_INDEX_W-1:0];
        hit_level = hit_level | slot_level[s*NCMD_RETRY_W+:NCMD_RETRY_W];
        hit_block = hit_block | slot_block[s*BLK_W+:BLK_W];
        hit_page  = hit_page | slot_page[s*PAGE_W+:PAGE_W];
        hit_die   = hit_die | slot_die[s*DIE_W+:DIE_W];
      end
    end
  end
  wire matched = |hit;

  // Map the tag client to a read port
  reg client_known;
  reg [CLIENT_W-1:0] client_first;
  always @(*) begin
    client_known = 1'b1;
    case (beat_owner)
      NCLIENT_FILL, NCLIENT_AROUND: client_first = CLIENT_MISS;
      NCLIENT_HOLE: client_first = CLIENT_PGW;
      NCLIENT_GC: client_first = CLIENT_GC;
      NCLIENT_POWER: client_first = CLIENT_PWR;
      default: begin
        client_first = CLIENT_MISS;
        client_known = 1'b0;
      end
    endcase
  end

  // Decide on the first beat
  wire retry_first = matched && beat_uncorr && (hit_level < arrive_limit_q);
  wire drop_first = retry_first || !client_known;
  wire log_first = !drop_first && matched && (beat_uncorr || (hit_level != {NCMD_RETRY_W{1'b0}}));
  wire drop_now = first ? drop_first : drop_q;

  wire err_in_ready;
  wire first_clear = !first || err_in_ready;
  assign out_valid  = beat_valid && !drop_now && first_clear;
  assign beat_ready = first_clear && (drop_now || out_ready);
  wire first_take = beat_valid && beat_ready && first;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_q <= 1'b0;
      drop_q   <= 1'b0;
      client_q <= CLIENT_MISS;
    end else if (beat_valid && beat_ready) begin
      packet_q <= !beat_last;
      if (first) begin
        drop_q   <= drop_first;
        client_q <= client_first;
      end
    end
  end

  assign drop_valid = first_take && retry_first;
  assign drop_slot  = hit_slot;
  assign drop_frame = beat_frame;

  assign out_first  = first;
  assign out_client = first ? client_first : client_q;
  assign out_data   = beat_data;
  assign out_last   = beat_last;
  assign out_user   = beat_user;

  // Log corrected and failed reads
  wire [PFA_W-1:0] err_pfa;
  assign err_pfa[PFA_DIE_LSB+:DIE_W] = hit_die;
  assign err_pfa[PFA_BLK_LSB+:BLK_W] = hit_block;
  assign err_pfa[PFA_PAGE_LSB+:PAGE_W] = hit_page;
  assign err_pfa[PFA_SLOT_LSB+:SLOT_W+PLANE_W] = beat_frame;
  wire [ERR_CODE_W-1:0] err_code_first = beat_uncorr ? ERR_UNCORRECTABLE : ERR_RETRY_OK;
  wire [ERR_W-1:0] err_entry;
  iol_skid #(
      .WIDTH(ERR_W)
  ) u_err (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(first_take && log_first),
      .in_ready(err_in_ready),
      .in_data({err_code_first, {(ERR_INFO_W - PFA_W) {1'b0}}, err_pfa}),
      .out_valid(err_valid),
      .out_ready(err_ready),
      .out_data(err_entry)
  );

  assign err_code = err_entry[ERR_INFO_W+:ERR_CODE_W];
  assign err_info = err_entry[ERR_INFO_W-1:0];

endmodule
