// ============================================================================
// ofg_cover.sv
// Cover points of the Verification Plan
// ============================================================================

module ofg_cover (
    input wire clk,
    input wire rst_n,

    // receive and messages
    // A /S/ inside a frame starts the next one while rx_busy stays high, so
    // frame starts come from the framer and not from a rise of rx_busy.
    input wire        frame_start,
    input wire [ 9:0] rx_csr_event,
    input wire [31:0] msg_mdl_seq,
    input wire        msg_fsb_alloc_valid,
    input wire        fsb_msg_alloc_ready,
    input wire [ 2:0] fsb_msg_alloc_ctx,
    input wire [ 7:0] msg_fsb_alloc_frame,
    input wire [ 5:0] msg_fsb_alloc_flags,
    input wire        msg_fsb_ann_valid,
    input wire        fsb_msg_ann_ready,
    input wire        msg_fsb_end_valid,
    input wire [ 2:0] msg_fsb_end_ctx,
    input wire [ 5:0] msg_fsb_end_flags,

    // instrument map results
    input wire        ist_fsb_map_valid,
    input wire [ 2:0] ist_fsb_map_ctx,
    input wire [11:0] ist_fsb_map_slot,
    input wire        ist_fsb_map_mapped,
    input wire        ist_slot_hazard,

    // contexts and decisions
    input wire       fsb_ctx_alloc_valid,
    input wire [2:0] fsb_ctx_alloc_ctx,
    input wire       acc_fsb_dec_valid,
    input wire [2:0] acc_fsb_dec_ctx,
    input wire [1:0] acc_fsb_dec_decision,
    input wire       acc_fsb_dec_early,
    input wire       fsb_acc_abort_valid,
    input wire [2:0] fsb_acc_abort_ctx,

    // decision stream
    input wire        fsb_trg_valid,
    input wire        fsb_trg_kind,
    input wire [ 1:0] fsb_trg_decision,
    input wire [31:0] fsb_trg_seq,
    input wire        fsb_trg_ok,

    // canary port
    input wire       mdl_fsb_cny_alloc_valid,
    input wire       fsb_mdl_cny_alloc_ready,
    input wire       mdl_fsb_cny_ann_valid,
    input wire       fsb_cny_take,
    input wire       mdl_fsb_cny_land_valid,
    input wire [2:0] mdl_fsb_cny_land_ctx,
    input wire       mdl_fsb_cny_end_valid,
    input wire [5:0] mdl_fsb_cny_end_flags,

    // bank switch
    input wire        mdl_switch_now,
    input wire        mdl_armed_next,
    input wire [ 3:0] mdl_armed_op,
    input wire [31:0] mdl_armed_target,
    input wire        mdl_active_bank,
    input wire [ 3:0] mdl_holders_0,
    input wire [ 3:0] mdl_holders_1,
    input wire        mdl_csr_sts_valid,
    input wire        csr_mdl_sts_ready,
    input wire [31:0] mdl_csr_sts_word,

    // triggers and regulators
    input wire         csr_trg_halt,
    input wire [  7:0] trg_csr_event,
    input wire         trg_cmd_apply,
    input wire [  6:0] trg_cmd_index,
    input wire [  7:0] trg_cmd_sigma,
    input wire [519:0] trg_bucket_tokens,
    input wire         trg_trigger_hs,
    input wire [  5:0] trg_out_group,
    input wire [ 63:0] trg_entry_open,
    input wire [ 63:0] trg_entry_match,
    input wire [127:0] m_axis_tdata,
    input wire         m_axis_tvalid,
    input wire         m_axis_tready,

    // host ports and log
    input wire       cmd_refused,
    input wire       m_axi_arvalid,
    input wire       m_axi_arready,
    input wire       m_axi_rvalid,
    input wire       m_axi_rready,
    input wire       m_axi_rlast,
    input wire [2:0] log_csr_event
);

  `include "ofg_params.vh"
  `include "ofg_regs.vh"

  localparam int CONTEXTS = 8;
  localparam int GLOBAL = 64;

  // ==========================================================================
  // Context history
  // ==========================================================================
  logic [CONTEXTS-1:0] decided_q;
  logic [CONTEXTS-1:0] decided_early_q;
  logic [CONTEXTS-1:0] map_done_q;
  logic [CONTEXTS-1:0] vector_landed_q;
  logic [7:0] frame_q[CONTEXTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decided_q       <= '0;
      decided_early_q <= '0;
      map_done_q      <= '0;
      vector_landed_q <= '0;
    end else begin
      if (acc_fsb_dec_valid) begin
        decided_q[acc_fsb_dec_ctx]       <= 1'b1;
        decided_early_q[acc_fsb_dec_ctx] <= acc_fsb_dec_early;
      end
      if (ist_fsb_map_valid) begin
        map_done_q[ist_fsb_map_ctx] <= 1'b1;
      end
      if (mdl_fsb_cny_land_valid) begin
        vector_landed_q[mdl_fsb_cny_land_ctx] <= 1'b1;
      end

      // allocation last, so a context reused in the cycle starts clean
      if (fsb_ctx_alloc_valid) begin
        decided_q[fsb_ctx_alloc_ctx]       <= 1'b0;
        decided_early_q[fsb_ctx_alloc_ctx] <= 1'b0;
        map_done_q[fsb_ctx_alloc_ctx]      <= 1'b0;
        vector_landed_q[fsb_ctx_alloc_ctx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (msg_fsb_alloc_valid && fsb_msg_alloc_ready) begin
      frame_q[fsb_msg_alloc_ctx] <= msg_fsb_alloc_frame;
    end
  end

  // ==========================================================================
  // Stream history
  // ==========================================================================
  logic        halt_q;
  logic        beat_side_q;
  logic        last_seq_valid_q;
  logic [31:0] last_seq_q;
  logic        last_map_valid_q;
  logic [11:0] last_map_slot_q;
  logic [ 7:0] last_map_frame_q;
  logic [ 2:0] last_map_ctx_q;
  logic [ 4:0] reads_open_q;

  wire         beat_decision = fsb_trg_valid && fsb_trg_kind == OFG_RET_DECISION;
  wire         beat_frame_end = fsb_trg_valid && fsb_trg_kind == OFG_RET_FRAME_END;
  wire         beat_side = beat_decision && fsb_trg_decision != OFG_DEC_NONE;
  wire  [31:0] seq_step = fsb_trg_seq - last_seq_q;
  wire         read_issue = m_axi_arvalid && m_axi_arready;
  wire         read_end = m_axi_rvalid && m_axi_rready && m_axi_rlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halt_q           <= 1'b0;
      beat_side_q      <= 1'b0;
      last_seq_valid_q <= 1'b0;
      last_seq_q       <= '0;
      last_map_valid_q <= 1'b0;
      last_map_slot_q  <= '0;
      last_map_frame_q <= '0;
      last_map_ctx_q   <= '0;
      reads_open_q     <= '0;
    end else begin
      halt_q      <= csr_trg_halt;
      beat_side_q <= beat_side;
      if (beat_decision) begin
        last_seq_valid_q <= 1'b1;
        last_seq_q       <= fsb_trg_seq;
      end
      if (ist_fsb_map_valid) begin
        last_map_valid_q <= ist_fsb_map_mapped;
        last_map_slot_q  <= ist_fsb_map_slot;
        last_map_frame_q <= frame_q[ist_fsb_map_ctx];
        last_map_ctx_q   <= ist_fsb_map_ctx;
      end
      reads_open_q <= reads_open_q + 5'(read_issue) - 5'(read_end);
    end
  end

  wire halt_rise = csr_trg_halt && !halt_q;

  // ==========================================================================
  // Requirement corner cases
  // ==========================================================================
  wire [31:0] switch_distance = msg_mdl_seq - mdl_armed_target;
  wire switch_at_target = mdl_switch_now && !mdl_armed_next;

  c_commit_gap :
  cover property (@(posedge clk) disable iff (!rst_n) switch_at_target && switch_distance != 32'd0);

  c_commit_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      switch_at_target && msg_mdl_seq < mdl_armed_target);

  c_canary_frame_first_landing :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_start && mdl_fsb_cny_land_valid && !vector_landed_q[mdl_fsb_cny_land_ctx]);

  c_canary_frame_announce :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_start && fsb_cny_take);

  c_canary_frame_alloc :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_start && mdl_fsb_cny_alloc_valid && fsb_mdl_cny_alloc_ready);

  c_canary_abandoned :
  cover property (@(posedge clk) disable iff (!rst_n)
      mdl_fsb_cny_end_valid && mdl_fsb_cny_end_flags[OFG_FLAG_ABORT]);

  c_bad_fcs_after_trigger :
  cover property (@(posedge clk) disable iff (!rst_n)
      beat_frame_end && !fsb_trg_ok && !csr_trg_halt && |(trg_entry_open & trg_entry_match));

  c_same_slot_across_datagrams :
  cover property (@(posedge clk) disable iff (!rst_n)
      ist_fsb_map_valid && ist_fsb_map_mapped && last_map_valid_q
      && ist_fsb_map_slot == last_map_slot_q && ist_fsb_map_ctx == last_map_ctx_q + 3'd1
      && frame_q[ist_fsb_map_ctx] != last_map_frame_q);

  wire [7:0] set_tokens = trg_bucket_tokens[trg_cmd_index*8+:8];

  c_sigma_below_tokens :
  cover property (@(posedge clk) disable iff (!rst_n) trg_cmd_apply && trg_cmd_sigma < set_tokens);

  c_sigma_lowered_while_presented :
  cover property (@(posedge clk) disable iff (!rst_n)
      trg_cmd_apply && trg_cmd_sigma < set_tokens && m_axis_tvalid && !m_axis_tready
      && m_axis_tdata[OFG_REC_KIND_LSB+:2] == OFG_REC_TRIGGER);

  // ==========================================================================
  // One decision per message
  // ==========================================================================
  c_decision_in_abort_cycle :
  cover property (@(posedge clk) disable iff (!rst_n)
      acc_fsb_dec_valid && fsb_acc_abort_valid && acc_fsb_dec_ctx == fsb_acc_abort_ctx);

  c_early_decision_then_abort :
  cover property (@(posedge clk) disable iff (!rst_n)
      msg_fsb_end_valid && msg_fsb_end_flags[OFG_FLAG_ABORT] && decided_early_q[msg_fsb_end_ctx]);

  c_abort_before_decision :
  cover property (@(posedge clk) disable iff (!rst_n)
      fsb_acc_abort_valid && !decided_q[fsb_acc_abort_ctx]);

  c_decision_before_map_result :
  cover property (@(posedge clk) disable iff (!rst_n)
      acc_fsb_dec_valid && acc_fsb_dec_decision != OFG_DEC_NONE && !map_done_q[acc_fsb_dec_ctx]
      && !(ist_fsb_map_valid && ist_fsb_map_ctx == acc_fsb_dec_ctx));

  c_decision_out_of_order :
  cover property (@(posedge clk) disable iff (!rst_n)
      beat_decision && last_seq_valid_q && seq_step[31]);

  c_decision_beats_adjacent :
  cover property (@(posedge clk) disable iff (!rst_n) beat_side && beat_side_q);

  c_contexts_full :
  cover property (@(posedge clk) disable iff (!rst_n) msg_fsb_alloc_valid && !fsb_msg_alloc_ready);

  c_landing_held :
  cover property (@(posedge clk) disable iff (!rst_n) msg_fsb_ann_valid && !fsb_msg_ann_ready);

  c_message_without_model :
  cover property (@(posedge clk) disable iff (!rst_n)
      msg_fsb_alloc_valid && fsb_msg_alloc_ready && msg_fsb_alloc_flags[OFG_FLAG_NO_MODEL]);

  c_message_unknown_type :
  cover property (@(posedge clk) disable iff (!rst_n)
      msg_fsb_alloc_valid && fsb_msg_alloc_ready && msg_fsb_alloc_flags[OFG_FLAG_UNKNOWN]);

  c_ist_slot_hazard :
  cover property (@(posedge clk) disable iff (!rst_n) ist_slot_hazard);

  // ==========================================================================
  // Early decision
  // ==========================================================================
  c_early_buy :
  cover property (@(posedge clk) disable iff (!rst_n)
      acc_fsb_dec_valid && acc_fsb_dec_early && acc_fsb_dec_decision == OFG_DEC_BUY);

  c_early_sell :
  cover property (@(posedge clk) disable iff (!rst_n)
      acc_fsb_dec_valid && acc_fsb_dec_early && acc_fsb_dec_decision == OFG_DEC_SELL);

  c_early_none :
  cover property (@(posedge clk) disable iff (!rst_n)
      acc_fsb_dec_valid && acc_fsb_dec_early && acc_fsb_dec_decision == OFG_DEC_NONE);

  // ==========================================================================
  // One confirm or cancel per trigger
  // ==========================================================================
  wire presented_trigger = m_axis_tvalid && m_axis_tdata[OFG_REC_KIND_LSB+:2] == OFG_REC_TRIGGER;

  c_halt_trigger_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      halt_rise && presented_trigger && !m_axis_tready);

  c_halt_with_frame_end :
  cover property (@(posedge clk) disable iff (!rst_n) halt_rise && beat_frame_end);

  c_halt_open_triggers :
  cover property (@(posedge clk) disable iff (!rst_n) halt_rise && |trg_entry_open);

  c_frames_interleaved :
  cover property (@(posedge clk) disable iff (!rst_n)
      beat_frame_end && !csr_trg_halt && |(trg_entry_open & trg_entry_match)
      && |(trg_entry_open & ~trg_entry_match));

  c_trigger_table_full :
  cover property (@(posedge clk) disable iff (!rst_n) trg_csr_event[OFG_TRG_EV_TABLE]);

  // ==========================================================================
  // One epoch per message
  // ==========================================================================
  wire [3:0] active_holders = mdl_active_bank ? mdl_holders_1 : mdl_holders_0;
  wire [7:0] status_code = mdl_csr_sts_word[OFG_STS_CODE_LSB+:8];

  c_switch_while_draining :
  cover property (@(posedge clk) disable iff (!rst_n) mdl_switch_now && active_holders != 4'd0);

  c_switch_at_next :
  cover property (@(posedge clk) disable iff (!rst_n)
      mdl_switch_now && mdl_armed_next && mdl_armed_op == OFG_OP_MDL_COMMIT);

  c_rollback_switch :
  cover property (@(posedge clk) disable iff (!rst_n)
      mdl_switch_now && mdl_armed_op == OFG_OP_MDL_ROLLBACK);

  c_commit_superseded :
  cover property (@(posedge clk) disable iff (!rst_n)
      mdl_csr_sts_valid && csr_mdl_sts_ready && status_code == OFG_ST_SUPERSEDED);

  // ==========================================================================
  // Regulation
  // ==========================================================================
  wire [7:0] taken_group_tokens = trg_bucket_tokens[trg_out_group*8+:8];
  wire [7:0] taken_global_tokens = trg_bucket_tokens[GLOBAL*8+:8];

  c_no_group_token :
  cover property (@(posedge clk) disable iff (!rst_n) trg_csr_event[OFG_TRG_EV_GROUP]);

  c_no_global_token :
  cover property (@(posedge clk) disable iff (!rst_n) trg_csr_event[OFG_TRG_EV_GLOBAL]);

  c_output_busy :
  cover property (@(posedge clk) disable iff (!rst_n) trg_csr_event[OFG_TRG_EV_BUSY]);

  c_take_from_empty_bucket :
  cover property (@(posedge clk) disable iff (!rst_n)
      trg_trigger_hs && (taken_group_tokens == 8'd0 || taken_global_tokens == 8'd0));

  // ==========================================================================
  // Queues and host ports
  // ==========================================================================
  c_datagram_not_admitted :
  cover property (@(posedge clk) disable iff (!rst_n) rx_csr_event[OFG_RX_EV_ADMIT]);

  c_command_refused :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_refused);

  c_reads_in_flight_16 :
  cover property (@(posedge clk) disable iff (!rst_n) reads_open_q == 5'd16);

  c_log_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n) log_csr_event[OFG_LOG_EV_RING_FULL]);

  c_log_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) log_csr_event[OFG_LOG_EV_FIFO_FULL]);

  c_log_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) log_csr_event[OFG_LOG_EV_ERROR]);

