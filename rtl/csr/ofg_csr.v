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

    // statistics events
    input wire [7:0] rx_csr_event,
    input wire [7:0] msg_csr_event,
    input wire [7:0] trg_csr_event
);

  `include "ofg_params.vh"
  `include "ofg_regs.vh"

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam integer COUNTERS = OFG_RX_EV_W + 8 + OFG_TRG_EV_W;
  localparam integer WORD_W = 32;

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
               (addr[15:5] == OFG_REG_DESC0[15:5]) |
               (addr == OFG_REG_DOORBELL) | (addr == OFG_REG_CREDIT) |
               (addr == OFG_REG_STATUS) | (addr == OFG_REG_STATUS_CNT) |
               (addr == OFG_REG_FEED) | (addr == OFG_REG_UDP_PORT) |
               (addr == OFG_REG_VLAN) | (addr == OFG_REG_GROUP_EN) |
               (addr[15:5] == OFG_REG_GROUP0[15:5]) |
               (addr[15:7] == OFG_REG_STATS[15:7]);
    end
  endfunction

  wire wr_mapped = mapped(wr_addr);
  wire wr_desc = wr_fire & (wr_addr[15:5] == OFG_REG_DESC0[15:5]);
  wire wr_group = wr_fire & (wr_addr[15:5] == OFG_REG_GROUP0[15:5]);
  wire [2:0] wr_word = wr_addr[4:2];

  // ==========================================================================
  // Registers
  // ==========================================================================
  reg [1:0] irq_mask_q;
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
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [14:0] queue_count;
  wire own_pending;
  wire status_push;
  wire status_full;
  /* verilator lint_on UNUSEDSIGNAL */

  wire        clear_refused = wr_fire &
                              (((wr_addr == OFG_REG_IRQ_STATUS) & wr_set[OFG_IRQ_REFUSED]) |
                               ((wr_addr == OFG_REG_CREDIT) & wr_set[8]));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_mask_q   <= 2'd0;
      feed_q       <= OFG_FEED_RESET;
      udp_port_q   <= 16'd0;
      vlan_q       <= OFG_VLAN_RESET;
      group_en_q   <= 8'd0;
      group_addr_q <= 256'd0;
      desc_q       <= 256'd0;
      refused_q    <= 1'b0;
      irq_q        <= 1'b0;
    end else begin
      if (wr_fire & (wr_addr == OFG_REG_IRQ_MASK)) begin
        irq_mask_q <= (irq_mask_q & ~wr_mask[1:0]) | wr_set[1:0];
      end
      if (wr_fire & (wr_addr == OFG_REG_FEED)) begin
        feed_q <= ((feed_q & ~wr_mask) | wr_set) & 32'hFF0F_FFFF;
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

      irq_q <= |({refused_q, !status_empty} & irq_mask_q);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q     <= 1'b0;
      aw_held_q <= 1'b0;
      aw_addr_q <= 16'd0;
      w_held_q  <= 1'b0;
      w_data_q  <= 32'd0;
      w_strb_q  <= 4'd0;
      bvalid_q  <= 1'b0;
      bresp_q   <= RESP_OKAY;
    end else begin
      run_q <= 1'b1;
      if (aw_take) begin
        aw_held_q <= 1'b1;
        aw_addr_q <= {s_axil_awaddr[15:2], 2'b00};
      end else if (wr_fire) begin
        aw_held_q <= 1'b0;
      end
      if (w_take) begin
        w_held_q <= 1'b1;
        w_data_q <= s_axil_wdata;
        w_strb_q <= s_axil_wstrb;
      end else if (wr_fire) begin
        w_held_q <= 1'b0;
      end
      if (wr_fire) begin
        bvalid_q <= 1'b1;
        bresp_q  <= wr_mapped ? RESP_OKAY : RESP_SLVERR;
      end else if (s_axil_bready) begin
        bvalid_q <= 1'b0;
      end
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
      .queue_count      (queue_count),
      .own_pending      (own_pending),
      .status_push      (status_push),
      .status_full      (status_full)
  );

  // ==========================================================================
  // Statistics
  // ==========================================================================
  reg     [       COUNTERS-1:0] event_q;
  reg     [COUNTERS*WORD_W-1:0] count_q;

  integer                       c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= {COUNTERS{1'b0}};
      count_q <= {(COUNTERS * WORD_W) {1'b0}};
    end else begin
      event_q <= {trg_csr_event, msg_csr_event, rx_csr_event};
      for (c = 0; c < COUNTERS; c = c + 1) begin
        if (event_q[c]) begin
          count_q[c*WORD_W+:WORD_W] <= count_q[c*WORD_W+:WORD_W] + 1'b1;
        end
      end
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
  wire [ 4:0] stat_index = rd_addr[6:2];

  assign status_pop = ar_take & (rd_addr == OFG_REG_STATUS);

  always @* begin
    rd_value = 32'd0;
    if (rd_addr[15:5] == OFG_REG_DESC0[15:5]) begin
      rd_value = desc_q[rd_addr[4:2]*WORD_W+:WORD_W];
    end else if (rd_addr[15:5] == OFG_REG_GROUP0[15:5]) begin
      rd_value = group_addr_q[rd_addr[4:2]*WORD_W+:WORD_W];
    end else if (rd_addr[15:7] == OFG_REG_STATS[15:7]) begin
      if (stat_index < COUNTERS[4:0]) begin
        rd_value = count_q[stat_index*WORD_W+:WORD_W];
      end
    end else begin
      case (rd_addr)
        OFG_REG_ID:         rd_value = OFG_ID_VALUE;
        OFG_REG_VERSION:    rd_value = OFG_VERSION_VALUE;
        OFG_REG_IRQ_STATUS: rd_value = {30'd0, refused_q, !status_empty};
        OFG_REG_IRQ_MASK:   rd_value = {30'd0, irq_mask_q};
        OFG_REG_ENGINE:     rd_value = {mdl_csr_engine[31:1], csr_trg_halt};
        OFG_REG_BANKS:      rd_value = mdl_csr_banks;
        OFG_REG_CREDIT:     rd_value = {23'd0, refused_q, 3'd0, credit_free};
        OFG_REG_STATUS:     rd_value = status_empty ? 32'd0 : status_head;
        OFG_REG_STATUS_CNT: rd_value = {27'd0, status_count};
        OFG_REG_FEED:       rd_value = feed_q;
        OFG_REG_UDP_PORT:   rd_value = {16'd0, udp_port_q};
        OFG_REG_VLAN:       rd_value = vlan_q;
        OFG_REG_GROUP_EN:   rd_value = {24'd0, group_en_q};
        default:            rd_value = 32'd0;
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rvalid_q <= 1'b0;
      rdata_q  <= 32'd0;
      rresp_q  <= RESP_OKAY;
    end else begin
      if (ar_take) begin
        rvalid_q <= 1'b1;
        rdata_q  <= mapped(rd_addr) ? rd_value : 32'd0;
        rresp_q  <= mapped(rd_addr) ? RESP_OKAY : RESP_SLVERR;
      end else if (s_axil_rready) begin
        rvalid_q <= 1'b0;
      end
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
