// ============================================================================
// fakeram7_256x32.v
// Simulation-only model of the ASAP7 fakeram7_256x32 macro
// ============================================================================

module fakeram7_256x32 (
    input  wire [31:0] wd_in,
    input  wire [ 7:0] addr_in,
    input  wire        we_in,
    input  wire        ce_in,
    input  wire        clk,
    output reg  [31:0] rd_out
);

  reg [31:0] mem   [0:255];
  reg [31:0] read_q;

  // No output is promised after an idle or write cycle, so the model
  // drives X there, or under two-state Verilator the inverse of the last word
  // read, to make any use of a stale word fail.
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end

    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
      read_q <= mem[addr_in];
    end else begin
`ifdef VERILATOR
      rd_out <= ~read_q;
`else
      rd_out <= {32{1'bx}};
`endif
    end
  end

endmodule
