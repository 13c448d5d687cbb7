// GC page pair context

module iol_gc_pair (
    clk,
    rst_n,
    // start
    start,
    start_victim,
    start_pfa,
    pair_busy,
    pair_victim,
    pair_pfa,
    // P2L beat
    dmq_req,
    dmq_grant,
    dmr_valid,
    dmr_data,
    // mapping checks
    map_req,
    map_code,
    map_lfn,
    map_pfa,
    map_grant,
    map_rsp_valid,
    map_rsp_mapped,
    map_rsp_pfa,
    // spare beats from NAND
    nrd_req,
    nrd_fmask,
    nrd_grant,
    pkt_valid,
    pkt_frame,
    pkt_lfn,
    pkt_seq,
    pkt_good,
    // frames handed to the frame contexts
    emit_req,
    emit_lfn,
    emit_pfa,
    emit_seq,
    emit_seq_good,
    emit_grant
);

  parameter LOGICAL_FRAMES = 472446402;
  parameter VICTIM_W = 2;

  `include "iol_defs.vh"
  `include "iol_nand.vh"

  input clk;
  input rst_n;

  input start;
  input [VICTIM_W-1:0] start_victim;
  input [PFA_W-1:0] start_pfa;
  output pair_busy;
  output [VICTIM_W-1:0] pair_victim;
  output [PFA_W-1:0] pair_pfa;

  output dmq_req;
  input dmq_grant;
  input dmr_valid;
  input [DATA_W-1:0] dmr_data;

  output map_req;
  output [MOP_W-1:0] map_code;
  output [LFN_W-1:0] map_lfn;
  output [PFA_W-1:0] map_pfa;
  input map_grant;
  input map_rsp_valid;
  input map_rsp_mapped;
  input [PFA_W-1:0] map_rsp_pfa;

  output nrd_req;
  output [FRAMES_PER_PAIR-1:0] nrd_fmask;
  input nrd_grant;
  input pkt_valid;
  input [FRAME_IDX_W-1:0] pkt_frame;
  input [SP0_LFN_W-1:0] pkt_lfn;
  input [SEQ_W-1:0] pkt_seq;
  input pkt_good;

  output emit_req;
  output [LFN_W-1:0] emit_lfn;
  output [PFA_W-1:0] emit_pfa;
  output [SEQ_W-1:0] emit_seq;
  output emit_seq_good;
  input emit_grant;

  localparam P2L_ENTRY_W = 32;
  localparam [P2L_ENTRY_W:0] LFN_LIMIT = {1'b0, LOGICAL_FRAMES[P2L_ENTRY_W-1:0]};

  // Context states
  localparam [3:0] PS_IDLE = 4'd0;
  localparam [3:0] PS_FETCH = 4'd1;
  localparam [3:0] PS_FETCH_WAIT = 4'd2;
  localparam [3:0] PS_LOOKUP = 4'd3;
  localparam [3:0] PS_LOOKUP_WAIT = 4'd4;
  localparam [3:0] PS_RELEASE = 4'd5;
  localparam [3:0] PS_RELEASE_WAIT = 4'd6;
  localparam [3:0] PS_NEXT = 4'd7;
  localparam [3:0] PS_READ = 4'd8;
  localparam [3:0] PS_RECEIVE = 4'd9;
  localparam [3:0] PS_EMIT = 4'd10;

  integer f;

  reg [3:0] state_q;
  reg [VICTIM_W-1:0] victim_q;
  reg [PFA_W-1:0] pfa_q;
  reg [FRAME_IDX_W-1:0] slot_q;
  reg [LFN_W-1:0] lfn_q[0:FRAMES_PER_PAIR-1];
  reg [FRAMES_PER_PAIR-1:0] out_of_range_q;
  reg [FRAMES_PER_PAIR-1:0] valid_q;
  reg [FRAMES_PER_PAIR-1:0] pending_q;
  reg [SEQ_W-1:0] seq_q[0:FRAMES_PER_PAIR-1];
  reg [FRAMES_PER_PAIR-1:0] seq_good_q;
  reg [PFA_W-1:0] release_pfa_q;

  wire [PFA_W-1:0] slot_pfa = {pfa_q[PFA_W-1:FRAME_IDX_W], slot_q};
  wire slot_in_range = !out_of_range_q[slot_q];
  wire last_slot = slot_q == {FRAME_IDX_W{1'b1}};

  // Lowest valid slot still to hand over
  reg [FRAME_IDX_W-1:0] emit_slot;
  always @(*) begin
    emit_slot = {FRAME_IDX_W{1'b0}};
    for (f = FRAMES_PER_PAIR - 1; f >= 0; f = f - 1) begin
      if (valid_q[f]) begin
        emit_slot = f[FRAME_IDX_W-1:0];
      end
    end
  end

  // Requests
  assign pair_busy = state_q != PS_IDLE;
  assign pair_victim = victim_q;
  assign pair_pfa = pfa_q;
  assign dmq_req = state_q == PS_FETCH;
  assign map_req = ((state_q == PS_LOOKUP) && slot_in_range) || (state_q == PS_RELEASE);
  assign map_code = (state_q == PS_RELEASE) ? MOP_RELEASE : MOP_LOOKUP_READ;
  assign map_lfn = lfn_q[slot_q];
  assign map_pfa = release_pfa_q;
  assign nrd_req = state_q == PS_READ;
  assign nrd_fmask = valid_q;
  assign emit_req = state_q == PS_EMIT;
  assign emit_lfn = lfn_q[emit_slot];
  assign emit_pfa = {pfa_q[PFA_W-1:FRAME_IDX_W], emit_slot};
  assign emit_seq = seq_q[emit_slot];
  assign emit_seq_good = seq_good_q[emit_slot];

  // Check the P2L hint against the mapping
  wire lookup_hit = map_rsp_mapped && (map_rsp_pfa == slot_pfa);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= PS_IDLE;
      slot_q <= {FRAME_IDX_W{1'b0}};
      valid_q <= {FRAMES_PER_PAIR{1'b0}};
      pending_q <= {FRAMES_PER_PAIR{1'b0}};
    end else begin
      case (state_q)
        PS_IDLE: begin
          if (start) begin
            state_q <= PS_FETCH;
            valid_q <= {FRAMES_PER_PAIR{1'b0}};
            pending_q <= {FRAMES_PER_PAIR{1'b0}};
            slot_q <= {FRAME_IDX_W{1'b0}};
          end
        end
        PS_FETCH: begin
          if (dmq_grant) begin
            state_q <= PS_FETCH_WAIT;
          end
        end
        PS_FETCH_WAIT: begin
          if (dmr_valid) begin
            state_q <= PS_LOOKUP;
          end
        end
        PS_LOOKUP: begin
          if (!slot_in_range) begin
            state_q <= PS_NEXT;
          end else if (map_grant) begin
            state_q <= PS_LOOKUP_WAIT;
          end
        end
        PS_LOOKUP_WAIT: begin
          if (map_rsp_valid) begin
            if (lookup_hit) begin
              valid_q[slot_q] <= 1'b1;
              state_q <= PS_NEXT;
            end else if (map_rsp_mapped) begin
              // The lookup raised the reader count of another block
              state_q <= PS_RELEASE;
            end else begin
              state_q <= PS_NEXT;
            end
          end
        end
        PS_RELEASE: begin
          if (map_grant) begin
            state_q <= PS_RELEASE_WAIT;
          end
        end
        PS_RELEASE_WAIT: begin
          if (map_rsp_valid) begin
            state_q <= PS_NEXT;
          end
        end
        PS_NEXT: begin
          slot_q <= slot_q + 1'b1;
          if (last_slot) begin
            state_q <= (|valid_q) ? PS_READ : PS_IDLE;
          end else begin
            state_q <= PS_LOOKUP;
          end
        end
        PS_READ: begin
          if (nrd_grant) begin
            state_q   <= PS_RECEIVE;
            pending_q <= valid_q;
          end
        end
        PS_RECEIVE: begin
          if (pkt_valid) begin
            pending_q[pkt_frame] <= 1'b0;
          end
          if (pending_q == {FRAMES_PER_PAIR{1'b0}}) begin
            state_q <= PS_EMIT;
          end
        end
        PS_EMIT: begin
          if (emit_grant) begin
            valid_q[emit_slot] <= 1'b0;
            if ((valid_q & ~({{(FRAMES_PER_PAIR - 1) {1'b0}}, 1'b1} << emit_slot)) ==
                {FRAMES_PER_PAIR{1'b0}}) begin
              state_q <= PS_IDLE;
            end
          end
        end
        default: state_q <= PS_IDLE;
      endcase
    end
  end

  // Context fields
  always @(posedge clk) begin
    if (state_q == PS_IDLE && start) begin
      victim_q <= start_victim;
      pfa_q <= start_pfa;
    end
    if (state_q == PS_FETCH_WAIT && dmr_valid) begin
      for (f = 0; f < FRAMES_PER_PAIR; f = f + 1) begin
        lfn_q[f] <= dmr_data[f*P2L_ENTRY_W+:LFN_W];
        out_of_range_q[f] <= {1'b0, dmr_data[f*P2L_ENTRY_W+:P2L_ENTRY_W]} >= LFN_LIMIT;
      end
    end
    if (state_q == PS_LOOKUP_WAIT && map_rsp_valid) begin
      release_pfa_q <= map_rsp_pfa;
    end
    if (state_q == PS_RECEIVE && pkt_valid) begin
      seq_q[pkt_frame] <= pkt_seq;
      // Keep the source number only from a clean packet of the expected frame
      seq_good_q[pkt_frame] <= pkt_good && (pkt_lfn == {{(SP0_LFN_W - LFN_W) {1'b0}}, lfn_q[pkt_frame]});
    end
  end

endmodule
