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
  wire [1:0] shape = mdl_cfg_shape[2*bank_q+:2];

  reg [LEAVES-1:0] eval_any;
  reg [LEAVES-1:0] right_any;

  integer lane;
  integer s;
  reg [OFG_THR_W-1:0] threshold;
  reg [POS_W-1:0] position;
  reg heap_valid;

  always @(*) begin
    eval_any  = {LEAVES{1'b0}};
    right_any = {LEAVES{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      threshold  = node_row[lane*REC_W+OFG_REC_THR_LSB+:OFG_THR_W];
      position   = node_row[lane*REC_W+OFG_REC_POS_LSB+:POS_W];

      // heap 0 marks an empty record
      heap_valid = 1'b0;
      for (s = 0; s < SHAPES; s = s + 1) begin
        if (shape == s[1:0]) begin
          heap_valid = |(position & ((1 << (DEPTH_MIN + s)) - 1));
        end
      end

      if (upd_valid_q & heap_valid) begin
        eval_any[position] = 1'b1;
        if ($signed(value_q) > $signed(threshold)) begin
          right_any[position] = 1'b1;
        end
      end
    end
  end

  assign upd_eval = eval_any;

  // ==========================================================================
  // Left subtree masks
  // ==========================================================================
  // Leaf j dies when an ancestor that holds it in its left subtree went
  // right, so each mask bit is an OR over at most one node per level.
  reg [LEAVES-1:0] clear;
  integer j;
  integer k;
  integer depth;
  integer leaf_heap;

  always @(*) begin
    clear     = {LEAVES{1'b0}};
    depth     = 0;
    leaf_heap = 0;
    for (s = 0; s < SHAPES; s = s + 1) begin
      if (shape == s[1:0]) begin
        depth = DEPTH_MIN + s;
        for (j = 0; j < LEAVES; j = j + 1) begin
          leaf_heap = (1 << depth) + (j % (1 << depth));
          for (k = 1; k <= depth; k = k + 1) begin
            if (((leaf_heap >> (k - 1)) % 2) == 0) begin
              clear[j] = clear[j] | right_any[((j>>depth)<<depth)+(leaf_heap>>k)];
            end
          end
        end
      end
    end
  end

  assign upd_clear = clear;

endmodule
