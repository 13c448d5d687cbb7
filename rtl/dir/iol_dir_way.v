// Directory way store

module iol_dir_way (
    clk,
    rd_en,
    rd_set,
    wr_en,
    wr_set,
    wr_word,
    s1_tag,
    s1_fwd3,
    s1_fwd4,
    s2_tag,
    s2_fwd3,
    fwd3_word,
    fwd3_dirty,
    fwd3_busy,
    fwd4_word,
    s2_word,
    s2_match,
    s2_dirty,
    s2_busy
);

  parameter NUM_SETS = 2048;
  parameter TAG_BITS = 18;
  parameter WORD_W = 153;
  parameter MASK_W = 64;
  parameter FLAG_LSB = 128;
  parameter FLAG_BITS = 6;
  parameter [FLAG_BITS-1:0] BUSY_FLAGS = 6'b011111;

  localparam SET_BITS = $clog2(NUM_SETS);
  localparam PRESENT_BIT = WORD_W - 1;
  localparam TAG_LSB = WORD_W - 1 - TAG_BITS;

  input clk;

  input rd_en;
  input [SET_BITS-1:0] rd_set;
  input wr_en;
  input [SET_BITS-1:0] wr_set;
  input [WORD_W-1:0] wr_word;

  input [TAG_BITS-1:0] s1_tag;
  input s1_fwd3;
  input s1_fwd4;
  input [TAG_BITS-1:0] s2_tag;
  input s2_fwd3;
  input [WORD_W-1:0] fwd3_word;
  input fwd3_dirty;
  input fwd3_busy;
  input [WORD_W-1:0] fwd4_word;

  output [WORD_W-1:0] s2_word;
  output s2_match;
  output s2_dirty;
  output s2_busy;

  wire [WORD_W-1:0] ram_word_s1;
  wire [WORD_W-1:0] word_s1;
  wire              match_s1;
  reg  [WORD_W-1:0] word_s2_q;
  reg               match_s2_q;
  reg               dirty_s2_q;
  reg               busy_s2_q;
  wire              fwd3_match_s2;

  // Way table
  iol_ram_1r1w #(
      .DEPTH(NUM_SETS),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_set),
      .rd_data(ram_word_s1),
      .wr_en  (wr_en),
      .wr_addr(wr_set),
      .wr_data(wr_word)
  );

  // Merge updates the RAM has not seen yet
  assign word_s1  = s1_fwd3 ? fwd3_word : (s1_fwd4 ? fwd4_word : ram_word_s1);
  assign match_s1 = word_s1[PRESENT_BIT] && (word_s1[TAG_LSB+:TAG_BITS] == s1_tag);

  // Summarize the way a stage early
  always @(posedge clk) begin
    word_s2_q  <= word_s1;
    match_s2_q <= match_s1;
    dirty_s2_q <= |word_s1[MASK_W-1:0];
    busy_s2_q  <= |(word_s1[FLAG_LSB+:FLAG_BITS] & BUSY_FLAGS);
  end

  // Patch in the update one stage ahead
  assign fwd3_match_s2 = fwd3_word[PRESENT_BIT] && (fwd3_word[TAG_LSB+:TAG_BITS] == s2_tag);
  assign s2_word = s2_fwd3 ? fwd3_word : word_s2_q;
  assign s2_match = s2_fwd3 ? fwd3_match_s2 : match_s2_q;
  assign s2_dirty = s2_fwd3 ? fwd3_dirty : dirty_s2_q;
  assign s2_busy = s2_fwd3 ? fwd3_busy : busy_s2_q;

endmodule
