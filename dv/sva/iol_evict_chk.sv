// Evictor checker

module iol_evict_chk (
    input logic clk,
    input logic rst_n,
    input logic evc_dop_valid,
    input logic evc_dop_ready,
    input logic [3:0] evc_dop_code,
    input logic evc_job_valid,
    input logic pgw_evc_job_ready,
    input logic job_in_valid,
    input logic job_in_ready,
    input logic revisit_push,
    input logic revisit_in_ready,
    input logic flush_req,
    input logic evc_flush_ack
);

  // Operation held until accepted
  assert property (@(posedge clk) disable iff (!rst_n)
      evc_dop_valid && !evc_dop_ready |=> evc_dop_valid && $stable(evc_dop_code));

  // Job held until accepted
  assert property (@(posedge clk) disable iff (!rst_n)
      evc_job_valid && !pgw_evc_job_ready |=> evc_job_valid);

  // Job queue never overflows
  assert property (@(posedge clk) disable iff (!rst_n) job_in_valid |-> job_in_ready);

  // Revisit queue never overflows
  assert property (@(posedge clk) disable iff (!rst_n) revisit_push |-> revisit_in_ready);

  // Acknowledge only while requested, and hold it until the request drops
  assert property (@(posedge clk) disable iff (!rst_n) $rose(evc_flush_ack) |-> flush_req);
  assert property (@(posedge clk) disable iff (!rst_n)
      evc_flush_ack && flush_req |=> evc_flush_ack);

endmodule

bind iol_evict iol_evict_chk u_iol_evict_chk (.*);
