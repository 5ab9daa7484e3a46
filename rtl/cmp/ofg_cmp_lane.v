// ============================================================================
// ofg_cmp_lane.v
// Lane bank: node memory, comparators, vector masks
// ============================================================================

module ofg_cmp_lane (
    clk,
    rst_n,
    mdl_cfg_shape,
    row_valid,
    row_ctx,
    row_bank,
    row_addr,
    row_value,
    pw_write,
    pw_bank,
    pw_row,
    pw_data,
    upd_valid_q,
    upd_ctx_q,
    upd_eval,
    upd_clear
);

  // Not inlined, so the simulator keeps the code of each instance in
  // functions of its own.
  /* verilator no_inline_module */

  `include "ofg_params.vh"
  `include "ofg_image.vh"

  parameter integer LANES = 8;
  parameter integer ROW_W = 5;
  parameter integer POS_W = 7;
  parameter integer DEPTH_MIN = 4;
  parameter integer CTX_W = 3;

  localparam integer LEAVES = 1 << POS_W;
  localparam integer SHAPES = POS_W - DEPTH_MIN + 1;
  localparam integer REC_W = OFG_THR_W + POS_W;
  localparam integer NODE_W = LANES * REC_W;
  localparam integer MEM_ROWS = 2 << ROW_W;

  input wire clk;
  input wire rst_n;
  input wire [3:0] mdl_cfg_shape;

  // row issue, cycle 3
  input wire row_valid;
  input wire [CTX_W-1:0] row_ctx;
  input wire row_bank;
  input wire [ROW_W-1:0] row_addr;
  input wire [OFG_FEAT_W-1:0] row_value;

  // loader row write, only in cycles without a row issue
  input wire pw_write;
  input wire pw_bank;
  input wire [ROW_W-1:0] pw_row;
  input wire [NODE_W-1:0] pw_data;

  // vector update, cycle 4
  output reg upd_valid_q;
  output reg [CTX_W-1:0] upd_ctx_q;
  output wire [LEAVES-1:0] upd_eval;
  output wire [LEAVES-1:0] upd_clear;

  // ==========================================================================
  // Node memory
  // ==========================================================================
  wire [NODE_W-1:0] node_row;

  ofg_ram_sp #(
      .WIDTH (NODE_W),
      .DEPTH (MEM_ROWS),
      .ADDR_W(ROW_W + 1)
  ) u_nodes (
      .clk  (clk),
      .en   (row_valid | pw_write),
      .we   (pw_write & ~row_valid),
      .addr (row_valid ? {row_bank, row_addr} : {pw_bank, pw_row}),
      .wdata(pw_data),
      .rdata(node_row)
  );

  reg                  bank_q;
  reg [OFG_FEAT_W-1:0] value_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_valid_q <= 1'b0;
    end else begin
      upd_valid_q <= row_valid;
    end
  end

  always @(posedge clk) begin
    if (row_valid) begin
      upd_ctx_q <= row_ctx;
      bank_q    <= row_bank;
      value_q   <= row_value;
    end
  end

  // ==========================================================================
  // Compare
  // ==========================================================================
  // Positions are decoded in chunks of 32 leaves, a two-level decode.
  localparam integer CODES = 4;
  localparam integer LOW_W = (POS_W > 5) ? 5 : POS_W;
  localparam integer CHUNK = 1 << LOW_W;
  localparam integer CHUNKS = LEAVES / CHUNK;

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

  wire [             1:0] shape = mdl_cfg_shape[2*bank_q+:2];
  wire [       CODES-1:0] shape_hot = {{(CODES - 1) {1'b0}}, 1'b1} << shape;
  wire [ LANES*CODES-1:0] heap_by_shape;
  wire [LANES*CHUNKS-1:0] chunk_hot;
  wire [       LANES-1:0] hit;
  wire [       LANES-1:0] right;
  wire [LANES*LEAVES-1:0] lane_eval;
  wire [LANES*LEAVES-1:0] lane_right;

  genvar gl;
  genvar gs;
  genvar gk;
  genvar gt;

  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_compare
      // heap 0 marks an empty record
      for (gs = 0; gs < CODES; gs = gs + 1) begin : g_shape
        if (gs < SHAPES) begin : g_used
          assign heap_by_shape[gl*CODES+gs] = |node_row[gl*REC_W+OFG_REC_POS_LSB+:depth_of(gs)];
        end else begin : g_unused
          assign heap_by_shape[gl*CODES+gs] = 1'b0;
        end
      end

      if (CHUNKS > 1) begin : g_split
        assign chunk_hot[gl*CHUNKS+:CHUNKS] = {{(CHUNKS - 1) {1'b0}}, 1'b1} <<
            node_row[gl*REC_W+OFG_REC_POS_LSB+LOW_W+:POS_W-LOW_W];
      end else begin : g_whole
        assign chunk_hot[gl] = 1'b1;
      end

      assign hit[gl] = upd_valid_q & |(heap_by_shape[gl*CODES+:CODES] & shape_hot);
      assign right[gl] = hit[gl] & ($signed(
          value_q
      ) > $signed(
          node_row[gl*REC_W+OFG_REC_THR_LSB+:OFG_THR_W]
      ));

      for (gk = 0; gk < CHUNKS; gk = gk + 1) begin : g_chunk
        assign lane_eval[gl*LEAVES+gk*CHUNK+:CHUNK] = {CHUNK{chunk_hot[gl*CHUNKS+gk]}} &
            ({{(CHUNK - 1) {1'b0}}, hit[gl]} << node_row[gl*REC_W+OFG_REC_POS_LSB+:LOW_W]);
        assign lane_right[gl*LEAVES+gk*CHUNK+:CHUNK] = {CHUNK{chunk_hot[gl*CHUNKS+gk]}} &
            ({{(CHUNK - 1) {1'b0}}, right[gl]} << node_row[gl*REC_W+OFG_REC_POS_LSB+:LOW_W]);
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
      right_any = right_any | lane_right[lane*LEAVES+:LEAVES];
    end
  end

  assign upd_eval = eval_any;

  // ==========================================================================
  // Left subtree masks
  // ==========================================================================
  // The trees of every shape are subtrees of one complete tree of depth
  // POS_W over the group, and level l of every tree is one slice of the
  // group vector and one slice of the heap vector. A leaf dies when an
  // ancestor that holds it in its left subtree went right. Nodes above the
  // tree roots never go right.
  wire [CODES*LEAVES-1:0] right_by_shape;

  generate
    for (gs = 0; gs < CODES; gs = gs + 1) begin : g_layout
      if (gs < SHAPES) begin : g_used
        assign right_by_shape[gs*LEAVES+:(1<<top_of(gs))] = {(1 << top_of(gs)) {1'b0}};

        for (gk = 0; gk < depth_of(gs); gk = gk + 1) begin : g_depth
          for (gt = 0; gt < (1 << top_of(gs)); gt = gt + 1) begin : g_slice
            assign right_by_shape[gs*LEAVES+(1<<(top_of(
                gs
            )+gk))+gt*(1<<gk)+:(1<<gk)] = right_any[(gt<<depth_of(
                gs
            ))+(1<<gk)+:(1<<gk)];
          end
        end
      end else begin : g_unused
        assign right_by_shape[gs*LEAVES+:LEAVES] = {LEAVES{1'b0}};
      end
    end
  endgenerate

  // heap position 0 holds no node
  /* verilator lint_off UNUSEDSIGNAL */
  reg [LEAVES-1:0] right_heap;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    case (shape)
      2'd0:    right_heap = right_by_shape[0*LEAVES+:LEAVES];
      2'd1:    right_heap = right_by_shape[1*LEAVES+:LEAVES];
      2'd2:    right_heap = right_by_shape[2*LEAVES+:LEAVES];
      default: right_heap = right_by_shape[3*LEAVES+:LEAVES];
    endcase
  end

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
