// NAND channel contract

// Each unit uses a subset of these constants
/* verilator lint_off UNUSEDPARAM */
// Command word
localparam NCMD_W = 64;
localparam NCMD_OP_LSB = 0;
localparam NCMD_OP_W = 4;
localparam NCMD_DIE_LSB = 4;
localparam NCMD_BLK_LSB = 8;
localparam NCMD_PAGE_LSB = 19;
localparam NCMD_PLANES_LSB = 30;
localparam NCMD_FMASK_LSB = 32;
localparam NCMD_RETRY_LSB = 40;
localparam NCMD_RETRY_W = 3;
localparam NCMD_HOST_BIT = 43;
localparam NCMD_TAG_LSB = 48;
localparam NTAG_W = 8;

// Opcodes
localparam [NCMD_OP_W-1:0] NOP_READ = 4'd1;
localparam [NCMD_OP_W-1:0] NOP_PROGRAM = 4'd2;
localparam [NCMD_OP_W-1:0] NOP_ERASE = 4'd3;
localparam [NCMD_OP_W-1:0] NOP_SUSPEND = 4'd4;
localparam [NCMD_OP_W-1:0] NOP_RESUME = 4'd5;
localparam [NCMD_OP_W-1:0] NOP_STATUS = 4'd6;

// Completion word
localparam NCPL_W = 32;
localparam NCPL_TAG_LSB = 0;
localparam NCPL_OP_LSB = 8;
localparam NCPL_DIE_LSB = 12;
localparam NCPL_PASS_BIT = 16;
localparam NCPL_FAIL_BIT = 17;
localparam NCPL_UNCORR_BIT = 18;
localparam NCPL_SUSPENDED_BIT = 19;
localparam NCPL_STATE_LSB = 20;
localparam NCPL_STATE_W = 4;

// Die states reported by the status command
localparam [NCPL_STATE_W-1:0] NDIE_IDLE = 4'd0;
localparam [NCPL_STATE_W-1:0] NDIE_READ = 4'd1;
localparam [NCPL_STATE_W-1:0] NDIE_PROGRAM = 4'd2;
localparam [NCPL_STATE_W-1:0] NDIE_ERASE = 4'd3;
localparam [NCPL_STATE_W-1:0] NDIE_PROG_SUSPENDED = 4'd4;
localparam [NCPL_STATE_W-1:0] NDIE_ERASE_SUSPENDED = 4'd5;

// Read stream sideband: tag, frame index, uncorrectable
localparam NRD_USER_W = 12;
localparam NRD_TAG_LSB = 0;
localparam NRD_FRAME_LSB = 8;
localparam NRD_UNCORR_BIT = 11;

// Program stream sideband: tag
localparam NWR_USER_W = 8;

// Spare beat 0 fields
localparam SP0_LFN_LSB = 0;
localparam SP0_LFN_W = 32;
localparam SP0_SEQ_LSB = 32;
localparam SP0_TYPE_LSB = 96;
localparam SP0_TYPE_W = 8;
localparam SP0_LMASK_LSB = 104;

// Spare beat 1 fields
localparam SP1_POISON_LSB = 0;
localparam SP1_CRC_LSB = 224;
localparam CRC_W = 32;

// Page types
localparam [SP0_TYPE_W-1:0] PTYPE_EMPTY = 8'h00;
localparam [SP0_TYPE_W-1:0] PTYPE_DATA = 8'h01;
localparam [SP0_TYPE_W-1:0] PTYPE_IMAGE = 8'h02;
localparam [SP0_TYPE_W-1:0] PTYPE_JOURNAL = 8'h03;
localparam [SP0_TYPE_W-1:0] PTYPE_SEGMENT = 8'h04;
localparam [SP0_TYPE_W-1:0] PTYPE_BLOCKTAB = 8'h05;
localparam [SP0_TYPE_W-1:0] PTYPE_COMMIT = 8'h06;
localparam [SP0_TYPE_W-1:0] PTYPE_MASKS = 8'h07;
localparam [SP0_TYPE_W-1:0] PTYPE_ERASED = 8'hFF;

// NAND tag clients, tag bits 7:5
localparam NCLIENT_W = 3;
localparam [NCLIENT_W-1:0] NCLIENT_FILL = 3'd0;
localparam [NCLIENT_W-1:0] NCLIENT_AROUND = 3'd1;
localparam [NCLIENT_W-1:0] NCLIENT_HOLE = 3'd2;
localparam [NCLIENT_W-1:0] NCLIENT_GC = 3'd3;
localparam [NCLIENT_W-1:0] NCLIENT_POWER = 3'd4;
localparam [NCLIENT_W-1:0] NCLIENT_PROGRAM = 3'd5;
localparam [NCLIENT_W-1:0] NCLIENT_ERASE = 3'd6;
localparam [NCLIENT_W-1:0] NCLIENT_SCHED = 3'd7;
/* verilator lint_on UNUSEDPARAM */
