// ============================================================================
// ofg_acc_csa.v
// Carry-save reduction of N operands to two
// ============================================================================

module ofg_acc_csa (
    operands,
    sum,
    carry
);

  parameter integer N = 16;
  parameter integer W = 24;

  input wire [N*W-1:0] operands;
  output wire [W-1:0] sum;
  output wire [W-1:0] carry;

  // operand count after a number of 3:2 levels
  function integer count_after;
    input integer n;
    input integer levels;
    integer i;
    begin
      count_after = n;
      for (i = 0; i < levels; i = i + 1) begin
        if (count_after > 2) begin
          count_after = count_after - count_after / 3;
        end
      end
    end
  endfunction

  function integer level_count;
    input integer n;
    integer k;
    begin
      level_count = 0;
      k = n;
      while (k > 2) begin
        k = k - k / 3;
        level_count = level_count + 1;
      end
    end
  endfunction

  localparam integer LEVELS = level_count(N);

  // ==========================================================================
  // 3:2 levels
  // ==========================================================================
  // Each level compresses operands in triples and passes the rest through.
  // The carry out of the top bit is dropped, so sums are modulo 2^W.
  reg [W-1:0] level_in[0:N];
  reg [W-1:0] level_out[0:N];
  reg [W-1:0] x;
  reg [W-1:0] y;
  reg [W-1:0] z;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [W-1:0] majority;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [W-1:0] sum_r;
  reg [W-1:0] carry_r;
  integer l;
  integer i;
  integer count;
  integer triples;

  always @(*) begin
    for (i = 0; i <= N; i = i + 1) begin
      level_in[i]  = (i < N) ? operands[i*W+:W] : {W{1'b0}};
      level_out[i] = {W{1'b0}};
    end
    x        = {W{1'b0}};
    y        = {W{1'b0}};
    z        = {W{1'b0}};
    majority = {W{1'b0}};
    count    = N;
    triples  = 0;

    for (l = 0; l < LEVELS; l = l + 1) begin
      count   = count_after(N, l);
      triples = count / 3;
      for (i = 0; i <= N; i = i + 1) begin
        level_out[i] = {W{1'b0}};
      end
      for (i = 0; i < N; i = i + 1) begin
        if (i < triples) begin
          x = level_in[3*i];
          y = level_in[3*i+1];
          z = level_in[3*i+2];
          majority = (x & y) | (x & z) | (y & z);
          level_out[2*i] = x ^ y ^ z;
          level_out[2*i+1] = {majority[W-2:0], 1'b0};
        end else if (i < count - 2 * triples) begin
          level_out[i+triples] = level_in[i+2*triples];
        end
      end
      for (i = 0; i <= N; i = i + 1) begin
        level_in[i] = level_out[i];
      end
    end

    sum_r   = level_in[0];
    carry_r = (N > 1) ? level_in[1] : {W{1'b0}};
  end

  assign sum   = sum_r;
  assign carry = carry_r;

endmodule
