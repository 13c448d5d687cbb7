// Directory operation arbiter

module iol_dir_arb (
    clk,
    rst_n,
    enable,
    hst_valid,
    hst_ready,
    hst_take,
    bg_valid,
    bg_ready,
    bg_take
);

  parameter NUM_BG = 5;
  parameter AGE_LIMIT = 16;

  localparam AGE_W = $clog2(AGE_LIMIT + 1);
  localparam PTR_W = $clog2(NUM_BG);
  localparam [AGE_W-1:0] AGE_MAX = AGE_LIMIT;
  localparam [PTR_W-1:0] PORT_COUNT = NUM_BG;

  input clk;
  input rst_n;
  input enable;

  input hst_valid;
  output hst_ready;
  output hst_take;

  input [NUM_BG-1:0] bg_valid;
  output [NUM_BG-1:0] bg_ready;
  output [NUM_BG-1:0] bg_take;

  reg  [       PTR_W-1:0] pointer_q;
  reg  [AGE_W*NUM_BG-1:0] age_q;
  reg  [AGE_W*NUM_BG-1:0] age_next;
  reg                     age_block_q;
  reg                     age_block_next;
  reg  [      NUM_BG-1:0] bg_ready_c;
  reg  [       PTR_W-1:0] pointer_next;

  wire [PTR_W*NUM_BG-1:0] rank;

  // Host wins unless a background port has aged out
  assign hst_ready = enable && !age_block_q;
  assign hst_take  = hst_valid && hst_ready;

  // Rank every port from the round-robin pointer
  genvar port;
  generate
    for (port = 0; port < NUM_BG; port = port + 1) begin : g_rank
      localparam [PTR_W-1:0] PORT_ID = port;
      assign rank[port*PTR_W+:PTR_W] = (PORT_ID >= pointer_q) ? PORT_ID - pointer_q :
          PORT_ID + PORT_COUNT - pointer_q;
    end
  endgenerate

  // A port is ready when no port ahead of it in the order is valid, so its ready never
  // looks at its own valid.
  integer i;
  integer j;
  always @(*) begin
    for (i = 0; i < NUM_BG; i = i + 1) begin
      bg_ready_c[i] = enable && !hst_take;
      for (j = 0; j < NUM_BG; j = j + 1) begin
        if ((j != i) && bg_valid[j] && (rank[j*PTR_W+:PTR_W] < rank[i*PTR_W+:PTR_W])) begin
          bg_ready_c[i] = 1'b0;
        end
      end
    end
  end

  assign bg_ready = bg_ready_c;
  assign bg_take  = bg_valid & bg_ready_c;

  // Advance the pointer past the winner
  always @(*) begin
    pointer_next = pointer_q;
    for (i = 0; i < NUM_BG; i = i + 1) begin
      if (bg_take[i]) begin
        pointer_next = (i == NUM_BG - 1) ? {PTR_W{1'b0}} : i[PTR_W-1:0] + 1'b1;
      end
    end
  end

  // Count host operations taken while each port waits
  always @(*) begin
    age_block_next = 1'b0;
    for (i = 0; i < NUM_BG; i = i + 1) begin
      if (!bg_valid[i] || bg_take[i]) begin
        age_next[i*AGE_W+:AGE_W] = {AGE_W{1'b0}};
      end else if (hst_take && (age_q[i*AGE_W+:AGE_W] != AGE_MAX)) begin
        age_next[i*AGE_W+:AGE_W] = age_q[i*AGE_W+:AGE_W] + 1'b1;
      end else begin
        age_next[i*AGE_W+:AGE_W] = age_q[i*AGE_W+:AGE_W];
      end
      if (age_next[i*AGE_W+:AGE_W] == AGE_MAX) begin
        age_block_next = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q   <= {PTR_W{1'b0}};
      age_q       <= {(AGE_W * NUM_BG) {1'b0}};
      age_block_q <= 1'b0;
    end else begin
      pointer_q   <= pointer_next;
      age_q       <= age_next;
      age_block_q <= age_block_next;
    end
  end

endmodule
