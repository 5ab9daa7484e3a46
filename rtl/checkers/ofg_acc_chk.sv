// ============================================================================
// ofg_acc_chk.sv
// Assertions for score bounds and decisions
// ============================================================================

module ofg_acc_chk #(
    parameter int CTX   = 8,
    parameter int CTX_W = 3
) (
    input wire              clk,
    input wire              rst_n,
    input wire              fsb_ctx_alloc_valid,
    input wire [ CTX_W-1:0] fsb_ctx_alloc_ctx,
    input wire              fsb_ctx_alloc_live,
    input wire [   CTX-1:0] acc_fsb_busy,
    input wire [   CTX-1:0] acc_fsb_done,
    input wire              fsb_acc_ret_valid,
    input wire              fsb_acc_ret_kind,
    input wire [ CTX_W-1:0] fsb_acc_ret_ctx,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [       5:0] fsb_acc_ret_flags,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire              acc_trg_valid,
    input wire [       1:0] acc_trg_decision,
    input wire [CTX*24-1:0] low_q,
    input wire [CTX*24-1:0] high_q,
    input wire              wb_fire,
    input wire              wb_free,
    input wire              acc_pw_ready
);

  // Assertions sample rst_n for disable iff, which Verilator reports against
  // the asynchronous reset of the design.
  /* verilator lint_off SYNCASYNCNET */

  // ==========================================================================
  // Shadow state
  // ==========================================================================
  logic [CTX-1:0] live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
    end else if (fsb_ctx_alloc_valid) begin
      live_q[fsb_ctx_alloc_ctx] <= fsb_ctx_alloc_live;
    end
  end

  logic [CTX-1:0] order_bad;
  logic [CTX-1:0] done_bad;

  always_comb begin
    for (int c = 0; c < CTX; c++) begin
      order_bad[c] = live_q[c] && ($signed(low_q[c*24+:24]) > $signed(high_q[c*24+:24]));
      done_bad[c]  = acc_fsb_done[c] && (low_q[c*24+:24] != high_q[c*24+:24]);
    end
  end

  // flags NO_MODEL, UNKNOWN and ABORT carry no score
  wire ret_scored = fsb_acc_ret_valid && fsb_acc_ret_kind == 1'b0 &&
      fsb_acc_ret_flags[2:0] == 3'b000;

  // ==========================================================================
  // Bounds
  // ==========================================================================
  a_low_below_high :
  assert property (@(posedge clk) disable iff (!rst_n) order_bad == '0);

  a_done_equal :
  assert property (@(posedge clk) disable iff (!rst_n) done_bad == '0);

  a_done_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (acc_fsb_done & acc_fsb_busy) == '0);

  a_alloc_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsb_ctx_alloc_valid |-> !acc_fsb_busy[fsb_ctx_alloc_ctx]);

  // ==========================================================================
  // Retire
  // ==========================================================================
  a_retire_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      ret_scored && live_q[fsb_acc_ret_ctx] |-> acc_fsb_done[fsb_acc_ret_ctx]);

  a_one_beat_per_retire :
  assert property (@(posedge clk) disable iff (!rst_n) acc_trg_valid == $past(fsb_acc_ret_valid));

  a_decision_code :
  assert property (@(posedge clk) disable iff (!rst_n) acc_trg_valid |-> acc_trg_decision != 2'd3);

  a_unscored_none :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsb_acc_ret_valid && !ret_scored |=> acc_trg_decision == 2'd0);

  // ==========================================================================
  // Leaf writes
  // ==========================================================================
  a_write_free :
  assert property (@(posedge clk) disable iff (!rst_n) wb_fire |-> wb_free);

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
  assert property (@(posedge clk) in_reset |-> !acc_pw_ready && !acc_trg_valid);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind ofg_acc ofg_acc_chk #(
    .CTX  (CTX),
    .CTX_W(CTX_W)
) u_chk (.*);
