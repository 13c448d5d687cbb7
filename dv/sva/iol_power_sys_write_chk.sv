// System page engine checker

module iol_power_sys_write_chk #(
    parameter NUM_DIES = 16
) (
    input logic clk,
    input logic rst_n,
    input logic sys_req_valid,
    input logic sys_req_ready,
    input logic [28:0] sys_req_pfa,
    input logic [1:0] sys_req_tag,
    input logic sys_dmq_valid,
    input logic sys_dmq_ready,
    input logic [33:0] sys_dmq_addr,
    input logic [3:0] sys_dmq_len,
    input logic [7:0] sys_dmq_tag,
    input logic sys_cpl_valid,
    input logic [7:0] sys_cpl_tag,
    input logic prg_take,
    input logic [3:0] die,
    input logic [NUM_DIES-1:0] busy_q,
    input logic [NUM_DIES-1:0] sys_die_hold,
    input logic [9:0] pending_q,
    input logic dmr_valid_q,
    input logic [7:0] buf_recv_q[2],
    input logic [7:0] buf_need_q[2],
    input logic g1_valid_q,
    input logic g1_pass2_q,
    input logic out_in_ready,
    input logic stream_end,
    input logic [4:0] gen_job_q
);

  // Requests and reads hold while stalled
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sys_req_valid && !sys_req_ready |=> sys_req_valid && $stable({sys_req_pfa, sys_req_tag}));
  a_dmq_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sys_dmq_valid && !sys_dmq_ready |=> sys_dmq_valid && $stable({sys_dmq_addr, sys_dmq_len, sys_dmq_tag}));

  // Reads are whole bursts inside a 4 KiB page, and every returned beat was asked for
  a_dmq_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      sys_dmq_valid |-> sys_dmq_len == 4'd15 && sys_dmq_addr[8:0] == 9'd0);
  a_no_extra_beat :
  assert property (@(posedge clk) disable iff (!rst_n) dmr_valid_q |-> pending_q != 10'd0);
  a_buffer_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      buf_recv_q[0] <= buf_need_q[0] && buf_recv_q[1] <= buf_need_q[1]);

  // A die carries one program of the engine, never beside a table program
  a_one_program_per_die :
  assert property (@(posedge clk) disable iff (!rst_n) prg_take |-> !busy_q[die] && !sys_die_hold[die]);
  a_completion_owned :
  assert property (@(posedge clk) disable iff (!rst_n) sys_cpl_valid |-> busy_q[sys_cpl_tag[3:0]]);

  // The data queue has room for every beat, and a request ends after its sixteen frame passes
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) g1_valid_q && g1_pass2_q |-> out_in_ready);
  a_stream_whole :
  assert property (@(posedge clk) disable iff (!rst_n) stream_end |-> gen_job_q == 5'd16);

endmodule

bind iol_power_sys_write iol_power_sys_write_chk #(.NUM_DIES(NUM_DIES)) u_iol_power_sys_write_chk (.*);
