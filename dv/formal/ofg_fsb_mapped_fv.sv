// ============================================================================
// ofg_fsb_mapped_fv.sv
// Mapped flag at allocation against mutant M37
// ============================================================================

module ofg_fsb_mapped_fv (
    clk,
    rst_n,
    msg_fsb_alloc_valid,
    msg_fsb_alloc_bank,
    msg_fsb_alloc_epoch,
    msg_fsb_alloc_seq,
    msg_fsb_alloc_frame,
    msg_fsb_alloc_stamp,
    msg_fsb_alloc_flags,
    mdl_fsb_cny_alloc_valid,
    mdl_fsb_cny_alloc_bank,
    mdl_fsb_cny_alloc_epoch,
    mdl_fsb_cny_alloc_seq,
    msg_fsb_end_valid,
    msg_fsb_end_ctx,
    msg_fsb_end_count,
    msg_fsb_end_flags,
    mdl_fsb_cny_end_valid,
    mdl_fsb_cny_end_ctx,
    mdl_fsb_cny_end_count,
    mdl_fsb_cny_end_flags,
    ist_fsb_map_valid,
    ist_fsb_map_ctx,
    ist_fsb_map_slot,
    ist_fsb_map_mapped,
    ist_fsb_map_enable,
    ist_fsb_map_rgroup,
    ist_fsb_done_valid,
    ist_fsb_done_ctx,
    ist_fsb_done_count,
    land_valid,
    land_ctx,
    land_count,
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
    msg_fsb_eof_valid,
    msg_fsb_eof_frame,
    msg_fsb_eof_ok
);

  `include "ofg_params.vh"

  localparam integer CTX = 4;
  localparam integer CTX_W = 2;
  localparam integer IST_COUNT_W = 3;
  localparam integer CNY_COUNT_W = OFG_FEAT_ID_W + 1;
  localparam integer LAND0_COUNT_W = 4;
  localparam integer DEC_W = 2;

  input wire clk;
  input wire rst_n;
  input wire msg_fsb_alloc_valid;
  input wire msg_fsb_alloc_bank;
  input wire [OFG_EPOCH_W-1:0] msg_fsb_alloc_epoch;
  input wire [OFG_SEQ_W-1:0] msg_fsb_alloc_seq;
  input wire [OFG_FRAME_W-1:0] msg_fsb_alloc_frame;
  input wire [OFG_STAMP_W-1:0] msg_fsb_alloc_stamp;
  input wire [OFG_FLAGS_W-1:0] msg_fsb_alloc_flags;
  input wire mdl_fsb_cny_alloc_valid;
  input wire mdl_fsb_cny_alloc_bank;
  input wire [OFG_EPOCH_W-1:0] mdl_fsb_cny_alloc_epoch;
  input wire [OFG_SEQ_W-1:0] mdl_fsb_cny_alloc_seq;
  input wire msg_fsb_end_valid;
  input wire [CTX_W-1:0] msg_fsb_end_ctx;
  input wire [OFG_TPL_COUNT_W-1:0] msg_fsb_end_count;
  input wire [OFG_FLAGS_W-1:0] msg_fsb_end_flags;
  input wire mdl_fsb_cny_end_valid;
  input wire [CTX_W-1:0] mdl_fsb_cny_end_ctx;
  input wire [CNY_COUNT_W-1:0] mdl_fsb_cny_end_count;
  input wire [OFG_FLAGS_W-1:0] mdl_fsb_cny_end_flags;
  input wire ist_fsb_map_valid;
  input wire [CTX_W-1:0] ist_fsb_map_ctx;
  input wire [OFG_SLOT_W-1:0] ist_fsb_map_slot;
  input wire ist_fsb_map_mapped;
  input wire ist_fsb_map_enable;
  input wire [OFG_RGRP_W-1:0] ist_fsb_map_rgroup;
  input wire ist_fsb_done_valid;
  input wire [CTX_W-1:0] ist_fsb_done_ctx;
  input wire [IST_COUNT_W-1:0] ist_fsb_done_count;
  input wire [OFG_LAND_PORTS-1:0] land_valid;
  input wire [OFG_LAND_PORTS*CTX_W-1:0] land_ctx;
  input wire [OFG_LAND_PORTS*LAND0_COUNT_W-1:0] land_count;
  input wire [CTX-1:0] cmp_fsb_busy;
  input wire [CTX-1:0] acc_fsb_busy;
  input wire acc_fsb_dec_valid;
  input wire [CTX_W-1:0] acc_fsb_dec_ctx;
  input wire [DEC_W-1:0] acc_fsb_dec_decision;
  input wire acc_fsb_dec_early;
  input wire [OFG_SCORE_W-1:0] acc_fsb_dec_score;
  input wire acc_fsb_score_valid;
  input wire [CTX_W-1:0] acc_fsb_score_ctx;
  input wire [OFG_SCORE_W-1:0] acc_fsb_score;
  input wire msg_fsb_eof_valid;
  input wire [OFG_FRAME_W-1:0] msg_fsb_eof_frame;
  input wire msg_fsb_eof_ok;

  // ==========================================================================
  // Design
  // ==========================================================================
  wire fsb_msg_alloc_ready_gold;
  wire [CTX_W-1:0] fsb_msg_alloc_ctx_gold;
  wire fsb_mdl_cny_alloc_ready_gold;
  wire [CTX_W-1:0] fsb_mdl_cny_alloc_ctx_gold;
  wire fsb_acc_abort_valid_gold;
  wire [CTX_W-1:0] fsb_acc_abort_ctx_gold;
  wire alloc_fire_gold;
  wire [CTX_W-1:0] alloc_ctx_gold;
  wire alloc_canary_gold;
  wire retire_fire_gold;
  wire [CTX_W-1:0] retire_ctx_gold;
  wire [CTX-1:0] ctx_bank_gold;
  wire [CTX-1:0] ctx_mapped_seen_gold;
  wire [CTX-1:0] ctx_decided_gold;
  wire [CTX-1:0] ctx_dec_abort_gold;
  wire [CTX*DEC_W-1:0] ctx_decision_gold;
  wire [CTX*OFG_SCORE_W-1:0] ctx_dec_score_gold;
  wire [CTX*OFG_FLAGS_W-1:0] ctx_flags_gold;
  wire [CTX*OFG_SEQ_W-1:0] ctx_seq_gold;
  wire [CTX*OFG_EPOCH_W-1:0] ctx_epoch_gold;
  wire [CTX*OFG_STAMP_W-1:0] ctx_stamp_gold;
  wire [CTX*OFG_FRAME_W-1:0] ctx_frame_gold;
  wire [CTX*OFG_SLOT_W-1:0] ctx_slot_gold;
  wire [CTX*OFG_RGRP_W-1:0] ctx_rgroup_gold;
  wire [CTX-1:0] ctx_mapped_gold;
  wire [CTX-1:0] ctx_enable_gold;
  wire fsb_ctx_alloc_valid_gold;
  wire [CTX_W-1:0] fsb_ctx_alloc_ctx_gold;
  wire fsb_ctx_alloc_bank_gold;
  wire fsb_ctx_alloc_live_gold;
  wire fsb_log_valid_gold;
  wire [OFG_SEQ_W-1:0] fsb_log_seq_gold;
  wire [OFG_SLOT_W-1:0] fsb_log_slot_gold;
  wire [OFG_SCORE_W-1:0] fsb_log_score_gold;
  wire [DEC_W-1:0] fsb_log_decision_gold;
  wire [OFG_FLAGS_W-1:0] fsb_log_flags_gold;
  wire [OFG_EPOCH_W-1:0] fsb_log_epoch_gold;
  wire [OFG_CYCLE_W-1:0] fsb_log_cycle_gold;
  wire fsb_mdl_release_valid_gold;
  wire fsb_mdl_release_bank_gold;
  wire fsb_mdl_cny_done_valid_gold;
  wire [OFG_SCORE_W-1:0] fsb_mdl_cny_done_score_gold;
  wire fsb_mdl_cny_done_abort_gold;
  wire fsb_msg_eof_ready_gold;
  wire [CTX-1:0] beat_owed_gold;
  wire fsb_trg_valid_gold;
  wire fsb_trg_kind_gold;
  wire [DEC_W-1:0] fsb_trg_decision_gold;
  wire fsb_trg_early_gold;
  wire [OFG_SCORE_W-1:0] fsb_trg_score_gold;
  wire [OFG_SEQ_W-1:0] fsb_trg_seq_gold;
  wire [OFG_SLOT_W-1:0] fsb_trg_slot_gold;
  wire [OFG_RGRP_W-1:0] fsb_trg_rgroup_gold;
  wire fsb_trg_mapped_gold;
  wire fsb_trg_enable_gold;
  wire [OFG_FLAGS_W-1:0] fsb_trg_flags_gold;
  wire [OFG_EPOCH_W-1:0] fsb_trg_epoch_gold;
  wire [OFG_STAMP_W-1:0] fsb_trg_stamp_gold;
  wire [OFG_FRAME_W-1:0] fsb_trg_frame_gold;
  wire fsb_trg_ok_gold;

  ofg_fsb_ctx #(
      .CTX  (CTX),
      .CTX_W(CTX_W)
  ) u_ctx_gold (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .msg_fsb_alloc_valid    (msg_fsb_alloc_valid),
      .fsb_msg_alloc_ready    (fsb_msg_alloc_ready_gold),
      .fsb_msg_alloc_ctx      (fsb_msg_alloc_ctx_gold),
      .msg_fsb_alloc_bank     (msg_fsb_alloc_bank),
      .msg_fsb_alloc_epoch    (msg_fsb_alloc_epoch),
      .msg_fsb_alloc_seq      (msg_fsb_alloc_seq),
      .msg_fsb_alloc_frame    (msg_fsb_alloc_frame),
      .msg_fsb_alloc_stamp    (msg_fsb_alloc_stamp),
      .msg_fsb_alloc_flags    (msg_fsb_alloc_flags),
      .mdl_fsb_cny_alloc_valid(mdl_fsb_cny_alloc_valid),
      .fsb_mdl_cny_alloc_ready(fsb_mdl_cny_alloc_ready_gold),
      .fsb_mdl_cny_alloc_ctx  (fsb_mdl_cny_alloc_ctx_gold),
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
      .fsb_acc_abort_valid    (fsb_acc_abort_valid_gold),
      .fsb_acc_abort_ctx      (fsb_acc_abort_ctx_gold),
      .beat_owed              (beat_owed_gold),
      .alloc_fire             (alloc_fire_gold),
      .alloc_ctx              (alloc_ctx_gold),
      .alloc_canary           (alloc_canary_gold),
      .retire_fire            (retire_fire_gold),
      .retire_ctx             (retire_ctx_gold),
      .ctx_bank               (ctx_bank_gold),
      .ctx_mapped_seen        (ctx_mapped_seen_gold),
      .ctx_decided            (ctx_decided_gold),
      .ctx_dec_abort          (ctx_dec_abort_gold),
      .ctx_decision           (ctx_decision_gold),
      .ctx_dec_score          (ctx_dec_score_gold),
      .ctx_flags              (ctx_flags_gold),
      .ctx_seq                (ctx_seq_gold),
      .ctx_epoch              (ctx_epoch_gold),
      .ctx_stamp              (ctx_stamp_gold),
      .ctx_frame              (ctx_frame_gold),
      .ctx_slot               (ctx_slot_gold),
      .ctx_rgroup             (ctx_rgroup_gold),
      .ctx_mapped             (ctx_mapped_gold),
      .ctx_enable             (ctx_enable_gold),
      .fsb_ctx_alloc_valid    (fsb_ctx_alloc_valid_gold),
      .fsb_ctx_alloc_ctx      (fsb_ctx_alloc_ctx_gold),
      .fsb_ctx_alloc_bank     (fsb_ctx_alloc_bank_gold),
      .fsb_ctx_alloc_live     (fsb_ctx_alloc_live_gold),
      .fsb_log_valid          (fsb_log_valid_gold),
      .fsb_log_seq            (fsb_log_seq_gold),
      .fsb_log_slot           (fsb_log_slot_gold),
      .fsb_log_score          (fsb_log_score_gold),
      .fsb_log_decision       (fsb_log_decision_gold),
      .fsb_log_flags          (fsb_log_flags_gold),
      .fsb_log_epoch          (fsb_log_epoch_gold),
      .fsb_log_cycle          (fsb_log_cycle_gold),
      .fsb_mdl_release_valid  (fsb_mdl_release_valid_gold),
      .fsb_mdl_release_bank   (fsb_mdl_release_bank_gold),
      .fsb_mdl_cny_done_valid (fsb_mdl_cny_done_valid_gold),
      .fsb_mdl_cny_done_score (fsb_mdl_cny_done_score_gold),
      .fsb_mdl_cny_done_abort (fsb_mdl_cny_done_abort_gold)
  );

  ofg_fsb_stream #(
      .CTX  (CTX),
      .CTX_W(CTX_W)
  ) u_stream_gold (
      .clk                 (clk),
      .rst_n               (rst_n),
      .msg_fsb_eof_valid   (msg_fsb_eof_valid),
      .fsb_msg_eof_ready   (fsb_msg_eof_ready_gold),
      .msg_fsb_eof_frame   (msg_fsb_eof_frame),
      .msg_fsb_eof_ok      (msg_fsb_eof_ok),
      .acc_fsb_dec_valid   (acc_fsb_dec_valid),
      .acc_fsb_dec_ctx     (acc_fsb_dec_ctx),
      .acc_fsb_dec_decision(acc_fsb_dec_decision),
      .acc_fsb_dec_early   (acc_fsb_dec_early),
      .acc_fsb_dec_score   (acc_fsb_dec_score),
      .alloc_fire          (alloc_fire_gold),
      .alloc_ctx           (alloc_ctx_gold),
      .alloc_canary        (alloc_canary_gold),
      .retire_ctx          (retire_ctx_gold),
      .ctx_mapped_seen     (ctx_mapped_seen_gold),
      .ctx_decided         (ctx_decided_gold),
      .ctx_dec_abort       (ctx_dec_abort_gold),
      .ctx_decision        (ctx_decision_gold),
      .ctx_dec_score       (ctx_dec_score_gold),
      .ctx_flags           (ctx_flags_gold),
      .ctx_seq             (ctx_seq_gold),
      .ctx_epoch           (ctx_epoch_gold),
      .ctx_stamp           (ctx_stamp_gold),
      .ctx_frame           (ctx_frame_gold),
      .ctx_slot            (ctx_slot_gold),
      .ctx_rgroup          (ctx_rgroup_gold),
      .ctx_mapped          (ctx_mapped_gold),
      .ctx_enable          (ctx_enable_gold),
      .beat_owed           (beat_owed_gold),
      .fsb_trg_valid       (fsb_trg_valid_gold),
      .fsb_trg_kind        (fsb_trg_kind_gold),
      .fsb_trg_decision    (fsb_trg_decision_gold),
      .fsb_trg_early       (fsb_trg_early_gold),
      .fsb_trg_score       (fsb_trg_score_gold),
      .fsb_trg_seq         (fsb_trg_seq_gold),
      .fsb_trg_slot        (fsb_trg_slot_gold),
      .fsb_trg_rgroup      (fsb_trg_rgroup_gold),
      .fsb_trg_mapped      (fsb_trg_mapped_gold),
      .fsb_trg_enable      (fsb_trg_enable_gold),
      .fsb_trg_flags       (fsb_trg_flags_gold),
      .fsb_trg_epoch       (fsb_trg_epoch_gold),
      .fsb_trg_stamp       (fsb_trg_stamp_gold),
      .fsb_trg_frame       (fsb_trg_frame_gold),
      .fsb_trg_ok          (fsb_trg_ok_gold)
  );

  // ==========================================================================
  // Mutant
  // ==========================================================================
  wire fsb_msg_alloc_ready_gate;
  wire [CTX_W-1:0] fsb_msg_alloc_ctx_gate;
  wire fsb_mdl_cny_alloc_ready_gate;
  wire [CTX_W-1:0] fsb_mdl_cny_alloc_ctx_gate;
  wire fsb_acc_abort_valid_gate;
  wire [CTX_W-1:0] fsb_acc_abort_ctx_gate;
  wire alloc_fire_gate;
  wire [CTX_W-1:0] alloc_ctx_gate;
  wire alloc_canary_gate;
  wire retire_fire_gate;
  wire [CTX_W-1:0] retire_ctx_gate;
  wire [CTX-1:0] ctx_bank_gate;
  wire [CTX-1:0] ctx_mapped_seen_gate;
  wire [CTX-1:0] ctx_decided_gate;
  wire [CTX-1:0] ctx_dec_abort_gate;
  wire [CTX*DEC_W-1:0] ctx_decision_gate;
  wire [CTX*OFG_SCORE_W-1:0] ctx_dec_score_gate;
  wire [CTX*OFG_FLAGS_W-1:0] ctx_flags_gate;
  wire [CTX*OFG_SEQ_W-1:0] ctx_seq_gate;
  wire [CTX*OFG_EPOCH_W-1:0] ctx_epoch_gate;
  wire [CTX*OFG_STAMP_W-1:0] ctx_stamp_gate;
  wire [CTX*OFG_FRAME_W-1:0] ctx_frame_gate;
  wire [CTX*OFG_SLOT_W-1:0] ctx_slot_gate;
  wire [CTX*OFG_RGRP_W-1:0] ctx_rgroup_gate;
  wire [CTX-1:0] ctx_mapped_gate;
  wire [CTX-1:0] ctx_enable_gate;
  wire fsb_ctx_alloc_valid_gate;
  wire [CTX_W-1:0] fsb_ctx_alloc_ctx_gate;
  wire fsb_ctx_alloc_bank_gate;
  wire fsb_ctx_alloc_live_gate;
  wire fsb_log_valid_gate;
  wire [OFG_SEQ_W-1:0] fsb_log_seq_gate;
  wire [OFG_SLOT_W-1:0] fsb_log_slot_gate;
  wire [OFG_SCORE_W-1:0] fsb_log_score_gate;
  wire [DEC_W-1:0] fsb_log_decision_gate;
  wire [OFG_FLAGS_W-1:0] fsb_log_flags_gate;
  wire [OFG_EPOCH_W-1:0] fsb_log_epoch_gate;
  wire [OFG_CYCLE_W-1:0] fsb_log_cycle_gate;
  wire fsb_mdl_release_valid_gate;
  wire fsb_mdl_release_bank_gate;
  wire fsb_mdl_cny_done_valid_gate;
  wire [OFG_SCORE_W-1:0] fsb_mdl_cny_done_score_gate;
  wire fsb_mdl_cny_done_abort_gate;
  wire fsb_msg_eof_ready_gate;
  wire [CTX-1:0] beat_owed_gate;
  wire fsb_trg_valid_gate;
  wire fsb_trg_kind_gate;
  wire [DEC_W-1:0] fsb_trg_decision_gate;
  wire fsb_trg_early_gate;
  wire [OFG_SCORE_W-1:0] fsb_trg_score_gate;
  wire [OFG_SEQ_W-1:0] fsb_trg_seq_gate;
  wire [OFG_SLOT_W-1:0] fsb_trg_slot_gate;
  wire [OFG_RGRP_W-1:0] fsb_trg_rgroup_gate;
  wire fsb_trg_mapped_gate;
  wire fsb_trg_enable_gate;
  wire [OFG_FLAGS_W-1:0] fsb_trg_flags_gate;
  wire [OFG_EPOCH_W-1:0] fsb_trg_epoch_gate;
  wire [OFG_STAMP_W-1:0] fsb_trg_stamp_gate;
  wire [OFG_FRAME_W-1:0] fsb_trg_frame_gate;
  wire fsb_trg_ok_gate;

  ofg_fsb_ctx_m37 #(
      .CTX  (CTX),
      .CTX_W(CTX_W)
  ) u_ctx_gate (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .msg_fsb_alloc_valid    (msg_fsb_alloc_valid),
      .fsb_msg_alloc_ready    (fsb_msg_alloc_ready_gate),
      .fsb_msg_alloc_ctx      (fsb_msg_alloc_ctx_gate),
      .msg_fsb_alloc_bank     (msg_fsb_alloc_bank),
      .msg_fsb_alloc_epoch    (msg_fsb_alloc_epoch),
      .msg_fsb_alloc_seq      (msg_fsb_alloc_seq),
      .msg_fsb_alloc_frame    (msg_fsb_alloc_frame),
      .msg_fsb_alloc_stamp    (msg_fsb_alloc_stamp),
      .msg_fsb_alloc_flags    (msg_fsb_alloc_flags),
      .mdl_fsb_cny_alloc_valid(mdl_fsb_cny_alloc_valid),
      .fsb_mdl_cny_alloc_ready(fsb_mdl_cny_alloc_ready_gate),
      .fsb_mdl_cny_alloc_ctx  (fsb_mdl_cny_alloc_ctx_gate),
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
      .fsb_acc_abort_valid    (fsb_acc_abort_valid_gate),
      .fsb_acc_abort_ctx      (fsb_acc_abort_ctx_gate),
      .beat_owed              (beat_owed_gate),
      .alloc_fire             (alloc_fire_gate),
      .alloc_ctx              (alloc_ctx_gate),
      .alloc_canary           (alloc_canary_gate),
      .retire_fire            (retire_fire_gate),
      .retire_ctx             (retire_ctx_gate),
      .ctx_bank               (ctx_bank_gate),
      .ctx_mapped_seen        (ctx_mapped_seen_gate),
      .ctx_decided            (ctx_decided_gate),
      .ctx_dec_abort          (ctx_dec_abort_gate),
      .ctx_decision           (ctx_decision_gate),
      .ctx_dec_score          (ctx_dec_score_gate),
      .ctx_flags              (ctx_flags_gate),
      .ctx_seq                (ctx_seq_gate),
      .ctx_epoch              (ctx_epoch_gate),
      .ctx_stamp              (ctx_stamp_gate),
      .ctx_frame              (ctx_frame_gate),
      .ctx_slot               (ctx_slot_gate),
      .ctx_rgroup             (ctx_rgroup_gate),
      .ctx_mapped             (ctx_mapped_gate),
      .ctx_enable             (ctx_enable_gate),
      .fsb_ctx_alloc_valid    (fsb_ctx_alloc_valid_gate),
      .fsb_ctx_alloc_ctx      (fsb_ctx_alloc_ctx_gate),
      .fsb_ctx_alloc_bank     (fsb_ctx_alloc_bank_gate),
      .fsb_ctx_alloc_live     (fsb_ctx_alloc_live_gate),
      .fsb_log_valid          (fsb_log_valid_gate),
      .fsb_log_seq            (fsb_log_seq_gate),
      .fsb_log_slot           (fsb_log_slot_gate),
      .fsb_log_score          (fsb_log_score_gate),
      .fsb_log_decision       (fsb_log_decision_gate),
      .fsb_log_flags          (fsb_log_flags_gate),
      .fsb_log_epoch          (fsb_log_epoch_gate),
      .fsb_log_cycle          (fsb_log_cycle_gate),
      .fsb_mdl_release_valid  (fsb_mdl_release_valid_gate),
      .fsb_mdl_release_bank   (fsb_mdl_release_bank_gate),
      .fsb_mdl_cny_done_valid (fsb_mdl_cny_done_valid_gate),
      .fsb_mdl_cny_done_score (fsb_mdl_cny_done_score_gate),
      .fsb_mdl_cny_done_abort (fsb_mdl_cny_done_abort_gate)
  );

  ofg_fsb_stream #(
      .CTX  (CTX),
      .CTX_W(CTX_W)
  ) u_stream_gate (
      .clk                 (clk),
      .rst_n               (rst_n),
      .msg_fsb_eof_valid   (msg_fsb_eof_valid),
      .fsb_msg_eof_ready   (fsb_msg_eof_ready_gate),
      .msg_fsb_eof_frame   (msg_fsb_eof_frame),
      .msg_fsb_eof_ok      (msg_fsb_eof_ok),
      .acc_fsb_dec_valid   (acc_fsb_dec_valid),
      .acc_fsb_dec_ctx     (acc_fsb_dec_ctx),
      .acc_fsb_dec_decision(acc_fsb_dec_decision),
      .acc_fsb_dec_early   (acc_fsb_dec_early),
      .acc_fsb_dec_score   (acc_fsb_dec_score),
      .alloc_fire          (alloc_fire_gate),
      .alloc_ctx           (alloc_ctx_gate),
      .alloc_canary        (alloc_canary_gate),
      .retire_ctx          (retire_ctx_gate),
      .ctx_mapped_seen     (ctx_mapped_seen_gate),
      .ctx_decided         (ctx_decided_gate),
      .ctx_dec_abort       (ctx_dec_abort_gate),
      .ctx_decision        (ctx_decision_gate),
      .ctx_dec_score       (ctx_dec_score_gate),
      .ctx_flags           (ctx_flags_gate),
      .ctx_seq             (ctx_seq_gate),
      .ctx_epoch           (ctx_epoch_gate),
      .ctx_stamp           (ctx_stamp_gate),
      .ctx_frame           (ctx_frame_gate),
      .ctx_slot            (ctx_slot_gate),
      .ctx_rgroup          (ctx_rgroup_gate),
      .ctx_mapped          (ctx_mapped_gate),
      .ctx_enable          (ctx_enable_gate),
      .beat_owed           (beat_owed_gate),
      .fsb_trg_valid       (fsb_trg_valid_gate),
      .fsb_trg_kind        (fsb_trg_kind_gate),
      .fsb_trg_decision    (fsb_trg_decision_gate),
      .fsb_trg_early       (fsb_trg_early_gate),
      .fsb_trg_score       (fsb_trg_score_gate),
      .fsb_trg_seq         (fsb_trg_seq_gate),
      .fsb_trg_slot        (fsb_trg_slot_gate),
      .fsb_trg_rgroup      (fsb_trg_rgroup_gate),
      .fsb_trg_mapped      (fsb_trg_mapped_gate),
      .fsb_trg_enable      (fsb_trg_enable_gate),
      .fsb_trg_flags       (fsb_trg_flags_gate),
      .fsb_trg_epoch       (fsb_trg_epoch_gate),
      .fsb_trg_stamp       (fsb_trg_stamp_gate),
      .fsb_trg_frame       (fsb_trg_frame_gate),
      .fsb_trg_ok          (fsb_trg_ok_gate)
  );

  // ==========================================================================
  // Environment and properties
  // ==========================================================================
  // trg reads the flag only on a buy or sell beat, and log reads the record
  // only with its valid, so the flag and slot are compared there alone.
  wire trg_reads = fsb_trg_valid_gold && fsb_trg_kind_gold == OFG_RET_DECISION &&
      (fsb_trg_decision_gold == OFG_DEC_BUY || fsb_trg_decision_gold == OFG_DEC_SELL);

  reg init_q = 1'b1;

  always @(posedge clk) init_q <= 1'b0;

  always @(*) begin
    assume (rst_n == !init_q);
    if (!init_q) begin
      f_fsb_msg_alloc_ready : assert (fsb_msg_alloc_ready_gold == fsb_msg_alloc_ready_gate);
      f_fsb_msg_alloc_ctx : assert (fsb_msg_alloc_ctx_gold == fsb_msg_alloc_ctx_gate);
      f_fsb_mdl_cny_alloc_ready :
      assert (fsb_mdl_cny_alloc_ready_gold == fsb_mdl_cny_alloc_ready_gate);
      f_fsb_mdl_cny_alloc_ctx : assert (fsb_mdl_cny_alloc_ctx_gold == fsb_mdl_cny_alloc_ctx_gate);
      f_fsb_acc_abort_valid : assert (fsb_acc_abort_valid_gold == fsb_acc_abort_valid_gate);
      f_fsb_acc_abort_ctx : assert (fsb_acc_abort_ctx_gold == fsb_acc_abort_ctx_gate);
      f_alloc_fire : assert (alloc_fire_gold == alloc_fire_gate);
      f_alloc_ctx : assert (alloc_ctx_gold == alloc_ctx_gate);
      f_alloc_canary : assert (alloc_canary_gold == alloc_canary_gate);
      f_retire_fire : assert (retire_fire_gold == retire_fire_gate);
      f_retire_ctx : assert (retire_ctx_gold == retire_ctx_gate);
      f_ctx_bank : assert (ctx_bank_gold == ctx_bank_gate);
      f_ctx_mapped_seen : assert (ctx_mapped_seen_gold == ctx_mapped_seen_gate);
      f_ctx_decided : assert (ctx_decided_gold == ctx_decided_gate);
      f_ctx_dec_abort : assert (ctx_dec_abort_gold == ctx_dec_abort_gate);
      f_ctx_decision : assert (ctx_decision_gold == ctx_decision_gate);
      f_ctx_dec_score : assert (ctx_dec_score_gold == ctx_dec_score_gate);
      f_ctx_flags : assert (ctx_flags_gold == ctx_flags_gate);
      f_ctx_seq : assert (ctx_seq_gold == ctx_seq_gate);
      f_ctx_epoch : assert (ctx_epoch_gold == ctx_epoch_gate);
      f_ctx_stamp : assert (ctx_stamp_gold == ctx_stamp_gate);
      f_ctx_frame : assert (ctx_frame_gold == ctx_frame_gate);
      f_ctx_slot : assert (ctx_slot_gold == ctx_slot_gate);
      f_ctx_rgroup : assert (ctx_rgroup_gold == ctx_rgroup_gate);
      f_ctx_enable : assert (ctx_enable_gold == ctx_enable_gate);
      f_fsb_ctx_alloc_valid : assert (fsb_ctx_alloc_valid_gold == fsb_ctx_alloc_valid_gate);
      f_fsb_ctx_alloc_ctx : assert (fsb_ctx_alloc_ctx_gold == fsb_ctx_alloc_ctx_gate);
      f_fsb_ctx_alloc_bank : assert (fsb_ctx_alloc_bank_gold == fsb_ctx_alloc_bank_gate);
      f_fsb_ctx_alloc_live : assert (fsb_ctx_alloc_live_gold == fsb_ctx_alloc_live_gate);
      f_fsb_log_valid : assert (fsb_log_valid_gold == fsb_log_valid_gate);
      f_fsb_log_seq : assert (fsb_log_seq_gold == fsb_log_seq_gate);
      f_fsb_log_score : assert (fsb_log_score_gold == fsb_log_score_gate);
      f_fsb_log_decision : assert (fsb_log_decision_gold == fsb_log_decision_gate);
      f_fsb_log_flags : assert (fsb_log_flags_gold == fsb_log_flags_gate);
      f_fsb_log_epoch : assert (fsb_log_epoch_gold == fsb_log_epoch_gate);
      f_fsb_log_cycle : assert (fsb_log_cycle_gold == fsb_log_cycle_gate);
      f_fsb_mdl_release_valid : assert (fsb_mdl_release_valid_gold == fsb_mdl_release_valid_gate);
      f_fsb_mdl_release_bank : assert (fsb_mdl_release_bank_gold == fsb_mdl_release_bank_gate);
      f_fsb_mdl_cny_done_valid :
      assert (fsb_mdl_cny_done_valid_gold == fsb_mdl_cny_done_valid_gate);
      f_fsb_mdl_cny_done_score :
      assert (fsb_mdl_cny_done_score_gold == fsb_mdl_cny_done_score_gate);
      f_fsb_mdl_cny_done_abort :
      assert (fsb_mdl_cny_done_abort_gold == fsb_mdl_cny_done_abort_gate);
      f_fsb_msg_eof_ready : assert (fsb_msg_eof_ready_gold == fsb_msg_eof_ready_gate);
      f_beat_owed : assert (beat_owed_gold == beat_owed_gate);
      f_fsb_trg_valid : assert (fsb_trg_valid_gold == fsb_trg_valid_gate);
      f_fsb_trg_kind : assert (fsb_trg_kind_gold == fsb_trg_kind_gate);
      f_fsb_trg_decision : assert (fsb_trg_decision_gold == fsb_trg_decision_gate);
      f_fsb_trg_early : assert (fsb_trg_early_gold == fsb_trg_early_gate);
      f_fsb_trg_score : assert (fsb_trg_score_gold == fsb_trg_score_gate);
      f_fsb_trg_seq : assert (fsb_trg_seq_gold == fsb_trg_seq_gate);
      f_fsb_trg_slot : assert (fsb_trg_slot_gold == fsb_trg_slot_gate);
      f_fsb_trg_rgroup : assert (fsb_trg_rgroup_gold == fsb_trg_rgroup_gate);
      f_fsb_trg_enable : assert (fsb_trg_enable_gold == fsb_trg_enable_gate);
      f_fsb_trg_flags : assert (fsb_trg_flags_gold == fsb_trg_flags_gate);
      f_fsb_trg_epoch : assert (fsb_trg_epoch_gold == fsb_trg_epoch_gate);
      f_fsb_trg_stamp : assert (fsb_trg_stamp_gold == fsb_trg_stamp_gate);
      f_fsb_trg_frame : assert (fsb_trg_frame_gold == fsb_trg_frame_gate);
      f_fsb_trg_ok : assert (fsb_trg_ok_gold == fsb_trg_ok_gate);
      f_log_slot : assert (!fsb_log_valid_gold || fsb_log_slot_gold == fsb_log_slot_gate);
      f_trg_mapped : assert (!trg_reads || fsb_trg_mapped_gold == fsb_trg_mapped_gate);
    end
  end

endmodule
