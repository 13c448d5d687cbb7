// Image reload checker

module iol_power_image_reload_chk (
    input logic clk,
    input logic rst_n,
    input logic rcv_abort,
    input logic [4:0] st_q,
    input logic dmq_valid,
    input logic dmq_ready,
    input logic dmq_write,
    input logic [33:0] dmq_addr,
    input logic [33:0] unit_frame_addr,
    input logic [33:0] unit_pmap_addr,
    input logic [33:0] unit_seq_addr,
    input logic [5:0] write_line
);

  localparam logic [4:0] ST_HOME_REQ = 5'd9;
  localparam logic [4:0] ST_LINE_REQ = 5'd19;

  logic [33:0] expected_addr;

  assign expected_addr = (st_q == ST_LINE_REQ) ? unit_frame_addr + {22'd0, write_line, 6'd0} :
      (st_q == ST_HOME_REQ) ? unit_seq_addr : unit_pmap_addr;

  // A request carries the address of its state, from the registered sums
  a_request_addr :
  assert property (@(posedge clk) disable iff (!rst_n) dmq_valid |-> dmq_addr == expected_addr);

  // Requests hold until taken, except that a power failure drops the one waiting
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n || rcv_abort)
      dmq_valid && !dmq_ready |=> dmq_valid && $stable(
      {dmq_write, dmq_addr}
  ));

endmodule

bind iol_power_image_reload iol_power_image_reload_chk u_iol_power_image_reload_chk (.*);