endmodule

bind ofg_top ofg_cover u_cover (
    .clk                    (clk),
    .rst_n                  (rst_sync_n),
    .frame_start            (u_rx.start_now),
    .rx_csr_event           (rx_csr_event),
    .msg_mdl_seq            (msg_mdl_seq),
    .msg_fsb_alloc_valid    (msg_fsb_alloc_valid),
    .fsb_msg_alloc_ready    (fsb_msg_alloc_ready),
    .fsb_msg_alloc_ctx      (fsb_msg_alloc_ctx),
    .msg_fsb_alloc_frame    (msg_fsb_alloc_frame),
    .msg_fsb_alloc_flags    (msg_fsb_alloc_flags),
    .msg_fsb_ann_valid      (msg_fsb_ann_rx ? u_fsb.ann_rx_any : u_fsb.ann_now_any),
    .fsb_msg_ann_ready      (fsb_msg_ann_ready),
    .msg_fsb_end_valid      (msg_fsb_end_valid),
    .msg_fsb_end_ctx        (msg_fsb_end_ctx),
    .msg_fsb_end_flags      (msg_fsb_end_flags),
    .ist_fsb_map_valid      (ist_fsb_map_valid),
    .ist_fsb_map_ctx        (ist_fsb_map_ctx),
    .ist_fsb_map_slot       (ist_fsb_map_slot),
    .ist_fsb_map_mapped     (ist_fsb_map_mapped),
    .ist_slot_hazard        (u_ist.s2_wasted_q),
    .fsb_ctx_alloc_valid    (fsb_ctx_alloc_valid),
    .fsb_ctx_alloc_ctx      (fsb_ctx_alloc_ctx),
    .acc_fsb_dec_valid      (acc_fsb_dec_valid),
    .acc_fsb_dec_ctx        (acc_fsb_dec_ctx),
    .acc_fsb_dec_decision   (acc_fsb_dec_decision),
    .acc_fsb_dec_early      (acc_fsb_dec_early),
    .fsb_acc_abort_valid    (fsb_acc_abort_valid),
    .fsb_acc_abort_ctx      (fsb_acc_abort_ctx),
    .fsb_trg_valid          (fsb_trg_valid),
    .fsb_trg_kind           (fsb_trg_kind),
    .fsb_trg_decision       (fsb_trg_decision),
    .fsb_trg_seq            (fsb_trg_seq),
    .fsb_trg_ok             (fsb_trg_ok),
    .mdl_fsb_cny_alloc_valid(mdl_fsb_cny_alloc_valid),
    .fsb_mdl_cny_alloc_ready(fsb_mdl_cny_alloc_ready),
    .mdl_fsb_cny_ann_valid  (mdl_fsb_cny_ann_valid),
    .fsb_cny_take           (u_fsb.cny_take),
    .mdl_fsb_cny_land_valid (mdl_fsb_cny_land_valid),
    .mdl_fsb_cny_land_ctx   (mdl_fsb_cny_land_ctx),
    .mdl_fsb_cny_end_valid  (mdl_fsb_cny_end_valid),
    .mdl_fsb_cny_end_flags  (mdl_fsb_cny_end_flags),
    .mdl_switch_now         (u_mdl.switch_now),
    .mdl_armed_next         (u_mdl.armed_next_q),
    .mdl_armed_op           (u_mdl.armed_op_q),
    .mdl_armed_target       (u_mdl.armed_target_q),
    .mdl_active_bank        (u_mdl.active_bank_q),
    .mdl_holders_0          (u_mdl.holders_q[0]),
    .mdl_holders_1          (u_mdl.holders_q[1]),
    .mdl_csr_sts_valid      (mdl_csr_sts_valid),
    .csr_mdl_sts_ready      (csr_mdl_sts_ready),
    .mdl_csr_sts_word       (mdl_csr_sts_word),
    .csr_trg_halt           (csr_trg_halt),
    .trg_csr_event          (trg_csr_event),
    .trg_cmd_apply          (u_trg.cmd_apply),
    .trg_cmd_index          (u_trg.cmd_index_q),
    .trg_cmd_sigma          (u_trg.cmd_sigma_q),
    .trg_bucket_tokens      (u_trg.bucket_tokens),
    .trg_trigger_hs         (u_trg.trigger_hs),
    .trg_out_group          (u_trg.out_group_q),
    .trg_entry_open         (u_trg.entry_open_q),
    .trg_entry_match        (u_trg.entry_match),
    .m_axis_tdata           (m_axis_tdata),
    .m_axis_tvalid          (m_axis_tvalid),
    .m_axis_tready          (m_axis_tready),
    .cmd_refused            (u_csr.cmd_refused),
    .m_axi_arvalid          (m_axi_arvalid),
    .m_axi_arready          (m_axi_arready),
    .m_axi_rvalid           (m_axi_rvalid),
    .m_axi_rready           (m_axi_rready),
    .m_axi_rlast            (m_axi_rlast),
    .log_csr_event          (log_csr_event)
);
