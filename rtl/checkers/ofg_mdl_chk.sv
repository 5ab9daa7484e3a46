// ============================================================================
// ofg_mdl_chk.sv
// Assertions for bank state, loads and image reads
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
    input wire         mdl_csr_cmd_ready,
    input wire         mdl_csr_sts_valid,
    input wire         csr_mdl_sts_ready,
    input wire [ 31:0] mdl_csr_sts_word,
    input wire         mdl_pw_valid,
    input wire         mdl_pw_bank,
    input wire         m_axi_arvalid,
    input wire         m_axi_arready,
    input wire [ 63:0] m_axi_araddr,
    input wire [  7:0] m_axi_arlen,
    input wire         load_start,
    input wire         switch_now,
    input wire         loading_q,
    input wire         load_bank_q,
    input wire         active_valid_q,
    input wire         active_bank_q,
    input wire         armed_q,
    input wire [ 15:0] epoch_q,
    input wire [  2:0] sts_count_q,
    input wire [  1:0] clean_q
);

  wire [3:0] holders0 = ofg_mdl.holders_q[0];
  wire [3:0] holders1 = ofg_mdl.holders_q[1];

  // ==========================================================================
  // Reset
  // ==========================================================================
  a_ready_reset :
  assert property (@(posedge clk) !rst_n |-> !mdl_csr_cmd_ready && !m_axi_arvalid);

  // ==========================================================================
  // Ownership
  // ==========================================================================
  // a bank under load is never active and never held
  a_load_idle_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      loading_q |-> !(active_valid_q && active_bank_q == load_bank_q)
                    && (load_bank_q ? holders1 == 4'd0 : holders0 == 4'd0));

  a_load_not_armed :
  assert property (@(posedge clk) disable iff (!rst_n) loading_q |-> !armed_q);

  a_pw_idle_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      mdl_pw_valid |-> loading_q && mdl_pw_bank == load_bank_q);

  a_start_clean_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      msg_mdl_start && mdl_msg_bank_valid |-> clean_q[mdl_msg_bank] && !(loading_q && load_bank_q == mdl_msg_bank));

  // ==========================================================================
  // Holders and epochs
  // ==========================================================================
  a_holders_bound :
  assert property (@(posedge clk) disable iff (!rst_n) holders0 <= 4'd8 && holders1 <= 4'd8);

  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsb_mdl_release_valid |-> (fsb_mdl_release_bank ? holders1 : holders0) != 4'd0
                                || (msg_mdl_start && mdl_msg_bank_valid
                                    && mdl_msg_bank == fsb_mdl_release_bank));

  a_epoch_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !switch_now |=> $stable(epoch_q));

  a_epoch_switch :
  assert property (@(posedge clk) disable iff (!rst_n)
      switch_now |=> epoch_q == $past(epoch_q) + 16'd1);

  a_epoch_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      msg_mdl_start |-> mdl_msg_epoch == (switch_now ? epoch_q + 16'd1 : epoch_q));

  a_load_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) load_start |-> !loading_q && !armed_q);

  a_switch_armed :
  assert property (@(posedge clk) disable iff (!rst_n) switch_now |-> armed_q);

  a_no_command_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) msg_mdl_start |-> !mdl_csr_cmd_ready);

  // ==========================================================================
  // Status and reads
  // ==========================================================================
  a_status_room :
  assert property (@(posedge clk) disable iff (!rst_n) sts_count_q <= 3'd4);

  a_status_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mdl_csr_sts_valid && !csr_mdl_sts_ready |=> mdl_csr_sts_valid && $stable(
      mdl_csr_sts_word
  ));

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ));

  // bursts never cross a 4 KB boundary
  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> {1'b0, m_axi_araddr[11:4]} + {1'b0, m_axi_arlen} < 9'd256);

endmodule

bind ofg_mdl ofg_mdl_chk u_chk (.*);
