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

  // Not inlined, so the simulator keeps the code of each instance in
  // functions of its own.
  /* verilator no_inline_module */

  parameter integer UPDATES = 2;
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

  // vector updates, one context each
  input wire [UPDATES-1:0] upd_valid;
  input wire [UPDATES*CTX_W-1:0] upd_ctx;
  input wire [UPDATES*LEAVES-1:0] upd_eval;
  input wire [UPDATES*LEAVES-1:0] upd_clear;

  input wire alloc_valid;
  input wire [CTX_W-1:0] alloc_ctx;

  // exit slots, one-hot context per slot
  input wire [CTX-1:0] slot0_sel;
  input wire [CTX-1:0] slot1_sel;
  output wire [CTX-1:0] pending_any;
  output wire [MEMS-1:0] exit_valid;
  output wire [MEMS-1:0] exit_slot;
  output wire [MEMS*POS_W-1:0] exit_leaf;

  output wire [CTX-1:0] all_evaluated;

  // ==========================================================================
  // Leaf vectors
  // ==========================================================================
  reg  [CTX*LEAVES-1:0] alive_q;
  reg  [CTX*LEAVES-1:0] eval_q;
  wire [       CTX-1:0] alloc_hit;

  genvar gc;
  genvar gt;
  genvar gm;
  genvar gs;

  generate
    for (gc = 0; gc < CTX; gc = gc + 1) begin : g_vec
      localparam [CTX_W-1:0] CODE = gc;

      reg     [LEAVES-1:0] set_bits;
      reg     [LEAVES-1:0] clear_bits;
      integer              u;

      always @(*) begin
        set_bits   = {LEAVES{1'b0}};
        clear_bits = {LEAVES{1'b0}};
        for (u = 0; u < UPDATES; u = u + 1) begin
          if (upd_valid[u] && upd_ctx[u*CTX_W+:CTX_W] == CODE) begin
            set_bits   = set_bits | upd_eval[u*LEAVES+:LEAVES];
            clear_bits = clear_bits | upd_clear[u*LEAVES+:LEAVES];
          end
        end
      end

      assign alloc_hit[gc] = alloc_valid & (alloc_ctx == CODE);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          alive_q[gc*LEAVES+:LEAVES] <= {LEAVES{1'b1}};
          eval_q[gc*LEAVES+:LEAVES]  <= {LEAVES{1'b0}};
        end else if (alloc_hit[gc]) begin
          alive_q[gc*LEAVES+:LEAVES] <= {LEAVES{1'b1}};
          eval_q[gc*LEAVES+:LEAVES]  <= {LEAVES{1'b0}};
        end else begin
          alive_q[gc*LEAVES+:LEAVES] <= alive_q[gc*LEAVES+:LEAVES] & ~clear_bits;
          eval_q[gc*LEAVES+:LEAVES]  <= eval_q[gc*LEAVES+:LEAVES] | set_bits;
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Resolution, cycle 6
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
  // Slot 0 goes first, then the lowest tree.
  wire [MEMS*CTX*TREES-1:0] sent_by_mem;
  wire [     CTX*TREES-1:0] sent = sent_by_mem[0+:CTX*TREES] | sent_by_mem[CTX*TREES+:CTX*TREES];

  generate
    for (gm = 0; gm < MEMS; gm = gm + 1) begin : g_exit
      localparam [0:0] MEM = gm;

      wire [TREES-1:0] cand0;
      wire [TREES-1:0] cand1;

      for (gt = 0; gt < TREES; gt = gt + 1) begin : g_tree
        wire [CTX-1:0] waiting;

        for (gc = 0; gc < CTX; gc = gc + 1) begin : g_ctx
          assign waiting[gc] = pending[gc*TREES+gt] & (mem_q[gc*TREES+gt] == MEM);
        end

        assign cand0[gt] = |(waiting & slot0_sel);
        assign cand1[gt] = |(waiting & slot1_sel);
      end

      // Both slots pick a tree and its leaf, and slot 0 wins only at the
      // end, because the slot 1 context settles last.
      wire [2*TREES-1:0] slot_cand = {cand1, cand0};
      wire [  2*CTX-1:0] slot_ctx = {slot1_sel, slot0_sel};
      wire [2*TREES-1:0] slot_first;
      wire [2*POS_W-1:0] slot_leaf;

      for (gs = 0; gs < 2; gs = gs + 1) begin : g_slot
        wire    [      TREES-1:0] cand = slot_cand[gs*TREES+:TREES];
        wire    [        CTX-1:0] ctx_sel = slot_ctx[gs*CTX+:CTX];
        wire    [      TREES-1:0] first = cand & ~(cand - 1'b1);
        reg     [TREES*POS_W-1:0] ctx_leaves;
        reg     [      POS_W-1:0] pick_leaf;
        integer                   c;
        integer                   t;

        always @(*) begin
          ctx_leaves = {TREES * POS_W{1'b0}};
          for (c = 0; c < CTX; c = c + 1) begin
            ctx_leaves = ctx_leaves |
                ({TREES * POS_W{ctx_sel[c]}} & leaf_q[c*TREES*POS_W+:TREES*POS_W]);
          end

          pick_leaf = {POS_W{1'b0}};
          for (t = 0; t < TREES; t = t + 1) begin
            pick_leaf = pick_leaf | ({POS_W{first[t]}} & ctx_leaves[t*POS_W+:POS_W]);
          end
        end

        assign slot_first[gs*TREES+:TREES] = first;
        assign slot_leaf[gs*POS_W+:POS_W]  = pick_leaf;
      end

      wire use0 = |cand0;
      wire use1 = ~use0 & |cand1;

      for (gc = 0; gc < CTX; gc = gc + 1) begin : g_sent
        assign sent_by_mem[(gm*CTX+gc)*TREES+:TREES] =
            ({TREES{slot0_sel[gc]}} & slot_first[0+:TREES]) |
            ({TREES{~use0 & slot1_sel[gc]}} & slot_first[TREES+:TREES]);
      end

      assign exit_valid[gm] = use0 | use1;
      assign exit_slot[gm] = use1;
      assign exit_leaf[gm*POS_W+:POS_W] = use0 ? slot_leaf[0+:POS_W] : slot_leaf[POS_W+:POS_W];
    end
  endgenerate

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
