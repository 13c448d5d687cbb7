// Error log

module iol_regs_log (
    clk,
    rst_n,
    lane_valid,
    lane_entry,
    pop,
    lane_accept,
    count,
    head_entry
);

  parameter LANES = 9;
  parameter ENTRY_W = 40;

  localparam DEPTH = 16;
  localparam PTR_W = 4;
  localparam COUNT_W = PTR_W + 1;

  input clk;
  input rst_n;

  input [LANES-1:0] lane_valid;
  input [LANES*ENTRY_W-1:0] lane_entry;
  input pop;
  output [LANES-1:0] lane_accept;
  output [COUNT_W-1:0] count;
  output [ENTRY_W-1:0] head_entry;

  integer lane;
  genvar slot;

  reg [  PTR_W-1:0] wr_ptr_q;
  reg [  PTR_W-1:0] rd_ptr_q;
  reg [COUNT_W-1:0] count_q;

  // Rank each valid lane among the valid lanes before it
  reg [COUNT_W-1:0] lane_rank[0:LANES-1];
  reg [COUNT_W-1:0] arrivals;

  always @(*) begin
    arrivals = {COUNT_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_rank[lane] = arrivals;
      arrivals = arrivals + {{(COUNT_W - 1) {1'b0}}, lane_valid[lane]};
    end
  end

  // Take lanes while the room at the start of the cycle lasts
  wire [COUNT_W-1:0] room = DEPTH[COUNT_W-1:0] - count_q;
  wire [COUNT_W-1:0] pushed = (arrivals < room) ? arrivals : room;
  reg [LANES-1:0] accept;
  reg [PTR_W-1:0] lane_slot[0:LANES-1];

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      accept[lane] = lane_valid[lane] && (lane_rank[lane] < room);
      lane_slot[lane] = wr_ptr_q + lane_rank[lane][PTR_W-1:0];
    end
  end

  assign lane_accept = accept;

  // Pointers and count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      count_q  <= {COUNT_W{1'b0}};
    end else begin
      wr_ptr_q <= wr_ptr_q + pushed[PTR_W-1:0];
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q <= count_q + pushed - {{(COUNT_W - 1) {1'b0}}, pop};
    end
  end

  assign count = count_q;

  // Entry slots, each written by at most one lane
  wire [DEPTH*ENTRY_W-1:0] slot_entries;

  generate
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin : g_slot
      localparam [PTR_W-1:0] INDEX = slot;
      reg [ENTRY_W-1:0] entry_q;
      reg write;
      reg [ENTRY_W-1:0] write_entry;
      integer source;

      always @(*) begin
        write = 1'b0;
        write_entry = {ENTRY_W{1'b0}};
        for (source = 0; source < LANES; source = source + 1) begin
          if (accept[source] && (lane_slot[source] == INDEX)) begin
            write = 1'b1;
            write_entry = write_entry | lane_entry[source*ENTRY_W+:ENTRY_W];
          end
        end
      end

      always @(posedge clk) begin
        if (write) begin
          entry_q <= write_entry;
        end
      end

      assign slot_entries[slot*ENTRY_W+:ENTRY_W] = entry_q;
    end
  endgenerate

  assign head_entry = slot_entries[rd_ptr_q*ENTRY_W+:ENTRY_W];

endmodule
