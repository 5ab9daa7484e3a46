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

  // Kept as one module so the simulator builds its code once for every
  // instance.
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
  output wire [TREES-1:0] resolved;
  output wire [TREES*POS_W-1:0] exit_leaf;
  output wire [TREES-1:0] exit_mem;
  output wire all_evaluated;

  // group positions that hold no node (heap 0) for a tree depth
  function [LEAVES-1:0] empty_mask;
    input integer depth;
    integer p;
    begin
      for (p = 0; p < LEAVES; p = p + 1) begin
        empty_mask[p] = (p % (1 << depth)) == 0;
      end
    end
  endfunction

  genvar v;
  genvar s;
  genvar t;

  // ==========================================================================
  // Evaluated bits in group heap order
  // ==========================================================================
  // Every shape places its trees as the subtrees of one complete tree of
  // depth POS_W over the group, so the search below is shape-independent.
  // Nodes above the tree roots of a shape read as evaluated.
  wire [LEAVES-1:1] heap_eval;
  wire [ CODES-1:0] all_by_shape;

  generate
    for (v = 1; v < LEAVES; v = v + 1) begin : g_heap
      localparam integer LEVEL = $clog2(v + 1) - 1;

      wire [CODES-1:0] by_shape;

      for (s = 0; s < CODES; s = s + 1) begin : g_shape
        localparam integer DEPTH = DEPTH_MIN + s;
        localparam integer TOP = POS_W - DEPTH;
        localparam integer BELOW = LEVEL - TOP;

        if (s >= SHAPES || BELOW < 0) begin : g_above
          assign by_shape[s] = 1'b1;
        end else begin : g_node
          localparam integer TREE = (v >> BELOW) - (1 << TOP);
          localparam integer POS = (TREE << DEPTH) + (1 << BELOW) + (v % (1 << BELOW));
          assign by_shape[s] = evaluated[POS];
        end
      end

      assign heap_eval[v] = by_shape[shape];
    end

    for (s = 0; s < CODES; s = s + 1) begin : g_all
      if (s < SHAPES) begin : g_used
        localparam [LEAVES-1:0] EMPTY = empty_mask(DEPTH_MIN + s);
        assign all_by_shape[s] = &(evaluated | EMPTY);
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
  // leaf the search ends at the rightmost one.
  generate
    for (v = 1; v < 2 * LEAVES; v = v + 1) begin : g_node
      // the top node's flag has no reader
      /* verilator lint_off UNUSEDSIGNAL */
      wire             any_alive;
      /* verilator lint_on UNUSEDSIGNAL */
      wire             path_done;
      wire [POS_W-1:0] leftmost;

      if (v >= LEAVES) begin : g_leaf
        localparam integer LEAF = v - LEAVES;
        assign any_alive = alive[v-LEAVES];
        assign path_done = 1'b1;
        assign leftmost  = LEAF[POS_W-1:0];
      end else begin : g_inner
        wire go_left = g_node[2*v].any_alive;
        assign any_alive = go_left | g_node[2*v+1].any_alive;
        assign path_done = heap_eval[v] &
            (go_left ? g_node[2*v].path_done : g_node[2*v+1].path_done);
        assign leftmost = go_left ? g_node[2*v].leftmost : g_node[2*v+1].leftmost;
      end
    end
  endgenerate

  // ==========================================================================
  // Tree roots of the active shape
  // ==========================================================================
  // Leaf memory is tree bit 0, or the leaf's top bit for a single tree.
  generate
    for (t = 0; t < TREES; t = t + 1) begin : g_tree
      wire [      CODES-1:0] done_by_shape;
      wire [      CODES-1:0] mem_by_shape;
      wire [CODES*POS_W-1:0] leaf_by_shape;

      for (s = 0; s < CODES; s = s + 1) begin : g_shape
        localparam integer COUNT = TREES >> s;

        if (s >= SHAPES || t >= COUNT) begin : g_none
          assign done_by_shape[s] = 1'b0;
          assign mem_by_shape[s] = 1'b0;
          assign leaf_by_shape[s*POS_W+:POS_W] = {POS_W{1'b0}};
        end else begin : g_root
          localparam integer ROOT = COUNT + t;
          localparam integer SEL = (DEPTH_MIN + s < POS_W) ? DEPTH_MIN + s : POS_W - 1;
          assign done_by_shape[s] = g_node[ROOT].path_done;
          assign mem_by_shape[s] = g_node[ROOT].leftmost[SEL];
          assign leaf_by_shape[s*POS_W+:POS_W] = g_node[ROOT].leftmost;
        end
      end

      assign resolved[t] = done_by_shape[shape];
      assign exit_mem[t] = mem_by_shape[shape];
      assign exit_leaf[t*POS_W+:POS_W] = leaf_by_shape[shape*POS_W+:POS_W];
    end
  endgenerate

endmodule
