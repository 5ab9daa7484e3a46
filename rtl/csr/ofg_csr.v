// ============================================================================
// ofg_csr.v
// Host registers, commands, status and statistics
// ============================================================================

module ofg_csr (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite subordinate
    // byte lanes and protection bits of a write address are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [15:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    output wire [ 1:0] s_axil_bresp,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    // byte lanes and protection bits of a read are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [15:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire        irq,

    // feed configuration
    output wire [  7:0] cfg_hdr_len,
    output wire [  7:0] cfg_seq_off,
    output wire [  3:0] cfg_seq_width,
    output wire [  7:0] cfg_type_off,
    output wire [ 15:0] cfg_udp_port,
    output wire         cfg_vlan_untagged,
    output wire         cfg_vlan_tagged,
    output wire         cfg_vlan_match,
    output wire [ 11:0] cfg_vlan_id,
    output wire [  7:0] cfg_group_en,
    output wire [255:0] cfg_group_addr,

    // commands and status
    output wire [255:0] csr_cmd_desc,
    output wire         csr_mdl_cmd_valid,
    input  wire         mdl_csr_cmd_ready,
    output wire         csr_ist_cmd_valid,
    input  wire         ist_csr_cmd_ready,
    output wire         csr_trg_cmd_valid,
    input  wire         trg_csr_cmd_ready,
    input  wire         mdl_csr_sts_valid,
    output wire         csr_mdl_sts_ready,
    input  wire [ 31:0] mdl_csr_sts_word,
    input  wire         ist_csr_sts_valid,
    output wire         csr_ist_sts_ready,
    input  wire [ 31:0] ist_csr_sts_word,
    input  wire         trg_csr_sts_valid,
    output wire         csr_trg_sts_ready,
    input  wire [ 31:0] trg_csr_sts_word,
    output wire         csr_trg_halt,
    // bit 0 of ENGINE is the halt state kept here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 31:0] mdl_csr_engine,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ 31:0] mdl_csr_banks,
    input  wire [ 31:0] mdl_csr_cny_index,
    input  wire [ 31:0] mdl_csr_cny_expected,
    input  wire [ 31:0] mdl_csr_cny_score,
    input  wire [ 15:0] mdl_csr_cny_checked,
    output wire         csr_mdl_urgent,

    // decision log ring
    output wire        csr_log_enable,
    output wire [63:0] csr_log_base,
    output wire [23:0] csr_log_size,
    output wire        csr_log_size_write,
    output wire [23:0] csr_log_rd_index,
    input  wire [23:0] log_csr_wr_index,
    input  wire        log_csr_busy,
    input  wire        log_csr_full,
    input  wire [ 2:0] log_csr_event,
    input  wire [ 4:0] log_csr_written,

    // statistics events
    input wire [9:0] rx_csr_event,
    input wire [7:0] msg_csr_event,
    input wire [7:0] trg_csr_event,

    // retire stream and trigger stream, snooped for counting
    input wire       fsb_log_valid,
    input wire [1:0] fsb_log_decision,
    // the canary flag never reaches the retire stream
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [5:0] fsb_log_flags,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire       m_axis_tvalid,
    input wire       m_axis_tready,
    input wire [1:0] m_axis_tkind
);

  `include "ofg_params.vh"
  `include "ofg_regs.vh"

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam integer COUNTERS = OFG_STAT_USED;
  localparam integer WORD_W = 32;
  localparam integer IDX_W = OFG_LOG_INDEX_W;
  localparam integer STEP_W = 5;

  // ==========================================================================
  // Write channel
  // ==========================================================================
  // Ready stays low until the first cycle after reset, so no transfer is
  // accepted while the block is in reset.
  reg         run_q;
  reg         aw_held_q;
  reg  [15:0] aw_addr_q;
  reg         w_held_q;
  reg  [31:0] w_data_q;
  reg  [ 3:0] w_strb_q;
  reg         bvalid_q;
  reg  [ 1:0] bresp_q;

  wire        aw_take = s_axil_awvalid & s_axil_awready;
  wire        w_take = s_axil_wvalid & s_axil_wready;
  wire        wr_fire = aw_held_q & w_held_q & !bvalid_q;

  wire [31:0] wr_mask = {{8{w_strb_q[3]}}, {8{w_strb_q[2]}}, {8{w_strb_q[1]}}, {8{w_strb_q[0]}}};
  wire [31:0] wr_set = w_data_q & wr_mask;
  wire [15:0] wr_addr = aw_addr_q;

  // ==========================================================================
  // Address decode
  // ==========================================================================
  function mapped;
    input [15:0] addr;
    begin
      mapped = (addr == OFG_REG_ID) | (addr == OFG_REG_VERSION) |
               (addr == OFG_REG_IRQ_STATUS) | (addr == OFG_REG_IRQ_MASK) |
               (addr == OFG_REG_ENGINE) | (addr == OFG_REG_BANKS) |
               (addr == OFG_REG_CYCLE_LO) | (addr == OFG_REG_CYCLE_HI) |
               (addr == OFG_REG_CANARY_INDEX) | (addr == OFG_REG_CANARY_EXPECTED) |
               (addr == OFG_REG_CANARY_SCORE) | (addr == OFG_REG_CANARY_CHECKED) |
               (addr[15:5] == OFG_REG_DESC0[15:5]) |
               (addr == OFG_REG_DOORBELL) | (addr == OFG_REG_CREDIT) |
               (addr == OFG_REG_STATUS) | (addr == OFG_REG_STATUS_CNT) |
               (addr == OFG_REG_FEED) | (addr == OFG_REG_UDP_PORT) |
               (addr == OFG_REG_VLAN) | (addr == OFG_REG_GROUP_EN) |
               (addr[15:5] == OFG_REG_GROUP0[15:5]) |
               ((addr[15:5] == OFG_REG_LOG_CTRL[15:5]) & (addr[4:2] <= 3'd6)) |
               (addr[15:8] == OFG_REG_STATS[15:8]);
    end
  endfunction

  wire wr_mapped = mapped(wr_addr);

  // ==========================================================================
  // Registers
  // ==========================================================================
  reg [OFG_IRQ_CAUSES-1:0] irq_mask_q;
  reg [31:0] feed_q;
  reg [15:0] udp_port_q;
  reg [31:0] vlan_q;
  reg [7:0] group_en_q;
  reg [255:0] group_addr_q;
  reg [255:0] desc_q;
  reg refused_q;
  reg irq_q;

  wire doorbell = wr_fire & (wr_addr == OFG_REG_DOORBELL);
  wire cmd_refused;
  wire status_pop;
  wire [31:0] status_head;
  wire [4:0] status_count;
  wire status_empty;
  wire [4:0] credit_used;
  wire status_push;
  // only the opcode and result code are counted
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] status_word;
  /* verilator lint_on UNUSEDSIGNAL */
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [14:0] queue_count;
  wire [4:0] urgent_count;
  wire own_pending;
  wire status_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // msg keeps the bytes ahead of the type byte for offsets up to 15 only, so
  // a FEED write with a larger type offset is refused whole.
  wire [31:0] feed_next = (feed_q & ~wr_mask) | wr_set;
  wire wr_feed_bad = (wr_addr == OFG_REG_FEED) & (feed_next[31:24] > OFG_TYPE_OFF_MAX[7:0]);
  wire wr_desc = wr_fire & (wr_addr[15:5] == OFG_REG_DESC0[15:5]);
  wire wr_group = wr_fire & (wr_addr[15:5] == OFG_REG_GROUP0[15:5]);
  wire [2:0] wr_word = wr_addr[4:2];

  wire        clear_refused = wr_fire &
                              (((wr_addr == OFG_REG_IRQ_STATUS) & wr_set[OFG_IRQ_REFUSED]) |
                               ((wr_addr == OFG_REG_CREDIT) & wr_set[8]));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_mask_q   <= {OFG_IRQ_CAUSES{1'b0}};
      feed_q       <= OFG_FEED_RESET;
      udp_port_q   <= 16'd0;
      vlan_q       <= OFG_VLAN_RESET;
      group_en_q   <= 8'd0;
      group_addr_q <= 256'd0;
      desc_q       <= 256'd0;
      refused_q    <= 1'b0;
    end else begin
      if (wr_fire & (wr_addr == OFG_REG_IRQ_MASK)) begin
        irq_mask_q <= (irq_mask_q & ~wr_mask[OFG_IRQ_CAUSES-1:0]) | wr_set[OFG_IRQ_CAUSES-1:0];
      end
      if (wr_fire & (wr_addr == OFG_REG_FEED) & !wr_feed_bad) begin
        feed_q <= feed_next & 32'hFF0F_FFFF;
      end
      if (wr_fire & (wr_addr == OFG_REG_UDP_PORT)) begin
        udp_port_q <= (udp_port_q & ~wr_mask[15:0]) | wr_set[15:0];
      end
      if (wr_fire & (wr_addr == OFG_REG_VLAN)) begin
        vlan_q <= ((vlan_q & ~wr_mask) | wr_set) & 32'h0FFF_0007;
      end
      if (wr_fire & (wr_addr == OFG_REG_GROUP_EN)) begin
        group_en_q <= (group_en_q & ~wr_mask[7:0]) | wr_set[7:0];
      end
      if (wr_group) begin
        group_addr_q[wr_word*WORD_W+:WORD_W] <=
            (group_addr_q[wr_word*WORD_W+:WORD_W] & ~wr_mask) | wr_set;
      end
      if (wr_desc) begin
        desc_q[wr_word*WORD_W+:WORD_W] <= (desc_q[wr_word*WORD_W+:WORD_W] & ~wr_mask) | wr_set;
      end

      // a refusal in the same cycle as the clear wins
      if (cmd_refused) begin
        refused_q <= 1'b1;
      end else if (clear_refused) begin
        refused_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Cycle count
  // ==========================================================================
  // A read of CYCLE_LO holds the upper word for the CYCLE_HI read behind it.
  reg  [63:0] cycle_q;
  reg  [31:0] cycle_hi_q;

  wire        rd_cycle_lo;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q    <= 64'd0;
      cycle_hi_q <= 32'd0;
    end else begin
      cycle_q <= cycle_q + 64'd1;
      if (rd_cycle_lo) begin
        cycle_hi_q <= cycle_q[63:32];
      end
    end
  end

  // ==========================================================================
  // Decision log registers
  // ==========================================================================
  // Base and size change only while the log is off and idle, so the write
  // engine never sees a ring move under it. Other writes there are dropped.
  reg              log_enable_q;
  reg              log_error_q;
  reg  [     63:4] log_base_q;
  reg  [IDX_W-1:0] log_size_q;
  reg              log_size_write_q;
  reg  [IDX_W-1:0] log_rd_index_q;

  wire             log_error = log_csr_event[OFG_LOG_EV_ERROR];
  wire             log_idle = !log_enable_q & !log_csr_busy;
  wire             wr_log_ctrl = wr_fire & (wr_addr == OFG_REG_LOG_CTRL) & w_strb_q[0];
  wire             wr_log_size = wr_fire & (wr_addr == OFG_REG_LOG_SIZE) & log_idle;

  // An index outside the ring would never meet the ring-full check of ofg_log,
  // so such a write is refused and a new size empties the ring.
  wire [IDX_W-1:0] rd_index_next = (log_rd_index_q & ~wr_mask[IDX_W-1:0]) | wr_set[IDX_W-1:0];
  wire             wr_rd_index_bad = (wr_addr == OFG_REG_LOG_RD_INDEX) &
                                     (rd_index_next >= log_size_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_enable_q     <= 1'b0;
      log_error_q      <= 1'b0;
      log_base_q       <= 60'd0;
      log_size_q       <= {IDX_W{1'b0}};
      log_size_write_q <= 1'b0;
      log_rd_index_q   <= {IDX_W{1'b0}};
    end else begin
      // an error response in the same cycle as an enable write wins
      if (log_error) begin
        log_enable_q <= 1'b0;
        log_error_q  <= 1'b1;
      end else if (wr_log_ctrl) begin
        log_enable_q <= w_data_q[OFG_LOG_CTRL_ENABLE];
        if (w_data_q[OFG_LOG_CTRL_ENABLE]) begin
          log_error_q <= 1'b0;
        end
      end
      if (wr_fire & (wr_addr == OFG_REG_LOG_BASE_LO) & log_idle) begin
        log_base_q[31:4] <= (log_base_q[31:4] & ~wr_mask[31:4]) | wr_set[31:4];
      end
      if (wr_fire & (wr_addr == OFG_REG_LOG_BASE_HI) & log_idle) begin
        log_base_q[63:32] <= (log_base_q[63:32] & ~wr_mask) | wr_set;
      end
      if (wr_log_size) begin
        log_size_q <= (log_size_q & ~wr_mask[IDX_W-1:0]) | wr_set[IDX_W-1:0];
      end
      log_size_write_q <= wr_log_size;
      if (wr_log_size) begin
        log_rd_index_q <= {IDX_W{1'b0}};
      end else if (wr_fire & (wr_addr == OFG_REG_LOG_RD_INDEX) & !wr_rd_index_bad) begin
        log_rd_index_q <= rd_index_next;
      end
    end
  end

  assign csr_log_enable     = log_enable_q;
  assign csr_log_base       = {log_base_q, 4'd0};
  assign csr_log_size       = log_size_q;
  assign csr_log_size_write = log_size_write_q;
  assign csr_log_rd_index   = log_rd_index_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q     <= 1'b0;
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
      bvalid_q  <= 1'b0;
    end else begin
      run_q <= 1'b1;
      if (aw_take) begin
        aw_held_q <= 1'b1;
      end else if (wr_fire) begin
        aw_held_q <= 1'b0;
      end
      if (w_take) begin
        w_held_q <= 1'b1;
      end else if (wr_fire) begin
        w_held_q <= 1'b0;
      end
      if (wr_fire) begin
        bvalid_q <= 1'b1;
      end else if (s_axil_bready) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  // address, data and response are read only behind their held or valid flag
  always @(posedge clk) begin
    if (aw_take) begin
      aw_addr_q <= {s_axil_awaddr[15:2], 2'b00};
    end
    if (w_take) begin
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end
    if (wr_fire) begin
      bresp_q <= (wr_mapped & !wr_feed_bad & !wr_rd_index_bad) ? RESP_OKAY : RESP_SLVERR;
    end
  end

  assign s_axil_awready = run_q & !aw_held_q;
  assign s_axil_wready  = run_q & !w_held_q;
  assign s_axil_bvalid  = bvalid_q;
  assign s_axil_bresp   = bresp_q;

  // ==========================================================================
  // Commands
  // ==========================================================================
  ofg_csr_cmd u_cmd (
      .clk              (clk),
      .rst_n            (rst_n),
      .doorbell         (doorbell),
      .staged           (desc_q),
      .status_pop       (status_pop),
      .status_head      (status_head),
      .status_count     (status_count),
      .status_empty     (status_empty),
      .credit_used      (credit_used),
      .refused          (cmd_refused),
      .status_word      (status_word),
      .halt             (csr_trg_halt),
      .csr_cmd_desc     (csr_cmd_desc),
      .csr_mdl_cmd_valid(csr_mdl_cmd_valid),
      .mdl_csr_cmd_ready(mdl_csr_cmd_ready),
      .csr_ist_cmd_valid(csr_ist_cmd_valid),
      .ist_csr_cmd_ready(ist_csr_cmd_ready),
      .csr_trg_cmd_valid(csr_trg_cmd_valid),
      .trg_csr_cmd_ready(trg_csr_cmd_ready),
      .mdl_csr_sts_valid(mdl_csr_sts_valid),
      .csr_mdl_sts_ready(csr_mdl_sts_ready),
      .mdl_csr_sts_word (mdl_csr_sts_word),
      .ist_csr_sts_valid(ist_csr_sts_valid),
      .csr_ist_sts_ready(csr_ist_sts_ready),
      .ist_csr_sts_word (ist_csr_sts_word),
      .trg_csr_sts_valid(trg_csr_sts_valid),
      .csr_trg_sts_ready(csr_trg_sts_ready),
      .trg_csr_sts_word (trg_csr_sts_word),
      .csr_mdl_urgent   (csr_mdl_urgent),
      .urgent_count     (urgent_count),
      .queue_count      (queue_count),
      .own_pending      (own_pending),
      .status_push      (status_push),
      .status_full      (status_full)
  );

  // ==========================================================================
  // Statistics
  // ==========================================================================
  // Sources are registered once, then counted, so every counter sits one
  // stage behind its event. Unit events keep their bit order in counters 0
  // to 23, and receive events 8 and 9 count in 43 and 44.
  localparam integer UNIT_EVENTS = 8 + 8 + OFG_TRG_EV_W;

  reg                    snoop_valid_q;
  reg  [            1:0] snoop_decision_q;
  reg  [            5:0] snoop_flags_q;
  reg                    confirm_q;
  reg                    sts_push_q;
  reg  [            3:0] sts_op_q;
  reg  [            7:0] sts_code_q;
  reg                    refused_event_q;
  reg  [OFG_EPOCH_W-1:0] epoch_q;
  reg                    switched_q;
  reg  [     STEP_W-1:0] log_written_q;
  reg  [            2:0] log_event_q;
  reg  [UNIT_EVENTS-1:0] unit_event_q;
  reg  [            1:0] frame_event_q;

  wire [OFG_EPOCH_W-1:0] epoch = mdl_csr_engine[31:16];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_valid_q   <= 1'b0;
      confirm_q       <= 1'b0;
      sts_push_q      <= 1'b0;
      refused_event_q <= 1'b0;
      epoch_q         <= {OFG_EPOCH_W{1'b0}};
      switched_q      <= 1'b0;
      log_written_q   <= {STEP_W{1'b0}};
      log_event_q     <= 3'd0;
      unit_event_q    <= {UNIT_EVENTS{1'b0}};
      frame_event_q   <= 2'd0;
    end else begin
      snoop_valid_q   <= fsb_log_valid;
      confirm_q       <= m_axis_tvalid & m_axis_tready & (m_axis_tkind == OFG_REC_CONFIRM);
      sts_push_q      <= status_push;
      refused_event_q <= cmd_refused;
      epoch_q         <= epoch;
      switched_q      <= (epoch != epoch_q);
      log_written_q   <= log_csr_written;
      log_event_q     <= log_csr_event;
      unit_event_q    <= {trg_csr_event, msg_csr_event, rx_csr_event[7:0]};
      frame_event_q   <= {rx_csr_event[OFG_RX_EV_CUT], rx_csr_event[OFG_RX_EV_GOOD]};
    end
  end

  // retire and status fields are counted only with their valid
  always @(posedge clk) begin
    snoop_decision_q <= fsb_log_decision;
    snoop_flags_q    <= fsb_log_flags;
    sts_op_q         <= status_word[OFG_STS_OP_LSB+:4];
    sts_code_q       <= status_word[OFG_STS_CODE_LSB+:8];
  end

  // status words by result
  wire sts_ok = sts_push_q & (sts_code_q == OFG_ST_OK);
  wire sts_load_fail = sts_push_q & (sts_op_q == OFG_OP_MDL_LOAD) & (sts_code_q[7:4] == 4'h1);
  wire sts_fail = sts_push_q & (sts_code_q != OFG_ST_OK) & !sts_load_fail;
  // a bad opcode word carries the low opcode bits, which can look like a load
  wire sts_own = (sts_code_q == OFG_ST_BAD_OPCODE);
  wire load_done = sts_push_q & (sts_op_q == OFG_OP_MDL_LOAD) & !sts_own;
  wire canary_done = sts_push_q & (sts_op_q == OFG_OP_MDL_CANARY) & !sts_own;

  reg [COUNTERS-1:0] count_event;

  always @* begin
    count_event = {COUNTERS{1'b0}};
    count_event[UNIT_EVENTS-1:0] = unit_event_q;
    count_event[OFG_STAT_FRAME_GOOD] = frame_event_q[0];
    count_event[OFG_STAT_FRAME_CUT] = frame_event_q[1];
    count_event[OFG_STAT_RETIRED] = snoop_valid_q;
    count_event[OFG_STAT_RET_ABORT] = snoop_valid_q & snoop_flags_q[OFG_FLAG_ABORT];
    count_event[OFG_STAT_RET_UNKNOWN] = snoop_valid_q & snoop_flags_q[OFG_FLAG_UNKNOWN];
    count_event[OFG_STAT_RET_NO_MODEL] = snoop_valid_q & snoop_flags_q[OFG_FLAG_NO_MODEL];
    count_event[OFG_STAT_RET_UNMAPPED] = snoop_valid_q & snoop_flags_q[OFG_FLAG_UNMAPPED];
    count_event[OFG_STAT_BUY] = snoop_valid_q & (snoop_decision_q == OFG_DEC_BUY);
    count_event[OFG_STAT_SELL] = snoop_valid_q & (snoop_decision_q == OFG_DEC_SELL);
    count_event[OFG_STAT_NONE] = snoop_valid_q & (snoop_decision_q == OFG_DEC_NONE);
    count_event[OFG_STAT_EARLY] = snoop_valid_q & snoop_flags_q[OFG_FLAG_EARLY];
    count_event[OFG_STAT_CONFIRM] = confirm_q;
    count_event[OFG_STAT_LOG_WRITTEN] = (log_written_q != {STEP_W{1'b0}});
    count_event[OFG_STAT_LOG_RING_FULL] = log_event_q[OFG_LOG_EV_RING_FULL];
    count_event[OFG_STAT_LOG_FIFO_FULL] = log_event_q[OFG_LOG_EV_FIFO_FULL];
    count_event[OFG_STAT_LOG_ERROR] = log_event_q[OFG_LOG_EV_ERROR];
    count_event[OFG_STAT_CMD_OK] = sts_ok;
    count_event[OFG_STAT_CMD_LOAD_FAIL] = sts_load_fail;
    count_event[OFG_STAT_CMD_FAIL] = sts_fail;
    count_event[OFG_STAT_REFUSED] = refused_event_q;
    count_event[OFG_STAT_EPOCH] = switched_q;
  end

  reg     [COUNTERS*WORD_W-1:0] count_q;

  integer                       c;

  // The log written counter steps by the records of one burst, every other
  // counter by one.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= {(COUNTERS * WORD_W) {1'b0}};
    end else begin
      for (c = 0; c < COUNTERS; c = c + 1) begin
        if (count_event[c]) begin
          if (c == OFG_STAT_LOG_WRITTEN) begin
            count_q[c*WORD_W+:WORD_W] <= count_q[c*WORD_W+:WORD_W] +
                                         {{(WORD_W - STEP_W) {1'b0}}, log_written_q};
          end else begin
            count_q[c*WORD_W+:WORD_W] <= count_q[c*WORD_W+:WORD_W] + 1'b1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Interrupts
  // ==========================================================================
  // Causes 2 and up are sticky and cleared by writing 1. A cause raised in
  // the same cycle as its clear stays set.
  reg [OFG_IRQ_CAUSES-1:2] cause_q;

  wire [OFG_IRQ_CAUSES-1:2] cause_set;
  wire [OFG_IRQ_CAUSES-1:2] cause_clear = {(OFG_IRQ_CAUSES - 2) {wr_fire & (wr_addr == OFG_REG_IRQ_STATUS)}} &
                                          wr_set[OFG_IRQ_CAUSES-1:2];

  assign cause_set[OFG_IRQ_LOAD] = load_done;
  assign cause_set[OFG_IRQ_COMMIT] = switched_q;
  assign cause_set[OFG_IRQ_CANARY] = canary_done;
  assign cause_set[OFG_IRQ_LOG_FULL] = log_event_q[OFG_LOG_EV_RING_FULL];
  assign cause_set[OFG_IRQ_LOG_ERROR] = log_event_q[OFG_LOG_EV_ERROR];

  wire [OFG_IRQ_CAUSES-1:0] irq_status = {cause_q, refused_q, !status_empty};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cause_q <= {(OFG_IRQ_CAUSES - 2) {1'b0}};
      irq_q   <= 1'b0;
    end else begin
      cause_q <= cause_set | (cause_q & ~cause_clear);
      irq_q   <= |(irq_status & irq_mask_q);
    end
  end

  // ==========================================================================
  // Read channel
  // ==========================================================================
  reg         rvalid_q;
  reg  [31:0] rdata_q;
  reg  [ 1:0] rresp_q;
  reg  [31:0] rd_value;

  wire [15:0] rd_addr = {s_axil_araddr[15:2], 2'b00};
  wire        ar_take = s_axil_arvalid & s_axil_arready;
  wire [ 4:0] credit_free = OFG_CMD_CREDITS[4:0] - credit_used;
  wire [ 5:0] stat_index = rd_addr[7:2];

  assign status_pop  = ar_take & (rd_addr == OFG_REG_STATUS);
  assign rd_cycle_lo = ar_take & (rd_addr == OFG_REG_CYCLE_LO);

  always @* begin
    rd_value = 32'd0;
    if (rd_addr[15:5] == OFG_REG_DESC0[15:5]) begin
      rd_value = desc_q[rd_addr[4:2]*WORD_W+:WORD_W];
    end else if (rd_addr[15:5] == OFG_REG_GROUP0[15:5]) begin
      rd_value = group_addr_q[rd_addr[4:2]*WORD_W+:WORD_W];
    end else if (rd_addr[15:8] == OFG_REG_STATS[15:8]) begin
      if (stat_index < COUNTERS[5:0]) begin
        rd_value = count_q[stat_index*WORD_W+:WORD_W];
      end
    end else begin
      case (rd_addr)
        OFG_REG_ID:              rd_value = OFG_ID_VALUE;
        OFG_REG_VERSION:         rd_value = OFG_VERSION_VALUE;
        OFG_REG_IRQ_STATUS:      rd_value = {{(32 - OFG_IRQ_CAUSES) {1'b0}}, irq_status};
        OFG_REG_IRQ_MASK:        rd_value = {{(32 - OFG_IRQ_CAUSES) {1'b0}}, irq_mask_q};
        OFG_REG_ENGINE:          rd_value = {mdl_csr_engine[31:1], csr_trg_halt};
        OFG_REG_BANKS:           rd_value = mdl_csr_banks;
        OFG_REG_CYCLE_LO:        rd_value = cycle_q[31:0];
        OFG_REG_CYCLE_HI:        rd_value = cycle_hi_q;
        OFG_REG_CANARY_INDEX:    rd_value = mdl_csr_cny_index;
        OFG_REG_CANARY_EXPECTED: rd_value = mdl_csr_cny_expected;
        OFG_REG_CANARY_SCORE:    rd_value = mdl_csr_cny_score;
        OFG_REG_CANARY_CHECKED:  rd_value = {16'd0, mdl_csr_cny_checked};
        OFG_REG_LOG_CTRL:        rd_value = {31'd0, log_enable_q};
        OFG_REG_LOG_STATUS:      rd_value = {29'd0, log_error_q, log_csr_full, log_csr_busy};
        OFG_REG_LOG_BASE_LO:     rd_value = {log_base_q[31:4], 4'd0};
        OFG_REG_LOG_BASE_HI:     rd_value = log_base_q[63:32];
        OFG_REG_LOG_SIZE:        rd_value = {{(32 - IDX_W) {1'b0}}, log_size_q};
        OFG_REG_LOG_WR_INDEX:    rd_value = {{(32 - IDX_W) {1'b0}}, log_csr_wr_index};
        OFG_REG_LOG_RD_INDEX:    rd_value = {{(32 - IDX_W) {1'b0}}, log_rd_index_q};
        OFG_REG_CREDIT:          rd_value = {23'd0, refused_q, 3'd0, credit_free};
        OFG_REG_STATUS:          rd_value = status_empty ? 32'd0 : status_head;
        OFG_REG_STATUS_CNT:      rd_value = {27'd0, status_count};
        OFG_REG_FEED:            rd_value = feed_q;
        OFG_REG_UDP_PORT:        rd_value = {16'd0, udp_port_q};
        OFG_REG_VLAN:            rd_value = vlan_q;
        OFG_REG_GROUP_EN:        rd_value = {24'd0, group_en_q};
        default:                 rd_value = 32'd0;
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rvalid_q <= 1'b0;
    end else begin
      if (ar_take) begin
        rvalid_q <= 1'b1;
      end else if (s_axil_rready) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  // data and response are read only with rvalid_q
  always @(posedge clk) begin
    if (ar_take) begin
      rdata_q <= mapped(rd_addr) ? rd_value : 32'd0;
      rresp_q <= mapped(rd_addr) ? RESP_OKAY : RESP_SLVERR;
    end
  end

  assign s_axil_arready    = run_q & !rvalid_q;
  assign s_axil_rvalid     = rvalid_q;
  assign s_axil_rdata      = rdata_q;
  assign s_axil_rresp      = rresp_q;
  assign irq               = irq_q;

  // ==========================================================================
  // Configuration outputs
  // ==========================================================================
  assign cfg_hdr_len       = feed_q[7:0];
  assign cfg_seq_off       = feed_q[15:8];
  assign cfg_seq_width     = feed_q[19:16];
  assign cfg_type_off      = feed_q[31:24];
  assign cfg_udp_port      = udp_port_q;
  assign cfg_vlan_untagged = vlan_q[0];
  assign cfg_vlan_tagged   = vlan_q[1];
  assign cfg_vlan_match    = vlan_q[2];
  assign cfg_vlan_id       = vlan_q[27:16];
  assign cfg_group_en      = group_en_q;
  assign cfg_group_addr    = group_addr_q;

endmodule
