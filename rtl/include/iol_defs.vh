// Iolite-FTL shared definitions

// Each unit uses a subset of these constants
/* verilator lint_off UNUSEDPARAM */
// Host port
localparam HOST_ADDR_W = 48;
localparam DATA_W = 256;
localparam STRB_W = 32;
localparam DRAM_ADDR_W = 34;

// Lines, beats and frames
localparam LINE_BYTES = 64;
localparam BEATS_PER_LINE = 2;
localparam LINES_PER_FRAME = 64;
localparam LINE_W = 6;
localparam LINE_MASK_W = 64;
localparam BYTE_MASK_W = 64;
localparam BEATS_PER_FRAME = 128;
localparam POISON_W = 128;
localparam SPARE_BEATS = 2;
localparam PACKET_BEATS = 130;
localparam FRAMES_PER_PAIR = 8;

// Logical frame number is host address bits 40:12
localparam LFN_W = 29;
localparam LFN_LSB = 12;

// Physical frame address: die, block, page, plane, slot
localparam PFA_W = 29;
localparam DIE_W = 4;
localparam BLK_W = 11;
localparam PAGE_W = 11;
localparam PLANE_W = 1;
localparam SLOT_W = 2;
localparam FRAME_IDX_W = 3;
localparam PFA_SLOT_LSB = 0;
localparam PFA_PLANE_LSB = 2;
localparam PFA_PAGE_LSB = 3;
localparam PFA_BLK_LSB = 14;
localparam PFA_DIE_LSB = 25;
localparam BLOCK_ID_W = DIE_W + BLK_W;
localparam VCOUNT_W = 15;

// L2P entry: bit 31 mapped, bits 28:0 physical frame address
localparam L2P_MAPPED_BIT = 31;

// Cache geometry
localparam SET_W = 11;
localparam WAY_W = 4;
localparam NUM_WAYS = 16;
localparam FRAME_ID_W = SET_W + WAY_W;

// Host tags: read data buffer line, write data buffer line
localparam RTAG_W = 7;
localparam WTAG_W = 6;
localparam TAG_W = 8;

// Sequence numbers
localparam SEQ_W = 64;

// Directory operations
localparam DOP_W = 4;
localparam [DOP_W-1:0] DOP_HREAD = 4'd0;
localparam [DOP_W-1:0] DOP_HWRITE = 4'd1;
localparam [DOP_W-1:0] DOP_FILL_COMMIT = 4'd2;
localparam [DOP_W-1:0] DOP_FILL_CLOSE = 4'd3;
localparam [DOP_W-1:0] DOP_CLEAN_PICK = 4'd4;
localparam [DOP_W-1:0] DOP_CLEAN_START = 4'd5;
localparam [DOP_W-1:0] DOP_CLEAN_DONE = 4'd6;
localparam [DOP_W-1:0] DOP_PROBE = 4'd7;
localparam [DOP_W-1:0] DOP_UNPIN = 4'd8;
localparam [DOP_W-1:0] DOP_RELOAD = 4'd9;
localparam [DOP_W-1:0] DOP_FLUSH_SCAN = 4'd10;

// Directory operation flags
localparam DFLAG_W = 4;
localparam DFLAG_KEEP_DIRTY = 0;
localparam DFLAG_POISON = 1;
localparam DFLAG_PIN = 2;
localparam DFLAG_MERGE = 3;

// Directory results
localparam DRSP_W = 3;
localparam [DRSP_W-1:0] DRSP_HIT = 3'd0;
localparam [DRSP_W-1:0] DRSP_MISS = 3'd1;
localparam [DRSP_W-1:0] DRSP_AROUND = 3'd2;
localparam [DRSP_W-1:0] DRSP_REFUSED = 3'd3;
localparam [DRSP_W-1:0] DRSP_DONE = 3'd4;
localparam [DRSP_W-1:0] DRSP_ABSENT = 3'd5;
localparam [DRSP_W-1:0] DRSP_DECLINED = 3'd6;

// Way flags as reported by the directory
localparam WFLAG_W = 7;
localparam WFLAG_FILLQ = 0;
localparam WFLAG_FILLING = 1;
localparam WFLAG_CLEANING = 2;
localparam WFLAG_REDIRTY = 3;
localparam WFLAG_PINNED = 4;
localparam WFLAG_POISON = 5;
localparam WFLAG_RESERVED = 6;

