// ============================================================================
// ofg_cmp_chk.sv
// Assertions for comparator lanes and tree exits
// ============================================================================

module ofg_cmp_chk #(
    parameter int GROUPS       = 16,
    parameter int LB_PER_GROUP = 4,
    parameter int POS_W        = 7,
    parameter int DEPTH_MIN    = 4,
    parameter int CTX          = 8,
    parameter int CTX_W        = 3
) (
    input wire                                 clk,
    input wire                                 rst_n,
    input wire                                 fsb_ctx_alloc_valid,
    input wire [                    CTX_W-1:0] fsb_ctx_alloc_ctx,
    input wire [                      CTX-1:0] cmp_fsb_busy,
    input wire [                          1:0] cmp_acc_slot_valid,
    input wire [                  2*CTX_W-1:0] cmp_acc_slot_ctx,
    input wire [                 2*GROUPS-1:0] cmp_acc_exit_valid,
    input wire [                 2*GROUPS-1:0] cmp_acc_exit_slot,
    input wire [           2*GROUPS*POS_W-1:0] cmp_acc_exit_leaf,
    input wire [                    2*CTX-1:0] ctx_shape_q,
    input wire [                      CTX-1:0] ctx_evaluated,
    input wire [      GROUPS*LB_PER_GROUP-1:0] upd_valid,
    input wire [GROUPS*LB_PER_GROUP*CTX_W-1:0] upd_ctx,
    input wire                                 pw_write,
    input wire                                 lb_busy,
    input wire                                 cmp_pw_ready
);

  // Assertions sample rst_n for disable iff, which Verilator reports against
  // the asynchronous reset of the design.
  /* verilator lint_off SYNCASYNCNET */

  localparam int TREES = 1 << (POS_W - DEPTH_MIN);
  localparam int WAIT_LIMIT = 8 * CTX * TREES;

  // ==========================================================================
  // Shadow state
  // ==========================================================================
  logic [CTX-1:0] allocated_q;
  logic [CTX*GROUPS*TREES-1:0] exited_q;
  int exits_q[CTX];
  int wait_q[CTX];

  logic [CTX*GROUPS*TREES-1:0] exit_now;
  logic duplicate;
  logic orphan;
  logic before_alloc;
  logic idle_exit;
  logic [CTX_W-1:0] ctx;
  int depth;
  int tree;
  /* verilator lint_off UNUSEDSIGNAL */
  int index;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    exit_now = '0;
    duplicate = 1'b0;
    orphan = 1'b0;
    before_alloc = 1'b0;
    idle_exit = 1'b0;
    ctx = '0;
    depth = 0;
    tree = 0;
    index = 0;
    for (int p = 0; p < 2 * GROUPS; p++) begin
      if (cmp_acc_exit_valid[p]) begin
        ctx = cmp_acc_slot_ctx[cmp_acc_exit_slot[p]*CTX_W+:CTX_W];
        depth = DEPTH_MIN + int'(ctx_shape_q[2*ctx+:2]);
        tree = int'(cmp_acc_exit_leaf[p*POS_W+:POS_W]) >> depth;
        index = (int'(ctx) * GROUPS + p / 2) * TREES + tree;
        duplicate = duplicate | exited_q[index] | exit_now[index];
        exit_now[index] = 1'b1;
        orphan = orphan | ~cmp_acc_slot_valid[cmp_acc_exit_slot[p]];
        before_alloc = before_alloc | ~allocated_q[ctx];
        idle_exit = idle_exit | ~cmp_fsb_busy[ctx];
      end
    end
  end

  logic [CTX-1:0] compare_ctx;
  always_comb begin
    compare_ctx = '0;
    for (int lb = 0; lb < GROUPS * LB_PER_GROUP; lb++) begin
      if (upd_valid[lb]) compare_ctx[upd_ctx[lb*CTX_W+:CTX_W]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated_q <= '0;
      exited_q <= '0;
      for (int c = 0; c < CTX; c++) begin
        exits_q[c] <= 0;
        wait_q[c]  <= 0;
      end
    end else begin
      exited_q <= exited_q | exit_now;
      for (int c = 0; c < CTX; c++) begin
        exits_q[c] <= exits_q[c] + $countones(exit_now[c*GROUPS*TREES+:GROUPS*TREES]);
        if (ctx_evaluated[c] && allocated_q[c]) wait_q[c] <= wait_q[c] + 1;
        else wait_q[c] <= 0;
        if (fsb_ctx_alloc_valid && fsb_ctx_alloc_ctx == CTX_W'(c)) begin
          allocated_q[c] <= 1'b1;
          exited_q[c*GROUPS*TREES+:GROUPS*TREES] <= '0;
          exits_q[c] <= 0;
          wait_q[c] <= 0;
        end
      end
    end
  end

  // ==========================================================================
  // Exit slots
  // ==========================================================================
  a_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_acc_slot_valid[1] |-> cmp_acc_slot_valid[0] &&
                                cmp_acc_slot_ctx[0+:CTX_W] != cmp_acc_slot_ctx[CTX_W+:CTX_W]);

  a_exit_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !orphan);

  a_exit_after_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) !before_alloc);

  a_one_exit_per_tree :
  assert property (@(posedge clk) disable iff (!rst_n) !duplicate);

  // ==========================================================================
  // Busy
  // ==========================================================================
  a_busy_exit :
  assert property (@(posedge clk) disable iff (!rst_n) !idle_exit);

  a_busy_compare :
  assert property (@(posedge clk) disable iff (!rst_n) (compare_ctx & ~cmp_fsb_busy) == '0);

  a_busy_resolve :
  assert property (@(posedge clk) disable iff (!rst_n) (compare_ctx != '0) |=> ($past(
      compare_ctx
  ) & ~cmp_fsb_busy) == '0);

  // ==========================================================================
  // Progress
  // ==========================================================================
  // A context whose every node position is evaluated must have exited all
  // of its trees once the exit queues have drained.
  for (genvar gc = 0; gc < CTX; gc++) begin : g_progress
    a_evaluated_resolves :
    assert property (@(posedge clk) disable iff (!rst_n)
        wait_q[gc] == WAIT_LIMIT |->
        exits_q[gc] == (GROUPS * TREES >> ctx_shape_q[2*gc+:2]) && !cmp_fsb_busy[gc]);
  end

  // ==========================================================================
  // Loader writes
  // ==========================================================================
  a_write_no_read :
  assert property (@(posedge clk) disable iff (!rst_n) pw_write |-> !lb_busy);

  // ==========================================================================
  // Reset
  // ==========================================================================
  // in_reset is set by a falling rst_n or by a clock edge with rst_n low, the
  // events that reset the unit's flops. A simulation that starts with rst_n
  // already low has no falling edge, so the check begins one edge later.
  logic in_reset;

  initial in_reset = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_reset <= 1'b1;
    else in_reset <= 1'b0;
  end

  a_ready_reset :
  assert property (@(posedge clk) in_reset |-> !cmp_pw_ready && cmp_acc_exit_valid == '0);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind ofg_cmp ofg_cmp_chk #(
    .GROUPS      (GROUPS),
    .LB_PER_GROUP(LB_PER_GROUP),
    .POS_W       (POS_W),
    .DEPTH_MIN   (DEPTH_MIN),
    .CTX         (CTX),
    .CTX_W       (CTX_W)
) u_chk (.*);
