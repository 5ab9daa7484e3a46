// ============================================================================
// ofg_msg_quant.v
// Quantizer for one landing slot
// ============================================================================

module ofg_msg_quant (
    clk,
    pw_we,
    pw_bank,
    pw_feat,
    pw_data,
    read,
    bank,
    feat,
    raw,
    is_const,
    arg,
    value
);

  `include "ofg_params.vh"
  `include "ofg_msg_layout.vh"


  input wire clk;

  // profile writes
  input wire pw_we;
  input wire pw_bank;
  input wire [OFG_FEAT_ID_W-1:0] pw_feat;
  input wire [QUANT_W-1:0] pw_data;

  // field select cycle
  input wire read;
  input wire bank;
  input wire [OFG_FEAT_ID_W-1:0] feat;
  input wire [OFG_RAW_W-1:0] raw;
  input wire is_const;
  input wire [OFG_FEAT_W-1:0] arg;

  // landing cycle
  output wire [OFG_FEAT_W-1:0] value;

  // ==========================================================================
  // Quantizer table
  // ==========================================================================
  wire [QUANT_W-1:0] quant;

  ofg_ram_1r1w #(
      .WIDTH (QUANT_W),
      .DEPTH (2 * OFG_FEATS),
      .ADDR_W(OFG_FEAT_ID_W + 1)
  ) u_table (
      .clk    (clk),
      .rd_en  (read),
      .rd_addr({bank, feat}),
      .rd_data(quant),
      .wr_en  (pw_we),
      .wr_addr({pw_bank, pw_feat}),
      .wr_data(pw_data)
  );

  // ==========================================================================
  // Offset subtract
  // ==========================================================================
  reg [ OFG_RAW_W-1:0] raw_s2;
  reg                  const_s2;
  reg [OFG_FEAT_W-1:0] arg_s2;

  always @(posedge clk) begin
    raw_s2   <= raw;
    const_s2 <= is_const;
    arg_s2   <= arg;
  end

  wire [OFG_RAW_W:0] diff = {raw_s2[OFG_RAW_W-1], raw_s2} -
                            {quant[OFG_RAW_W-1], quant[OFG_RAW_W-1:0]};

  // ==========================================================================
  // Shift and saturate
  // ==========================================================================
  reg [OFG_RAW_W:0] diff_s3;
  reg [OFG_QSHIFT_W-1:0] shift_s3;
  reg const_s3;
  reg [OFG_FEAT_W-1:0] arg_s3;

  always @(posedge clk) begin
    diff_s3  <= diff;
    shift_s3 <= quant[OFG_RAW_W+:OFG_QSHIFT_W];
    const_s3 <= const_s2;
    arg_s3   <= arg_s2;
  end

  wire signed [OFG_RAW_W:0] shifted = $signed(diff_s3) >>> shift_s3;
  wire [OFG_RAW_W-OFG_FEAT_W+1:0] upper = shifted[OFG_RAW_W:OFG_FEAT_W-1];
  wire fits = (&upper) || !(|upper);
  wire [OFG_FEAT_W-1:0]     saturated = fits ? shifted[OFG_FEAT_W-1:0] :
                                        shifted[OFG_RAW_W] ? 16'h8000 : 16'h7FFF;

  assign value = const_s3 ? arg_s3 : saturated;

endmodule
