// ============================================================================
// ofg_cmp_heap.v
// Group leaf vector to heap order by shape
// ============================================================================

module ofg_cmp_heap (
    shape,
    nodes,
    heap
);

  // Not inlined, so its shape functions stay out of the scope of the
  // instantiating module, which has functions of the same names.
  /* verilator no_inline_module */

  parameter integer POS_W = 7;
  parameter integer DEPTH_MIN = 4;
  // value of the nodes above the tree roots
  parameter [0:0] FILL = 1'b0;

  localparam integer LEAVES = 1 << POS_W;
  localparam integer SHAPES = POS_W - DEPTH_MIN + 1;
  localparam integer CODES = 4;

  input wire [1:0] shape;
  // Position 0 of every tree holds no node.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LEAVES-1:0] nodes;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg [LEAVES-1:0] heap;

  // Elaboration-time constants are computed by functions rather than by
  // localparams inside the generate loops, because a simulator that makes
  // every object visible would keep one copy per loop pass.

  // tree depth of a shape code
  function integer depth_of;
    input integer code;
    depth_of = DEPTH_MIN + code;
  endfunction

  // level of the tree roots of a shape code
  function integer top_of;
    input integer code;
    top_of = POS_W - DEPTH_MIN - code;
  endfunction

  genvar s;
  genvar l;
  genvar t;

  // ==========================================================================
  // Layout of each shape
  // ==========================================================================
  // Every shape places its trees as the subtrees of one complete tree of
  // depth POS_W over the group. Level l of every tree is one slice of the
  // group vector and one slice of the heap vector.
  wire [CODES*LEAVES-1:0] heap_by_shape;

  generate
    for (s = 0; s < CODES; s = s + 1) begin : g_layout
      if (s < SHAPES) begin : g_used
        assign heap_by_shape[s*LEAVES+:(1<<top_of(s))] = {(1 << top_of(s)) {FILL}};

        for (l = 0; l < depth_of(s); l = l + 1) begin : g_depth
          for (t = 0; t < (1 << top_of(s)); t = t + 1) begin : g_slice
            assign heap_by_shape[s*LEAVES+(1<<(top_of(
                s
            )+l))+t*(1<<l)+:(1<<l)] = nodes[(t<<depth_of(
                s
            ))+(1<<l)+:(1<<l)];
          end
        end
      end else begin : g_unused
        assign heap_by_shape[s*LEAVES+:LEAVES] = {LEAVES{FILL}};
      end
    end
  endgenerate

  always @(*) begin
    case (shape)
      2'd0:    heap = heap_by_shape[0*LEAVES+:LEAVES];
      2'd1:    heap = heap_by_shape[1*LEAVES+:LEAVES];
      2'd2:    heap = heap_by_shape[2*LEAVES+:LEAVES];
      default: heap = heap_by_shape[3*LEAVES+:LEAVES];
    endcase
  end

endmodule
