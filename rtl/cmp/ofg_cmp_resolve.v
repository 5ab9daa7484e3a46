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

  input wire [1:0] shape;
  input wire [LEAVES-1:0] alive;
  input wire [LEAVES-1:0] evaluated;
  output reg [TREES-1:0] resolved;
  output reg [TREES*POS_W-1:0] exit_leaf;
  output reg [TREES-1:0] exit_mem;
  output reg all_evaluated;

  function integer level_of;
    input integer node;
    integer n;
    begin
      level_of = 0;
      for (n = node; n > 1; n = n >> 1) begin
        level_of = level_of + 1;
      end
    end
  endfunction

  // ==========================================================================
  // Evaluated bits in group heap order
  // ==========================================================================
  // Every shape places its trees as the subtrees of one complete tree of
  // depth POS_W over the group, so the search below is shape-independent.
  // Nodes above the tree roots of a shape read as evaluated and are never
  // used as a root.
  reg [LEAVES-1:0] heap_eval;
  integer s;
  integer v;
  integer level;
  integer local_level;
  integer top;
  integer depth;

  always @(*) begin
    heap_eval     = {LEAVES{1'b1}};
    all_evaluated = 1'b0;
    depth         = 0;
    top           = 0;
    level         = 0;
    local_level   = 0;
    for (s = 0; s < SHAPES; s = s + 1) begin
      if (shape == s[1:0]) begin
        depth = DEPTH_MIN + s;
        top   = POS_W - depth;
        for (v = 1; v < LEAVES; v = v + 1) begin
          level = level_of(v);
          local_level = level - top;
          if (level >= top) begin
            heap_eval[v] = evaluated[(((v >> local_level) - (1 << top)) << depth) +
                                     (1 << local_level) + (v % (1 << local_level))];
          end
        end
        all_evaluated = &heap_eval[LEAVES-1:1];
      end
    end
  end

  // ==========================================================================
  // Leftmost alive leaf and path check
  // ==========================================================================
  // A subtree resolves when its root is evaluated and the child holding its
  // leftmost alive leaf resolves. Leaves resolve trivially.
  reg [2*LEAVES-1:1] any_alive;
  reg [2*LEAVES-1:1] path_done;
  reg [2*LEAVES*POS_W-1:POS_W] leftmost;

  always @(*) begin
    for (v = 2 * LEAVES - 1; v >= 1; v = v - 1) begin
      if (v >= LEAVES) begin
        any_alive[v] = alive[v-LEAVES];
        path_done[v] = 1'b1;
        leftmost[v*POS_W+:POS_W] = v[POS_W-1:0];
      end else if (any_alive[2*v]) begin
        any_alive[v] = 1'b1;
        path_done[v] = heap_eval[v] & path_done[2*v];
        leftmost[v*POS_W+:POS_W] = leftmost[2*v*POS_W+:POS_W];
      end else begin
        any_alive[v] = any_alive[2*v+1];
        path_done[v] = heap_eval[v] & path_done[2*v+1];
        leftmost[v*POS_W+:POS_W] = leftmost[(2*v+1)*POS_W+:POS_W];
      end
    end
  end

  // ==========================================================================
  // Tree roots of the active shape
  // ==========================================================================
  integer t;
  integer count;
  integer sel;

  always @(*) begin
    resolved  = {TREES{1'b0}};
    exit_leaf = {TREES * POS_W{1'b0}};
    exit_mem  = {TREES{1'b0}};
    count     = 0;
    sel       = 0;
    for (s = 0; s < SHAPES; s = s + 1) begin
      if (shape == s[1:0]) begin
        count = TREES >> s;
        // leaf memory: tree bit 0, or the leaf's top bit for a single tree
        sel   = (DEPTH_MIN + s < POS_W) ? DEPTH_MIN + s : POS_W - 1;
        for (t = 0; t < TREES; t = t + 1) begin
          if (t < count) begin
            resolved[t] = path_done[count+t];
            exit_leaf[t*POS_W+:POS_W] = leftmost[(count+t)*POS_W+:POS_W];
            exit_mem[t] = leftmost[(count+t)*POS_W+sel];
          end
        end
      end
    end
  end

endmodule
