// ============================================================================
// ofg_ram_sp_macro.v
// Single-port RAM tiled from ASAP7 fakeram macros
// ============================================================================

module ofg_ram_sp_macro #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 64,
    parameter integer ADDR_W = 6
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  // --------------------------------------------------------------------------
  // Macro shapes
  // --------------------------------------------------------------------------
  localparam integer FLOP_MAX_BITS = 4096;
  localparam integer SHAPES = 5;
  localparam integer HALO_NM = 4000;

  localparam integer SHAPE_64X256 = 0;
  localparam integer SHAPE_256X256 = 1;
  localparam integer SHAPE_128X64 = 2;
  localparam integer SHAPE_2048X39 = 3;
  localparam integer SHAPE_256X32 = 4;

  function integer shape_depth;
    input integer shape;
    begin
      case (shape)
        SHAPE_64X256:  shape_depth = 64;
        SHAPE_256X256: shape_depth = 256;
        SHAPE_128X64:  shape_depth = 128;
        SHAPE_2048X39: shape_depth = 2048;
        SHAPE_256X32:  shape_depth = 256;
        default:       shape_depth = 1;
      endcase
    end
  endfunction

  function integer shape_width;
    input integer shape;
    begin
      case (shape)
        SHAPE_64X256:  shape_width = 256;
        SHAPE_256X256: shape_width = 256;
        SHAPE_128X64:  shape_width = 64;
        SHAPE_2048X39: shape_width = 39;
        SHAPE_256X32:  shape_width = 32;
        default:       shape_width = 1;
      endcase
    end
  endfunction

  // LEF outline plus the placement halo on both sides, in units of 0.01 um^2
  function integer shape_footprint;
    input integer shape;
    integer x_nm;
    integer y_nm;
    begin
      case (shape)
        SHAPE_64X256: begin
          x_nm = 33250;
          y_nm = 46800;
        end
        SHAPE_256X256: begin
          x_nm = 33250;
          y_nm = 84000;
        end
        SHAPE_128X64: begin
          x_nm = 16720;
          y_nm = 21600;
        end
        SHAPE_2048X39: begin
          x_nm = 20330;
          y_nm = 166600;
        end
        SHAPE_256X32: begin
          x_nm = 8360;
          y_nm = 42000;
        end
        default: begin
          x_nm = 0;
          y_nm = 0;
        end
      endcase
      shape_footprint = ((x_nm + HALO_NM) / 100) * ((y_nm + HALO_NM) / 100);
    end
  endfunction

  function integer shape_cost;
    input integer shape;
    input integer width;
    input integer depth;
    integer rows;
    integer columns;
    begin
      rows = (depth + shape_depth(shape) - 1) / shape_depth(shape);
      columns = (width + shape_width(shape) - 1) / shape_width(shape);
      shape_cost = rows * columns * shape_footprint(shape);
    end
  endfunction

  // Smallest placed area wins, the lower shape number on a tie
  function integer best_shape;
    input integer width;
    input integer depth;
    integer shape;
    begin
      best_shape = 0;
      for (shape = 1; shape < SHAPES; shape = shape + 1) begin
        if (shape_cost(shape, width, depth) < shape_cost(best_shape, width, depth)) begin
          best_shape = shape;
        end
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Tiling
  // --------------------------------------------------------------------------
  localparam integer SHAPE = best_shape(WIDTH, DEPTH);
  localparam integer TILE_DEPTH = shape_depth(SHAPE);
  localparam integer TILE_WIDTH = shape_width(SHAPE);
  localparam integer TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam integer ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam integer COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam integer PAD_W = COLUMNS * TILE_WIDTH;
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  generate
    if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_flops

      // small arrays stay in flops
      reg [WIDTH-1:0] mem     [0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr] <= wdata;
          end else begin
            rdata_q <= mem[addr];
          end
        end
      end

      assign rdata = rdata_q;

    end else begin : g_tiles

      wire [      PAD_W-1:0] wdata_pad;
      wire [TILE_ADDR_W-1:0] tile_addr;
      wire [      ROW_W-1:0] row;
      reg  [      ROW_W-1:0] row_q;
      wire [      PAD_W-1:0] row_rdata [0:ROWS-1];

      // operand padding
      assign wdata_pad[WIDTH-1:0] = wdata;
      if (PAD_W > WIDTH) begin : g_wdata_pad
        assign wdata_pad[PAD_W-1:WIDTH] = {(PAD_W - WIDTH) {1'b0}};
      end

      if (ADDR_W >= TILE_ADDR_W) begin : g_addr_full
        assign tile_addr = addr[TILE_ADDR_W-1:0];
      end else begin : g_addr_short
        assign tile_addr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, addr};
      end

      if (ROWS > 1) begin : g_row_sel
        assign row = addr[TILE_ADDR_W+:ROW_W];
      end else begin : g_row_one
        assign row = 1'b0;
      end

      // The row select moves only on a read. The tiles promise no output after
      // an idle or write cycle, so rdata is valid only in the cycle after a read.
      always @(posedge clk) begin
        if (en && !we) begin
          row_q <= row;
        end
      end

      // tile array
      genvar r;
      genvar c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_ID = r;
        wire ce = en && (row == ROW_ID);

        for (c = 0; c < COLUMNS; c = c + 1) begin : g_column
          wire [TILE_WIDTH-1:0] tile_wdata = wdata_pad[c*TILE_WIDTH+:TILE_WIDTH];
          wire [TILE_WIDTH-1:0] tile_rdata;

          assign row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

          if (SHAPE == SHAPE_64X256) begin : g_64x256
            fakeram7_64x256 u_ram (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (SHAPE == SHAPE_256X256) begin : g_256x256
            fakeram7_256x256 u_ram (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (SHAPE == SHAPE_128X64) begin : g_128x64
            fakeram7_128x64 u_ram (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else if (SHAPE == SHAPE_2048X39) begin : g_2048x39
            fakeram7_2048x39 u_ram (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end else begin : g_256x32
            fakeram7_256x32 u_ram (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
        end
      end

      // read mux
      // padding bits of the last column are never read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PAD_W-1:0] rdata_pad = row_rdata[row_q];
      /* verilator lint_on UNUSEDSIGNAL */
      assign rdata = rdata_pad[WIDTH-1:0];

    end
  endgenerate

endmodule
