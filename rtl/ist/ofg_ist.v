// ============================================================================
// ofg_ist.v
// Instrument state unit
// ============================================================================

module ofg_ist (
    clk,
    rst_n,
    ist_msg_ready,
    msg_ist_start_valid,
    msg_ist_start_ctx,
    msg_ist_start_bank,
    msg_ist_start_flags,
    msg_ist_start_has_key,
    msg_ist_start_has_price,
    msg_ist_start_has_size,
    msg_ist_start_dmask,
    msg_ist_start_dfeat,
    msg_ist_start_time,
    msg_ist_key_valid,
    msg_ist_key_ctx,
    msg_ist_key,
    msg_ist_price_valid,
    msg_ist_price_ctx,
    msg_ist_price,
    msg_ist_size_valid,
    msg_ist_size_ctx,
    msg_ist_size,
    msg_ist_end_valid,
    msg_ist_end_ctx,
    msg_ist_end_abort,
    ist_fsb_ann_valid,
    fsb_ist_ann_ready,
    ist_fsb_ann_ctx,
    ist_fsb_ann_mask,
    ist_fsb_ann_feat,
    ist_fsb_land_valid,
    ist_fsb_land_ctx,
    ist_fsb_land_mask,
    ist_fsb_land_value,
    ist_fsb_map_valid,
    ist_fsb_map_ctx,
    ist_fsb_map_slot,
    ist_fsb_map_mapped,
    ist_fsb_map_enable,
    ist_fsb_map_rgroup,
    ist_fsb_done_valid,
    ist_fsb_done_ctx,
    ist_fsb_done_count,
    csr_ist_cmd_valid,
    ist_csr_cmd_ready,
    csr_cmd_desc,
    ist_csr_sts_valid,
    csr_ist_sts_ready,
    ist_csr_sts_word,
    mdl_cfg_ewma_k,
    mdl_pw_valid,
    mdl_pw_table,
    mdl_pw_bank,
    mdl_pw_addr,
    mdl_pw_data,
    ist_pw_ready
);

  `include "ofg_params.vh"
  `include "ofg_regs.vh"

  localparam integer REQ_W = 3;
  localparam integer WALK_W = OFG_SLOT_W;
  localparam integer QADDR_W = OFG_FEAT_ID_W + 1;
  localparam integer QUANT_W = OFG_RAW_W + OFG_QSHIFT_W;
  localparam integer PW_KEY_W = OFG_PW_TABLE_W + 1 + OFG_PW_ADDR_W;
  localparam integer DFEAT_W = OFG_DERIVED * OFG_FEAT_ID_W;
  localparam integer DVALUE_W = OFG_DERIVED * OFG_FEAT_W;
  localparam integer COUNT_W = 3;

  input wire clk;
  input wire rst_n;

  // messages from msg
  output wire ist_msg_ready;
  input wire msg_ist_start_valid;
  input wire [OFG_CTX_W-1:0] msg_ist_start_ctx;
  input wire msg_ist_start_bank;
  input wire [OFG_FLAGS_W-1:0] msg_ist_start_flags;
  input wire msg_ist_start_has_key;
  input wire msg_ist_start_has_price;
  input wire msg_ist_start_has_size;
  input wire [OFG_DERIVED-1:0] msg_ist_start_dmask;
  input wire [DFEAT_W-1:0] msg_ist_start_dfeat;
  input wire [OFG_TIME_W-1:0] msg_ist_start_time;
  input wire msg_ist_key_valid;
  input wire [OFG_CTX_W-1:0] msg_ist_key_ctx;
  input wire [OFG_KEY_W-1:0] msg_ist_key;
  input wire msg_ist_price_valid;
  input wire [OFG_CTX_W-1:0] msg_ist_price_ctx;
  input wire [OFG_RAW_W-1:0] msg_ist_price;
  input wire msg_ist_size_valid;
  input wire [OFG_CTX_W-1:0] msg_ist_size_ctx;
  input wire [OFG_RAW_W-1:0] msg_ist_size;
  input wire msg_ist_end_valid;
  input wire [OFG_CTX_W-1:0] msg_ist_end_ctx;
  /* verilator lint_off UNUSEDSIGNAL */
  // an aborted message sends no more fields, so the end alone decides done
  input wire msg_ist_end_abort;
  /* verilator lint_on UNUSEDSIGNAL */

  // derived features, map results and done to fsb
  output wire ist_fsb_ann_valid;
  input wire fsb_ist_ann_ready;
  output wire [OFG_CTX_W-1:0] ist_fsb_ann_ctx;
  output wire [OFG_IST_LAND-1:0] ist_fsb_ann_mask;
  output wire [OFG_IST_LAND*OFG_FEAT_ID_W-1:0] ist_fsb_ann_feat;
  output wire ist_fsb_land_valid;
  output wire [OFG_CTX_W-1:0] ist_fsb_land_ctx;
  output wire [OFG_IST_LAND-1:0] ist_fsb_land_mask;
  output wire [OFG_IST_LAND*OFG_FEAT_W-1:0] ist_fsb_land_value;
  output wire ist_fsb_map_valid;
  output wire [OFG_CTX_W-1:0] ist_fsb_map_ctx;
  output wire [OFG_SLOT_W-1:0] ist_fsb_map_slot;
  output wire ist_fsb_map_mapped;
  output wire ist_fsb_map_enable;
  output wire [OFG_RGRP_W-1:0] ist_fsb_map_rgroup;
  output wire ist_fsb_done_valid;
  output wire [OFG_CTX_W-1:0] ist_fsb_done_ctx;
  output wire [COUNT_W-1:0] ist_fsb_done_count;

  // map edits
  input wire csr_ist_cmd_valid;
  output wire ist_csr_cmd_ready;
  input wire [OFG_DESC_W-1:0] csr_cmd_desc;
  output reg ist_csr_sts_valid;
  input wire csr_ist_sts_ready;
  output reg [31:0] ist_csr_sts_word;

  // profile
  input wire [2*OFG_EWMA_K_W-1:0] mdl_cfg_ewma_k;
  input wire mdl_pw_valid;
  input wire [OFG_PW_TABLE_W-1:0] mdl_pw_table;
  input wire mdl_pw_bank;
  input wire [OFG_PW_ADDR_W-1:0] mdl_pw_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  // a QUANT beat holds the offset and shift in its low bits
  input wire [OFG_PW_DATA_W-1:0] mdl_pw_data;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire ist_pw_ready;

  // ==========================================================================
  // Reset walk
  // ==========================================================================
  // Map and slot state are cleared by writing every word after reset, which
  // takes 4,096 cycles. Message and command inputs stay not ready until the
  // walk ends.
  reg              alive_q;
  reg              walking_q;
  reg [WALK_W-1:0] walk_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q   <= 1'b0;
      walking_q <= 1'b1;
      walk_q    <= {WALK_W{1'b0}};
    end else begin
      alive_q <= 1'b1;
      if (walking_q) begin
        walk_q <= walk_q + 1'b1;
        if (&walk_q) begin
          walking_q <= 1'b0;
        end
      end
    end
  end

  wire                      walk_map = walking_q && (walk_q[WALK_W-1:OFG_MAP_BUCKET_W] == 2'd0);

  // ==========================================================================
  // Profile writes
  // ==========================================================================
  // The bus is registered before any use. The loader holds a QUANT beat
  // until msg is ready too, so the same beat can be copied in several
  // cycles. The key of the last beat copied is kept until the bus shows no
  // beat, and a copy with that key is not written again.
  reg                       pw_valid_q;
  reg  [OFG_PW_TABLE_W-1:0] pw_table_q;
  reg                       pw_bank_q;
  reg  [ OFG_PW_ADDR_W-1:0] pw_addr_q;
  reg  [       QUANT_W-1:0] pw_data_q;
  reg                       pw_offered_q;
  reg                       pw_last_valid_q;
  reg  [      PW_KEY_W-1:0] pw_last_key_q;

  wire [      PW_KEY_W-1:0] pw_key = {pw_table_q, pw_bank_q, pw_addr_q};
  wire                      pw_repeat = pw_last_valid_q && (pw_key == pw_last_key_q);
  wire                      pw_quant = pw_valid_q && !pw_repeat && (pw_table_q == OFG_TBL_QUANT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pw_valid_q      <= 1'b0;
      pw_offered_q    <= 1'b0;
      pw_last_valid_q <= 1'b0;
      pw_last_key_q   <= {PW_KEY_W{1'b0}};
    end else begin
      pw_valid_q   <= mdl_pw_valid && alive_q;
      pw_offered_q <= mdl_pw_valid;
      if (!pw_offered_q) begin
        pw_last_valid_q <= 1'b0;
      end else if (pw_valid_q) begin
        pw_last_valid_q <= 1'b1;
        pw_last_key_q   <= pw_key;
      end
    end
  end

  always @(posedge clk) begin
    if (mdl_pw_valid && alive_q) begin
      pw_table_q <= mdl_pw_table;
      pw_bank_q  <= mdl_pw_bank;
      pw_addr_q  <= mdl_pw_addr;
      pw_data_q  <= mdl_pw_data[QUANT_W-1:0];
    end
  end

  // every copy is written in its own cycle, so ready needs no wait
  assign ist_pw_ready = alive_q;


  // ==========================================================================
  // Map edit commands
  // ==========================================================================
  reg                   edit_busy_q;
  reg                   edit_pending_q;
  reg  [           3:0] edit_op_q;
  reg  [           7:0] edit_tag_q;
  reg  [ OFG_KEY_W-1:0] edit_key_q;
  reg  [OFG_SLOT_W-1:0] edit_slot_q;
  reg  [OFG_RGRP_W-1:0] edit_group_q;
  reg                   edit_enable_q;
  reg                   edit_reset_q;

  wire [           3:0] cmd_op = csr_cmd_desc[OFG_CMD_OP_LSB+:4];
  wire                  cmd_accept = csr_ist_cmd_valid && ist_csr_cmd_ready;
  wire                  cmd_edit = (cmd_op == OFG_OP_INST_MAP) || (cmd_op == OFG_OP_INST_UNMAP);

  assign ist_csr_cmd_ready = alive_q && !walking_q && !edit_busy_q;

  always @(posedge clk) begin
    if (cmd_accept) begin
      edit_op_q     <= cmd_op;
      edit_tag_q    <= csr_cmd_desc[OFG_CMD_TAG_LSB+:8];
      edit_enable_q <= csr_cmd_desc[OFG_CMD_ENABLE_BIT];
      edit_reset_q  <= csr_cmd_desc[OFG_CMD_RESET_BIT];
      edit_key_q    <= csr_cmd_desc[32+:OFG_KEY_W];
      edit_slot_q   <= csr_cmd_desc[64+:OFG_SLOT_W];
      edit_group_q  <= csr_cmd_desc[64+16+:OFG_RGRP_W];
    end
  end

  wire edit_map = edit_op_q == OFG_OP_INST_MAP;

  // resident move of an inst_map whose buckets are both full
  wire move_start;
  wire move_request;
  wire move_refused;

  // ==========================================================================
  // Message records, one per context
  // ==========================================================================
  // ready_q and req_count_q keep the names of the registers behind them
  // because the bound checker and the unit testbench read them by name.
  wire ready_q;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [REQ_W:0] req_count_q;
  /* verilator lint_on UNUSEDSIGNAL */
  wire has_req;
  wire queue_empty;
  wire [OFG_CTX_W-1:0] head_ctx;
  wire head_is_key;
  wire [OFG_KEY_W-1:0] head_key;
  wire head_lookup;
  wire head_beat;
  wire head_update;
  wire head_more;
  wire slot_busy;
  wire s1_record_mapped;
  wire [OFG_SLOT_W-1:0] s1_record_slot;
  wire s1_bank;
  wire [DFEAT_W-1:0] s1_dfeat;
  wire s1_has_price;
  wire s1_has_size;
  wire [OFG_RAW_W-1:0] s1_price;
  wire [OFG_SIZE_W-1:0] s1_size;
  wire [OFG_TIME_W-1:0] s1_time;
  wire [OFG_DERIVED-1:0] s2_dmask;
  wire [DFEAT_W-1:0] s2_dfeat;
  wire [OFG_CTX-1:0] queued;

  // ==========================================================================
  // Map-read stage
  // ==========================================================================
  reg s1_valid_q;
  reg s1_more_q;
  reg s1_edit_q;
  reg s1_is_key_q;
  reg [OFG_KEY_W-1:0] s1_key_q;
  reg s2_valid_q;
  reg s2_wasted_q;
  reg s2_beat_q;
  reg s2_bank_q;

  wire s1_effective = s1_valid_q && !s2_wasted_q;

  // An inst_map waits while a message that looked up its slot still owes a
  // beat or an update, so the message sees the slot wholly before the edit.
  // A key pass in the compare stage has no slot in its record yet, so any
  // such pass that leaves later work holds the edit for that cycle.
  wire edit_hold = edit_map && (slot_busy || (s1_valid_q && s1_more_q));

  wire issue_ok = alive_q && !walking_q && !s2_wasted_q;
  wire issue_req = has_req && issue_ok;
  wire key_offer = msg_ist_key_valid && ready_q;
  wire issue_edit = !has_req && !key_offer && edit_pending_q && !edit_hold && issue_ok;

  // The map is read in every cycle that a lookup or edit could issue, and
  // its key is chosen without the request decode, because the read address
  // drives many macros and the message inputs arrive late. An offered key
  // selects the address even when its bundle waits, and an edit does not
  // issue in that cycle.
  //
  // A pass uses the map word only in the cycle after its read, because the
  // macros give no read data after a cycle without a read. A key pass or
  // edit held in the compare stage by a wait reads its buckets again in the
  // wait cycle, in which nothing issues and no move probes. The offered key
  // takes the last select so that it passes a single mux.
  wire map_again = s2_wasted_q && s1_valid_q && (s1_is_key_q || s1_edit_q);
  wire key_direct = key_offer && queue_empty && !s2_wasted_q;
  wire map_read = map_again || (issue_ok && (key_offer || !queue_empty || edit_pending_q));
  wire [OFG_KEY_W-1:0] map_key = key_direct ? msg_ist_key :
                                 map_again ? s1_key_q : !queue_empty ? head_key : edit_key_q;

  // A move probes the map in a cycle whose read no key pass or edit can use.
  // A price or size pass at the queue head ignores the word it reads.
  wire map_port_free;
  assign map_port_free = issue_ok && !edit_pending_q && (queue_empty ? !key_offer : !head_is_key);

  // ==========================================================================
  // Compare stage
  // ==========================================================================
  reg                 s1_lookup_q;
  reg                 s1_beat_q;
  reg                 s1_update_q;
  reg [OFG_CTX_W-1:0] s1_ctx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q     <= 1'b0;
      edit_pending_q <= 1'b0;
    end else begin
      if (!s2_wasted_q) begin
        s1_valid_q <= issue_req || issue_edit;
      end
      if ((cmd_accept && cmd_edit) || move_request) begin
        edit_pending_q <= 1'b1;
      end else if (issue_edit) begin
        edit_pending_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (issue_req || issue_edit) begin
      s1_more_q   <= issue_req && head_more;
      s1_edit_q   <= issue_edit;
      s1_is_key_q <= issue_req && head_is_key;
      s1_lookup_q <= issue_req && head_lookup;
      s1_beat_q   <= issue_req && head_beat;
      s1_update_q <= issue_req && head_update;
      s1_ctx_q    <= head_ctx;
      s1_key_q    <= map_key;
    end
  end

  // map lookup
  wire                  s1_mapped;
  wire [OFG_SLOT_W-1:0] s1_slot;
  wire                  map_hit;
  wire [OFG_SLOT_W-1:0] map_slot;
  wire                  map_hazard;
  wire                  edit_ok;
  wire                  edit_way;
  wire                  edit_state;
  wire                  edit_move;
  reg                   s2_writer_q;
  reg  [OFG_SLOT_W-1:0] s2_slot_q;

  wire                  hazard_valid = s2_valid_q && s2_writer_q;

  ofg_ist_map u_map (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd_valid    (map_read),
      .rd_key      (map_key),
      .s1_effective(s1_effective),
      .s1_key      (s1_key_q),
      .s1_edit     (s1_edit_q),
      .s1_edit_map (edit_map),
      .s1_edit_slot(edit_slot_q),
      .hazard_valid(hazard_valid),
      .hazard_slot (s2_slot_q),
      .s2_hold     (s2_wasted_q),
      .hit         (map_hit),
      .hit_slot    (map_slot),
      .hit_hazard  (map_hazard),
      .edit_ok     (edit_ok),
      .edit_way    (edit_way),
      .edit_state  (edit_state),
      .edit_move   (edit_move),
      .port_free   (map_port_free),
      .move_start  (move_start),
      .move_request(move_request),
      .move_refused(move_refused),
      .walk_valid  (walk_map),
      .walk_bucket (walk_q[OFG_MAP_BUCKET_W-1:0])
  );

  // slot, and whether the pass needs or writes the slot state
  assign s1_mapped = s1_edit_q ? 1'b1 : s1_is_key_q ? (s1_lookup_q && map_hit) : s1_record_mapped;
  assign s1_slot   = s1_edit_q ? edit_slot_q :
                     s1_is_key_q ? (s1_lookup_q ? map_slot : {OFG_SLOT_W{1'b0}}) : s1_record_slot;

  wire s1_needs_state = s1_edit_q ? edit_map : s1_mapped && (s1_is_key_q || s1_beat_q || s1_update_q);
  wire s1_writer = s1_edit_q ? edit_state : (s1_update_q && s1_mapped);

  // A pass on the slot that the pass ahead is about to write waits one cycle
  // in the state-read stage before it reads, because the new EWMA is not
  // ready in time to forward into the derive stage.
  wire s1_hazard = s1_is_key_q && !s1_edit_q ? (s1_lookup_q && map_hazard) :
                   (s1_needs_state && hazard_valid && (s1_slot == s2_slot_q));

  // Quantizer reads, one table per derived select. A beat pass that waits
  // in the state-read stage reads its tables again in the wait cycle,
  // because it takes the words in the cycle it leaves that stage.
  wire q_again = s2_wasted_q && s2_beat_q;
  wire q_bank = q_again ? s2_bank_q : s1_bank;
  wire [DFEAT_W-1:0] q_dfeat = q_again ? s2_dfeat : s1_dfeat;
  wire [OFG_DERIVED-1:0] q_rd_en = {OFG_DERIVED{(s1_effective && s1_beat_q) || q_again}};
  reg [OFG_DERIVED*QADDR_W-1:0] q_rd_addr;
  integer qi;

  always @(*) begin
    for (qi = 0; qi < OFG_DERIVED; qi = qi + 1) begin
      q_rd_addr[qi*QADDR_W+:QADDR_W] = {q_bank, q_dfeat[qi*OFG_FEAT_ID_W+:OFG_FEAT_ID_W]};
    end
  end

  // ==========================================================================
  // State-read stage
  // ==========================================================================
  reg                  s2_edit_q;
  reg                  s2_is_key_q;
  reg                  s2_needs_state_q;
  reg [ OFG_CTX_W-1:0] s2_ctx_q;
  reg                  s2_has_price_q;
  reg                  s2_has_size_q;
  reg [OFG_RGRP_W-1:0] s2_edit_group_q;
  reg                  s2_edit_enable_q;
  reg                  s2_edit_reset_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q  <= 1'b0;
      s2_wasted_q <= 1'b0;
      s2_writer_q <= 1'b0;
    end else if (s2_wasted_q) begin
      s2_wasted_q <= 1'b0;
    end else begin
      s2_valid_q  <= s1_effective;
      s2_wasted_q <= s1_effective && s1_hazard;
      s2_writer_q <= s1_effective && s1_writer;
    end
  end

  always @(posedge clk) begin
    if (s1_effective) begin
      s2_edit_q        <= s1_edit_q;
      s2_is_key_q      <= s1_is_key_q;
      s2_needs_state_q <= s1_needs_state;
      s2_beat_q        <= s1_beat_q;
      s2_slot_q        <= s1_slot;
      s2_ctx_q         <= s1_ctx_q;
      s2_has_price_q   <= s1_has_price;
      s2_has_size_q    <= s1_has_size;
      s2_bank_q        <= s1_bank;
      s2_edit_group_q  <= edit_group_q;
      s2_edit_enable_q <= edit_enable_q;
      s2_edit_reset_q  <= edit_reset_q;
    end
  end

  wire                    s2_go = s2_valid_q && !s2_wasted_q;
  wire                    st_rd_en = s2_go && s2_needs_state_q;

  // beat allocation
  wire [   OFG_CTX_W-1:0] beat_index;
  wire                    alloc_valid = s2_go && s2_beat_q;

  // ==========================================================================
  // Derive stage
  // ==========================================================================
  reg                     s3_valid_q;
  reg                     s3_writer_q;
  reg                     s3_edit_q;
  reg                     s3_is_key_q;
  reg                     s3_reads_q;
  reg                     s3_beat_q;
  reg  [   OFG_CTX_W-1:0] s3_ctx_q;
  reg  [  OFG_SLOT_W-1:0] s3_slot_q;
  reg  [   OFG_CTX_W-1:0] s3_beat_index_q;
  reg                     s3_has_price_q;
  reg                     s3_has_size_q;
  reg  [OFG_EWMA_K_W-1:0] s3_ewma_k_q;
  reg  [  OFG_RGRP_W-1:0] s3_edit_group_q;
  reg                     s3_edit_enable_q;
  reg                     s3_edit_reset_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q  <= 1'b0;
      s3_writer_q <= 1'b0;
    end else begin
      s3_valid_q  <= s2_go;
      s3_writer_q <= s2_go && s2_writer_q;
    end
  end

  always @(posedge clk) begin
    if (s2_go) begin
      s3_edit_q        <= s2_edit_q;
      s3_is_key_q      <= s2_is_key_q;
      s3_reads_q       <= s2_needs_state_q;
      s3_beat_q        <= s2_beat_q;
      s3_ctx_q         <= s2_ctx_q;
      s3_slot_q        <= s2_slot_q;
      s3_beat_index_q  <= beat_index;
      s3_has_price_q   <= s2_has_price_q;
      s3_has_size_q    <= s2_has_size_q;
      s3_ewma_k_q      <= mdl_cfg_ewma_k[s2_bank_q*OFG_EWMA_K_W+:OFG_EWMA_K_W];
      s3_edit_group_q  <= s2_edit_group_q;
      s3_edit_enable_q <= s2_edit_enable_q;
      s3_edit_reset_q  <= s2_edit_reset_q;
    end
  end

  // ==========================================================================
  // Update stage
  // ==========================================================================
  reg                  s4_valid_q;
  reg                  s4_writer_q;
  reg                  s4_edit_q;
  reg                  s4_beat_q;
  reg [ OFG_CTX_W-1:0] s4_ctx_q;
  reg [OFG_SLOT_W-1:0] s4_slot_q;
  reg [ OFG_CTX_W-1:0] s4_beat_index_q;
  reg                  s4_has_price_q;
  reg                  s4_has_size_q;
  reg [OFG_RGRP_W-1:0] s4_edit_group_q;
  reg                  s4_edit_enable_q;
  reg                  s4_edit_reset_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid_q  <= 1'b0;
      s4_writer_q <= 1'b0;
    end else begin
      s4_valid_q  <= s3_valid_q;
      s4_writer_q <= s3_writer_q;
    end
  end

  always @(posedge clk) begin
    if (s3_valid_q) begin
      s4_edit_q        <= s3_edit_q;
      s4_beat_q        <= s3_beat_q;
      s4_ctx_q         <= s3_ctx_q;
      s4_slot_q        <= s3_slot_q;
      s4_beat_index_q  <= s3_beat_index_q;
      s4_has_price_q   <= s3_has_price_q;
      s4_has_size_q    <= s3_has_size_q;
      s4_edit_group_q  <= s3_edit_group_q;
      s4_edit_enable_q <= s3_edit_enable_q;
      s4_edit_reset_q  <= s3_edit_reset_q;
    end
  end

  wire [  DVALUE_W-1:0] derived_value;
  wire [OFG_RGRP_W-1:0] state_group;
  wire                  state_enable;

  ofg_ist_calc u_calc (
      .clk           (clk),
      .rst_n         (rst_n),
      .pw_write      (pw_quant),
      .pw_bank       (pw_bank_q),
      .pw_feat       (pw_addr_q[OFG_FEAT_ID_W-1:0]),
      .pw_quant      (pw_data_q),
      .q_rd_en       (q_rd_en),
      .q_rd_addr     (q_rd_addr),
      .s1_load       (s1_effective),
      .s1_price      (s1_price),
      .s1_size       (s1_size),
      .s1_time       (s1_time),
      .s2_go         (s2_go),
      .st_rd_en      (st_rd_en),
      .st_rd_addr    (s2_slot_q),
      .s3_go         (s3_valid_q),
      .s3_reads      (s3_reads_q),
      .s3_slot       (s3_slot_q),
      .s3_group      (state_group),
      .s3_enable     (state_enable),
      .s3_ewma_k     (s3_ewma_k_q),
      .s4_write      (s4_writer_q),
      .s4_slot       (s4_slot_q),
      .s4_edit       (s4_edit_q),
      .s4_has_price  (s4_has_price_q),
      .s4_has_size   (s4_has_size_q),
      .s4_edit_group (s4_edit_group_q),
      .s4_edit_enable(s4_edit_enable_q),
      .s4_edit_reset (s4_edit_reset_q),
      .s4_value      (derived_value),
      .walk_valid    (walking_q),
      .walk_slot     (walk_q)
  );

  // ==========================================================================
  // Derived beat, lane i carries select i
  // ==========================================================================
  wire                 land_valid;
  wire [OFG_CTX_W-1:0] land_ctx;
  wire [  OFG_CTX-1:0] land_present;

  ofg_ist_land u_land (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc_valid(alloc_valid),
      .alloc_ctx  (s2_ctx_q),
      .alloc_mask (s2_dmask),
      .alloc_feat (s2_dfeat),
      .alloc_index(beat_index),
      .fill_valid (s4_valid_q && s4_beat_q),
      .fill_index (s4_beat_index_q),
      .fill_value (derived_value),
      .ann_valid  (ist_fsb_ann_valid),
      .ann_ready  (fsb_ist_ann_ready),
      .ann_ctx    (ist_fsb_ann_ctx),
      .ann_mask   (ist_fsb_ann_mask),
      .ann_feat   (ist_fsb_ann_feat),
      .land_valid (land_valid),
      .land_ctx   (land_ctx),
      .land_mask  (ist_fsb_land_mask),
      .land_value (ist_fsb_land_value),
      .present    (land_present)
  );

  assign ist_fsb_land_valid = land_valid;
  assign ist_fsb_land_ctx   = land_ctx;

  // ==========================================================================
  // Edit status
  // ==========================================================================
  reg [7:0] edit_code;

  always @(*) begin
    if (edit_ok) begin
      edit_code = OFG_ST_OK;
    end else if (edit_map) begin
      edit_code = OFG_ST_MAP_FULL;
    end else begin
      edit_code = OFG_ST_NOT_MAPPED;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edit_busy_q       <= 1'b0;
      ist_csr_sts_valid <= 1'b0;
      ist_csr_sts_word  <= 32'd0;
    end else begin
      if (cmd_accept) begin
        edit_busy_q <= 1'b1;
        if (!cmd_edit) begin
          ist_csr_sts_valid <= 1'b1;
          ist_csr_sts_word <= {
            1'b1, 3'b000, cmd_op, csr_cmd_desc[OFG_CMD_TAG_LSB+:8], OFG_ST_BAD_OPCODE, 8'd0
          };
        end
      end else if (s1_effective && s1_edit_q && !move_start) begin
        ist_csr_sts_valid <= 1'b1;
        ist_csr_sts_word <= {
          1'b1,
          3'b000,
          edit_op_q,
          edit_tag_q,
          edit_code,
          6'd0,
          edit_move,
          edit_map && edit_ok && edit_way
        };
      end else if (move_refused) begin
        ist_csr_sts_valid <= 1'b1;
        ist_csr_sts_word  <= {1'b1, 3'b000, edit_op_q, edit_tag_q, OFG_ST_MAP_FULL, 8'd0};
      end else if (ist_csr_sts_valid && csr_ist_sts_ready) begin
        ist_csr_sts_valid <= 1'b0;
        edit_busy_q       <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Contexts with work in flight
  // ==========================================================================
  reg [OFG_CTX-1:0] present;

  always @(*) begin
    present = land_present | queued;
    if (s1_valid_q && !s1_edit_q) begin
      present[s1_ctx_q] = 1'b1;
    end
    if (s2_valid_q && !s2_edit_q) begin
      present[s2_ctx_q] = 1'b1;
    end
    if (s3_valid_q && !s3_edit_q) begin
      present[s3_ctx_q] = 1'b1;
    end
    if (s4_valid_q && !s4_edit_q) begin
      present[s4_ctx_q] = 1'b1;
    end
  end

  // ==========================================================================
  // Records, pass requests and done
  // ==========================================================================
  ofg_ist_record #(
      .REQ_W(REQ_W)
  ) u_record (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .walking                (walking_q),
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
      .ready                  (ready_q),
      .req_count              (req_count_q),
      .has_req                (has_req),
      .queue_empty            (queue_empty),
      .head_ctx               (head_ctx),
      .head_is_key            (head_is_key),
      .head_key               (head_key),
      .head_lookup            (head_lookup),
      .head_beat              (head_beat),
      .head_update            (head_update),
      .head_more              (head_more),
      .issue_req              (issue_req),
      .s1_ctx                 (s1_ctx_q),
      .s1_mapped              (s1_record_mapped),
      .s1_slot                (s1_record_slot),
      .s1_bank                (s1_bank),
      .s1_dfeat               (s1_dfeat),
      .s1_has_price           (s1_has_price),
      .s1_has_size            (s1_has_size),
      .s1_price               (s1_price),
      .s1_size                (s1_size),
      .s1_time                (s1_time),
      .lookup_valid           (s1_effective && !s1_edit_q && s1_is_key_q),
      .lookup_mapped          (s1_mapped),
      .lookup_slot            (s1_slot),
      .s2_ctx                 (s2_ctx_q),
      .s2_dmask               (s2_dmask),
      .s2_dfeat               (s2_dfeat),
      .result_valid           (s3_valid_q && !s3_edit_q && s3_is_key_q),
      .result_ctx             (s3_ctx_q),
      .result_enable          (state_enable),
      .result_group           (state_group),
      .land_valid             (land_valid),
      .land_ctx               (land_ctx),
      .queued                 (queued),
      .present                (present),
      .edit_slot              (edit_slot_q),
      .slot_busy              (slot_busy),
      .ist_fsb_map_valid      (ist_fsb_map_valid),
      .ist_fsb_map_ctx        (ist_fsb_map_ctx),
      .ist_fsb_map_slot       (ist_fsb_map_slot),
      .ist_fsb_map_mapped     (ist_fsb_map_mapped),
      .ist_fsb_map_enable     (ist_fsb_map_enable),
      .ist_fsb_map_rgroup     (ist_fsb_map_rgroup),
      .ist_fsb_done_valid     (ist_fsb_done_valid),
      .ist_fsb_done_ctx       (ist_fsb_done_ctx),
      .ist_fsb_done_count     (ist_fsb_done_count)
  );

endmodule
