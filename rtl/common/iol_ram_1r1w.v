// Two-port RAM wrapper, one read and one write

module iol_ram_1r1w #(
    parameter DEPTH = 256,
    parameter WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data
);

  localparam ADDR_WIDTH = $clog2(DEPTH);
  localparam FLOP_MAX_BITS = 4096;

  // Macro kinds
  // The 128-word register file is left out. Its abstract puts the power straps 24 nm from the
  // signal pins, and the router leaves spacing violations at nearly every pin it reaches.
  localparam KIND_64X64 = 0;
  localparam KIND_32X46 = 1;
  localparam NUM_KINDS = 2;

  function integer macro_depth;
    input integer kind;
    begin
      case (kind)
        KIND_64X64: macro_depth = 64;
        default:    macro_depth = 32;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer kind;
    begin
      case (kind)
        KIND_32X46: macro_width = 46;
        default:    macro_width = 64;
      endcase
    end
  endfunction

  // Macro area in square microns, from the PDK's Liberty files
  function integer macro_area;
    input integer kind;
    begin
      case (kind)
        KIND_64X64: macro_area = 229;
        default:    macro_area = 82;
      endcase
    end
  endfunction

  // Pick the kind whose tiling has the least macro area
  function integer best_kind;
    input integer depth;
    input integer width;
    integer kind;
    integer tiles;
    integer cost;
    integer best_cost;
    begin
      best_kind = 0;
      best_cost = 0;
      for (kind = 0; kind < NUM_KINDS; kind = kind + 1) begin
        tiles = ((depth + macro_depth(kind) - 1) / macro_depth(kind)) *
            ((width + macro_width(kind) - 1) / macro_width(kind));
        cost = tiles * macro_area(kind);
        if (kind == 0 || cost < best_cost) begin
          best_kind = kind;
          best_cost = cost;
        end
      end
    end
  endfunction

  // A read of the address written in the same cycle returns the old word, so users bypass.
  generate
    if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flop
      reg [WIDTH-1:0] storage[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_q;

      always @(posedge clk) begin
        if (wr_en) begin
          storage[wr_addr] <= wr_data;
        end
        if (rd_en) begin
          rd_data_q <= storage[rd_addr];
        end
      end

      assign rd_data = rd_data_q;
    end else begin : g_macro
      localparam KIND = best_kind(DEPTH, WIDTH);
      localparam MACRO_DEPTH = macro_depth(KIND);
      localparam MACRO_WIDTH = macro_width(KIND);
      localparam MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
      localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam ROW_BITS = $clog2(ROWS);
      localparam FULL_ADDR_WIDTH = MACRO_ADDR_WIDTH + ROW_BITS;
      localparam ROW_WIDTH = COLS * MACRO_WIDTH;
      localparam ROW_SEL_WIDTH = (ROWS > 1) ? ROW_BITS : 1;

      wire [ FULL_ADDR_WIDTH-1:0] full_rd_addr;
      wire [ FULL_ADDR_WIDTH-1:0] full_wr_addr;
      wire [       ROW_WIDTH-1:0] wide_wr_data;
      wire [  ROWS*ROW_WIDTH-1:0] tile_rd_data;
      wire [       ROW_WIDTH-1:0] row_rd_data;
      wire [MACRO_ADDR_WIDTH-1:0] macro_rd_addr = full_rd_addr[MACRO_ADDR_WIDTH-1:0];
      wire [MACRO_ADDR_WIDTH-1:0] macro_wr_addr = full_wr_addr[MACRO_ADDR_WIDTH-1:0];
      wire [     MACRO_WIDTH-1:0] all_ones = {MACRO_WIDTH{1'b1}};
      wire [   ROW_SEL_WIDTH-1:0] rd_row;
      wire [   ROW_SEL_WIDTH-1:0] wr_row;
      reg                         read_q;
      reg  [           WIDTH-1:0] hold_q;

      // Pad addresses and data to the tiling
      if (FULL_ADDR_WIDTH > ADDR_WIDTH) begin : g_addr_pad
        assign full_rd_addr = {{(FULL_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, rd_addr};
        assign full_wr_addr = {{(FULL_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, wr_addr};
      end else begin : g_addr_fit
        assign full_rd_addr = rd_addr;
        assign full_wr_addr = wr_addr;
      end

      if (ROW_WIDTH > WIDTH) begin : g_data_pad
        assign wide_wr_data = {{(ROW_WIDTH - WIDTH) {1'b0}}, wr_data};
      end else begin : g_data_fit
        assign wide_wr_data = wr_data;
      end

      // Select the row read last
      if (ROWS > 1) begin : g_rows
        reg [ROW_BITS-1:0] rd_row_q;

        assign rd_row = full_rd_addr[FULL_ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
        assign wr_row = full_wr_addr[FULL_ADDR_WIDTH-1:MACRO_ADDR_WIDTH];

        always @(posedge clk) begin
          if (rd_en) begin
            rd_row_q <= rd_row;
          end
        end

        assign row_rd_data = tile_rd_data[rd_row_q*ROW_WIDTH+:ROW_WIDTH];
      end else begin : g_one_row
        assign rd_row = 1'b0;
        assign wr_row = 1'b0;
        assign row_rd_data = tile_rd_data;
      end

      // Tile the macros
      genvar row_index;
      genvar col_index;
      for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row
        localparam [ROW_SEL_WIDTH-1:0] ROW_ID = row_index;
        wire row_ren = rd_en && (rd_row == ROW_ID);
        wire row_wen = wr_en && (wr_row == ROW_ID);

        for (col_index = 0; col_index < COLS; col_index = col_index + 1) begin : g_col
          localparam TILE_LSB = row_index * ROW_WIDTH + col_index * MACRO_WIDTH;
          wire [MACRO_WIDTH-1:0] tile_wr_data = wide_wr_data[col_index*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] tile_out;

          assign tile_rd_data[TILE_LSB+:MACRO_WIDTH] = tile_out;

          case (KIND)
            KIND_64X64: begin : g_tile
              fakeregfile_64x64 u_macro (
                  .rclk     (clk),
                  .wclk     (clk),
                  .ren_in   (row_ren),
                  .wen_in   (row_wen),
                  .raddr_in (macro_rd_addr),
                  .waddr_in (macro_wr_addr),
                  .wdata_in (tile_wr_data),
                  .wmask_in (all_ones),
                  .rdata_out(tile_out)
              );
            end
            KIND_32X46: begin : g_tile
              fakeregfile_32x46 u_macro (
                  .rclk     (clk),
                  .wclk     (clk),
                  .ren_in   (row_ren),
                  .wen_in   (row_wen),
                  .raddr_in (macro_rd_addr),
                  .waddr_in (macro_wr_addr),
                  .wdata_in (tile_wr_data),
                  .wmask_in (all_ones),
                  .rdata_out(tile_out)
              );
            end
          endcase
        end
      end

      // Hold the last read data
      // The wrapper keeps its own copy, because the PDK states no output behavior between reads.
      always @(posedge clk) begin
        read_q <= rd_en;
        hold_q <= rd_data;
      end

      assign rd_data = read_q ? row_rd_data[WIDTH-1:0] : hold_q;
    end
  endgenerate

endmodule
