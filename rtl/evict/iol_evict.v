// Evictor

module iol_evict (
    clk,
    rst_n,
    // budgets
    reg_frame_budget,
    reg_frame_high,
    reg_line_budget,
    reg_line_high,
    // directory counters and demand
    dir_dirty_frames,
    dir_dirty_lines,
    dir_evc_demand_valid,
    dir_evc_demand_set,
    // directory operations
    evc_dop_valid,
    evc_dop_ready,
    evc_dop_code,
    evc_dop_lfn,
    evc_dop_way,
    evc_dop_mask,
    evc_dop_mask2,
    evc_dop_flags,
    dir_evc_rsp_valid,
    dir_evc_rsp_code,
    dir_evc_rsp_way,
    dir_evc_rsp_lfn,
    dir_evc_rsp_vmask,
    dir_evc_rsp_dmask,
    dir_evc_rsp_flags,
    // frame jobs
    evc_job_valid,
    pgw_evc_job_ready,
    evc_job_lfn,
    evc_job_way,
    evc_job_vmask,
    evc_job_src_valid,
    evc_job_src_pfa,
    evc_job_seq_valid,
    evc_job_seq,
    evc_job_die,
    evc_job_poison,
    pgw_evc_done_valid,
    pgw_evc_done_lfn,
    pgw_evc_done_ok,
    // persistence flush and power fail
    flush_req,
    evc_flush_ack,
    pwr_stop
);

  parameter NUM_SETS = 2048;

  `include "iol_defs.vh"

  input clk;
  input rst_n;

  input [FRAME_ID_W:0] reg_frame_budget;
  input [FRAME_ID_W:0] reg_frame_high;
  input [FRAME_ID_W+LINE_W:0] reg_line_budget;
  input [FRAME_ID_W+LINE_W:0] reg_line_high;

  input [FRAME_ID_W:0] dir_dirty_frames;
  input [FRAME_ID_W+LINE_W:0] dir_dirty_lines;
  input dir_evc_demand_valid;
  input [SET_W-1:0] dir_evc_demand_set;

  output evc_dop_valid;
  input evc_dop_ready;
  output [DOP_W-1:0] evc_dop_code;
  output [LFN_W-1:0] evc_dop_lfn;
  output [WAY_W-1:0] evc_dop_way;
  output [LINE_MASK_W-1:0] evc_dop_mask;
  output [LINE_MASK_W-1:0] evc_dop_mask2;
  output [DFLAG_W-1:0] evc_dop_flags;
  input dir_evc_rsp_valid;
  input [DRSP_W-1:0] dir_evc_rsp_code;
  input [WAY_W-1:0] dir_evc_rsp_way;
  input [LFN_W-1:0] dir_evc_rsp_lfn;
  input [LINE_MASK_W-1:0] dir_evc_rsp_vmask;
  input [LINE_MASK_W-1:0] dir_evc_rsp_dmask;
  input [WFLAG_W-1:0] dir_evc_rsp_flags;

  output evc_job_valid;
  input pgw_evc_job_ready;
  output [LFN_W-1:0] evc_job_lfn;
  output [WAY_W-1:0] evc_job_way;
  output [LINE_MASK_W-1:0] evc_job_vmask;
  output evc_job_src_valid;
  output [PFA_W-1:0] evc_job_src_pfa;
  output evc_job_seq_valid;
  output [SEQ_W-1:0] evc_job_seq;
  output [DIE_W-1:0] evc_job_die;
  output evc_job_poison;
  input pgw_evc_done_valid;
  input [LFN_W-1:0] pgw_evc_done_lfn;
  input pgw_evc_done_ok;

  input flush_req;
  output evc_flush_ack;
  input pwr_stop;

  localparam SET_IDX_W = $clog2(NUM_SETS);
  localparam DEMAND_DEPTH = 8;
  localparam DEMAND_COUNT_W = $clog2(DEMAND_DEPTH + 1);
  localparam JOB_DEPTH = 4;
  localparam JOB_COUNT_W = $clog2(JOB_DEPTH + 1);
  localparam JOB_W = 1 + LFN_W + WAY_W + LINE_MASK_W;
  localparam INFLIGHT_MAX = 128;
  localparam INFLIGHT_W = 8;
  localparam SCAN_PICKS = 16;
  localparam PICK_W = 5;
  localparam RETRY_WAIT = 64;
  localparam REVISIT_DEPTH = 16;
  localparam REVISIT_COUNT_W = $clog2(REVISIT_DEPTH + 1);
  localparam WAIT_W = 7;

  // Sequencer states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_PICK = 3'd1;
  localparam [2:0] ST_WAIT = 3'd2;
  localparam [2:0] ST_HOLD = 3'd3;

  // Flush states
  localparam [1:0] FL_IDLE = 2'd0;
  localparam [1:0] FL_SWEEP = 2'd1;
  localparam [1:0] FL_DRAIN = 2'd2;
  localparam [1:0] FL_ACK = 2'd3;

  // Pick sources
  localparam [1:0] SRC_DEMAND = 2'd0;
  localparam [1:0] SRC_BUDGET = 2'd1;
  localparam [1:0] SRC_FLUSH = 2'd2;
  localparam [1:0] SRC_REVISIT = 2'd3;

  // Demand queue of sets without a replaceable way. A demand that finds the
  // queue full is dropped, because the directory raises it again on the next
  // refusal.
  wire demand_out_valid;
  wire [SET_W-1:0] demand_out_set;
  wire demand_pop;
  wire demand_in_ready;
  wire [DEMAND_COUNT_W-1:0] demand_count;

  iol_fifo #(
      .WIDTH(SET_W),
      .DEPTH(DEMAND_DEPTH)
  ) u_demand (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(dir_evc_demand_valid && demand_in_ready),
      .in_ready(demand_in_ready),
      .in_data(dir_evc_demand_set),
      .out_valid(demand_out_valid),
      .out_ready(demand_pop),
      .out_data(demand_out_set),
      .count(demand_count)
  );

  // Jobs waiting for the page writer
  wire job_in_valid;
  wire job_in_ready;
  wire job_out_valid;
  wire [JOB_W-1:0] job_out_data;
  wire [JOB_COUNT_W-1:0] job_count;

  iol_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(JOB_DEPTH)
  ) u_jobs (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(job_in_valid),
      .in_ready(job_in_ready),
      .in_data({
        dir_evc_rsp_flags[WFLAG_POISON], dir_evc_rsp_lfn, dir_evc_rsp_way, dir_evc_rsp_vmask
      }),
      .out_valid(job_out_valid),
      .out_ready(pgw_evc_job_ready),
      .out_data(job_out_data),
      .count(job_count)
  );

  // Flush sets that still hold a frame being cleaned. The sweep parks such a set
  // here and moves on, so that it does not wait for one job at a time.
  wire revisit_push;
  wire revisit_in_ready;
  wire revisit_valid;
  wire [SET_W-1:0] revisit_set;
  wire revisit_pop;
  wire [REVISIT_COUNT_W-1:0] revisit_count;

  assign evc_job_valid = job_out_valid;
  assign evc_job_poison = job_out_data[JOB_W-1];
  assign evc_job_lfn = job_out_data[JOB_W-2-:LFN_W];
  assign evc_job_way = job_out_data[LINE_MASK_W+:WAY_W];
  assign evc_job_vmask = job_out_data[LINE_MASK_W-1:0];
  assign evc_job_src_valid = 1'b0;
  assign evc_job_src_pfa = {PFA_W{1'b0}};
  assign evc_job_seq_valid = 1'b0;
  assign evc_job_seq = {SEQ_W{1'b0}};
  assign evc_job_die = {DIE_W{1'b0}};

  // Budget pressure, counting frames already being cleaned as clean
  reg [INFLIGHT_W-1:0] inflight_q;
  wire [FRAME_ID_W:0] inflight_wide = {{(FRAME_ID_W + 1 - INFLIGHT_W) {1'b0}}, inflight_q};
  wire frames_over = dir_dirty_frames > (reg_frame_high + inflight_wide);
  wire lines_over = dir_dirty_lines > reg_line_high;
  wire hard_over = (dir_dirty_frames >= reg_frame_budget) || (dir_dirty_lines >= reg_line_budget);
  reg pressure_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pressure_q <= 1'b0;
    end else begin
      pressure_q <= frames_over || lines_over || hard_over;
    end
  end

  // Clock hand over the sets for budget cleaning
  reg [SET_IDX_W-1:0] hand_q;
  reg [SET_IDX_W:0] sweep_left_q;
  reg [PICK_W-1:0] picks_q;
  reg [WAIT_W-1:0] wait_q;
  reg [2:0] state_q;
  reg [1:0] flush_state_q;
  reg [1:0] source_q;
  reg [SET_W-1:0] pick_set_q;

  wire inflight_room = inflight_q < INFLIGHT_MAX[INFLIGHT_W-1:0];
  wire can_pick = !pwr_stop && inflight_room && (job_count < JOB_DEPTH[JOB_COUNT_W-1:0] - 1);
  wire flush_sweeping = flush_state_q == FL_SWEEP;
  wire want_demand = demand_out_valid && (flush_state_q != FL_DRAIN);
  // Budget cleaning pauses during a flush, and demands wait while it drains,
  // so that the flush waits only for a bounded set of jobs.
  wire flushing = (flush_state_q == FL_SWEEP) || (flush_state_q == FL_DRAIN);
  wire want_budget = pressure_q && !flushing;
  wire sweep_open = sweep_left_q != {(SET_IDX_W + 1) {1'b0}};
  wire want_flush = flush_sweeping && sweep_open && revisit_in_ready;
  wire want_revisit = flush_sweeping && revisit_valid && (!sweep_open || !revisit_in_ready);
  wire flush_source = (source_q == SRC_FLUSH) || (source_q == SRC_REVISIT);
  wire rsp_done = dir_evc_rsp_valid && (dir_evc_rsp_code == DRSP_DONE);
  wire rsp_absent = dir_evc_rsp_valid && (dir_evc_rsp_code == DRSP_ABSENT);
  wire rsp_declined = dir_evc_rsp_valid && (dir_evc_rsp_code == DRSP_DECLINED);
  wire rsp_refused = dir_evc_rsp_valid && !rsp_done && !rsp_absent && !rsp_declined;

  assign demand_pop = (state_q == ST_WAIT) && (source_q == SRC_DEMAND) && dir_evc_rsp_valid &&
      !rsp_refused;
  assign job_in_valid = rsp_done;

  // Revisit queue traffic
  wire in_wait_rsp = (state_q == ST_WAIT) && dir_evc_rsp_valid;
  assign revisit_pop = (state_q == ST_IDLE) && can_pick && !want_demand && want_revisit;
  assign revisit_push = in_wait_rsp && (((source_q == SRC_FLUSH) && rsp_declined) ||
      ((source_q == SRC_REVISIT) && !rsp_absent));

  iol_fifo #(
      .WIDTH(SET_W),
      .DEPTH(REVISIT_DEPTH)
  ) u_revisit (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(revisit_push),
      .in_ready(revisit_in_ready),
      .in_data(pick_set_q),
      .out_valid(revisit_valid),
      .out_ready(revisit_pop),
      .out_data(revisit_set),
      .count(revisit_count)
  );

  // Pick and clean one frame at a time; the NAND program rate is far below
  // the rate of this loop, so a single outstanding operation is enough.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      source_q <= SRC_BUDGET;
      pick_set_q <= {SET_W{1'b0}};
      hand_q <= {SET_IDX_W{1'b0}};
      picks_q <= {PICK_W{1'b0}};
      wait_q <= {WAIT_W{1'b0}};
      sweep_left_q <= {(SET_IDX_W + 1) {1'b0}};
      flush_state_q <= FL_IDLE;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (can_pick && want_demand) begin
            state_q <= ST_PICK;
            source_q <= SRC_DEMAND;
            pick_set_q <= demand_out_set;
          end else if (can_pick && want_flush) begin
            state_q <= ST_PICK;
            source_q <= SRC_FLUSH;
            pick_set_q <= {{(SET_W - SET_IDX_W) {1'b0}}, hand_q};
          end else if (can_pick && want_revisit) begin
            state_q <= ST_PICK;
            source_q <= SRC_REVISIT;
            pick_set_q <= revisit_set;
          end else if (can_pick && want_budget) begin
            state_q <= ST_PICK;
            source_q <= SRC_BUDGET;
            pick_set_q <= {{(SET_W - SET_IDX_W) {1'b0}}, hand_q};
          end
        end
        ST_PICK: begin
          if (evc_dop_ready) begin
            state_q <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          if (dir_evc_rsp_valid) begin
            state_q <= ST_IDLE;
            if (source_q == SRC_REVISIT) begin
              // Back into the queue unless clean, and pause after a refusal or decline
              if (rsp_declined || rsp_refused) begin
                state_q <= ST_HOLD;
                wait_q  <= RETRY_WAIT[WAIT_W-1:0];
              end
            end else if ((source_q == SRC_FLUSH) && rsp_declined) begin
              // Park the set and move on
              picks_q <= {PICK_W{1'b0}};
              hand_q <= hand_q + 1'b1;
              sweep_left_q <= sweep_left_q - 1'b1;
            end else if (source_q != SRC_DEMAND) begin
              // Keep the flush on a set until the directory finds it clean, because the
              // pick share left over from budget cleaning would skip dirty frames
              if (rsp_done && (source_q == SRC_FLUSH)) begin
                picks_q <= {PICK_W{1'b0}};
              end else if (rsp_done && (picks_q != SCAN_PICKS[PICK_W-1:0] - 1'b1)) begin
                picks_q <= picks_q + 1'b1;
              end else if (rsp_declined || rsp_refused) begin
                state_q <= ST_HOLD;
                wait_q  <= RETRY_WAIT[WAIT_W-1:0];
              end else begin
                // Move the hand once the set is clean or had its share
                picks_q <= {PICK_W{1'b0}};
                hand_q  <= hand_q + 1'b1;
                if (source_q == SRC_FLUSH) begin
                  sweep_left_q <= sweep_left_q - 1'b1;
                end
              end
            end else if (rsp_refused) begin
              state_q <= ST_HOLD;
              wait_q  <= RETRY_WAIT[WAIT_W-1:0];
            end
          end
        end
        ST_HOLD: begin
          if (wait_q == {WAIT_W{1'b0}}) begin
            state_q <= ST_IDLE;
          end else begin
            wait_q <= wait_q - 1'b1;
          end
        end
        default: state_q <= ST_IDLE;
      endcase

      // Persistence flush sweep
      case (flush_state_q)
        FL_IDLE: begin
          if (flush_req && !pwr_stop) begin
            flush_state_q <= FL_SWEEP;
            sweep_left_q  <= NUM_SETS[SET_IDX_W:0];
          end
        end
        FL_SWEEP: begin
          if (!sweep_open && !revisit_valid && state_q == ST_IDLE) begin
            flush_state_q <= FL_DRAIN;
          end
        end
        FL_DRAIN: begin
          if (inflight_q == {INFLIGHT_W{1'b0}} && job_count == {JOB_COUNT_W{1'b0}}) begin
            flush_state_q <= FL_ACK;
          end
        end
        FL_ACK: begin
          if (!flush_req) begin
            flush_state_q <= FL_IDLE;
          end
        end
        default: flush_state_q <= FL_IDLE;
      endcase
    end
  end

  // Jobs between pick and page writer completion
  wire job_issued = rsp_done;
  wire job_finished = pgw_evc_done_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= {INFLIGHT_W{1'b0}};
    end else if (job_issued && !job_finished) begin
      inflight_q <= inflight_q + 1'b1;
    end else if (!job_issued && job_finished) begin
      inflight_q <= inflight_q - 1'b1;
    end
  end

  // Directory operation
  assign evc_dop_valid = state_q == ST_PICK;
  assign evc_dop_code  = flush_source ? DOP_FLUSH_SCAN : DOP_CLEAN_PICK;
  assign evc_dop_lfn   = {{(LFN_W - SET_W) {1'b0}}, pick_set_q};
  assign evc_dop_way   = {WAY_W{1'b0}};
  assign evc_dop_mask  = {LINE_MASK_W{1'b0}};
  assign evc_dop_mask2 = {LINE_MASK_W{1'b0}};
  assign evc_dop_flags = {DFLAG_W{1'b0}};

  assign evc_flush_ack = flush_state_q == FL_ACK;

  // Responses carry no information the evictor needs beyond these fields
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_rsp = &{1'b0, dir_evc_rsp_dmask, dir_evc_rsp_flags, pgw_evc_done_lfn,
      pgw_evc_done_ok, demand_in_ready, demand_count, job_in_ready, revisit_count};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
