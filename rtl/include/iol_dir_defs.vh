// Frame directory constants

// Each stage of the directory uses a subset of these constants
/* verilator lint_off UNUSEDPARAM */
// Geometry and way word layout. A dirty bit on an invalid line marks a line holding bytes of
// a partial write that wait for the fill, so it counts as a dirty line.
localparam SET_BITS = $clog2(NUM_SETS);
localparam TAG_BITS = LFN_W - SET_BITS;
localparam FLAG_BITS = 6;
localparam DMASK_LSB = 0;
localparam VMASK_LSB = LINE_MASK_W;
localparam FLAG_LSB = 2 * LINE_MASK_W;
localparam TAG_LSB = FLAG_LSB + FLAG_BITS;
localparam PRESENT_BIT = TAG_LSB + TAG_BITS;
localparam WORD_W = PRESENT_BIT + 1;
localparam PLRU_W = NUM_WAYS - 1;
localparam FRAMES_W = FRAME_ID_W + 1;
localparam LINES_W = FRAME_ID_W + LINE_W + 1;
localparam COUNT_W = LINE_W + 1;
localparam DELTA_W = LINE_W + 2;

// Flags that keep a way from replacement and from cleaning. POISON is left out so that a
// poisoned frame can still be cleaned, and replaced once clean.
localparam [FLAG_BITS-1:0] BUSY_FLAGS = (1 << WFLAG_FILLQ) | (1 << WFLAG_FILLING) |
    (1 << WFLAG_CLEANING) | (1 << WFLAG_REDIRTY) | (1 << WFLAG_PINNED);
/* verilator lint_on UNUSEDPARAM */
