// ============================================================================
// ofg_acc_csa_ref.v
// Plain adder standing in for the carry-save tree
// ============================================================================

module ofg_acc_csa (
    operands,
    sum,
    carry
);

  parameter integer N = 16;
  parameter integer W = 24;

  input wire [N*W-1:0] operands;
  output reg [W-1:0] sum;
  output wire [W-1:0] carry;

  integer i;

  always @(*) begin
    sum = {W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      sum = sum + operands[i*W+:W];
    end
  end

  assign carry = {W{1'b0}};

endmodule
