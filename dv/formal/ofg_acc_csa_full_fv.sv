// ============================================================================
// ofg_acc_csa_full_fv.sv
// Level-by-level proof of the full carry-save tree
// ============================================================================

module ofg_acc_csa_full_fv #(
    parameter integer N = 32,
    parameter integer W = 22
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

  // ==========================================================================
  // Expected tree shape
  // ==========================================================================
  // Each level turns every whole triple into two words and passes the rest.
  function automatic integer next_words(input integer count);
    next_words = 2 * (count / 3) + count % 3;
  endfunction

  function automatic integer words_after(input integer count, input integer levels);
    words_after = count;
    for (int level = 0; level < levels; level++) begin
      if (words_after > 2) begin
        words_after = next_words(words_after);
      end
    end
  endfunction

  function automatic integer depth(input integer count);
    integer words;
    depth = 0;
    words = count;
    while (words > 2) begin
      words = next_words(words);
      depth++;
    end
  endfunction

  localparam integer LEVELS = depth(N);

  // ==========================================================================
  // Level checks
  // ==========================================================================
  // Every triple keeps its sum modulo 2^W and the rest pass unchanged. The
  // triples and the rest take each word in and each word out of a level
  // once, which the width checks hold to, so every level keeps the sum of
  // its words. Chained by the links from the operands to sum and carry, the
  // levels give sum + carry equal to the sum of the operands modulo 2^W.
  if (N <= 2) begin : g_small
    $error("ofg_acc_csa_full_fv needs more than two operands");
  end

  for (genvar gl = 0; gl < LEVELS; gl++) begin : g_level
    localparam integer COUNT = words_after(N, gl);
    localparam integer TRIPLES = COUNT / 3;
    localparam integer REST = COUNT % 3;
    localparam integer NEXT = words_after(N, gl + 1);

    localparam integer IN_BITS = $bits(u_csa.g_level[gl].level_in);
    localparam integer OUT_BITS = $bits(u_csa.g_level[gl].level_out);

    wire [COUNT*W-1:0] words_in = u_csa.g_level[gl].level_in;
    wire [ NEXT*W-1:0] words_out = u_csa.g_level[gl].level_out;

    if (IN_BITS != COUNT * W || OUT_BITS != NEXT * W) begin : g_shape
      $error("level %0d of the carry-save tree has an unexpected width", gl);
    end

    // link to the operands or the level above
    if (gl == 0) begin : g_first
      always_comb f_csa_operands : assert (words_in == operands);
    end else begin : g_next
      always_comb f_csa_link : assert (words_in == g_level[gl-1].words_out);
    end

    for (genvar gt = 0; gt < TRIPLES; gt++) begin : g_triple
      wire [W-1:0] x = words_in[(3*gt)*W+:W];
      wire [W-1:0] y = words_in[(3*gt+1)*W+:W];
      wire [W-1:0] z = words_in[(3*gt+2)*W+:W];
      wire [W-1:0] s = words_out[(2*gt)*W+:W];
      wire [W-1:0] c = words_out[(2*gt+1)*W+:W];

      always_comb f_csa_triple : assert (s + c == x + y + z);
    end

    for (genvar gr = 0; gr < REST; gr++) begin : g_rest
      always_comb
        f_csa_pass : assert (words_out[(2*TRIPLES+gr)*W+:W] == words_in[(3*TRIPLES+gr)*W+:W]);
    end
  end

  // ==========================================================================
  // Tree outputs
  // ==========================================================================
  if (words_after(N, LEVELS) != 2) begin : g_last
    $error("the carry-save tree does not end in two words");
  end

  always_comb f_csa_sum : assert (sum == g_level[LEVELS-1].words_out[0+:W]);
  always_comb f_csa_carry : assert (carry == g_level[LEVELS-1].words_out[W+:W]);

endmodule
