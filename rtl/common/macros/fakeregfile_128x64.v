// ============================================================================
// fakeregfile_128x64.v
// Simulation-only model of the ASAP7 fakeregfile_128x64 macro
// ============================================================================

module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output reg  [63:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  reg     [63:0] mem       [0:127];
  reg     [63:0] read_q;
  integer        bit_index;

  // No output is promised after a cycle without a read, so the model drives
  // X there, or under two-state Verilator the inverse of the last word read,
  // to make any use of a stale word fail.
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
      read_q    <= mem[raddr_in];
    end else begin
`ifdef VERILATOR
      rdata_out <= ~read_q;
`else
      rdata_out <= {64{1'bx}};
`endif
    end
  end

  // A mask bit of 1 writes its data bit. With both clocks on one net, a read
  // of the word being written returns the old word.
  always @(posedge wclk) begin
    if (wen_in) begin
      for (bit_index = 0; bit_index < 64; bit_index = bit_index + 1) begin
        if (wmask_in[bit_index]) begin
          mem[waddr_in][bit_index] <= wdata_in[bit_index];
        end
      end
    end
  end

endmodule
