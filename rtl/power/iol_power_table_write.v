// Block table copy writer

module iol_power_table_write (
    clk,
    rst_n,
    // control
    tab_active,
    pwr_stop,
    flush_start,
    flush_done,
    blk_tab_change,
    blk_erase_busy,
    map_count_idle,
    seq_base,
    // block table reads
    tab_rd_valid,
    tab_rd_ready,
    tab_rd_block,
    tab_rsp_valid,
    tab_rsp_entry,
    // pages
    tab_alloc_valid,
    tab_alloc_ready,
    tab_alloc_die,
    tab_alloc_rsp_valid,
    tab_alloc_rsp_ok,
    tab_alloc_rsp_pfa,
    tab_pres_valid,
    tab_pres_pfa,
    tab_pres_pass,
    // program
    tab_prg_valid,
    tab_prg_ready,
    tab_prg_pfa,
    tab_prg_tag,
    tab_pull_valid,
    tab_pull_tag,
    tab_pull_ready,
    tab_wd_valid,
    tab_wd_ready,
    tab_wd_data,
    tab_wd_last,
    tab_cpl_valid,
    tab_cpl_tag,
    tab_cpl_pass,
    // error log
    tab_err_valid,
    tab_err_code,
    tab_err_info
);

  parameter NUM_DIES = 16;
  parameter BLOCKS = 2048;
  parameter PAGES = 2048;

  `include "iol_defs.vh"
  `include "iol_nand.vh"

  // Geometry
  localparam BLK_IDX_W = $clog2(BLOCKS);
  localparam PAGE_IDX_W = $clog2(PAGES);
  localparam [BLK_IDX_W-1:0] LAST_BLK = {BLK_IDX_W{1'b1}};
  localparam [PAGE_IDX_W-1:0] LAST_PAGE = {PAGE_IDX_W{1'b1}};
  localparam [31:0] LAST_DIE_WIDE = NUM_DIES - 1;
  localparam [DIE_W-1:0] LAST_DIE = LAST_DIE_WIDE[DIE_W-1:0];

  // Table beats of a frame, kept in a buffer of at least two words
  localparam TAB_BEATS = (BLOCKS + TAB_ENTRIES_PER_BEAT - 1) / TAB_ENTRIES_PER_BEAT;
  localparam RAM_DEPTH = (TAB_BEATS < 2) ? 2 : TAB_BEATS;
  localparam RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam BEAT_IDX_W = 7;
  localparam [31:0] TAB_BEATS_WIDE = TAB_BEATS;
  localparam [BEAT_IDX_W:0] TAB_END = TAB_BEATS_WIDE[BEAT_IDX_W:0];
  localparam [BEAT_IDX_W-1:0] LAST_BEAT = {BEAT_IDX_W{1'b1}};
  localparam ENTRY_IDX_W = 4;
  localparam [ENTRY_IDX_W-1:0] LAST_ENTRY = {ENTRY_IDX_W{1'b1}};
  localparam [CRC_W-1:0] CRC_INIT = {CRC_W{1'b1}};

  // Copy steps
  localparam WST_W = 4;
  localparam [WST_W-1:0] WST_IDLE = 4'd0;
  localparam [WST_W-1:0] WST_SEQ = 4'd1;
  localparam [WST_W-1:0] WST_SPARE0 = 4'd2;
  localparam [WST_W-1:0] WST_SPARE1 = 4'd3;
  localparam [WST_W-1:0] WST_DUMP = 4'd4;
  localparam [WST_W-1:0] WST_ZERO = 4'd5;
  localparam [WST_W-1:0] WST_CRC = 4'd6;
  localparam [WST_W-1:0] WST_ALLOC = 4'd7;
  localparam [WST_W-1:0] WST_ALLOC_WAIT = 4'd8;
  localparam [WST_W-1:0] WST_CMD = 4'd9;
  localparam [WST_W-1:0] WST_PULL = 4'd10;
  localparam [WST_W-1:0] WST_STREAM = 4'd11;
  localparam [WST_W-1:0] WST_LAST_WAIT = 4'd12;
  localparam [WST_W-1:0] WST_QUIET = 4'd13;
  localparam SETTLE_W = 3;

  input clk;
  input rst_n;

  input tab_active;
  input pwr_stop;
  input flush_start;
  output flush_done;
  input [NUM_DIES-1:0] blk_tab_change;
  input [NUM_DIES-1:0] blk_erase_busy;
  input map_count_idle;
  input [SEQ_W-1:0] seq_base;

  output tab_rd_valid;
  input tab_rd_ready;
  output [BLOCK_ID_W-1:0] tab_rd_block;
  input tab_rsp_valid;
  input [TAB_ENTRY_W-1:0] tab_rsp_entry;

  output tab_alloc_valid;
  input tab_alloc_ready;
  output [DIE_W-1:0] tab_alloc_die;
  input tab_alloc_rsp_valid;
  input tab_alloc_rsp_ok;
  input [PFA_W-1:0] tab_alloc_rsp_pfa;
  output tab_pres_valid;
  output [PFA_W-1:0] tab_pres_pfa;
  output tab_pres_pass;

  output tab_prg_valid;
  input tab_prg_ready;
  output [PFA_W-1:0] tab_prg_pfa;
  output [NTAG_W-1:0] tab_prg_tag;
  input tab_pull_valid;
  input [NTAG_W-1:0] tab_pull_tag;
  output tab_pull_ready;
  output tab_wd_valid;
  input tab_wd_ready;
  output [DATA_W-1:0] tab_wd_data;
  output tab_wd_last;
  input tab_cpl_valid;
  input [NTAG_W-1:0] tab_cpl_tag;
  input tab_cpl_pass;

  output tab_err_valid;
  output [ERR_CODE_W-1:0] tab_err_code;
  output [ERR_INFO_W-1:0] tab_err_info;

  integer die_index;

  // Copy state
  reg [WST_W-1:0] step_q;
  reg [DIE_W-1:0] pick_q;
  reg [DIE_W-1:0] die_q;
  reg [SEQ_W-1:0] seq_q;
  reg [SEQ_W-1:0] seq_next_q;
  reg [CRC_W-1:0] crc_q;
  reg has_last_q;
  reg [PFA_W-1:0] last_pfa_q;
  reg [PFA_W-1:0] pair_pfa_q;
  reg last_pass_q;

  // Per-die requests and programs
  reg [NUM_DIES-1:0] want_q;
  reg [NUM_DIES-1:0] flush_q;
  reg [NUM_DIES-1:0] serve_q;
  reg [NUM_DIES-1:0] busy_q;
  reg [PFA_W-1:0] prg_pfa_q[0:NUM_DIES-1];

  wire start_copy = (step_q == WST_IDLE) && tab_active && !pwr_stop && want_q[pick_q] && !busy_q[pick_q];

  // A flush copy reads the table only once the erases due on its die, its own page's included, are done
  reg [SETTLE_W-1:0] settle_q;
  wire erases_quiet = !serve_q[die_q] || (!blk_erase_busy[die_q] && map_count_idle);

  // Build spare beat 0 of the table frame
  function [DATA_W-1:0] table_spare0;
    input [DIE_W-1:0] die;
    input [SEQ_W-1:0] seq;
    begin
      table_spare0 = {DATA_W{1'b0}};
      table_spare0[SP0_LFN_LSB+:SP0_LFN_W] = {{(SP0_LFN_W - DIE_W) {1'b0}}, die};
      table_spare0[SP0_SEQ_LSB+:SEQ_W] = seq;
      table_spare0[SP0_TYPE_LSB+:SP0_TYPE_W] = PTYPE_BLOCKTAB;
    end
  endfunction

  // Build spare beat 1
  function [DATA_W-1:0] table_spare1;
    input [CRC_W-1:0] crc;
    begin
      table_spare1 = {DATA_W{1'b0}};
      table_spare1[SP1_CRC_LSB+:CRC_W] = crc;
    end
  endfunction

  // Table reads and their answers, in block order
  reg [BLK_IDX_W-1:0] rd_blk_q;
  reg rd_done_q;
  reg [BLK_IDX_W-1:0] rsp_blk_q;
  reg [BEAT_IDX_W:0] beat_idx_q;
  reg [DATA_W-1:0] acc_q;

  assign tab_rd_valid = (step_q == WST_DUMP) && !rd_done_q;
  assign tab_rd_block = {die_q, {(BLK_W - BLK_IDX_W) {1'b0}}, rd_blk_q};

  wire [ENTRY_IDX_W-1:0] rsp_slot = rsp_blk_q[ENTRY_IDX_W-1:0];
  wire rsp_take = (step_q == WST_DUMP) && tab_rsp_valid;
  wire rsp_last = (rsp_blk_q == LAST_BLK);
  wire beat_full = rsp_take && ((rsp_slot == LAST_ENTRY) || rsp_last);
  reg [DATA_W-1:0] acc_next;

  always @(*) begin
    acc_next = acc_q;
    acc_next[rsp_slot*TAB_ENTRY_W+:TAB_ENTRY_W] = tab_rsp_entry;
  end

  // Frame buffer
  wire ram_rd_en;
  wire [RAM_ADDR_W-1:0] ram_rd_addr;
  wire [DATA_W-1:0] ram_rd_data;

  iol_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(DATA_W)
  ) u_frame (
      .clk(clk),
      .rd_en(ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data),
      .wr_en(beat_full),
      .wr_addr(beat_idx_q[RAM_ADDR_W-1:0]),
      .wr_data(acc_next)
  );

  // CRC over the spare beats, the table beats and the zero beats, one register ahead of the tree
  reg feed_valid;
  reg [DATA_W-1:0] feed_beat;
  reg feed_valid_q;
  reg feed_first_q;
  reg [DATA_W-1:0] feed_beat_q;
  wire [CRC_W-1:0] crc_next;

  always @(*) begin
    feed_valid = 1'b0;
    feed_beat  = {DATA_W{1'b0}};
    case (step_q)
      WST_SPARE0: begin
        feed_valid = 1'b1;
        feed_beat  = table_spare0(die_q, seq_q);
      end
      WST_SPARE1: begin
        feed_valid = 1'b1;
        feed_beat  = table_spare1({CRC_W{1'b0}});
      end
      WST_DUMP: begin
        feed_valid = beat_full;
        feed_beat  = acc_next;
      end
      WST_ZERO: begin
        feed_valid = 1'b1;
      end
      default: begin
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_valid_q <= 1'b0;
      feed_first_q <= 1'b0;
      crc_q <= CRC_INIT;
    end else begin
      feed_valid_q <= feed_valid;
      feed_first_q <= (step_q == WST_SPARE0);
      if (feed_valid_q) begin
        crc_q <= crc_next;
      end
    end
  end

  always @(posedge clk) begin
    feed_beat_q <= feed_beat;
  end

  iol_crc32c_256 u_crc (
      .crc_in(feed_first_q ? CRC_INIT : crc_q),
      .data(feed_beat_q),
      .crc_out(crc_next)
  );

  // Stream generator: slot by slot, each slot a copy of the frame
  localparam OUT_DEPTH = 4;
  reg [2:0] gen_slot_q;
  reg [7:0] gen_beat_q;
  reg gen_have_q;
  reg gen_rd_q;
  reg gen_use_ram_q;
  reg gen_last_q;
  reg [DATA_W-1:0] gen_fixed_q;
  wire out_in_ready;
  wire [2:0] out_count;

  wire gen_step = gen_have_q && (out_count + {2'b0, gen_rd_q} < 3'd3);
  wire [7:0] gen_data_beat = gen_beat_q - 8'd2;
  wire gen_table_beat = (gen_beat_q >= 8'd2) && ({1'b0, gen_data_beat} < {1'b0, TAB_END});
  wire gen_slot_end = gen_step && (gen_beat_q == PACKET_BEATS[7:0] - 8'd1);
  reg [DATA_W-1:0] gen_fixed;

  always @(*) begin
    if (gen_beat_q == 8'd0) begin
      gen_fixed = table_spare0(die_q, seq_q);
    end else if (gen_beat_q == 8'd1) begin
      gen_fixed = table_spare1(~crc_q);
    end else begin
      gen_fixed = {DATA_W{1'b0}};
    end
  end

  assign ram_rd_en   = gen_step && gen_table_beat;
  assign ram_rd_addr = gen_data_beat[RAM_ADDR_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_rd_q <= 1'b0;
      gen_use_ram_q <= 1'b0;
      gen_last_q <= 1'b0;
      gen_fixed_q <= {DATA_W{1'b0}};
    end else begin
      gen_rd_q <= gen_step;
      gen_use_ram_q <= gen_table_beat;
      gen_last_q <= gen_slot_end;
      gen_fixed_q <= gen_fixed;
    end
  end

  iol_fifo #(
      .WIDTH(DATA_W + 1),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(gen_rd_q),
      .in_ready(out_in_ready),
      .in_data({gen_use_ram_q ? ram_rd_data : gen_fixed_q, gen_last_q}),
      .out_valid(tab_wd_valid),
      .out_ready(tab_wd_ready),
      .out_data({tab_wd_data, tab_wd_last}),
      .count(out_count)
  );

  wire stream_end = (step_q == WST_STREAM) && !gen_have_q && !gen_rd_q && (out_count == 3'd0);

  // Handshakes toward the block manager and the scheduler
  reg alloc_offered_q;
  reg prg_offered_q;
  wire [NTAG_W-1:0] my_tag = {NCLIENT_POWER, 1'b0, die_q};

  assign tab_alloc_valid = (step_q == WST_ALLOC) && (!pwr_stop || alloc_offered_q);
  assign tab_alloc_die = die_q;
  assign tab_prg_valid = (step_q == WST_CMD) && (!pwr_stop || prg_offered_q);
  assign tab_prg_pfa = pair_pfa_q;
  assign tab_prg_tag = my_tag;
  assign tab_pull_ready = (step_q == WST_PULL) && tab_pull_valid && (tab_pull_tag == my_tag);

  wire alloc_take = tab_alloc_valid && tab_alloc_ready;
  wire prg_take = tab_prg_valid && tab_prg_ready;
  wire [PAGE_IDX_W-1:0] rsp_page = tab_alloc_rsp_pfa[PFA_PAGE_LSB+:PAGE_IDX_W];
  wire [DIE_W-1:0] cpl_die = tab_cpl_tag[DIE_W-1:0];

  // Step through one copy
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= WST_IDLE;
      pick_q <= {DIE_W{1'b0}};
      die_q <= {DIE_W{1'b0}};
      seq_q <= {SEQ_W{1'b0}};
      seq_next_q <= {SEQ_W{1'b0}};
      has_last_q <= 1'b0;
      last_pfa_q <= {PFA_W{1'b0}};
      pair_pfa_q <= {PFA_W{1'b0}};
      settle_q <= {SETTLE_W{1'b0}};
      last_pass_q <= 1'b0;
      rd_blk_q <= {BLK_IDX_W{1'b0}};
      rd_done_q <= 1'b0;
      rsp_blk_q <= {BLK_IDX_W{1'b0}};
      beat_idx_q <= {(BEAT_IDX_W + 1) {1'b0}};
      acc_q <= {DATA_W{1'b0}};
      alloc_offered_q <= 1'b0;
      prg_offered_q <= 1'b0;
      gen_slot_q <= 3'd0;
      gen_beat_q <= 8'd0;
      gen_have_q <= 1'b0;
    end else begin
      alloc_offered_q <= tab_alloc_valid && !tab_alloc_ready;
      prg_offered_q   <= tab_prg_valid && !tab_prg_ready;
      if (tab_cpl_valid && (cpl_die == die_q)) begin
        last_pass_q <= tab_cpl_pass;
      end
      case (step_q)
        WST_IDLE: begin
          if (start_copy) begin
            die_q  <= pick_q;
            step_q <= WST_ALLOC;
          end
          pick_q <= (pick_q == LAST_DIE) ? {DIE_W{1'b0}} : pick_q + 1'b1;
        end

        // Number the copy above every earlier copy and every page written so far
        WST_SEQ: begin
          seq_q  <= (seq_base > seq_next_q) ? seq_base : seq_next_q;
          step_q <= WST_SPARE0;
        end
        WST_SPARE0: begin
          seq_next_q <= seq_q + 1'b1;
          step_q <= WST_SPARE1;
        end
        WST_SPARE1: begin
          rd_blk_q <= {BLK_IDX_W{1'b0}};
          rd_done_q <= 1'b0;
          rsp_blk_q <= {BLK_IDX_W{1'b0}};
          beat_idx_q <= {(BEAT_IDX_W + 1) {1'b0}};
          acc_q <= {DATA_W{1'b0}};
          step_q <= WST_DUMP;
        end

        // Read the die's blocks and pack sixteen entries a beat
        WST_DUMP: begin
          if (tab_rd_valid && tab_rd_ready) begin
            rd_blk_q <= rd_blk_q + 1'b1;
            if (rd_blk_q == LAST_BLK) begin
              rd_done_q <= 1'b1;
            end
          end
          if (rsp_take) begin
            rsp_blk_q <= rsp_blk_q + 1'b1;
            acc_q <= beat_full ? {DATA_W{1'b0}} : acc_next;
          end
          if (beat_full) begin
            beat_idx_q <= beat_idx_q + 1'b1;
          end
          if (rsp_take && rsp_last) begin
            step_q <= (TAB_END[BEAT_IDX_W]) ? WST_CRC : WST_ZERO;
          end
        end
        WST_ZERO: begin
          beat_idx_q <= beat_idx_q + 1'b1;
          if (beat_idx_q[BEAT_IDX_W-1:0] == LAST_BEAT) begin
            step_q <= WST_CRC;
          end
        end
        WST_CRC: begin
          if (!feed_valid_q) begin
            step_q <= WST_CMD;
          end
        end

        // Take a page pair on the system stream, and never leave the newest copy on a last page
        WST_ALLOC: begin
          if (alloc_take) begin
            step_q <= WST_ALLOC_WAIT;
          end else if (pwr_stop && !alloc_offered_q) begin
            has_last_q <= 1'b0;
            step_q <= WST_IDLE;
          end
        end
        WST_ALLOC_WAIT: begin
          if (tab_alloc_rsp_valid) begin
            if (!tab_alloc_rsp_ok) begin
              has_last_q <= 1'b0;
              step_q <= WST_IDLE;
            end else if ((rsp_page == LAST_PAGE) && !has_last_q && (PAGES > 1)) begin
              has_last_q <= 1'b1;
              last_pfa_q <= tab_alloc_rsp_pfa;
              step_q <= WST_ALLOC;
            end else begin
              pair_pfa_q <= tab_alloc_rsp_pfa;
              settle_q <= {SETTLE_W{1'b0}};
              step_q <= WST_QUIET;
            end
          end
        end
        WST_CMD: begin
          if (prg_take) begin
            step_q <= WST_PULL;
          end else if (pwr_stop && !prg_offered_q) begin
            has_last_q <= 1'b0;
            step_q <= WST_IDLE;
          end
        end
        WST_PULL: begin
          if (tab_pull_ready) begin
            step_q <= WST_STREAM;
            gen_have_q <= 1'b1;
            gen_slot_q <= 3'd0;
            gen_beat_q <= 8'd0;
          end
        end
        WST_STREAM: begin
          if (gen_step) begin
            gen_beat_q <= gen_slot_end ? 8'd0 : gen_beat_q + 8'd1;
            if (gen_slot_end) begin
              gen_slot_q <= gen_slot_q + 3'd1;
              if (gen_slot_q == 3'd7) begin
                gen_have_q <= 1'b0;
              end
            end
          end
          if (stream_end) begin
            if (has_last_q && (pair_pfa_q != last_pfa_q)) begin
              step_q <= WST_LAST_WAIT;
            end else begin
              has_last_q <= 1'b0;
              step_q <= WST_IDLE;
            end
          end
        end

        // Let the erase state of the die follow the allocation before it is judged
        WST_QUIET: begin
          if (pwr_stop) begin
            has_last_q <= 1'b0;
            step_q <= WST_IDLE;
          end else if (settle_q != {SETTLE_W{1'b1}}) begin
            settle_q <= settle_q + 1'b1;
          end else if (erases_quiet) begin
            step_q <= WST_SEQ;
          end
        end

        // Program the last page of the old block only after the copy in the new block passed
        default: begin
          if (pwr_stop) begin
            has_last_q <= 1'b0;
            step_q <= WST_IDLE;
          end else if (!busy_q[die_q]) begin
            if (last_pass_q) begin
              pair_pfa_q <= last_pfa_q;
              step_q <= WST_CMD;
            end else begin
              step_q <= WST_ALLOC;
            end
          end
        end
      endcase
    end
  end

  // Requests, flush service and programs per die
  reg [NUM_DIES-1:0] want_next;
  reg [NUM_DIES-1:0] flush_next;
  reg [NUM_DIES-1:0] serve_next;
  reg [NUM_DIES-1:0] busy_next;

  always @(*) begin
    want_next  = want_q | blk_tab_change;
    flush_next = flush_q;
    serve_next = serve_q;
    busy_next  = busy_q;
    if (flush_start) begin
      want_next  = {NUM_DIES{1'b1}};
      flush_next = {NUM_DIES{1'b1}};
    end
    if (start_copy) begin
      want_next[pick_q]  = 1'b0;
      serve_next[pick_q] = serve_q[pick_q] || flush_q[pick_q];
      flush_next[pick_q] = 1'b0;
    end
    if (prg_take) begin
      busy_next[die_q] = 1'b1;
    end
    if (tab_cpl_valid) begin
      busy_next[cpl_die]  = 1'b0;
      serve_next[cpl_die] = 1'b0;
      if (!tab_cpl_pass) begin
        want_next[cpl_die]  = 1'b1;
        flush_next[cpl_die] = flush_next[cpl_die] || serve_q[cpl_die];
      end
    end

    // A copy given up for want of a page does not hold the flush
    if ((step_q == WST_ALLOC_WAIT) && tab_alloc_rsp_valid && !tab_alloc_rsp_ok) begin
      serve_next[die_q] = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      want_q  <= {NUM_DIES{1'b0}};
      flush_q <= {NUM_DIES{1'b0}};
      serve_q <= {NUM_DIES{1'b0}};
      busy_q  <= {NUM_DIES{1'b0}};
      for (die_index = 0; die_index < NUM_DIES; die_index = die_index + 1) begin
        prg_pfa_q[die_index] <= {PFA_W{1'b0}};
      end
    end else begin
      want_q  <= want_next;
      flush_q <= flush_next;
      serve_q <= serve_next;
      busy_q  <= busy_next;
      if (prg_take) begin
        prg_pfa_q[die_q] <= pair_pfa_q;
      end
    end
  end

  // Program results to the block manager
  reg pres_valid_q;
  reg [PFA_W-1:0] pres_pfa_q;
  reg pres_pass_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pres_valid_q <= 1'b0;
      pres_pfa_q   <= {PFA_W{1'b0}};
      pres_pass_q  <= 1'b0;
    end else begin
      pres_valid_q <= tab_cpl_valid;
      pres_pfa_q   <= prg_pfa_q[cpl_die];
      pres_pass_q  <= tab_cpl_pass;
    end
  end

  assign tab_pres_valid = pres_valid_q;
  assign tab_pres_pfa = pres_pfa_q;
  assign tab_pres_pass = pres_pass_q;

  // Log a failed copy with its page pair
  assign tab_err_valid = pres_valid_q && !pres_pass_q;
  assign tab_err_code = ERR_PROGRAM_FAIL;
  assign tab_err_info = {
    {(ERR_INFO_W - PFA_W) {1'b0}}, pres_pfa_q[PFA_W-1:FRAME_IDX_W], {FRAME_IDX_W{1'b0}}
  };

  assign flush_done = (flush_q == {NUM_DIES{1'b0}}) && (serve_q == {NUM_DIES{1'b0}});

  wire unused_write = ^{out_in_ready, tab_cpl_tag[NTAG_W-1:DIE_W]};

endmodule
