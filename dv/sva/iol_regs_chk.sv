// Register block checker

module iol_regs_chk (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic pready,
    input logic pslverr,
    input logic [31:0] prdata,
    input logic write_commit,
    input logic hist_snapshot,
    input logic irq,
    input logic [7:0] irq_status_q,
    input logic [7:0] irq_event,
    input logic [7:0] irq_clear,
    input logic [7:0] irq_enable_q,
    input logic [8:0] lane_valid,
    input logic [8:0] lane_accept,
    input logic [4:0] log_count,
    input logic log_pop,
    input logic hst_lat_valid,
    input logic [1:0] hst_lat_path,
    input logic [2:0] pwr_rec_state,
    input logic pwr_drain_error,
    input logic pwr_drain_done
);

  // Event bits of IRQ_STATUS
  localparam logic [7:0] EVENT_BITS = 8'b1101_1110;
  localparam int OVERFLOW_BIT = 1;
  localparam int LOG_DEPTH = 16;
  localparam int LANES = 9;

  wire setup = psel && !penable;
  wire access = psel && penable;

  // Keep the previous cycle. Nothing is checked against it before the first edge, because a
  // reset that is low from time zero reaches the flops only there.
  bit edge_seen = 1'b0;
  logic live_before;
  logic captured_before;
  logic [31:0] prdata_before;
  int expected_count;

  always @(posedge clk) begin
    edge_seen <= 1'b1;
    live_before <= rst_n;
    captured_before <= setup || (access && !pready);
    prdata_before <= prdata;
    expected_count <= int'(log_count) + $countones(lane_accept) - int'(log_pop);
  end

  wire history = edge_seen && live_before;

  // Ready low in reset and in the first access cycle after it
  a_ready_reset :
  assert property (@(posedge clk) edge_seen && !rst_n |-> !pready);
  a_ready_first :
  assert property (@(posedge clk) disable iff (!rst_n) edge_seen && !live_before && access |->
      !pready);

  // Ready exactly when the setup phase or one wait cycle came before
  a_ready :
  assert property (@(posedge clk) disable iff (!rst_n) history && access |->
      pready == captured_before);
  a_error_phase :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> access && pready);

  // Read data changes only after the setup phase or the wait cycle
  a_rdata_stable :
  assert property (@(posedge clk) disable iff (!rst_n) history && !captured_before |->
      prdata == prdata_before);

  // A write acts once, in its completing cycle
  a_write_commit :
  assert property (@(posedge clk) disable iff (!rst_n) write_commit |-> access && pwrite && pready);
  a_write_once :
  assert property (@(posedge clk) disable iff (!rst_n) write_commit |=> !write_commit);
  a_pop_commit :
  assert property (@(posedge clk) disable iff (!rst_n) log_pop |-> write_commit);
  a_clear_commit :
  assert property (@(posedge clk) disable iff (!rst_n) irq_clear != 8'd0 |-> write_commit);
  a_snapshot_commit :
  assert property (@(posedge clk) disable iff (!rst_n) hist_snapshot |-> write_commit);

  // Interrupt is the OR of enabled status
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status_q & irq_enable_q));

  // Event bits stay set until written with 1, and every event sets its bit
  for (genvar b = 0; b < 8; b++) begin : g_event
    if (EVENT_BITS[b]) begin : g_sticky
      a_sticky :
      assert property (@(posedge clk) disable iff (!rst_n)
          irq_status_q[b] && !irq_clear[b] |=> irq_status_q[b]);
      a_set :
      assert property (@(posedge clk) disable iff (!rst_n) irq_event[b] |=> irq_status_q[b]);
      a_cause :
      assert property (@(posedge clk) disable iff (!rst_n)
          !irq_status_q[b] && !irq_event[b] |=> !irq_status_q[b]);
    end
  end

  // Error log: the first valid lanes that fit are taken, in source order
  function automatic logic [LANES-1:0] first_lanes(input logic [LANES-1:0] valid, input int room);
    int taken = 0;
    first_lanes = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (valid[lane] && taken < room) begin
        first_lanes[lane] = 1'b1;
        taken++;
      end
    end
  endfunction

  wire [31:0] log_room = LOG_DEPTH - int'(log_count);
  wire [LANES-1:0] lanes_taken = first_lanes(lane_valid, int'(log_room));
  wire [31:0] arrivals = $countones(lane_valid);
  wire [31:0] pushes = $countones(lane_accept);

  a_log_count :
  assert property (@(posedge clk) disable iff (!rst_n) log_count <= 5'(LOG_DEPTH));
  a_log_pop :
  assert property (@(posedge clk) disable iff (!rst_n) log_pop |-> log_count != 5'd0);
  a_log_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) pushes <= log_room);
  a_log_accept :
  assert property (@(posedge clk) disable iff (!rst_n) lane_accept == lanes_taken);
  a_log_next :
  assert property (@(posedge clk) disable iff (!rst_n) history |->
      int'(log_count) == expected_count);

  // Overflow is raised exactly when an entry is dropped
  a_log_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      irq_event[OVERFLOW_BIT] == (arrivals > log_room));

  // Inputs stay in their encodings
  a_lat_path :
  assert property (@(posedge clk) disable iff (!rst_n) hst_lat_valid |-> hst_lat_path != 2'd3);
  a_rec_state :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_rec_state <= 3'd4);
  a_drain_error :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_drain_error |-> pwr_drain_done);

endmodule

bind iol_regs iol_regs_chk u_iol_regs_chk (.*);
