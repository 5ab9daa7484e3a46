// ============================================================================
// ofg_cmp_update.v
// Evaluated and left-subtree masks of one context
// ============================================================================

module ofg_cmp_update (
    shape,
    lane_hit,
    lane_pos,
    lane_right,
    upd_eval,
    upd_clear
);

  // Not inlined, so the simulator keeps the code of each instance in
  // functions of its own.
  /* verilator no_inline_module */

  parameter integer LANES = 32;
  parameter integer POS_W = 7;
  parameter integer DEPTH_MIN = 4;

  localparam integer LEAVES = 1 << POS_W;

  input wire [1:0] shape;
  input wire [LANES-1:0] lane_hit;
  input wire [LANES*POS_W-1:0] lane_pos;
  input wire [LANES-1:0] lane_right;
  output wire [LEAVES-1:0] upd_eval;
  output wire [LEAVES-1:0] upd_clear;

  genvar gl;
  genvar gk;

  // ==========================================================================
  // Position decode
  // ==========================================================================
  // Positions are decoded in chunks of 32 leaves, a two-level decode.
  localparam integer LOW_W = (POS_W > 5) ? 5 : POS_W;
  localparam integer CHUNK = 1 << LOW_W;
  localparam integer CHUNKS = LEAVES / CHUNK;

  wire [LANES*LEAVES-1:0] lane_eval;
  wire [LANES*LEAVES-1:0] lane_went;

  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_decode
      wire [CHUNKS-1:0] chunk_hot;
      wire              went = lane_hit[gl] & lane_right[gl];

      if (CHUNKS > 1) begin : g_split
        assign chunk_hot = {{(CHUNKS - 1) {1'b0}}, 1'b1} << lane_pos[gl*POS_W+LOW_W+:POS_W-LOW_W];
      end else begin : g_whole
        assign chunk_hot = 1'b1;
      end

      for (gk = 0; gk < CHUNKS; gk = gk + 1) begin : g_chunk
        assign lane_eval[gl*LEAVES+gk*CHUNK+:CHUNK] = {CHUNK{chunk_hot[gk]}} &
            ({{(CHUNK - 1) {1'b0}}, lane_hit[gl]} << lane_pos[gl*POS_W+:LOW_W]);
        assign lane_went[gl*LEAVES+gk*CHUNK+:CHUNK] = {CHUNK{chunk_hot[gk]}} &
            ({{(CHUNK - 1) {1'b0}}, went} << lane_pos[gl*POS_W+:LOW_W]);
      end
    end
  endgenerate

  reg     [LEAVES-1:0] eval_any;
  reg     [LEAVES-1:0] right_any;
  integer              lane;

  always @(*) begin
    eval_any  = {LEAVES{1'b0}};
    right_any = {LEAVES{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      eval_any  = eval_any | lane_eval[lane*LEAVES+:LEAVES];
      right_any = right_any | lane_went[lane*LEAVES+:LEAVES];
    end
  end

  assign upd_eval = eval_any;

  // ==========================================================================
  // Left subtree masks
  // ==========================================================================
  // A leaf dies when an ancestor that holds it in its left subtree went
  // right. Nodes above the tree roots never go right.

  // heap position 0 holds no node
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LEAVES-1:0] right_heap;
  /* verilator lint_on UNUSEDSIGNAL */

  ofg_cmp_heap #(
      .POS_W    (POS_W),
      .DEPTH_MIN(DEPTH_MIN),
      .FILL     (1'b0)
  ) u_heap (
      .shape(shape),
      .nodes(right_any),
      .heap (right_heap)
  );

  // Level l holds 2^l nodes, and node k of level l is heap node 2^l + k.
  generate
    for (gk = 0; gk <= POS_W; gk = gk + 1) begin : g_level
      wire [(1<<gk)-1:0] kill;

      if (gk == 0) begin : g_top
        assign kill = 1'b0;
      end else begin : g_below
        for (gl = 0; gl < (1 << gk); gl = gl + 1) begin : g_node
          if (gl % 2 == 0) begin : g_left
            assign kill[gl] = g_level[gk-1].kill[gl/2] | right_heap[(1<<(gk-1))+gl/2];
          end else begin : g_right
            assign kill[gl] = g_level[gk-1].kill[gl/2];
          end
        end
      end
    end
  endgenerate

  assign upd_clear = g_level[POS_W].kill;

endmodule
