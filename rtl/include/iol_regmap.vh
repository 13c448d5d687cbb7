// Register map, byte offsets on the APB port

// Each unit uses a subset of these constants
/* verilator lint_off UNUSEDPARAM */
localparam REG_ADDR_W = 12;

localparam [REG_ADDR_W-1:0] REG_ID = 12'h000;
localparam [REG_ADDR_W-1:0] REG_VERSION = 12'h004;
localparam [REG_ADDR_W-1:0] REG_CTRL = 12'h008;
localparam [REG_ADDR_W-1:0] REG_STATUS = 12'h00C;
localparam [REG_ADDR_W-1:0] REG_IRQ_STATUS = 12'h010;
localparam [REG_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h014;

localparam [REG_ADDR_W-1:0] REG_FRAME_BUDGET = 12'h020;
localparam [REG_ADDR_W-1:0] REG_FRAME_HIGH = 12'h024;
localparam [REG_ADDR_W-1:0] REG_LINE_BUDGET = 12'h028;
localparam [REG_ADDR_W-1:0] REG_LINE_HIGH = 12'h02C;

localparam [REG_ADDR_W-1:0] REG_GC_LOW = 12'h040;
localparam [REG_ADDR_W-1:0] REG_GC_HIGH = 12'h044;
localparam [REG_ADDR_W-1:0] REG_GC_RESERVE = 12'h048;
localparam [REG_ADDR_W-1:0] REG_WEAR_DELTA = 12'h04C;

localparam [REG_ADDR_W-1:0] REG_MIN_RUN = 12'h050;
localparam [REG_ADDR_W-1:0] REG_RETRY_LIMIT = 12'h054;
localparam [REG_ADDR_W-1:0] REG_CKPT_RATE = 12'h058;

localparam [REG_ADDR_W-1:0] REG_BASE_L2P = 12'h060;
localparam [REG_ADDR_W-1:0] REG_BASE_P2L = 12'h064;
localparam [REG_ADDR_W-1:0] REG_BASE_CACHE = 12'h068;
localparam [REG_ADDR_W-1:0] REG_BASE_STAGING = 12'h06C;
localparam [REG_ADDR_W-1:0] REG_BASE_JOURNAL = 12'h070;
localparam [REG_ADDR_W-1:0] REG_BASE_POISON = 12'h074;
localparam [REG_ADDR_W-1:0] REG_BASE_SEQ = 12'h078;

localparam [REG_ADDR_W-1:0] REG_DIRTY_FRAMES = 12'h080;
localparam [REG_ADDR_W-1:0] REG_DIRTY_LINES = 12'h084;
localparam [REG_ADDR_W-1:0] REG_FREE_BLOCKS = 12'h088;
localparam [REG_ADDR_W-1:0] REG_LOGICAL_FRAMES = 12'h08C;
localparam [REG_ADDR_W-1:0] REG_GEOMETRY = 12'h090;
localparam [REG_ADDR_W-1:0] REG_CACHE_GEOMETRY = 12'h094;
localparam [REG_ADDR_W-1:0] REG_BLOCK_SELECT = 12'h098;
localparam [REG_ADDR_W-1:0] REG_BLOCK_INFO = 12'h09C;

localparam [REG_ADDR_W-1:0] REG_RECOVERY_STATUS = 12'h0B0;
localparam [REG_ADDR_W-1:0] REG_RECOVERY_CYCLES = 12'h0B4;

localparam [REG_ADDR_W-1:0] REG_GC_BLOCKS = 12'h0C0;
localparam [REG_ADDR_W-1:0] REG_GC_FRAMES = 12'h0C4;
localparam [REG_ADDR_W-1:0] REG_HOST_FRAMES = 12'h0C8;

localparam [REG_ADDR_W-1:0] REG_ERRLOG_STATUS = 12'h100;
localparam [REG_ADDR_W-1:0] REG_ERRLOG_ENTRY = 12'h104;
localparam [REG_ADDR_W-1:0] REG_ERRLOG_INFO = 12'h108;
localparam [REG_ADDR_W-1:0] REG_ERRLOG_POP = 12'h10C;

localparam [REG_ADDR_W-1:0] REG_HIST_CTRL = 12'h200;
localparam [REG_ADDR_W-1:0] REG_HIST_MAX = 12'h210;
localparam [REG_ADDR_W-1:0] REG_HIST_BASE = 12'h400;
localparam [REG_ADDR_W-1:0] REG_HIST_END = 12'h7FC;

// Interrupt status bits
localparam IRQ_W = 8;
localparam IRQ_ERRLOG = 0;
localparam IRQ_ERRLOG_OVERFLOW = 1;
localparam IRQ_DRAIN_DONE = 2;
localparam IRQ_BLOCK_RETIRED = 3;
localparam IRQ_POWER_ERROR = 4;
localparam IRQ_RESERVE = 5;
localparam IRQ_UNCORRECTABLE = 6;
localparam IRQ_FLUSH_DONE = 7;

// Recovery states
localparam REC_STATE_W = 3;
localparam [REC_STATE_W-1:0] REC_NONE = 3'd0;
localparam [REC_STATE_W-1:0] REC_RUNNING = 3'd1;
localparam [REC_STATE_W-1:0] REC_RECOVERED = 3'd2;
localparam [REC_STATE_W-1:0] REC_FORMATTED = 3'd3;
localparam [REC_STATE_W-1:0] REC_ERROR = 3'd4;

// Latency histograms
localparam HIST_PATHS = 4;
localparam HIST_PATH_W = 2;
localparam HIST_BINS = 16;
localparam HIST_BIN_W = 4;
localparam HIST_LAT_W = 24;
localparam HIST_COUNT_W = 32;
localparam [HIST_PATH_W-1:0] LAT_READ_HIT = 2'd0;
localparam [HIST_PATH_W-1:0] LAT_READ_MISS = 2'd1;
localparam [HIST_PATH_W-1:0] LAT_WRITE = 2'd2;
localparam [HIST_PATH_W-1:0] LAT_NAND_READ = 2'd3;
localparam HIST_CTRL_SNAPSHOT = 0;
localparam HIST_CTRL_FREEZE = 1;

// Reset values
localparam [31:0] RST_ID = 32'h494F_4C31;
localparam [31:0] RST_VERSION = 32'h0001_0000;
localparam [31:0] RST_CTRL = 32'h0000_0001;
localparam [31:0] RST_FRAME_BUDGET = 32'd4096;
localparam [31:0] RST_FRAME_HIGH = 32'd3584;
localparam [31:0] RST_LINE_BUDGET = 32'd163840;
localparam [31:0] RST_LINE_HIGH = 32'd143360;
localparam [31:0] RST_GC_LOW = 32'd8;
localparam [31:0] RST_GC_HIGH = 32'd16;
localparam [31:0] RST_GC_RESERVE = 32'd4;
localparam [31:0] RST_WEAR_DELTA = 32'd256;
localparam [31:0] RST_MIN_RUN = 32'd3000;
localparam [31:0] RST_RETRY_LIMIT = 32'd7;
localparam [31:0] RST_CKPT_RATE = 32'd1024;

// Region bases in 4 KiB units
localparam [31:0] RST_BASE_L2P = 32'h0000_0000;
localparam [31:0] RST_BASE_P2L = 32'h0008_0000;
localparam [31:0] RST_BASE_CACHE = 32'h0010_0000;
localparam [31:0] RST_BASE_STAGING = 32'h0010_8000;
localparam [31:0] RST_BASE_JOURNAL = 32'h0010_8200;
localparam [31:0] RST_BASE_POISON = 32'h0010_8400;
localparam [31:0] RST_BASE_SEQ = 32'h0020_0000;
/* verilator lint_on UNUSEDPARAM */
