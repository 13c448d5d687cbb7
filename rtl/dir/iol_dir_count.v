// Frame directory credits and dirty counts

module iol_dir_count (
    clk,
    rst_n,
    // miss credits
    mis_dir_credit,
    credit_take_s2,
    no_credit,
    // changes decided in the compare stage
    count_bits_s2,
    line_inc_s2,
    line_add_s2,
    line_sub_s2,
    line_reload_s2,
    mask2_count_s2,
    line_bound_s2,
    frame_up_s2,
    frame_down_s2,
    // budgets and counts
    reg_frame_budget,
    reg_line_budget,
    lines_full,
    frames_full,
    dirty_frames_q,
    dirty_lines_q
);

  parameter NUM_SETS = 2048;
  parameter MISS_ENTRIES = 32;

  `include "iol_defs.vh"
  `include "iol_dir_defs.vh"

  localparam MISS_CNT_W = $clog2(MISS_ENTRIES + 1);
  localparam [MISS_CNT_W-1:0] CREDITS_START = MISS_ENTRIES[MISS_CNT_W-1:0];

  input clk;
  input rst_n;

  input mis_dir_credit;
  input credit_take_s2;
  output no_credit;

  input [LINE_MASK_W-1:0] count_bits_s2;
  input line_inc_s2;
  input line_add_s2;
  input line_sub_s2;
  input line_reload_s2;
  input [COUNT_W-1:0] mask2_count_s2;
  input [DELTA_W-1:0] line_bound_s2;
  input frame_up_s2;
  input frame_down_s2;

  input [FRAME_ID_W:0] reg_frame_budget;
  input [FRAME_ID_W+LINE_W:0] reg_line_budget;
  output lines_full;
  output frames_full;
  output reg [FRAMES_W-1:0] dirty_frames_q;
  output reg [LINES_W-1:0] dirty_lines_q;

  // Keep the miss credits. A credit taken by a decision leaves the count a cycle later, and the
  // next decision counts it as gone.
  reg [MISS_CNT_W-1:0] credits_q;
  reg credit_return_q;
  reg credit_taken_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_q       <= CREDITS_START;
      credit_return_q <= 1'b0;
      credit_taken_q  <= 1'b0;
    end else begin
      credit_return_q <= mis_dir_credit;
      credit_taken_q <= credit_take_s2;
      credits_q <= credits_q - {{(MISS_CNT_W - 1) {1'b0}}, credit_taken_q} +
          {{(MISS_CNT_W - 1) {1'b0}}, credit_return_q};
    end
  end

  assign no_credit = (credits_q == {MISS_CNT_W{1'b0}}) ||
      ((credits_q == {{(MISS_CNT_W - 1) {1'b0}}, 1'b1}) && credit_taken_q);

  // Register the line changes of the decision
  reg [LINE_MASK_W-1:0] s3_count_bits_q;
  reg s3_line_inc_q;
  reg s3_line_add_q;
  reg s3_line_sub_q;
  reg [COUNT_W-1:0] s3_reload_count_q;
  reg [DELTA_W-1:0] s3_line_bound_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_line_inc_q     <= 1'b0;
      s3_line_add_q     <= 1'b0;
      s3_line_sub_q     <= 1'b0;
      s3_reload_count_q <= {COUNT_W{1'b0}};
      s3_line_bound_q   <= {DELTA_W{1'b0}};
    end else begin
      s3_line_inc_q     <= line_inc_s2;
      s3_line_add_q     <= line_add_s2;
      s3_line_sub_q     <= line_sub_s2;
      s3_reload_count_q <= line_reload_s2 ? mask2_count_s2 : {COUNT_W{1'b0}};
      s3_line_bound_q   <= line_bound_s2;
    end
  end

  always @(posedge clk) begin
    s3_count_bits_q <= count_bits_s2;
  end

  // Count the changed lines a stage after the decision
  wire [COUNT_W-1:0] count_s3;
  wire [DELTA_W-1:0] line_delta_s3;

  iol_dir_popcount u_change_count (
      .bits (s3_count_bits_q),
      .count(count_s3)
  );

  assign line_delta_s3 = {{(DELTA_W - 1) {1'b0}}, s3_line_inc_q} +
      (s3_line_add_q ? {1'b0, count_s3} : {DELTA_W{1'b0}}) -
      (s3_line_sub_q ? {1'b0, count_s3} : {DELTA_W{1'b0}}) + {1'b0, s3_reload_count_q};

  // The dirty counts take each change a cycle late, so the decision and the population count
  // stay out of the adders. A frame budget check compares the pending change with the room left
  // under the budget, which gives the same answer as the settled count. The line count runs a
  // stage later still, so its check adds the largest change the operation just ahead can make.
  // A write can then be refused by the lines that operation cleans, and it is retried.
  reg [1:0] frame_pending_q;
  reg [FRAMES_W:0] frame_room_q;
  reg [DELTA_W-1:0] line_pending_q;
  reg [LINES_W:0] line_room_q;
  wire [FRAMES_W-1:0] frames_next;
  wire [FRAMES_W:0] frame_room_next;
  wire [FRAMES_W:0] frame_pending_wide;
  wire [LINES_W-1:0] lines_next;
  wire [LINES_W:0] line_room_next;
  wire [LINES_W:0] line_pending_wide;

  assign frame_pending_wide = {{(FRAMES_W - 1) {frame_pending_q[1]}}, frame_pending_q};
  assign frames_next = dirty_frames_q + frame_pending_wide[FRAMES_W-1:0];
  assign frame_room_next = {1'b0, reg_frame_budget} - {1'b0, frames_next};

  assign line_pending_wide = {
    {(LINES_W + 1 - DELTA_W) {line_pending_q[DELTA_W-1]}}, line_pending_q
  };
  assign lines_next = dirty_lines_q + line_pending_wide[LINES_W-1:0];
  assign line_room_next = {1'b0, reg_line_budget} - {1'b0, lines_next};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty_frames_q  <= {FRAMES_W{1'b0}};
      frame_pending_q <= 2'b00;
      frame_room_q    <= {(FRAMES_W + 1) {1'b0}};
      dirty_lines_q   <= {LINES_W{1'b0}};
      line_pending_q  <= {DELTA_W{1'b0}};
      line_room_q     <= {(LINES_W + 1) {1'b0}};
    end else begin
      dirty_frames_q  <= frames_next;
      frame_pending_q <= {frame_down_s2 && !frame_up_s2, frame_up_s2 != frame_down_s2};
      frame_room_q    <= frame_room_next;
      dirty_lines_q   <= lines_next;
      line_pending_q  <= line_delta_s3;
      line_room_q     <= line_room_next;
    end
  end

  // Check the budgets
  wire [LINES_W:0] line_ahead = line_pending_wide +
      {{(LINES_W + 1 - DELTA_W) {1'b0}}, s3_line_bound_q};
  assign lines_full  = ($signed(line_ahead) >= $signed(line_room_q));
  assign frames_full = ($signed(frame_pending_wide) >= $signed(frame_room_q));

endmodule
