// ============================================================================
// ofg_ram_1r1w.v
// RAM wrapper with one read and one write port
// ============================================================================

module ofg_ram_1r1w #(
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

`ifdef OFG_SYN_MACROS
  ofg_ram_1r1w_macro #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_macro (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );
`else
  reg [WIDTH-1:0] mem       [0:DEPTH-1];
  reg [WIDTH-1:0] rd_data_q;

  // A read of the address being written returns the old word. Callers that
  // need the new word forward it themselves. Read data is valid only in the
  // cycle after rd_en, because the macros promise nothing after an idle cycle.
  always @(posedge clk) begin
    if (rd_en) begin
      rd_data_q <= mem[rd_addr];
    end
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
  end

  assign rd_data = rd_data_q;
`endif

endmodule
