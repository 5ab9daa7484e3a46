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
  genvar gl;
  genvar gi;

  generate
    for (gl = 0; gl < LEVELS; gl = gl + 1) begin : g_level
      localparam integer COUNT = count_after(N, gl);
      localparam integer TRIPLES = COUNT / 3;
      localparam integer REST = COUNT - 3 * TRIPLES;
      localparam integer NEXT = 2 * TRIPLES + REST;

      wire [COUNT*W-1:0] level_in;
      wire [ NEXT*W-1:0] level_out;

      if (gl == 0) begin : g_first
        assign level_in = operands;
      end else begin : g_next
        assign level_in = g_level[gl-1].level_out;
      end

      for (gi = 0; gi < TRIPLES; gi = gi + 1) begin : g_triple
        wire [W-1:0] x = level_in[(3*gi)*W+:W];
        wire [W-1:0] y = level_in[(3*gi+1)*W+:W];
        wire [W-1:0] z = level_in[(3*gi+2)*W+:W];
        wire [W-2:0] majority = (x[W-2:0] & y[W-2:0]) | (x[W-2:0] & z[W-2:0]) |
            (y[W-2:0] & z[W-2:0]);

        assign level_out[(2*gi)*W+:W]   = x ^ y ^ z;
        assign level_out[(2*gi+1)*W+:W] = {majority, 1'b0};
      end

      for (gi = 0; gi < REST; gi = gi + 1) begin : g_pass
        assign level_out[(2*TRIPLES+gi)*W+:W] = level_in[(3*TRIPLES+gi)*W+:W];
      end
    end

    if (LEVELS > 0) begin : g_result
      assign sum   = g_level[LEVELS-1].level_out[0+:W];
      assign carry = g_level[LEVELS-1].level_out[W+:W];
    end else if (N > 1) begin : g_pair
      assign sum   = operands[0+:W];
      assign carry = operands[W+:W];
    end else begin : g_single
      assign sum   = operands[0+:W];
      assign carry = {W{1'b0}};
    end
  endgenerate

endmodule
