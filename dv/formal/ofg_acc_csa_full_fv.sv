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
  localparam [W+1:0] TRIPLE_LIMIT = 1 << W;

  // ==========================================================================
  // Level checks
  // ==========================================================================
  // Every triple keeps its sum modulo 2^W, and keeps it with no wrap while
  // x + y + z is below 2^W. The rest pass unchanged. The triples and the
  // rest take each word in and each word out of a level once, which the
  // width checks hold to, so every level keeps the sum of its words modulo
  // 2^W. Chained by the links from the operands to sum and carry, the levels
  // give sum + carry equal to the operand total modulo 2^W.
  //
  // While the operand total is below 2^W, the induction also holds with no
  // wrap. The words of a level are unsigned and add to the operand total,
  // so no triple reaches 2^W and each one is exact.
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

      // exact when the triple cannot reach 2^W
      wire [W+1:0] triple_in = x + y + z;
      wire [W+1:0] triple_out = s + c;

      always_comb f_csa_triple : assert (s + c == x + y + z);
      always_comb f_csa_exact : assert (triple_in >= TRIPLE_LIMIT || triple_out == triple_in);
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

  // ==========================================================================
  // Operands as ofg_acc builds them
  // ==========================================================================
  // The trees of ofg_acc_bound are checked here for their operand bound and
  // for the zero extension of sum and carry. Elaboration fails unless they
  // have the N and W of u_csa and N operands at the bound add to less than
  // 2^W, so the induction above applies to them with no wrap.
  `include "ofg_params.vh"

  localparam integer EXITS = 2 * OFG_GROUPS;
  localparam longint OPERAND_LIMIT = 64'd1 << OFG_DIST_W;

  wire [EXITS-1:0] take;
  wire [EXITS*OFG_DIST_W-1:0] dist_low;
  wire [EXITS*OFG_DIST_W-1:0] dist_high;

  // free inputs, shared with the operands of u_csa
  assign take      = operands[0+:EXITS];
  assign dist_low  = operands[0+:EXITS*OFG_DIST_W];
  assign dist_high = operands[N*W-1-:EXITS*OFG_DIST_W];

  // context state does not reach the operands
  ofg_acc_bound #(
      .EXITS  (EXITS),
      .COUNT_W(8)
  ) u_bound (
      .take          (take),
      .dist_low      (dist_low),
      .dist_high     (dist_high),
      .low           ({OFG_SCORE_W{1'b0}}),
      .high          ({OFG_SCORE_W{1'b0}}),
      .remaining     (8'd0),
      .buy           ({OFG_SCORE_W{1'b0}}),
      .sell          ({OFG_SCORE_W{1'b0}}),
      .early_on      (1'b0),
      .open          (1'b0),
      .low_next      (),
      .high_next     (),
      .remaining_next(),
      .done          (),
      .decide        (),
      .decision      (),
      .early         (),
      .score         ()
  );

  localparam integer BOUND_BITS = $bits(u_bound.u_low_csa.operands);
  localparam integer BOUND_W = $bits(u_bound.u_low_csa.sum);
  localparam integer EXT_W = $bits(u_bound.low_sum_ext);

  if (EXITS != N || BOUND_BITS != N * W || BOUND_W != W) begin : g_bound_shape
    $error("the trees of ofg_acc_bound differ from the tree proved here");
  end

  if (N * (OPERAND_LIMIT - 1) >= (64'd1 << W)) begin : g_bound_total
    $error("%0d operands below %0d can reach 2^%0d", N, OPERAND_LIMIT, W);
  end

  if (EXT_W <= W) begin : g_bound_ext
    $error("sum + carry of ofg_acc_bound can wrap at %0d bits", EXT_W);
  end

  // operand bound
  for (genvar gp = 0; gp < N; gp++) begin : g_operand
    wire [W-1:0] low_operand = u_bound.u_low_csa.operands[gp*W+:W];
    wire [W-1:0] high_operand = u_bound.u_high_csa.operands[gp*W+:W];

    always_comb f_csa_low_operand : assert (low_operand < OPERAND_LIMIT);
    always_comb f_csa_high_operand : assert (high_operand < OPERAND_LIMIT);
  end

  // zero extension at the adders
  always_comb f_csa_low_sum_ext : assert (u_bound.low_sum_ext == EXT_W'(u_bound.low_sum));
  always_comb f_csa_low_carry_ext : assert (u_bound.low_carry_ext == EXT_W'(u_bound.low_carry));
  always_comb f_csa_high_sum_ext : assert (u_bound.high_sum_ext == EXT_W'(u_bound.high_sum));
  always_comb f_csa_high_carry_ext : assert (u_bound.high_carry_ext == EXT_W'(u_bound.high_carry));

endmodule