// Miss handler events from the directory
localparam MEV_W = 3;
localparam [MEV_W-1:0] MEV_READ_WAIT = 3'd0;
localparam [MEV_W-1:0] MEV_READ_NEW = 3'd1;
localparam [MEV_W-1:0] MEV_READ_AROUND = 3'd2;
localparam [MEV_W-1:0] MEV_PART_MERGE = 3'd3;
localparam [MEV_W-1:0] MEV_PART_NEW = 3'd4;

// Mapping operations
localparam MOP_W = 3;
localparam [MOP_W-1:0] MOP_LOOKUP = 3'd0;
localparam [MOP_W-1:0] MOP_LOOKUP_READ = 3'd1;
localparam [MOP_W-1:0] MOP_UPDATE = 3'd2;
localparam [MOP_W-1:0] MOP_CAS = 3'd3;
localparam [MOP_W-1:0] MOP_RELEASE = 3'd4;

// Write streams
localparam STREAM_W = 2;
localparam [STREAM_W-1:0] STREAM_HOST = 2'd0;
localparam [STREAM_W-1:0] STREAM_GC = 2'd1;
localparam [STREAM_W-1:0] STREAM_SYS = 2'd2;
localparam [STREAM_W-1:0] STREAM_DRAIN = 2'd3;

// Block states found by recovery, and block table restores
localparam MARK_W = 3;
localparam [MARK_W-1:0] MARK_DATA = 3'd0;
localparam [MARK_W-1:0] MARK_DRAIN = 3'd1;
localparam [MARK_W-1:0] MARK_RELEASE = 3'd2;
localparam [MARK_W-1:0] MARK_KEEP = 3'd3;
localparam [MARK_W-1:0] MARK_RESTORE = 3'd4;

// Block table frame entry: state 15:14, erase count 13:0
localparam TAB_ENTRY_W = 16;
localparam TAB_ECOUNT_W = 14;
localparam TAB_STATE_W = 2;
localparam TAB_ENTRIES_PER_BEAT = 16;
localparam [TAB_STATE_W-1:0] TAB_GOOD = 2'd0;
localparam [TAB_STATE_W-1:0] TAB_RETIRING = 2'd1;
localparam [TAB_STATE_W-1:0] TAB_BAD = 2'd2;

// DRAM burst length field, beats minus one
localparam DLEN_W = 4;

// Error log sources and codes
localparam ERR_CODE_W = 4;
localparam ERR_INFO_W = 32;
localparam [ERR_CODE_W-1:0] ERR_UNCORRECTABLE = 4'd1;
localparam [ERR_CODE_W-1:0] ERR_RETRY_OK = 4'd2;
localparam [ERR_CODE_W-1:0] ERR_PROGRAM_FAIL = 4'd3;
localparam [ERR_CODE_W-1:0] ERR_ERASE_FAIL = 4'd4;
localparam [ERR_CODE_W-1:0] ERR_CRC = 4'd5;
localparam [ERR_CODE_W-1:0] ERR_STALE = 4'd6;
localparam [ERR_CODE_W-1:0] ERR_HOST_SLVERR = 4'd7;
localparam [ERR_CODE_W-1:0] ERR_HOST_DECERR = 4'd8;
localparam [ERR_CODE_W-1:0] ERR_DRAM_RESP = 4'd9;

// Error log sources
localparam ERR_SOURCE_W = 4;
localparam [ERR_SOURCE_W-1:0] ERR_SRC_HOST = 4'd1;
localparam [ERR_SOURCE_W-1:0] ERR_SRC_MISS = 4'd2;
localparam [ERR_SOURCE_W-1:0] ERR_SRC_SCHED = 4'd3;
localparam [ERR_SOURCE_W-1:0] ERR_SRC_PGW = 4'd4;
localparam [ERR_SOURCE_W-1:0] ERR_SRC_BLOCK = 4'd5;
localparam [ERR_SOURCE_W-1:0] ERR_SRC_MAP = 4'd6;
localparam [ERR_SOURCE_W-1:0] ERR_SRC_DRAM = 4'd7;
localparam [ERR_SOURCE_W-1:0] ERR_SRC_POWER = 4'd8;

// Error log lanes of the units that can report two events in one cycle
localparam HOST_ERR_LANES = 4;
localparam PGW_ERR_LANES = 2;
/* verilator lint_on UNUSEDPARAM */
