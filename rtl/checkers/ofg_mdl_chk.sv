// ============================================================================
// ofg_mdl_chk.sv
// Assertions for bank state, commands, canary and reads
// ============================================================================

module ofg_mdl_chk (
    input wire         clk,
    input wire         rst_n,
    input wire         msg_mdl_start,
    input wire         mdl_msg_bank,
    input wire         mdl_msg_bank_valid,
    input wire [ 15:0] mdl_msg_epoch,
    input wire         fsb_mdl_release_valid,
    input wire         fsb_mdl_release_bank,
    input wire         rx_busy,
    input wire         mdl_csr_cmd_ready,
    input wire         mdl_csr_sts_valid,
    input wire         csr_mdl_sts_ready,
    input wire [ 31:0] mdl_csr_sts_word,
    input wire         mdl_pw_valid,
    input wire [  2:0] mdl_pw_table,
    input wire         mdl_pw_bank,
    input wire [ 11:0] mdl_pw_addr,
    input wire [127:0] mdl_pw_data,
    input wire         msg_pw_ready,
    input wire         ist_pw_ready,
    input wire         fsb_pw_ready,
    input wire         cmp_pw_ready,
    input wire         acc_pw_ready,
    input wire         m_axi_arvalid,
    input wire         m_axi_arready,
    input wire [ 63:0] m_axi_araddr,
    input wire [  7:0] m_axi_arlen,
    input wire         mdl_fsb_cny_alloc_valid,
    input wire         fsb_mdl_cny_alloc_ready,
    input wire         mdl_fsb_cny_alloc_bank,
    input wire         mdl_fsb_cny_ann_valid,
    input wire         fsb_mdl_cny_ann_taken,
    input wire         mdl_fsb_cny_land_valid,
    input wire         mdl_fsb_cny_end_valid,
    input wire [  6:0] mdl_fsb_cny_end_count,
    input wire [  5:0] mdl_fsb_cny_end_flags,
    input wire         fsb_mdl_cny_done_valid,
    input wire         fsb_mdl_cny_done_abort,
    input wire         load_start,
    input wire         load_done,
    input wire         canary_start,
    input wire         canary_done,
    input wire [  7:0] canary_result,
    input wire         canary_bank,
    input wire         canary_running,
    input wire         csr_mdl_urgent,
    input wire         canary_read_start,
    input wire         reader_draining,
    input wire [ 15:0] mdl_csr_cny_checked,
    input wire         switch_now,
    input wire         cmd_arm,
    input wire         cmd_answer,
    input wire         cmd_supersede,
    input wire [  3:0] cmd_op,
    input wire         cmd_bank,
    input wire         cmd_force,
    input wire         loading_q,
    input wire         load_bank_q,
    input wire         active_valid_q,
    input wire         active_bank_q,
    input wire         armed_q,
    input wire         armed_bank_q,
    input wire [ 15:0] epoch_q,
    input wire [  2:0] sts_count_q,
    input wire [  1:0] clean_q,
    input wire [  1:0] canary_q
);

  localparam [3:0] OP_COMMIT = 4'd3;
  localparam [7:0] RESULT_OK = 8'h00;
  localparam [7:0] RESULT_STOPPED = 8'h25;
  localparam integer FLAG_ABORT = 2;
  localparam [1:0] STAGE_ANNOUNCE = 2'd1;

  wire [3:0] holders0 = ofg_mdl.holders_q[0];
  wire [3:0] holders1 = ofg_mdl.holders_q[1];
  wire [1:0] canary_stage = ofg_mdl.u_canary.stage;
  wire       canary_head_aborted = ofg_mdl.u_canary.head_aborted;

  wire       cny_alloc = mdl_fsb_cny_alloc_valid && fsb_mdl_cny_alloc_ready;
  wire       cny_offer = mdl_fsb_cny_ann_valid;

  // features landed by the open vector
  reg  [6:0] cny_landed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cny_landed_q <= 7'd0;
    end else if (cny_alloc) begin
      cny_landed_q <= 7'd0;
    end else if (mdl_fsb_cny_land_valid) begin
      cny_landed_q <= cny_landed_q + 7'd8;
    end
  end

  // ==========================================================================
  // Reset
  // ==========================================================================
  // Assertions wait for the first reset, because the simulator may start
  // with random register contents and with rst_n high until the first
  // edge. A reset held low from time zero has no falling edge, so a clock
  // edge in reset also counts.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(negedge rst_n or posedge clk) if (!rst_n) reset_seen <= 1'b1;

  wire off = !rst_n || !reset_seen;

  // Outputs in reset are checked from the second clock edge in reset. A
  // reset held low from time zero has no falling edge, so in simulation the
  // flops take it only at the first edge.
  logic reset_held;

  initial reset_held = 1'b0;

  always @(posedge clk) reset_held <= !rst_n;

  a_ready_reset :
  assert property (@(posedge clk) reset_held && !rst_n |-> !mdl_csr_cmd_ready && !m_axi_arvalid);

  // ==========================================================================
  // Ownership
  // ==========================================================================
  // a bank under load is never active and never held
  a_load_idle_bank :
  assert property (@(posedge clk) disable iff (off)
      loading_q |-> !(active_valid_q && active_bank_q == load_bank_q)
                    && (load_bank_q ? holders1 == 4'd0 : holders0 == 4'd0));

  a_load_not_armed :
  assert property (@(posedge clk) disable iff (off) loading_q |-> !armed_q);

  a_pw_idle_bank :
  assert property (@(posedge clk) disable iff (off)
      mdl_pw_valid |-> loading_q && mdl_pw_bank == load_bank_q);

  // ==========================================================================
  // Profile write bus
  // ==========================================================================
  // The bus comes from the loader's output register, which changes only when
  // its beat is taken or a new beat enters the empty register.
  logic pw_table_ready;

  always_comb begin
    case (mdl_pw_table)
      3'd0, 3'd1: pw_table_ready = msg_pw_ready && fsb_pw_ready;
      3'd2:       pw_table_ready = msg_pw_ready && ist_pw_ready;
      3'd3, 3'd4: pw_table_ready = fsb_pw_ready && cmp_pw_ready;
      3'd5:       pw_table_ready = acc_pw_ready;
      default:    pw_table_ready = 1'b0;
    endcase
  end

  wire pw_taken = mdl_pw_valid && pw_table_ready;
  wire pw_units_ready = msg_pw_ready && ist_pw_ready && fsb_pw_ready && cmp_pw_ready &&
      acc_pw_ready;

  a_pw_hold :
  assert property (@(posedge clk) disable iff (off)
      mdl_pw_valid && !pw_taken |=> mdl_pw_valid &&
      $stable(
      {mdl_pw_table, mdl_pw_bank, mdl_pw_addr, mdl_pw_data}
  ));

  a_pw_empty_hold :
  assert property (@(posedge clk) disable iff (off) !mdl_pw_valid |=> mdl_pw_valid || $stable(
      {mdl_pw_table, mdl_pw_addr, mdl_pw_data}
  ));

  // the load status waits until every unit has written the last beat
  a_pw_done_landed :
  assert property (@(posedge clk) disable iff (off) load_done |-> !mdl_pw_valid && !$past(
      pw_taken
  ) && !$past(
      pw_taken, 2
  ) && $past(
      pw_units_ready
  ));

  a_start_clean_bank :
  assert property (@(posedge clk) disable iff (off)
      msg_mdl_start && mdl_msg_bank_valid |-> clean_q[mdl_msg_bank] && !(loading_q && load_bank_q == mdl_msg_bank));

  // the read engine has one owner
  a_reader_owner :
  assert property (@(posedge clk) disable iff (off) !(loading_q && canary_running));

  // ==========================================================================
  // Commits
  // ==========================================================================
  a_arm_clean :
  assert property (@(posedge clk) disable iff (off) armed_q |-> clean_q[armed_bank_q]);

  a_switch_clean :
  assert property (@(posedge clk) disable iff (off) switch_now |-> clean_q[armed_bank_q]);

  a_commit_canary :
  assert property (@(posedge clk) disable iff (off)
      cmd_arm && cmd_op == OP_COMMIT && !cmd_force |-> canary_q[cmd_bank] && clean_q[cmd_bank]);

  a_switch_armed :
  assert property (@(posedge clk) disable iff (off) switch_now |-> armed_q);

  a_no_command_at_start :
  assert property (@(posedge clk) disable iff (off) msg_mdl_start |-> !load_start && !canary_start && !cmd_arm && !cmd_answer);

  a_load_start_idle :
  assert property (@(posedge clk) disable iff (off) load_start |-> !loading_q && !armed_q && !canary_running);

  // ==========================================================================
  // Holders and epochs
  // ==========================================================================
  a_holders_bound :
  assert property (@(posedge clk) disable iff (off) holders0 <= 4'd8 && holders1 <= 4'd8);

  // holders count exactly the messages started on a bank and not released
  reg [3:0] flight_q[2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q[0] <= 4'd0;
      flight_q[1] <= 4'd0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        flight_q[b] <= flight_q[b] +
            4'(msg_mdl_start && mdl_msg_bank_valid && mdl_msg_bank == b[0]) -
            4'(fsb_mdl_release_valid && fsb_mdl_release_bank == b[0]);
      end
    end
  end

  a_holders_count :
  assert property (@(posedge clk) disable iff (off)
      holders0 == flight_q[0] && holders1 == flight_q[1]);

  a_release_held :
  assert property (@(posedge clk) disable iff (off)
      fsb_mdl_release_valid |-> (fsb_mdl_release_bank ? holders1 : holders0) != 4'd0
                                || (msg_mdl_start && mdl_msg_bank_valid
                                    && mdl_msg_bank == fsb_mdl_release_bank));

  a_epoch_step :
  assert property (@(posedge clk) disable iff (off) !switch_now |=> $stable(epoch_q));

  a_epoch_switch :
  assert property (@(posedge clk) disable iff (off) switch_now |=> epoch_q == $past(
      epoch_q
  ) + 16'd1);

  a_epoch_answer :
  assert property (@(posedge clk) disable iff (off)
      msg_mdl_start |-> mdl_msg_epoch == (switch_now ? epoch_q + 16'd1 : epoch_q));

  // one epoch per message: the answered epoch is the engine's from then on
  a_epoch_one :
  assert property (@(posedge clk) disable iff (off) msg_mdl_start |=> epoch_q == $past(
      mdl_msg_epoch
  ));

  // ==========================================================================
  // Canary
  // ==========================================================================
  a_canary_flag_pass0 :
  assert property (@(posedge clk) disable iff (off) !canary_q[0] ##1 canary_q[0] |-> $past(
      canary_done && canary_result == RESULT_OK && !canary_bank
  ));

  a_canary_flag_pass1 :
  assert property (@(posedge clk) disable iff (off) !canary_q[1] ##1 canary_q[1] |-> $past(
      canary_done && canary_result == RESULT_OK && canary_bank
  ));

  a_canary_flag_clean :
  assert property (@(posedge clk) disable iff (off) (canary_q & ~clean_q) == 2'b00);

  a_canary_bank_idle :
  assert property (@(posedge clk) disable iff (off)
      canary_running |-> clean_q[canary_bank] && !armed_q && !loading_q
                         && !(active_valid_q && active_bank_q == canary_bank)
                         && mdl_fsb_cny_alloc_bank == canary_bank);

  a_canary_start_idle :
  assert property (@(posedge clk) disable iff (off) canary_start |-> !canary_running && !loading_q);

  // A vector asks for nothing in the cycle after rx_busy, and its landings
  // stop two cycles later.
  // The held stage and beat count a reported take as an announce of the
  // cycle before.
  a_canary_taken_offered :
  assert property (@(posedge clk) disable iff (off)
      fsb_mdl_cny_ann_taken |-> $past(mdl_fsb_cny_ann_valid));

  a_canary_quiet :
  assert property (@(posedge clk) disable iff (off) $past(rx_busy) |-> !cny_alloc && !cny_offer);

  a_canary_land_quiet :
  assert property (@(posedge clk) disable iff (off) mdl_fsb_cny_land_valid |-> !$past(
      rx_busy, 3
  ));

  a_canary_abandon :
  assert property (@(posedge clk) disable iff (off)
      rx_busy && canary_stage == STAGE_ANNOUNCE |-> ##[1:3] mdl_fsb_cny_end_valid);

  a_canary_end_count :
  assert property (@(posedge clk) disable iff (off)
      mdl_fsb_cny_end_valid |-> mdl_fsb_cny_end_count == cny_landed_q && !mdl_fsb_cny_land_valid);

  a_canary_end_whole :
  assert property (@(posedge clk) disable iff (off)
      mdl_fsb_cny_end_valid && !mdl_fsb_cny_end_flags[FLAG_ABORT] |-> mdl_fsb_cny_end_count == 7'd64);

  a_canary_done_abort :
  assert property (@(posedge clk) disable iff (off)
      fsb_mdl_cny_done_valid |-> fsb_mdl_cny_done_abort == canary_head_aborted);

  a_canary_done_running :
  assert property (@(posedge clk) disable iff (off) fsb_mdl_cny_done_valid |-> canary_running);

  // ==========================================================================
  // Canary stop
  // ==========================================================================
  // exactly one status word for every canary started
  reg canary_open_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      canary_open_q <= 1'b0;
    end else if (canary_start) begin
      canary_open_q <= 1'b1;
    end else if (canary_done) begin
      canary_open_q <= 1'b0;
    end
  end

  a_canary_one_start :
  assert property (@(posedge clk) disable iff (off) canary_start |-> !canary_open_q);

  a_canary_one_status :
  assert property (@(posedge clk) disable iff (off) canary_done |-> canary_open_q);

  a_canary_status_word :
  assert property (@(posedge clk) disable iff (off) canary_done |=> mdl_csr_sts_valid);

  a_urgent_no_vector :
  assert property (@(posedge clk) disable iff (off)
      csr_mdl_urgent |-> !canary_read_start && !cny_alloc && !cny_offer);

  a_urgent_start_stops :
  assert property (@(posedge clk) disable iff (off)
      canary_start && csr_mdl_urgent |-> ##2 canary_done && canary_result == RESULT_STOPPED);

  a_stopped_detail :
  assert property (@(posedge clk) disable iff (off)
      canary_done && canary_result == RESULT_STOPPED |->
      ofg_mdl.sts_push_word[7:0] == mdl_csr_cny_checked[7:0]);

  a_stopped_flag_clear :
  assert property (@(posedge clk) disable iff (off)
      canary_done && canary_result == RESULT_STOPPED |=> !canary_q[$past(
      canary_bank
  )]);

  // comparisons after the stop cycle are not counted
  a_stopped_checked_still :
  assert property (@(posedge clk) disable iff (off)
      ofg_mdl.u_canary.stopped_q && !canary_start |=> $stable(
      mdl_csr_cny_checked
  ));

  a_checked_bound :
  assert property (@(posedge clk) disable iff (off)
      canary_running |-> mdl_csr_cny_checked <= ofg_mdl.u_canary.count_q);

  // no read command starts while discarded responses are outstanding
  a_drain_before_read :
  assert property (@(posedge clk) disable iff (off)
      reader_draining |-> !load_start && !canary_start && !canary_read_start);

  a_drain_no_beats :
  assert property (@(posedge clk) disable iff (off) reader_draining |-> !ofg_mdl.beat_valid);

  // ==========================================================================
  // Status and reads
  // ==========================================================================
  a_status_one_source :
  assert property (@(posedge clk) disable iff (off) $onehot0(
      {switch_now, load_done, canary_done, cmd_supersede, cmd_answer}
  ));

  a_status_room :
  assert property (@(posedge clk) disable iff (off) sts_count_q <= 3'd4);

  a_status_hold :
  assert property (@(posedge clk) disable iff (off)
      mdl_csr_sts_valid && !csr_mdl_sts_ready |=> mdl_csr_sts_valid && $stable(
      mdl_csr_sts_word
  ));

  a_ar_hold :
  assert property (@(posedge clk) disable iff (off)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ));

  // bursts never cross a 4 KB boundary
  a_ar_4k :
  assert property (@(posedge clk) disable iff (off)
      m_axi_arvalid |-> {1'b0, m_axi_araddr[11:4]} + {1'b0, m_axi_arlen} < 9'd256);

endmodule

bind ofg_mdl ofg_mdl_chk u_chk (.*);
