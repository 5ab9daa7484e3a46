// ============================================================================
// ofg_acc_chk.sv
// Assertions for score bounds and decisions
// ============================================================================

module ofg_acc_chk #(
    parameter int CTX     = 8,
    parameter int CTX_W   = 3,
    parameter int COUNT_W = 8
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire [           47:0] mdl_cfg_buy,
    input wire [           47:0] mdl_cfg_sell,
    input wire                   fsb_ctx_alloc_valid,
    input wire [      CTX_W-1:0] fsb_ctx_alloc_ctx,
    input wire                   fsb_ctx_alloc_bank,
    input wire                   fsb_ctx_alloc_live,
    input wire                   fsb_acc_abort_valid,
    input wire [      CTX_W-1:0] fsb_acc_abort_ctx,
    input wire                   acc_fsb_dec_valid,
    input wire [      CTX_W-1:0] acc_fsb_dec_ctx,
    input wire [            1:0] acc_fsb_dec_decision,
    input wire                   acc_fsb_dec_early,
    input wire [           23:0] acc_fsb_dec_score,
    input wire                   acc_fsb_score_valid,
    input wire [      CTX_W-1:0] acc_fsb_score_ctx,
    input wire [           23:0] acc_fsb_score,
    input wire [        CTX-1:0] acc_fsb_busy,
    input wire [            1:0] read_valid_q,
    input wire [    2*CTX_W-1:0] read_ctx_q,
    input wire [        CTX-1:0] dec_wait_q,
    input wire [        CTX-1:0] score_wait_q,
    input wire [     CTX*24-1:0] low_q,
    input wire [     CTX*24-1:0] high_q,
    input wire [CTX*COUNT_W-1:0] remaining_q,
    input wire                   wb_fire,
    input wire                   wb_free,
    input wire [            1:0] wb_valid_q,
    input wire                   run_q,
    input wire                   pw_valid_q,
    input wire                   mdl_pw_valid,
    input wire [            2:0] mdl_pw_table,
    input wire                   mdl_pw_bank,
    input wire [           11:0] mdl_pw_addr,
    input wire                   acc_pw_ready
);

  // Assertions sample rst_n for disable iff, which Verilator reports against
  // the asynchronous reset of the design.
  /* verilator lint_off SYNCASYNCNET */

  function automatic logic [1:0] decide(input logic [23:0] score, input logic [23:0] buy,
                                        input logic [23:0] sell);
    if ($signed(score) >= $signed(buy)) return 2'd1;
    if ($signed(score) <= $signed(sell)) return 2'd2;
    return 2'd0;
  endfunction

  // Assertions wait for the first reset, because the simulator may start
  // with random register contents and an undriven reset. A reset held low
  // from time zero has no falling edge, so a clock edge in reset also counts.
  // The formal tools start every run in reset.
  logic reset_seen;

  initial reset_seen = 1'b0;

`ifdef FORMAL
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;
`else
  always @(negedge rst_n or posedge clk) if (!rst_n) reset_seen <= 1'b1;
