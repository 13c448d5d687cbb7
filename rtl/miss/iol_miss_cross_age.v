// Age order between two slot tables

module iol_miss_cross_age (
    clk,
    rst_n,
    row_open_valid,
    row_open_index,
    column_open_valid,
    column_open_index,
    column_free_vec,
    older
);

  parameter ROWS = 32;
  parameter COLUMNS = 32;
  parameter ROW_INDEX_W = 5;
  parameter COLUMN_INDEX_W = 5;

  input clk;
  input rst_n;
  input row_open_valid;
  input [ROW_INDEX_W-1:0] row_open_index;
  input column_open_valid;
  input [COLUMN_INDEX_W-1:0] column_open_index;
  input [COLUMNS-1:0] column_free_vec;
  // bit COLUMNS * r + c is set when column slot c opened before row slot r
  output [ROWS*COLUMNS-1:0] older;

  reg [COLUMNS-1:0] older_q[0:ROWS-1];
  integer row_slot;

  // Make an opened row younger than every live column, and an opened column younger than every row
  // A row and a column that open in the same cycle leave the row older, because the opening column
  // is still free in that cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (row_slot = 0; row_slot < ROWS; row_slot = row_slot + 1) begin
        older_q[row_slot] <= {COLUMNS{1'b0}};
      end
    end else begin
      for (row_slot = 0; row_slot < ROWS; row_slot = row_slot + 1) begin
        if (row_open_valid && row_open_index == row_slot[ROW_INDEX_W-1:0]) begin
          older_q[row_slot] <= ~column_free_vec;
        end else if (column_open_valid) begin
          older_q[row_slot][column_open_index] <= 1'b0;
        end
      end
    end
  end

  genvar row;

  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      assign older[row*COLUMNS+:COLUMNS] = older_q[row];
    end
  endgenerate

endmodule
