// Image reload checker

module iol_power_image_reload_chk (
    input logic clk,
    input logic rst_n,
    input logic rcv_done,
    input logic abort_q,
    input logic [4:0] st_q,
    input logic nrd_valid,
    input logic nrd_ready,
    input logic [28:0] nrd_pfa,
    input logic [7:0] nrd_fmask,
    input logic [7:0] nrd_tag,
    input logic map_valid,
    input logic map_ready,
    input logic [2:0] map_code,
    input logic [28:0] map_lfn,
    input logic [7:0] map_tag,
    input logic dop_valid,
    input logic dop_ready,
    input logic [3:0] dop_code,
    input logic [28:0] dop_lfn,
    input logic [3:0] dop_way,
    input logic [63:0] dop_mask,
    input logic [63:0] dop_mask2,
    input logic [3:0] dop_flags,
    input logic dmq_valid,
    input logic dmq_ready,
    input logic dmq_write,
    input logic [33:0] dmq_addr,
    input logic [3:0] dmq_len,
    input logic [7:0] dmq_tag,
    input logic dmw_valid,
    input logic dmw_ready,
    input logic dmw_last,
    input logic [33:0] unit_frame_addr,
    input logic [33:0] unit_pmap_addr,
    input logic [33:0] unit_seq_addr,
    input logic [5:0] write_line
);

  localparam logic [4:0] ST_IDLE = 5'd0;
  localparam logic [4:0] ST_HOME_REQ = 5'd9;
  localparam logic [4:0] ST_LINE_REQ = 5'd19;
  localparam logic [4:0] ST_ABORT = 5'd26;

  logic [33:0] expected_addr;

  assign expected_addr = (st_q == ST_LINE_REQ) ? unit_frame_addr + {22'd0, write_line, 6'd0} :
      (st_q == ST_HOME_REQ) ? unit_seq_addr : unit_pmap_addr;

  // A request carries the address of its state, from the registered sums
  a_request_addr :
  assert property (@(posedge clk) disable iff (!rst_n) dmq_valid |-> dmq_addr == expected_addr);

  // Requests hold with their fields until taken, also across a power failure
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dmq_valid && !dmq_ready |=> dmq_valid && $stable(
      {dmq_write, dmq_addr, dmq_len, dmq_tag}
  ));
  a_nrd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      nrd_valid && !nrd_ready |=> nrd_valid && $stable(
      {nrd_pfa, nrd_fmask, nrd_tag}
  ));
  a_map_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_valid && !map_ready |=> map_valid && $stable(
      {map_code, map_lfn, map_tag}
  ));
  a_dop_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dop_valid && !dop_ready |=> dop_valid && $stable(
      {dop_code, dop_lfn, dop_way, dop_mask, dop_mask2, dop_flags}
  ));

  // Count the write requests taken whose last data beat has not gone
  logic [2:0] beats_owed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_owed <= 3'd0;
    end else begin
      beats_owed <= beats_owed + {2'd0, dmq_valid && dmq_ready && dmq_write} -
          {2'd0, dmw_valid && dmw_ready && dmw_last};
    end
  end

  // Every write request taken gets its data, one request at a time
  a_write_data_owed :
  assert property (@(posedge clk) disable iff (!rst_n) dmw_valid |-> beats_owed == 3'd1);
  a_write_one_owed :
  assert property (@(posedge clk) disable iff (!rst_n) beats_owed <= 3'd1);
  a_abort_no_beats_owed :
  assert property (@(posedge clk) disable iff (!rst_n) st_q == ST_ABORT |-> beats_owed == 3'd0);
  a_idle_no_beats_owed :
  assert property (@(posedge clk) disable iff (!rst_n) st_q == ST_IDLE |-> beats_owed == 3'd0);

  // The drain takes the shared ports after the reload is done, so nothing may be offered then
  a_done_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcv_done |-> !nrd_valid && !map_valid && !dop_valid && !dmq_valid && !dmw_valid &&
      beats_owed == 3'd0);

  // An abort offers no new request
  a_abort_no_new_request :
  assert property (@(posedge clk) disable iff (!rst_n) abort_q && $past(
      abort_q
  ) |-> !$rose(
      nrd_valid
  ) && !$rose(
      map_valid
  ) && !$rose(
      dop_valid
  ) && !$rose(
      dmq_valid
  ));

endmodule

bind iol_power_image_reload iol_power_image_reload_chk u_iol_power_image_reload_chk (.*);
