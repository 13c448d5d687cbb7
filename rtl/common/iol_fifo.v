// Fall-through FIFO

module iol_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       in_valid,
    output wire                       in_ready,
    input  wire [          WIDTH-1:0] in_data,
    output wire                       out_valid,
    input  wire                       out_ready,
    output wire [          WIDTH-1:0] out_data,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  localparam PTR_WIDTH = $clog2(DEPTH);
  localparam COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam LAST_INDEX = DEPTH - 1;
  localparam [PTR_WIDTH-1:0] LAST_SLOT = LAST_INDEX[PTR_WIDTH-1:0];
  localparam [COUNT_WIDTH-1:0] FULL_COUNT = DEPTH[COUNT_WIDTH-1:0];
  localparam [COUNT_WIDTH-1:0] ONE = 1;

  // Storage is kept in column slices of at most 4,096 bits, the largest flop array that
  // synthesis takes as one memory
  localparam SLICE_BITS = 4096;
  localparam SLICE_W = (WIDTH * DEPTH <= SLICE_BITS) ? WIDTH : SLICE_BITS / DEPTH;
  localparam SLICES = (WIDTH + SLICE_W - 1) / SLICE_W;

  reg  [  PTR_WIDTH-1:0] wr_ptr_q;
  reg  [  PTR_WIDTH-1:0] rd_ptr_q;
  reg  [COUNT_WIDTH-1:0] count_q;
  reg  [COUNT_WIDTH-1:0] count_next;
  reg                    full_q;
  reg                    empty_q;

  wire                   push = in_valid && !full_q;
  wire                   pop = out_valid && out_ready;

  // Count entries
  always @(*) begin
    count_next = count_q;
    if (push && !pop) begin
      count_next = count_q + ONE;
    end else if (pop && !push) begin
      count_next = count_q - ONE;
    end
  end

  // Advance pointers and flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {PTR_WIDTH{1'b0}};
      rd_ptr_q <= {PTR_WIDTH{1'b0}};
      count_q  <= {COUNT_WIDTH{1'b0}};
      full_q   <= 1'b1;
      empty_q  <= 1'b1;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == LAST_SLOT) ? {PTR_WIDTH{1'b0}} : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == LAST_SLOT) ? {PTR_WIDTH{1'b0}} : rd_ptr_q + 1'b1;
      end
      count_q <= count_next;
      full_q  <= (count_next == FULL_COUNT);
      empty_q <= (count_next == {COUNT_WIDTH{1'b0}});
    end
  end

  // Write and read storage, slice by slice
  genvar slice;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      localparam LSB = slice * SLICE_W;
      localparam W = (WIDTH - LSB < SLICE_W) ? WIDTH - LSB : SLICE_W;

      reg [W-1:0] storage[0:DEPTH-1];

      always @(posedge clk) begin
        if (push) begin
          storage[wr_ptr_q] <= in_data[LSB+:W];
        end
      end

      assign out_data[LSB+:W] = storage[rd_ptr_q];
    end
  endgenerate

  assign in_ready  = !full_q;
  assign out_valid = !empty_q;
  assign count     = count_q;

endmodule
