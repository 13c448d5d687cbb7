// Slot age matrix

module iol_miss_age (
    clk,
    rst_n,
    open_valid,
    open_index,
    free_vec,
    older
);

  parameter SLOTS = 32;
  parameter INDEX_W = 5;

  input clk;
  input rst_n;
  input open_valid;
  input [INDEX_W-1:0] open_index;
  input [SLOTS-1:0] free_vec;
  // bit SLOTS * a + b is set when slot b opened before slot a
  output [SLOTS*SLOTS-1:0] older;

  reg [SLOTS-1:0] older_q[0:SLOTS-1];
  integer slot;

  // Make the opened slot younger than every live one
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        older_q[slot] <= {SLOTS{1'b0}};
      end
    end else if (open_valid) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (open_index == slot[INDEX_W-1:0]) begin
          older_q[slot] <= ~free_vec;
        end else begin
          older_q[slot][open_index] <= 1'b0;
        end
      end
    end
  end

  genvar row;

  generate
    for (row = 0; row < SLOTS; row = row + 1) begin : g_row
      assign older[row*SLOTS+:SLOTS] = older_q[row];
    end
  endgenerate

endmodule
