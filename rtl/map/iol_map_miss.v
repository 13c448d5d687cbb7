// Mapping miss registers

module iol_map_miss (
    clk,
    rst_n,
    reg_base_l2p,
    // register lookup in stage 1
    look_index,
    look_hit,
    look_reg,
    // stage 2 events
    alloc_valid,
    alloc_line,
    alloc_fg,
    alloc_reg,
    append_valid,
    append_reg,
    append_fg,
    park_entry,
    consume_valid,
    consume_reg,
    retarget_valid,
    retarget_reg,
    retarget_line,
    retarget_fg,
    evict_done_valid,
    evict_done_reg,
    evict_wb_match,
    evict_wb_id,
    install_done_valid,
    install_done_reg,
    // write-back buffer
    wb_count,
    wb_free_valid,
    wb_free_id,
    // engine operations
    eng_valid,
    eng_install,
    eng_reg,
    eng_line,
    eng_take,
    // replays
    replay_valid,
    replay_reg,
    replay_entry,
    replay_index,
    replay_take,
    // resources
    park_free,
    regs_free,
    bg_regs_free,
    // line reads
    fill_rd_valid,
    fill_rd_ready,
    fill_rd_addr,
    fill_rd_tag,
    fill_beat_valid,
    fill_beat_last,
    fill_beat_tag,
    fill_beat_data,
    // fill data for the install
    fill_addr,
    fill_data
);

  parameter MAP_LINES = 1024;
  parameter REGS = 24;
  parameter BG_REGS = 8;
  parameter PARK_DEPTH = 32;
  parameter WB_DEPTH = 8;

  `include "iol_defs.vh"

  localparam LINE_ADDR_W = LFN_W - 4;
  localparam BASE_W = DRAM_ADDR_W - 12;
  localparam LINE_DRAM_W = DRAM_ADDR_W - 6;
  localparam INDEX_W = $clog2(MAP_LINES);
  localparam MLINE_W = 2 * DATA_W;
  localparam REG_W = 5;
  localparam ENTRY_W = $clog2(PARK_DEPTH);
  localparam PCOUNT_W = $clog2(PARK_DEPTH + 1);
  localparam RCOUNT_W = $clog2(REGS + 1);
  localparam WB_ID_W = $clog2(WB_DEPTH);
  localparam WB_COUNT_W = $clog2(WB_DEPTH + 1);
  localparam [RCOUNT_W-1:0] REGS_COUNT = REGS;
  localparam [RCOUNT_W-1:0] BG_REGS_COUNT = BG_REGS;
  localparam [PCOUNT_W-1:0] PARK_COUNT = PARK_DEPTH;
  localparam [WB_COUNT_W-1:0] WB_LIMIT = WB_DEPTH;

  // Register states
  localparam ST_W = 3;
  localparam [ST_W-1:0] ST_EVICT = 3'd0;
  localparam [ST_W-1:0] ST_EVICT_WAIT = 3'd1;
  localparam [ST_W-1:0] ST_READ = 3'd2;
  localparam [ST_W-1:0] ST_DATA = 3'd3;
  localparam [ST_W-1:0] ST_INSTALL = 3'd4;
  localparam [ST_W-1:0] ST_INSTALL_WAIT = 3'd5;
  localparam [ST_W-1:0] ST_REPLAY = 3'd6;

  input clk;
  input rst_n;
  input [BASE_W-1:0] reg_base_l2p;

  input [INDEX_W-1:0] look_index;
  output look_hit;
  output [REG_W-1:0] look_reg;

  input alloc_valid;
  input [LINE_ADDR_W-1:0] alloc_line;
  input alloc_fg;
  output [REG_W-1:0] alloc_reg;
  input append_valid;
  input [REG_W-1:0] append_reg;
  input append_fg;
  output [ENTRY_W-1:0] park_entry;
  input consume_valid;
  input [REG_W-1:0] consume_reg;
  input retarget_valid;
  input [REG_W-1:0] retarget_reg;
  input [LINE_ADDR_W-1:0] retarget_line;
  input retarget_fg;
  input evict_done_valid;
  input [REG_W-1:0] evict_done_reg;
  input evict_wb_match;
  input [WB_ID_W-1:0] evict_wb_id;
  input install_done_valid;
  input [REG_W-1:0] install_done_reg;

  input [WB_COUNT_W-1:0] wb_count;
  input wb_free_valid;
  input [WB_ID_W-1:0] wb_free_id;

  output eng_valid;
  output eng_install;
  output [REG_W-1:0] eng_reg;
  output [LINE_ADDR_W-1:0] eng_line;
  input eng_take;

  output replay_valid;
  output [REG_W-1:0] replay_reg;
  output [ENTRY_W-1:0] replay_entry;
  output [INDEX_W-1:0] replay_index;
  input replay_take;

  output [PCOUNT_W-1:0] park_free;
  output [RCOUNT_W-1:0] regs_free;
  output [RCOUNT_W-1:0] bg_regs_free;

  output fill_rd_valid;
  input fill_rd_ready;
  output [DRAM_ADDR_W-1:0] fill_rd_addr;
  output [TAG_W-1:0] fill_rd_tag;
  input fill_beat_valid;
  input fill_beat_last;
  input [TAG_W-1:0] fill_beat_tag;
  input [DATA_W-1:0] fill_beat_data;

  input [REG_W-1:0] fill_addr;
  output [MLINE_W-1:0] fill_data;

  integer r;
  integer p;

  // Register fields
  reg [REGS-1:0] valid_q;
  reg [ST_W-1:0] state_q[0:REGS-1];
  reg [LINE_ADDR_W-1:0] line_q[0:REGS-1];
  reg [LINE_DRAM_W-1:0] line_dram_q[0:REGS-1];
  reg [REGS-1:0] fg_q;
  reg [REGS-1:0] bg_owned_q;
  reg [REGS-1:0] wb_wait_q;
  reg [WB_ID_W-1:0] wb_id_q[0:REGS-1];

  // Chains of parked operations, oldest at the head
  reg [REGS-1:0] head_valid_q;
  reg [ENTRY_W-1:0] head_q[0:REGS-1];
  reg [ENTRY_W-1:0] tail_q[0:REGS-1];
  reg [REGS-1:0] cursor_valid_q;
  reg [ENTRY_W-1:0] cursor_q[0:REGS-1];
  reg [ENTRY_W-1:0] next_q[0:PARK_DEPTH-1];
  reg [PARK_DEPTH-1:0] park_used_q;

  reg [RCOUNT_W-1:0] used_q;
  reg [RCOUNT_W-1:0] bg_used_q;
  reg [PCOUNT_W-1:0] park_used_count_q;
  reg [2:0] evicts_q;

  // Pick the free register and the free park entry
  reg [REG_W-1:0] free_reg;
  reg [ENTRY_W-1:0] free_entry;

  always @(*) begin
    free_reg = {REG_W{1'b0}};
    for (r = REGS - 1; r >= 0; r = r - 1) begin
      if (!valid_q[r]) begin
        free_reg = r[REG_W-1:0];
      end
    end
    free_entry = {ENTRY_W{1'b0}};
    for (p = PARK_DEPTH - 1; p >= 0; p = p - 1) begin
      if (!park_used_q[p]) begin
        free_entry = p[ENTRY_W-1:0];
      end
    end
  end

  assign alloc_reg  = free_reg;
  assign park_entry = free_entry;

  // Free a register once its chain has drained
  reg [REGS-1:0] free_now;

  always @(*) begin
    for (r = 0; r < REGS; r = r + 1) begin
      free_now[r] = valid_q[r] && (state_q[r] == ST_REPLAY) && !head_valid_q[r] &&
          !(append_valid && (append_reg == r[REG_W-1:0]));
    end
  end

  // Match the stage 1 index, counting this cycle's allocation and frees
  reg look_hit_c;
  reg [REG_W-1:0] look_reg_c;

  always @(*) begin
    look_hit_c = 1'b0;
    look_reg_c = {REG_W{1'b0}};
    for (r = 0; r < REGS; r = r + 1) begin
      if (valid_q[r] && !free_now[r] && (line_q[r][INDEX_W-1:0] == look_index)) begin
        look_hit_c = 1'b1;
        look_reg_c = r[REG_W-1:0];
      end
    end
    if (alloc_valid && (alloc_line[INDEX_W-1:0] == look_index)) begin
      look_hit_c = 1'b1;
      look_reg_c = free_reg;
    end
  end

  assign look_hit = look_hit_c;
  assign look_reg = look_reg_c;

  // Engine operations: installs first, evictions while the buffer has room
  wire evict_room = ({1'b0, wb_count} + {{(WB_COUNT_W - 2) {1'b0}}, evicts_q}) < {1'b0, WB_LIMIT};
  reg eng_valid_c;
  reg eng_install_c;
  reg [REG_W-1:0] eng_reg_c;

  always @(*) begin
    eng_valid_c   = 1'b0;
    eng_install_c = 1'b0;
    eng_reg_c     = {REG_W{1'b0}};
    for (r = REGS - 1; r >= 0; r = r - 1) begin
      if (valid_q[r] && (state_q[r] == ST_EVICT) && evict_room) begin
        eng_valid_c = 1'b1;
        eng_reg_c   = r[REG_W-1:0];
      end
    end
    for (r = REGS - 1; r >= 0; r = r - 1) begin
      if (valid_q[r] && (state_q[r] == ST_INSTALL)) begin
        eng_valid_c   = 1'b1;
        eng_install_c = 1'b1;
        eng_reg_c     = r[REG_W-1:0];
      end
    end
  end

  assign eng_valid   = eng_valid_c;
  assign eng_install = eng_install_c;
  assign eng_reg     = eng_reg_c;
  assign eng_line    = line_q[eng_reg_c];

  // Replays, one operation per cycle from the lowest replaying register
  reg replay_valid_c;
  reg [REG_W-1:0] replay_reg_c;

  always @(*) begin
    replay_valid_c = 1'b0;
    replay_reg_c   = {REG_W{1'b0}};
    for (r = REGS - 1; r >= 0; r = r - 1) begin
      if (valid_q[r] && (state_q[r] == ST_REPLAY) && cursor_valid_q[r]) begin
        replay_valid_c = 1'b1;
        replay_reg_c   = r[REG_W-1:0];
      end
    end
  end

  assign replay_valid = replay_valid_c;
  assign replay_reg   = replay_reg_c;
  assign replay_entry = cursor_q[replay_reg_c];
  assign replay_index = line_q[replay_reg_c][INDEX_W-1:0];

  // Line reads, host-class registers first; an offer stays until it is taken
  reg fill_hold_q;
  reg [REG_W-1:0] fill_hold_reg_q;
  reg fill_hold_fg_q;
  reg fill_valid_c;
  reg [REG_W-1:0] fill_reg_c;

  always @(*) begin
    fill_valid_c = 1'b0;
    fill_reg_c   = {REG_W{1'b0}};
    for (r = REGS - 1; r >= 0; r = r - 1) begin
      if (valid_q[r] && (state_q[r] == ST_READ) && !wb_wait_q[r] && !fg_q[r]) begin
        fill_valid_c = 1'b1;
        fill_reg_c   = r[REG_W-1:0];
      end
    end
    for (r = REGS - 1; r >= 0; r = r - 1) begin
      if (valid_q[r] && (state_q[r] == ST_READ) && !wb_wait_q[r] && fg_q[r]) begin
        fill_valid_c = 1'b1;
        fill_reg_c   = r[REG_W-1:0];
      end
    end
    if (fill_hold_q) begin
      fill_valid_c = 1'b1;
      fill_reg_c   = fill_hold_reg_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_hold_q <= 1'b0;
      fill_hold_reg_q <= {REG_W{1'b0}};
      fill_hold_fg_q <= 1'b0;
    end else begin
      fill_hold_q <= fill_valid_c && !fill_rd_ready;
      fill_hold_reg_q <= fill_reg_c;
      fill_hold_fg_q <= fill_rd_tag[TAG_W-1];
    end
  end

  assign fill_rd_valid = fill_valid_c;
  assign fill_rd_addr = {line_dram_q[fill_reg_c], 6'd0};
  assign fill_rd_tag = {
    fill_hold_q ? fill_hold_fg_q : fg_q[fill_reg_c], {(TAG_W - 1 - REG_W) {1'b0}}, fill_reg_c
  };

  wire fill_rd_take = fill_valid_c && fill_rd_ready;
  wire [REG_W-1:0] beat_reg = fill_beat_tag[REG_W-1:0];

  // Step the registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q    <= {REGS{1'b0}};
      fg_q       <= {REGS{1'b0}};
      bg_owned_q <= {REGS{1'b0}};
      wb_wait_q  <= {REGS{1'b0}};
      for (r = 0; r < REGS; r = r + 1) begin
        state_q[r] <= ST_EVICT;
      end
    end else begin
      for (r = 0; r < REGS; r = r + 1) begin
        if (free_now[r]) begin
          valid_q[r] <= 1'b0;
        end
        if (alloc_valid && (free_reg == r[REG_W-1:0])) begin
          valid_q[r]    <= 1'b1;
          state_q[r]    <= ST_EVICT;
          fg_q[r]       <= alloc_fg;
          bg_owned_q[r] <= !alloc_fg;
          wb_wait_q[r]  <= 1'b0;
        end
        if (retarget_valid && (retarget_reg == r[REG_W-1:0])) begin
          state_q[r] <= ST_EVICT;
          fg_q[r]    <= retarget_fg;
        end
        if (append_valid && append_fg && (append_reg == r[REG_W-1:0])) begin
          fg_q[r] <= 1'b1;
        end
        if (eng_take && (eng_reg_c == r[REG_W-1:0])) begin
          state_q[r] <= eng_install_c ? ST_INSTALL_WAIT : ST_EVICT_WAIT;
        end
        if (evict_done_valid && (evict_done_reg == r[REG_W-1:0])) begin
          state_q[r]   <= ST_READ;
          wb_wait_q[r] <= evict_wb_match && !(wb_free_valid && (wb_free_id == evict_wb_id));
        end else if (wb_free_valid && (wb_id_q[r] == wb_free_id)) begin
          wb_wait_q[r] <= 1'b0;
        end
        if (fill_rd_take && (fill_reg_c == r[REG_W-1:0])) begin
          state_q[r] <= ST_DATA;
        end
        if (fill_beat_valid && fill_beat_last && (beat_reg == r[REG_W-1:0])) begin
          state_q[r] <= ST_INSTALL;
        end
        if (install_done_valid && (install_done_reg == r[REG_W-1:0])) begin
          state_q[r] <= ST_REPLAY;
        end
      end
    end
  end

  // Keep the DRAM address of each line beside it, so that a line read needs no adder behind
  // its pick. The L2P base is fixed from reset on, so adding it when the line is set gives the
  // address that adding it at the read would.
  function [LINE_DRAM_W-1:0] line_dram;
    input [BASE_W-1:0] base;
    input [LINE_ADDR_W-1:0] line;
    begin
      line_dram = {base, 6'd0} + {{(LINE_DRAM_W - LINE_ADDR_W) {1'b0}}, line};
    end
  endfunction

  always @(posedge clk) begin
    for (r = 0; r < REGS; r = r + 1) begin
      if (alloc_valid && (free_reg == r[REG_W-1:0])) begin
        line_q[r] <= alloc_line;
        line_dram_q[r] <= line_dram(reg_base_l2p, alloc_line);
      end
      if (retarget_valid && (retarget_reg == r[REG_W-1:0])) begin
        line_q[r] <= retarget_line;
        line_dram_q[r] <= line_dram(reg_base_l2p, retarget_line);
      end
      if (evict_done_valid && (evict_done_reg == r[REG_W-1:0])) begin
        wb_id_q[r] <= evict_wb_id;
      end
    end
  end

  // Step the chains
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q   <= {REGS{1'b0}};
      cursor_valid_q <= {REGS{1'b0}};
      park_used_q    <= {PARK_DEPTH{1'b0}};
    end else begin
      if (append_valid) begin
        park_used_q[free_entry] <= 1'b1;
      end
      if (consume_valid) begin
        park_used_q[head_q[consume_reg]] <= 1'b0;
      end
      for (r = 0; r < REGS; r = r + 1) begin
        if (append_valid && (append_reg == r[REG_W-1:0])) begin
          head_valid_q[r] <= 1'b1;
        end
        if (consume_valid && (consume_reg == r[REG_W-1:0]) && (head_q[r] == tail_q[r])) begin
          head_valid_q[r] <= 1'b0;
        end

        // The cursor marks the oldest operation not yet replayed
        if (retarget_valid && (retarget_reg == r[REG_W-1:0])) begin
          cursor_valid_q[r] <= 1'b1;
        end else if (replay_take && (replay_reg_c == r[REG_W-1:0])) begin
          if ((cursor_q[r] == tail_q[r]) && !(append_valid && (append_reg == r[REG_W-1:0]))) begin
            cursor_valid_q[r] <= 1'b0;
          end
        end else if (append_valid && (append_reg == r[REG_W-1:0])) begin
          cursor_valid_q[r] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (r = 0; r < REGS; r = r + 1) begin
      if (append_valid && (append_reg == r[REG_W-1:0])) begin
        if (!head_valid_q[r]) begin
          head_q[r] <= free_entry;
        end
        tail_q[r] <= free_entry;
      end
      if (consume_valid && (consume_reg == r[REG_W-1:0])) begin
        head_q[r] <= next_q[head_q[r]];
      end
      if (retarget_valid && (retarget_reg == r[REG_W-1:0])) begin
        cursor_q[r] <= head_q[r];
      end else if (replay_take && (replay_reg_c == r[REG_W-1:0])) begin
        if (cursor_q[r] != tail_q[r]) begin
          cursor_q[r] <= next_q[cursor_q[r]];
        end else if (append_valid && (append_reg == r[REG_W-1:0])) begin
          cursor_q[r] <= free_entry;
        end
      end else if (append_valid && (append_reg == r[REG_W-1:0]) && !cursor_valid_q[r]) begin
        cursor_q[r] <= free_entry;
      end
    end
    if (append_valid && head_valid_q[append_reg]) begin
      next_q[tail_q[append_reg]] <= free_entry;
    end
  end

  // Resource counts
  wire free_any = |free_now;
  reg  free_bg;

  always @(*) begin
    free_bg = 1'b0;
    for (r = 0; r < REGS; r = r + 1) begin
      if (free_now[r] && bg_owned_q[r]) begin
        free_bg = 1'b1;
      end
    end
  end

  wire evict_issue = eng_take && !eng_install_c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= {RCOUNT_W{1'b0}};
      bg_used_q <= {RCOUNT_W{1'b0}};
      park_used_count_q <= {PCOUNT_W{1'b0}};
      evicts_q <= 3'd0;
    end else begin
      used_q <= used_q + {{(RCOUNT_W - 1) {1'b0}}, alloc_valid} -
          {{(RCOUNT_W - 1) {1'b0}}, free_any};
      bg_used_q <= bg_used_q + {{(RCOUNT_W - 1) {1'b0}}, alloc_valid && !alloc_fg} -
          {{(RCOUNT_W - 1) {1'b0}}, free_bg};
      park_used_count_q <= park_used_count_q + {{(PCOUNT_W - 1) {1'b0}}, append_valid} -
          {{(PCOUNT_W - 1) {1'b0}}, consume_valid};
      evicts_q <= evicts_q + {2'd0, evict_issue} - {2'd0, evict_done_valid};
    end
  end

  assign regs_free = REGS_COUNT - used_q;
  assign bg_regs_free = (bg_used_q < BG_REGS_COUNT) ? BG_REGS_COUNT - bg_used_q : {RCOUNT_W{1'b0}};
  assign park_free = PARK_COUNT - park_used_count_q;

  // Fill data, one half per beat
  wire [DATA_W-1:0] fill_low;
  wire [DATA_W-1:0] fill_high;

  iol_ram_1r1w #(
      .DEPTH(REGS),
      .WIDTH(DATA_W)
  ) u_fill_low (
      .clk(clk),
      .rd_en(1'b1),
      .rd_addr(fill_addr),
      .rd_data(fill_low),
      .wr_en(fill_beat_valid && !fill_beat_last),
      .wr_addr(beat_reg),
      .wr_data(fill_beat_data)
  );

  iol_ram_1r1w #(
      .DEPTH(REGS),
      .WIDTH(DATA_W)
  ) u_fill_high (
      .clk(clk),
      .rd_en(1'b1),
      .rd_addr(fill_addr),
      .rd_data(fill_high),
      .wr_en(fill_beat_valid && fill_beat_last),
      .wr_addr(beat_reg),
      .wr_data(fill_beat_data)
  );

  assign fill_data = {fill_high, fill_low};

  wire unused_miss = &{1'b0, fill_beat_tag[TAG_W-1:REG_W]};

endmodule
