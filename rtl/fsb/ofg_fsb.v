// ============================================================================
// ofg_fsb.v
// Feature scoreboard and group landing
// ============================================================================

module ofg_fsb (
    clk,
    rst_n,
    msg_fsb_alloc_valid,
    fsb_msg_alloc_ready,
    fsb_msg_alloc_ctx,
    msg_fsb_alloc_bank,
    msg_fsb_alloc_epoch,
    msg_fsb_alloc_seq,
    msg_fsb_alloc_frame,
    msg_fsb_alloc_stamp,
    msg_fsb_alloc_flags,
    msg_fsb_ann_open,
    fsb_msg_ann_ready,
    msg_fsb_ann_ctx,
    msg_fsb_ann_now,
    msg_fsb_ann_wait,
    msg_fsb_ann_lane,
    msg_fsb_ann_rx,
    rx_msg_bytes,
    msg_fsb_ann_feat,
    msg_fsb_land_valid,
    msg_fsb_land_ctx,
    msg_fsb_land_mask,
    msg_fsb_end_valid,
    msg_fsb_end_ctx,
    msg_fsb_end_count,
    msg_fsb_end_flags,
    msg_fsb_eof_valid,
    fsb_msg_eof_ready,
    msg_fsb_eof_frame,
    msg_fsb_eof_ok,
    ist_fsb_ann_valid,
    fsb_ist_ann_ready,
    ist_fsb_ann_ctx,
    ist_fsb_ann_mask,
    ist_fsb_ann_feat,
    ist_fsb_land_valid,
    ist_fsb_land_ctx,
    ist_fsb_land_mask,
    ist_fsb_map_valid,
    ist_fsb_map_ctx,
    ist_fsb_map_slot,
    ist_fsb_map_mapped,
    ist_fsb_map_enable,
    ist_fsb_map_rgroup,
    ist_fsb_done_valid,
    ist_fsb_done_ctx,
    ist_fsb_done_count,
    mdl_fsb_cny_alloc_valid,
    fsb_mdl_cny_alloc_ready,
    fsb_mdl_cny_alloc_ctx,
    mdl_fsb_cny_alloc_bank,
    mdl_fsb_cny_alloc_epoch,
    mdl_fsb_cny_alloc_seq,
    mdl_fsb_cny_ann_valid,
    fsb_mdl_cny_ann_taken,
    mdl_fsb_cny_ann_ctx,
    mdl_fsb_cny_ann_mask,
    mdl_fsb_cny_ann_feat,
    mdl_fsb_cny_land_valid,
    mdl_fsb_cny_land_ctx,
    mdl_fsb_cny_land_mask,
    mdl_fsb_cny_end_valid,
    mdl_fsb_cny_end_ctx,
    mdl_fsb_cny_end_count,
    mdl_fsb_cny_end_flags,
    fsb_mdl_cny_done_valid,
    fsb_mdl_cny_done_score,
    fsb_mdl_cny_done_abort,
    fsb_cmp_push_valid,
    fsb_cmp_push_ctx,
    fsb_cmp_push_bank,
    fsb_cmp_push_cny,
    fsb_cmp_push_start,
    fsb_cmp_push_len,
    cmp_fsb_ready,
    fsb_ctx_alloc_valid,
    fsb_ctx_alloc_ctx,
    fsb_ctx_alloc_bank,
    fsb_ctx_alloc_live,
    cmp_fsb_busy,
    acc_fsb_busy,
    acc_fsb_dec_valid,
    acc_fsb_dec_ctx,
    acc_fsb_dec_decision,
    acc_fsb_dec_early,
    acc_fsb_dec_score,
    acc_fsb_score_valid,
    acc_fsb_score_ctx,
    acc_fsb_score,
    fsb_acc_abort_valid,
    fsb_acc_abort_ctx,
    fsb_trg_valid,
    fsb_trg_kind,
    fsb_trg_decision,
    fsb_trg_early,
    fsb_trg_score,
    fsb_trg_seq,
    fsb_trg_slot,
    fsb_trg_rgroup,
    fsb_trg_mapped,
    fsb_trg_enable,
    fsb_trg_flags,
    fsb_trg_epoch,
    fsb_trg_stamp,
    fsb_trg_frame,
    fsb_trg_ok,
    fsb_log_valid,
    fsb_log_seq,
    fsb_log_slot,
    fsb_log_score,
    fsb_log_decision,
    fsb_log_flags,
    fsb_log_epoch,
    fsb_log_cycle,
    fsb_mdl_release_valid,
    fsb_mdl_release_bank,
    mdl_pw_valid,
    mdl_pw_table,
    mdl_pw_bank,
    mdl_pw_addr,
    mdl_pw_data,
    fsb_pw_ready
);

  `include "ofg_params.vh"
  `include "ofg_image.vh"

  parameter integer GROUPS = OFG_GROUPS;
  parameter integer CTX = OFG_CTX;
  parameter integer CTX_W = OFG_CTX_W;
  parameter integer EOF_DEPTH = 4;

  localparam integer PORTS = OFG_LAND_PORTS;
  localparam integer SLOTS = OFG_MSG_LAND;
  localparam integer IST_SLOTS = OFG_IST_LAND;
  localparam integer READS = SLOTS + IST_SLOTS;
  localparam integer ID_W = OFG_FEAT_ID_W;
  localparam integer ADDR_W = 1 + ID_W;
  localparam integer START_W = OFG_REC_IDX_W;
  localparam integer LEN_W = OFG_RUN_LEN_W;
  localparam integer ENTRY_W = GROUPS * OFG_DIR_W;
  localparam integer PUSH_RUNS = PORTS * SLOTS * GROUPS;
  localparam integer COUNT_W = 4;
  localparam integer IST_COUNT_W = 3;
  localparam integer CNY_COUNT_W = OFG_FEAT_ID_W + 1;
  localparam integer DEC_W = 2;
  localparam integer PW_KEY_W = OFG_PW_TABLE_W + 1 + OFG_PW_ADDR_W;

  input wire clk;
  input wire rst_n;

  // message allocation
  input wire msg_fsb_alloc_valid;
  output wire fsb_msg_alloc_ready;
  output wire [CTX_W-1:0] fsb_msg_alloc_ctx;
  input wire msg_fsb_alloc_bank;
  input wire [OFG_EPOCH_W-1:0] msg_fsb_alloc_epoch;
  input wire [OFG_SEQ_W-1:0] msg_fsb_alloc_seq;
  input wire [OFG_FRAME_W-1:0] msg_fsb_alloc_frame;
  input wire [OFG_STAMP_W-1:0] msg_fsb_alloc_stamp;
  input wire [OFG_FLAGS_W-1:0] msg_fsb_alloc_flags;

  // message landing, port 0
  input wire msg_fsb_ann_open;
  output wire fsb_msg_ann_ready;
  input wire [CTX_W-1:0] msg_fsb_ann_ctx;
  input wire [SLOTS-1:0] msg_fsb_ann_now;
  input wire [SLOTS-1:0] msg_fsb_ann_wait;
  input wire [3*SLOTS-1:0] msg_fsb_ann_lane;
  input wire msg_fsb_ann_rx;
  input wire [3:0] rx_msg_bytes;
  input wire [SLOTS*ID_W-1:0] msg_fsb_ann_feat;
  input wire msg_fsb_land_valid;
  input wire [CTX_W-1:0] msg_fsb_land_ctx;
  input wire [SLOTS-1:0] msg_fsb_land_mask;

  // message end and frame end
  input wire msg_fsb_end_valid;
  input wire [CTX_W-1:0] msg_fsb_end_ctx;
  input wire [OFG_TPL_COUNT_W-1:0] msg_fsb_end_count;
  input wire [OFG_FLAGS_W-1:0] msg_fsb_end_flags;
  input wire msg_fsb_eof_valid;
  output wire fsb_msg_eof_ready;
  input wire [OFG_FRAME_W-1:0] msg_fsb_eof_frame;
  input wire msg_fsb_eof_ok;

  // derived landing, port 1, map result and done
  input wire ist_fsb_ann_valid;
  output wire fsb_ist_ann_ready;
  input wire [CTX_W-1:0] ist_fsb_ann_ctx;
  input wire [IST_SLOTS-1:0] ist_fsb_ann_mask;
  input wire [IST_SLOTS*ID_W-1:0] ist_fsb_ann_feat;
  input wire ist_fsb_land_valid;
  input wire [CTX_W-1:0] ist_fsb_land_ctx;
  input wire [IST_SLOTS-1:0] ist_fsb_land_mask;
  input wire ist_fsb_map_valid;
  input wire [CTX_W-1:0] ist_fsb_map_ctx;
  input wire [OFG_SLOT_W-1:0] ist_fsb_map_slot;
  input wire ist_fsb_map_mapped;
  input wire ist_fsb_map_enable;
  input wire [OFG_RGRP_W-1:0] ist_fsb_map_rgroup;
  input wire ist_fsb_done_valid;
  input wire [CTX_W-1:0] ist_fsb_done_ctx;
  input wire [IST_COUNT_W-1:0] ist_fsb_done_count;

  // canary vectors, sharing port 0
  input wire mdl_fsb_cny_alloc_valid;
  output wire fsb_mdl_cny_alloc_ready;
  output wire [CTX_W-1:0] fsb_mdl_cny_alloc_ctx;
  input wire mdl_fsb_cny_alloc_bank;
  input wire [OFG_EPOCH_W-1:0] mdl_fsb_cny_alloc_epoch;
  input wire [OFG_SEQ_W-1:0] mdl_fsb_cny_alloc_seq;
  input wire mdl_fsb_cny_ann_valid;
  output wire fsb_mdl_cny_ann_taken;
  input wire [CTX_W-1:0] mdl_fsb_cny_ann_ctx;
  input wire [SLOTS-1:0] mdl_fsb_cny_ann_mask;
  input wire [SLOTS*ID_W-1:0] mdl_fsb_cny_ann_feat;
  input wire mdl_fsb_cny_land_valid;
  input wire [CTX_W-1:0] mdl_fsb_cny_land_ctx;
  input wire [SLOTS-1:0] mdl_fsb_cny_land_mask;
  input wire mdl_fsb_cny_end_valid;
  input wire [CTX_W-1:0] mdl_fsb_cny_end_ctx;
  input wire [CNY_COUNT_W-1:0] mdl_fsb_cny_end_count;
  input wire [OFG_FLAGS_W-1:0] mdl_fsb_cny_end_flags;
  output wire fsb_mdl_cny_done_valid;
  output wire [OFG_SCORE_W-1:0] fsb_mdl_cny_done_score;
  output wire fsb_mdl_cny_done_abort;

  // group landing queues
  output wire [PORTS-1:0] fsb_cmp_push_valid;
  output wire [PORTS*CTX_W-1:0] fsb_cmp_push_ctx;
  output wire [PORTS-1:0] fsb_cmp_push_bank;
  output wire fsb_cmp_push_cny;
  output wire [PUSH_RUNS*START_W-1:0] fsb_cmp_push_start;
  output wire [PUSH_RUNS*LEN_W-1:0] fsb_cmp_push_len;
  input wire cmp_fsb_ready;

  // context allocation and drain state
  output wire fsb_ctx_alloc_valid;
  output wire [CTX_W-1:0] fsb_ctx_alloc_ctx;
  output wire fsb_ctx_alloc_bank;
  output wire fsb_ctx_alloc_live;
  input wire [CTX-1:0] cmp_fsb_busy;
  input wire [CTX-1:0] acc_fsb_busy;

  // decisions and scores
  input wire acc_fsb_dec_valid;
  input wire [CTX_W-1:0] acc_fsb_dec_ctx;
  input wire [DEC_W-1:0] acc_fsb_dec_decision;
  input wire acc_fsb_dec_early;
  input wire [OFG_SCORE_W-1:0] acc_fsb_dec_score;
  input wire acc_fsb_score_valid;
  input wire [CTX_W-1:0] acc_fsb_score_ctx;
  input wire [OFG_SCORE_W-1:0] acc_fsb_score;
  output wire fsb_acc_abort_valid;
  output wire [CTX_W-1:0] fsb_acc_abort_ctx;

  // decision stream
  output wire fsb_trg_valid;
  output wire fsb_trg_kind;
  output wire [DEC_W-1:0] fsb_trg_decision;
  output wire fsb_trg_early;
  output wire [OFG_SCORE_W-1:0] fsb_trg_score;
  output wire [OFG_SEQ_W-1:0] fsb_trg_seq;
  output wire [OFG_SLOT_W-1:0] fsb_trg_slot;
  output wire [OFG_RGRP_W-1:0] fsb_trg_rgroup;
  output wire fsb_trg_mapped;
  output wire fsb_trg_enable;
  output wire [OFG_FLAGS_W-1:0] fsb_trg_flags;
  output wire [OFG_EPOCH_W-1:0] fsb_trg_epoch;
  output wire [OFG_STAMP_W-1:0] fsb_trg_stamp;
  output wire [OFG_FRAME_W-1:0] fsb_trg_frame;
  output wire fsb_trg_ok;

  // retire stream and bank release
  output wire fsb_log_valid;
  output wire [OFG_SEQ_W-1:0] fsb_log_seq;
  output wire [OFG_SLOT_W-1:0] fsb_log_slot;
  output wire [OFG_SCORE_W-1:0] fsb_log_score;
  output wire [DEC_W-1:0] fsb_log_decision;
  output wire [OFG_FLAGS_W-1:0] fsb_log_flags;
  output wire [OFG_EPOCH_W-1:0] fsb_log_epoch;
  output wire [OFG_CYCLE_W-1:0] fsb_log_cycle;
  output wire fsb_mdl_release_valid;
  output wire fsb_mdl_release_bank;

  // profile writes
  input wire mdl_pw_valid;
  input wire [OFG_PW_TABLE_W-1:0] mdl_pw_table;
  input wire mdl_pw_bank;
  input wire [OFG_PW_ADDR_W-1:0] mdl_pw_addr;
  input wire [OFG_PW_DATA_W-1:0] mdl_pw_data;
  output wire fsb_pw_ready;

  // ==========================================================================
  // Announce inputs
  // ==========================================================================
  // The byte count of the word that rx hands msg in the same cycle completes
  // the msg announce, and a waiting slot lands when that count exceeds its
  // lane. msg_fsb_ann_rx arrives too late in its cycle for the take, so each
  // take is registered for both of its values and the registered
  // msg_fsb_ann_rx selects between them in the announce stage. Bit 1 of a
  // take holds the value for msg taking an rx data item.
  reg                      run_q;
  reg     [           1:0] msg_take_q;
  reg     [           1:0] cny_take_q;
  reg                      cny_taken_q;
  reg     [     SLOTS-1:0] ann_now_q;
  reg     [     SLOTS-1:0] ann_hit_q;
  reg                      ann_rx_q;
  reg     [     CTX_W-1:0] ann_ctx_q;
  reg     [SLOTS*ID_W-1:0] ann_feat_q;
  reg     [     CTX_W-1:0] cny_ctx_q;
  reg     [     SLOTS-1:0] cny_mask_q;
  reg     [SLOTS*ID_W-1:0] cny_feat_q;
  reg     [     SLOTS-1:0] ann_hit;
  integer                  m;

  always @(*) begin
    for (m = 0; m < SLOTS; m = m + 1) begin
      ann_hit[m] = msg_fsb_ann_wait[m] && ({1'b0, msg_fsb_ann_lane[3*m+:3]} < rx_msg_bytes);
    end
  end

  // An announce is taken only while cmp guarantees room for the pushes two
  // cycles later. The canary announces only in a cycle that msg leaves free.
  wire land_open = run_q & cmp_fsb_ready;
  wire ann_now_any = msg_fsb_ann_open & (|msg_fsb_ann_now);
  wire ann_rx_any = msg_fsb_ann_open & (|(msg_fsb_ann_now | ann_hit));
  wire cny_open = land_open & mdl_fsb_cny_ann_valid;
  wire [1:0] msg_take = {land_open & ann_rx_any, land_open & ann_now_any};
  wire [1:0] cny_take = {cny_open & ~ann_rx_any, cny_open & ~ann_now_any};

  assign fsb_msg_ann_ready = land_open;
  assign fsb_ist_ann_ready = land_open;
  assign fsb_pw_ready      = run_q;

  // The canary take report to mdl has a register of its own behind a select
  // by msg_fsb_ann_rx, because the announce stage select has a large fanout
  // and the report must leave a register.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q       <= 1'b0;
      msg_take_q  <= 2'b00;
      cny_take_q  <= 2'b00;
      cny_taken_q <= 1'b0;
      ann_now_q   <= {SLOTS{1'b0}};
      ann_hit_q   <= {SLOTS{1'b0}};
      ann_rx_q    <= 1'b0;
      ann_ctx_q   <= {CTX_W{1'b0}};
      cny_ctx_q   <= {CTX_W{1'b0}};
      cny_mask_q  <= {SLOTS{1'b0}};
    end else begin
      run_q       <= 1'b1;
      msg_take_q  <= msg_take;
      cny_take_q  <= cny_take;
      cny_taken_q <= cny_take[msg_fsb_ann_rx];
      ann_now_q   <= msg_fsb_ann_now;
      ann_hit_q   <= ann_hit;
      ann_rx_q    <= msg_fsb_ann_rx;
      ann_ctx_q   <= msg_fsb_ann_ctx;
      cny_ctx_q   <= mdl_fsb_cny_ann_ctx;
      cny_mask_q  <= mdl_fsb_cny_ann_mask;
    end
  end

  always @(posedge clk) begin
    ann_feat_q <= msg_fsb_ann_feat;
    cny_feat_q <= mdl_fsb_cny_ann_feat;
  end

  assign fsb_mdl_cny_ann_taken = cny_taken_q;

  // ==========================================================================
  // Announce stage
  // ==========================================================================
  wire msg_take_s1 = msg_take_q[ann_rx_q];
  wire cny_take_s1 = cny_take_q[ann_rx_q];
  wire [SLOTS-1:0] msg_mask_s1 = ann_now_q | (ann_hit_q & {SLOTS{ann_rx_q}});

  wire main_valid_s1 = msg_take_s1 | cny_take_s1;
  wire main_cny_s1 = cny_take_s1;
  wire [CTX_W-1:0] main_ctx_s1 = cny_take_s1 ? cny_ctx_q : ann_ctx_q;
  wire [SLOTS-1:0] main_mask_s1 = msg_take_s1 ? msg_mask_s1 :
                                  (cny_take_s1 ? cny_mask_q : {SLOTS{1'b0}});
  wire [SLOTS*ID_W-1:0] main_feat_s1 = cny_take_s1 ? cny_feat_q : ann_feat_q;

  wire ist_take = ist_fsb_ann_valid & fsb_ist_ann_ready;

  reg ist_valid_s1;
  reg [CTX_W-1:0] ist_ctx_s1;
  reg [IST_SLOTS-1:0] ist_mask_s1;
  reg [IST_SLOTS*ID_W-1:0] ist_feat_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ist_valid_s1 <= 1'b0;
      ist_ctx_s1   <= {CTX_W{1'b0}};
      ist_mask_s1  <= {IST_SLOTS{1'b0}};
    end else begin
      ist_valid_s1 <= ist_take;
      ist_ctx_s1   <= ist_fsb_ann_ctx;
      ist_mask_s1  <= ist_take ? ist_fsb_ann_mask : {IST_SLOTS{1'b0}};
    end
  end

  always @(posedge clk) begin
    ist_feat_s1 <= ist_fsb_ann_feat;
  end

  // ==========================================================================
  // Profile writes
  // ==========================================================================
  // The bus is registered before any use, and only directory beats are
  // written here. The loader holds a
  // beat until every unit of its table is ready, so the same beat can be
  // copied in several cycles. The key of the last beat copied is kept until
  // the bus shows no beat, and a copy with that key is not written again.
  reg pw_valid_q;
  reg [OFG_PW_TABLE_W-1:0] pw_table_q;
  reg pw_bank_q;
  reg [OFG_PW_ADDR_W-1:0] pw_addr_q;
  reg [OFG_PW_DATA_W-1:0] pw_data_q;
  reg pw_offered_q;
  reg pw_last_valid_q;
  reg [PW_KEY_W-1:0] pw_last_key_q;

  wire [PW_KEY_W-1:0] pw_key = {pw_table_q, pw_bank_q, pw_addr_q};
  wire pw_repeat = pw_last_valid_q && (pw_key == pw_last_key_q);
  wire pw_directory = pw_valid_q && !pw_repeat && (pw_table_q == OFG_TBL_DIRECTORY);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pw_valid_q      <= 1'b0;
      pw_offered_q    <= 1'b0;
      pw_last_valid_q <= 1'b0;
      pw_last_key_q   <= {PW_KEY_W{1'b0}};
    end else begin
      pw_valid_q   <= mdl_pw_valid && run_q;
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
    if (mdl_pw_valid && run_q) begin
      pw_table_q <= mdl_pw_table;
      pw_bank_q  <= mdl_pw_bank;
      pw_addr_q  <= mdl_pw_addr;
      pw_data_q  <= mdl_pw_data;
    end
  end

  // ==========================================================================
  // Directory read
  // ==========================================================================
  // The read is issued from registers in the cycle after the announce, so
  // the memories see no enable or address from the handshake, and the data
  // leaves the macros in the landing cycle.
  wire [CTX-1:0] ctx_bank;
  wire main_bank_s1 = ctx_bank[main_ctx_s1];
  wire ist_bank_s1 = ctx_bank[ist_ctx_s1];

  reg [READS*ADDR_W-1:0] dir_addr_s1;
  integer i;

  always @(*) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      dir_addr_s1[i*ADDR_W+:ADDR_W] = {main_bank_s1, main_feat_s1[i*ID_W+:ID_W]};
    end
    for (i = 0; i < IST_SLOTS; i = i + 1) begin
      dir_addr_s1[(SLOTS+i)*ADDR_W+:ADDR_W] = {ist_bank_s1, ist_feat_s1[i*ID_W+:ID_W]};
    end
  end

  wire [READS*ENTRY_W-1:0] dir_data_s2;

  ofg_fsb_dir #(
      .GROUPS(GROUPS),
      .READS (READS)
  ) u_dir (
      .clk     (clk),
      .rd_en   ({ist_mask_s1, main_mask_s1}),
      .rd_addr (dir_addr_s1),
      .rd_data (dir_data_s2),
      .pw_write(pw_directory),
      .pw_bank (pw_bank_q),
      .pw_addr (pw_addr_q),
      .pw_data (pw_data_q)
  );

  // ==========================================================================
  // Landing stage
  // ==========================================================================
  reg                 main_valid_s2;
  reg                 main_cny_s2;
  reg [    CTX_W-1:0] main_ctx_s2;
  reg                 main_bank_s2;
  reg [    SLOTS-1:0] main_mask_s2;
  reg                 ist_valid_s2;
  reg [    CTX_W-1:0] ist_ctx_s2;
  reg                 ist_bank_s2;
  reg [IST_SLOTS-1:0] ist_mask_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid_s2 <= 1'b0;
      main_cny_s2   <= 1'b0;
      main_ctx_s2   <= {CTX_W{1'b0}};
      main_bank_s2  <= 1'b0;
      main_mask_s2  <= {SLOTS{1'b0}};
      ist_valid_s2  <= 1'b0;
      ist_ctx_s2    <= {CTX_W{1'b0}};
      ist_bank_s2   <= 1'b0;
      ist_mask_s2   <= {IST_SLOTS{1'b0}};
    end else begin
      main_valid_s2 <= main_valid_s1;
      main_cny_s2   <= main_cny_s1;
      main_ctx_s2   <= main_ctx_s1;
      main_bank_s2  <= main_bank_s1;
      main_mask_s2  <= main_mask_s1;
      ist_valid_s2  <= ist_valid_s1;
      ist_ctx_s2    <= ist_ctx_s1;
      ist_bank_s2   <= ist_bank_s1;
      ist_mask_s2   <= ist_mask_s1;
    end
  end

  // ==========================================================================
  // Pushes to the group queues
  // ==========================================================================
  // The landing values go from their sources straight to cmp, which selects
  // the source of port 0 by fsb_cmp_push_cny.
  wire [READS-1:0] read_mask_s2 = {ist_mask_s2, main_mask_s2};

  assign fsb_cmp_push_valid = {ist_valid_s2, main_valid_s2};
  assign fsb_cmp_push_ctx   = {ist_ctx_s2, main_ctx_s2};
  assign fsb_cmp_push_bank  = {ist_bank_s2, main_bank_s2};
  assign fsb_cmp_push_cny   = main_cny_s2;

  genvar slot;
  genvar group;
  generate
    for (slot = 0; slot < PORTS * SLOTS; slot = slot + 1) begin : g_slot
      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        localparam integer RUN = slot * GROUPS + group;

        if (slot < READS) begin : g_read
          localparam integer BASE = slot * ENTRY_W + group * OFG_DIR_W;

          assign fsb_cmp_push_start[RUN*START_W+:START_W] =
              dir_data_s2[BASE+OFG_DIR_START_LSB+:START_W];
          assign fsb_cmp_push_len[RUN*LEN_W+:LEN_W] =
              dir_data_s2[BASE+OFG_DIR_LEN_LSB+:LEN_W] & {LEN_W{read_mask_s2[slot]}};
        end else begin : g_unused
          assign fsb_cmp_push_start[RUN*START_W+:START_W] = {START_W{1'b0}};
          assign fsb_cmp_push_len[RUN*LEN_W+:LEN_W]       = {LEN_W{1'b0}};
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Landing counts
  // ==========================================================================
  // The scoreboard counts what the source lands, and the checker holds the
  // source to its announce.
  function [COUNT_W-1:0] count_ones;
    input [SLOTS-1:0] bits;
    integer b;
    begin
      count_ones = {COUNT_W{1'b0}};
      for (b = 0; b < SLOTS; b = b + 1) begin
        count_ones = count_ones + {{(COUNT_W - 1) {1'b0}}, bits[b]};
      end
    end
  endfunction

  wire main_land_valid = main_cny_s2 ? mdl_fsb_cny_land_valid : msg_fsb_land_valid;
  wire [CTX_W-1:0] main_land_ctx = main_cny_s2 ? mdl_fsb_cny_land_ctx : msg_fsb_land_ctx;
  wire [SLOTS-1:0] main_land_mask = main_cny_s2 ? mdl_fsb_cny_land_mask : msg_fsb_land_mask;
  wire [SLOTS-1:0] ist_land_bits = {{(SLOTS - IST_SLOTS) {1'b0}}, ist_fsb_land_mask};

  wire [PORTS-1:0] land_valid = {ist_fsb_land_valid, main_land_valid};
  wire [PORTS*CTX_W-1:0] land_ctx = {ist_fsb_land_ctx, main_land_ctx};
  wire [PORTS*COUNT_W-1:0] land_count = {count_ones(ist_land_bits), count_ones(main_land_mask)};

  // ==========================================================================
  // Contexts
  // ==========================================================================
  wire alloc_fire;
  wire [CTX_W-1:0] alloc_ctx;
  wire alloc_canary;
  /* verilator lint_off UNUSEDSIGNAL */
  // the release pulse is read by the bound checker only
  wire retire_fire;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CTX_W-1:0] retire_ctx;
  wire [CTX-1:0] beat_owed;
  wire [CTX-1:0] ctx_mapped_seen;
  wire [CTX-1:0] ctx_decided;
  wire [CTX-1:0] ctx_dec_abort;
  wire [CTX*DEC_W-1:0] ctx_decision;
  wire [CTX*OFG_SCORE_W-1:0] ctx_dec_score;
  wire [CTX*OFG_FLAGS_W-1:0] ctx_flags;
  wire [CTX*OFG_SEQ_W-1:0] ctx_seq;
  wire [CTX*OFG_EPOCH_W-1:0] ctx_epoch;
  wire [CTX*OFG_STAMP_W-1:0] ctx_stamp;
  wire [CTX*OFG_FRAME_W-1:0] ctx_frame;
  wire [CTX*OFG_SLOT_W-1:0] ctx_slot;
  wire [CTX*OFG_RGRP_W-1:0] ctx_rgroup;
  wire [CTX-1:0] ctx_mapped;
  wire [CTX-1:0] ctx_enable;

  ofg_fsb_ctx #(
      .CTX  (CTX),
      .CTX_W(CTX_W)
  ) u_ctx (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .msg_fsb_alloc_valid    (msg_fsb_alloc_valid),
      .fsb_msg_alloc_ready    (fsb_msg_alloc_ready),
      .fsb_msg_alloc_ctx      (fsb_msg_alloc_ctx),
      .msg_fsb_alloc_bank     (msg_fsb_alloc_bank),
      .msg_fsb_alloc_epoch    (msg_fsb_alloc_epoch),
      .msg_fsb_alloc_seq      (msg_fsb_alloc_seq),
      .msg_fsb_alloc_frame    (msg_fsb_alloc_frame),
      .msg_fsb_alloc_stamp    (msg_fsb_alloc_stamp),
      .msg_fsb_alloc_flags    (msg_fsb_alloc_flags),
      .mdl_fsb_cny_alloc_valid(mdl_fsb_cny_alloc_valid),
      .fsb_mdl_cny_alloc_ready(fsb_mdl_cny_alloc_ready),
      .fsb_mdl_cny_alloc_ctx  (fsb_mdl_cny_alloc_ctx),
      .mdl_fsb_cny_alloc_bank (mdl_fsb_cny_alloc_bank),
      .mdl_fsb_cny_alloc_epoch(mdl_fsb_cny_alloc_epoch),
      .mdl_fsb_cny_alloc_seq  (mdl_fsb_cny_alloc_seq),
      .msg_fsb_end_valid      (msg_fsb_end_valid),
      .msg_fsb_end_ctx        (msg_fsb_end_ctx),
      .msg_fsb_end_count      (msg_fsb_end_count),
      .msg_fsb_end_flags      (msg_fsb_end_flags),
      .mdl_fsb_cny_end_valid  (mdl_fsb_cny_end_valid),
      .mdl_fsb_cny_end_ctx    (mdl_fsb_cny_end_ctx),
      .mdl_fsb_cny_end_count  (mdl_fsb_cny_end_count),
      .mdl_fsb_cny_end_flags  (mdl_fsb_cny_end_flags),
      .ist_fsb_map_valid      (ist_fsb_map_valid),
      .ist_fsb_map_ctx        (ist_fsb_map_ctx),
      .ist_fsb_map_slot       (ist_fsb_map_slot),
      .ist_fsb_map_mapped     (ist_fsb_map_mapped),
      .ist_fsb_map_enable     (ist_fsb_map_enable),
      .ist_fsb_map_rgroup     (ist_fsb_map_rgroup),
      .ist_fsb_done_valid     (ist_fsb_done_valid),
      .ist_fsb_done_ctx       (ist_fsb_done_ctx),
      .ist_fsb_done_count     (ist_fsb_done_count),
      .land_valid             (land_valid),
      .land_ctx               (land_ctx),
      .land_count             (land_count),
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
      .beat_owed              (beat_owed),
      .alloc_fire             (alloc_fire),
      .alloc_ctx              (alloc_ctx),
      .alloc_canary           (alloc_canary),
      .retire_fire            (retire_fire),
      .retire_ctx             (retire_ctx),
      .ctx_bank               (ctx_bank),
      .ctx_mapped_seen        (ctx_mapped_seen),
      .ctx_decided            (ctx_decided),
      .ctx_dec_abort          (ctx_dec_abort),
      .ctx_decision           (ctx_decision),
      .ctx_dec_score          (ctx_dec_score),
      .ctx_flags              (ctx_flags),
      .ctx_seq                (ctx_seq),
      .ctx_epoch              (ctx_epoch),
      .ctx_stamp              (ctx_stamp),
      .ctx_frame              (ctx_frame),
      .ctx_slot               (ctx_slot),
      .ctx_rgroup             (ctx_rgroup),
      .ctx_mapped             (ctx_mapped),
      .ctx_enable             (ctx_enable),
      .fsb_ctx_alloc_valid    (fsb_ctx_alloc_valid),
      .fsb_ctx_alloc_ctx      (fsb_ctx_alloc_ctx),
      .fsb_ctx_alloc_bank     (fsb_ctx_alloc_bank),
      .fsb_ctx_alloc_live     (fsb_ctx_alloc_live),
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
      .fsb_mdl_cny_done_valid (fsb_mdl_cny_done_valid),
      .fsb_mdl_cny_done_score (fsb_mdl_cny_done_score),
      .fsb_mdl_cny_done_abort (fsb_mdl_cny_done_abort)
  );

  // ==========================================================================
  // Decision stream
  // ==========================================================================
  ofg_fsb_stream #(
      .CTX      (CTX),
      .CTX_W    (CTX_W),
      .EOF_DEPTH(EOF_DEPTH)
  ) u_stream (
      .clk                 (clk),
      .rst_n               (rst_n),
      .msg_fsb_eof_valid   (msg_fsb_eof_valid),
      .fsb_msg_eof_ready   (fsb_msg_eof_ready),
      .msg_fsb_eof_frame   (msg_fsb_eof_frame),
      .msg_fsb_eof_ok      (msg_fsb_eof_ok),
      .acc_fsb_dec_valid   (acc_fsb_dec_valid),
      .acc_fsb_dec_ctx     (acc_fsb_dec_ctx),
      .acc_fsb_dec_decision(acc_fsb_dec_decision),
      .acc_fsb_dec_early   (acc_fsb_dec_early),
      .acc_fsb_dec_score   (acc_fsb_dec_score),
      .alloc_fire          (alloc_fire),
      .alloc_ctx           (alloc_ctx),
      .alloc_canary        (alloc_canary),
      .retire_ctx          (retire_ctx),
      .ctx_mapped_seen     (ctx_mapped_seen),
      .ctx_decided         (ctx_decided),
      .ctx_dec_abort       (ctx_dec_abort),
      .ctx_decision        (ctx_decision),
      .ctx_dec_score       (ctx_dec_score),
      .ctx_flags           (ctx_flags),
      .ctx_seq             (ctx_seq),
      .ctx_epoch           (ctx_epoch),
      .ctx_stamp           (ctx_stamp),
      .ctx_frame           (ctx_frame),
      .ctx_slot            (ctx_slot),
      .ctx_rgroup          (ctx_rgroup),
      .ctx_mapped          (ctx_mapped),
      .ctx_enable          (ctx_enable),
      .beat_owed           (beat_owed),
      .fsb_trg_valid       (fsb_trg_valid),
      .fsb_trg_kind        (fsb_trg_kind),
      .fsb_trg_decision    (fsb_trg_decision),
      .fsb_trg_early       (fsb_trg_early),
      .fsb_trg_score       (fsb_trg_score),
      .fsb_trg_seq         (fsb_trg_seq),
      .fsb_trg_slot        (fsb_trg_slot),
      .fsb_trg_rgroup      (fsb_trg_rgroup),
      .fsb_trg_mapped      (fsb_trg_mapped),
      .fsb_trg_enable      (fsb_trg_enable),
      .fsb_trg_flags       (fsb_trg_flags),
      .fsb_trg_epoch       (fsb_trg_epoch),
      .fsb_trg_stamp       (fsb_trg_stamp),
      .fsb_trg_frame       (fsb_trg_frame),
      .fsb_trg_ok          (fsb_trg_ok)
  );

endmodule
