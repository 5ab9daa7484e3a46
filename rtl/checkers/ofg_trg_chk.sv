// ============================================================================
// ofg_trg_chk.sv
// Assertions for trigger admission and records
// ============================================================================

module ofg_trg_chk (
    input wire         clk,
    input wire         rst_n,
    input wire [127:0] m_axis_tdata,
    input wire         m_axis_tvalid,
    input wire         m_axis_tready,
    input wire         m_axis_tlast,
    input wire         csr_trg_halt,
    input wire         fsb_trg_valid,
    input wire         fsb_trg_kind,
    input wire [  1:0] fsb_trg_decision,
    // only the halted event is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [  7:0] trg_csr_event,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire         trg_csr_sts_valid,
    input wire         csr_trg_sts_ready,
    input wire [ 31:0] trg_csr_sts_word,
    input wire         cmd_accept,
    input wire         admit,
    input wire [  5:0] fsb_trg_rgroup,
    input wire         trigger_hs,
    input wire         close_hs,
    input wire         stage_trigger,
    input wire         wait_valid_q,
    input wire [  5:0] wait_group_q,
    input wire [127:0] wait_data_q,
    input wire         beat_frame_end,
    input wire [  5:0] out_group_q,
    input wire [  6:0] table_count,
    input wire [  6:0] alloc_ptr_q,
    input wire [  6:0] fetch_ptr_q,
    input wire         fetch,
    input wire [  1:0] halted_owed_q,
    input wire [ 63:0] entry_open_q,
    input wire [ 63:0] entry_match,
    input wire [519:0] bucket_tokens,
    input wire [519:0] bucket_fraction,
    input wire [519:0] bucket_sigma,
    input wire [519:0] bucket_num,
    input wire [519:0] bucket_den,
    input wire [ 64:0] bucket_set
);

  localparam int REGS = 65;
  localparam int GLOBAL = 64;

  // ==========================================================================
  // First reset
  // ==========================================================================
  // Assertions wait for the first reset, because the simulator may start
  // with random register contents and with rst_n high until the first
  // edge. A reset held low from time zero has no falling edge, so a clock
  // edge in reset also counts.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(negedge rst_n or posedge clk) if (!rst_n) reset_seen <= 1'b1;

  wire off = !rst_n || !reset_seen;

  // ==========================================================================
  // Trigger stream
  // ==========================================================================
`ifndef FORMAL
  a_axis_hold :
  assert property (@(posedge clk) disable iff (off)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ));

  a_axis_last :
  assert property (@(posedge clk) disable iff (off) m_axis_tvalid |-> m_axis_tlast);

  a_axis_kind :
  assert property (@(posedge clk) disable iff (off)
      m_axis_tvalid |-> m_axis_tdata[127:126] != 2'd0 && m_axis_tdata[125:124] != 2'd0
                        && m_axis_tdata[125:124] != 2'd3);
`endif

  // ==========================================================================
  // Waiting trigger
  // ==========================================================================
`ifndef FORMAL
  a_wait_behind_close :
  assert property (@(posedge clk) disable iff (off)
      wait_valid_q |-> m_axis_tvalid && !stage_trigger);

  a_wait_hold :
  assert property (@(posedge clk) disable iff (off)
      wait_valid_q && !m_axis_tready && !csr_trg_halt |=> wait_valid_q && $stable(
      wait_data_q
  ) && $stable(
      wait_group_q
  ));

  // the waiting trigger is the next record presented, whatever else is queued
  a_wait_next :
  assert property (@(posedge clk) disable iff (off)
      wait_valid_q && close_hs && !csr_trg_halt |=> !wait_valid_q && stage_trigger && m_axis_tdata == $past(
      wait_data_q
  ) && out_group_q == $past(
      wait_group_q
  ));
`endif

  // The waiting trigger is the newest allocation, and its entry is not
  // fetched while it waits, so a halt frees it by stepping the pointer back.
  logic [6:0] newest_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      newest_q <= '0;
    end else if (admit) begin
      newest_q <= alloc_ptr_q;
    end
  end

`ifndef FORMAL
  a_wait_newest :
  assert property (@(posedge clk) disable iff (off) wait_valid_q |-> alloc_ptr_q == newest_q + 7'd1);

  a_wait_not_fetched :
  assert property (@(posedge clk) disable iff (off) wait_valid_q && fetch |-> fetch_ptr_q != newest_q);

  a_halt_withdraws :
  assert property (@(posedge clk) disable iff (off) csr_trg_halt |=> !wait_valid_q);

  a_withdraw_frees :
  assert property (@(posedge clk) disable iff (off)
      wait_valid_q && csr_trg_halt |=> alloc_ptr_q == $past(
      newest_q
  ));
`endif

  // ==========================================================================
  // Cover points
  // ==========================================================================
