// GC victim contexts

module iol_gc_victim (
    clk,
    rst_n,
    reg_gc_enable,
    reg_gc_policy,
    pwr_stop,
    blk_gc_need,
    blk_gc_room,
    blk_gc_slot,
    gc_vic_valid,
    blk_gc_vic_ready,
    gc_vic_die,
    gc_vic_policy,
    blk_gc_vic_rsp_valid,
    blk_gc_vic_rsp_ok,
    blk_gc_vic_rsp_pfa,
    gc_vic_done_valid,
    gc_vic_done_pfa,
    victim_in_flight,
    victim_scanning,
    victim_room,
    pair_free_any,
    scan_start,
    scan_victim,
    scan_pfa
);

  parameter NUM_DIES = 16;
  parameter PAGES = 2048;
  parameter VICTIMS = 4;

  `include "iol_defs.vh"

  localparam VICTIM_W = (VICTIMS > 1) ? $clog2(VICTIMS) : 1;
  localparam CURSOR_W = PAGE_W + 1;
  localparam [CURSOR_W-1:0] LAST_CURSOR = PAGES[CURSOR_W-1:0];
  localparam BACKOFF = 64;
  localparam BACKOFF_W = 7;

  input clk;
  input rst_n;
  input reg_gc_enable;
  input reg_gc_policy;
  input pwr_stop;
  input [NUM_DIES-1:0] blk_gc_need;
  input [NUM_DIES-1:0] blk_gc_room;
  input [NUM_DIES-1:0] blk_gc_slot;
  output gc_vic_valid;
  input blk_gc_vic_ready;
  output [DIE_W-1:0] gc_vic_die;
  output gc_vic_policy;
  input blk_gc_vic_rsp_valid;
  input blk_gc_vic_rsp_ok;
  input [PFA_W-1:0] blk_gc_vic_rsp_pfa;
  output gc_vic_done_valid;
  output [PFA_W-1:0] gc_vic_done_pfa;
  input [VICTIMS-1:0] victim_in_flight;
  output [VICTIMS-1:0] victim_scanning;
  output [VICTIMS-1:0] victim_room;
  input pair_free_any;
  output scan_start;
  output [VICTIM_W-1:0] scan_victim;
  output [PFA_W-1:0] scan_pfa;

  // Victim states
  localparam [1:0] VS_IDLE = 2'd0;
  localparam [1:0] VS_SCAN = 2'd1;
  localparam [1:0] VS_DRAIN = 2'd2;
  localparam [1:0] VS_DONE = 2'd3;

  // Victim request states
  localparam [1:0] VQ_IDLE = 2'd0;
  localparam [1:0] VQ_REQ = 2'd1;
  localparam [1:0] VQ_WAIT = 2'd2;

  integer v;

  // Victim contexts
  reg [1:0] victim_state_q[0:VICTIMS-1];
  reg [PFA_W-1:0] victim_pfa_q[0:VICTIMS-1];
  reg [CURSOR_W-1:0] victim_cursor_q[0:VICTIMS-1];

  // Collect what each victim still has in flight
  reg [VICTIMS-1:0] victim_active;
  reg [VICTIMS-1:0] victim_scanning;
  reg [NUM_DIES-1:0] die_active;
  reg victim_free_any;
  reg [VICTIM_W-1:0] victim_free;

  always @(*) begin
    die_active = {NUM_DIES{1'b0}};
    victim_free_any = 1'b0;
    victim_free = {VICTIM_W{1'b0}};
    for (v = VICTIMS - 1; v >= 0; v = v - 1) begin
      victim_active[v]   = victim_state_q[v] != VS_IDLE;
      victim_scanning[v] = (victim_state_q[v] == VS_SCAN) && (victim_cursor_q[v] != LAST_CURSOR);
      if (victim_active[v]) begin
        die_active[victim_pfa_q[v][PFA_DIE_LSB+:DIE_W]] = 1'b1;
      end else begin
        victim_free_any = 1'b1;
        victim_free = v[VICTIM_W-1:0];
      end
    end
  end

  // Ask the block manager for a victim on the next die that needs one
  reg [1:0] request_state_q;
  reg [DIE_W-1:0] die_pointer_q;
  reg [VICTIM_W-1:0] request_slot_q;
  reg [BACKOFF_W-1:0] backoff_q;
  reg policy_q;

  wire request_start = (request_state_q == VQ_IDLE) && reg_gc_enable && !pwr_stop &&
      blk_gc_need[die_pointer_q] && !die_active[die_pointer_q] && victim_free_any &&
      (backoff_q == {BACKOFF_W{1'b0}});
  wire victim_granted = (request_state_q == VQ_WAIT) && blk_gc_vic_rsp_valid && blk_gc_vic_rsp_ok;

  assign gc_vic_valid  = request_state_q == VQ_REQ;
  assign gc_vic_die    = die_pointer_q;
  assign gc_vic_policy = policy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_state_q <= VQ_IDLE;
      die_pointer_q <= {DIE_W{1'b0}};
      request_slot_q <= {VICTIM_W{1'b0}};
      backoff_q <= {BACKOFF_W{1'b0}};
      policy_q <= 1'b0;
    end else begin
      if (backoff_q != {BACKOFF_W{1'b0}}) begin
        backoff_q <= backoff_q - 1'b1;
      end
      case (request_state_q)
        VQ_IDLE: begin
          if (request_start) begin
            request_state_q <= VQ_REQ;
            request_slot_q <= victim_free;
            policy_q <= reg_gc_policy;
          end else begin
            die_pointer_q <= (die_pointer_q == NUM_DIES[DIE_W-1:0] - 1'b1) ? {DIE_W{1'b0}} :
                die_pointer_q + 1'b1;
          end
        end
        VQ_REQ: begin
          if (blk_gc_vic_ready) begin
            request_state_q <= VQ_WAIT;
          end
        end
        VQ_WAIT: begin
          if (blk_gc_vic_rsp_valid) begin
            request_state_q <= VQ_IDLE;
            die_pointer_q <= (die_pointer_q == NUM_DIES[DIE_W-1:0] - 1'b1) ? {DIE_W{1'b0}} :
                die_pointer_q + 1'b1;
            // Wait a little before asking again when the die had no victim
            if (!blk_gc_vic_rsp_ok) begin
              backoff_q <= BACKOFF[BACKOFF_W-1:0];
            end
          end
        end
        default: request_state_q <= VQ_IDLE;
      endcase
    end
  end

  // Look up whether the die of each victim can take a GC page pair, so that a die
  // without room holds neither scans nor job bursts of the other dies, and whether
  // pacing leaves the die a program slot for the next scan
  reg [VICTIMS-1:0] room_q;
  reg [VICTIMS-1:0] slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_q <= {VICTIMS{1'b0}};
      slot_q <= {VICTIMS{1'b0}};
    end else begin
      for (v = 0; v < VICTIMS; v = v + 1) begin
        room_q[v] <= victim_active[v] && blk_gc_room[victim_pfa_q[v][PFA_DIE_LSB+:DIE_W]];
        slot_q[v] <= victim_active[v] && blk_gc_slot[victim_pfa_q[v][PFA_DIE_LSB+:DIE_W]];
      end
    end
  end

  assign victim_room = room_q;

  // Hand the next page pair of a scanning victim with a slot to a free pair context
  wire [VICTIMS-1:0] scan_grant;
  wire [VICTIMS-1:0] scan_ready = victim_scanning & slot_q;
  wire scan_go = pair_free_any && !pwr_stop && (|scan_ready);

  // Lowest victim context first, matching the job bursts
  wire [VICTIMS-1:0] scan_request = scan_ready & {VICTIMS{scan_go}};
  assign scan_grant = scan_request & (~scan_request + 1'b1);

  reg [VICTIM_W-1:0] scan_pick;
  always @(*) begin
    scan_pick = {VICTIM_W{1'b0}};
    for (v = 0; v < VICTIMS; v = v + 1) begin
      if (scan_grant[v]) begin
        scan_pick = v[VICTIM_W-1:0];
      end
    end
  end

  assign scan_start = scan_go;
  assign scan_victim = scan_pick;
  assign scan_pfa = {
    victim_pfa_q[scan_pick][PFA_W-1:PFA_PAGE_LSB+PAGE_W],
    victim_cursor_q[scan_pick][PAGE_W-1:0],
    {(PFA_PAGE_LSB) {1'b0}}
  };

  // Let one drained victim report per cycle
  reg [VICTIMS-1:0] drain_ready;
  reg [VICTIMS-1:0] victim_done_pulse;
  always @(*) begin
    for (v = 0; v < VICTIMS; v = v + 1) begin
      drain_ready[v] = (victim_state_q[v] == VS_DRAIN) && !victim_in_flight[v];
      victim_done_pulse[v] = victim_state_q[v] == VS_DONE;
    end
  end

  wire [VICTIMS-1:0] done_pick = (drain_ready & (~drain_ready + 1'b1)) &
      {VICTIMS{!(|victim_done_pulse)}};

  // Victim state

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (v = 0; v < VICTIMS; v = v + 1) begin
        victim_state_q[v]  <= VS_IDLE;
        victim_cursor_q[v] <= {CURSOR_W{1'b0}};
      end
    end else begin
      for (v = 0; v < VICTIMS; v = v + 1) begin
        case (victim_state_q[v])
          VS_IDLE: begin
            if (victim_granted && request_slot_q == v[VICTIM_W-1:0]) begin
              victim_state_q[v]  <= VS_SCAN;
              victim_cursor_q[v] <= {CURSOR_W{1'b0}};
            end
          end
          VS_SCAN: begin
            if (scan_grant[v]) begin
              victim_cursor_q[v] <= victim_cursor_q[v] + 1'b1;
            end
            if (victim_cursor_q[v] == LAST_CURSOR) begin
              victim_state_q[v] <= VS_DRAIN;
            end
          end
          VS_DRAIN: begin
            if (done_pick[v]) begin
              victim_state_q[v] <= VS_DONE;
            end
          end
          VS_DONE: victim_state_q[v] <= VS_IDLE;
          default: victim_state_q[v] <= VS_IDLE;
        endcase
      end
    end
  end

  always @(posedge clk) begin
    for (v = 0; v < VICTIMS; v = v + 1) begin
      if ((victim_state_q[v] == VS_IDLE) && victim_granted && (request_slot_q == v[VICTIM_W-1:0])) begin
        victim_pfa_q[v] <= blk_gc_vic_rsp_pfa;
      end
    end
  end

  // Release the victim once every frame has moved or been left
  reg [VICTIM_W-1:0] done_victim;
  always @(*) begin
    done_victim = {VICTIM_W{1'b0}};
    for (v = 0; v < VICTIMS; v = v + 1) begin
      if (victim_done_pulse[v]) begin
        done_victim = v[VICTIM_W-1:0];
      end
    end
  end

  assign gc_vic_done_valid = |victim_done_pulse;
  assign gc_vic_done_pfa   = victim_pfa_q[done_victim];

endmodule
