// Miss replay proof harness

module iol_miss_replay_formal (
    input logic clk,
    input logic wait_valid,
    input logic [6:0] wait_tag,
    input logic wait_entry,
    input logic orphan_valid,
    input logic [6:0] orphan_tag,
    input logic [1:0] open_request,
    input logic [1:0] close_request
);

  localparam int MISS_ENTRIES = 2;
  localparam int EID_W = 1;
  localparam int RTAG_W = 7;
  localparam int NUM_RTAGS = 128;

  // Reset in the first cycle only
  logic init_q;
  initial init_q = 1'b1;
  always @(posedge clk) init_q <= 1'b0;

  // The harness samples the reset the unit takes asynchronously
  /* verilator lint_off SYNCASYNCNET */
  wire rst_n = !init_q;
  /* verilator lint_on SYNCASYNCNET */

  // Entry states
  localparam logic [1:0] EN_FREE = 2'd0;
  localparam logic [1:0] EN_OPEN = 2'd1;
  localparam logic [1:0] EN_CLOSED = 2'd2;
  localparam logic [1:0] EN_REPLAY = 2'd3;
  logic [1:0] entry_q[MISS_ENTRIES];
  logic [MISS_ENTRIES-1:0] was_open_q;
  logic [MISS_ENTRIES-1:0] closed_vec;

  wire rp_start;
  wire [EID_W-1:0] rp_pick;
  wire rp_done;
  wire [EID_W-1:0] rp_id;
  wire mis_hst_replay_valid;
  wire [RTAG_W-1:0] mis_hst_replay_tag;
  wire mis_dir_credit;

  always_comb begin
    for (int e = 0; e < MISS_ENTRIES; e++) begin
      closed_vec[e] = entry_q[e] == EN_CLOSED;
    end
  end

  iol_miss_replay #(
      .MISS_ENTRIES(MISS_ENTRIES)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .rp_wait_valid(wait_valid),
      .rp_wait_tag(wait_tag),
      .rp_wait_entry(wait_entry),
      .rp_orphan_valid(orphan_valid),
      .rp_orphan_tag(orphan_tag),
      .rp_closed(closed_vec),
      .rp_start(rp_start),
      .rp_pick(rp_pick),
      .rp_done(rp_done),
      .rp_id(rp_id),
      .mis_hst_replay_valid(mis_hst_replay_valid),
      .mis_hst_replay_tag(mis_hst_replay_tag),
      .mis_dir_credit(mis_dir_credit)
  );

  // Step the entries as the miss handler does
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < MISS_ENTRIES; e++) begin
        entry_q[e] <= EN_FREE;
      end
      was_open_q <= '0;
    end else begin
      for (int e = 0; e < MISS_ENTRIES; e++) begin
        was_open_q[e] <= entry_q[e] == EN_OPEN;
        if (entry_q[e] == EN_FREE && open_request[e]) begin
          entry_q[e] <= EN_OPEN;
        end
        if (entry_q[e] == EN_OPEN && close_request[e]) begin
          entry_q[e] <= EN_CLOSED;
        end
      end
      if (rp_start) begin
        entry_q[rp_pick] <= EN_REPLAY;
      end
      if (rp_done) begin
        entry_q[rp_id] <= EN_FREE;
      end
    end
  end

  // Track waiters and orphans
  logic [NUM_RTAGS-1:0] waiting_q;
  logic [NUM_RTAGS-1:0] orphan_q;
  logic [EID_W-1:0] owner_q[NUM_RTAGS];
  logic credit_owed_q;

  // Join only an entry open now or one cycle before, with a tag not in use
  always_comb begin
    if (rst_n) begin
      assume (!wait_valid || entry_q[wait_entry] == EN_OPEN || was_open_q[wait_entry]);
      assume (!wait_valid || !(waiting_q[wait_tag] || orphan_q[wait_tag]));
      assume (!orphan_valid || !(waiting_q[orphan_tag] || orphan_q[orphan_tag]));
      assume (!(wait_valid && orphan_valid && wait_tag == orphan_tag));
    end else begin
      assume (!wait_valid && !orphan_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_q <= '0;
      orphan_q <= '0;
      credit_owed_q <= 1'b0;
    end else begin
      if (mis_hst_replay_valid) begin
        waiting_q[mis_hst_replay_tag] <= 1'b0;
        orphan_q[mis_hst_replay_tag]  <= 1'b0;
      end
      if (wait_valid) begin
        waiting_q[wait_tag] <= 1'b1;
        owner_q[wait_tag]   <= wait_entry;
      end
      if (orphan_valid) begin
        orphan_q[orphan_tag] <= 1'b1;
      end
      credit_owed_q <= rp_done;
    end
  end

  // Check each replay against the waiters
  always_ff @(posedge clk) begin
    if (rst_n && mis_hst_replay_valid) begin
      assert (waiting_q[mis_hst_replay_tag] || orphan_q[mis_hst_replay_tag]);
    end
  end

  // Check that no waiter is left at free
  logic [NUM_RTAGS-1:0] left_behind;

  always_comb begin
    for (int t = 0; t < NUM_RTAGS; t++) begin
      left_behind[t] = waiting_q[t] && owner_q[t] == rp_id &&
          !(mis_hst_replay_valid && mis_hst_replay_tag == RTAG_W'(t));
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && rp_done) begin
      assert (left_behind == '0);
      assert (entry_q[rp_id] == EN_REPLAY);
    end
  end

  // Reach a replay of two waiters of one entry
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (rp_done && mis_hst_replay_valid && waiting_q[mis_hst_replay_tag] &&
             $countones(waiting_q) >= 2);
    end
  end

  // Check one credit per freed entry
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (mis_dir_credit == credit_owed_q);
    end
  end

endmodule
