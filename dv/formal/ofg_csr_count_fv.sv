// ============================================================================
// ofg_csr_count_fv.sv
// Formal harness of csr counters and cycle count
// ============================================================================

module ofg_csr_count_fv (
    input wire         clk,
    input wire [ 15:0] s_axil_awaddr,
    input wire [  2:0] s_axil_awprot,
    input wire         s_axil_awvalid,
    input wire [ 31:0] s_axil_wdata,
    input wire [  3:0] s_axil_wstrb,
    input wire         s_axil_wvalid,
    input wire         s_axil_bready,
    input wire [ 15:0] s_axil_araddr,
    input wire [  2:0] s_axil_arprot,
    input wire         s_axil_arvalid,
    input wire         s_axil_rready,
    input wire         mdl_csr_cmd_ready,
    input wire         ist_csr_cmd_ready,
    input wire         trg_csr_cmd_ready,
    input wire         mdl_csr_sts_valid,
    input wire [ 31:0] mdl_csr_sts_word,
    input wire         ist_csr_sts_valid,
    input wire [ 31:0] ist_csr_sts_word,
    input wire         trg_csr_sts_valid,
    input wire [ 31:0] trg_csr_sts_word,
    input wire [ 31:0] mdl_csr_engine,
    input wire [ 31:0] mdl_csr_banks,
    input wire [ 31:0] mdl_csr_cny_index,
    input wire [ 31:0] mdl_csr_cny_expected,
    input wire [ 31:0] mdl_csr_cny_score,
    input wire [ 15:0] mdl_csr_cny_checked,
    input wire [ 23:0] log_csr_wr_index,
    input wire         log_csr_busy,
    input wire         log_csr_full,
    input wire [  2:0] log_csr_event,
    input wire [  4:0] log_csr_written,
    input wire [  9:0] rx_csr_event,
    input wire [  7:0] msg_csr_event,
    input wire [  7:0] trg_csr_event,
    input wire         fsb_log_valid,
    input wire [  1:0] fsb_log_decision,
    input wire [  5:0] fsb_log_flags,
    input wire         m_axis_tvalid,
    input wire         m_axis_tready,
    input wire [  1:0] m_axis_tkind
);

  `include "ofg_params.vh"
  `include "ofg_regs.vh"

  localparam integer COUNTERS = OFG_STAT_USED;

  // ==========================================================================
  // Design
  // ==========================================================================
  reg init_q = 1'b1;

  always @(posedge clk) init_q <= 1'b0;

  wire        rst_n = !init_q;
  wire        s_axil_arready;
  wire        s_axil_rvalid;
  wire [31:0] s_axil_rdata;

  ofg_csr u_csr (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_awprot       (s_axil_awprot),
      .s_axil_awvalid      (s_axil_awvalid),
      .s_axil_awready      (),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (s_axil_wstrb),
      .s_axil_wvalid       (s_axil_wvalid),
      .s_axil_wready       (),
      .s_axil_bresp        (),
      .s_axil_bvalid       (),
      .s_axil_bready       (s_axil_bready),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_arprot       (s_axil_arprot),
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (s_axil_arready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .irq                 (),
      .cfg_hdr_len         (),
      .cfg_seq_off         (),
      .cfg_seq_width       (),
      .cfg_type_off        (),
      .cfg_udp_port        (),
      .cfg_vlan_untagged   (),
      .cfg_vlan_tagged     (),
      .cfg_vlan_match      (),
      .cfg_vlan_id         (),
      .cfg_group_en        (),
      .cfg_group_addr      (),
      .csr_cmd_desc        (),
      .csr_mdl_cmd_valid   (),
      .mdl_csr_cmd_ready   (mdl_csr_cmd_ready),
      .csr_ist_cmd_valid   (),
      .ist_csr_cmd_ready   (ist_csr_cmd_ready),
      .csr_trg_cmd_valid   (),
      .trg_csr_cmd_ready   (trg_csr_cmd_ready),
      .mdl_csr_sts_valid   (mdl_csr_sts_valid),
      .csr_mdl_sts_ready   (),
      .mdl_csr_sts_word    (mdl_csr_sts_word),
      .ist_csr_sts_valid   (ist_csr_sts_valid),
      .csr_ist_sts_ready   (),
      .ist_csr_sts_word    (ist_csr_sts_word),
      .trg_csr_sts_valid   (trg_csr_sts_valid),
      .csr_trg_sts_ready   (),
      .trg_csr_sts_word    (trg_csr_sts_word),
      .csr_trg_halt        (),
      .mdl_csr_engine      (mdl_csr_engine),
      .mdl_csr_banks       (mdl_csr_banks),
      .mdl_csr_cny_index   (mdl_csr_cny_index),
      .mdl_csr_cny_expected(mdl_csr_cny_expected),
      .mdl_csr_cny_score   (mdl_csr_cny_score),
      .mdl_csr_cny_checked (mdl_csr_cny_checked),
      .csr_mdl_urgent      (),
      .csr_log_enable      (),
      .csr_log_base        (),
      .csr_log_size        (),
      .csr_log_size_write  (),
      .csr_log_rd_index    (),
      .log_csr_wr_index    (log_csr_wr_index),
      .log_csr_busy        (log_csr_busy),
      .log_csr_full        (log_csr_full),
      .log_csr_event       (log_csr_event),
      .log_csr_written     (log_csr_written),
      .rx_csr_event        (rx_csr_event),
      .msg_csr_event       (msg_csr_event),
      .trg_csr_event       (trg_csr_event),
      .fsb_log_valid       (fsb_log_valid),
      .fsb_log_decision    (fsb_log_decision),
      .fsb_log_flags       (fsb_log_flags),
      .m_axis_tvalid       (m_axis_tvalid),
      .m_axis_tready       (m_axis_tready),
      .m_axis_tkind        (m_axis_tkind)
  );

  // ==========================================================================
  // Host reads
  // ==========================================================================
  wire [15:0] read_addr = {s_axil_araddr[15:2], 2'b00};
  wire        read_take = s_axil_arvalid && s_axil_arready;
  wire        read_stats = read_addr[15:8] == OFG_REG_STATS[15:8];
  wire [ 5:0] read_index = read_addr[7:2];

`ifdef CSR_CYCLE
  // ==========================================================================
  // Cycle count reference
  // ==========================================================================
  // pair_q is the count that the last CYCLE_LO read saw, 0 before the first.
  reg  [63:0] cycle_q;
  reg  [63:0] pair_q;
  reg         check_q;
  reg  [31:0] expected_q;

  wire        read_lo = read_take && read_addr == OFG_REG_CYCLE_LO;
  wire        read_hi = read_take && read_addr == OFG_REG_CYCLE_HI;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= 64'd0;
      pair_q  <= 64'd0;
      check_q <= 1'b0;
    end else begin
      cycle_q <= cycle_q + 64'd1;
      if (read_lo) pair_q <= cycle_q;
      if (read_take) check_q <= read_lo || read_hi;
    end
  end

  always @(posedge clk) begin
    if (read_lo) expected_q <= cycle_q[31:0];
    if (read_hi) expected_q <= pair_q[63:32];
  end

  // ==========================================================================
  // Cycle count properties
  // ==========================================================================
  // The count and the held upper word are asserted against the reference
  // as well, because neither reaches the port until a read and the step
  // would otherwise start from any value.
  always @(*) begin
    if (!init_q) begin
      f_cycle_count : assert (u_csr.cycle_q == cycle_q);
      f_cycle_held : assert (u_csr.cycle_hi_q == pair_q[63:32]);
      f_cycle_read : assert (!(s_axil_rvalid && check_q) || s_axil_rdata == expected_q);
    end
  end
`else
  // ==========================================================================
  // Counter reference
  // ==========================================================================
  // Every event is registered once and counted at the next edge. The
  // status and refusal events are taken from the command block inside
  // ofg_csr, because no port of the unit carries them.
  wire [ 3:0] status_op = u_csr.status_word[OFG_STS_OP_LSB+:4];
  wire [ 7:0] status_code = u_csr.status_word[OFG_STS_CODE_LSB+:8];
  wire        status_push = u_csr.status_push;
  wire        status_ok = status_code == OFG_ST_OK;
  wire        status_load_fail = status_op == OFG_OP_MDL_LOAD && status_code[7:4] == 4'h1;
  wire [15:0] epoch = mdl_csr_engine[31:16];

  reg  [COUNTERS-1:0] event_now;
  reg  [COUNTERS-1:0] event_q;
  reg  [         4:0] written_q;
  reg  [        15:0] epoch_q;
  reg  [        31:0] count_q   [0:COUNTERS-1];
  reg  [        31:0] expected_q;
  reg                 check_q;

  integer c;

  always @(*) begin
    event_now = {COUNTERS{1'b0}};
    for (c = 0; c < 8; c = c + 1) begin
      event_now[c]      = rx_csr_event[c];
      event_now[8 + c]  = msg_csr_event[c];
      event_now[16 + c] = trg_csr_event[c];
    end
    event_now[OFG_STAT_FRAME_GOOD]    = rx_csr_event[OFG_RX_EV_GOOD];
    event_now[OFG_STAT_FRAME_CUT]     = rx_csr_event[OFG_RX_EV_CUT];
    event_now[OFG_STAT_RETIRED]       = fsb_log_valid;
    event_now[OFG_STAT_RET_ABORT]     = fsb_log_valid && fsb_log_flags[OFG_FLAG_ABORT];
    event_now[OFG_STAT_RET_UNKNOWN]   = fsb_log_valid && fsb_log_flags[OFG_FLAG_UNKNOWN];
    event_now[OFG_STAT_RET_NO_MODEL]  = fsb_log_valid && fsb_log_flags[OFG_FLAG_NO_MODEL];
    event_now[OFG_STAT_RET_UNMAPPED]  = fsb_log_valid && fsb_log_flags[OFG_FLAG_UNMAPPED];
    event_now[OFG_STAT_BUY]           = fsb_log_valid && fsb_log_decision == OFG_DEC_BUY;
    event_now[OFG_STAT_SELL]          = fsb_log_valid && fsb_log_decision == OFG_DEC_SELL;
    event_now[OFG_STAT_NONE]          = fsb_log_valid && fsb_log_decision == OFG_DEC_NONE;
    event_now[OFG_STAT_EARLY]         = fsb_log_valid && fsb_log_flags[OFG_FLAG_EARLY];
    event_now[OFG_STAT_CONFIRM]       = m_axis_tvalid && m_axis_tready &&
                                        m_axis_tkind == OFG_REC_CONFIRM;
    event_now[OFG_STAT_LOG_WRITTEN]   = log_csr_written != 5'd0;
    event_now[OFG_STAT_LOG_RING_FULL] = log_csr_event[OFG_LOG_EV_RING_FULL];
    event_now[OFG_STAT_LOG_FIFO_FULL] = log_csr_event[OFG_LOG_EV_FIFO_FULL];
    event_now[OFG_STAT_LOG_ERROR]     = log_csr_event[OFG_LOG_EV_ERROR];
    event_now[OFG_STAT_CMD_OK]        = status_push && status_ok;
    event_now[OFG_STAT_CMD_LOAD_FAIL] = status_push && status_load_fail;
    event_now[OFG_STAT_CMD_FAIL]      = status_push && !status_ok && !status_load_fail;
    event_now[OFG_STAT_REFUSED]       = u_csr.cmd_refused;
    event_now[OFG_STAT_EPOCH]         = epoch != epoch_q;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q   <= {COUNTERS{1'b0}};
      written_q <= 5'd0;
      epoch_q   <= 16'd0;
      check_q   <= 1'b0;
      for (c = 0; c < COUNTERS; c = c + 1) count_q[c] <= 32'd0;
    end else begin
      event_q   <= event_now;
      written_q <= log_csr_written;
      epoch_q   <= epoch;
      if (read_take) check_q <= read_stats;
      for (c = 0; c < COUNTERS; c = c + 1) begin
        if (c == OFG_STAT_LOG_WRITTEN) count_q[c] <= count_q[c] + {27'd0, written_q};
        else count_q[c] <= count_q[c] + {31'd0, event_q[c]};
      end
    end
  end

  always @(posedge clk) begin
    if (read_take) expected_q <= {6'd0, read_index} < COUNTERS ? count_q[read_index] : 32'd0;
  end

  // ==========================================================================
  // Counter properties
  // ==========================================================================
  genvar gc;

  generate
    for (gc = 0; gc < COUNTERS; gc = gc + 1) begin : g_counter
      wire [31:0] counted = u_csr.count_q[gc*32+:32];

      always @(*) begin
        if (!init_q) f_count : assert (counted == count_q[gc]);
      end
    end
  endgenerate

  always @(*) begin
    if (!init_q) begin
      f_count_read : assert (!(s_axil_rvalid && check_q) || s_axil_rdata == expected_q);
    end
  end
`endif

endmodule
