// Scheduler program data

module iol_sched_wr (
    clk,
    rst_n,
    push_valid,
    push_channel,
    push_source,
    push_tag,
    push_die,
    queue_count,
    queue_idle,
    pull_valid,
    pull_tag,
    pull_ready,
    wd_valid,
    wd_ready,
    wd_data,
    wd_last,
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
  localparam ENTRY_W = 1 + NTAG_W + DIE_W;
  localparam BEAT_W = DATA_W + 1;
  localparam FCOUNT_W = 3;
  localparam integer LAST_FRAME_INT = FRAMES_PER_PAIR - 1;
  localparam [FCOUNT_W-1:0] LAST_FRAME = LAST_FRAME_INT[FCOUNT_W-1:0];

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_REQUEST = 2'd1;
  localparam [STATE_W-1:0] ST_STREAM = 2'd2;

  input clk;
  input rst_n;

  input push_valid;
  input [CH_W-1:0] push_channel;
  input push_source;
  input [NTAG_W-1:0] push_tag;
  input [DIE_W-1:0] push_die;
  output [NUM_CH*COUNT_W-1:0] queue_count;
  output queue_idle;

  output [SOURCES-1:0] pull_valid;
  output [SOURCES*NTAG_W-1:0] pull_tag;
  input [SOURCES-1:0] pull_ready;
  input [SOURCES-1:0] wd_valid;
  output [SOURCES-1:0] wd_ready;
  input [SOURCES*DATA_W-1:0] wd_data;
  input [SOURCES-1:0] wd_last;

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
          .in_data({push_source, push_tag, push_die}),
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
  wire [SOURCES-1:0] beat_valid;
  wire [SOURCES-1:0] beat_ready;
  wire [SOURCES*BEAT_W-1:0] beat;
  wire [SOURCES-1:0] finish;
  wire [SOURCES*NUM_CH-1:0] source_pop;
  wire [SOURCES*NUM_DIES-1:0] source_done;
  wire [SOURCES*NUM_CH-1:0] source_owns;

  genvar s;
  generate
    for (s = 0; s < SOURCES; s = s + 1) begin : g_source
      // Channels whose next program comes from this source
      wire [NUM_CH-1:0] want;
      wire [NUM_CH-1:0] grant;
      for (c = 0; c < NUM_CH; c = c + 1) begin : g_want
        assign want[c] = head_valid[c] && (head_entry[c*ENTRY_W+ENTRY_W-1] == s);
        assign source_owns[s*NUM_CH+c] = (state_q[s] == ST_STREAM) && (channel_q[s] == c);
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
      wire [NTAG_W+DIE_W-1:0] granted = head_entry[grant_index*ENTRY_W+:NTAG_W+DIE_W];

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

      assign beat_ready[s] = (state_q[s] == ST_STREAM) && wr_tready[channel_q[s]];
      wire frame_end = beat_valid[s] && beat_ready[s] && beat[s*BEAT_W+DATA_W];
      assign finish[s] = frame_end && (frame_q[s] == LAST_FRAME);

      for (c = 0; c < NUM_DIES; c = c + 1) begin : g_done
        assign source_done[s*NUM_DIES+c] = finish[s] && (die_q[s] == c);
      end

      // Step the engine
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state_q[s]   <= ST_IDLE;
          channel_q[s] <= {CH_W{1'b0}};
          tag_q[s]     <= {NTAG_W{1'b0}};
          die_q[s]     <= {DIE_W{1'b0}};
          frame_q[s]   <= {FCOUNT_W{1'b0}};
        end else begin
          case (state_q[s])
            ST_IDLE: begin
              if (|want) begin
                state_q[s]   <= ST_REQUEST;
                channel_q[s] <= grant_index;
                tag_q[s]     <= granted[DIE_W+:NTAG_W];
                die_q[s]     <= granted[DIE_W-1:0];
                frame_q[s]   <= {FCOUNT_W{1'b0}};
              end
            end
            ST_REQUEST: begin
              if (pull_ready[s]) begin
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
  generate
    for (c = 0; c < NUM_CH; c = c + 1) begin : g_channel
      wire from_second = source_owns[NUM_CH+c];
      wire [BEAT_W-1:0] routed = from_second ? beat[BEAT_W+:BEAT_W] : beat[0+:BEAT_W];
      assign wr_tvalid[c] = (source_owns[c] && beat_valid[0]) ||
          (source_owns[NUM_CH+c] && beat_valid[1]);
      assign wr_tdata[c*DATA_W+:DATA_W] = routed[DATA_W-1:0];
      assign wr_tlast[c] = routed[DATA_W];
      assign wr_tuser[c*NWR_USER_W+:NWR_USER_W] = from_second ? tag_q[1] : tag_q[0];
      assign head_pop[c] = source_pop[c] || source_pop[NUM_CH+c];
    end
    for (c = 0; c < NUM_DIES; c = c + 1) begin : g_die_done
      assign done_valid[c] = source_done[c] || source_done[NUM_DIES+c];
    end
  endgenerate

endmodule
