// ============================================================================
// ofg_ram_sp_rom.v
// Read-only stand-in for the single-port RAM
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

  // The proof script connects contents to the words the harness chose, which
  // stands for a completed load. Writes are ignored.
  wire [WIDTH*DEPTH-1:0] contents;
  reg  [      WIDTH-1:0] rdata_q;

  always @(posedge clk) begin
    if (en && !we) begin
      rdata_q <= contents[addr*WIDTH+:WIDTH];
    end
  end

  assign rdata = rdata_q;

endmodule
