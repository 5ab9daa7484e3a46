// ============================================================================
// ofg_rst_sync.v
// Reset synchronizer, asynchronous assert
// ============================================================================

module ofg_rst_sync #(
    parameter integer STAGES = 2
) (
    input  wire clk,
    input  wire rst_in_n,
    output wire rst_out_n
);

  // The last stage is the asynchronous reset of the whole block and is also
  // shifted synchronously, which is the purpose of this cell.
  /* verilator lint_off SYNCASYNCNET */
  reg [STAGES-1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  always @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      sync_q <= {STAGES{1'b0}};
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_out_n = sync_q[STAGES-1];

endmodule
