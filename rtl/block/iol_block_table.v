// Block table copy and restore

module iol_block_table (
    clk,
    rst_n,
    // restore entries from recovery
    mark_accept,
    mark_entry,
    restore_count,
    restore_state,
    // table reads in stage 1
    read_valid,
    read_state,
    read_count,
    blk_tab_rsp_valid,
    blk_tab_rsp_entry,
    // retirements
    change_valid,
    change_die,
    blk_tab_change,
    // erases per die
    erasing,
    erase_listed,
    blk_erase_busy
);

  parameter NUM_DIES = 16;
  parameter ECOUNT_W = 16;

  `include "iol_defs.vh"

  input clk;
  input rst_n;

  input mark_accept;
  input [TAB_ENTRY_W-1:0] mark_entry;
  output [ECOUNT_W-1:0] restore_count;
  output [TAB_STATE_W-1:0] restore_state;

  input read_valid;
  input [TAB_STATE_W-1:0] read_state;
  input [ECOUNT_W-1:0] read_count;
  output blk_tab_rsp_valid;
  output [TAB_ENTRY_W-1:0] blk_tab_rsp_entry;

  input change_valid;
  input [DIE_W-1:0] change_die;
  output [NUM_DIES-1:0] blk_tab_change;

  input [NUM_DIES-1:0] erasing;
  input [NUM_DIES-1:0] erase_listed;
  output [NUM_DIES-1:0] blk_erase_busy;

  // Hold the entry of the mark in flight, which reaches stage 1 before the next mark is taken
  reg [TAB_ENTRY_W-1:0] entry_q;

  always @(posedge clk) begin
    if (mark_accept) begin
      entry_q <= mark_entry;
    end
  end

  assign restore_state = entry_q[TAB_ENTRY_W-1:TAB_ECOUNT_W];

  // Convert erase counts between the table and the entry, saturating the narrower
  wire [TAB_ECOUNT_W-1:0] read_count_sat;

  generate
    if (ECOUNT_W > TAB_ECOUNT_W) begin : g_wide
      assign restore_count = {{(ECOUNT_W - TAB_ECOUNT_W) {1'b0}}, entry_q[TAB_ECOUNT_W-1:0]};
      assign read_count_sat = (|read_count[ECOUNT_W-1:TAB_ECOUNT_W]) ? {TAB_ECOUNT_W{1'b1}} :
          read_count[TAB_ECOUNT_W-1:0];
    end else if (ECOUNT_W == TAB_ECOUNT_W) begin : g_same
      assign restore_count  = entry_q[TAB_ECOUNT_W-1:0];
      assign read_count_sat = read_count;
    end else begin : g_narrow
      assign restore_count = (|entry_q[TAB_ECOUNT_W-1:ECOUNT_W]) ? {ECOUNT_W{1'b1}} :
          entry_q[ECOUNT_W-1:0];
      assign read_count_sat = {{(TAB_ECOUNT_W - ECOUNT_W) {1'b0}}, read_count};
    end
  endgenerate

  // Answer table reads in order
  reg rsp_valid_q;
  reg [TAB_ENTRY_W-1:0] rsp_entry_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= read_valid;
    end
  end

  always @(posedge clk) begin
    rsp_entry_q <= {read_state, read_count_sat};
  end

  assign blk_tab_rsp_valid = rsp_valid_q;
  assign blk_tab_rsp_entry = rsp_entry_q;

  // Report retirements per die
  reg [NUM_DIES-1:0] change_q;
  integer die_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      change_q <= {NUM_DIES{1'b0}};
    end else begin
      for (die_index = 0; die_index < NUM_DIES; die_index = die_index + 1) begin
        change_q[die_index] <= change_valid && (change_die == die_index[DIE_W-1:0]);
      end
    end
  end

  assign blk_tab_change = change_q;

  // Show the dies with an erase running or listed
  reg [NUM_DIES-1:0] erase_busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      erase_busy_q <= {NUM_DIES{1'b0}};
    end else begin
      erase_busy_q <= erasing | erase_listed;
    end
  end

  assign blk_erase_busy = erase_busy_q;

endmodule
