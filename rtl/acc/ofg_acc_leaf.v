// ============================================================================
// ofg_acc_leaf.v
// Leaf bank of one group and its deltas
// ============================================================================

module ofg_acc_leaf (
    clk,
    rst_n,
    slot_bank,
    slot_shape,
    exit_valid,
    exit_slot,
    exit_leaf,
    wr_en,
    wr_addr,
    wr_data,
    delta_low_q,
    delta_high_q,
    count_q
);

  `include "ofg_params.vh"
  `include "ofg_image.vh"

  parameter integer POS_W = 7;
  parameter integer DEPTH_MIN = 4;

  localparam integer SHAPES = POS_W - DEPTH_MIN + 1;
  localparam integer MEMS = 2;
  localparam integer SLOTS = 2;
  localparam integer ADDR_W = POS_W;
  localparam integer WORDS = 1 << ADDR_W;
  localparam integer DELTA_W = OFG_DIST_W + 1;

  input wire clk;
  input wire rst_n;

  // exits, cycle 6
  input wire [SLOTS-1:0] slot_bank;
  input wire [2*SLOTS-1:0] slot_shape;
  input wire [MEMS-1:0] exit_valid;
  input wire [MEMS-1:0] exit_slot;
  input wire [MEMS*POS_W-1:0] exit_leaf;

  // loader writes, only to a memory without an exit this cycle
  input wire [MEMS-1:0] wr_en;
  input wire [ADDR_W-1:0] wr_addr;
  input wire [OFG_LEAF_WORD_W-1:0] wr_data;

  // group deltas per slot, cycle 7
  output reg [SLOTS*DELTA_W-1:0] delta_low_q;
  output reg [SLOTS*DELTA_W-1:0] delta_high_q;
  output reg [SLOTS*2-1:0] count_q;

  // ==========================================================================
  // Leaf address
  // ==========================================================================
  // The memory select bit is removed from the leaf index: the tree's low bit
  // for depths below POS_W, the leaf's top bit for a single tree.
  reg [MEMS*ADDR_W-1:0] rd_addr;
  reg [POS_W-1:0] leaf;
  reg [1:0] shape;
  reg bank;
  integer m;
  integer s;
  integer k;
  integer i;

  always @(*) begin
    rd_addr = {MEMS * ADDR_W{1'b0}};
    k       = 0;
    for (m = 0; m < MEMS; m = m + 1) begin
      leaf = exit_leaf[m*POS_W+:POS_W];
      shape = slot_shape[2*exit_slot[m]+:2];
      bank = slot_bank[exit_slot[m]];
      rd_addr[m*ADDR_W+ADDR_W-1] = bank;
      for (s = 0; s < SHAPES; s = s + 1) begin
        if (shape == s[1:0]) begin
          k = (DEPTH_MIN + s < POS_W) ? DEPTH_MIN + s : POS_W - 1;
          for (i = 0; i < POS_W - 1; i = i + 1) begin
            rd_addr[m*ADDR_W+i] = (i < k) ? leaf[i] : leaf[i+1];
          end
        end
      end
    end
  end

  // ==========================================================================
  // Memories
  // ==========================================================================
  wire [MEMS*OFG_LEAF_WORD_W-1:0] word;

  genvar gm;
  generate
    for (gm = 0; gm < MEMS; gm = gm + 1) begin : g_mem
      ofg_ram_sp #(
          .WIDTH (OFG_LEAF_WORD_W),
          .DEPTH (WORDS),
          .ADDR_W(ADDR_W)
      ) u_leaves (
          .clk  (clk),
          .en   (exit_valid[gm] | wr_en[gm]),
          .we   (wr_en[gm] & ~exit_valid[gm]),
          .addr (exit_valid[gm] ? rd_addr[gm*ADDR_W+:ADDR_W] : wr_addr),
          .wdata(wr_data),
          .rdata(word[gm*OFG_LEAF_WORD_W+:OFG_LEAF_WORD_W])
      );
    end
  endgenerate

  reg [MEMS-1:0] rd_valid_q;
  reg [MEMS-1:0] rd_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= {MEMS{1'b0}};
    end else begin
      rd_valid_q <= exit_valid;
    end
  end

  always @(posedge clk) begin
    rd_slot_q <= exit_slot;
  end

  // ==========================================================================
  // Group deltas
  // ==========================================================================
  reg [SLOTS*DELTA_W-1:0] delta_low;
  reg [SLOTS*DELTA_W-1:0] delta_high;
  reg [SLOTS*2-1:0] count;

  always @(*) begin
    delta_low  = {SLOTS * DELTA_W{1'b0}};
    delta_high = {SLOTS * DELTA_W{1'b0}};
    count      = {SLOTS * 2{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      for (m = 0; m < MEMS; m = m + 1) begin
        if (rd_valid_q[m] && rd_slot_q[m] == s[0]) begin
          delta_low[s*DELTA_W+:DELTA_W] = delta_low[s*DELTA_W+:DELTA_W] +
              {1'b0, word[m*OFG_LEAF_WORD_W+OFG_LEAF_DMIN_LSB+:OFG_DIST_W]};
          delta_high[s*DELTA_W+:DELTA_W] = delta_high[s*DELTA_W+:DELTA_W] +
              {1'b0, word[m*OFG_LEAF_WORD_W+OFG_LEAF_DMAX_LSB+:OFG_DIST_W]};
          count[s*2+:2] = count[s*2+:2] + 2'd1;
        end
      end
    end
  end

  always @(posedge clk) begin
    delta_low_q  <= delta_low;
    delta_high_q <= delta_high;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= {SLOTS * 2{1'b0}};
    end else begin
      count_q <= count;
    end
  end

endmodule