`endif

  wire off = !rst_n || !reset_seen;

  // ==========================================================================
  // Shadow state per allocation
  // ==========================================================================
  logic [CTX-1:0] live_q;
  logic [CTX-1:0] bank_q;
  logic [CTX-1:0] aborted_q;
  logic [CTX-1:0] decided_q;
  logic [CTX-1:0] scored_q;
  logic [CTX*2-1:0] decision_q;
  logic [CTX*24-1:0] score_q;

  wire [23:0] dec_buy = mdl_cfg_buy[bank_q[acc_fsb_dec_ctx]*24+:24];
  wire [23:0] dec_sell = mdl_cfg_sell[bank_q[acc_fsb_dec_ctx]*24+:24];
  wire [23:0] score_buy = mdl_cfg_buy[bank_q[acc_fsb_score_ctx]*24+:24];
  wire [23:0] score_sell = mdl_cfg_sell[bank_q[acc_fsb_score_ctx]*24+:24];
  wire [1:0] score_decision = decide(acc_fsb_score, score_buy, score_sell);
  wire same_ctx = acc_fsb_score_valid && acc_fsb_dec_valid && acc_fsb_score_ctx == acc_fsb_dec_ctx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q     <= '0;
      bank_q     <= '0;
      aborted_q  <= '0;
      decided_q  <= '0;
      scored_q   <= '0;
      decision_q <= '0;
      score_q    <= '0;
    end else begin
      if (fsb_acc_abort_valid) begin
        aborted_q[fsb_acc_abort_ctx] <= 1'b1;
      end
      if (acc_fsb_dec_valid) begin
        decided_q[acc_fsb_dec_ctx] <= 1'b1;
        decision_q[acc_fsb_dec_ctx*2+:2] <= acc_fsb_dec_decision;
      end
      if (acc_fsb_score_valid) begin
        scored_q[acc_fsb_score_ctx] <= 1'b1;
        score_q[acc_fsb_score_ctx*24+:24] <= acc_fsb_score;
      end
      if (fsb_ctx_alloc_valid) begin
        live_q[fsb_ctx_alloc_ctx]    <= fsb_ctx_alloc_live;
        bank_q[fsb_ctx_alloc_ctx]    <= fsb_ctx_alloc_bank;
        aborted_q[fsb_ctx_alloc_ctx] <= 1'b0;
        decided_q[fsb_ctx_alloc_ctx] <= 1'b0;
        scored_q[fsb_ctx_alloc_ctx]  <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Conditions
  // ==========================================================================
  logic [CTX-1:0] order_bad;
  logic [CTX-1:0] done_bad;

  always_comb begin
    for (int c = 0; c < CTX; c++) begin
      order_bad[c] = live_q[c] && ($signed(low_q[c*24+:24]) > $signed(high_q[c*24+:24]));
      done_bad[c] = live_q[c] && remaining_q[c*COUNT_W+:COUNT_W] == '0 &&
          low_q[c*24+:24] != high_q[c*24+:24];
    end
  end

  // one decision per allocation, only for a live context not aborted earlier
  wire dec_twice = acc_fsb_dec_valid && (decided_q[acc_fsb_dec_ctx] ||
      aborted_q[acc_fsb_dec_ctx] || !live_q[acc_fsb_dec_ctx]);

  // a live context is decided or aborted before it is allocated again
  wire dec_lost = fsb_ctx_alloc_valid && live_q[fsb_ctx_alloc_ctx] &&
      !decided_q[fsb_ctx_alloc_ctx] && !aborted_q[fsb_ctx_alloc_ctx] &&
      !(acc_fsb_dec_valid && acc_fsb_dec_ctx == fsb_ctx_alloc_ctx);

  wire score_twice = acc_fsb_score_valid &&
      (scored_q[acc_fsb_score_ctx] || !live_q[acc_fsb_score_ctx]);

  // Every decision, early or not, equals the decision on the completed score,
  // whichever of the two leaves first.
  wire early_at_score = acc_fsb_score_valid && decided_q[acc_fsb_score_ctx] &&
      decision_q[acc_fsb_score_ctx*2+:2] != score_decision;
  wire early_at_dec = acc_fsb_dec_valid && scored_q[acc_fsb_dec_ctx] &&
      acc_fsb_dec_decision != decide(
      score_q[acc_fsb_dec_ctx*24+:24], dec_buy, dec_sell
  );
  wire early_same = same_ctx && acc_fsb_dec_decision != score_decision;

  // a full-score decision carries the score
  wire full_score_bad = acc_fsb_dec_valid && !acc_fsb_dec_early &&
      ((scored_q[acc_fsb_dec_ctx] && acc_fsb_dec_score != score_q[acc_fsb_dec_ctx*24+:24]) ||
       (same_ctx && acc_fsb_dec_score != acc_fsb_score));

  // the bound carried by an early decision clears its threshold
  wire early_bound_bad = acc_fsb_dec_valid && acc_fsb_dec_early &&
      ((acc_fsb_dec_decision == 2'd1 && $signed(
      acc_fsb_dec_score
  ) < $signed(
      dec_buy
  )) || (acc_fsb_dec_decision == 2'd2 && $signed(
      acc_fsb_dec_score
  ) > $signed(
      dec_sell
  )) || (acc_fsb_dec_decision == 2'd0 && $signed(
      acc_fsb_dec_score
  ) <= $signed(
      dec_sell
  )) || acc_fsb_dec_decision == 2'd3);

  wire alloc_busy = fsb_ctx_alloc_valid && acc_fsb_busy[fsb_ctx_alloc_ctx];

  // busy, registered a cycle ahead, against the state it stands for
  logic [CTX-1:0] busy_terms;

  always_comb begin
    busy_terms = dec_wait_q | score_wait_q;
    if (read_valid_q[0]) busy_terms[read_ctx_q[0+:CTX_W]] = 1'b1;
    if (read_valid_q[1]) busy_terms[read_ctx_q[CTX_W+:CTX_W]] = 1'b1;
  end

  // ==========================================================================
  // Profile writes
  // ==========================================================================
  // A beat copied while ready is new unless the bus has held it since an
  // earlier copy. Each new leaf beat is owed one write, paid when its second
  // word leaves the buffer.
  logic pw_seen_q;
  logic [15:0] pw_seen_key_q;
  logic [2:0] pw_owed_q;
  logic pw_new_q;
  logic pw_idle_q;

  wire [15:0] pw_bus_key = {mdl_pw_table, mdl_pw_bank, mdl_pw_addr};
  wire pw_new = mdl_pw_valid && acc_pw_ready && mdl_pw_table == 3'd5 &&
      !(pw_seen_q && pw_bus_key == pw_seen_key_q);
  wire pw_paid = wb_fire && wb_valid_q != 2'b11;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pw_seen_q     <= 1'b0;
      pw_seen_key_q <= '0;
      pw_owed_q     <= '0;
      pw_new_q      <= 1'b0;
      pw_idle_q     <= 1'b0;
    end else begin
      if (!mdl_pw_valid) begin
        pw_seen_q <= 1'b0;
      end else if (acc_pw_ready) begin
        pw_seen_q     <= 1'b1;
        pw_seen_key_q <= pw_bus_key;
      end
      pw_owed_q <= pw_owed_q + 3'(pw_new) - 3'(pw_paid);
      pw_new_q  <= pw_new;
      pw_idle_q <= run_q && !pw_valid_q && wb_valid_q == 2'b00;
    end
  end

  // no write without a beat owed, and the copy and buffer hold two at most
  wire pw_write_twice = pw_paid && pw_owed_q == '0;
  wire pw_owed_over = pw_owed_q > 3'd2;

  // a ready acc owes nothing but the beat it copied in the cycle before
  wire pw_ready_owes = acc_pw_ready && !pw_new_q && pw_owed_q != '0;

  // with nothing in hand a cycle earlier, ready is high whatever the bus holds
  wire pw_ready_dropped = pw_idle_q && !acc_pw_ready;

  // ==========================================================================
  // Concurrent assertions
  // ==========================================================================
`ifndef FORMAL
  a_low_below_high :
  assert property (@(posedge clk) disable iff (off) order_bad == '0);

  a_done_equal :
  assert property (@(posedge clk) disable iff (off) done_bad == '0);

  a_alloc_idle :
  assert property (@(posedge clk) disable iff (off) !alloc_busy);

  a_busy_terms :
  assert property (@(posedge clk) disable iff (off) acc_fsb_busy == busy_terms);

  a_one_decision :
  assert property (@(posedge clk) disable iff (off) !dec_twice);

  a_decision_owed :
  assert property (@(posedge clk) disable iff (off) !dec_lost);

  a_one_score :
  assert property (@(posedge clk) disable iff (off) !score_twice);

  a_early_agrees :
  assert property (@(posedge clk) disable iff (off)
      !early_at_score && !early_at_dec && !early_same);

  a_full_score :
  assert property (@(posedge clk) disable iff (off) !full_score_bad);

  a_early_bound :
  assert property (@(posedge clk) disable iff (off) !early_bound_bad);

  a_write_free :
  assert property (@(posedge clk) disable iff (off) wb_fire |-> wb_free);

  a_pw_write_once :
  assert property (@(posedge clk) disable iff (off) !pw_write_twice && !pw_owed_over);

  a_pw_ready_settled :
  assert property (@(posedge clk) disable iff (off) !pw_ready_owes);

  a_pw_ready_from_state :
  assert property (@(posedge clk) disable iff (off) !pw_ready_dropped);

  // Outputs are checked from the second clock edge in reset, because the
  // simulator may order the first edge's reset against the sampling.
  logic reset_held;

  initial reset_held = 1'b0;

  always @(posedge clk) reset_held <= reset_seen && !rst_n;

  a_ready_reset :
  assert property (@(posedge clk)
      reset_held && !rst_n |-> !acc_pw_ready && !acc_fsb_dec_valid && !acc_fsb_score_valid);

  // ==========================================================================
  // Immediate twins for the formal tools
  // ==========================================================================
`else
  always @(*) begin
    if (!off) begin
      f_low_below_high : assert (order_bad == '0);
      f_done_equal : assert (done_bad == '0);
      f_alloc_idle : assert (!alloc_busy);
      f_busy_terms : assert (acc_fsb_busy == busy_terms);
      f_one_decision : assert (!dec_twice);
      f_decision_owed : assert (!dec_lost);
      f_one_score : assert (!score_twice);
      f_early_agrees : assert (!early_at_score && !early_at_dec && !early_same);
      f_full_score : assert (!full_score_bad);
      f_early_bound : assert (!early_bound_bad);
      f_write_free : assert (!wb_fire || wb_free);
      f_pw_write_once : assert (!pw_write_twice && !pw_owed_over);
      f_pw_ready_settled : assert (!pw_ready_owes);
      f_pw_ready_from_state : assert (!pw_ready_dropped);
    end
  end
`endif

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind ofg_acc ofg_acc_chk #(
    .CTX    (CTX),
    .CTX_W  (CTX_W),
    .COUNT_W(COUNT_W)
) u_chk (.*);
