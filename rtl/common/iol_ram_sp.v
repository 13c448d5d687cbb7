// One-port RAM wrapper

module iol_ram_sp #(
    parameter DEPTH = 256,
    parameter WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  localparam ADDR_WIDTH = $clog2(DEPTH);
  localparam FLOP_MAX_BITS = 4096;

  // Macro kinds
  localparam KIND_2048X39 = 0;
  localparam KIND_256X256 = 1;
  localparam KIND_64X256 = 2;
  localparam KIND_256X128 = 3;
  localparam KIND_256X64 = 4;
  localparam KIND_128X64 = 5;
  localparam KIND_256X32 = 6;
  localparam KIND_256X34 = 7;
  localparam NUM_KINDS = 8;

  function integer macro_depth;
    input integer kind;
    begin
      case (kind)
        KIND_2048X39: macro_depth = 2048;
        KIND_64X256:  macro_depth = 64;
        KIND_128X64:  macro_depth = 128;
        default:      macro_depth = 256;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer kind;
    begin
      case (kind)
        KIND_2048X39: macro_width = 39;
        KIND_256X256: macro_width = 256;
        KIND_64X256:  macro_width = 256;
        KIND_256X128: macro_width = 128;
        KIND_256X64:  macro_width = 64;
        KIND_128X64:  macro_width = 64;
        KIND_256X34:  macro_width = 34;
        default:      macro_width = 32;
      endcase
    end
  endfunction

  // Macro area in square microns, from the PDK's Liberty files
  function integer macro_area;
    input integer kind;
    begin
      case (kind)
        KIND_2048X39: macro_area = 3354;
        KIND_256X256: macro_area = 2752;
        KIND_64X256:  macro_area = 1517;
        KIND_256X128: macro_area = 1376;
        KIND_256X64:  macro_area = 688;
        KIND_256X34:  macro_area = 365;
        default:      macro_area = 344;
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

  generate
    if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flop
      reg [WIDTH-1:0] storage [0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            storage[addr] <= wdata;
          end else begin
            rdata_q <= storage[addr];
          end
        end
      end

      assign rdata = rdata_q;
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

      wire [ FULL_ADDR_WIDTH-1:0] full_addr;
      wire [       ROW_WIDTH-1:0] wide_wdata;
      wire [  ROWS*ROW_WIDTH-1:0] tile_rdata;
      wire [       ROW_WIDTH-1:0] row_rdata;
      wire [MACRO_ADDR_WIDTH-1:0] macro_addr = full_addr[MACRO_ADDR_WIDTH-1:0];
      wire [   ROW_SEL_WIDTH-1:0] row;
      wire                        read = en && !we;
      reg                         read_q;
      reg  [           WIDTH-1:0] hold_q;

      // Pad address and data to the tiling
      if (FULL_ADDR_WIDTH > ADDR_WIDTH) begin : g_addr_pad
        assign full_addr = {{(FULL_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, addr};
      end else begin : g_addr_fit
        assign full_addr = addr;
      end

      if (ROW_WIDTH > WIDTH) begin : g_data_pad
        assign wide_wdata = {{(ROW_WIDTH - WIDTH) {1'b0}}, wdata};
      end else begin : g_data_fit
        assign wide_wdata = wdata;
      end

      // Select the row read last
      if (ROWS > 1) begin : g_rows
        reg [ROW_BITS-1:0] row_q;

        assign row = full_addr[FULL_ADDR_WIDTH-1:MACRO_ADDR_WIDTH];

        always @(posedge clk) begin
          if (read) begin
            row_q <= row;
          end
        end

        assign row_rdata = tile_rdata[row_q*ROW_WIDTH+:ROW_WIDTH];
      end else begin : g_one_row
        assign row = 1'b0;
        assign row_rdata = tile_rdata;
      end

      // Tile the macros
      genvar row_index;
      genvar col_index;
      for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row
        localparam [ROW_SEL_WIDTH-1:0] ROW_ID = row_index;
        wire row_ce = en && (row == ROW_ID);

        for (col_index = 0; col_index < COLS; col_index = col_index + 1) begin : g_col
          localparam TILE_LSB = row_index * ROW_WIDTH + col_index * MACRO_WIDTH;
          wire [MACRO_WIDTH-1:0] tile_wdata = wide_wdata[col_index*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] tile_out;

          assign tile_rdata[TILE_LSB+:MACRO_WIDTH] = tile_out;

          case (KIND)
            KIND_2048X39: begin : g_tile
              fakeram7_2048x39 u_macro (
                  .clk    (clk),
                  .ce_in  (row_ce),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_out)
              );
            end
            KIND_256X256: begin : g_tile
              fakeram7_256x256 u_macro (
                  .clk    (clk),
                  .ce_in  (row_ce),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_out)
              );
            end
            KIND_64X256: begin : g_tile
              fakeram7_64x256 u_macro (
                  .clk    (clk),
                  .ce_in  (row_ce),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_out)
              );
            end
            KIND_256X128: begin : g_tile
              fakeram_256x128 u_macro (
                  .clk    (clk),
                  .ce_in  (row_ce),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_out)
              );
            end
            KIND_256X64: begin : g_tile
              fakeram_256x64 u_macro (
                  .clk    (clk),
                  .ce_in  (row_ce),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_out)
              );
            end
            KIND_128X64: begin : g_tile
              fakeram7_128x64 u_macro (
                  .clk    (clk),
                  .ce_in  (row_ce),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_out)
              );
            end
            KIND_256X34: begin : g_tile
              fakeram7_256x34 u_macro (
                  .clk    (clk),
                  .ce_in  (row_ce),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_out)
              );
            end
            KIND_256X32: begin : g_tile
              fakeram7_256x32 u_macro (
                  .clk    (clk),
                  .ce_in  (row_ce),
                  .we_in  (we),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_out)
              );
            end
          endcase
        end
      end

      // Hold the last read data
      // The macro output is undefined after a write or an idle cycle, so the wrapper keeps its own copy.
      always @(posedge clk) begin
        read_q <= read;
        hold_q <= rdata;
      end

      assign rdata = read_q ? row_rdata[WIDTH-1:0] : hold_q;
    end
  endgenerate

endmodule
