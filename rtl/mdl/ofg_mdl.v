// ============================================================================
// ofg_mdl.v
// Profile banks, model commands and epochs
// ============================================================================

module ofg_mdl (
    input wire clk,
    // The bound checker samples rst_n in its properties.
    /* verilator lint_off SYNCASYNCNET */
    input wire rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // commands
    input  wire         csr_mdl_cmd_valid,
    output wire         mdl_csr_cmd_ready,
    input  wire [255:0] csr_cmd_desc,
    output wire         mdl_csr_sts_valid,
    input  wire         csr_mdl_sts_ready,
    output wire [ 31:0] mdl_csr_sts_word,
    output wire [ 31:0] mdl_csr_engine,
    output wire [ 31:0] mdl_csr_banks,
    input  wire         csr_mdl_urgent,

    // message start and release
    input  wire        msg_mdl_start,
    input  wire [31:0] msg_mdl_seq,
    output wire        mdl_msg_bank,
    output wire        mdl_msg_bank_valid,
    output wire [15:0] mdl_msg_epoch,
    input  wire        fsb_mdl_release_valid,
    input  wire        fsb_mdl_release_bank,
    input  wire        rx_busy,

    // canary vectors into fsb
    output wire         mdl_fsb_cny_alloc_valid,
    input  wire         fsb_mdl_cny_alloc_ready,
    input  wire [  2:0] fsb_mdl_cny_alloc_ctx,
    output wire         mdl_fsb_cny_alloc_bank,
    output wire [ 15:0] mdl_fsb_cny_alloc_epoch,
    output wire [ 31:0] mdl_fsb_cny_alloc_seq,
    output wire         mdl_fsb_cny_ann_valid,
    input  wire         fsb_mdl_cny_ann_taken,
    output wire [  2:0] mdl_fsb_cny_ann_ctx,
    output wire [  7:0] mdl_fsb_cny_ann_mask,
    output wire [ 47:0] mdl_fsb_cny_ann_feat,
    output wire         mdl_fsb_cny_land_valid,
    output wire [  2:0] mdl_fsb_cny_land_ctx,
    output wire [  7:0] mdl_fsb_cny_land_mask,
    output wire [127:0] mdl_fsb_cny_land_value,
    output wire         mdl_fsb_cny_end_valid,
    output wire [  2:0] mdl_fsb_cny_end_ctx,
    output wire [  6:0] mdl_fsb_cny_end_count,
    output wire [  5:0] mdl_fsb_cny_end_flags,
    input  wire         fsb_mdl_cny_done_valid,
    input  wire [ 23:0] fsb_mdl_cny_done_score,
    input  wire         fsb_mdl_cny_done_abort,
    output wire [ 31:0] mdl_csr_cny_index,
    output wire [ 31:0] mdl_csr_cny_expected,
    output wire [ 31:0] mdl_csr_cny_score,
    output wire [ 15:0] mdl_csr_cny_checked,

    // profile writes
    output wire         mdl_pw_valid,
    output wire [  2:0] mdl_pw_table,
    output wire         mdl_pw_bank,
    output wire [ 11:0] mdl_pw_addr,
    output wire [127:0] mdl_pw_data,
    input  wire         msg_pw_ready,
    input  wire         ist_pw_ready,
    input  wire         fsb_pw_ready,
    input  wire         cmp_pw_ready,
    input  wire         acc_pw_ready,

    // bank settings
    output wire [ 3:0] mdl_cfg_shape,
    output wire [ 1:0] mdl_cfg_early,
    output wire [47:0] mdl_cfg_buy,
    output wire [47:0] mdl_cfg_sell,
    output wire [47:0] mdl_cfg_lsum,
    output wire [47:0] mdl_cfg_usum,
    output wire [ 7:0] mdl_cfg_ewma_k,

    // host memory reads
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
    output wire         m_axi_rready
);

  `include "ofg_params.vh"
  `include "ofg_image.vh"
  `include "ofg_regs.vh"

  localparam integer STS_DEPTH = 4;
  localparam integer CANARY_VECTOR_BEATS = OFG_FEATS / OFG_MSG_LAND + 1;

  // ==========================================================================
  // Command register
  // ==========================================================================
  // A command is taken into a one-entry register and runs from there, so the
  // ready is a register and does not depend on the message start.
  reg          cmd_ready_q;
  reg          cmd_held_q;
  reg  [159:0] cmd_desc_q;

  wire         cmd_accept = csr_mdl_cmd_valid && cmd_ready_q;

  always @(posedge clk) begin
    if (cmd_accept) begin
      cmd_desc_q <= csr_cmd_desc[159:0];
    end
  end

  assign mdl_csr_cmd_ready = cmd_ready_q;

  // ==========================================================================
  // Descriptor fields
  // ==========================================================================
  wire [ 3:0] cmd_op = cmd_desc_q[OFG_CMD_OP_LSB+:4];
  wire [ 7:0] cmd_tag = cmd_desc_q[OFG_CMD_TAG_LSB+:8];
  wire        cmd_bank = cmd_desc_q[OFG_CMD_BANK_BIT];
  wire        cmd_force = cmd_desc_q[OFG_CMD_FORCE_BIT];
  wire        cmd_next = cmd_desc_q[OFG_CMD_NEXT_BIT];
  wire [63:0] cmd_src = {cmd_desc_q[95:64], cmd_desc_q[63:32]};
  wire [31:0] cmd_target = cmd_desc_q[63:32];
  wire [31:0] cmd_length = cmd_desc_q[127:96];
  wire [31:0] cmd_crc = cmd_desc_q[159:128];
  wire [31:0] cmd_count = cmd_desc_q[127:96];

  // ==========================================================================
  // Bank state
  // ==========================================================================
  reg  [ 1:0] clean_q;
  reg  [ 1:0] canary_q;
  reg         active_valid_q;
  reg         active_bank_q;
  reg  [15:0] epoch_q;
  reg  [ 3:0] holders_q                                                                    [0:1];
  reg         loading_q;
  reg         load_bank_q;
  reg  [ 7:0] job_tag_q;
  reg         previous_valid_q;
  reg         previous_bank_q;
  reg         previous_intact_q;

  // armed switch, a commit or a rollback
  reg         armed_q;
  reg         armed_bank_q;
  reg         armed_next_q;
  reg  [31:0] armed_target_q;
  reg  [ 3:0] armed_op_q;
  reg  [ 7:0] armed_tag_q;

  // bank settings per bank
  reg  [ 1:0] shape_q                                                                      [0:1];
  reg         early_q                                                                      [0:1];
  reg  [23:0] buy_q                                                                        [0:1];
  reg  [23:0] sell_q                                                                       [0:1];
  reg  [23:0] lsum_q                                                                       [0:1];
  reg  [23:0] usum_q                                                                       [0:1];
  reg  [ 3:0] ewma_k_q                                                                     [0:1];

  // ==========================================================================
  // Message start
  // ==========================================================================
  // The switch is decided on the sequence of the starting message, so the
  // answer to msg already carries the new bank and epoch. The answer is the
  // one for a message that starts in this cycle and leaves msg_mdl_start out,
  // because the start is late in msg and msg reads the answer only at a start.
  // The path from msg_mdl_seq to mdl_msg_epoch crosses both port budgets, so
  // the borrow tree, the switch and the epoch flips are kept nets, and the
  // switch only selects the epoch bits that the increment flips. The mapper
  // sees no port budget and would otherwise chain the borrow and put the
  // carry of the increment behind the switch.
  genvar level;
  genvar node;

  // borrow tree, leaves at [31:0] and root at [62]
  (* keep *) wire [62:0] seq_borrow;
  /* verilator lint_off UNUSEDSIGNAL */
  (* keep *) wire [62:0] seq_equal;
  /* verilator lint_on UNUSEDSIGNAL */

  assign seq_borrow[31:0] = {1'b0, ~msg_mdl_seq[30:0] & armed_target_q[30:0]};
  assign seq_equal[31:0]  = {1'b1, ~(msg_mdl_seq[30:0] ^ armed_target_q[30:0])};

  generate
    for (level = 1; level < 6; level = level + 1) begin : g_borrow
      for (node = 0; node < (32 >> level); node = node + 1) begin : g_node
        localparam integer AT = 64 - (64 >> level) + node;
        localparam integer LOW = 64 - (128 >> level) + 2 * node;
        assign seq_borrow[AT] = seq_borrow[LOW+1] | (seq_equal[LOW+1] & seq_borrow[LOW]);
        assign seq_equal[AT]  = seq_equal[LOW+1] & seq_equal[LOW];
      end
    end
  endgenerate

  // serial arithmetic, only the sign of the distance matters
  (* keep *) wire        seq_reached = ~(msg_mdl_seq[31] ^ armed_target_q[31] ^ seq_borrow[62]);
  (* keep *) wire        switch_offer = armed_q && (armed_next_q || seq_reached);
  wire                   switch_now = msg_mdl_start && switch_offer;
  (* keep *) wire [15:0] epoch_flips = epoch_q ^ (epoch_q + 16'd1);
  wire                   start_bank = switch_offer ? armed_bank_q : active_bank_q;
  wire                   start_valid = switch_offer || active_valid_q;

  assign mdl_msg_bank       = start_bank;
  assign mdl_msg_bank_valid = start_valid;
  assign mdl_msg_epoch      = epoch_q ^ (epoch_flips & {16{switch_offer}});

  // ==========================================================================
  // Status FIFO
  // ==========================================================================
  reg  [31:0] sts_word_q                                       [0:STS_DEPTH-1];
  reg  [ 1:0] sts_rd_q;
  reg  [ 1:0] sts_wr_q;
  reg  [ 2:0] sts_count_q;
  reg         sts_push;
  reg  [31:0] sts_push_word;

  wire        sts_pop = mdl_csr_sts_valid && csr_mdl_sts_ready;

  assign mdl_csr_sts_valid = sts_count_q != 3'd0;
  assign mdl_csr_sts_word  = sts_word_q[sts_rd_q];

  function automatic [31:0] status_word;
    input [3:0] op;
    input [7:0] tag;
    input [7:0] code;
    input [7:0] detail;
    begin
      status_word                        = 32'd0;
      status_word[OFG_STS_VALID_BIT]     = 1'b1;
      status_word[OFG_STS_OP_LSB+:4]     = op;
      status_word[OFG_STS_TAG_LSB+:8]    = tag;
      status_word[OFG_STS_CODE_LSB+:8]   = code;
      status_word[OFG_STS_DETAIL_LSB+:8] = detail;
    end
  endfunction

  // ==========================================================================
  // Image and vector reads
  // ==========================================================================
  // The loader and the canary share one read engine. Model commands run one
  // at a time, so the owner is the command that runs.
  wire         reader_busy;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire         reader_draining;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  1:0] reader_error;
  wire [  1:0] reader_error_now;
  wire         beat_valid;
  wire         beat_ready;
  wire [127:0] beat_data;
  wire         loader_beat_ready;
  wire         canary_beat_ready;
  wire         canary_read_start;
  wire [ 63:0] canary_read_addr;
  wire         canary_read_discard;
  reg          load_start;
  reg          canary_start;
  wire         canary_running;

  wire         read_start = load_start | canary_read_start;
  wire [ 63:0] read_addr = load_start ? cmd_src : canary_read_addr;
  wire [ 15:0] read_beats = load_start ? OFG_IMG_BEATS[15:0] : CANARY_VECTOR_BEATS[15:0];

  assign beat_ready = loading_q ? loader_beat_ready : canary_beat_ready;

  ofg_mdl_reader u_reader (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (read_start),
      .start_addr   (read_addr),
      .start_beats  (read_beats),
      .discard      (canary_read_discard),
      .busy         (reader_busy),
      .draining     (reader_draining),
      .error_resp   (reader_error),
      .error_now    (reader_error_now),
      .beat_valid   (beat_valid),
      .beat_ready   (beat_ready),
      .beat_data    (beat_data),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  // ==========================================================================
  // Loader
  // ==========================================================================
  wire        load_done;
  wire [ 7:0] load_result;
  wire [ 1:0] hdr_shape;
  wire        hdr_early;
  wire [23:0] hdr_buy;
  wire [23:0] hdr_sell;
  wire [ 3:0] hdr_ewma_k;
  wire [23:0] leaf_lsum;
  wire [23:0] leaf_usum;

  ofg_mdl_loader u_loader (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (load_start),
      .bank        (cmd_bank),
      .crc_expected(cmd_crc),
      .reader_busy (reader_busy),
      .reader_error(reader_error),
      .done        (load_done),
      .result      (load_result),
      .beat_valid  (beat_valid && loading_q),
      .beat_ready  (loader_beat_ready),
      .beat_data   (beat_data),
      .pw_valid    (mdl_pw_valid),
      .pw_table    (mdl_pw_table),
      .pw_bank     (mdl_pw_bank),
      .pw_addr     (mdl_pw_addr),
      .pw_data     (mdl_pw_data),
      .msg_pw_ready(msg_pw_ready),
      .ist_pw_ready(ist_pw_ready),
      .fsb_pw_ready(fsb_pw_ready),
      .cmp_pw_ready(cmp_pw_ready),
      .acc_pw_ready(acc_pw_ready),
      .hdr_shape   (hdr_shape),
      .hdr_early   (hdr_early),
      .hdr_buy     (hdr_buy),
      .hdr_sell    (hdr_sell),
      .hdr_ewma_k  (hdr_ewma_k),
      .leaf_lsum   (leaf_lsum),
      .leaf_usum   (leaf_usum)
  );

  // ==========================================================================
  // Canary
  // ==========================================================================
  wire        canary_bank;
  wire        canary_done;
  wire [ 7:0] canary_result;
  wire [15:0] mismatch_index;
  wire [23:0] mismatch_expected;
  wire [23:0] mismatch_score;
  wire        mismatch_seen;
  wire [15:0] canary_checked;

  ofg_mdl_canary u_canary (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .start                  (canary_start),
      .start_bank             (cmd_bank),
      .start_src              (cmd_src),
      .start_count            (cmd_count[15:0]),
      .epoch                  (epoch_q),
      .running                (canary_running),
      .bank                   (canary_bank),
      .done                   (canary_done),
      .result                 (canary_result),
      .mismatch_index         (mismatch_index),
      .mismatch_expected      (mismatch_expected),
      .mismatch_score         (mismatch_score),
      .mismatch_seen          (mismatch_seen),
      .checked                (canary_checked),
      .rx_busy                (rx_busy),
      .urgent                 (csr_mdl_urgent),
      .read_start             (canary_read_start),
      .read_addr              (canary_read_addr),
      .read_discard           (canary_read_discard),
      .reader_busy            (reader_busy),
      .reader_error           (reader_error_now),
      .beat_valid             (beat_valid && !loading_q),
      .beat_ready             (canary_beat_ready),
      .beat_data              (beat_data),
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
      .fsb_mdl_cny_done_abort (fsb_mdl_cny_done_abort)
  );

  assign mdl_csr_cny_index = {mismatch_seen, 15'd0, mismatch_index};
  assign mdl_csr_cny_expected = {{8{mismatch_expected[23]}}, mismatch_expected};
  assign mdl_csr_cny_score = {{8{mismatch_score[23]}}, mismatch_score};
  assign mdl_csr_cny_checked = canary_checked;

  wire [7:0] canary_detail = (canary_result == OFG_ST_MISMATCH) ? mismatch_index[7:0] :
                             (canary_result == OFG_ST_STOPPED) ? canary_checked[7:0] : 8'd0;

  // ==========================================================================
  // Command decode
  // ==========================================================================
  // A held command runs in the first cycle with no load or canary running,
  // room for its status and no message start, so a switch and a command
  // never meet. Ready stays low while a command is held and while a load or
  // a canary runs.
  wire       cmd_take = cmd_held_q && !loading_q && !canary_running && !msg_mdl_start &&
                        (sts_count_q < 3'd3);
  wire cmd_held_next = cmd_accept || (cmd_held_q && !cmd_take);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_ready_q <= 1'b0;
      cmd_held_q  <= 1'b0;
    end else begin
      cmd_ready_q <= !cmd_held_next && !load_start && !canary_start && !loading_q &&
                     !canary_running;
      cmd_held_q <= cmd_held_next;
    end
  end

  wire       bank_active = active_valid_q && (active_bank_q == cmd_bank);
  wire       count_bad = (cmd_count == 32'd0) || (cmd_count[31:16] != 16'd0);

  reg        cmd_arm;
  reg        cmd_supersede;
  reg  [7:0] cmd_code;
  reg        cmd_answer;

  always @(*) begin
    load_start    = 1'b0;
    canary_start  = 1'b0;
    cmd_arm       = 1'b0;
    cmd_supersede = 1'b0;
    cmd_answer    = 1'b0;
    cmd_code      = OFG_ST_OK;
    if (cmd_take) begin
      case (cmd_op)
        OFG_OP_MDL_LOAD: begin
          cmd_answer = 1'b1;
          if (cmd_length != OFG_IMG_BYTES[31:0]) begin
            cmd_code = OFG_LD_LENGTH;
          end else if (cmd_src[3:0] != 4'd0) begin
            cmd_code = OFG_ST_BAD_ARG;
          end else if (bank_active || (holders_q[cmd_bank] != 4'd0) || armed_q) begin
            cmd_code = OFG_ST_BUSY;
          end else begin
            cmd_answer = 1'b0;
            load_start = 1'b1;
          end
        end
        OFG_OP_MDL_CANARY: begin
          cmd_answer = 1'b1;
          if (count_bad || (cmd_src[3:0] != 4'd0)) begin
            cmd_code = OFG_ST_BAD_ARG;
          end else if (!clean_q[cmd_bank]) begin
            cmd_code = OFG_ST_NOT_CLEAN;
          end else if (bank_active) begin
            cmd_code = OFG_ST_ACTIVE;
          end else if (armed_q) begin
            cmd_code = OFG_ST_BUSY;
          end else begin
            cmd_answer   = 1'b0;
            canary_start = 1'b1;
          end
        end
        OFG_OP_MDL_COMMIT: begin
          cmd_answer = 1'b1;
          if (!clean_q[cmd_bank]) begin
            cmd_code = OFG_ST_NOT_CLEAN;
          end else if (!canary_q[cmd_bank] && !cmd_force) begin
            cmd_code = OFG_ST_NO_CANARY;
          end else if (bank_active) begin
            cmd_code = OFG_ST_ACTIVE;
          end else begin
            cmd_answer    = 1'b0;
            cmd_arm       = 1'b1;
            cmd_supersede = armed_q;
          end
        end
        OFG_OP_MDL_ROLLBACK: begin
          cmd_answer = 1'b1;
          if (!previous_valid_q || !previous_intact_q) begin
            cmd_code = OFG_ST_NO_PREVIOUS;
          end else begin
            cmd_answer    = 1'b0;
            cmd_arm       = 1'b1;
            cmd_supersede = armed_q;
          end
        end
        default: begin
          cmd_answer = 1'b1;
          cmd_code   = OFG_ST_BAD_OPCODE;
        end
      endcase
    end

    // At most one source per cycle: nothing is armed while a load or a
    // canary runs, and commands are not taken while they run.
    sts_push      = 1'b0;
    sts_push_word = 32'd0;
    if (switch_now) begin
      sts_push      = 1'b1;
      sts_push_word = status_word(armed_op_q, armed_tag_q, OFG_ST_OK, 8'd0);
    end else if (load_done) begin
      sts_push      = 1'b1;
      sts_push_word = status_word(OFG_OP_MDL_LOAD, job_tag_q, load_result, 8'd0);
    end else if (canary_done) begin
      sts_push = 1'b1;
      sts_push_word = status_word(OFG_OP_MDL_CANARY, job_tag_q, canary_result, canary_detail);
    end else if (cmd_supersede) begin
      sts_push      = 1'b1;
      sts_push_word = status_word(armed_op_q, armed_tag_q, OFG_ST_SUPERSEDED, 8'd0);
    end else if (cmd_answer) begin
      sts_push      = 1'b1;
      sts_push_word = status_word(cmd_op, cmd_tag, cmd_code, 8'd0);
    end
  end

  // ==========================================================================
  // State update
  // ==========================================================================
  wire          start_holds = msg_mdl_start && start_valid;
  reg     [3:0] holders_next                               [0:1];
  integer       bank_index;

  always @(*) begin : b_holders
    integer bank;
    for (bank = 0; bank < 2; bank = bank + 1) begin
      holders_next[bank] = holders_q[bank];
      if (start_holds && (start_bank == bank[0])) begin
        holders_next[bank] = holders_next[bank] + 4'd1;
      end
      if (fsb_mdl_release_valid && (fsb_mdl_release_bank == bank[0])) begin
        holders_next[bank] = holders_next[bank] - 4'd1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clean_q           <= 2'b00;
      canary_q          <= 2'b00;
      active_valid_q    <= 1'b0;
      active_bank_q     <= 1'b0;
      epoch_q           <= 16'd0;
      holders_q[0]      <= 4'd0;
      holders_q[1]      <= 4'd0;
      loading_q         <= 1'b0;
      load_bank_q       <= 1'b0;
      job_tag_q         <= 8'd0;
      previous_valid_q  <= 1'b0;
      previous_bank_q   <= 1'b0;
      previous_intact_q <= 1'b0;
      armed_q           <= 1'b0;
      armed_bank_q      <= 1'b0;
      armed_next_q      <= 1'b0;
      armed_target_q    <= 32'd0;
      armed_op_q        <= 4'd0;
      armed_tag_q       <= 8'd0;
      for (bank_index = 0; bank_index < 2; bank_index = bank_index + 1) begin
        shape_q[bank_index]  <= OFG_SHAPE_D4;
        early_q[bank_index]  <= 1'b0;
        buy_q[bank_index]    <= 24'd0;
        sell_q[bank_index]   <= 24'd0;
        lsum_q[bank_index]   <= 24'd0;
        usum_q[bank_index]   <= 24'd0;
        ewma_k_q[bank_index] <= 4'd0;
      end
    end else begin
      holders_q[0] <= holders_next[0];
      holders_q[1] <= holders_next[1];

      // switch at a message start
      if (switch_now) begin
        active_valid_q    <= 1'b1;
        active_bank_q     <= armed_bank_q;
        epoch_q           <= epoch_q + 16'd1;
        armed_q           <= 1'b0;
        previous_valid_q  <= active_valid_q;
        previous_bank_q   <= active_bank_q;
        previous_intact_q <= active_valid_q;
      end

      // load
      if (load_start) begin
        loading_q          <= 1'b1;
        load_bank_q        <= cmd_bank;
        job_tag_q          <= cmd_tag;
        clean_q[cmd_bank]  <= 1'b0;
        canary_q[cmd_bank] <= 1'b0;
        if (previous_bank_q == cmd_bank) begin
          previous_intact_q <= 1'b0;
        end
      end
      // The idle bank's shape must be known by acc and cmp before its leaf
      // and node beats arrive, so header fields are copied while loading.
      if (loading_q) begin
        shape_q[load_bank_q]  <= hdr_shape;
        early_q[load_bank_q]  <= hdr_early;
        buy_q[load_bank_q]    <= hdr_buy;
        sell_q[load_bank_q]   <= hdr_sell;
        ewma_k_q[load_bank_q] <= hdr_ewma_k;
      end
      if (load_done) begin
        loading_q            <= 1'b0;
        clean_q[load_bank_q] <= (load_result == OFG_ST_OK);
        lsum_q[load_bank_q]  <= leaf_lsum;
        usum_q[load_bank_q]  <= leaf_usum;
      end

      // A canary clears the flag at its start and sets it on a pass.
      if (canary_start) begin
        job_tag_q          <= cmd_tag;
        canary_q[cmd_bank] <= 1'b0;
      end
      if (canary_done && (canary_result == OFG_ST_OK)) begin
        canary_q[canary_bank] <= 1'b1;
      end

      // commit and rollback arming
      if (cmd_arm) begin
        armed_q     <= 1'b1;
        armed_op_q  <= cmd_op;
        armed_tag_q <= cmd_tag;
        if (cmd_op == OFG_OP_MDL_ROLLBACK) begin
          armed_bank_q <= previous_bank_q;
          armed_next_q <= 1'b1;
        end else begin
          armed_bank_q   <= cmd_bank;
          armed_next_q   <= cmd_next;
          armed_target_q <= cmd_target;
        end
      end
    end
  end

  // status FIFO storage
  always @(posedge clk) begin
    if (sts_push) begin
      sts_word_q[sts_wr_q] <= sts_push_word;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_rd_q    <= 2'd0;
      sts_wr_q    <= 2'd0;
      sts_count_q <= 3'd0;
    end else begin
      if (sts_push) begin
        sts_wr_q <= sts_wr_q + 2'd1;
      end
      if (sts_pop) begin
        sts_rd_q <= sts_rd_q + 2'd1;
      end
      case ({
        sts_push, sts_pop
      })
        2'b10:   sts_count_q <= sts_count_q + 3'd1;
        2'b01:   sts_count_q <= sts_count_q - 3'd1;
        default: sts_count_q <= sts_count_q;
      endcase
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign mdl_cfg_shape  = {shape_q[1], shape_q[0]};
  assign mdl_cfg_early  = {early_q[1], early_q[0]};
  assign mdl_cfg_buy    = {buy_q[1], buy_q[0]};
  assign mdl_cfg_sell   = {sell_q[1], sell_q[0]};
  assign mdl_cfg_lsum   = {lsum_q[1], lsum_q[0]};
  assign mdl_cfg_usum   = {usum_q[1], usum_q[0]};
  assign mdl_cfg_ewma_k = {ewma_k_q[1], ewma_k_q[0]};

  assign mdl_csr_engine = {epoch_q, 12'd0, armed_q, active_bank_q, active_valid_q, 1'b0};

  wire [7:0] bank_byte[0:1];
  genvar gb;
  generate
    for (gb = 0; gb < 2; gb = gb + 1) begin : g_bank_byte
      assign bank_byte[gb] = {
        1'b0,
        canary_running && (canary_bank == gb),
        previous_valid_q && previous_intact_q && (previous_bank_q == gb),
        loading_q && (load_bank_q == gb),
        !(active_valid_q && (active_bank_q == gb)) && (holders_q[gb] != 4'd0),
        active_valid_q && (active_bank_q == gb),
        canary_q[gb],
        clean_q[gb]
      };
    end
  endgenerate

  assign mdl_csr_banks = {16'd0, bank_byte[1], bank_byte[0]};

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = ^{csr_cmd_desc[255:160]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
