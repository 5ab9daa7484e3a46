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

  // Kept as one module so the simulator builds its code once for every
  // instance.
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
  localparam integer CODES = 4;

  wire [       1:0] shape = mdl_cfg_shape[2*bank_q+:2];
  wire [LEAVES-1:0] lane_eval                          [0:LANES-1];
  wire [LEAVES-1:0] lane_right                         [0:LANES-1];

  genvar gl;
  genvar gs;

  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_compare
      wire [OFG_THR_W-1:0] threshold = node_row[gl*REC_W+OFG_REC_THR_LSB+:OFG_THR_W];
      wire [    POS_W-1:0] position = node_row[gl*REC_W+OFG_REC_POS_LSB+:POS_W];
      wire [    CODES-1:0] heap_by_shape;

      // heap 0 marks an empty record
      for (gs = 0; gs < CODES; gs = gs + 1) begin : g_shape
        if (gs < SHAPES) begin : g_used
          localparam [POS_W-1:0] HEAP_MASK = (1 << (DEPTH_MIN + gs)) - 1;
          assign heap_by_shape[gs] = |(position & HEAP_MASK);
        end else begin : g_unused
          assign heap_by_shape[gs] = 1'b0;
        end
      end

      wire hit = upd_valid_q & heap_by_shape[shape];
      wire right = hit & ($signed(value_q) > $signed(threshold));

      assign lane_eval[gl]  = {{(LEAVES - 1) {1'b0}}, hit} << position;
      assign lane_right[gl] = {{(LEAVES - 1) {1'b0}}, right} << position;
    end
  endgenerate

  reg     [LEAVES-1:0] eval_any;
  reg     [LEAVES-1:0] right_any;
  integer              lane;

  always @(*) begin
    eval_any  = {LEAVES{1'b0}};
    right_any = {LEAVES{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      eval_any  = eval_any | lane_eval[lane];
      right_any = right_any | lane_right[lane];
    end
  end

  assign upd_eval = eval_any;

  // ==========================================================================
  // Left subtree masks
  // ==========================================================================
  // The trees of every shape are subtrees of one complete tree of depth
  // POS_W over the group. A node kills the leaves below it when one of its
  // ancestors that holds it in the left subtree went right. Nodes above the
  // tree roots of a shape never go right.
  generate
    for (gl = 1; gl < 2 * LEAVES; gl = gl + 1) begin : g_node
      localparam integer LEVEL = $clog2(gl + 1) - 1;

      wire kill;

      if (gl == 1) begin : g_top
        assign kill = 1'b0;
      end else begin : g_below
        localparam integer PARENT = gl / 2;
        localparam integer PARENT_LEVEL = LEVEL - 1;

        wire [CODES-1:0] right_by_shape;

        for (gs = 0; gs < CODES; gs = gs + 1) begin : g_shape
          localparam integer DEPTH = DEPTH_MIN + gs;
          localparam integer TOP = POS_W - DEPTH;
          localparam integer BELOW = PARENT_LEVEL - TOP;

          if (gs >= SHAPES || BELOW < 0 || gl % 2 == 1) begin : g_none
            assign right_by_shape[gs] = 1'b0;
          end else begin : g_left
            localparam integer TREE = (PARENT >> BELOW) - (1 << TOP);
            localparam integer POS = (TREE << DEPTH) + (1 << BELOW) + (PARENT % (1 << BELOW));
            assign right_by_shape[gs] = right_any[POS];
          end
        end

        assign kill = g_node[PARENT].kill | right_by_shape[shape];
      end

      if (gl >= LEAVES) begin : g_leaf
        assign upd_clear[gl-LEAVES] = kill;
      end
    end
  endgenerate

endmodule
