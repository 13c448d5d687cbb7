// Register block checker

module iol_regs_chk (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pready,
    input logic pslverr,
    input logic [31:0] prdata,
    input logic irq,
    input logic [7:0] irq_status_q,
    input logic [7:0] irq_event,
    input logic [7:0] irq_clear,
    input logic [31:0] irq_enable_q,
    input logic hst_lat_valid,
    input logic [1:0] hst_lat_path,
    input logic [2:0] pwr_rec_state,
    input logic pwr_drain_error,
    input logic pwr_drain_done
);

  // Event bits of IRQ_STATUS
  localparam logic [7:0] EVENT_BITS = 8'b1101_1110;

  // No wait states, and errors only in the access phase
  a_ready :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> pready);
  a_error_phase :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable);

  // Read data is stable through the access phase
  a_rdata_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable |-> $stable(prdata) || $past(psel && !penable));

  // Interrupt is the OR of enabled status
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status_q & irq_enable_q[7:0]));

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

  // Inputs stay in their encodings
  a_lat_path :
  assert property (@(posedge clk) disable iff (!rst_n) hst_lat_valid |-> hst_lat_path != 2'd3);
  a_rec_state :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_rec_state <= 3'd4);
  a_drain_error :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_drain_error |-> pwr_drain_done);

endmodule

bind iol_regs iol_regs_chk u_iol_regs_chk (.*);
