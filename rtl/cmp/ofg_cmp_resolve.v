// ============================================================================
// ofg_cmp_resolve.v
// Tree resolution and exit leaf for one context
// ============================================================================

module ofg_cmp_resolve (
    shape,
    alive,
    evaluated,
    resolved,
    exit_leaf,
    exit_mem,
    all_evaluated
);

  // Not inlined, so the simulator keeps the code of each instance in
  // functions of its own.
  /* verilator no_inline_module */

  parameter integer POS_W = 7;
  parameter integer DEPTH_MIN = 4;

  localparam integer LEAVES = 1 << POS_W;
  localparam integer SHAPES = POS_W - DEPTH_MIN + 1;
  localparam integer TREES = 1 << (POS_W - DEPTH_MIN);
  localparam integer CODES = 4;

  input wire [1:0] shape;
  input wire [LEAVES-1:0] alive;
  input wire [LEAVES-1:0] evaluated;
  output reg [TREES-1:0] resolved;
  output reg [TREES*POS_W-1:0] exit_leaf;
  output reg [TREES-1:0] exit_mem;
  output wire all_evaluated;

  // Elaboration-time constants are computed by functions rather than by
  // localparams inside the generate loops, because a simulator that makes
  // every object visible would keep one copy per loop pass.

  // level of the tree roots of a shape code
  function integer top_of;
    input integer code;
    top_of = POS_W - DEPTH_MIN - code;
  endfunction

  // leaf index bit that selects the leaf memory
  function integer mem_bit_of;
    input integer code;
    mem_bit_of = (DEPTH_MIN + code < POS_W) ? DEPTH_MIN + code : POS_W - 1;
  endfunction

  // group positions that hold no node (heap 0), one vector per shape code
  function [CODES*LEAVES-1:0] empty_masks;
    input integer codes;
    integer code;
    integer p;
    begin
      empty_masks = {CODES * LEAVES{1'b0}};
      for (code = 0; code < codes; code = code + 1) begin
        for (p = 0; p < LEAVES; p = p + 1) begin
          empty_masks[code*LEAVES+p] = (p % (1 << (DEPTH_MIN + code))) == 0;
        end
      end
    end
  endfunction

  // leaf indices 0 to count-1, POS_W bits each
  function [LEAVES*POS_W-1:0] leaf_numbers;
    input integer count;
    integer p;
    begin
      leaf_numbers = {LEAVES * POS_W{1'b0}};
      for (p = 0; p < count; p = p + 1) begin
        leaf_numbers[p*POS_W+:POS_W] = p[POS_W-1:0];
      end
    end
  endfunction

  localparam [CODES*LEAVES-1:0] EMPTY = empty_masks(SHAPES);
  localparam [LEAVES*POS_W-1:0] LEAF_NUMBERS = leaf_numbers(LEAVES);

  genvar s;
  genvar l;
  genvar t;
  genvar v;

  // ==========================================================================
  // Evaluated bits in group heap order
  // ==========================================================================
  // The search below is shape-independent because every shape places its
  // trees as subtrees of one complete tree over the group. Nodes above the
  // tree roots read as evaluated.

  // heap position 0 holds no node
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LEAVES-1:0] heap_eval;
  /* verilator lint_on UNUSEDSIGNAL */

  ofg_cmp_heap #(
      .POS_W    (POS_W),
      .DEPTH_MIN(DEPTH_MIN),
      .FILL     (1'b1)
  ) u_heap (
      .shape(shape),
      .nodes(evaluated),
      .heap (heap_eval)
  );

  wire [CODES-1:0] all_by_shape;

  generate
    for (s = 0; s < CODES; s = s + 1) begin : g_all
      if (s < SHAPES) begin : g_used
        assign all_by_shape[s] = &(evaluated | EMPTY[s*LEAVES+:LEAVES]);
      end else begin : g_unused
        assign all_by_shape[s] = 1'b0;
      end
    end
  endgenerate

  assign all_evaluated = all_by_shape[shape];

  // ==========================================================================
  // Leftmost alive leaf and path check
  // ==========================================================================
  // A subtree resolves when its root is evaluated and the child holding its
  // leftmost alive leaf resolves. Leaves resolve trivially. With no alive
  // leaf the search ends at the rightmost one. Level l holds 2^l nodes, and
  // node v of level l is heap node 2^l + v.
  generate
    for (l = 0; l <= POS_W; l = l + 1) begin : g_level
      // the top node's flag has no reader
      /* verilator lint_off UNUSEDSIGNAL */
      wire [      (1<<l)-1:0] any_alive;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [      (1<<l)-1:0] path_done;
      wire [(1<<l)*POS_W-1:0] leftmost;

      if (l == POS_W) begin : g_leaves
        assign any_alive = alive;
        assign path_done = {LEAVES{1'b1}};
        assign leftmost  = LEAF_NUMBERS;
      end else begin : g_nodes
        for (v = 0; v < (1 << l); v = v + 1) begin : g_node
          assign any_alive[v] = g_level[l+1].any_alive[2*v] | g_level[l+1].any_alive[2*v+1];
          assign path_done[v] = heap_eval[(1<<l)+v] & (g_level[l+1].any_alive[2*v] ?
              g_level[l+1].path_done[2*v] : g_level[l+1].path_done[2*v+1]);
          assign leftmost[v*POS_W+:POS_W] = g_level[l+1].any_alive[2*v] ?
              g_level[l+1].leftmost[2*v*POS_W+:POS_W] : g_level[l+1].leftmost[(2*v+1)*POS_W+:POS_W];
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Tree roots of the active shape
  // ==========================================================================
  // Leaf memory is tree bit 0, or the leaf's top bit for a single tree.
  wire [      CODES*TREES-1:0] done_by_shape;
  wire [      CODES*TREES-1:0] mem_by_shape;
  wire [CODES*TREES*POS_W-1:0] leaf_by_shape;

  generate
    for (s = 0; s < CODES; s = s + 1) begin : g_shape
      for (t = 0; t < TREES; t = t + 1) begin : g_tree
        if (s >= SHAPES || t >= (TREES >> s)) begin : g_none
          assign done_by_shape[s*TREES+t] = 1'b0;
          assign mem_by_shape[s*TREES+t] = 1'b0;
          assign leaf_by_shape[(s*TREES+t)*POS_W+:POS_W] = {POS_W{1'b0}};
        end else begin : g_root
          assign done_by_shape[s*TREES+t] = g_level[top_of(s)].path_done[t];
          assign mem_by_shape[s*TREES+t] = g_level[top_of(s)].leftmost[t*POS_W+mem_bit_of(s)];
          assign leaf_by_shape[(s*TREES+t)*POS_W+:POS_W] = g_level[top_of(
              s
          )].leftmost[t*POS_W+:POS_W];
        end
      end
    end
  endgenerate

  always @(*) begin
    case (shape)
      2'd0: begin
        resolved  = done_by_shape[0*TREES+:TREES];
        exit_mem  = mem_by_shape[0*TREES+:TREES];
        exit_leaf = leaf_by_shape[0*TREES*POS_W+:TREES*POS_W];
      end
      2'd1: begin
        resolved  = done_by_shape[1*TREES+:TREES];
        exit_mem  = mem_by_shape[1*TREES+:TREES];
        exit_leaf = leaf_by_shape[1*TREES*POS_W+:TREES*POS_W];
      end
      2'd2: begin
        resolved  = done_by_shape[2*TREES+:TREES];
        exit_mem  = mem_by_shape[2*TREES+:TREES];
        exit_leaf = leaf_by_shape[2*TREES*POS_W+:TREES*POS_W];
      end
      default: begin
        resolved  = done_by_shape[3*TREES+:TREES];
        exit_mem  = mem_by_shape[3*TREES+:TREES];
        exit_leaf = leaf_by_shape[3*TREES*POS_W+:TREES*POS_W];
      end
    endcase
  end

endmodule
