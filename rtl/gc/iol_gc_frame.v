// GC frame context

module iol_gc_frame (
    clk,
    rst_n,
    // start
    start,
    start_victim,
    start_pfa,
    start_lfn,
    start_seq,
    start_seq_good,
    frame_busy,
    frame_early,
    frame_victim,
    frame_lfn,
    // directory
    dop_req,
    dop_code,
    dop_way,
    dop_flags,
    dop_grant,
    dop_rsp_valid,
    dop_rsp_code,
    dop_rsp_way,
    dop_rsp_vmask,
    dop_rsp_dmask,
    dop_rsp_flags,
    // mapping
    map_req,
    map_code,
    map_pfa,
    map_grant,
    map_rsp_valid,
    map_rsp_mapped,
    map_rsp_pfa,
    // page writer job
    job_req,
    job_way,
    job_vmask,
    job_clean,
    job_poison,
    job_seq_valid,
    job_seq,
    job_src_pfa,
    job_grant,
    done_valid,
    done_lfn
);

  parameter VICTIM_W = 2;

  `include "iol_defs.vh"

  input clk;
  input rst_n;

  input start;
  input [VICTIM_W-1:0] start_victim;
  input [PFA_W-1:0] start_pfa;
  input [LFN_W-1:0] start_lfn;
  input [SEQ_W-1:0] start_seq;
  input start_seq_good;
  output frame_busy;
  output frame_early;
  output [VICTIM_W-1:0] frame_victim;
  output [LFN_W-1:0] frame_lfn;

  output dop_req;
  output [DOP_W-1:0] dop_code;
  output [WAY_W-1:0] dop_way;
  output [DFLAG_W-1:0] dop_flags;
  input dop_grant;
  input dop_rsp_valid;
  input [DRSP_W-1:0] dop_rsp_code;
  input [WAY_W-1:0] dop_rsp_way;
  input [LINE_MASK_W-1:0] dop_rsp_vmask;
  input [LINE_MASK_W-1:0] dop_rsp_dmask;
  input [WFLAG_W-1:0] dop_rsp_flags;

  output map_req;
  output [MOP_W-1:0] map_code;
  output [PFA_W-1:0] map_pfa;
  input map_grant;
  input map_rsp_valid;
  input map_rsp_mapped;
  input [PFA_W-1:0] map_rsp_pfa;

  output job_req;
  output [WAY_W-1:0] job_way;
  output [LINE_MASK_W-1:0] job_vmask;
  output job_clean;
  output job_poison;
  output job_seq_valid;
  output [SEQ_W-1:0] job_seq;
  output [PFA_W-1:0] job_src_pfa;
  input job_grant;
  input done_valid;
  input [LFN_W-1:0] done_lfn;

  // Context states
  localparam [3:0] FS_IDLE = 4'd0;
  localparam [3:0] FS_PROBE = 4'd1;
  localparam [3:0] FS_PROBE_WAIT = 4'd2;
  localparam [3:0] FS_CLEAN = 4'd3;
  localparam [3:0] FS_CLEAN_WAIT = 4'd4;
  localparam [3:0] FS_RECHECK = 4'd5;
  localparam [3:0] FS_RECHECK_WAIT = 4'd6;
  localparam [3:0] FS_JOB = 4'd7;
  localparam [3:0] FS_PROGRAM = 4'd8;
  localparam [3:0] FS_UNPIN = 4'd9;
  localparam [3:0] FS_UNPIN_WAIT = 4'd10;
  localparam [3:0] FS_LEAVE = 4'd11;
  localparam [3:0] FS_LEAVE_WAIT = 4'd12;
  localparam [3:0] FS_RELEASE = 4'd13;
  localparam [3:0] FS_RELEASE_WAIT = 4'd14;
  localparam [3:0] FS_PROBE_HOLD = 4'd15;

  // A frame whose fill is still pending is probed again after this many cycles
  localparam HOLD_CYCLES = 32;
  localparam HOLD_W = $clog2(HOLD_CYCLES + 1);

  localparam [WFLAG_W-1:0] PIN_ONLY = {{(WFLAG_W - 1) {1'b0}}, 1'b1} << WFLAG_PINNED;
  localparam [WFLAG_W-1:0] POISON_ONLY = {{(WFLAG_W - 1) {1'b0}}, 1'b1} << WFLAG_POISON;
  localparam [WFLAG_W-1:0] BUSY_FLAGS = ~POISON_ONLY;
  localparam [WFLAG_W-1:0] FILL_FLAGS = ({{(WFLAG_W - 1) {1'b0}}, 1'b1} << WFLAG_FILLQ) |
      ({{(WFLAG_W - 1) {1'b0}}, 1'b1} << WFLAG_FILLING);

  reg [3:0] state_q;
  reg [VICTIM_W-1:0] victim_q;
  reg [PFA_W-1:0] pfa_q;
  reg [LFN_W-1:0] lfn_q;
  reg [SEQ_W-1:0] seq_q;
  reg seq_good_q;
  reg [WAY_W-1:0] way_q;
  reg [LINE_MASK_W-1:0] vmask_q;
  reg clean_q;
  reg poison_q;
  reg pinned_q;
  reg drop_q;
  reg [HOLD_W-1:0] hold_q;

  // Probe outcome
  wire probe_pinned = (dop_rsp_code == DRSP_DONE) && ((dop_rsp_flags & BUSY_FLAGS) == PIN_ONLY);
  wire probe_filling = (dop_rsp_code == DRSP_DONE) && (|(dop_rsp_flags & FILL_FLAGS));
  wire probe_dirty = (dop_rsp_code == DRSP_DONE) && (|dop_rsp_dmask) &&
      !(|(dop_rsp_flags & BUSY_FLAGS));
  wire probe_retry = dop_rsp_code == DRSP_REFUSED;
  wire recheck_hit = map_rsp_mapped && (map_rsp_pfa == pfa_q);

  // Requests
  assign frame_busy = state_q != FS_IDLE;
  assign frame_early = (state_q != FS_IDLE) && ((state_q < FS_JOB) || (state_q == FS_PROBE_HOLD));
  assign frame_victim = victim_q;
  assign frame_lfn = lfn_q;

  assign dop_req = (state_q == FS_PROBE) || (state_q == FS_CLEAN) || (state_q == FS_UNPIN) ||
      (state_q == FS_LEAVE);
  assign dop_code = (state_q == FS_PROBE) ? DOP_PROBE : (state_q == FS_CLEAN) ? DOP_CLEAN_START :
      (state_q == FS_UNPIN) ? DOP_UNPIN : DOP_CLEAN_DONE;
  assign dop_way = way_q;
  assign dop_flags = (state_q == FS_PROBE) ? ({{(DFLAG_W - 1) {1'b0}}, 1'b1} << DFLAG_PIN) :
      (state_q == FS_LEAVE) ? ({{(DFLAG_W - 1) {1'b0}}, 1'b1} << DFLAG_KEEP_DIRTY) :
      {DFLAG_W{1'b0}};

  assign map_req = (state_q == FS_RECHECK) || (state_q == FS_RELEASE);
  assign map_code = (state_q == FS_RECHECK) ? MOP_LOOKUP : MOP_RELEASE;
  assign map_pfa = pfa_q;

  assign job_req = state_q == FS_JOB;
  assign job_way = way_q;
  assign job_vmask = vmask_q;
  assign job_clean = clean_q;
  assign job_poison = poison_q;
  // Keep the source's number only for a copy from NAND alone. A host write to a pinned
  // way can reach the copy, so a copy of a pinned way takes a fresh number as a merge does.
  assign job_seq_valid = !clean_q && !pinned_q && seq_good_q;
  assign job_seq = seq_q;
  assign job_src_pfa = pfa_q;

  wire done_match = done_valid && (done_lfn == lfn_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= FS_IDLE;
      clean_q  <= 1'b0;
      pinned_q <= 1'b0;
      drop_q   <= 1'b0;
    end else begin
      case (state_q)
        FS_IDLE: begin
          if (start) begin
            state_q  <= FS_PROBE;
            clean_q  <= 1'b0;
            pinned_q <= 1'b0;
            drop_q   <= 1'b0;
          end
        end
        FS_PROBE: begin
          if (dop_grant) begin
            state_q <= FS_PROBE_WAIT;
          end
        end
        FS_PROBE_WAIT: begin
          if (dop_rsp_valid) begin
            if (probe_retry) begin
              state_q <= FS_PROBE;
            end else if (probe_pinned) begin
              // Check the mapping again, because a clean frame may have been cleaned
              // to a newer home since the pair's lookup, and the copy keeps the source's number
              pinned_q <= 1'b1;
              state_q  <= FS_RECHECK;
            end else if (probe_filling) begin
              state_q <= FS_PROBE_HOLD;
            end else if (probe_dirty) begin
              state_q <= FS_CLEAN;
            end else begin
              state_q <= FS_JOB;
            end
          end
        end
        FS_PROBE_HOLD: begin
          if (hold_q == {HOLD_W{1'b0}}) begin
            state_q <= FS_PROBE;
          end
        end
        FS_CLEAN: begin
          if (dop_grant) begin
            state_q <= FS_CLEAN_WAIT;
          end
        end
        FS_CLEAN_WAIT: begin
          if (dop_rsp_valid) begin
            // A frame that went clean or busy meanwhile is copied from NAND
            if (dop_rsp_code == DRSP_DONE) begin
              clean_q <= 1'b1;
              state_q <= FS_RECHECK;
            end else begin
              state_q <= FS_JOB;
            end
          end
        end
        FS_RECHECK: begin
          if (map_grant) begin
            state_q <= FS_RECHECK_WAIT;
          end
        end
        FS_RECHECK_WAIT: begin
          if (map_rsp_valid) begin
            // Drop a frame that moved before its pin or CLEANING was set
            if (recheck_hit) begin
              state_q <= FS_JOB;
            end else if (pinned_q) begin
              drop_q  <= 1'b1;
              state_q <= FS_UNPIN;
            end else begin
              state_q <= FS_LEAVE;
            end
          end
        end
        FS_JOB: begin
          if (job_grant) begin
            state_q <= FS_PROGRAM;
          end
        end
        FS_PROGRAM: begin
          if (done_match) begin
            state_q <= pinned_q ? FS_UNPIN : FS_IDLE;
          end
        end
        FS_UNPIN: begin
          if (dop_grant) begin
            state_q <= FS_UNPIN_WAIT;
          end
        end
        FS_UNPIN_WAIT: begin
          if (dop_rsp_valid) begin
            if (dop_rsp_code != DRSP_DONE) begin
              state_q <= FS_UNPIN;
            end else begin
              state_q <= drop_q ? FS_RELEASE : FS_IDLE;
            end
          end
        end
        FS_LEAVE: begin
          if (dop_grant) begin
            state_q <= FS_LEAVE_WAIT;
          end
        end
        FS_LEAVE_WAIT: begin
          if (dop_rsp_valid) begin
            state_q <= (dop_rsp_code == DRSP_DONE) ? FS_RELEASE : FS_LEAVE;
          end
        end
        FS_RELEASE: begin
          if (map_grant) begin
            state_q <= FS_RELEASE_WAIT;
          end
        end
        FS_RELEASE_WAIT: begin
          if (map_rsp_valid) begin
            state_q <= FS_IDLE;
          end
        end
        default: state_q <= FS_IDLE;
      endcase
    end
  end

  // Count down the wait for a pending fill
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= {HOLD_W{1'b0}};
    end else if ((state_q == FS_PROBE_WAIT) && dop_rsp_valid) begin
      hold_q <= HOLD_CYCLES[HOLD_W-1:0];
    end else if (hold_q != {HOLD_W{1'b0}}) begin
      hold_q <= hold_q - 1'b1;
    end
  end

  // Context fields
  always @(posedge clk) begin
    if (state_q == FS_IDLE && start) begin
      victim_q <= start_victim;
      pfa_q <= start_pfa;
      lfn_q <= start_lfn;
      seq_q <= start_seq;
      seq_good_q <= start_seq_good;
      way_q <= {WAY_W{1'b0}};
      vmask_q <= {LINE_MASK_W{1'b0}};
      poison_q <= 1'b0;
    end
    // Copy the pinned way's valid lines, so that a clean line the cache holds
    // never takes the poison of an uncorrectable source
    if ((state_q == FS_PROBE_WAIT) && dop_rsp_valid && probe_pinned) begin
      way_q <= dop_rsp_way;
      vmask_q <= dop_rsp_vmask;
      poison_q <= dop_rsp_flags[WFLAG_POISON];
    end
    if ((state_q == FS_CLEAN_WAIT) && dop_rsp_valid && (dop_rsp_code == DRSP_DONE)) begin
      way_q <= dop_rsp_way;
      vmask_q <= dop_rsp_vmask;
      poison_q <= dop_rsp_flags[WFLAG_POISON];
    end
  end

endmodule
