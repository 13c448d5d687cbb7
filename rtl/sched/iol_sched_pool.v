// Scheduler request pool

module iol_sched_pool (
    clk,
    rst_n,
    enq_valid,
    enq_die,
    enq_class,
    enq_data,
    pop_valid,
    pop_die,
    pop_class,
    pop_data,
    list_nonempty,
    host_count,
    free_count
);

  parameter NUM_DIES = 16;
  parameter ENTRIES = 64;
  parameter WIDTH = 39;

  `include "iol_defs.vh"

  localparam NUM_CLASSES = 4;
  localparam CLASS_W = 2;
  localparam LISTS = NUM_DIES * NUM_CLASSES;
  localparam LIST_W = $clog2(LISTS);
  localparam IDX_W = $clog2(ENTRIES);
  localparam COUNT_W = $clog2(ENTRIES + 1);
  localparam [COUNT_W-1:0] ONE = 1;
  localparam [COUNT_W-1:0] ALL_FREE = ENTRIES[COUNT_W-1:0];

  input clk;
  input rst_n;

  input enq_valid;
  input [DIE_W-1:0] enq_die;
  input [CLASS_W-1:0] enq_class;
  input [WIDTH-1:0] enq_data;

  input pop_valid;
  input [DIE_W-1:0] pop_die;
  input [CLASS_W-1:0] pop_class;
  output [WIDTH-1:0] pop_data;

  output [LISTS-1:0] list_nonempty;
  output [NUM_DIES*COUNT_W-1:0] host_count;
  output [COUNT_W-1:0] free_count;

  // Entry storage
  reg     [  WIDTH-1:0] entry_data_q                    [0:ENTRIES-1];
  reg     [  IDX_W-1:0] entry_next_q                    [0:ENTRIES-1];
  reg     [ENTRIES-1:0] entry_free_q;
  reg     [COUNT_W-1:0] free_count_q;

  // Per-list pointers
  reg     [  IDX_W-1:0] head_q                          [  0:LISTS-1];
  reg     [  IDX_W-1:0] tail_q                          [  0:LISTS-1];
  reg     [COUNT_W-1:0] count_q                         [  0:LISTS-1];

  wire    [ LIST_W-1:0] enq_list = {enq_die, enq_class};
  wire    [ LIST_W-1:0] pop_list = {pop_die, pop_class};
  wire    [  IDX_W-1:0] pop_index = head_q[pop_list];

  // Find the lowest free entry
  reg     [  IDX_W-1:0] alloc_index;
  integer               f;
  always @(*) begin
    alloc_index = {IDX_W{1'b0}};
    for (f = ENTRIES - 1; f >= 0; f = f - 1) begin
      if (entry_free_q[f]) begin
        alloc_index = f[IDX_W-1:0];
      end
    end
  end

  wire same_list = enq_valid && pop_valid && (enq_list == pop_list);
  wire enq_count_zero = (count_q[enq_list] == {COUNT_W{1'b0}});
  wire pop_count_one = (count_q[pop_list] == ONE);
  wire enq_into_empty = enq_count_zero || (same_list && pop_count_one);

  // Update list pointers and counts
  integer l;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (l = 0; l < LISTS; l = l + 1) begin
        head_q[l]  <= {IDX_W{1'b0}};
        tail_q[l]  <= {IDX_W{1'b0}};
        count_q[l] <= {COUNT_W{1'b0}};
      end
      entry_free_q <= {ENTRIES{1'b1}};
      free_count_q <= ALL_FREE;
    end else begin
      if (pop_valid) begin
        head_q[pop_list] <= entry_next_q[pop_index];
        entry_free_q[pop_index] <= 1'b1;
      end
      if (enq_valid) begin
        tail_q[enq_list] <= alloc_index;
        entry_free_q[alloc_index] <= 1'b0;
        if (enq_into_empty) begin
          head_q[enq_list] <= alloc_index;
        end
      end
      if (same_list) begin
        count_q[enq_list] <= count_q[enq_list];
      end else begin
        if (pop_valid) begin
          count_q[pop_list] <= count_q[pop_list] - ONE;
        end
        if (enq_valid) begin
          count_q[enq_list] <= count_q[enq_list] + ONE;
        end
      end
      if (enq_valid && !pop_valid) begin
        free_count_q <= free_count_q - ONE;
      end else if (pop_valid && !enq_valid) begin
        free_count_q <= free_count_q + ONE;
      end
    end
  end

  // Write entries and links
  always @(posedge clk) begin
    if (enq_valid) begin
      entry_data_q[alloc_index] <= enq_data;
      if (!enq_into_empty) begin
        entry_next_q[tail_q[enq_list]] <= alloc_index;
      end
    end
  end

  assign pop_data   = entry_data_q[pop_index];
  assign free_count = free_count_q;

  genvar g;
  generate
    for (g = 0; g < LISTS; g = g + 1) begin : g_nonempty
      assign list_nonempty[g] = (count_q[g] != {COUNT_W{1'b0}});
    end
    for (g = 0; g < NUM_DIES; g = g + 1) begin : g_host_count
      assign host_count[g*COUNT_W+:COUNT_W] = count_q[g*NUM_CLASSES];
    end
  endgenerate

endmodule
