// ============================================================================
// ofg_csr_chk.sv
// Assertions for host registers and command accounting
// ============================================================================

module ofg_csr_chk (
    input wire         clk,
    input wire         rst_n,
    input wire         wr_fire,
    input wire         s_axil_awready,
    input wire         s_axil_wready,
    input wire [  1:0] s_axil_bresp,
    input wire         s_axil_bvalid,
    input wire         s_axil_bready,
    input wire         s_axil_arready,
    input wire [ 31:0] s_axil_rdata,
    input wire [  1:0] s_axil_rresp,
    input wire         s_axil_rvalid,
    input wire         s_axil_rready,
    input wire         doorbell,
    input wire         cmd_refused,
    input wire [255:0] desc_q,
    input wire [255:0] csr_cmd_desc,
    input wire         csr_mdl_urgent,
    input wire [  4:0] urgent_count,
    input wire         csr_mdl_cmd_valid,
    input wire         mdl_csr_cmd_ready,
    input wire         csr_ist_cmd_valid,
    input wire         ist_csr_cmd_ready,
    input wire         csr_trg_cmd_valid,
    input wire         trg_csr_cmd_ready,
    input wire         mdl_csr_sts_valid,
    input wire         csr_mdl_sts_ready,
    input wire         ist_csr_sts_valid,
    input wire         csr_ist_sts_ready,
    input wire         trg_csr_sts_valid,
    input wire         csr_trg_sts_ready,
    input wire [  4:0] credit_used,
    input wire [ 14:0] queue_count,
    input wire         own_pending,
    input wire [  4:0] status_count,
    input wire         status_push,
    input wire         status_full,
    input wire         irq,
    input wire [  6:0] irq_status,
    input wire [  6:0] irq_mask_q,
    input wire         log_enable_q,
    input wire         log_csr_busy,
    input wire [ 63:0] csr_log_base,
    input wire [ 23:0] csr_log_size,
    input wire         csr_log_size_write,
    input wire [  2:0] log_csr_event,
    input wire         wr_rd_index_bad,
    input wire         wr_log_size,
    input wire [ 23:0] log_rd_index_q,
    input wire [ 23:0] log_csr_wr_index
);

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
  // AXI4-Lite
  // ==========================================================================
  // Outputs in reset are checked from the second clock edge in reset. A
  // reset held low from time zero has no falling edge, so in simulation the
  // flops take it only at the first edge.
  logic reset_held;

  initial reset_held = 1'b0;

  always @(posedge clk) reset_held <= !rst_n;

  // reset is sampled as data here on purpose
  /* verilator lint_off SYNCASYNCNET */
  a_no_ready_in_reset :
  assert property (@(posedge clk) reset_held && !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);

  a_no_response_in_reset :
  assert property (@(posedge clk) reset_held && !rst_n |-> !s_axil_bvalid && !s_axil_rvalid);
  /* verilator lint_on SYNCASYNCNET */

  a_b_hold :
  assert property (@(posedge clk) disable iff (off)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_r_hold :
  assert property (@(posedge clk) disable iff (off)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  a_slverr_data :
  assert property (@(posedge clk) disable iff (off)
      s_axil_rvalid && s_axil_rresp != 2'b00 |-> s_axil_rdata == 32'd0);

  a_one_read :
  assert property (@(posedge clk) disable iff (off) s_axil_rvalid |-> !s_axil_arready);

  // ==========================================================================
  // Command dispatch
  // ==========================================================================
  // An offer that is not taken may be withdrawn, so only the handshake counts.
  a_mdl_offer :
  assert property (@(posedge clk) disable iff (off) csr_mdl_cmd_valid |-> queue_count[4:0] != 5'd0);

  a_ist_offer :
  assert property (@(posedge clk) disable iff (off) csr_ist_cmd_valid |-> queue_count[9:5] != 5'd0);

  a_trg_offer :
  assert property (@(posedge clk) disable iff (off) csr_trg_cmd_valid |-> queue_count[14:10] != 5'd0);

  a_one_dispatch :
  assert property (@(posedge clk) disable iff (off) $onehot0(
      {csr_mdl_cmd_valid, csr_ist_cmd_valid, csr_trg_cmd_valid}
  ));

  a_one_status :
  assert property (@(posedge clk) disable iff (off) $onehot0(
      {
        csr_mdl_sts_ready && mdl_csr_sts_valid,
        csr_ist_sts_ready && ist_csr_sts_valid,
        csr_trg_sts_ready && trg_csr_sts_valid
      }
  ));

  // ==========================================================================
  // Credits
  // ==========================================================================
  // Every accepted command holds one credit from its doorbell until its
  // status word is read, wherever it is on the way.
  int running_mdl;
  int running_ist;
  int running_trg;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_mdl <= 0;
      running_ist <= 0;
      running_trg <= 0;
    end else begin
      running_mdl <= running_mdl + int'(csr_mdl_cmd_valid && mdl_csr_cmd_ready) - int'(mdl_csr_sts_valid && csr_mdl_sts_ready);
      running_ist <= running_ist + int'(csr_ist_cmd_valid && ist_csr_cmd_ready) - int'(ist_csr_sts_valid && csr_ist_sts_ready);
      running_trg <= running_trg + int'(csr_trg_cmd_valid && trg_csr_cmd_ready) - int'(trg_csr_sts_valid && csr_trg_sts_ready);
    end
  end

  int queued;

  always_comb begin
    queued = int'(queue_count[4:0]) + int'(queue_count[9:5]) + int'(queue_count[14:10]);
  end

  a_credit_bound :
  assert property (@(posedge clk) disable iff (off) credit_used <= 5'd16);

  a_credit_sum :
  assert property (@(posedge clk) disable iff (off)
      int'(credit_used) == queued + running_mdl + running_ist + running_trg
                           + int'(own_pending) + int'(status_count));

  a_status_without_command :
  assert property (@(posedge clk) disable iff (off)
      running_mdl >= 0 && running_ist >= 0 && running_trg >= 0);

  a_status_fifo :
  assert property (@(posedge clk) disable iff (off) status_push |-> !status_full);

  // ==========================================================================
  // Urgent commands
  // ==========================================================================
  // Rollbacks and forced commits counted from their doorbell until mdl takes
  // them, refused later or not.
  function automatic bit urgent_op(input logic [255:0] desc);
    return (desc[7:0] == 8'd4) || ((desc[7:0] == 8'd3) && desc[17]);
  endfunction

  wire urgent_in = doorbell && !cmd_refused && urgent_op(desc_q);
  wire urgent_out = csr_mdl_cmd_valid && mdl_csr_cmd_ready && urgent_op(csr_cmd_desc);
  int  urgent_queued;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      urgent_queued <= 0;
    end else begin
      urgent_queued <= urgent_queued + int'(urgent_in) - int'(urgent_out);
    end
  end

  a_urgent_count :
  assert property (@(posedge clk) disable iff (off) int'(urgent_count) == urgent_queued);

  a_urgent_in_queue :
  assert property (@(posedge clk) disable iff (off) int'(urgent_count) <= int'(queue_count[4:0]));

  // the flag lags a rise of the count by one cycle and follows a fall at once
  a_urgent_flag :
  assert property (@(posedge clk) disable iff (off) ##1 csr_mdl_urgent == ($past(
      urgent_queued
  ) - int'($past(
      urgent_out
  )) != 0));

  // the stop cycle is the cycle after BVALID of the doorbell write rises
  a_urgent_stop_cycle :
  assert property (@(posedge clk) disable iff (off) urgent_in |=> s_axil_bvalid && !$past(
      s_axil_bvalid
  ) ##1 csr_mdl_urgent);

  a_urgent_low_at_take :
  assert property (@(posedge clk) disable iff (off)
      csr_mdl_cmd_valid && mdl_csr_cmd_ready && urgent_count == 5'd0 |-> !csr_mdl_urgent);

  // ==========================================================================
  // Queue order
  // ==========================================================================
  // Every accepted command reaches its unit once, in doorbell order, and a
  // refused doorbell queues nothing.
  localparam logic [7:0] OP_MDL_FIRST = 8'd1;
  localparam logic [7:0] OP_MDL_LAST = 8'd4;
  localparam logic [7:0] OP_INST_MAP = 8'd5;
  localparam logic [7:0] OP_INST_UNMAP = 8'd6;
  localparam logic [7:0] OP_REG_SET = 8'd7;
  localparam logic [7:0] OP_ENG_HALT = 8'd8;
  localparam logic [7:0] OP_ENG_RESUME = 8'd9;

  wire [7:0] staged_op = desc_q[7:0];
  wire staged_credited = doorbell && staged_op != OP_ENG_HALT && staged_op != OP_ENG_RESUME;
  wire staged_accept = staged_credited && !cmd_refused;
  wire [2:0] staged_unit = {
    staged_op == OP_REG_SET,
    staged_op == OP_INST_MAP || staged_op == OP_INST_UNMAP,
    staged_op >= OP_MDL_FIRST && staged_op <= OP_MDL_LAST
  };
  wire [2:0] unit_take = {
    csr_trg_cmd_valid && trg_csr_cmd_ready,
    csr_ist_cmd_valid && ist_csr_cmd_ready,
    csr_mdl_cmd_valid && mdl_csr_cmd_ready
  };

  logic [255:0] unit_queue[3][$];
  int unit_queued[3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int u = 0; u < 3; u++) begin
        unit_queue[u].delete();
        unit_queued[u] <= 0;
      end
    end else if (reset_seen) begin
      for (int u = 0; u < 3; u++) begin
        if (unit_take[u]) begin
          a_unit_order : assert (unit_queue[u].size() != 0 && unit_queue[u][0] == csr_cmd_desc);
          if (unit_queue[u].size() != 0) void'(unit_queue[u].pop_front());
        end
        if (staged_accept && staged_unit[u]) unit_queue[u].push_back(desc_q);
        unit_queued[u] <= unit_queued[u] + int'(staged_accept && staged_unit[u]) - int'(unit_take[u]);
      end
    end
  end

  a_refused_credit :
  assert property (@(posedge clk) disable iff (off)
      cmd_refused |-> staged_credited && credit_used >= 5'd16);

  a_mdl_queued :
  assert property (@(posedge clk) disable iff (off) int'(queue_count[4:0]) == unit_queued[0]);

  a_ist_queued :
  assert property (@(posedge clk) disable iff (off) int'(queue_count[9:5]) == unit_queued[1]);

  a_trg_queued :
  assert property (@(posedge clk) disable iff (off) int'(queue_count[14:10]) == unit_queued[2]);

  // ==========================================================================
  // Interrupts and log registers
  // ==========================================================================
  a_irq_follows :
  assert property (@(posedge clk) disable iff (off) ##1 irq == $past(
      |(irq_status & irq_mask_q)
  ));

  // sticky causes fall only through a write of one
  a_cause_sticky :
  assert property (@(posedge clk) disable iff (off) ##1 ($past(
      irq_status[6:2]
  ) & ~irq_status[6:2]) != 5'd0 |-> $past(
      wr_fire
  ));

  a_ring_still :
  assert property (@(posedge clk) disable iff (off) log_enable_q || log_csr_busy |=> $stable(
      csr_log_base
  ) && $stable(
      csr_log_size
  ));

  a_size_write_idle :
  assert property (@(posedge clk) disable iff (off) csr_log_size_write |-> !log_enable_q);

  a_error_disables :
  assert property (@(posedge clk) disable iff (off) log_csr_event[2] |=> !log_enable_q);

  c_csr_log_rd_index_refused :
  cover property (@(posedge clk) disable iff (off) wr_fire && wr_rd_index_bad);

  c_csr_log_size_empties_ring :
  cover property (@(posedge clk) disable iff (off)
      wr_log_size && log_csr_wr_index != log_rd_index_q);

endmodule

bind ofg_csr ofg_csr_chk u_chk (.*);
