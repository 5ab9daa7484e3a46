// ============================================================================
// ofg_log_chk.sv
// Assertions for the decision log FIFO and write channels
// ============================================================================

module ofg_log_chk (
    input wire         clk,
    input wire         rst_n,
    input wire [ 63:0] csr_log_base,
    input wire [ 23:0] csr_log_size,
    input wire [ 63:0] m_axi_awaddr,
    input wire [  7:0] m_axi_awlen,
    input wire         m_axi_awvalid,
    input wire         m_axi_awready,
    input wire [127:0] m_axi_wdata,
    input wire         m_axi_wlast,
    input wire         m_axi_wvalid,
    input wire         m_axi_wready,
    input wire [  1:0] m_axi_bresp,
    input wire         m_axi_bvalid,
    input wire         m_axi_bready,
    input wire         csr_log_enable,
    input wire         recover_q,
    input wire         offered,
    input wire         accept,
    input wire         drop_ring,
    input wire         drop_fifo,
    input wire [127:0] record,
    input wire         fifo_full,
    input wire [  7:0] fifo_count,
    input wire         fifo_pop,
    input wire         fifo_head_valid,
    input wire         fifo_flush,
    input wire [  7:0] pending_q,
    input wire [  4:0] outstanding_q,
    input wire         book_empty
);

  localparam int OUTSTANDING = 16;
  localparam int FIFO_DEPTH = 128;

  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire b_fire = m_axi_bvalid && m_axi_bready;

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
  // Reset
  // ==========================================================================
  // Outputs in reset are checked from the second clock edge in reset. A
  // reset held low from time zero has no falling edge, so in simulation the
  // flops take it only at the first edge.
  logic reset_held;

  initial reset_held = 1'b0;

  always @(posedge clk) reset_held <= !rst_n;

  // reset is sampled as data here on purpose
  /* verilator lint_off SYNCASYNCNET */
  a_idle_in_reset :
  assert property (@(posedge clk) reset_held && !rst_n |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready);
  /* verilator lint_on SYNCASYNCNET */

  // ==========================================================================
  // Admission and FIFO
  // ==========================================================================
  a_one_outcome :
  assert property (@(posedge clk) disable iff (off) offered |-> $onehot(
      {accept, drop_ring, drop_fifo}
  ));

  a_no_outcome_unoffered :
  assert property (@(posedge clk) disable iff (off)
      !offered |-> !accept && !drop_ring && !drop_fifo);

  // An error response stops records from its handshake edge, although
  // LOG_CTRL.enable falls an edge later. Only logging that was re-enabled
  // during a recovery keeps counting drops in that cycle.
  a_error_stops_records :
  assert property (@(posedge clk) disable iff (off) $past(
      b_fire && m_axi_bresp[1] && !(recover_q && csr_log_enable)
  ) |-> !accept && !drop_ring && !drop_fifo);

  a_fifo_push :
  assert property (@(posedge clk) disable iff (off) accept |-> !fifo_full);

  a_fifo_pop :
  assert property (@(posedge clk) disable iff (off) fifo_pop |-> fifo_head_valid);

  a_fifo_bound :
  assert property (@(posedge clk) disable iff (off) int'(fifo_count) <= FIFO_DEPTH);

  // The count is exactly the records taken since the last flush less those
  // popped, and a stored record reaches the head within two cycles.
  int fifo_stored;
  int fifo_waiting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_stored  <= 0;
      fifo_waiting <= 0;
    end else if (fifo_flush) begin
      fifo_stored  <= 0;
      fifo_waiting <= 0;
    end else begin
      fifo_stored  <= fifo_stored + (accept ? 1 : 0) - (fifo_pop ? 1 : 0);
      fifo_waiting <= (fifo_stored != 0 && !fifo_head_valid) ? fifo_waiting + 1 : 0;
    end
  end

  a_fifo_count :
  assert property (@(posedge clk) disable iff (off) int'(fifo_count) == fifo_stored);

  a_fifo_head_soon :
  assert property (@(posedge clk) disable iff (off) fifo_waiting < 3);

  a_pending_queued :
  assert property (@(posedge clk) disable iff (off) pending_q <= fifo_count);

  // ==========================================================================
  // Write address
  // ==========================================================================
  a_aw_hold :
  assert property (@(posedge clk) disable iff (off)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ));

  a_aw_shape :
  assert property (@(posedge clk) disable iff (off)
      m_axi_awvalid |-> m_axi_awaddr[3:0] == 4'd0 && m_axi_awlen < 8'd16
                        && ({1'b0, m_axi_awaddr[11:4]} + {1'b0, m_axi_awlen}) < 9'd256);

  // every beat of a burst lies inside the ring
  wire [64:0] ring_end = {1'b0, csr_log_base[63:4], 4'd0} + {37'd0, csr_log_size, 4'd0};
  wire [64:0] burst_end = {1'b0, m_axi_awaddr} + {53'd0, m_axi_awlen, 4'd0} + 65'd16;

  a_aw_in_ring :
  assert property (@(posedge clk) disable iff (off)
      m_axi_awvalid |-> m_axi_awaddr >= {csr_log_base[63:4], 4'd0} && burst_end <= ring_end);

  a_outstanding :
  assert property (@(posedge clk) disable iff (off) int'(outstanding_q) <= OUTSTANDING);

  // ==========================================================================
  // Write data and responses
  // ==========================================================================
  a_w_hold :
  assert property (@(posedge clk) disable iff (off)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ));

  // Burst lengths in address order. A data beat needs an address accepted in
  // an earlier cycle.
  int burst_len[$];
  int beat;
  int issued;
  int answered;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_len.delete();
      beat     <= 0;
      issued   <= 0;
      answered <= 0;
    end else begin
      if (w_fire) begin
        if (m_axi_wlast) begin
          void'(burst_len.pop_front());
          beat <= 0;
        end else begin
          beat <= beat + 1;
        end
      end
      if (aw_fire) begin
        burst_len.push_back(int'(m_axi_awlen));
        issued <= issued + 1;
      end
      if (b_fire) begin
        answered <= answered + 1;
      end
    end
  end

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (off) m_axi_wvalid |-> burst_len.size() > 0);

  a_wlast :
  assert property (@(posedge clk) disable iff (off)
      m_axi_wvalid && burst_len.size() > 0 |-> m_axi_wlast == (beat == burst_len[0]));

  a_b_booked :
  assert property (@(posedge clk) disable iff (off) b_fire |-> !book_empty);

  a_b_after_w :
  assert property (@(posedge clk) disable iff (off)
      b_fire |-> answered < issued - burst_len.size());

  a_issue_bound :
  assert property (@(posedge clk) disable iff (off) issued - answered <= OUTSTANDING);

  // ==========================================================================
  // Record order
  // ==========================================================================
  // Records leave on the data channel exactly in the order they were taken.
  // A flush after a write error discards the records not yet sent.
  logic [127:0] taken[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken.delete();
    end else begin
      if (fifo_flush) begin
        taken.delete();
      end else begin
        if (w_fire) begin
          void'(taken.pop_front());
        end
        if (accept) begin
          taken.push_back(record);
        end
      end
    end
  end

  a_record_order :
  assert property (@(posedge clk) disable iff (off)
      w_fire |-> taken.size() > 0 && m_axi_wdata == taken[0]);

  a_flush_idle :
  assert property (@(posedge clk) disable iff (off) fifo_flush |-> !m_axi_wvalid && !m_axi_awvalid);

endmodule

bind ofg_log ofg_log_chk u_chk (.*);
