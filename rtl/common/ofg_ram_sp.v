// ============================================================================
// ofg_ram_sp.v
// Single-port RAM wrapper, one access per cycle
// ============================================================================

module ofg_ram_sp #(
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

`ifdef OFG_SYN_MACROS
  ofg_ram_sp_macro #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_macro (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );
`else
  reg [WIDTH-1:0] mem   [0:DEPTH-1];
  reg [WIDTH-1:0] rdata_q;

  // Read data is valid only in the cycle after a read. The array here holds
  // it longer, but the macros promise nothing after an idle or write cycle,
  // so a caller that needs the word later must capture it.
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
`endif

endmodule
