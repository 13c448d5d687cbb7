// Block table restore

module iol_power_table_restore (
    clk,
    rst_n,
    // copies found by the scan
    scn_tab_valid,
    scn_tab_seq,
    scn_tab_pfa,
    // control
    restore_start,
    restore_stop,
    restore_done,
    restore_error,
    // NAND reads
    tab_nrd_valid,
    tab_nrd_ready,
    tab_nrd_pfa,
    tab_nrd_fmask,
    tab_nrd_tag,
    tab_rd_valid,
    tab_rd_ready,
    tab_rd_data,
    tab_rd_last,
    tab_rd_user,
    // block manager
    tab_mark_valid,
    tab_mark_ready,
    tab_mark_block,
    tab_mark_kind,
    tab_mark_entry
);

  parameter NUM_DIES = 16;
  parameter BLOCKS = 2048;

  `include "iol_defs.vh"
  `include "iol_nand.vh"

  // Geometry
  localparam BLK_IDX_W = $clog2(BLOCKS);
  localparam [BLK_IDX_W-1:0] LAST_BLK = {BLK_IDX_W{1'b1}};
  localparam ENTRY_IDX_W = 4;
  localparam [ENTRY_IDX_W-1:0] LAST_ENTRY = {ENTRY_IDX_W{1'b1}};
  localparam DIE_CNT_W = DIE_W + 1;
  localparam [31:0] NUM_DIES_WIDE = NUM_DIES;
  localparam [DIE_CNT_W-1:0] ALL_DIES = NUM_DIES_WIDE[DIE_CNT_W-1:0];

  // Restore steps
  localparam RST_W = 3;
  localparam [RST_W-1:0] RST_IDLE = 3'd0;
  localparam [RST_W-1:0] RST_NEXT = 3'd1;
  localparam [RST_W-1:0] RST_READ = 3'd2;
  localparam [RST_W-1:0] RST_DATA = 3'd3;
  localparam [RST_W-1:0] RST_DRAIN = 3'd4;
  localparam [RST_W-1:0] RST_KEEP = 3'd5;
  localparam [RST_W-1:0] RST_DONE = 3'd6;
  localparam [RST_W-1:0] RST_STOPPED = 3'd7;

  input clk;
  input rst_n;

  input scn_tab_valid;
  input [SEQ_W-1:0] scn_tab_seq;
  input [PFA_W-1:0] scn_tab_pfa;

  input restore_start;
  input restore_stop;
  output restore_done;
  output restore_error;

  output tab_nrd_valid;
  input tab_nrd_ready;
  output [PFA_W-1:0] tab_nrd_pfa;
  output [FRAMES_PER_PAIR-1:0] tab_nrd_fmask;
  output [NTAG_W-1:0] tab_nrd_tag;
  input tab_rd_valid;
  output tab_rd_ready;
  input [DATA_W-1:0] tab_rd_data;
  input tab_rd_last;
  input [NRD_USER_W-1:0] tab_rd_user;

  output tab_mark_valid;
  input tab_mark_ready;
  output [BLOCK_ID_W-1:0] tab_mark_block;
  output [MARK_W-1:0] tab_mark_kind;
  output [TAB_ENTRY_W-1:0] tab_mark_entry;

  integer die_index;

  // Newest copy per die
  reg [NUM_DIES-1:0] best_valid_q;
  reg [SEQ_W-1:0] best_seq_q[0:NUM_DIES-1];
  reg [PFA_W-1:0] best_pfa_q[0:NUM_DIES-1];

  // Register each report with the die's best so far, then compare
  reg rep_valid_q;
  reg [SEQ_W-1:0] rep_seq_q;
  reg [PFA_W-1:0] rep_pfa_q;
  reg rep_best_valid_q;
  reg [SEQ_W-1:0] rep_best_seq_q;
  wire [DIE_W-1:0] scn_tab_die = scn_tab_pfa[PFA_W-1:PFA_DIE_LSB];
  wire [DIE_W-1:0] rep_die = rep_pfa_q[PFA_W-1:PFA_DIE_LSB];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rep_valid_q <= 1'b0;
    end else begin
      rep_valid_q <= scn_tab_valid;
    end
  end

  always @(posedge clk) begin
    rep_seq_q <= scn_tab_seq;
    rep_pfa_q <= scn_tab_pfa;
    rep_best_valid_q <= best_valid_q[scn_tab_die];
    rep_best_seq_q <= best_seq_q[scn_tab_die];
  end

  wire rep_newer = rep_valid_q && (!rep_best_valid_q || (rep_seq_q > rep_best_seq_q));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_valid_q <= {NUM_DIES{1'b0}};
      for (die_index = 0; die_index < NUM_DIES; die_index = die_index + 1) begin
        best_seq_q[die_index] <= {SEQ_W{1'b0}};
        best_pfa_q[die_index] <= {PFA_W{1'b0}};
      end
    end else if (rep_newer) begin
      best_valid_q[rep_die] <= 1'b1;
      best_seq_q[rep_die]   <= rep_seq_q;
      best_pfa_q[rep_die]   <= rep_pfa_q;
    end
  end

  // Walk the dies once the scan has ended
  reg [RST_W-1:0] step_q;
  reg [DIE_CNT_W-1:0] die_q;
  reg offered_q;
  reg [7:0] beat_q;
  reg uncorr_q;
  reg error_q;
  reg hold_q;
  reg table_end_q;
  reg [DATA_W-1:0] word_q;
  reg [ENTRY_IDX_W-1:0] entry_q;
  reg [BLK_IDX_W-1:0] blk_q;

  wire [DIE_W-1:0] die = die_q[DIE_W-1:0];
  wire [PFA_W-1:0] die_pfa = best_pfa_q[die];
  wire [FRAME_IDX_W-1:0] die_frame = die_pfa[FRAME_IDX_W-1:0];

  assign tab_nrd_valid = (step_q == RST_READ) && (!restore_stop || offered_q);
  assign tab_nrd_pfa   = die_pfa;
  assign tab_nrd_fmask = {{(FRAMES_PER_PAIR - 1) {1'b0}}, 1'b1} << die_frame;
  assign tab_nrd_tag   = {NCLIENT_POWER, 1'b0, die};

  assign tab_rd_ready  = (step_q == RST_DATA) && !hold_q;
  wire beat_take = tab_rd_valid && tab_rd_ready;

  assign tab_mark_valid = hold_q || (step_q == RST_KEEP);
  assign tab_mark_block = hold_q ? {die, {(BLK_W - BLK_IDX_W) {1'b0}}, blk_q} :
      die_pfa[PFA_W-1:PFA_BLK_LSB];
  assign tab_mark_kind = hold_q ? MARK_RESTORE : MARK_KEEP;
  assign tab_mark_entry = word_q[entry_q*TAB_ENTRY_W+:TAB_ENTRY_W];
  wire mark_take = tab_mark_valid && tab_mark_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= RST_IDLE;
      die_q <= {DIE_CNT_W{1'b0}};
      offered_q <= 1'b0;
      beat_q <= 8'd0;
      uncorr_q <= 1'b0;
      error_q <= 1'b0;
      hold_q <= 1'b0;
      table_end_q <= 1'b0;
      entry_q <= {ENTRY_IDX_W{1'b0}};
      blk_q <= {BLK_IDX_W{1'b0}};
    end else begin
      offered_q <= tab_nrd_valid && !tab_nrd_ready;
      case (step_q)
        RST_IDLE: begin
          if (restore_start) begin
            step_q <= RST_NEXT;
          end
        end

        // Skip dies without a copy
        RST_NEXT: begin
          if (die_q == ALL_DIES) begin
            step_q <= RST_DONE;
          end else if (restore_stop) begin
            step_q <= RST_STOPPED;
          end else if (best_valid_q[die]) begin
            step_q <= RST_READ;
          end else begin
            die_q <= die_q + 1'b1;
          end
        end
        RST_READ: begin
          if (tab_nrd_valid && tab_nrd_ready) begin
            step_q <= RST_DATA;
            beat_q <= 8'd0;
            blk_q <= {BLK_IDX_W{1'b0}};
            table_end_q <= 1'b0;
          end else if (restore_stop && !offered_q) begin
            step_q <= RST_STOPPED;
          end
        end

        // Take the packet, holding each table beat until its entries are sent
        RST_DATA: begin
          if (beat_take) begin
            beat_q <= beat_q + 8'd1;
            if (beat_q == 8'd0) begin
              uncorr_q <= tab_rd_user[NRD_UNCORR_BIT];
            end
            if ((beat_q >= 8'd2) && !table_end_q && !uncorr_q) begin
              hold_q  <= 1'b1;
              word_q  <= tab_rd_data;
              entry_q <= {ENTRY_IDX_W{1'b0}};
            end
            if (tab_rd_last) begin
              step_q <= RST_DRAIN;
            end
          end
        end
        RST_DRAIN: begin
          if (!hold_q) begin
            if (uncorr_q) begin
              error_q <= 1'b1;
              die_q   <= die_q + 1'b1;
              step_q  <= RST_NEXT;
            end else begin
              step_q <= RST_KEEP;
            end
          end
        end
        RST_KEEP: begin
          if (mark_take) begin
            die_q  <= die_q + 1'b1;
            step_q <= RST_NEXT;
          end
        end
        default: begin
        end
      endcase

      // Send the entries of a held beat, one restore per block
      if (hold_q && mark_take) begin
        entry_q <= entry_q + 1'b1;
        blk_q   <= blk_q + 1'b1;
        if (blk_q == LAST_BLK) begin
          table_end_q <= 1'b1;
          hold_q <= 1'b0;
        end else if (entry_q == LAST_ENTRY) begin
          hold_q <= 1'b0;
        end
      end
    end
  end

  assign restore_done  = (step_q == RST_DONE);
  assign restore_error = error_q;

  wire unused_restore = ^die_pfa[PFA_BLK_LSB-1:FRAME_IDX_W];

endmodule
