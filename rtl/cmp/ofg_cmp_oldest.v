// ============================================================================
// ofg_cmp_oldest.v
// Two oldest contexts of a pending set
// ============================================================================

module ofg_cmp_oldest (
    pending,
    older,
    first,
    second,
    first_code,
    second_code
);

  parameter integer CTX = 8;
  parameter integer CTX_W = 3;

  input wire [CTX-1:0] pending;
  // older[a*CTX+b] is set when context a was allocated before context b
  input wire [CTX*CTX-1:0] older;
  output wire [CTX-1:0] first;
  output wire [CTX-1:0] second;
  output reg [CTX_W-1:0] first_code;
  output reg [CTX_W-1:0] second_code;

  genvar gc;
  genvar go;

  // ==========================================================================
  // Age order
  // ==========================================================================
  generate
    for (gc = 0; gc < CTX; gc = gc + 1) begin : g_ctx
      wire [CTX-1:0] elder;

      for (go = 0; go < CTX; go = go + 1) begin : g_other
        assign elder[go] = older[go*CTX+gc];
      end

      assign first[gc]  = pending[gc] & ~|(pending & elder);
      assign second[gc] = pending[gc] & ~first[gc] & ~|(pending & ~first & elder);
    end
  endgenerate

  // ==========================================================================
  // Context codes
  // ==========================================================================
  always @(*) begin : b_codes
    integer c;

    first_code  = {CTX_W{1'b0}};
    second_code = {CTX_W{1'b0}};
    for (c = 0; c < CTX; c = c + 1) begin
      if (first[c]) begin
        first_code = first_code | c[CTX_W-1:0];
      end
      if (second[c]) begin
        second_code = second_code | c[CTX_W-1:0];
      end
    end
  end

endmodule
