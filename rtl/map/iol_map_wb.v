// Mapping write-back buffer

module iol_map_wb (
    clk,
    rst_n,
    // dirty victims
    push_valid,
    push_line,
    push_data,
    count,
    // line match
    look_line,
    look_match,
    look_id,
    // DRAM writes
    wb_valid,
    wb_ready,
    wb_line,
    wb_data,
    wb_sent,
    wb_done,
    // freed entries
    free_valid,
    free_id
);

  parameter DEPTH = 8;

  `include "iol_defs.vh"

  localparam LINE_ADDR_W = LFN_W - 4;
  localparam MLINE_W = 2 * DATA_W;
  localparam ID_W = $clog2(DEPTH);
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam [31:0] LAST_WIDE = DEPTH - 1;
  localparam [ID_W-1:0] LAST_ID = LAST_WIDE[ID_W-1:0];

  input clk;
  input rst_n;

  input push_valid;
  input [LINE_ADDR_W-1:0] push_line;
  input [MLINE_W-1:0] push_data;
  output [COUNT_W-1:0] count;

  input [LINE_ADDR_W-1:0] look_line;
  output look_match;
  output [ID_W-1:0] look_id;

  output wb_valid;
  input wb_ready;
  output [LINE_ADDR_W-1:0] wb_line;
  output [MLINE_W-1:0] wb_data;
  input wb_sent;
  input wb_done;

  output free_valid;
  output [ID_W-1:0] free_id;

  integer e;

  reg [DEPTH-1:0] valid_q;
  reg [LINE_ADDR_W-1:0] line_q[0:DEPTH-1];
  reg [ID_W-1:0] tail_q;
  reg [ID_W-1:0] send_q;
  reg [ID_W-1:0] beat_q;
  reg [ID_W-1:0] head_q;
  reg [COUNT_W-1:0] count_q;
  reg [COUNT_W-1:0] unsent_q;

  // Advance a ring pointer
  function [ID_W-1:0] step;
    input [ID_W-1:0] ptr;
    begin
      step = (ptr == LAST_ID) ? {ID_W{1'b0}} : ptr + 1'b1;
    end
  endfunction

  // Match a line against the entries still waiting for their write response
  reg look_match_c;
  reg [ID_W-1:0] look_id_c;

  always @(*) begin
    look_match_c = 1'b0;
    look_id_c = {ID_W{1'b0}};
    for (e = 0; e < DEPTH; e = e + 1) begin
      if (valid_q[e] && (line_q[e] == look_line)) begin
        look_match_c = 1'b1;
        look_id_c = e[ID_W-1:0];
      end
    end
  end

  assign look_match = look_match_c;
  assign look_id = look_id_c;

  wire send_take = wb_valid && wb_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q  <= {DEPTH{1'b0}};
      tail_q   <= {ID_W{1'b0}};
      send_q   <= {ID_W{1'b0}};
      beat_q   <= {ID_W{1'b0}};
      head_q   <= {ID_W{1'b0}};
      count_q  <= {COUNT_W{1'b0}};
      unsent_q <= {COUNT_W{1'b0}};
    end else begin
      if (push_valid) begin
        valid_q[tail_q] <= 1'b1;
        tail_q <= step(tail_q);
      end
      if (send_take) begin
        send_q <= step(send_q);
      end
      if (wb_sent) begin
        beat_q <= step(beat_q);
      end
      if (wb_done) begin
        valid_q[head_q] <= 1'b0;
        head_q <= step(head_q);
      end
      count_q <= count_q + {{(COUNT_W - 1) {1'b0}}, push_valid} -
          {{(COUNT_W - 1) {1'b0}}, wb_done};
      unsent_q <= unsent_q + {{(COUNT_W - 1) {1'b0}}, push_valid} -
          {{(COUNT_W - 1) {1'b0}}, send_take};
    end
  end

  always @(posedge clk) begin
    if (push_valid) begin
      line_q[tail_q] <= push_line;
    end
  end

  // Read the next line's data ahead, so it is ready when its first beat goes
  iol_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(MLINE_W)
  ) u_data (
      .clk(clk),
      .rd_en(1'b1),
      .rd_addr(wb_sent ? step(beat_q) : beat_q),
      .rd_data(wb_data),
      .wr_en(push_valid),
      .wr_addr(tail_q),
      .wr_data(push_data)
  );

  assign count = count_q;
  assign wb_valid = (unsent_q != {COUNT_W{1'b0}});
  assign wb_line = line_q[send_q];
  assign free_valid = wb_done;
  assign free_id = head_q;

endmodule
