// Scheduler program data

module iol_sched_wr (
    clk,
    rst_n,
    push_valid,
    push_channel,
    push_source,
    push_tag,
    push_die,
    push_word,
    queue_count,
    queue_idle,
    pull_valid,
    pull_tag,
    pull_ready,
    wd_valid,
    wd_ready,
    wd_data,
    wd_last,
    cmd_valid,
    cmd_word,
    cmd_taken,
    cmd_seen,
    wr_tvalid,
    wr_tready,
    wr_tdata,
    wr_tlast,
    wr_tuser,
    done_valid
);

  parameter NUM_DIES = 16;
  parameter NUM_CH = 4;
  parameter DEPTH = 8;

  `include "iol_defs.vh"
  `include "iol_nand.vh"

  localparam SOURCES = 2;
  localparam CH_W = $clog2(NUM_CH);
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam ENTRY_W = 1 + NCMD_W + NTAG_W + DIE_W;
  localparam BEAT_W = DATA_W + 1;
  localparam OUT_W = 1 + DIE_W + NWR_USER_W + BEAT_W;
  localparam FCOUNT_W = 3;
  localparam integer LAST_FRAME_INT = FRAMES_PER_PAIR - 1;
  localparam [FCOUNT_W-1:0] LAST_FRAME = LAST_FRAME_INT[FCOUNT_W-1:0];

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_REQUEST = 3'd1;
  localparam [STATE_W-1:0] ST_COMMAND = 3'd2;
  localparam [STATE_W-1:0] ST_SENT = 3'd3;
  localparam [STATE_W-1:0] ST_STREAM = 3'd4;

  input clk;
  input rst_n;

  input push_valid;
  input [CH_W-1:0] push_channel;
  input push_source;
  input [NTAG_W-1:0] push_tag;
  input [DIE_W-1:0] push_die;
  input [NCMD_W-1:0] push_word;
  output [NUM_CH*COUNT_W-1:0] queue_count;
  output queue_idle;

  output [SOURCES-1:0] pull_valid;
  output [SOURCES*NTAG_W-1:0] pull_tag;
  input [SOURCES-1:0] pull_ready;
  input [SOURCES-1:0] wd_valid;
  output [SOURCES-1:0] wd_ready;
  input [SOURCES*DATA_W-1:0] wd_data;
  input [SOURCES-1:0] wd_last;

  output [NUM_CH-1:0] cmd_valid;
  output [NUM_CH*NCMD_W-1:0] cmd_word;
  input [NUM_CH-1:0] cmd_taken;
  input [NUM_CH-1:0] cmd_seen;

  output [NUM_CH-1:0] wr_tvalid;
  input [NUM_CH-1:0] wr_tready;
  output [NUM_CH*DATA_W-1:0] wr_tdata;
  output [NUM_CH-1:0] wr_tlast;
  output [NUM_CH*NWR_USER_W-1:0] wr_tuser;

  output [NUM_DIES-1:0] done_valid;

  // Programs per channel in command order
  wire [NUM_CH-1:0] head_valid;
  wire [NUM_CH*ENTRY_W-1:0] head_entry;
  wire [NUM_CH-1:0] head_pop;
  wire [NUM_CH-1:0] queue_ready;
  genvar c;
  generate
    for (c = 0; c < NUM_CH; c = c + 1) begin : g_queue
      iol_fifo #(
          .WIDTH(ENTRY_W),
          .DEPTH(DEPTH)
      ) u_queue (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(push_valid && (push_channel == c) && queue_ready[c]),
          .in_ready(queue_ready[c]),
          .in_data({push_source, push_word, push_tag, push_die}),
          .out_valid(head_valid[c]),
          .out_ready(head_pop[c]),
          .out_data(head_entry[c*ENTRY_W+:ENTRY_W]),
          .count(queue_count[c*COUNT_W+:COUNT_W])
      );
    end
  endgenerate

  assign queue_idle = ~|head_valid;

  // Source engines
  reg [STATE_W-1:0] state_q[0:SOURCES-1];
  reg [CH_W-1:0] channel_q[0:SOURCES-1];
  reg [NTAG_W-1:0] tag_q[0:SOURCES-1];
  reg [DIE_W-1:0] die_q[0:SOURCES-1];
  reg [FCOUNT_W-1:0] frame_q[0:SOURCES-1];
  reg [NCMD_W-1:0] word_q[0:SOURCES-1];
  wire [SOURCES-1:0] beat_valid;
  wire [SOURCES-1:0] beat_ready;
  wire [SOURCES*BEAT_W-1:0] beat;
  wire [SOURCES-1:0] finish;
  wire [SOURCES*NUM_CH-1:0] source_pop;
  wire [SOURCES*NUM_CH-1:0] source_owns;
  wire [SOURCES*NUM_CH-1:0] source_cmd;
  wire [NUM_CH-1:0] out_ready;
  wire [SOURCES-1:0] last_frame;

  genvar s;
  generate
    for (s = 0; s < SOURCES; s = s + 1) begin : g_source
      // Channels whose next program comes from this source
      wire [NUM_CH-1:0] want;
      wire [NUM_CH-1:0] grant;
      for (c = 0; c < NUM_CH; c = c + 1) begin : g_want
        assign want[c] = head_valid[c] && (head_entry[c*ENTRY_W+ENTRY_W-1] == s);
        assign source_owns[s*NUM_CH+c] = (state_q[s] == ST_STREAM) && (channel_q[s] == c);
        assign source_cmd[s*NUM_CH+c] = (state_q[s] == ST_COMMAND) && (channel_q[s] == c);
        assign source_pop[s*NUM_CH+c] = finish[s] && (channel_q[s] == c);
      end
      iol_rr_arb #(
          .N(NUM_CH)
      ) u_arb (
          .clk(clk),
          .rst_n(rst_n),
          .req(want),
          .advance(state_q[s] == ST_IDLE),
          .grant(grant)
      );

      reg [CH_W-1:0] grant_index;
      integer k;
      always @(*) begin
        grant_index = {CH_W{1'b0}};
        for (k = 0; k < NUM_CH; k = k + 1) begin
          if (grant[k]) begin
            grant_index = grant_index | k[CH_W-1:0];
          end
        end
      end
      wire [NCMD_W+NTAG_W+DIE_W-1:0] granted = head_entry[grant_index*ENTRY_W+:NCMD_W+NTAG_W+DIE_W];

      // Buffer the source's data
      iol_skid #(
          .WIDTH(BEAT_W)
      ) u_data (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(wd_valid[s]),
          .in_ready(wd_ready[s]),
          .in_data({wd_last[s], wd_data[s*DATA_W+:DATA_W]}),
          .out_valid(beat_valid[s]),
          .out_ready(beat_ready[s]),
          .out_data(beat[s*BEAT_W+:BEAT_W])
      );

      assign beat_ready[s] = (state_q[s] == ST_STREAM) && out_ready[channel_q[s]];
      wire frame_end = beat_valid[s] && beat_ready[s] && beat[s*BEAT_W+DATA_W];
      assign last_frame[s] = frame_q[s] == LAST_FRAME;
      assign finish[s] = frame_end && last_frame[s];

      // Step the engine
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state_q[s]   <= ST_IDLE;
          channel_q[s] <= {CH_W{1'b0}};
          tag_q[s]     <= {NTAG_W{1'b0}};
          die_q[s]     <= {DIE_W{1'b0}};
          frame_q[s]   <= {FCOUNT_W{1'b0}};
          word_q[s]    <= {NCMD_W{1'b0}};
        end else begin
          case (state_q[s])
            ST_IDLE: begin
              if (|want) begin
                state_q[s]   <= ST_REQUEST;
                channel_q[s] <= grant_index;
                tag_q[s]     <= granted[DIE_W+:NTAG_W];
                die_q[s]     <= granted[DIE_W-1:0];
                word_q[s]    <= granted[DIE_W+NTAG_W+:NCMD_W];
                frame_q[s]   <= {FCOUNT_W{1'b0}};
              end
            end
            ST_REQUEST: begin
              if (pull_ready[s]) begin
                state_q[s] <= ST_COMMAND;
              end
            end
            ST_COMMAND: begin
              if (cmd_taken[channel_q[s]]) begin
                state_q[s] <= ST_SENT;
              end
            end
            ST_SENT: begin
              if (cmd_seen[channel_q[s]]) begin
                state_q[s] <= ST_STREAM;
              end
            end
            default: begin
              if (frame_end) begin
                frame_q[s] <= frame_q[s] + 1'b1;
              end
              if (finish[s]) begin
                state_q[s] <= ST_IDLE;
              end
            end
          endcase
        end
      end

      assign pull_valid[s] = (state_q[s] == ST_REQUEST);
      assign pull_tag[s*NTAG_W+:NTAG_W] = tag_q[s];
    end
  endgenerate

  // Route data to the channels
  wire [NUM_CH-1:0] out_final;
  wire [NUM_CH*DIE_W-1:0] out_die;
  generate
    for (c = 0; c < NUM_CH; c = c + 1) begin : g_channel
      wire from_second = source_owns[NUM_CH+c];
      wire [BEAT_W-1:0] routed = from_second ? beat[BEAT_W+:BEAT_W] : beat[0+:BEAT_W];
      wire routed_valid = (source_owns[c] && beat_valid[0]) || (source_owns[NUM_CH+c] && beat_valid[1]);
      wire routed_final = routed[DATA_W] && (from_second ? last_frame[1] : last_frame[0]);
      wire [DIE_W-1:0] routed_die = from_second ? die_q[1] : die_q[0];
      wire [NWR_USER_W-1:0] routed_user = from_second ? tag_q[1] : tag_q[0];

      // Drive the channel from registers to keep the mux off the port
      iol_skid #(
          .WIDTH(OUT_W)
      ) u_out (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(routed_valid),
          .in_ready(out_ready[c]),
          .in_data({routed_final, routed_die, routed_user, routed}),
          .out_valid(wr_tvalid[c]),
          .out_ready(wr_tready[c]),
          .out_data({
            out_final[c],
            out_die[c*DIE_W+:DIE_W],
            wr_tuser[c*NWR_USER_W+:NWR_USER_W],
            wr_tlast[c],
            wr_tdata[c*DATA_W+:DATA_W]
          })
      );

      assign head_pop[c] = source_pop[c] || source_pop[NUM_CH+c];
      assign cmd_valid[c] = source_cmd[c] || source_cmd[NUM_CH+c];
      assign cmd_word[c*NCMD_W+:NCMD_W] = source_cmd[NUM_CH+c] ? word_q[1] : word_q[0];
    end
  endgenerate

  // Count a program as loaded when its last beat leaves for the channel
  reg [NUM_DIES-1:0] done_bits;
  integer channel;
  always @(*) begin
    done_bits = {NUM_DIES{1'b0}};
    for (channel = 0; channel < NUM_CH; channel = channel + 1) begin
      if (wr_tvalid[channel] && wr_tready[channel] && out_final[channel]) begin
        done_bits[out_die[channel*DIE_W+:DIE_W]] = 1'b1;
      end
    end
  end

  assign done_valid = done_bits;

endmodule
