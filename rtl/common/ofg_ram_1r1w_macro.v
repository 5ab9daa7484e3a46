// ============================================================================
// ofg_ram_1r1w_macro.v
// One-read one-write RAM tiled from ASAP7 fakeregfile macros
// ============================================================================

module ofg_ram_1r1w_macro #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 64,
    parameter integer ADDR_W = 6
) (
    input  wire              clk,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data
);

  // --------------------------------------------------------------------------
  // Tiling
  // --------------------------------------------------------------------------
  localparam integer FLOP_MAX_BITS = 4096;
  localparam integer TILE_DEPTH = 128;
  localparam integer TILE_WIDTH = 64;
  localparam integer TILE_ADDR_W = 7;
  localparam integer ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam integer COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam integer PAD_W = COLUMNS * TILE_WIDTH;
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  generate
    if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_flops

      // small arrays stay in flops
      reg [WIDTH-1:0] mem       [0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_q;

      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_q <= mem[rd_addr];
        end
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
      end

      assign rd_data = rd_data_q;

    end else begin : g_tiles

      wire [      PAD_W-1:0] wr_data_pad;
      wire [TILE_ADDR_W-1:0] rd_tile_addr;
      wire [TILE_ADDR_W-1:0] wr_tile_addr;
      wire [      ROW_W-1:0] rd_row;
      wire [      ROW_W-1:0] wr_row;
      reg  [      ROW_W-1:0] rd_row_q;
      wire [      PAD_W-1:0] row_rd_data  [0:ROWS-1];

      // operand padding
      assign wr_data_pad[WIDTH-1:0] = wr_data;
      if (PAD_W > WIDTH) begin : g_wr_data_pad
        assign wr_data_pad[PAD_W-1:WIDTH] = {(PAD_W - WIDTH) {1'b0}};
      end

      if (ADDR_W >= TILE_ADDR_W) begin : g_addr_full
        assign rd_tile_addr = rd_addr[TILE_ADDR_W-1:0];
        assign wr_tile_addr = wr_addr[TILE_ADDR_W-1:0];
      end else begin : g_addr_short
        assign rd_tile_addr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
        assign wr_tile_addr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
      end

      if (ROWS > 1) begin : g_row_sel
        assign rd_row = rd_addr[TILE_ADDR_W+:ROW_W];
        assign wr_row = wr_addr[TILE_ADDR_W+:ROW_W];
      end else begin : g_row_one
        assign rd_row = 1'b0;
        assign wr_row = 1'b0;
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rd_row_q <= rd_row;
        end
      end

      // tile array
      genvar r;
      genvar c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_ID = r;
        wire ren = rd_en && (rd_row == ROW_ID);
        wire wen = wr_en && (wr_row == ROW_ID);

        for (c = 0; c < COLUMNS; c = c + 1) begin : g_column
          wire [TILE_WIDTH-1:0] tile_rd_data;

          assign row_rd_data[r][c*TILE_WIDTH+:TILE_WIDTH] = tile_rd_data;

          // Every mask bit is tied high because the wrappers write whole words.
          fakeregfile_128x64 u_ram (
              .rclk     (clk),
              .ren_in   (ren),
              .raddr_in (rd_tile_addr),
              .rdata_out(tile_rd_data),
              .wclk     (clk),
              .wen_in   (wen),
              .waddr_in (wr_tile_addr),
              .wdata_in (wr_data_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end
      end

      // read mux
      // padding bits of the last column are never read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PAD_W-1:0] rd_data_pad = row_rd_data[rd_row_q];
      /* verilator lint_on UNUSEDSIGNAL */
      assign rd_data = rd_data_pad[WIDTH-1:0];

    end
  endgenerate

endmodule
