// Miss handler read-around table

module iol_miss_around (
    clk,
    rst_n,
    // new read-arounds
    aro_open_valid,
    aro_open_lfn,
    aro_open_line,
    aro_open_rtag,
    aro_open_age,
    aro_free_valid,
    aro_free_vec,
    aro_open_slot,
    // age order against entries
    aro_finding_vec,
    aro_entry_hold,
    // mapping requests and responses
    aro_map_valid,
    aro_map_take,
    aro_map_code,
    aro_map_lfn,
    aro_map_pfa,
    aro_map_tag,
    aro_map_age,
    aro_rsp_valid,
    aro_rsp_index,
    aro_rsp_mapped,
    aro_rsp_pfa,
    // NAND read requests
    aro_nrd_valid,
    aro_nrd_take,
    aro_nrd_pfa,
    aro_nrd_tag,
    aro_nrd_age,
    // packet receiver
    rx_index,
    aro_rx_lfn,
    aro_rx_line,
    aro_rx_last_try,
    rx_done_valid,
    rx_done_index,
    rx_done_kind,
    rx_capt_beat0,
    rx_capt_beat1,
    rx_capt_poison,
    rx_capt_release,
    // host read data
    mis_hrd_valid,
    mis_hrd_ready,
    mis_hrd_tag,
    mis_hrd_beat,
    mis_hrd_data,
    mis_hrd_err
);

  parameter STALE_TRIES = 4;
  parameter AGE_W = 12;

  `include "iol_defs.vh"
  `include "iol_nand.vh"

  localparam TRY_W = $clog2(STALE_TRIES);
  localparam [TRY_W-1:0] LAST_TRY = STALE_TRIES[TRY_W-1:0] - 1'b1;
  localparam SLOTS = 32;
  localparam ASLOT_W = 5;
  localparam INDEX_W = NTAG_W - NCLIENT_W;
  localparam [NCLIENT_W-1:0] MTAG_RELEASE = 3'd7;

  // Slot states
  localparam AS_W = 3;
  localparam [AS_W-1:0] AS_FREE = 3'd0;
  localparam [AS_W-1:0] AS_LOOKUP = 3'd1;
  localparam [AS_W-1:0] AS_LOOKUP_WAIT = 3'd2;
  localparam [AS_W-1:0] AS_READ = 3'd3;
  localparam [AS_W-1:0] AS_NAND_WAIT = 3'd4;
  localparam [AS_W-1:0] AS_RELEASE = 3'd5;
  localparam [AS_W-1:0] AS_RELOOK = 3'd6;
  localparam [AS_W-1:0] AS_ZERO = 3'd7;

  // Packet outcomes
  localparam RXK_W = 2;
  localparam [RXK_W-1:0] RXK_POISON = 2'd1;
  localparam [RXK_W-1:0] RXK_STALE = 2'd2;

  // Sender states
  localparam SS_W = 2;
  localparam [SS_W-1:0] SS_IDLE = 2'd0;
  localparam [SS_W-1:0] SS_BEAT0 = 2'd1;
  localparam [SS_W-1:0] SS_BEAT1 = 2'd2;

  input clk;
  input rst_n;

  input aro_open_valid;
  input [LFN_W-1:0] aro_open_lfn;
  input [LINE_W-1:0] aro_open_line;
  input [RTAG_W-1:0] aro_open_rtag;
  input [AGE_W-1:0] aro_open_age;
  output aro_free_valid;
  output [SLOTS-1:0] aro_free_vec;
  output [ASLOT_W-1:0] aro_open_slot;

  output [SLOTS-1:0] aro_finding_vec;
  input [SLOTS-1:0] aro_entry_hold;

  output aro_map_valid;
  input aro_map_take;
  output [MOP_W-1:0] aro_map_code;
  output [LFN_W-1:0] aro_map_lfn;
  output [PFA_W-1:0] aro_map_pfa;
  output [TAG_W-1:0] aro_map_tag;
  output [AGE_W-1:0] aro_map_age;
  input aro_rsp_valid;
  input [INDEX_W-1:0] aro_rsp_index;
  input aro_rsp_mapped;
  input [PFA_W-1:0] aro_rsp_pfa;

  output aro_nrd_valid;
  input aro_nrd_take;
  output [PFA_W-1:0] aro_nrd_pfa;
  output [NTAG_W-1:0] aro_nrd_tag;
  output [AGE_W-1:0] aro_nrd_age;

  input [INDEX_W-1:0] rx_index;
  output [LFN_W-1:0] aro_rx_lfn;
  output [LINE_W-1:0] aro_rx_line;
  output aro_rx_last_try;
  input rx_done_valid;
  input [INDEX_W-1:0] rx_done_index;
  input [RXK_W-1:0] rx_done_kind;
  input [DATA_W-1:0] rx_capt_beat0;
  input [DATA_W-1:0] rx_capt_beat1;
  input [1:0] rx_capt_poison;
  output rx_capt_release;

  output mis_hrd_valid;
  input mis_hrd_ready;
  output [RTAG_W-1:0] mis_hrd_tag;
  output mis_hrd_beat;
  output [DATA_W-1:0] mis_hrd_data;
  output mis_hrd_err;

  reg [  AS_W-1:0] as_state_q       [0:SLOTS-1];
  reg [ LFN_W-1:0] as_lfn_q         [0:SLOTS-1];
  reg [LINE_W-1:0] as_line_q        [0:SLOTS-1];
  reg [RTAG_W-1:0] as_rtag_q        [0:SLOTS-1];
  reg [ AGE_W-1:0] as_age_q         [0:SLOTS-1];
  reg [ PFA_W-1:0] as_pfa_q         [0:SLOTS-1];
  reg [ TRY_W-1:0] as_tries_q       [0:SLOTS-1];

  reg [  SS_W-1:0] as_send_q;
  reg              as_send_zero_q;
  reg [RTAG_W-1:0] as_send_tag_q;
  reg              as_send_err_q;
  reg [       1:0] as_send_poison_q;
  reg [       1:0] as_pend_poison_q;
  reg              as_pend_q;
  reg [RTAG_W-1:0] as_pend_tag_q;
  reg              as_pend_err_q;

  // Find the lowest set bit
  function [ASLOT_W-1:0] lowest;
    input [SLOTS-1:0] vec;
    integer i;
    begin
      lowest = {ASLOT_W{1'b0}};
      for (i = SLOTS - 1; i >= 0; i = i - 1) begin
        if (vec[i]) begin
          lowest = i[ASLOT_W-1:0];
        end
      end
    end
  endfunction

  // Slot request vectors
  reg [SLOTS-1:0] as_free_vec;
  reg [SLOTS-1:0] as_map_vec;
  reg [SLOTS-1:0] as_nrd_vec;
  reg [SLOTS-1:0] as_finding_vec;
  reg [SLOTS-1:0] as_nrd_held_q;
  reg [SLOTS-1:0] as_zero_vec;
  integer s;

  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      as_free_vec[s] = as_state_q[s] == AS_FREE;
      as_map_vec[s]  = as_state_q[s] == AS_LOOKUP || as_state_q[s] == AS_RELEASE ||
          as_state_q[s] == AS_RELOOK;
      as_finding_vec[s] = as_state_q[s] == AS_LOOKUP || as_state_q[s] == AS_LOOKUP_WAIT ||
          as_state_q[s] == AS_RELOOK;
      as_nrd_vec[s] = as_state_q[s] == AS_READ && !as_nrd_held_q[s];
      as_zero_vec[s] = as_state_q[s] == AS_ZERO;
    end
  end

  wire [ASLOT_W-1:0] as_free_slot = lowest(as_free_vec);
  wire [ASLOT_W-1:0] as_zero_slot = lowest(as_zero_vec);
  wire [SLOTS-1:0] as_map_grant;
  reg [SLOTS-1:0] as_nrd_grant;
  wire [ASLOT_W-1:0] as_map_slot = lowest(as_map_grant);
  wire [ASLOT_W-1:0] as_nrd_slot = lowest(as_nrd_grant);

  // Slot age, set when a slot opens
  // Bit SLOTS * a + b of as_older is set when slot b opened before slot a.
  wire [SLOTS*SLOTS-1:0] as_older;

  iol_miss_age #(
      .SLOTS  (SLOTS),
      .INDEX_W(ASLOT_W)
  ) u_slot_age (
      .clk       (clk),
      .rst_n     (rst_n),
      .open_valid(aro_open_valid),
      .open_index(as_free_slot),
      .free_vec  (as_free_vec),
      .older     (as_older)
  );

  // Hold a slot's NAND read while an older slot or entry still looks up its address
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      as_nrd_held_q <= {SLOTS{1'b0}};
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        as_nrd_held_q[s] <= (|(as_finding_vec & as_older[s*SLOTS+:SLOTS])) || aro_entry_hold[s];
      end
    end
  end

  // Send the oldest NAND read first
  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      as_nrd_grant[s] = as_nrd_vec[s] && !(|(as_nrd_vec & as_older[s*SLOTS+:SLOTS]));
    end
  end

  iol_rr_arb #(
      .N(SLOTS)
  ) u_map_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (as_map_vec),
      .advance(aro_map_take),
      .grant  (as_map_grant)
  );

  // Ages of the granted slots
  // The one-hot grants select the ages directly, to keep the encoder off the age compare in the
  // parent.
  reg [AGE_W-1:0] as_map_age;
  reg [AGE_W-1:0] as_nrd_age;

  always @(*) begin
    as_map_age = {AGE_W{1'b0}};
    as_nrd_age = {AGE_W{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      as_map_age = as_map_age | (as_age_q[s] & {AGE_W{as_map_grant[s]}});
      as_nrd_age = as_nrd_age | (as_age_q[s] & {AGE_W{as_nrd_grant[s]}});
    end
  end

  wire [ASLOT_W-1:0] as_rsp_slot = aro_rsp_index[ASLOT_W-1:0];
  wire [ASLOT_W-1:0] as_done_slot = rx_done_index[ASLOT_W-1:0];
  wire               as_start_zero = as_send_q == SS_IDLE && !as_pend_q && (|as_zero_vec);
  wire               as_send_last = as_send_q == SS_BEAT1 && mis_hrd_ready;

  // Step the slots
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        as_state_q[s] <= AS_FREE;
      end
    end else begin
      if (aro_open_valid) begin
        as_state_q[as_free_slot] <= AS_LOOKUP;
      end
      if (aro_map_take) begin
        case (as_state_q[as_map_slot])
          AS_LOOKUP: as_state_q[as_map_slot] <= AS_LOOKUP_WAIT;
          AS_RELOOK: as_state_q[as_map_slot] <= AS_LOOKUP;
          default:   as_state_q[as_map_slot] <= AS_FREE;
        endcase
      end
      if (aro_rsp_valid && as_state_q[as_rsp_slot] == AS_LOOKUP_WAIT) begin
        as_state_q[as_rsp_slot] <= aro_rsp_mapped ? AS_READ : AS_ZERO;
      end
      if (aro_nrd_take) begin
        as_state_q[as_nrd_slot] <= AS_NAND_WAIT;
      end
      if (rx_done_valid && as_state_q[as_done_slot] == AS_NAND_WAIT) begin
        as_state_q[as_done_slot] <= (rx_done_kind == RXK_STALE) ? AS_RELOOK : AS_RELEASE;
      end
      if (as_start_zero) begin
        as_state_q[as_zero_slot] <= AS_FREE;
      end
    end
  end

  always @(posedge clk) begin
    if (aro_open_valid) begin
      as_lfn_q[as_free_slot]   <= aro_open_lfn;
      as_line_q[as_free_slot]  <= aro_open_line;
      as_rtag_q[as_free_slot]  <= aro_open_rtag;
      as_age_q[as_free_slot]   <= aro_open_age;
      as_tries_q[as_free_slot] <= {TRY_W{1'b0}};
    end
    if (rx_done_valid && as_state_q[as_done_slot] == AS_NAND_WAIT && rx_done_kind == RXK_STALE) begin
      as_tries_q[as_done_slot] <= as_tries_q[as_done_slot] + 1'b1;
    end
    if (rx_done_valid && as_state_q[as_done_slot] == AS_NAND_WAIT && rx_done_kind != RXK_STALE) begin
      as_pend_poison_q <= rx_capt_poison;
    end
    if (as_send_q == SS_IDLE && as_pend_q) begin
      as_send_poison_q <= as_pend_poison_q;
    end
    if (as_send_q == SS_IDLE && !as_pend_q && as_start_zero) begin
      as_send_poison_q <= 2'b00;
    end
    if (aro_rsp_valid && as_state_q[as_rsp_slot] == AS_LOOKUP_WAIT) begin
      as_pfa_q[as_rsp_slot] <= aro_rsp_pfa;
    end
  end

  // Send captured lines first, then zero lines of unmapped frames
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      as_send_q      <= SS_IDLE;
      as_send_zero_q <= 1'b0;
      as_send_tag_q  <= {RTAG_W{1'b0}};
      as_send_err_q  <= 1'b0;
      as_pend_q      <= 1'b0;
      as_pend_tag_q  <= {RTAG_W{1'b0}};
      as_pend_err_q  <= 1'b0;
    end else begin
      if (rx_done_valid && as_state_q[as_done_slot] == AS_NAND_WAIT &&
          rx_done_kind != RXK_STALE) begin
        as_pend_q     <= 1'b1;
        as_pend_tag_q <= as_rtag_q[as_done_slot];
        as_pend_err_q <= rx_done_kind == RXK_POISON;
      end
      case (as_send_q)
        SS_IDLE: begin
          if (as_pend_q) begin
            as_send_q      <= SS_BEAT0;
            as_send_zero_q <= 1'b0;
            as_send_tag_q  <= as_pend_tag_q;
            as_send_err_q  <= as_pend_err_q;
            as_pend_q      <= 1'b0;
          end else if (as_start_zero) begin
            as_send_q      <= SS_BEAT0;
            as_send_zero_q <= 1'b1;
            as_send_tag_q  <= as_rtag_q[as_zero_slot];
            as_send_err_q  <= 1'b0;
          end
        end
        SS_BEAT0: begin
          if (mis_hrd_ready) begin
            as_send_q <= SS_BEAT1;
          end
        end
        default: begin
          if (mis_hrd_ready) begin
            as_send_q <= SS_IDLE;
          end
        end
      endcase
    end
  end

  assign aro_free_valid = |as_free_vec;
  assign aro_free_vec = as_free_vec;
  assign aro_open_slot = as_free_slot;
  assign aro_finding_vec = as_finding_vec;

  assign aro_map_valid = |as_map_vec;
  assign aro_map_code = (as_state_q[as_map_slot] == AS_LOOKUP) ? MOP_LOOKUP_READ : MOP_RELEASE;
  assign aro_map_lfn = as_lfn_q[as_map_slot];
  assign aro_map_pfa = as_pfa_q[as_map_slot];
  assign aro_map_tag     = (as_state_q[as_map_slot] == AS_LOOKUP) ?
      {NCLIENT_AROUND, as_map_slot} : {MTAG_RELEASE, as_map_slot};

  assign aro_nrd_valid = |as_nrd_vec;
  assign aro_nrd_pfa = as_pfa_q[as_nrd_slot];
  assign aro_nrd_tag = {NCLIENT_AROUND, as_nrd_slot};
  assign aro_map_age = as_map_age;
  assign aro_nrd_age = as_nrd_age;

  assign aro_rx_lfn = as_lfn_q[rx_index[ASLOT_W-1:0]];
  assign aro_rx_line = as_line_q[rx_index[ASLOT_W-1:0]];
  assign aro_rx_last_try = as_tries_q[rx_index[ASLOT_W-1:0]] == LAST_TRY;
  assign rx_capt_release = as_send_last && !as_send_zero_q;

  assign mis_hrd_valid = as_send_q != SS_IDLE;
  assign mis_hrd_tag = as_send_tag_q;
  assign mis_hrd_beat = as_send_q == SS_BEAT1;
  assign mis_hrd_err = as_send_err_q ||
      ((as_send_q == SS_BEAT1) ? as_send_poison_q[1] : as_send_poison_q[0]);
  assign mis_hrd_data    = as_send_zero_q ? {DATA_W{1'b0}} :
      ((as_send_q == SS_BEAT1) ? rx_capt_beat1 : rx_capt_beat0);

endmodule
