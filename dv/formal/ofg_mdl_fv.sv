// ============================================================================
// ofg_mdl_fv.sv
// Formal harness of bank ownership and epochs in mdl
// ============================================================================

module ofg_mdl_fv (
    input wire         clk,
    input wire         rst_n,
    input wire         cmd_valid,
    input wire [255:0] cmd_desc,
    input wire         sts_ready,
    input wire         msg_start,
    input wire [ 31:0] msg_seq,
    input wire         release_valid,
    input wire         release_bank,
    input wire         rx_busy,
    input wire         urgent
);

  localparam integer CTX = 8;

  // ==========================================================================
  // Design
  // ==========================================================================
  wire        msg_bank;
  wire        msg_bank_valid;
  wire [15:0] msg_epoch;
  wire [31:0] engine;
  wire [31:0] banks;

  ofg_mdl u_mdl (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .csr_mdl_cmd_valid      (cmd_valid),
      .mdl_csr_cmd_ready      (),
      .csr_cmd_desc           (cmd_desc),
      .mdl_csr_sts_valid      (),
      .csr_mdl_sts_ready      (sts_ready),
      .mdl_csr_sts_word       (),
      .mdl_csr_engine         (engine),
      .mdl_csr_banks          (banks),
      .csr_mdl_urgent         (urgent),
      .msg_mdl_start          (msg_start),
      .msg_mdl_seq            (msg_seq),
      .mdl_msg_bank           (msg_bank),
      .mdl_msg_bank_valid     (msg_bank_valid),
      .mdl_msg_epoch          (msg_epoch),
      .fsb_mdl_release_valid  (release_valid),
      .fsb_mdl_release_bank   (release_bank),
      .rx_busy                (rx_busy),
      .mdl_fsb_cny_alloc_valid(),
      .fsb_mdl_cny_alloc_ready(1'b0),
      .fsb_mdl_cny_alloc_ctx  (3'd0),
      .mdl_fsb_cny_alloc_bank (),
      .mdl_fsb_cny_alloc_epoch(),
      .mdl_fsb_cny_alloc_seq  (),
      .mdl_fsb_cny_ann_valid  (),
      .fsb_mdl_cny_ann_taken  (1'b0),
      .mdl_fsb_cny_ann_ctx    (),
      .mdl_fsb_cny_ann_mask   (),
      .mdl_fsb_cny_ann_feat   (),
      .mdl_fsb_cny_land_valid (),
      .mdl_fsb_cny_land_ctx   (),
      .mdl_fsb_cny_land_mask  (),
      .mdl_fsb_cny_land_value (),
      .mdl_fsb_cny_end_valid  (),
      .mdl_fsb_cny_end_ctx    (),
      .mdl_fsb_cny_end_count  (),
      .mdl_fsb_cny_end_flags  (),
      .fsb_mdl_cny_done_valid (1'b0),
      .fsb_mdl_cny_done_score (24'd0),
      .fsb_mdl_cny_done_abort (1'b0),
      .mdl_csr_cny_index      (),
      .mdl_csr_cny_expected   (),
      .mdl_csr_cny_score      (),
      .mdl_csr_cny_checked    (),
      .mdl_pw_valid           (),
      .mdl_pw_table           (),
      .mdl_pw_bank            (),
      .mdl_pw_addr            (),
      .mdl_pw_data            (),
      .msg_pw_ready           (1'b1),
      .ist_pw_ready           (1'b1),
      .fsb_pw_ready           (1'b1),
      .cmp_pw_ready           (1'b1),
      .acc_pw_ready           (1'b1),
      .mdl_cfg_shape          (),
      .mdl_cfg_early          (),
      .mdl_cfg_buy            (),
      .mdl_cfg_sell           (),
      .mdl_cfg_lsum           (),
      .mdl_cfg_usum           (),
      .mdl_cfg_ewma_k         (),
      .m_axi_arid             (),
      .m_axi_araddr           (),
      .m_axi_arlen            (),
      .m_axi_arsize           (),
      .m_axi_arburst          (),
      .m_axi_arlock           (),
      .m_axi_arcache          (),
      .m_axi_arprot           (),
      .m_axi_arvalid          (),
      .m_axi_arready          (1'b0),
      .m_axi_rid              (4'd0),
      .m_axi_rdata            (128'd0),
      .m_axi_rresp            (2'd0),
      .m_axi_rlast            (1'b0),
      .m_axi_rvalid           (1'b0),
      .m_axi_rready           ()
  );

  // ==========================================================================
  // Engine and bank status
  // ==========================================================================
  wire [15:0] epoch = engine[31:16];
  wire active_bank = engine[2];
  wire active_valid = engine[1];
  wire [1:0] clean = {banks[8], banks[0]};
  wire [1:0] active = {banks[10], banks[2]};
  wire [1:0] draining = {banks[11], banks[3]};
  wire [1:0] loading = {banks[12], banks[4]};

  // ==========================================================================
  // Messages in flight per bank
  // ==========================================================================
  // A message holds the bank it started on until fsb releases it. At most
  // eight are in flight, and a release names a bank that one of them holds.
  reg [3:0] flight_q[0:1];
  reg start_q;
  reg [15:0] start_epoch_q;
  reg start_bank_q;

  wire start_holds = msg_start && msg_bank_valid;
  wire [4:0] flight_total = flight_q[0] + flight_q[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q[0] <= 4'd0;
      flight_q[1] <= 4'd0;
      start_q     <= 1'b0;
    end else begin
      flight_q[0] <= flight_q[0] + (start_holds && !msg_bank) - (release_valid && !release_bank);
      flight_q[1] <= flight_q[1] + (start_holds && msg_bank) - (release_valid && release_bank);
      start_q     <= start_holds;
    end
  end

  always @(posedge clk) begin
    start_epoch_q <= msg_epoch;
    start_bank_q  <= msg_bank;
  end

  reg init_q = 1'b1;

  always @(posedge clk) init_q <= 1'b0;

  always @(*) begin
    assume (rst_n == !init_q);
    if (msg_start) assume (flight_total < CTX);
    if (release_valid) assume (flight_q[release_bank] != 4'd0);
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  reg [15:0] epoch_q;
  reg active_bank_q;
  reg active_valid_q;
  reg past_q = 1'b0;
  reg msg_start_q;
  reg armed_q;

  always @(posedge clk) begin
    past_q         <= !init_q;
    epoch_q        <= epoch;
    active_bank_q  <= active_bank;
    active_valid_q <= active_valid;
    msg_start_q    <= msg_start;
    armed_q        <= engine[3];
  end

`ifdef MDL_WRAP
  // A switch is a message start at which the armed flag (ENGINE bit 3)
  // falls, because no model command runs in a cycle with a message start.
  // The induction step starts from any epoch, 0xFFFF included.
  wire switched = msg_start_q && armed_q && !engine[3];

  always @(*) begin
    if (past_q) begin
      f_epoch_step : assert (epoch == epoch_q + {15'd0, switched});
      f_epoch_start : assert (!msg_start_q || start_epoch_q == epoch);
    end
  end
`else
  integer b;

  always @(*) begin
    if (!init_q) begin
      // a message starts on the engine state it leaves behind
      f_start_epoch :
      assert (!start_q || (epoch == start_epoch_q && active_valid && active_bank == start_bank_q));
      f_start_clean : assert (!start_holds || clean[msg_bank]);
      f_start_offer : assert (!msg_start || msg_epoch == epoch || msg_epoch == epoch + 16'd1);
      for (b = 0; b < 2; b = b + 1) begin
        assert (!loading[b] || (flight_q[b] == 4'd0 && !active[b]));
        assert (!start_holds || !loading[msg_bank]);
        assert (active[b] || draining[b] == (flight_q[b] != 4'd0));
      end
    end
    if (past_q) begin
      f_switch_at_start :
      assert (start_q || (epoch == epoch_q && active_bank == active_bank_q &&
                          active_valid == active_valid_q));
    end
  end
`endif

endmodule