`ifndef FORMAL
  c_trg_trigger_behind_close :
  cover property (@(posedge clk) disable iff (off) wait_valid_q && close_hs);

  c_trg_halt_trigger_waiting :
  cover property (@(posedge clk) disable iff (off) $rose(csr_trg_halt) && wait_valid_q);
`endif

  // ==========================================================================
  // Outstanding table
  // ==========================================================================
`ifndef FORMAL
  a_table_bound :
  assert property (@(posedge clk) disable iff (off) table_count <= 7'd64);

  a_table_alloc :
  assert property (@(posedge clk) disable iff (off) admit |-> table_count < 7'd64);

  // a frame end resolves the open entries of its own frame and no other
  logic        frame_end_q;
  logic [63:0] resolving_q;
  logic [63:0] staying_q;

  always_ff @(posedge clk) begin
    frame_end_q <= beat_frame_end && !csr_trg_halt;
    resolving_q <= entry_open_q & entry_match;
    staying_q   <= entry_open_q & ~entry_match;
  end

  a_frame_tag :
  assert property (@(posedge clk) disable iff (off)
      frame_end_q |-> (entry_open_q & resolving_q) == 64'd0 && (staying_q & ~entry_open_q) == 64'd0);

  a_halt_no_admit :
  assert property (@(posedge clk) disable iff (off) csr_trg_halt |-> !admit);

  a_halt_resolves :
  assert property (@(posedge clk) disable iff (off) csr_trg_halt |=> entry_open_q == 64'd0);

  // a record newly presented after a halt cycle is never a confirm
  a_halt_no_confirm :
  assert property (@(posedge clk) disable iff (off)
      csr_trg_halt && !(m_axis_tvalid && !m_axis_tready)
      |=> !(m_axis_tvalid && m_axis_tdata[127:126] == 2'd2));

  // no trigger record is newly presented while the engine is halted
  a_halt_no_trigger :
  assert property (@(posedge clk) disable iff (off)
      csr_trg_halt && !(m_axis_tvalid && !m_axis_tready)
      |=> !(m_axis_tvalid && m_axis_tdata[127:126] == 2'd1));
`endif

  // One confirm or cancel per trigger, in trigger order. Every trigger that
  // completes its handshake is queued, and each confirm or cancel must name
  // the oldest trigger still without one.
  localparam int SENT = 128;

  logic [100:0] sent_q[SENT];
  int unsigned triggers_sent;
  int unsigned closes_sent;

  // side, slot, sequence, epoch and stamp of a record
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [100:0] identity(input logic [127:0] record);
    return {record[125:124], record[122:79], record[54:0]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      triggers_sent <= 0;
      closes_sent   <= 0;
    end else begin
      if (trigger_hs) begin
        sent_q[triggers_sent%SENT] <= identity(m_axis_tdata);
        triggers_sent <= triggers_sent + 1;
      end
      if (close_hs) begin
        closes_sent <= closes_sent + 1;
      end
    end
  end

  wire close_early = close_hs && closes_sent >= triggers_sent;
  wire [100:0] close_identity = identity(m_axis_tdata);
  wire close_wrong = close_hs && closes_sent < triggers_sent &&
      close_identity != sent_q[closes_sent%SENT];

`ifndef FORMAL
  a_close_after_trigger :
  assert property (@(posedge clk) disable iff (off) !close_early);

  a_close_in_order :
  assert property (@(posedge clk) disable iff (off) !close_wrong);

  a_close_score_zero :
  assert property (@(posedge clk) disable iff (off)
      close_hs |-> m_axis_tdata[78:55] == 24'd0 && !m_axis_tdata[123]);

  // Every entry belongs to a trigger that is presented, waiting or sent
  // without its confirm or cancel. A withdrawn trigger gives its entry back
  // and is never counted as sent, so it is owed no record.
  a_table_triggers :
  assert property (@(posedge clk) disable iff (off)
      table_count == 7'(triggers_sent - closes_sent) + 7'(stage_trigger) + 7'(wait_valid_q));
`endif

  // ==========================================================================
  // Halted events
  // ==========================================================================
  // Every decision refused by the halt and every withdrawn trigger is counted
  // once. The event output carries one a cycle, and the carry drains in the
  // first cycle with no halted refusal.
  wire         halted_refusal = csr_trg_halt && fsb_trg_valid && fsb_trg_kind == 1'b0 &&
      (fsb_trg_decision == 2'd1 || fsb_trg_decision == 2'd2);
  int unsigned halted_due;
  int unsigned halted_counted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halted_due     <= 0;
      halted_counted <= 0;
    end else begin
      halted_due     <= halted_due + 32'(halted_refusal) + 32'(wait_valid_q && csr_trg_halt);
      halted_counted <= halted_counted + 32'(trg_csr_event[1]);
    end
  end

`ifndef FORMAL
  a_halted_once :
  assert property (@(posedge clk) disable iff (off)
      halted_due - halted_counted == 32'(halted_owed_q) + 32'(trg_csr_event[1]));

  a_halted_carry_bound :
  assert property (@(posedge clk) disable iff (off) halted_owed_q <= 2'd1);

  a_halted_carry :
  assert property (@(posedge clk) disable iff (off) !halted_refusal |=> halted_owed_q == 2'd0);
`endif

  // ==========================================================================
  // Commands
  // ==========================================================================
  int cmd_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_open <= 0;
    end else begin
      cmd_open <= cmd_open + (cmd_accept ? 1 : 0) - (trg_csr_sts_valid && csr_trg_sts_ready ? 1 : 0);
    end
  end

`ifndef FORMAL
  a_cmd_status :
  assert property (@(posedge clk) disable iff (off) cmd_open >= 0 && cmd_open <= 1);

  a_sts_hold :
  assert property (@(posedge clk) disable iff (off)
      trg_csr_sts_valid && !csr_trg_sts_ready |=> trg_csr_sts_valid && $stable(
      trg_csr_sts_word
  ));
`endif

  // ==========================================================================
  // Regulators
  // ==========================================================================
  // Per regulator, deficit tracks max(den * A - num * t) over windows ending
  // now, so deficit <= den * sigma is the sigma + rho * t bound on the stream.
  // It restarts at reg_set, and a trigger that was presented, waiting or
  // admitted before that reg_set is left out of the count. A halt that
  // withdraws that trigger ends the exception, because it takes no token.
  for (genvar r = 0; r < REGS; r++) begin : g_reg
    wire  [ 7:0] tokens = bucket_tokens[r*8+:8];
    wire  [ 7:0] fraction = bucket_fraction[r*8+:8];
    wire  [ 7:0] sigma = bucket_sigma[r*8+:8];
    wire  [ 7:0] num = bucket_num[r*8+:8];
    wire  [ 7:0] den = bucket_den[r*8+:8];
    wire         draws = (r == GLOBAL) ? 1'b1 : (out_group_q == r[5:0]);
    wire         wait_draws = wait_valid_q && (r == GLOBAL || wait_group_q == r[5:0]);
    wire         take = trigger_hs && draws;
    wire         withdrawn = wait_draws && csr_trg_halt;

    logic [19:0] deficit;
    logic        settle;

    wire         owed = (stage_trigger && draws) || wait_draws;
    wire  [19:0] credit_used = deficit + 20'(den) * 20'(tokens) + 20'(fraction);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        deficit <= '0;
        settle  <= 1'b0;
      end else if (bucket_set[r]) begin
        deficit <= '0;
        settle  <= (stage_trigger && draws && !trigger_hs) || (wait_draws && !withdrawn) ||
                   (admit && (r == GLOBAL || fsb_trg_rgroup == r[5:0]));
      end else begin
        if ((take || withdrawn) && settle) begin
          settle <= 1'b0;
        end
        if (deficit + ((take && !settle) ? {12'd0, den} : 20'd0) > {12'd0, num}) begin
          deficit <= deficit + ((take && !settle) ? {12'd0, den} : 20'd0) - {12'd0, num};
        end else begin
          deficit <= '0;
        end
      end
    end

`ifndef FORMAL
    a_tokens_sigma :
    assert property (@(posedge clk) disable iff (off) tokens <= sigma);

    a_fraction_zero :
    assert property (@(posedge clk) disable iff (off) tokens == sigma |-> fraction == 8'd0);

    a_fraction_den :
    assert property (@(posedge clk) disable iff (off) fraction < den || fraction == 8'd0);

    a_rate_args :
    assert property (@(posedge clk) disable iff (off) den != 8'd0 && num <= den);

    a_stream_bound :
    assert property (@(posedge clk) disable iff (off) deficit <= 20'(den) * 20'(sigma));

    // the bound is inductive with the bucket's own credit counted in
    a_stream_credit :
    assert property (@(posedge clk) disable iff (off) credit_used <= 20'(den) * 20'(sigma));

    a_owed_token :
    assert property (@(posedge clk) disable iff (off) owed && !settle |-> tokens != 8'd0);
`else
    always @(*) begin
      if (rst_n) begin
        f_stream_bound : assert (deficit <= 20'(den) * 20'(sigma));
        f_stream_credit : assert (credit_used <= 20'(den) * 20'(sigma));
        f_owed_token : assert (!owed || settle || tokens != 8'd0);
      end
    end
`endif
  end

  // ==========================================================================
  // Immediate twins for the formal tools
  // ==========================================================================
`ifdef FORMAL
  always @(*) begin
    if (rst_n) begin
      f_close_after_trigger : assert (!close_early);
      f_close_in_order : assert (!close_wrong);
    end
  end
`endif

endmodule

bind ofg_trg ofg_trg_chk u_chk (.*);
