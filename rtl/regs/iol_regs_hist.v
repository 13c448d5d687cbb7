// Latency histograms

module iol_regs_hist (
    clk,
    rst_n,
    hst_lat_valid,
    hst_lat_path,
    hst_lat_cycles,
    sch_lat_valid,
    sch_lat_cycles,
    hist_freeze,
    hist_snapshot,
    hist_rd_addr,
    hist_rd_hit,
    hist_rd_data
);

  `include "iol_regmap.vh"

  localparam PATH_BINS = HIST_PATHS * HIST_BINS;
  localparam LOW_BITS = 4;
  localparam TOP_BIT = LOW_BITS + HIST_BINS - 3;

  input clk;
  input rst_n;

  input hst_lat_valid;
  input [HIST_PATH_W-1:0] hst_lat_path;
  input [HIST_LAT_W-1:0] hst_lat_cycles;
  input sch_lat_valid;
  input [HIST_LAT_W-1:0] sch_lat_cycles;

  input hist_freeze;
  input hist_snapshot;

  input [REG_ADDR_W-1:0] hist_rd_addr;
  output hist_rd_hit;
  output [31:0] hist_rd_data;

  integer path;
  integer bit_index;
  genvar slot;

  // Split the host stream by path
  reg [HIST_PATHS-1:0] event_valid;
  reg [HIST_LAT_W-1:0] event_cycles[0:HIST_PATHS-1];

  always @(*) begin
    for (path = 0; path < HIST_PATHS; path = path + 1) begin
      event_valid[path]  = 1'b0;
      event_cycles[path] = hst_lat_cycles;
    end
    event_valid[LAT_READ_HIT] = hst_lat_valid && (hst_lat_path == LAT_READ_HIT);
    event_valid[LAT_READ_MISS] = hst_lat_valid && (hst_lat_path == LAT_READ_MISS);
    event_valid[LAT_WRITE] = hst_lat_valid && (hst_lat_path == LAT_WRITE);
    event_valid[LAT_NAND_READ] = sch_lat_valid;
    event_cycles[LAT_NAND_READ] = sch_lat_cycles;
  end

  // Stage 1: register the events
  reg [HIST_PATHS-1:0] in_valid_s1;
  reg [HIST_LAT_W-1:0] in_cycles_s1[0:HIST_PATHS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_s1 <= {HIST_PATHS{1'b0}};
    end else begin
      in_valid_s1 <= hist_freeze ? {HIST_PATHS{1'b0}} : event_valid;
    end
  end

  always @(posedge clk) begin
    for (path = 0; path < HIST_PATHS; path = path + 1) begin
      in_cycles_s1[path] <= event_cycles[path];
    end
  end

  // Find each bin from the leading one
  reg [HIST_BINS-1:0] bin_hot[0:HIST_PATHS-1];

  always @(*) begin
    for (path = 0; path < HIST_PATHS; path = path + 1) begin
      bin_hot[path] = {{(HIST_BINS - 1) {1'b0}}, 1'b1};
      for (bit_index = LOW_BITS; bit_index <= TOP_BIT; bit_index = bit_index + 1) begin
        if (in_cycles_s1[path][bit_index]) begin
          bin_hot[path] = {HIST_BINS{1'b0}};
          bin_hot[path][bit_index-LOW_BITS+1] = 1'b1;
        end
      end
      if (|in_cycles_s1[path][HIST_LAT_W-1:TOP_BIT+1]) begin
        bin_hot[path] = {1'b1, {(HIST_BINS - 1) {1'b0}}};
      end
    end
  end

  // Stage 2: one-hot bin per path
  reg [ PATH_BINS-1:0] bump_s2;
  reg [HIST_PATHS-1:0] max_valid_s2;
  reg [HIST_LAT_W-1:0] max_cycles_s2[0:HIST_PATHS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bump_s2 <= {PATH_BINS{1'b0}};
      max_valid_s2 <= {HIST_PATHS{1'b0}};
    end else begin
      for (path = 0; path < HIST_PATHS; path = path + 1) begin
        bump_s2[path*HIST_BINS+:HIST_BINS] <= in_valid_s1[path] ? bin_hot[path] : {HIST_BINS{1'b0}};
        max_valid_s2[path] <= in_valid_s1[path];
      end
    end
  end

  always @(posedge clk) begin
    for (path = 0; path < HIST_PATHS; path = path + 1) begin
      max_cycles_s2[path] <= in_cycles_s1[path];
    end
  end

  // Live and snapshot bins
  wire [HIST_COUNT_W-1:0] snap_bin[0:PATH_BINS-1];

  generate
    for (slot = 0; slot < PATH_BINS; slot = slot + 1) begin : g_bin
      reg [HIST_COUNT_W-1:0] live_q;
      reg [HIST_COUNT_W-1:0] snap_q;
      wire saturated = &live_q;
      wire [HIST_COUNT_W-1:0] bumped = saturated ? live_q : live_q + 1'b1;
      wire [HIST_COUNT_W-1:0] fresh = {{(HIST_COUNT_W - 1) {1'b0}}, bump_s2[slot]};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          live_q <= {HIST_COUNT_W{1'b0}};
          snap_q <= {HIST_COUNT_W{1'b0}};
        end else if (hist_snapshot) begin
          live_q <= fresh;
          snap_q <= live_q;
        end else if (bump_s2[slot]) begin
          live_q <= bumped;
        end
      end

      assign snap_bin[slot] = snap_q;
    end
  endgenerate

  // Live and snapshot maxima
  wire [HIST_LAT_W-1:0] snap_max[0:HIST_PATHS-1];

  generate
    for (slot = 0; slot < HIST_PATHS; slot = slot + 1) begin : g_max
      reg  [HIST_LAT_W-1:0] live_q;
      reg  [HIST_LAT_W-1:0] snap_q;
      wire [HIST_LAT_W-1:0] seen = max_valid_s2[slot] ? max_cycles_s2[slot] : {HIST_LAT_W{1'b0}};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          live_q <= {HIST_LAT_W{1'b0}};
          snap_q <= {HIST_LAT_W{1'b0}};
        end else if (hist_snapshot) begin
          live_q <= seen;
          snap_q <= live_q;
        end else if (seen > live_q) begin
          live_q <= seen;
        end
      end

      assign snap_max[slot] = snap_q;
    end
  endgenerate

  // Decode the read window
  localparam BIN_SPAN = 4 * PATH_BINS;
  localparam MAX_SPAN = 4 * HIST_PATHS;

  wire [REG_ADDR_W-1:0] bin_offset = hist_rd_addr - REG_HIST_BASE;
  wire [REG_ADDR_W-1:0] max_offset = hist_rd_addr - REG_HIST_MAX;
  wire bin_hit = (hist_rd_addr >= REG_HIST_BASE) && (bin_offset < BIN_SPAN);
  wire max_hit = (hist_rd_addr >= REG_HIST_MAX) && (max_offset < MAX_SPAN);
  wire [HIST_PATH_W+HIST_BIN_W-1:0] bin_index = bin_offset[2+:HIST_PATH_W+HIST_BIN_W];
  wire [HIST_PATH_W-1:0] max_index = max_offset[2+:HIST_PATH_W];

  assign hist_rd_hit = bin_hit || max_hit;
  assign hist_rd_data = bin_hit ? snap_bin[bin_index] :
      max_hit ? {{(32 - HIST_LAT_W) {1'b0}}, snap_max[max_index]} : 32'd0;

endmodule
