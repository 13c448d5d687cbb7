// Frame directory count checker

module iol_dir_count_chk #(
    parameter int MISS_ENTRIES = 32
) (
    input logic clk,
    input logic rst_n,
    input logic credit_take_s2,
    input logic credit_return_q,
    input logic credit_taken_q,
    input logic [$clog2(MISS_ENTRIES+1)-1:0] credits_q,
    input logic [7:0] line_delta_s3,
    input logic [7:0] line_pending_q,
    input logic frame_up_s2,
    input logic frame_down_s2,
    input logic [1:0] frame_pending_q,
    input logic [15:0] dirty_frames_q,
    input logic [21:0] dirty_lines_q
);

  // Miss credits stay within the entry count
  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) credits_q <= MISS_ENTRIES);
  a_credit_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_take_s2 |-> int'(credits_q) > int'(credit_taken_q));
  a_credit_returned :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_return_q |-> int'(credits_q) - int'(credit_taken_q) < MISS_ENTRIES);

  // Dirty counts never wrap
  a_lines_floor :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_delta_s3[7] |-> int'(dirty_lines_q) + int'($signed(
      line_pending_q
  )) >= -int'($signed(
      line_delta_s3
  )));
  a_frames_floor :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_down_s2 |-> !frame_up_s2 &&
      int'(dirty_frames_q) + int'($signed(
      frame_pending_q
  )) > 0);

endmodule

bind iol_dir_count iol_dir_count_chk #(.MISS_ENTRIES(MISS_ENTRIES)) u_iol_dir_count_chk (.*);
