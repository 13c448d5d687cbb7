// Journal writer

module iol_power_journal (
    clk,
    rst_n,
    reg_base_journal,
    // control
    jrn_active,
    pwr_stop,
    flush_start,
    flush_done,
    tail_req,
    tail_done,
    tail_idle,
    seq_base,
    ckpt_round,
    scan_floor,
    // journal positions
    map_jrn_pos,
    map_jrn_written,
    pgw_stamp_min,
    rec_jrn_load_valid,
    rec_jrn_load_pos,
    pwr_jrn_room,
    jrn_durable,
    // pages
    jrn_alloc_valid,
    jrn_alloc_ready,
    jrn_alloc_die,
    jrn_alloc_rsp_valid,
    jrn_alloc_rsp_ok,
    jrn_alloc_rsp_pfa,
    // system page engine
    jrn_req_valid,
    jrn_req_ready,
    jrn_req_pfa,
    jrn_fetch_index,
    jrn_fetch_addr,
    jrn_fetch_zero,
    jrn_build_index,
    jrn_build_spare0,
    jrn_build_spare1,
    jrn_build_halves,
    jrn_streamed_valid,
    jrn_done_valid,
    jrn_done_pass
);

  parameter NUM_DIES = 16;

  `include "iol_defs.vh"
  `include "iol_nand.vh"

  localparam BASE_W = DRAM_ADDR_W - 12;
  localparam POS_W = 64;
  localparam SLOT_PTR_W = 12;
  localparam COUNT_W = 12;
  localparam HALVES_W = 9;
  localparam AGE_W = 16;
  localparam SETTLE_W = 3;
  localparam ROUND_W = 32;
  localparam [POS_W-1:0] PAIR_ENTRIES = 64'd2048;
  localparam [POS_W-1:0] ROOM_LIMIT = 64'd4032;
  localparam [31:0] LAST_DIE_WIDE = NUM_DIES - 1;
  localparam [DIE_W-1:0] LAST_DIE = LAST_DIE_WIDE[DIE_W-1:0];

  // Cut steps
  localparam ST_W = 3;
  localparam [ST_W-1:0] ST_IDLE = 3'd0;
  localparam [ST_W-1:0] ST_SETTLE = 3'd1;
  localparam [ST_W-1:0] ST_WRITTEN = 3'd2;
  localparam [ST_W-1:0] ST_ALLOC = 3'd3;
  localparam [ST_W-1:0] ST_ALLOC_WAIT = 3'd4;
  localparam [ST_W-1:0] ST_REQ = 3'd5;
  localparam [ST_W-1:0] ST_STREAM = 3'd6;
  localparam [ST_W-1:0] ST_PROGRAM = 3'd7;

  input clk;
  input rst_n;
  input [BASE_W-1:0] reg_base_journal;

  input jrn_active;
  input pwr_stop;
  input flush_start;
  output flush_done;
  input tail_req;
  output tail_done;
  output tail_idle;
  input [SEQ_W-1:0] seq_base;
  input [ROUND_W-1:0] ckpt_round;
  input [POS_W-1:0] scan_floor;

  input [POS_W-1:0] map_jrn_pos;
  input [POS_W-1:0] map_jrn_written;
  input [POS_W-1:0] pgw_stamp_min;
  input rec_jrn_load_valid;
  input [POS_W-1:0] rec_jrn_load_pos;
  output pwr_jrn_room;
  output [POS_W-1:0] jrn_durable;

  output jrn_alloc_valid;
  input jrn_alloc_ready;
  output [DIE_W-1:0] jrn_alloc_die;
  input jrn_alloc_rsp_valid;
  input jrn_alloc_rsp_ok;
  input [PFA_W-1:0] jrn_alloc_rsp_pfa;

  output jrn_req_valid;
  input jrn_req_ready;
  output [PFA_W-1:0] jrn_req_pfa;
  input [FRAME_IDX_W-1:0] jrn_fetch_index;
  output [DRAM_ADDR_W-1:0] jrn_fetch_addr;
  output jrn_fetch_zero;
  input [FRAME_IDX_W-1:0] jrn_build_index;
  output [DATA_W-1:0] jrn_build_spare0;
  output [DATA_W-1:0] jrn_build_spare1;
  output [HALVES_W-1:0] jrn_build_halves;
  input jrn_streamed_valid;
  input jrn_done_valid;
  input jrn_done_pass;

  // Durable position and the entries waiting for a page pair
  reg [POS_W-1:0] durable_q;
  reg [POS_W-1:0] waiting_q;
  reg room_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= {POS_W{1'b0}};
      room_q <= 1'b0;
    end else begin
      waiting_q <= map_jrn_pos - durable_q;
      room_q <= (map_jrn_pos - durable_q) < ROOM_LIMIT;
    end
  end

  assign pwr_jrn_room = room_q;
  assign jrn_durable = durable_q;

  // Cut state
  reg [ST_W-1:0] st_q;
  reg [SETTLE_W-1:0] settle_q;
  reg [POS_W-1:0] early_pos_q;
  reg [POS_W-1:0] first_q;
  reg [POS_W-1:0] cut_q;
  reg [COUNT_W:0] count_q;
  reg [POS_W-1:0] mark_q;
  reg [ROUND_W-1:0] round_q;
  reg [SEQ_W-1:0] seq_q;
  reg [SEQ_W-1:0] seq_next_q;
  reg [DIE_W-1:0] die_q;
  reg [PFA_W-1:0] pfa_q;
  reg [AGE_W-1:0] age_q;
  reg flush_wait_q;
  reg [POS_W-1:0] flush_pos_q;
  reg tail_seen_q;
  reg [POS_W-1:0] tail_pos_q;
  reg tail_streamed_q;
  reg tail_given_up_q;

  wire has_entries = (waiting_q != {POS_W{1'b0}});
  wire age_full = (age_q == {AGE_W{1'b1}});
  wire want_normal = jrn_active && !pwr_stop &&
      ((waiting_q >= PAIR_ENTRIES) || (has_entries && (flush_wait_q || age_full)));
  wire want_tail = tail_seen_q && (durable_q < tail_pos_q) && !tail_given_up_q;
  wire start_cut = (st_q == ST_IDLE) && (want_normal || want_tail) && !rec_jrn_load_valid;

  // The stamp minimum lags by up to four cycles, so the scan mark also takes the position of
  // eight cycles before the cut
  wire [POS_W-1:0] cap_pos = first_q + PAIR_ENTRIES;
  wire [POS_W-1:0] cut_pos = (map_jrn_pos < cap_pos) ? map_jrn_pos : cap_pos;
  wire [POS_W-1:0] mark_stamp = (pgw_stamp_min < early_pos_q) ? pgw_stamp_min : early_pos_q;
  wire [POS_W-1:0] mark_pos = (mark_stamp < scan_floor) ? mark_stamp : scan_floor;
  wire [POS_W-1:0] count_wide = cut_pos - first_q;

  assign jrn_alloc_valid = (st_q == ST_ALLOC);
  assign jrn_alloc_die = die_q;
  assign jrn_req_valid = (st_q == ST_REQ);
  assign jrn_req_pfa = pfa_q;
  wire alloc_take = jrn_alloc_valid && jrn_alloc_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_q <= ST_IDLE;
      settle_q <= {SETTLE_W{1'b0}};
      early_pos_q <= {POS_W{1'b0}};
      first_q <= {POS_W{1'b0}};
      cut_q <= {POS_W{1'b0}};
      count_q <= {(COUNT_W + 1) {1'b0}};
      mark_q <= {POS_W{1'b0}};
      round_q <= {ROUND_W{1'b0}};
      seq_q <= {SEQ_W{1'b0}};
      seq_next_q <= {SEQ_W{1'b0}};
      die_q <= {DIE_W{1'b0}};
      pfa_q <= {PFA_W{1'b0}};
      durable_q <= {POS_W{1'b0}};
    end else begin
      case (st_q)
        ST_IDLE: begin
          if (rec_jrn_load_valid) begin
            durable_q <= rec_jrn_load_pos;
          end else if (start_cut) begin
            early_pos_q <= map_jrn_pos;
            first_q <= durable_q;
            settle_q <= {SETTLE_W{1'b0}};
            st_q <= ST_SETTLE;
          end
        end

        // Sample the cut eight cycles after the early position. The wait count lags the durable
        // position by a cycle, so a cut can find nothing to write and is dropped.
        ST_SETTLE: begin
          settle_q <= settle_q + 1'b1;
          if (settle_q == {SETTLE_W{1'b1}}) begin
            cut_q <= cut_pos;
            count_q <= count_wide[COUNT_W:0];
            mark_q <= mark_pos;
            round_q <= ckpt_round;
            st_q <= (cut_pos == first_q) ? ST_IDLE : ST_WRITTEN;
          end
        end

        // Read the ring only once every entry of the cut is in DRAM
        ST_WRITTEN: begin
          if (map_jrn_written >= cut_q) begin
            st_q <= ST_ALLOC;
          end
        end
        ST_ALLOC: begin
          if (alloc_take) begin
            st_q <= ST_ALLOC_WAIT;
          end
        end
        ST_ALLOC_WAIT: begin
          if (jrn_alloc_rsp_valid) begin
            if (jrn_alloc_rsp_ok) begin
              pfa_q <= jrn_alloc_rsp_pfa;
              seq_q <= (seq_base > seq_next_q) ? seq_base : seq_next_q;
              st_q  <= ST_REQ;
            end else begin
              die_q <= (die_q == LAST_DIE) ? {DIE_W{1'b0}} : die_q + 1'b1;
              st_q  <= pwr_stop ? ST_IDLE : ST_ALLOC;
            end
          end
        end
        ST_REQ: begin
          if (jrn_req_ready) begin
            seq_next_q <= seq_q + 1'b1;
            st_q <= ST_STREAM;
          end
        end
        ST_STREAM: begin
          if (jrn_streamed_valid) begin
            st_q <= ST_PROGRAM;
          end
        end

        // Free the entries once the program has passed, and write a failed page pair again
        default: begin
          if (jrn_done_valid) begin
            die_q <= (die_q == LAST_DIE) ? {DIE_W{1'b0}} : die_q + 1'b1;
            if (jrn_done_pass) begin
              durable_q <= cut_q;
              st_q <= ST_IDLE;
            end else begin
              st_q <= ST_ALLOC;
            end
          end
        end
      endcase
    end
  end

  // Age of the oldest waiting entry, flush and drain tail requests
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= {AGE_W{1'b0}};
      flush_wait_q <= 1'b0;
      flush_pos_q <= {POS_W{1'b0}};
      tail_seen_q <= 1'b0;
      tail_pos_q <= {POS_W{1'b0}};
      tail_streamed_q <= 1'b0;
      tail_given_up_q <= 1'b0;
    end else begin
      // A page refused after pwr_stop ends the tail, so that the drain never waits for a block
      if ((st_q == ST_ALLOC_WAIT) && jrn_alloc_rsp_valid && !jrn_alloc_rsp_ok && pwr_stop) begin
        tail_given_up_q <= 1'b1;
      end
      if (start_cut || !has_entries) begin
        age_q <= {AGE_W{1'b0}};
      end else if (!age_full) begin
        age_q <= age_q + 1'b1;
      end
      if (flush_start) begin
        flush_wait_q <= 1'b1;
        flush_pos_q  <= map_jrn_pos;
      end else if (durable_q >= flush_pos_q) begin
        flush_wait_q <= 1'b0;
      end
      if (tail_req && !tail_seen_q) begin
        tail_seen_q <= 1'b1;
        tail_pos_q  <= map_jrn_pos;
      end
      if (tail_seen_q && (st_q == ST_PROGRAM) && (cut_q >= tail_pos_q)) begin
        tail_streamed_q <= 1'b1;
      end
    end
  end

  assign flush_done = !flush_wait_q;

  // The drain's commit record waits until the last tail page pair has left; the drain ends
  // once it has completed
  assign tail_done = tail_seen_q && (tail_streamed_q || tail_given_up_q || (durable_q >= tail_pos_q));
  assign tail_idle = tail_done && ((st_q == ST_IDLE) || !tail_seen_q);

  // Frame fields: frame i holds the entries from first + 256 i
  wire [DRAM_ADDR_W-1:0] journal_base = {reg_base_journal, 12'd0};

  function [COUNT_W:0] frame_count;
    input [COUNT_W:0] total;
    input [FRAME_IDX_W-1:0] frame;
    reg [COUNT_W:0] start;
    begin
      start = {2'b0, frame, 8'd0};
      if (total <= start) begin
        frame_count = {(COUNT_W + 1) {1'b0}};
      end else if (total - start >= 13'd256) begin
        frame_count = 13'd256;
      end else begin
        frame_count = total - start;
      end
    end
  endfunction

  wire [COUNT_W:0] fetch_count = frame_count(count_q, jrn_fetch_index);
  wire [SLOT_PTR_W-1:0] fetch_slot = first_q[SLOT_PTR_W-1:0] + {1'b0, jrn_fetch_index, 8'd0};
  assign jrn_fetch_addr = journal_base + {{(DRAM_ADDR_W - SLOT_PTR_W - 4) {1'b0}}, fetch_slot, 4'd0};
  assign jrn_fetch_zero = (fetch_count == {(COUNT_W + 1) {1'b0}});

  wire [COUNT_W:0] build_count = frame_count(count_q, jrn_build_index);
  wire build_empty = (build_count == {(COUNT_W + 1) {1'b0}});
  wire [POS_W-1:0] build_first = first_q + {{(POS_W - 11) {1'b0}}, jrn_build_index, 8'd0};
  reg [DATA_W-1:0] spare0;
  reg [DATA_W-1:0] spare1;

  always @(*) begin
    spare0 = {DATA_W{1'b0}};
    spare1 = {DATA_W{1'b0}};
    spare0[SP0_SEQ_LSB+:SEQ_W] = seq_q;
    if (build_empty) begin
      spare0[SP0_LFN_LSB+:SP0_LFN_W] = {SP0_LFN_W{1'b1}};
      spare0[SP0_TYPE_LSB+:SP0_TYPE_W] = PTYPE_EMPTY;
    end else begin
      spare0[SP0_LFN_LSB+:SP0_LFN_W] = {{(SP0_LFN_W - COUNT_W - 1) {1'b0}}, build_count};
      spare0[SP0_TYPE_LSB+:SP0_TYPE_W] = PTYPE_JOURNAL;
      spare0[SP0_MARK_LSB+:POS_W] = mark_q;
      spare1[SP1_POS_LSB+:POS_W] = build_first;
      spare1[SP1_ROUND_LSB+:SP1_ROUND_W] = round_q;
    end
  end

  assign jrn_build_spare0 = spare0;
  assign jrn_build_spare1 = spare1;
  assign jrn_build_halves = build_count[HALVES_W-1:0];

  // A page pair holds at most 2,048 entries
  wire unused_journal = &{1'b0, count_wide[POS_W-1:COUNT_W+1], build_count[COUNT_W:HALVES_W]};

endmodule
