// ============================================================================
// fakeram7_64x256.v
// Simulation model of the ASAP7 fakeram7_64x256 macro
// ============================================================================

module fakeram7_64x256 (
    input  wire [255:0] wd_in,
    input  wire [  5:0] addr_in,
    input  wire         we_in,
    input  wire         ce_in,
    input  wire         clk,
    output reg  [255:0] rd_out
);

  reg [255:0] mem[0:63];

  // The output is taken to hold until the next read, write cycles included.
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
