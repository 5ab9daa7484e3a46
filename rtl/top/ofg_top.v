// ============================================================================
// ofg_top.v
// offing-gbdt signal engine top level
// ============================================================================

module ofg_top (
    input wire clk,
    input wire rst_n,

    // receive
    input wire [63:0] xgmii_rxd,
    input wire [ 7:0] xgmii_rxc,

    // time of day
    input wire [63:0] tod_ns,

    // host registers
    input  wire [15:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    output wire [ 1:0] s_axil_bresp,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    input  wire [15:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,

    // host memory
    output wire [  3:0] m_axi_arid,
    output wire [ 63:0] m_axi_araddr,
    output wire [  7:0] m_axi_arlen,
    output wire [  2:0] m_axi_arsize,
    output wire [  1:0] m_axi_arburst,
    output wire         m_axi_arlock,
    output wire [  3:0] m_axi_arcache,
    output wire [  2:0] m_axi_arprot,
    output wire         m_axi_arvalid,
    input  wire         m_axi_arready,
    input  wire [  3:0] m_axi_rid,
    input  wire [127:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready,
    output wire [  3:0] m_axi_awid,
    output wire [ 63:0] m_axi_awaddr,
    output wire [  7:0] m_axi_awlen,
    output wire [  2:0] m_axi_awsize,
    output wire [  1:0] m_axi_awburst,
    output wire         m_axi_awlock,
    output wire [  3:0] m_axi_awcache,
    output wire [  2:0] m_axi_awprot,
    output wire         m_axi_awvalid,
    input  wire         m_axi_awready,
    output wire [127:0] m_axi_wdata,
    output wire [ 15:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    input  wire [  3:0] m_axi_bid,
    input  wire [  1:0] m_axi_bresp,
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready,

    // triggers
    output wire [127:0] m_axis_tdata,
    output wire         m_axis_tvalid,
    input  wire         m_axis_tready,
    output wire         m_axis_tlast,

    // interrupt
    output wire irq
);

  `include "ofg_params.vh"

  localparam integer LAND_SLOTS = OFG_LAND_PORTS * OFG_MSG_LAND;
  localparam integer PUSH_RUNS = LAND_SLOTS * OFG_GROUPS;
  localparam integer EXIT_PORTS = 2 * OFG_GROUPS;

  // ==========================================================================
  // Reset
  // ==========================================================================
  wire rst_sync_n;

  ofg_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(rst_sync_n)
  );

  // ==========================================================================
  // Interconnect
  // ==========================================================================

  // feed configuration
  wire [                           7:0] cfg_hdr_len;
  wire [                           7:0] cfg_seq_off;
  wire [                           3:0] cfg_seq_width;
  wire [                           7:0] cfg_type_off;
  wire [                          15:0] cfg_udp_port;
  wire                                  cfg_vlan_untagged;
  wire                                  cfg_vlan_tagged;
  wire                                  cfg_vlan_match;
  wire [                          11:0] cfg_vlan_id;
  wire [                           7:0] cfg_group_en;
  wire [                         255:0] cfg_group_addr;

  // rx to msg
  wire                                  rx_msg_valid;
  wire                                  msg_rx_ready;
  wire [                           1:0] rx_msg_kind;
  wire [                          63:0] rx_msg_data;
  wire [                           3:0] rx_msg_bytes;
  wire                                  rx_msg_last;
  wire [               OFG_FRAME_W-1:0] rx_msg_frame;
  wire                                  rx_msg_ok;
  wire                                  rx_busy;
  wire [               OFG_RX_EV_W-1:0] rx_csr_event;

  // msg and mdl
  wire                                  msg_mdl_start;
  wire [                 OFG_SEQ_W-1:0] msg_mdl_seq;
  wire                                  mdl_msg_bank;
  wire                                  mdl_msg_bank_valid;
  wire [               OFG_EPOCH_W-1:0] mdl_msg_epoch;
  wire [                           7:0] msg_csr_event;

  // msg to fsb
  wire                                  msg_fsb_alloc_valid;
  wire                                  fsb_msg_alloc_ready;
  wire [                 OFG_CTX_W-1:0] fsb_msg_alloc_ctx;
  wire                                  msg_fsb_alloc_bank;
  wire [               OFG_EPOCH_W-1:0] msg_fsb_alloc_epoch;
  wire [                 OFG_SEQ_W-1:0] msg_fsb_alloc_seq;
  wire [               OFG_FRAME_W-1:0] msg_fsb_alloc_frame;
  wire [               OFG_STAMP_W-1:0] msg_fsb_alloc_stamp;
  wire [               OFG_FLAGS_W-1:0] msg_fsb_alloc_flags;
  wire                                  msg_fsb_ann_open;
  wire                                  fsb_msg_ann_ready;
  wire [                 OFG_CTX_W-1:0] msg_fsb_ann_ctx;
  wire [              OFG_MSG_LAND-1:0] msg_fsb_ann_now;
  wire [              OFG_MSG_LAND-1:0] msg_fsb_ann_wait;
  wire [            3*OFG_MSG_LAND-1:0] msg_fsb_ann_lane;
  wire                                  msg_fsb_ann_rx;
  wire [OFG_MSG_LAND*OFG_FEAT_ID_W-1:0] msg_fsb_ann_feat;
  wire                                  msg_fsb_land_valid;
  wire [                 OFG_CTX_W-1:0] msg_fsb_land_ctx;
  wire [              OFG_MSG_LAND-1:0] msg_fsb_land_mask;
  wire [   OFG_MSG_LAND*OFG_FEAT_W-1:0] msg_fsb_land_value;
  wire                                  msg_fsb_end_valid;
  wire [                 OFG_CTX_W-1:0] msg_fsb_end_ctx;
  wire [           OFG_TPL_COUNT_W-1:0] msg_fsb_end_count;
  wire [               OFG_FLAGS_W-1:0] msg_fsb_end_flags;
  wire                                  msg_fsb_eof_valid;
  wire                                  fsb_msg_eof_ready;
  wire [               OFG_FRAME_W-1:0] msg_fsb_eof_frame;
  wire                                  msg_fsb_eof_ok;

  // msg to ist
  wire                                  ist_msg_ready;
  wire                                  msg_ist_start_valid;
  wire [                 OFG_CTX_W-1:0] msg_ist_start_ctx;
  wire                                  msg_ist_start_bank;
  wire [               OFG_FLAGS_W-1:0] msg_ist_start_flags;
  wire                                  msg_ist_start_has_key;
  wire                                  msg_ist_start_has_price;
  wire                                  msg_ist_start_has_size;
  wire [               OFG_DERIVED-1:0] msg_ist_start_dmask;
  wire [ OFG_DERIVED*OFG_FEAT_ID_W-1:0] msg_ist_start_dfeat;
  wire [                OFG_TIME_W-1:0] msg_ist_start_time;
  wire                                  msg_ist_key_valid;
  wire [                 OFG_CTX_W-1:0] msg_ist_key_ctx;
  wire [                 OFG_KEY_W-1:0] msg_ist_key;
  wire                                  msg_ist_price_valid;
  wire [                 OFG_CTX_W-1:0] msg_ist_price_ctx;
  wire [                 OFG_RAW_W-1:0] msg_ist_price;
  wire                                  msg_ist_size_valid;
  wire [                 OFG_CTX_W-1:0] msg_ist_size_ctx;
  wire [                 OFG_RAW_W-1:0] msg_ist_size;
  wire                                  msg_ist_end_valid;
  wire [                 OFG_CTX_W-1:0] msg_ist_end_ctx;
  wire                                  msg_ist_end_abort;

  // ist to fsb
  wire                                  ist_fsb_ann_valid;
  wire                                  fsb_ist_ann_ready;
  wire [                 OFG_CTX_W-1:0] ist_fsb_ann_ctx;
  wire [              OFG_IST_LAND-1:0] ist_fsb_ann_mask;
  wire [OFG_IST_LAND*OFG_FEAT_ID_W-1:0] ist_fsb_ann_feat;
  wire                                  ist_fsb_land_valid;
  wire [                 OFG_CTX_W-1:0] ist_fsb_land_ctx;
  wire [              OFG_IST_LAND-1:0] ist_fsb_land_mask;
  wire [   OFG_IST_LAND*OFG_FEAT_W-1:0] ist_fsb_land_value;
  wire                                  ist_fsb_map_valid;
  wire [                 OFG_CTX_W-1:0] ist_fsb_map_ctx;
  wire [                OFG_SLOT_W-1:0] ist_fsb_map_slot;
  wire                                  ist_fsb_map_mapped;
  wire                                  ist_fsb_map_enable;
  wire [                OFG_RGRP_W-1:0] ist_fsb_map_rgroup;
  wire                                  ist_fsb_done_valid;
  wire [                 OFG_CTX_W-1:0] ist_fsb_done_ctx;
  wire [                           2:0] ist_fsb_done_count;

  // fsb to cmp and acc
  wire [            OFG_LAND_PORTS-1:0] fsb_cmp_push_valid;
  wire [  OFG_LAND_PORTS*OFG_CTX_W-1:0] fsb_cmp_push_ctx;
  wire [            OFG_LAND_PORTS-1:0] fsb_cmp_push_bank;
  wire                                  fsb_cmp_push_cny;
  wire [   PUSH_RUNS*OFG_REC_IDX_W-1:0] fsb_cmp_push_start;
  wire [   PUSH_RUNS*OFG_RUN_LEN_W-1:0] fsb_cmp_push_len;
  wire                                  cmp_fsb_ready;
  wire                                  fsb_ctx_alloc_valid;
  wire [                 OFG_CTX_W-1:0] fsb_ctx_alloc_ctx;
  wire                                  fsb_ctx_alloc_bank;
  wire                                  fsb_ctx_alloc_live;
  wire [                   OFG_CTX-1:0] cmp_fsb_busy;
  wire [                   OFG_CTX-1:0] acc_fsb_busy;

  // cmp to acc
  wire [                           1:0] cmp_acc_slot_valid;
  wire [               2*OFG_CTX_W-1:0] cmp_acc_slot_ctx;
  wire [                EXIT_PORTS-1:0] cmp_acc_exit_valid;
  wire [                EXIT_PORTS-1:0] cmp_acc_exit_slot;
  wire [      EXIT_PORTS*OFG_POS_W-1:0] cmp_acc_exit_leaf;

  // acc and fsb decisions
  wire                                  acc_fsb_dec_valid;
  wire [                 OFG_CTX_W-1:0] acc_fsb_dec_ctx;
  wire [                           1:0] acc_fsb_dec_decision;
  wire                                  acc_fsb_dec_early;
  wire [               OFG_SCORE_W-1:0] acc_fsb_dec_score;
  wire                                  acc_fsb_score_valid;
  wire [                 OFG_CTX_W-1:0] acc_fsb_score_ctx;
  wire [               OFG_SCORE_W-1:0] acc_fsb_score;
  wire                                  fsb_acc_abort_valid;
  wire [                 OFG_CTX_W-1:0] fsb_acc_abort_ctx;

  // decision stream, fsb to trg
  wire                                  fsb_trg_valid;
  wire                                  fsb_trg_kind;
  wire [                           1:0] fsb_trg_decision;
  wire                                  fsb_trg_early;
  wire [               OFG_SCORE_W-1:0] fsb_trg_score;
  wire [                 OFG_SEQ_W-1:0] fsb_trg_seq;
  wire [                OFG_SLOT_W-1:0] fsb_trg_slot;
  wire [                OFG_RGRP_W-1:0] fsb_trg_rgroup;
  wire                                  fsb_trg_mapped;
  wire                                  fsb_trg_enable;
  wire [               OFG_FLAGS_W-1:0] fsb_trg_flags;
  wire [               OFG_EPOCH_W-1:0] fsb_trg_epoch;
  wire [               OFG_STAMP_W-1:0] fsb_trg_stamp;
  wire [               OFG_FRAME_W-1:0] fsb_trg_frame;
  wire                                  fsb_trg_ok;

  // retire stream, fsb to log and csr
  wire                                  fsb_log_valid;
  wire [                 OFG_SEQ_W-1:0] fsb_log_seq;
  wire [                OFG_SLOT_W-1:0] fsb_log_slot;
  wire [               OFG_SCORE_W-1:0] fsb_log_score;
  wire [                           1:0] fsb_log_decision;
  wire [               OFG_FLAGS_W-1:0] fsb_log_flags;
  wire [               OFG_EPOCH_W-1:0] fsb_log_epoch;
  wire [               OFG_CYCLE_W-1:0] fsb_log_cycle;
  wire                                  fsb_mdl_release_valid;
  wire                                  fsb_mdl_release_bank;

  // canary vectors, mdl to fsb
  wire                                  mdl_fsb_cny_alloc_valid;
  wire                                  fsb_mdl_cny_alloc_ready;
  wire [                 OFG_CTX_W-1:0] fsb_mdl_cny_alloc_ctx;
  wire                                  mdl_fsb_cny_alloc_bank;
  wire [               OFG_EPOCH_W-1:0] mdl_fsb_cny_alloc_epoch;
  wire [                 OFG_SEQ_W-1:0] mdl_fsb_cny_alloc_seq;
  wire                                  mdl_fsb_cny_ann_valid;
  wire                                  fsb_mdl_cny_ann_taken;
  wire [                 OFG_CTX_W-1:0] mdl_fsb_cny_ann_ctx;
  wire [              OFG_MSG_LAND-1:0] mdl_fsb_cny_ann_mask;
  wire [OFG_MSG_LAND*OFG_FEAT_ID_W-1:0] mdl_fsb_cny_ann_feat;
  wire                                  mdl_fsb_cny_land_valid;
  wire [                 OFG_CTX_W-1:0] mdl_fsb_cny_land_ctx;
  wire [              OFG_MSG_LAND-1:0] mdl_fsb_cny_land_mask;
  wire [   OFG_MSG_LAND*OFG_FEAT_W-1:0] mdl_fsb_cny_land_value;
  wire                                  mdl_fsb_cny_end_valid;
  wire [                 OFG_CTX_W-1:0] mdl_fsb_cny_end_ctx;
  wire [               OFG_FEAT_ID_W:0] mdl_fsb_cny_end_count;
  wire [               OFG_FLAGS_W-1:0] mdl_fsb_cny_end_flags;
  wire                                  fsb_mdl_cny_done_valid;
  wire [               OFG_SCORE_W-1:0] fsb_mdl_cny_done_score;
  wire                                  fsb_mdl_cny_done_abort;
  // canary result words
  wire [                          31:0] mdl_csr_cny_index;
  wire [                          31:0] mdl_csr_cny_expected;
  wire [                          31:0] mdl_csr_cny_score;
  wire [                          15:0] mdl_csr_cny_checked;
  wire                                  csr_mdl_urgent;

  // trg events
  wire [              OFG_TRG_EV_W-1:0] trg_csr_event;

  // profile write bus and bank configuration
  wire                                  mdl_pw_valid;
  wire [            OFG_PW_TABLE_W-1:0] mdl_pw_table;
  wire                                  mdl_pw_bank;
  wire [             OFG_PW_ADDR_W-1:0] mdl_pw_addr;
  wire [             OFG_PW_DATA_W-1:0] mdl_pw_data;
  wire                                  msg_pw_ready;
  wire                                  ist_pw_ready;
  wire                                  fsb_pw_ready;
  wire                                  cmp_pw_ready;
  wire                                  acc_pw_ready;
  wire [                           3:0] mdl_cfg_shape;
  wire [                           1:0] mdl_cfg_early;
  wire [             2*OFG_SCORE_W-1:0] mdl_cfg_buy;
  wire [             2*OFG_SCORE_W-1:0] mdl_cfg_sell;
  wire [             2*OFG_SCORE_W-1:0] mdl_cfg_lsum;
  wire [             2*OFG_SCORE_W-1:0] mdl_cfg_usum;
  wire [            2*OFG_EWMA_K_W-1:0] mdl_cfg_ewma_k;

  // commands and status
  wire                                  csr_mdl_cmd_valid;
  wire                                  mdl_csr_cmd_ready;
  wire                                  csr_ist_cmd_valid;
  wire                                  ist_csr_cmd_ready;
  wire                                  csr_trg_cmd_valid;
  wire                                  trg_csr_cmd_ready;
  wire [                         255:0] csr_cmd_desc;
  wire                                  mdl_csr_sts_valid;
  wire                                  csr_mdl_sts_ready;
  wire [                          31:0] mdl_csr_sts_word;
  wire                                  ist_csr_sts_valid;
  wire                                  csr_ist_sts_ready;
  wire [                          31:0] ist_csr_sts_word;
  wire                                  trg_csr_sts_valid;
  wire                                  csr_trg_sts_ready;
  wire [                          31:0] trg_csr_sts_word;

  // decision log ring
  wire                                  csr_log_enable;
  wire [                          63:0] csr_log_base;
  wire [                          23:0] csr_log_size;
  wire                                  csr_log_size_write;
  wire [                          23:0] csr_log_rd_index;
  wire [                          23:0] log_csr_wr_index;
  wire                                  log_csr_busy;
  wire                                  log_csr_full;
  wire [              OFG_LOG_EV_W-1:0] log_csr_event;
  wire [                           4:0] log_csr_written;
  wire                                  csr_trg_halt;
  wire [                          31:0] mdl_csr_engine;
  wire [                          31:0] mdl_csr_banks;

  // ==========================================================================
  // Receive
  // ==========================================================================
  ofg_rx u_rx (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .xgmii_rxd        (xgmii_rxd),
      .xgmii_rxc        (xgmii_rxc),
      .tod_ns           (tod_ns),
      .cfg_udp_port     (cfg_udp_port),
      .cfg_vlan_untagged(cfg_vlan_untagged),
      .cfg_vlan_tagged  (cfg_vlan_tagged),
      .cfg_vlan_match   (cfg_vlan_match),
      .cfg_vlan_id      (cfg_vlan_id),
      .cfg_group_en     (cfg_group_en),
      .cfg_group_addr   (cfg_group_addr),
      .rx_msg_valid     (rx_msg_valid),
      .msg_rx_ready     (msg_rx_ready),
      .rx_msg_kind      (rx_msg_kind),
      .rx_msg_data      (rx_msg_data),
      .rx_msg_bytes     (rx_msg_bytes),
      .rx_msg_last      (rx_msg_last),
      .rx_msg_frame     (rx_msg_frame),
      .rx_msg_ok        (rx_msg_ok),
      .rx_busy          (rx_busy),
      .rx_csr_event     (rx_csr_event)
  );

  // ==========================================================================
  // Messages and features
  // ==========================================================================
  ofg_msg u_msg (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .cfg_hdr_len            (cfg_hdr_len),
      .cfg_seq_off            (cfg_seq_off),
      .cfg_seq_width          (cfg_seq_width),
      .cfg_type_off           (cfg_type_off),
      .rx_msg_valid           (rx_msg_valid),
      .msg_rx_ready           (msg_rx_ready),
      .rx_msg_kind            (rx_msg_kind),
      .rx_msg_data            (rx_msg_data),
      .rx_msg_bytes           (rx_msg_bytes),
      .rx_msg_last            (rx_msg_last),
      .rx_msg_frame           (rx_msg_frame),
      .rx_msg_ok              (rx_msg_ok),
      .msg_mdl_start          (msg_mdl_start),
      .msg_mdl_seq            (msg_mdl_seq),
      .mdl_msg_bank           (mdl_msg_bank),
      .mdl_msg_bank_valid     (mdl_msg_bank_valid),
      .mdl_msg_epoch          (mdl_msg_epoch),
      .msg_fsb_alloc_valid    (msg_fsb_alloc_valid),
      .fsb_msg_alloc_ready    (fsb_msg_alloc_ready),
      .fsb_msg_alloc_ctx      (fsb_msg_alloc_ctx),
      .msg_fsb_alloc_bank     (msg_fsb_alloc_bank),
      .msg_fsb_alloc_epoch    (msg_fsb_alloc_epoch),
      .msg_fsb_alloc_seq      (msg_fsb_alloc_seq),
      .msg_fsb_alloc_frame    (msg_fsb_alloc_frame),
      .msg_fsb_alloc_stamp    (msg_fsb_alloc_stamp),
      .msg_fsb_alloc_flags    (msg_fsb_alloc_flags),
      .msg_fsb_ann_open       (msg_fsb_ann_open),
      .fsb_msg_ann_ready      (fsb_msg_ann_ready),
      .msg_fsb_ann_ctx        (msg_fsb_ann_ctx),
      .msg_fsb_ann_now        (msg_fsb_ann_now),
      .msg_fsb_ann_wait       (msg_fsb_ann_wait),
      .msg_fsb_ann_lane       (msg_fsb_ann_lane),
      .msg_fsb_ann_rx         (msg_fsb_ann_rx),
      .msg_fsb_ann_feat       (msg_fsb_ann_feat),
      .msg_fsb_land_valid     (msg_fsb_land_valid),
      .msg_fsb_land_ctx       (msg_fsb_land_ctx),
      .msg_fsb_land_mask      (msg_fsb_land_mask),
      .msg_fsb_land_value     (msg_fsb_land_value),
      .msg_fsb_end_valid      (msg_fsb_end_valid),
      .msg_fsb_end_ctx        (msg_fsb_end_ctx),
      .msg_fsb_end_count      (msg_fsb_end_count),
      .msg_fsb_end_flags      (msg_fsb_end_flags),
      .msg_fsb_eof_valid      (msg_fsb_eof_valid),
      .fsb_msg_eof_ready      (fsb_msg_eof_ready),
      .msg_fsb_eof_frame      (msg_fsb_eof_frame),
      .msg_fsb_eof_ok         (msg_fsb_eof_ok),
      .ist_msg_ready          (ist_msg_ready),
      .msg_ist_start_valid    (msg_ist_start_valid),
      .msg_ist_start_ctx      (msg_ist_start_ctx),
      .msg_ist_start_bank     (msg_ist_start_bank),
      .msg_ist_start_flags    (msg_ist_start_flags),
      .msg_ist_start_has_key  (msg_ist_start_has_key),
      .msg_ist_start_has_price(msg_ist_start_has_price),
      .msg_ist_start_has_size (msg_ist_start_has_size),
      .msg_ist_start_dmask    (msg_ist_start_dmask),
      .msg_ist_start_dfeat    (msg_ist_start_dfeat),
      .msg_ist_start_time     (msg_ist_start_time),
      .msg_ist_key_valid      (msg_ist_key_valid),
      .msg_ist_key_ctx        (msg_ist_key_ctx),
      .msg_ist_key            (msg_ist_key),
      .msg_ist_price_valid    (msg_ist_price_valid),
      .msg_ist_price_ctx      (msg_ist_price_ctx),
      .msg_ist_price          (msg_ist_price),
      .msg_ist_size_valid     (msg_ist_size_valid),
      .msg_ist_size_ctx       (msg_ist_size_ctx),
      .msg_ist_size           (msg_ist_size),
      .msg_ist_end_valid      (msg_ist_end_valid),
      .msg_ist_end_ctx        (msg_ist_end_ctx),
      .msg_ist_end_abort      (msg_ist_end_abort),
      .mdl_pw_valid           (mdl_pw_valid),
      .mdl_pw_table           (mdl_pw_table),
      .mdl_pw_bank            (mdl_pw_bank),
      .mdl_pw_addr            (mdl_pw_addr),
      .mdl_pw_data            (mdl_pw_data),
      .msg_pw_ready           (msg_pw_ready),
      .msg_csr_event          (msg_csr_event)
  );

  // ==========================================================================
  // Instrument state
  // ==========================================================================
  ofg_ist u_ist (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .ist_msg_ready          (ist_msg_ready),
      .msg_ist_start_valid    (msg_ist_start_valid),
      .msg_ist_start_ctx      (msg_ist_start_ctx),
      .msg_ist_start_bank     (msg_ist_start_bank),
      .msg_ist_start_flags    (msg_ist_start_flags),
      .msg_ist_start_has_key  (msg_ist_start_has_key),
      .msg_ist_start_has_price(msg_ist_start_has_price),
      .msg_ist_start_has_size (msg_ist_start_has_size),
      .msg_ist_start_dmask    (msg_ist_start_dmask),
      .msg_ist_start_dfeat    (msg_ist_start_dfeat),
      .msg_ist_start_time     (msg_ist_start_time),
      .msg_ist_key_valid      (msg_ist_key_valid),
      .msg_ist_key_ctx        (msg_ist_key_ctx),
      .msg_ist_key            (msg_ist_key),
      .msg_ist_price_valid    (msg_ist_price_valid),
      .msg_ist_price_ctx      (msg_ist_price_ctx),
      .msg_ist_price          (msg_ist_price),
      .msg_ist_size_valid     (msg_ist_size_valid),
      .msg_ist_size_ctx       (msg_ist_size_ctx),
      .msg_ist_size           (msg_ist_size),
      .msg_ist_end_valid      (msg_ist_end_valid),
      .msg_ist_end_ctx        (msg_ist_end_ctx),
      .msg_ist_end_abort      (msg_ist_end_abort),
      .ist_fsb_ann_valid      (ist_fsb_ann_valid),
      .fsb_ist_ann_ready      (fsb_ist_ann_ready),
      .ist_fsb_ann_ctx        (ist_fsb_ann_ctx),
      .ist_fsb_ann_mask       (ist_fsb_ann_mask),
      .ist_fsb_ann_feat       (ist_fsb_ann_feat),
      .ist_fsb_land_valid     (ist_fsb_land_valid),
      .ist_fsb_land_ctx       (ist_fsb_land_ctx),
      .ist_fsb_land_mask      (ist_fsb_land_mask),
      .ist_fsb_land_value     (ist_fsb_land_value),
      .ist_fsb_map_valid      (ist_fsb_map_valid),
      .ist_fsb_map_ctx        (ist_fsb_map_ctx),
      .ist_fsb_map_slot       (ist_fsb_map_slot),
      .ist_fsb_map_mapped     (ist_fsb_map_mapped),
      .ist_fsb_map_enable     (ist_fsb_map_enable),
      .ist_fsb_map_rgroup     (ist_fsb_map_rgroup),
      .ist_fsb_done_valid     (ist_fsb_done_valid),
      .ist_fsb_done_ctx       (ist_fsb_done_ctx),
      .ist_fsb_done_count     (ist_fsb_done_count),
      .csr_ist_cmd_valid      (csr_ist_cmd_valid),
      .ist_csr_cmd_ready      (ist_csr_cmd_ready),
      .csr_cmd_desc           (csr_cmd_desc),
      .ist_csr_sts_valid      (ist_csr_sts_valid),
      .csr_ist_sts_ready      (csr_ist_sts_ready),
      .ist_csr_sts_word       (ist_csr_sts_word),
      .mdl_cfg_ewma_k         (mdl_cfg_ewma_k),
      .mdl_pw_valid           (mdl_pw_valid),
      .mdl_pw_table           (mdl_pw_table),
      .mdl_pw_bank            (mdl_pw_bank),
      .mdl_pw_addr            (mdl_pw_addr),
      .mdl_pw_data            (mdl_pw_data),
      .ist_pw_ready           (ist_pw_ready)
  );

  // ==========================================================================
  // Feature scoreboard
  // ==========================================================================
  ofg_fsb u_fsb (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .msg_fsb_alloc_valid    (msg_fsb_alloc_valid),
      .fsb_msg_alloc_ready    (fsb_msg_alloc_ready),
      .fsb_msg_alloc_ctx      (fsb_msg_alloc_ctx),
      .msg_fsb_alloc_bank     (msg_fsb_alloc_bank),
      .msg_fsb_alloc_epoch    (msg_fsb_alloc_epoch),
      .msg_fsb_alloc_seq      (msg_fsb_alloc_seq),
      .msg_fsb_alloc_frame    (msg_fsb_alloc_frame),
      .msg_fsb_alloc_stamp    (msg_fsb_alloc_stamp),
      .msg_fsb_alloc_flags    (msg_fsb_alloc_flags),
      .msg_fsb_ann_open       (msg_fsb_ann_open),
      .fsb_msg_ann_ready      (fsb_msg_ann_ready),
      .msg_fsb_ann_ctx        (msg_fsb_ann_ctx),
      .msg_fsb_ann_now        (msg_fsb_ann_now),
      .msg_fsb_ann_wait       (msg_fsb_ann_wait),
      .msg_fsb_ann_lane       (msg_fsb_ann_lane),
      .msg_fsb_ann_rx         (msg_fsb_ann_rx),
      .rx_msg_bytes           (rx_msg_bytes),
      .msg_fsb_ann_feat       (msg_fsb_ann_feat),
      .msg_fsb_land_valid     (msg_fsb_land_valid),
      .msg_fsb_land_ctx       (msg_fsb_land_ctx),
      .msg_fsb_land_mask      (msg_fsb_land_mask),
      .msg_fsb_end_valid      (msg_fsb_end_valid),
      .msg_fsb_end_ctx        (msg_fsb_end_ctx),
      .msg_fsb_end_count      (msg_fsb_end_count),
      .msg_fsb_end_flags      (msg_fsb_end_flags),
      .msg_fsb_eof_valid      (msg_fsb_eof_valid),
      .fsb_msg_eof_ready      (fsb_msg_eof_ready),
      .msg_fsb_eof_frame      (msg_fsb_eof_frame),
      .msg_fsb_eof_ok         (msg_fsb_eof_ok),
      .ist_fsb_ann_valid      (ist_fsb_ann_valid),
      .fsb_ist_ann_ready      (fsb_ist_ann_ready),
      .ist_fsb_ann_ctx        (ist_fsb_ann_ctx),
      .ist_fsb_ann_mask       (ist_fsb_ann_mask),
      .ist_fsb_ann_feat       (ist_fsb_ann_feat),
      .ist_fsb_land_valid     (ist_fsb_land_valid),
      .ist_fsb_land_ctx       (ist_fsb_land_ctx),
      .ist_fsb_land_mask      (ist_fsb_land_mask),
      .ist_fsb_map_valid      (ist_fsb_map_valid),
      .ist_fsb_map_ctx        (ist_fsb_map_ctx),
      .ist_fsb_map_slot       (ist_fsb_map_slot),
      .ist_fsb_map_mapped     (ist_fsb_map_mapped),
      .ist_fsb_map_enable     (ist_fsb_map_enable),
      .ist_fsb_map_rgroup     (ist_fsb_map_rgroup),
      .ist_fsb_done_valid     (ist_fsb_done_valid),
      .ist_fsb_done_ctx       (ist_fsb_done_ctx),
      .ist_fsb_done_count     (ist_fsb_done_count),
      .mdl_fsb_cny_alloc_valid(mdl_fsb_cny_alloc_valid),
      .fsb_mdl_cny_alloc_ready(fsb_mdl_cny_alloc_ready),
      .fsb_mdl_cny_alloc_ctx  (fsb_mdl_cny_alloc_ctx),
      .mdl_fsb_cny_alloc_bank (mdl_fsb_cny_alloc_bank),
      .mdl_fsb_cny_alloc_epoch(mdl_fsb_cny_alloc_epoch),
      .mdl_fsb_cny_alloc_seq  (mdl_fsb_cny_alloc_seq),
      .mdl_fsb_cny_ann_valid  (mdl_fsb_cny_ann_valid),
      .fsb_mdl_cny_ann_taken  (fsb_mdl_cny_ann_taken),
      .mdl_fsb_cny_ann_ctx    (mdl_fsb_cny_ann_ctx),
      .mdl_fsb_cny_ann_mask   (mdl_fsb_cny_ann_mask),
      .mdl_fsb_cny_ann_feat   (mdl_fsb_cny_ann_feat),
      .mdl_fsb_cny_land_valid (mdl_fsb_cny_land_valid),
      .mdl_fsb_cny_land_ctx   (mdl_fsb_cny_land_ctx),
      .mdl_fsb_cny_land_mask  (mdl_fsb_cny_land_mask),
      .mdl_fsb_cny_end_valid  (mdl_fsb_cny_end_valid),
      .mdl_fsb_cny_end_ctx    (mdl_fsb_cny_end_ctx),
      .mdl_fsb_cny_end_count  (mdl_fsb_cny_end_count),
      .mdl_fsb_cny_end_flags  (mdl_fsb_cny_end_flags),
      .fsb_mdl_cny_done_valid (fsb_mdl_cny_done_valid),
      .fsb_mdl_cny_done_score (fsb_mdl_cny_done_score),
      .fsb_mdl_cny_done_abort (fsb_mdl_cny_done_abort),
      .fsb_cmp_push_valid     (fsb_cmp_push_valid),
      .fsb_cmp_push_ctx       (fsb_cmp_push_ctx),
      .fsb_cmp_push_bank      (fsb_cmp_push_bank),
      .fsb_cmp_push_cny       (fsb_cmp_push_cny),
      .fsb_cmp_push_start     (fsb_cmp_push_start),
      .fsb_cmp_push_len       (fsb_cmp_push_len),
      .cmp_fsb_ready          (cmp_fsb_ready),
      .fsb_ctx_alloc_valid    (fsb_ctx_alloc_valid),
      .fsb_ctx_alloc_ctx      (fsb_ctx_alloc_ctx),
      .fsb_ctx_alloc_bank     (fsb_ctx_alloc_bank),
      .fsb_ctx_alloc_live     (fsb_ctx_alloc_live),
      .cmp_fsb_busy           (cmp_fsb_busy),
      .acc_fsb_busy           (acc_fsb_busy),
      .acc_fsb_dec_valid      (acc_fsb_dec_valid),
      .acc_fsb_dec_ctx        (acc_fsb_dec_ctx),
      .acc_fsb_dec_decision   (acc_fsb_dec_decision),
      .acc_fsb_dec_early      (acc_fsb_dec_early),
      .acc_fsb_dec_score      (acc_fsb_dec_score),
      .acc_fsb_score_valid    (acc_fsb_score_valid),
      .acc_fsb_score_ctx      (acc_fsb_score_ctx),
      .acc_fsb_score          (acc_fsb_score),
      .fsb_acc_abort_valid    (fsb_acc_abort_valid),
      .fsb_acc_abort_ctx      (fsb_acc_abort_ctx),
      .fsb_trg_valid          (fsb_trg_valid),
      .fsb_trg_kind           (fsb_trg_kind),
      .fsb_trg_decision       (fsb_trg_decision),
      .fsb_trg_early          (fsb_trg_early),
      .fsb_trg_score          (fsb_trg_score),
      .fsb_trg_seq            (fsb_trg_seq),
      .fsb_trg_slot           (fsb_trg_slot),
      .fsb_trg_rgroup         (fsb_trg_rgroup),
      .fsb_trg_mapped         (fsb_trg_mapped),
      .fsb_trg_enable         (fsb_trg_enable),
      .fsb_trg_flags          (fsb_trg_flags),
      .fsb_trg_epoch          (fsb_trg_epoch),
      .fsb_trg_stamp          (fsb_trg_stamp),
      .fsb_trg_frame          (fsb_trg_frame),
      .fsb_trg_ok             (fsb_trg_ok),
      .fsb_log_valid          (fsb_log_valid),
      .fsb_log_seq            (fsb_log_seq),
      .fsb_log_slot           (fsb_log_slot),
      .fsb_log_score          (fsb_log_score),
      .fsb_log_decision       (fsb_log_decision),
      .fsb_log_flags          (fsb_log_flags),
      .fsb_log_epoch          (fsb_log_epoch),
      .fsb_log_cycle          (fsb_log_cycle),
      .fsb_mdl_release_valid  (fsb_mdl_release_valid),
      .fsb_mdl_release_bank   (fsb_mdl_release_bank),
      .mdl_pw_valid           (mdl_pw_valid),
      .mdl_pw_table           (mdl_pw_table),
      .mdl_pw_bank            (mdl_pw_bank),
      .mdl_pw_addr            (mdl_pw_addr),
      .mdl_pw_data            (mdl_pw_data),
      .fsb_pw_ready           (fsb_pw_ready)
  );

  // ==========================================================================
  // Comparator lanes
  // ==========================================================================
  ofg_cmp u_cmp (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .mdl_cfg_shape          (mdl_cfg_shape),
      .fsb_cmp_push_valid     (fsb_cmp_push_valid),
      .fsb_cmp_push_ctx       (fsb_cmp_push_ctx),
      .fsb_cmp_push_bank      (fsb_cmp_push_bank),
      .fsb_cmp_push_cny       (fsb_cmp_push_cny),
      .fsb_cmp_push_start     (fsb_cmp_push_start),
      .fsb_cmp_push_len       (fsb_cmp_push_len),
      .msg_cmp_land_value     (msg_fsb_land_value),
      .ist_cmp_land_value     (ist_fsb_land_value),
      .mdl_cmp_cny_land_value (mdl_fsb_cny_land_value),
      .cmp_fsb_ready          (cmp_fsb_ready),
      .fsb_ctx_alloc_valid    (fsb_ctx_alloc_valid),
      .fsb_ctx_alloc_ctx      (fsb_ctx_alloc_ctx),
      .fsb_ctx_alloc_bank     (fsb_ctx_alloc_bank),
      .fsb_ctx_alloc_live     (fsb_ctx_alloc_live),
      .cmp_fsb_busy           (cmp_fsb_busy),
      .cmp_acc_slot_valid     (cmp_acc_slot_valid),
      .cmp_acc_slot_ctx       (cmp_acc_slot_ctx),
      .cmp_acc_exit_valid     (cmp_acc_exit_valid),
      .cmp_acc_exit_slot      (cmp_acc_exit_slot),
      .cmp_acc_exit_leaf      (cmp_acc_exit_leaf),
      .mdl_pw_valid           (mdl_pw_valid),
      .mdl_pw_table           (mdl_pw_table),
      .mdl_pw_bank            (mdl_pw_bank),
      .mdl_pw_addr            (mdl_pw_addr),
      .mdl_pw_data            (mdl_pw_data),
      .cmp_pw_ready           (cmp_pw_ready)
  );

  // ==========================================================================
  // Leaves, bounds and decision
  // ==========================================================================
  ofg_acc u_acc (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .mdl_cfg_shape       (mdl_cfg_shape),
      .mdl_cfg_early       (mdl_cfg_early),
      .mdl_cfg_buy         (mdl_cfg_buy),
      .mdl_cfg_sell        (mdl_cfg_sell),
      .mdl_cfg_lsum        (mdl_cfg_lsum),
      .mdl_cfg_usum        (mdl_cfg_usum),
      .fsb_ctx_alloc_valid (fsb_ctx_alloc_valid),
      .fsb_ctx_alloc_ctx   (fsb_ctx_alloc_ctx),
      .fsb_ctx_alloc_bank  (fsb_ctx_alloc_bank),
      .fsb_ctx_alloc_live  (fsb_ctx_alloc_live),
      .cmp_acc_slot_valid  (cmp_acc_slot_valid),
      .cmp_acc_slot_ctx    (cmp_acc_slot_ctx),
      .cmp_acc_exit_valid  (cmp_acc_exit_valid),
      .cmp_acc_exit_slot   (cmp_acc_exit_slot),
      .cmp_acc_exit_leaf   (cmp_acc_exit_leaf),
      .fsb_acc_abort_valid (fsb_acc_abort_valid),
      .fsb_acc_abort_ctx   (fsb_acc_abort_ctx),
      .acc_fsb_dec_valid   (acc_fsb_dec_valid),
      .acc_fsb_dec_ctx     (acc_fsb_dec_ctx),
      .acc_fsb_dec_decision(acc_fsb_dec_decision),
      .acc_fsb_dec_early   (acc_fsb_dec_early),
      .acc_fsb_dec_score   (acc_fsb_dec_score),
      .acc_fsb_score_valid (acc_fsb_score_valid),
      .acc_fsb_score_ctx   (acc_fsb_score_ctx),
      .acc_fsb_score       (acc_fsb_score),
      .acc_fsb_busy        (acc_fsb_busy),
      .mdl_pw_valid        (mdl_pw_valid),
      .mdl_pw_table        (mdl_pw_table),
      .mdl_pw_bank         (mdl_pw_bank),
      .mdl_pw_addr         (mdl_pw_addr),
      .mdl_pw_data         (mdl_pw_data),
      .acc_pw_ready        (acc_pw_ready)
  );

  // ==========================================================================
  // Triggers
  // ==========================================================================
  ofg_trg u_trg (
      .clk              (clk),
      .rst_n            (rst_sync_n),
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
  // Model banks and loader
  // ==========================================================================
  ofg_mdl u_mdl (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .csr_mdl_cmd_valid      (csr_mdl_cmd_valid),
      .mdl_csr_cmd_ready      (mdl_csr_cmd_ready),
      .csr_cmd_desc           (csr_cmd_desc),
      .mdl_csr_sts_valid      (mdl_csr_sts_valid),
      .csr_mdl_sts_ready      (csr_mdl_sts_ready),
      .mdl_csr_sts_word       (mdl_csr_sts_word),
      .mdl_csr_engine         (mdl_csr_engine),
      .mdl_csr_banks          (mdl_csr_banks),
      .csr_mdl_urgent         (csr_mdl_urgent),
      .msg_mdl_start          (msg_mdl_start),
      .msg_mdl_seq            (msg_mdl_seq),
      .mdl_msg_bank           (mdl_msg_bank),
      .mdl_msg_bank_valid     (mdl_msg_bank_valid),
      .mdl_msg_epoch          (mdl_msg_epoch),
      .fsb_mdl_release_valid  (fsb_mdl_release_valid),
      .fsb_mdl_release_bank   (fsb_mdl_release_bank),
      .rx_busy                (rx_busy),
      .mdl_fsb_cny_alloc_valid(mdl_fsb_cny_alloc_valid),
      .fsb_mdl_cny_alloc_ready(fsb_mdl_cny_alloc_ready),
      .fsb_mdl_cny_alloc_ctx  (fsb_mdl_cny_alloc_ctx),
      .mdl_fsb_cny_alloc_bank (mdl_fsb_cny_alloc_bank),
      .mdl_fsb_cny_alloc_epoch(mdl_fsb_cny_alloc_epoch),
      .mdl_fsb_cny_alloc_seq  (mdl_fsb_cny_alloc_seq),
      .mdl_fsb_cny_ann_valid  (mdl_fsb_cny_ann_valid),
      .fsb_mdl_cny_ann_taken  (fsb_mdl_cny_ann_taken),
      .mdl_fsb_cny_ann_ctx    (mdl_fsb_cny_ann_ctx),
      .mdl_fsb_cny_ann_mask   (mdl_fsb_cny_ann_mask),
      .mdl_fsb_cny_ann_feat   (mdl_fsb_cny_ann_feat),
      .mdl_fsb_cny_land_valid (mdl_fsb_cny_land_valid),
      .mdl_fsb_cny_land_ctx   (mdl_fsb_cny_land_ctx),
      .mdl_fsb_cny_land_mask  (mdl_fsb_cny_land_mask),
      .mdl_fsb_cny_land_value (mdl_fsb_cny_land_value),
      .mdl_fsb_cny_end_valid  (mdl_fsb_cny_end_valid),
      .mdl_fsb_cny_end_ctx    (mdl_fsb_cny_end_ctx),
      .mdl_fsb_cny_end_count  (mdl_fsb_cny_end_count),
      .mdl_fsb_cny_end_flags  (mdl_fsb_cny_end_flags),
      .fsb_mdl_cny_done_valid (fsb_mdl_cny_done_valid),
      .fsb_mdl_cny_done_score (fsb_mdl_cny_done_score),
      .fsb_mdl_cny_done_abort (fsb_mdl_cny_done_abort),
      .mdl_csr_cny_index      (mdl_csr_cny_index),
      .mdl_csr_cny_expected   (mdl_csr_cny_expected),
      .mdl_csr_cny_score      (mdl_csr_cny_score),
      .mdl_csr_cny_checked    (mdl_csr_cny_checked),
      .mdl_pw_valid           (mdl_pw_valid),
      .mdl_pw_table           (mdl_pw_table),
      .mdl_pw_bank            (mdl_pw_bank),
      .mdl_pw_addr            (mdl_pw_addr),
      .mdl_pw_data            (mdl_pw_data),
      .msg_pw_ready           (msg_pw_ready),
      .ist_pw_ready           (ist_pw_ready),
      .fsb_pw_ready           (fsb_pw_ready),
      .cmp_pw_ready           (cmp_pw_ready),
      .acc_pw_ready           (acc_pw_ready),
      .mdl_cfg_shape          (mdl_cfg_shape),
      .mdl_cfg_early          (mdl_cfg_early),
      .mdl_cfg_buy            (mdl_cfg_buy),
      .mdl_cfg_sell           (mdl_cfg_sell),
      .mdl_cfg_lsum           (mdl_cfg_lsum),
      .mdl_cfg_usum           (mdl_cfg_usum),
      .mdl_cfg_ewma_k         (mdl_cfg_ewma_k),
      .m_axi_arid             (m_axi_arid),
      .m_axi_araddr           (m_axi_araddr),
      .m_axi_arlen            (m_axi_arlen),
      .m_axi_arsize           (m_axi_arsize),
      .m_axi_arburst          (m_axi_arburst),
      .m_axi_arlock           (m_axi_arlock),
      .m_axi_arcache          (m_axi_arcache),
      .m_axi_arprot           (m_axi_arprot),
      .m_axi_arvalid          (m_axi_arvalid),
      .m_axi_arready          (m_axi_arready),
      .m_axi_rid              (m_axi_rid),
      .m_axi_rdata            (m_axi_rdata),
      .m_axi_rresp            (m_axi_rresp),
      .m_axi_rlast            (m_axi_rlast),
      .m_axi_rvalid           (m_axi_rvalid),
      .m_axi_rready           (m_axi_rready)
  );

  // ==========================================================================
  // Host registers and commands
  // ==========================================================================
  ofg_csr u_csr (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_awprot       (s_axil_awprot),
      .s_axil_awvalid      (s_axil_awvalid),
      .s_axil_awready      (s_axil_awready),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (s_axil_wstrb),
      .s_axil_wvalid       (s_axil_wvalid),
      .s_axil_wready       (s_axil_wready),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_bvalid       (s_axil_bvalid),
      .s_axil_bready       (s_axil_bready),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_arprot       (s_axil_arprot),
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (s_axil_arready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .irq                 (irq),
      .cfg_hdr_len         (cfg_hdr_len),
      .cfg_seq_off         (cfg_seq_off),
      .cfg_seq_width       (cfg_seq_width),
      .cfg_type_off        (cfg_type_off),
      .cfg_udp_port        (cfg_udp_port),
      .cfg_vlan_untagged   (cfg_vlan_untagged),
      .cfg_vlan_tagged     (cfg_vlan_tagged),
      .cfg_vlan_match      (cfg_vlan_match),
      .cfg_vlan_id         (cfg_vlan_id),
      .cfg_group_en        (cfg_group_en),
      .cfg_group_addr      (cfg_group_addr),
      .csr_cmd_desc        (csr_cmd_desc),
      .csr_mdl_cmd_valid   (csr_mdl_cmd_valid),
      .mdl_csr_cmd_ready   (mdl_csr_cmd_ready),
      .csr_ist_cmd_valid   (csr_ist_cmd_valid),
      .ist_csr_cmd_ready   (ist_csr_cmd_ready),
      .csr_trg_cmd_valid   (csr_trg_cmd_valid),
      .trg_csr_cmd_ready   (trg_csr_cmd_ready),
      .mdl_csr_sts_valid   (mdl_csr_sts_valid),
      .csr_mdl_sts_ready   (csr_mdl_sts_ready),
      .mdl_csr_sts_word    (mdl_csr_sts_word),
      .ist_csr_sts_valid   (ist_csr_sts_valid),
      .csr_ist_sts_ready   (csr_ist_sts_ready),
      .ist_csr_sts_word    (ist_csr_sts_word),
      .trg_csr_sts_valid   (trg_csr_sts_valid),
      .csr_trg_sts_ready   (csr_trg_sts_ready),
      .trg_csr_sts_word    (trg_csr_sts_word),
      .csr_trg_halt        (csr_trg_halt),
      .mdl_csr_engine      (mdl_csr_engine),
      .mdl_csr_banks       (mdl_csr_banks),
      .mdl_csr_cny_index   (mdl_csr_cny_index),
      .mdl_csr_cny_expected(mdl_csr_cny_expected),
      .mdl_csr_cny_score   (mdl_csr_cny_score),
      .mdl_csr_cny_checked (mdl_csr_cny_checked),
      .csr_mdl_urgent      (csr_mdl_urgent),
      .csr_log_enable      (csr_log_enable),
      .csr_log_base        (csr_log_base),
      .csr_log_size        (csr_log_size),
      .csr_log_size_write  (csr_log_size_write),
      .csr_log_rd_index    (csr_log_rd_index),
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
      .m_axis_tkind        (m_axis_tdata[OFG_REC_KIND_LSB+:2])
  );

  // ==========================================================================
  // Decision log
  // ==========================================================================
  ofg_log u_log (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .fsb_log_valid     (fsb_log_valid),
      .fsb_log_seq       (fsb_log_seq),
      .fsb_log_slot      (fsb_log_slot),
      .fsb_log_score     (fsb_log_score),
      .fsb_log_decision  (fsb_log_decision),
      .fsb_log_flags     (fsb_log_flags),
      .fsb_log_epoch     (fsb_log_epoch),
      .fsb_log_cycle     (fsb_log_cycle),
      .csr_log_enable    (csr_log_enable),
      .csr_log_base      (csr_log_base),
      .csr_log_size      (csr_log_size),
      .csr_log_size_write(csr_log_size_write),
      .csr_log_rd_index  (csr_log_rd_index),
      .log_csr_wr_index  (log_csr_wr_index),
      .log_csr_busy      (log_csr_busy),
      .log_csr_full      (log_csr_full),
      .log_csr_event     (log_csr_event),
      .log_csr_written   (log_csr_written),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awlock      (m_axi_awlock),
      .m_axi_awcache     (m_axi_awcache),
      .m_axi_awprot      (m_axi_awprot),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready)
  );

endmodule
