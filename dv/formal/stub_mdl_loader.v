// ============================================================================
// stub_mdl_loader.v
// Loader stand-in finishing at any time with any result
// ============================================================================

module ofg_mdl_loader (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         start,
    input  wire         bank,
    input  wire [ 31:0] crc_expected,
    input  wire         reader_busy,
    input  wire [  1:0] reader_error,
    output wire         done,
    output wire [  7:0] result,
    input  wire         beat_valid,
    output wire         beat_ready,
    input  wire [127:0] beat_data,
    output wire         pw_valid,
    output wire [  2:0] pw_table,
    output wire         pw_bank,
    output wire [ 11:0] pw_addr,
    output wire [127:0] pw_data,
    input  wire         msg_pw_ready,
    input  wire         ist_pw_ready,
    input  wire         fsb_pw_ready,
    input  wire         cmp_pw_ready,
    input  wire         acc_pw_ready,
    output wire [  1:0] hdr_shape,
    output wire         hdr_early,
    output wire [ 23:0] hdr_buy,
    output wire [ 23:0] hdr_sell,
    output wire [  3:0] hdr_ewma_k,
    output wire [ 23:0] leaf_lsum,
    output wire [ 23:0] leaf_usum
);

  // Undriven wires are free in every cycle of the proof.
  wire finish;
  wire [7:0] any_result;
  wire [106:0] any_header;

  reg busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (start) begin
      busy_q <= 1'b1;
    end else if (done) begin
      busy_q <= 1'b0;
    end
  end

  assign done = busy_q && finish;
  assign result = any_result;
  assign beat_ready = 1'b0;
  assign pw_valid = 1'b0;
  assign pw_table = 3'd0;
  assign pw_bank = 1'b0;
  assign pw_addr = 12'd0;
  assign pw_data = 128'd0;
  assign {hdr_shape, hdr_early, hdr_buy, hdr_sell, hdr_ewma_k, leaf_lsum, leaf_usum} = any_header;

endmodule
