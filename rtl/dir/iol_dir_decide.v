// Frame directory compare and decision

module iol_dir_decide (
    clk,
    rst_n,
    // operation in the compare stage
    s2_valid_q,
    s2_code_q,
    s2_lfn_q,
    s2_line_bit_q,
    s2_way_q,
    s2_mask_q,
    s2_mask2_q,
    s2_mask2_count_q,
    s2_flags_q,
    s2_drd_ok_q,
    s2_dwr_ok_q,
    s2_space_ok_q,
    // ways of the set
    plru_s2,
    word_s2,
    match_s2,
    dirty_s2,
    busy_s2,
    // budgets and credits
    no_credit,
    lines_full,
    frames_full,
    // decision
    rsp_code_s2,
    report_s2,
    rsp_lfn_s2,
    way_we_s2,
    way_s2,
    word_new_s2,
    plru_we_s2,
    plru_touched_s2,
    drd_s2,
    dwr_s2,
    poison_s2,
    event_s2,
    event_code_s2,
    credit_take_s2,
    demand_fire_s2,
    count_bits_s2,
    line_inc_s2,
    line_add_s2,
    line_sub_s2,
    line_reload_s2,
    line_bound_s2,
    frame_up_s2,
    frame_down_s2
);

  parameter NUM_SETS = 2048;

  `include "iol_defs.vh"
  `include "iol_dir_defs.vh"

  // Demand events for one set are spaced by this many cycles
  localparam DEMAND_HOLD = 32;
  localparam HOLD_W = $clog2(DEMAND_HOLD + 1);
  localparam [HOLD_W-1:0] HOLD_START = DEMAND_HOLD;

  input clk;
  input rst_n;

  input s2_valid_q;
  input [DOP_W-1:0] s2_code_q;
  input [LFN_W-1:0] s2_lfn_q;
  input [LINE_MASK_W-1:0] s2_line_bit_q;
  input [WAY_W-1:0] s2_way_q;
  input [LINE_MASK_W-1:0] s2_mask_q;
  input [LINE_MASK_W-1:0] s2_mask2_q;
  input [COUNT_W-1:0] s2_mask2_count_q;
  input [DFLAG_W-1:0] s2_flags_q;
  input s2_drd_ok_q;
  input s2_dwr_ok_q;
  input s2_space_ok_q;

  input [PLRU_W-1:0] plru_s2;
  input [NUM_WAYS*WORD_W-1:0] word_s2;
  input [NUM_WAYS-1:0] match_s2;
  input [NUM_WAYS-1:0] dirty_s2;
  input [NUM_WAYS-1:0] busy_s2;

  input no_credit;
  input lines_full;
  input frames_full;

  output reg [DRSP_W-1:0] rsp_code_s2;
  output reg report_s2;
  output reg [LFN_W-1:0] rsp_lfn_s2;
  output reg way_we_s2;
  output reg [WAY_W-1:0] way_s2;
  output reg [WORD_W-1:0] word_new_s2;
  output reg plru_we_s2;
  output [PLRU_W-1:0] plru_touched_s2;
  output reg drd_s2;
  output reg dwr_s2;
  output reg poison_s2;
  output reg event_s2;
  output reg [MEV_W-1:0] event_code_s2;
  output reg credit_take_s2;
  output demand_fire_s2;
  output reg [LINE_MASK_W-1:0] count_bits_s2;
  output reg line_inc_s2;
  output reg line_add_s2;
  output reg line_sub_s2;
  output reg line_reload_s2;
  output reg [DELTA_W-1:0] line_bound_s2;
  output reg frame_up_s2;
  output reg frame_down_s2;

  wire [SET_BITS-1:0] s2_set = s2_lfn_q[SET_BITS-1:0];
  wire [TAG_BITS-1:0] s2_tag_bits = s2_lfn_q[LFN_W-1:SET_BITS];

  // Summarize each way
  wire [NUM_WAYS-1:0] present_s2;
  wire [NUM_WAYS-1:0] free_s2;
  wire [NUM_WAYS-1:0] spare_s2;
  wire [NUM_WAYS-1:0] cleanable_s2;
  wire [NUM_WAYS-1:0] stuck_s2;

  genvar way;
  generate
    for (way = 0; way < NUM_WAYS; way = way + 1) begin : g_way
      wire [WORD_W-1:0] word = word_s2[way*WORD_W+:WORD_W];
      assign present_s2[way] = word[PRESENT_BIT];
      assign free_s2[way] = !present_s2[way];
      assign spare_s2[way] = !present_s2[way] || (!dirty_s2[way] && !busy_s2[way]);
      assign cleanable_s2[way] = present_s2[way] && dirty_s2[way] && !busy_s2[way];
      assign stuck_s2[way] = present_s2[way] && dirty_s2[way] && busy_s2[way];
    end
  endgenerate

  // Find the hit way
  reg hit_s2;
  reg [WAY_W-1:0] hit_way_s2;
  reg [WORD_W-1:0] hit_word_s2;
  integer index;

  always @(*) begin
    hit_s2      = |match_s2;
    hit_way_s2  = {WAY_W{1'b0}};
    hit_word_s2 = {WORD_W{1'b0}};
    for (index = 0; index < NUM_WAYS; index = index + 1) begin
      if (match_s2[index]) begin
        hit_way_s2 = hit_way_s2 | index[WAY_W-1:0];
      end
      hit_word_s2 = hit_word_s2 | ({WORD_W{match_s2[index]}} & word_s2[index*WORD_W+:WORD_W]);
    end
  end

  wire [WORD_W-1:0] op_word_s2 = word_s2[s2_way_q*WORD_W+:WORD_W];

  // Choose a way to replace or to clean
  wire [NUM_WAYS-1:0] candidates_s2;
  wire [WAY_W-1:0] victim_s2;
  wire [NUM_WAYS-1:0] victim_onehot_s2;
  reg [WAY_W-1:0] touch_way_s2;

  assign candidates_s2 = ((s2_code_q == DOP_CLEAN_PICK) || (s2_code_q == DOP_FLUSH_SCAN)) ?
      cleanable_s2 : ((|free_s2) ? free_s2 : spare_s2);

  iol_dir_plru u_plru (
      .plru         (plru_s2),
      .candidates   (candidates_s2),
      .victim       (victim_s2),
      .victim_onehot(victim_onehot_s2),
      .touch_way    (touch_way_s2),
      .plru_touched (plru_touched_s2)
  );

  // Select the victim's word by its one-hot pick
  // The pick is not encoded first, because this select is on the slowest path of the stage.
  reg [WORD_W-1:0] pick_word_s2;
  integer pick_index;

  always @(*) begin
    pick_word_s2 = {WORD_W{1'b0}};
    for (pick_index = 0; pick_index < NUM_WAYS; pick_index = pick_index + 1) begin
      pick_word_s2 = pick_word_s2 |
          ({WORD_W{victim_onehot_s2[pick_index]}} & word_s2[pick_index*WORD_W+:WORD_W]);
    end
  end

  // Count the lines whose dirty state changes
  always @(*) begin
    case (s2_code_q)
      DOP_FILL_CLOSE: count_bits_s2 = s2_mask2_q & ~op_word_s2[DMASK_LSB+:LINE_MASK_W];
      DOP_CLEAN_DONE:
      count_bits_s2 = op_word_s2[DMASK_LSB+:LINE_MASK_W] & op_word_s2[VMASK_LSB+:LINE_MASK_W];
      DOP_RELOAD: count_bits_s2 = op_word_s2[DMASK_LSB+:LINE_MASK_W];
      default: count_bits_s2 = {LINE_MASK_W{1'b0}};
    endcase
  end

  // Decide the operation
  reg demand_s2;
  wire [LINE_MASK_W-1:0] hit_vmask = hit_word_s2[VMASK_LSB+:LINE_MASK_W];
  wire [LINE_MASK_W-1:0] hit_dmask = hit_word_s2[DMASK_LSB+:LINE_MASK_W];
  wire [FLAG_BITS-1:0] hit_flags = hit_word_s2[FLAG_LSB+:FLAG_BITS];
  wire [LINE_MASK_W-1:0] op_vmask = op_word_s2[VMASK_LSB+:LINE_MASK_W];
  wire [LINE_MASK_W-1:0] op_dmask = op_word_s2[DMASK_LSB+:LINE_MASK_W];
  wire [FLAG_BITS-1:0] op_flags = op_word_s2[FLAG_LSB+:FLAG_BITS];
  wire line_valid = hit_s2 && (|(hit_vmask & s2_line_bit_q));
  wire line_dirty = hit_s2 && (|(hit_dmask & s2_line_bit_q));
  wire hit_dirty = hit_s2 && (|hit_dmask);
  wire op_dirty = |op_dmask;
  wire any_spare = |spare_s2;
  wire full_line = &s2_mask_q;
  wire partial_new = !full_line && !line_valid;
  wire [WORD_W-1:0] fresh_word = {1'b1, s2_tag_bits, {(WORD_W - 1 - TAG_BITS) {1'b0}}};
  wire keep_dirty = op_flags[WFLAG_REDIRTY] || s2_flags_q[DFLAG_KEEP_DIRTY];
  wire [DELTA_W-1:0] count_reload = {1'b0, s2_mask2_count_q};

  always @(*) begin
    rsp_code_s2    = DRSP_REFUSED;
    report_s2      = 1'b0;
    way_we_s2      = 1'b0;
    way_s2         = s2_way_q;
    word_new_s2    = op_word_s2;
    plru_we_s2     = 1'b0;
    touch_way_s2   = hit_way_s2;
    drd_s2         = 1'b0;
    dwr_s2         = 1'b0;
    poison_s2      = 1'b0;
    event_s2       = 1'b0;
    event_code_s2  = MEV_READ_WAIT;
    credit_take_s2 = 1'b0;
    demand_s2      = 1'b0;
    line_inc_s2    = 1'b0;
    line_add_s2    = 1'b0;
    line_sub_s2    = 1'b0;
    line_reload_s2 = 1'b0;
    line_bound_s2  = {DELTA_W{1'b0}};
    frame_up_s2    = 1'b0;
    frame_down_s2  = 1'b0;

    if (s2_valid_q) begin
      case (s2_code_q)
        DOP_HREAD: begin
          if (line_valid) begin
            // Hit
            if (s2_drd_ok_q) begin
              rsp_code_s2 = DRSP_HIT;
              way_s2 = hit_way_s2;
              drd_s2 = 1'b1;
              poison_s2 = hit_flags[WFLAG_POISON];
              plru_we_s2 = 1'b1;
            end
          end else if (hit_s2 && hit_flags[WFLAG_FILLQ]) begin
            // Wait for the pending fill
            if (s2_space_ok_q) begin
              rsp_code_s2 = DRSP_MISS;
              way_s2 = hit_way_s2;
              event_s2 = 1'b1;
              event_code_s2 = MEV_READ_WAIT;
              plru_we_s2 = 1'b1;
            end
          end else if (!s2_space_ok_q) begin
            rsp_code_s2 = DRSP_REFUSED;
          end else if (no_credit || !(hit_s2 || any_spare)) begin
            // Read around the cache when no entry or no way is free, and ask for room in a full
            // set. Refusing the read would make it wait for a cleaning, longer than the miss bound.
            rsp_code_s2 = DRSP_AROUND;
            way_s2 = {WAY_W{1'b0}};
            event_s2 = 1'b1;
            event_code_s2 = MEV_READ_AROUND;
            demand_s2 = !hit_s2 && !any_spare;
          end else begin
            // Start a fill, allocating a way when absent
            rsp_code_s2 = DRSP_MISS;
            way_s2 = hit_s2 ? hit_way_s2 : victim_s2;
            touch_way_s2 = way_s2;
            word_new_s2 = hit_s2 ? hit_word_s2 : fresh_word;
            word_new_s2[FLAG_LSB+WFLAG_FILLQ] = 1'b1;
            way_we_s2 = 1'b1;
            event_s2 = 1'b1;
            event_code_s2 = MEV_READ_NEW;
            credit_take_s2 = 1'b1;
            plru_we_s2 = 1'b1;
          end
        end

        DOP_HWRITE: begin
          demand_s2 = !hit_s2 && !any_spare;
          if ((hit_s2 && hit_flags[WFLAG_FILLING] && !line_valid) || (!hit_s2 && !any_spare) ||
              !s2_dwr_ok_q || (partial_new && !s2_space_ok_q) ||
              (partial_new && !(hit_s2 && hit_flags[WFLAG_FILLQ]) && no_credit) ||
              (!line_dirty && lines_full) || (!hit_dirty && frames_full)) begin
            rsp_code_s2 = DRSP_REFUSED;
          end else begin
            way_s2 = hit_s2 ? hit_way_s2 : victim_s2;
            touch_way_s2 = way_s2;
            word_new_s2 = hit_s2 ? hit_word_s2 : fresh_word;
            word_new_s2[DMASK_LSB+:LINE_MASK_W] = word_new_s2[DMASK_LSB+:LINE_MASK_W] |
                s2_line_bit_q;
            if (partial_new) begin
              // Partial write to an invalid line: bytes wait for the fill
              rsp_code_s2 = DRSP_MISS;
              word_new_s2[FLAG_LSB+WFLAG_FILLQ] = 1'b1;
              event_s2 = 1'b1;
              if (hit_s2 && hit_flags[WFLAG_FILLQ]) begin
                event_code_s2 = MEV_PART_MERGE;
              end else begin
                event_code_s2  = MEV_PART_NEW;
                credit_take_s2 = 1'b1;
              end
            end else begin
              rsp_code_s2 = DRSP_HIT;
              word_new_s2[VMASK_LSB+:LINE_MASK_W] = word_new_s2[VMASK_LSB+:LINE_MASK_W] |
                  s2_line_bit_q;
              if (word_new_s2[FLAG_LSB+WFLAG_CLEANING]) begin
                word_new_s2[FLAG_LSB+WFLAG_REDIRTY] = 1'b1;
              end
            end
            way_we_s2 = 1'b1;
            dwr_s2 = 1'b1;
            poison_s2 = hit_s2 && hit_flags[WFLAG_POISON];
            plru_we_s2 = 1'b1;
            line_inc_s2 = !line_dirty;
            line_bound_s2 = {{(DELTA_W - 1) {1'b0}}, !line_dirty};
            frame_up_s2 = !hit_dirty;
          end
        end

        DOP_FILL_COMMIT: begin
          rsp_code_s2 = DRSP_DONE;
          report_s2 = 1'b1;
          word_new_s2[FLAG_LSB+WFLAG_FILLING] = 1'b1;
          way_we_s2 = 1'b1;
        end

        DOP_FILL_CLOSE: begin
          rsp_code_s2 = DRSP_DONE;
          report_s2 = 1'b1;
          word_new_s2[VMASK_LSB+:LINE_MASK_W] = op_vmask | s2_mask_q | s2_mask2_q;
          word_new_s2[DMASK_LSB+:LINE_MASK_W] = op_dmask | s2_mask2_q;
          word_new_s2[FLAG_LSB+WFLAG_FILLQ] = 1'b0;
          word_new_s2[FLAG_LSB+WFLAG_FILLING] = 1'b0;
          if (op_flags[WFLAG_CLEANING] && (|s2_mask2_q)) begin
            word_new_s2[FLAG_LSB+WFLAG_REDIRTY] = 1'b1;
          end
          if (s2_flags_q[DFLAG_POISON]) begin
            word_new_s2[FLAG_LSB+WFLAG_POISON] = 1'b1;
          end
          way_we_s2 = 1'b1;
          line_add_s2 = 1'b1;
          line_bound_s2 = count_reload;
          frame_up_s2 = !op_dirty && (|s2_mask2_q);
        end

        DOP_CLEAN_PICK, DOP_FLUSH_SCAN: begin
          if (|cleanable_s2) begin
            rsp_code_s2 = DRSP_DONE;
            report_s2 = 1'b1;
            way_s2 = victim_s2;
            word_new_s2 = pick_word_s2;
            word_new_s2[FLAG_LSB+WFLAG_CLEANING] = 1'b1;
            word_new_s2[FLAG_LSB+WFLAG_REDIRTY] = 1'b0;
            way_we_s2 = 1'b1;
          end else if ((s2_code_q == DOP_FLUSH_SCAN) && (|stuck_s2)) begin
            rsp_code_s2 = DRSP_DECLINED;
          end else begin
            rsp_code_s2 = DRSP_ABSENT;
          end
        end

        DOP_CLEAN_START: begin
          if (!hit_s2 || !hit_dirty) begin
            rsp_code_s2 = DRSP_ABSENT;
          end else if (|(hit_flags & BUSY_FLAGS)) begin
            rsp_code_s2 = DRSP_REFUSED;
          end else begin
            rsp_code_s2 = DRSP_DONE;
            report_s2 = 1'b1;
            way_s2 = hit_way_s2;
            word_new_s2 = hit_word_s2;
            word_new_s2[FLAG_LSB+WFLAG_CLEANING] = 1'b1;
            word_new_s2[FLAG_LSB+WFLAG_REDIRTY] = 1'b0;
            way_we_s2 = 1'b1;
          end
        end

        DOP_CLEAN_DONE: begin
          rsp_code_s2 = DRSP_DONE;
          report_s2 = 1'b1;
          word_new_s2[FLAG_LSB+WFLAG_CLEANING] = 1'b0;
          word_new_s2[FLAG_LSB+WFLAG_REDIRTY] = 1'b0;
          if (!keep_dirty) begin
            // Lines still waiting for a fill stay dirty
            word_new_s2[DMASK_LSB+:LINE_MASK_W] = op_dmask & ~op_vmask;
            line_sub_s2 = 1'b1;
            frame_down_s2 = op_dirty && !(|(op_dmask & ~op_vmask));
          end
          way_we_s2 = 1'b1;
        end

        DOP_PROBE: begin
          if (!hit_s2) begin
            rsp_code_s2 = DRSP_ABSENT;
          end else begin
            rsp_code_s2 = DRSP_DONE;
            report_s2 = 1'b1;
            way_s2 = hit_way_s2;
            word_new_s2 = hit_word_s2;
            if (s2_flags_q[DFLAG_PIN] && !hit_dirty && !(|(hit_flags & BUSY_FLAGS))) begin
              word_new_s2[FLAG_LSB+WFLAG_PINNED] = 1'b1;
              way_we_s2 = 1'b1;
            end
          end
        end

        DOP_UNPIN: begin
          rsp_code_s2 = DRSP_DONE;
          report_s2 = 1'b1;
          word_new_s2[FLAG_LSB+WFLAG_PINNED] = 1'b0;
          way_we_s2 = 1'b1;
        end

        DOP_RELOAD: begin
          rsp_code_s2 = DRSP_DONE;
          report_s2 = 1'b1;
          word_new_s2 = fresh_word;
          word_new_s2[VMASK_LSB+:LINE_MASK_W] = s2_mask_q | s2_mask2_q;
          word_new_s2[DMASK_LSB+:LINE_MASK_W] = s2_mask2_q;
          word_new_s2[FLAG_LSB+WFLAG_POISON] = s2_flags_q[DFLAG_POISON];
          way_we_s2 = 1'b1;
          line_sub_s2 = 1'b1;
          line_reload_s2 = 1'b1;
          line_bound_s2 = count_reload;
          frame_up_s2 = !op_dirty && (|s2_mask2_q);
          frame_down_s2 = op_dirty && !(|s2_mask2_q);
        end

        default: begin
          rsp_code_s2 = DRSP_REFUSED;
        end
      endcase
    end
  end

  // Report the frame of the response apart from the decision
  // A hit, a probe and a reload report the frame they were given, because a way matches only on
  // that tag. So only a pick and the operations on a named way take the tag from a way word.
  wire pick_code = (s2_code_q == DOP_CLEAN_PICK) || (s2_code_q == DOP_FLUSH_SCAN);
  wire named_way_code = (s2_code_q == DOP_FILL_COMMIT) || (s2_code_q == DOP_FILL_CLOSE) ||
      (s2_code_q == DOP_CLEAN_DONE) || (s2_code_q == DOP_UNPIN);

  always @(*) begin
    rsp_lfn_s2 = s2_lfn_q;
    if (s2_valid_q && pick_code && (|cleanable_s2)) begin
      rsp_lfn_s2 = {pick_word_s2[TAG_LSB+:TAG_BITS], s2_set};
    end else if (s2_valid_q && named_way_code) begin
      rsp_lfn_s2 = {op_word_s2[TAG_LSB+:TAG_BITS], s2_set};
    end
  end

  // Space demand events for the same set
  reg [SET_BITS-1:0] demand_set_q;
  reg [  HOLD_W-1:0] demand_hold_q;

  assign demand_fire_s2 = demand_s2 && !((demand_hold_q != {HOLD_W{1'b0}}) &&
      (demand_set_q == s2_set));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demand_set_q  <= {SET_BITS{1'b0}};
      demand_hold_q <= {HOLD_W{1'b0}};
    end else if (demand_fire_s2) begin
      demand_set_q  <= s2_set;
      demand_hold_q <= HOLD_START;
    end else if (demand_hold_q != {HOLD_W{1'b0}}) begin
      demand_hold_q <= demand_hold_q - 1'b1;
    end
  end

endmodule
