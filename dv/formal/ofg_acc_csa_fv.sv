// ============================================================================
// ofg_acc_csa_fv.sv
// Carry-save tree proved against a plain sum
// ============================================================================

module ofg_acc_csa_fv #(
    parameter integer N = 4,
    parameter integer W = 19
) (
    input wire [N*W-1:0] operands
);

  wire [W-1:0] sum;
  wire [W-1:0] carry;

  ofg_acc_csa #(
      .N(N),
      .W(W)
  ) u_csa (
      .operands(operands),
      .sum     (sum),
      .carry   (carry)
  );

  localparam integer WIDE_W = W + $clog2(N);
  localparam [WIDE_W-1:0] LIMIT = 1 << W;

  reg [W-1:0] total;
  reg [WIDE_W-1:0] wide_total;
  wire [WIDE_W-1:0] wide_result = sum + carry;
  integer i;

  always @(*) begin
    total = {W{1'b0}};
    wide_total = {WIDE_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      total = total + operands[i*W+:W];
      wide_total = wide_total + operands[i*W+:W];
    end
    f_csa_total : assert (sum + carry == total);

    // no wrap while the operands add to less than 2^W
    f_csa_exact : assert (wide_total >= LIMIT || wide_result == wide_total);
  end

endmodule
