// ============================================================================
// ofg_msg_field.v
// Field byte select, byte order and extension
// ============================================================================

module ofg_msg_field (
    window,
    last_index,
    width_code,
    little_endian,
    sign,
    value
);

  input wire [191:0] window;
  input wire [4:0] last_index;
  input wire [2:0] width_code;
  input wire little_endian;
  input wire sign;
  output reg [63:0] value;

  // Window index of value byte k, counted from the least significant byte.
  // The width code is the field width minus one.
  wire    [  3:0] width = {1'b0, width_code} + 4'd1;
  wire    [  4:0] first_index = last_index - {1'b0, width} + 5'd1;
  wire    [255:0] padded = {64'd0, window};
  reg     [  4:0] index;
  reg             top;
  integer         k;

  always @(*) begin
    value = 64'd0;
    top   = 1'b0;
    for (k = 0; k < 8; k = k + 1) begin
      index = little_endian ? first_index + k[4:0] : last_index - k[4:0];
      value[8*k+:8] = padded[{index, 3'd0}+:8];
      if (k[2:0] == width_code) begin
        top = value[8*k+7];
      end
    end
    for (k = 1; k < 8; k = k + 1) begin
      if (k[2:0] > width_code) begin
        value[8*k+:8] = {8{sign && top}};
      end
    end
  end

endmodule
