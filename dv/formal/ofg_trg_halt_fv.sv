// ============================================================================
// ofg_trg_halt_fv.sv
// Formal harness of the trigger kill switch
// ============================================================================

module ofg_trg_halt_fv (
    input wire         clk,
    input wire         rst_n,
    input wire         fsb_trg_valid,
    input wire         fsb_trg_kind,
    input wire [  1:0] fsb_trg_decision,
    input wire         fsb_trg_early,
    input wire [ 23:0] fsb_trg_score,
    input wire [ 31:0] fsb_trg_seq,
    input wire [ 11:0] fsb_trg_slot,
    input wire [  5:0] fsb_trg_rgroup,
    input wire         fsb_trg_mapped,
    input wire         fsb_trg_enable,
    input wire [  5:0] fsb_trg_flags,
    input wire [ 15:0] fsb_trg_epoch,
    input wire [ 38:0] fsb_trg_stamp,
    input wire [  7:0] fsb_trg_frame,
    input wire         fsb_trg_ok,
    input wire         csr_trg_halt,
    input wire         csr_trg_cmd_valid,
    input wire [255:0] csr_cmd_desc,
    input wire         csr_trg_sts_ready,
    input wire         m_axis_tready
);

  localparam [1:0] TRIGGER = 2'd1;
  localparam [1:0] CONFIRM = 2'd2;
  localparam [1:0] CANCEL = 2'd3;

  localparam integer EV_SENT = 0;
  localparam integer EV_HALTED = 1;
  localparam integer EV_CANCEL = 7;

  // ==========================================================================
  // Design
  // ==========================================================================
  wire         trg_csr_cmd_ready;
  wire         trg_csr_sts_valid;
  wire [ 31:0] trg_csr_sts_word;
  wire [  7:0] trg_csr_event;
  wire [127:0] m_axis_tdata;
  wire         m_axis_tvalid;
  wire         m_axis_tlast;

  ofg_trg u_trg (
      .clk              (clk),
      .rst_n            (rst_n),
      .fsb_trg_valid    (fsb_trg_valid),
      .fsb_trg_kind     (fsb_trg_kind),
      .fsb_trg_decision (fsb_trg_decision),
      .fsb_trg_early    (fsb_trg_early),
      .fsb_trg_score    (fsb_trg_score),
      .fsb_trg_seq      (fsb_trg_seq),
      .fsb_trg_slot     (fsb_trg_slot),
      .fsb_trg_rgroup   (fsb_trg_rgroup),
      .fsb_trg_mapped   (fsb_trg_mapped),
      .fsb_trg_enable   (fsb_trg_enable),
      .fsb_trg_flags    (fsb_trg_flags),
      .fsb_trg_epoch    (fsb_trg_epoch),
      .fsb_trg_stamp    (fsb_trg_stamp),
      .fsb_trg_frame    (fsb_trg_frame),
      .fsb_trg_ok       (fsb_trg_ok),
      .csr_trg_halt     (csr_trg_halt),
      .csr_trg_cmd_valid(csr_trg_cmd_valid),
      .trg_csr_cmd_ready(trg_csr_cmd_ready),
      .csr_cmd_desc     (csr_cmd_desc),
      .trg_csr_sts_valid(trg_csr_sts_valid),
      .csr_trg_sts_ready(csr_trg_sts_ready),
      .trg_csr_sts_word (trg_csr_sts_word),
      .trg_csr_event    (trg_csr_event),
      .m_axis_tdata     (m_axis_tdata),
      .m_axis_tvalid    (m_axis_tvalid),
      .m_axis_tready    (m_axis_tready),
      .m_axis_tlast     (m_axis_tlast)
  );

  // ==========================================================================
  // Stream observation
  // ==========================================================================
  wire [1:0] kind = m_axis_tdata[127:126];
  wire handover = m_axis_tvalid && m_axis_tready;
  wire stalled = m_axis_tvalid && !m_axis_tready;
  wire trigger_handover = handover && kind == TRIGGER;
  wire close_handover = handover && (kind == CONFIRM || kind == CANCEL);

  wire candidate = fsb_trg_valid && !fsb_trg_kind && (fsb_trg_decision == 2'd1 || fsb_trg_decision == 2'd2);
  wire refused_halted = candidate && csr_trg_halt;

  wire [127:0] candidate_record = {
    TRIGGER,
    fsb_trg_decision,
    fsb_trg_early,
    fsb_trg_slot,
    fsb_trg_seq,
    fsb_trg_score,
    fsb_trg_epoch,
    fsb_trg_stamp
  };

  reg         halt_q;
  reg         stalled_q;
  reg         held_q;
  reg [127:0] data_q;

  // a record stalled in the halt's first cycle may stay presented
  wire halt_first = csr_trg_halt && !halt_q;
  wire new_record = m_axis_tvalid && !stalled_q;
  wire new_trigger = new_record && kind == TRIGGER;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halt_q    <= 1'b0;
      stalled_q <= 1'b0;
      held_q    <= 1'b0;
    end else begin
      halt_q    <= csr_trg_halt;
      stalled_q <= stalled;
      held_q    <= csr_trg_halt && stalled && (halt_first || held_q);
    end
  end

  always @(posedge clk) begin
    data_q <= m_axis_tdata;
  end

  // ==========================================================================
  // Admission shadow
  // ==========================================================================
  // Every candidate outside a halt is either refused, with one refusal event
  // in the next cycle, or admitted. An admitted trigger is presented in the
  // next cycle or waits behind the stalled confirm or cancel.
  reg         offered_q;
  reg [127:0] offered_record_q;
  reg         waiting_q;
  reg [127:0] waiting_record_q;

  wire admitted_prev = offered_q && !(|trg_csr_event[6:2]);
  wire waiting = stalled_q && ((waiting_q && !halt_q) || admitted_prev);
  wire [127:0] waiting_record = (waiting_q && !halt_q) ? waiting_record_q : offered_record_q;
  wire withdrawn = waiting && csr_trg_halt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offered_q <= 1'b0;
      waiting_q <= 1'b0;
    end else begin
      offered_q <= candidate && !csr_trg_halt;
      waiting_q <= waiting;
    end
  end

  always @(posedge clk) begin
    offered_record_q <= candidate_record;
    waiting_record_q <= waiting_record;
  end

  // ==========================================================================
  // Halted and handshake events
  // ==========================================================================
  // One halted event a cycle, and a withdrawal that meets a halted refusal is
  // counted in the first later cycle without one.
  reg halted_owed_q;
  reg halted_event_q;
  reg sent_event_q;
  reg cancel_event_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halted_owed_q  <= 1'b0;
      halted_event_q <= 1'b0;
      sent_event_q   <= 1'b0;
      cancel_event_q <= 1'b0;
    end else begin
      halted_owed_q  <= refused_halted && (withdrawn || halted_owed_q);
      halted_event_q <= refused_halted || withdrawn || halted_owed_q;
      sent_event_q   <= trigger_handover;
      cancel_event_q <= handover && kind == CANCEL;
    end
  end

  // ==========================================================================
  // Records owed
  // ==========================================================================
  // Triggers handed over less the confirms and cancels handed over.
  reg [6:0] left_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_q <= 7'd0;
    end else begin
      left_q <= left_q + {6'd0, trigger_handover} - {6'd0, close_handover};
    end
  end

  // ==========================================================================
  // Invariants on the unit
  // ==========================================================================
  wire [6:0] table_count = u_trg.alloc_ptr_q - u_trg.send_ptr_q;
  wire [6:0] fetched = u_trg.fetch_ptr_q - u_trg.send_ptr_q;
  wire stage_close = u_trg.out_valid_q && !u_trg.out_trigger_q;
  wire stage_trigger = u_trg.out_valid_q && u_trg.out_trigger_q;
  wire [6:0] in_flight = {5'd0, u_trg.pf_count_q} + {6'd0, u_trg.rd_pending_q} + {6'd0, stage_close};

  // ==========================================================================
  // Properties
  // ==========================================================================
  reg init_q = 1'b1;

  always @(posedge clk) init_q <= 1'b0;

  always @(*) begin
    assume (rst_n == !init_q);
    if (!init_q) begin
      // kill switch
      f_halt_no_trigger : assert (!(csr_trg_halt && !halt_first && m_axis_tvalid && !held_q && kind == TRIGGER));
      f_halt_no_handover : assert (!(csr_trg_halt && !halt_first && trigger_handover && !held_q));
      f_halt_no_confirm : assert (!(csr_trg_halt && !halt_first && m_axis_tvalid && !held_q && kind == CONFIRM));
      f_axis_hold : assert (!stalled_q || (m_axis_tvalid && m_axis_tdata == data_q));

      // withdrawal
      f_trigger_source : assert (new_trigger == (!stalled_q && ((waiting_q && !halt_q) || admitted_prev)));
      f_trigger_record : assert (!new_trigger || m_axis_tdata == waiting_record);
      f_halted_once : assert (trg_csr_event[EV_HALTED] == halted_event_q);
      f_halted_apart : assert (!(withdrawn && halted_owed_q));
      f_sent_event : assert (trg_csr_event[EV_SENT] == sent_event_q);
      f_cancel_event : assert (trg_csr_event[EV_CANCEL] == cancel_event_q);
      f_close_owed : assert (!close_handover || left_q != 7'd0);

      // induction strengthening
      f_wait_shadow : assert (u_trg.wait_valid_q == waiting);
      f_wait_record : assert (!waiting || u_trg.wait_data_q == waiting_record);
      f_owed_shadow : assert (u_trg.halted_owed_q == {1'b0, halted_owed_q});
      f_stage_kind : assert (!m_axis_tvalid || ((kind == TRIGGER) == u_trg.out_trigger_q && kind != 2'd0));
      f_stage_cancel : assert (!stage_close || u_trg.out_cancel_q == (kind == CANCEL));
      f_table_count : assert (table_count == left_q + {6'd0, stage_trigger} + {6'd0, waiting});
      f_table_bound : assert (table_count <= 7'd64 && left_q <= 7'd64);
      f_fetched : assert (fetched == in_flight && fetched <= left_q + {6'd0, stage_trigger});
      f_prefetch : assert ({1'b0, u_trg.pf_count_q} + {1'b0, u_trg.rd_pending_q} <= 3'd2);
    end
  end

endmodule
