// DRAM port constants

// Each part of the port uses a subset of these constants
/* verilator lint_off UNUSEDPARAM */
// Background clients, index 0 miss, 1 page writer, 2 mapping, 3 GC, 4 power
localparam NUM_BG = 5;
localparam MAP_CLIENT = 2;

// Background read IDs below the poison map's, host-class mapping reads above it
localparam BG_ID_W = 6;
localparam BG_IDS = 64;
localparam [BG_ID_W-1:0] PMAP_ID = 6'd47;
localparam FIRST_MAP_ID = 48;

// Job sources beyond the background clients
localparam SRC_W = 3;
localparam [SRC_W-1:0] SRC_HOST = 3'd5;
localparam [SRC_W-1:0] SRC_PMAP = 3'd6;

// Read candidates: poison path, host queue head, host bypass, background heads
localparam NUM_RCAND = 3 + NUM_BG;
localparam RC_PP = 0;
localparam RC_HOST = 1;
localparam RC_BYPASS = 2;
localparam RC_BG = 3;
localparam RCAND_LINE_W = DRAM_ADDR_W - 6;

// Burst shapes
localparam DPAGE_W = DRAM_ADDR_W - 12;
localparam [DLEN_W-1:0] LINE_LEN = 4'd1;
localparam [DLEN_W-1:0] BEAT_LEN = 4'd0;
localparam [2:0] AXI_SIZE_32 = 3'd5;
localparam [1:0] AXI_INCR = 2'b01;
localparam [1:0] AXI_OKAY = 2'b00;
/* verilator lint_on UNUSEDPARAM */

// Last line of a burst within its 4 KiB page
/* verilator lint_off UNUSEDSIGNAL */
function [LINE_W-1:0] last_line;
  input [6:0] beat;
  input [DLEN_W-1:0] len;
  reg [6:0] beat_end;
  begin
    beat_end  = beat + {3'd0, len};
    last_line = beat_end[6:1];
  end
endfunction
/* verilator lint_on UNUSEDSIGNAL */

// Overlap of two line ranges in one page
function overlap;
  input [DPAGE_W-1:0] a_page;
  input [LINE_W-1:0] a_first;
  input [LINE_W-1:0] a_last;
  input [DPAGE_W-1:0] b_page;
  input [LINE_W-1:0] b_first;
  input [LINE_W-1:0] b_last;
  begin
    overlap = (a_page == b_page) && !(a_last < b_first) && !(b_last < a_first);
  end
endfunction
