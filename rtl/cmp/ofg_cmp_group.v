// ============================================================================
// ofg_cmp_group.v
// Group leaf vectors, resolution and exit queues
// ============================================================================

module ofg_cmp_group (
    clk,
    rst_n,
    ctx_shape,
    upd_valid,
    upd_ctx,
    upd_eval,
    upd_clear,
    alloc_valid,
    alloc_ctx,
    slot0_sel,
    slot1_sel,
    pending_any,
    exit_valid,
    exit_slot,
    exit_leaf,
    all_evaluated
);

  // Kept as one module so the simulator builds its code once for every
  // instance.
  /* verilator no_inline_module */

  parameter integer LB_PER_GROUP = 4;
  parameter integer POS_W = 7;
  parameter integer DEPTH_MIN = 4;
  parameter integer CTX = 8;
  parameter integer CTX_W = 3;

  localparam integer LEAVES = 1 << POS_W;
  localparam integer TREES = 1 << (POS_W - DEPTH_MIN);
  localparam integer MEMS = 2;

  input wire clk;
  input wire rst_n;
  input wire [2*CTX-1:0] ctx_shape;

  // vector updates from the group's lane banks
  input wire [LB_PER_GROUP-1:0] upd_valid;
  input wire [LB_PER_GROUP*CTX_W-1:0] upd_ctx;
  input wire [LB_PER_GROUP*LEAVES-1:0] upd_eval;
  input wire [LB_PER_GROUP*LEAVES-1:0] upd_clear;

  input wire alloc_valid;
  input wire [CTX_W-1:0] alloc_ctx;

  // exit slots, one-hot context per slot
  input wire [CTX-1:0] slot0_sel;
  input wire [CTX-1:0] slot1_sel;
  output wire [CTX-1:0] pending_any;
  output reg [MEMS-1:0] exit_valid;
  output reg [MEMS-1:0] exit_slot;
  output reg [MEMS*POS_W-1:0] exit_leaf;

  output wire [CTX-1:0] all_evaluated;

  // ==========================================================================
  // Leaf vectors
  // ==========================================================================
  reg [CTX*LEAVES-1:0] alive_q;
  reg [CTX*LEAVES-1:0] eval_q;
  reg [CTX*LEAVES-1:0] set_any;
  reg [CTX*LEAVES-1:0] clear_any;
  wire [CTX-1:0] alloc_hit;

  integer c;
  integer lb;

  // Several lane banks may update one context in the same cycle.
  always @(*) begin
    set_any   = {CTX * LEAVES{1'b0}};
    clear_any = {CTX * LEAVES{1'b0}};
    for (lb = 0; lb < LB_PER_GROUP; lb = lb + 1) begin
      for (c = 0; c < CTX; c = c + 1) begin
        if (upd_valid[lb] && upd_ctx[lb*CTX_W+:CTX_W] == c[CTX_W-1:0]) begin
          set_any[c*LEAVES+:LEAVES]   = set_any[c*LEAVES+:LEAVES] | upd_eval[lb*LEAVES+:LEAVES];
          clear_any[c*LEAVES+:LEAVES] = clear_any[c*LEAVES+:LEAVES] | upd_clear[lb*LEAVES+:LEAVES];
        end
      end
    end
  end

  genvar gc;
  generate
    for (gc = 0; gc < CTX; gc = gc + 1) begin : g_vec
      assign alloc_hit[gc] = alloc_valid & (alloc_ctx == gc);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          alive_q[gc*LEAVES+:LEAVES] <= {LEAVES{1'b1}};
          eval_q[gc*LEAVES+:LEAVES]  <= {LEAVES{1'b0}};
        end else if (alloc_hit[gc]) begin
          alive_q[gc*LEAVES+:LEAVES] <= {LEAVES{1'b1}};
          eval_q[gc*LEAVES+:LEAVES]  <= {LEAVES{1'b0}};
        end else begin
          alive_q[gc*LEAVES+:LEAVES] <= alive_q[gc*LEAVES+:LEAVES] & ~clear_any[gc*LEAVES+:LEAVES];
          eval_q[gc*LEAVES+:LEAVES]  <= eval_q[gc*LEAVES+:LEAVES] | set_any[gc*LEAVES+:LEAVES];
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Resolution, cycle 5
  // ==========================================================================
  wire [CTX*TREES-1:0] resolved;
  wire [CTX*TREES*POS_W-1:0] leaf;
  wire [CTX*TREES-1:0] mem;

  reg [CTX*TREES-1:0] resolved_q;
  reg [CTX*TREES*POS_W-1:0] leaf_q;
  reg [CTX*TREES-1:0] mem_q;
  reg [CTX*TREES-1:0] exited_q;

  generate
    for (gc = 0; gc < CTX; gc = gc + 1) begin : g_resolve
      ofg_cmp_resolve #(
          .POS_W    (POS_W),
          .DEPTH_MIN(DEPTH_MIN)
      ) u_resolve (
          .shape        (ctx_shape[2*gc+:2]),
          .alive        (alive_q[gc*LEAVES+:LEAVES]),
          .evaluated    (eval_q[gc*LEAVES+:LEAVES]),
          .resolved     (resolved[gc*TREES+:TREES]),
          .exit_leaf    (leaf[gc*TREES*POS_W+:TREES*POS_W]),
          .exit_mem     (mem[gc*TREES+:TREES]),
          .all_evaluated(all_evaluated[gc])
      );

      // A resolved tree stays resolved at the same leaf, so the registered
      // copy can trail the vectors by one cycle. Alloc clears it because the
      // old context's result is still in flight.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          resolved_q[gc*TREES+:TREES] <= {TREES{1'b0}};
        end else if (alloc_hit[gc]) begin
          resolved_q[gc*TREES+:TREES] <= {TREES{1'b0}};
        end else begin
          resolved_q[gc*TREES+:TREES] <= resolved[gc*TREES+:TREES];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    leaf_q <= leaf;
    mem_q  <= mem;
  end

  wire [CTX*TREES-1:0] pending = resolved_q & ~exited_q;

  generate
    for (gc = 0; gc < CTX; gc = gc + 1) begin : g_any
      assign pending_any[gc] = |pending[gc*TREES+:TREES];
    end
  endgenerate

  // ==========================================================================
  // Exit select, one per memory
  // ==========================================================================
  reg [CTX*TREES-1:0] sent;
  reg [TREES-1:0] cand0;
  reg [TREES-1:0] cand1;
  reg found;
  reg use0;
  reg [POS_W-1:0] pick_leaf;
  integer m;
  integer t;

  always @(*) begin
    sent       = {CTX * TREES{1'b0}};
    exit_valid = {MEMS{1'b0}};
    exit_slot  = {MEMS{1'b0}};
    exit_leaf  = {MEMS * POS_W{1'b0}};
    for (m = 0; m < MEMS; m = m + 1) begin
      cand0 = {TREES{1'b0}};
      cand1 = {TREES{1'b0}};
      for (c = 0; c < CTX; c = c + 1) begin
        for (t = 0; t < TREES; t = t + 1) begin
          if (pending[c*TREES+t] && mem_q[c*TREES+t] == m[0]) begin
            cand0[t] = cand0[t] | slot0_sel[c];
            cand1[t] = cand1[t] | slot1_sel[c];
          end
        end
      end

      // slot 0 first, lowest tree first
      use0 = |cand0;
      found = 1'b0;
      pick_leaf = {POS_W{1'b0}};
      for (t = 0; t < TREES; t = t + 1) begin
        if (!found && (use0 ? cand0[t] : cand1[t])) begin
          found = 1'b1;
          for (c = 0; c < CTX; c = c + 1) begin
            if (use0 ? slot0_sel[c] : slot1_sel[c]) begin
              sent[c*TREES+t] = 1'b1;
              pick_leaf = pick_leaf | leaf_q[(c*TREES+t)*POS_W+:POS_W];
            end
          end
        end
      end

      exit_valid[m] = found;
      exit_slot[m] = found & ~use0;
      exit_leaf[m*POS_W+:POS_W] = pick_leaf;
    end
  end

  // ==========================================================================
  // Exited flags
  // ==========================================================================
  generate
    for (gc = 0; gc < CTX; gc = gc + 1) begin : g_exited
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          exited_q[gc*TREES+:TREES] <= {TREES{1'b0}};
        end else if (alloc_hit[gc]) begin
          exited_q[gc*TREES+:TREES] <= {TREES{1'b0}};
        end else begin
          exited_q[gc*TREES+:TREES] <= exited_q[gc*TREES+:TREES] | sent[gc*TREES+:TREES];
        end
      end
    end
  endgenerate

endmodule
