// ============================================================================
// ofg_fsb_stream.v
// Decision stream and frame ends to trg
// ============================================================================

module ofg_fsb_stream (
    clk,
    rst_n,
    msg_fsb_eof_valid,
    fsb_msg_eof_ready,
    msg_fsb_eof_frame,
    msg_fsb_eof_ok,
    acc_fsb_dec_valid,
    acc_fsb_dec_ctx,
    acc_fsb_dec_decision,
    acc_fsb_dec_early,
    acc_fsb_dec_score,
    alloc_fire,
    alloc_ctx,
    alloc_canary,
    retire_ctx,
    ctx_mapped_seen,
    ctx_decided,
    ctx_dec_abort,
    ctx_decision,
    ctx_dec_score,
    ctx_flags,
    ctx_seq,
    ctx_epoch,
    ctx_stamp,
    ctx_frame,
    ctx_slot,
    ctx_rgroup,
    ctx_mapped,
    ctx_enable,
    beat_owed,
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
    fsb_trg_ok
);

  `include "ofg_params.vh"

  parameter integer CTX = OFG_CTX;
  parameter integer CTX_W = OFG_CTX_W;
  parameter integer EOF_DEPTH = 4;

  localparam integer DEC_W = 2;
  localparam integer EOF_PTR_W = $clog2(EOF_DEPTH);
  localparam integer EOF_CNT_W = $clog2(EOF_DEPTH + 1);

  localparam [EOF_CNT_W-1:0] EOF_FULL = EOF_DEPTH[EOF_CNT_W-1:0];
  localparam [EOF_CNT_W-1:0] ONE_EOF = 1;
  localparam [EOF_PTR_W-1:0] ONE_PTR = 1;

  input wire clk;
  input wire rst_n;

  // frame ends
  input wire msg_fsb_eof_valid;
  output wire fsb_msg_eof_ready;
  input wire [OFG_FRAME_W-1:0] msg_fsb_eof_frame;
  input wire msg_fsb_eof_ok;

  // decisions as they are taken
  input wire acc_fsb_dec_valid;
  input wire [CTX_W-1:0] acc_fsb_dec_ctx;
  input wire [DEC_W-1:0] acc_fsb_dec_decision;
  input wire acc_fsb_dec_early;
  input wire [OFG_SCORE_W-1:0] acc_fsb_dec_score;

  // context state
  input wire alloc_fire;
  input wire [CTX_W-1:0] alloc_ctx;
  input wire alloc_canary;
  input wire [CTX_W-1:0] retire_ctx;
  input wire [CTX-1:0] ctx_mapped_seen;
  input wire [CTX-1:0] ctx_decided;
  input wire [CTX-1:0] ctx_dec_abort;
  input wire [CTX*DEC_W-1:0] ctx_decision;
  input wire [CTX*OFG_SCORE_W-1:0] ctx_dec_score;
  input wire [CTX*OFG_FLAGS_W-1:0] ctx_flags;
  input wire [CTX*OFG_SEQ_W-1:0] ctx_seq;
  input wire [CTX*OFG_EPOCH_W-1:0] ctx_epoch;
  input wire [CTX*OFG_STAMP_W-1:0] ctx_stamp;
  input wire [CTX*OFG_FRAME_W-1:0] ctx_frame;
  input wire [CTX*OFG_SLOT_W-1:0] ctx_slot;
  input wire [CTX*OFG_RGRP_W-1:0] ctx_rgroup;
  input wire [CTX-1:0] ctx_mapped;
  input wire [CTX-1:0] ctx_enable;
  output wire [CTX-1:0] beat_owed;

  // decision stream
  output wire fsb_trg_valid;
  output wire fsb_trg_kind;
  output reg [DEC_W-1:0] fsb_trg_decision;
  output reg fsb_trg_early;
  output reg [OFG_SCORE_W-1:0] fsb_trg_score;
  output reg [OFG_SEQ_W-1:0] fsb_trg_seq;
  output reg [OFG_SLOT_W-1:0] fsb_trg_slot;
  output reg [OFG_RGRP_W-1:0] fsb_trg_rgroup;
  output reg fsb_trg_mapped;
  output reg fsb_trg_enable;
  output reg [OFG_FLAGS_W-1:0] fsb_trg_flags;
  output reg [OFG_EPOCH_W-1:0] fsb_trg_epoch;
  output reg [OFG_STAMP_W-1:0] fsb_trg_stamp;
  output reg [OFG_FRAME_W-1:0] fsb_trg_frame;
  output wire fsb_trg_ok;

  // ==========================================================================
  // Owed beats
  // ==========================================================================
  // Every context other than a canary owes exactly one decision beat from its
  // allocation on.
  reg  [CTX-1:0] owed_q;
  wire [CTX-1:0] sent;

  assign beat_owed = owed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= {CTX{1'b0}};
    end else begin
      owed_q <= (owed_q & ~sent) | ({{(CTX - 1) {1'b0}}, alloc_fire & ~alloc_canary} << alloc_ctx);
    end
  end

  // ==========================================================================
  // Pass-through from acc
  // ==========================================================================
  // The map result is read from context registers only, so the path from
  // acc to trg is a context select and a gate. A buy or sell whose map
  // result has not arrived waits as a pending beat.
  wire acc_owed = owed_q[acc_fsb_dec_ctx] & ~ctx_decided[acc_fsb_dec_ctx];
  wire acc_map_seen = ctx_mapped_seen[acc_fsb_dec_ctx];
  wire acc_pass = acc_fsb_dec_valid & acc_owed &
                  ((acc_fsb_dec_decision == OFG_DEC_NONE) | acc_map_seen);

  // ==========================================================================
  // Waiting beats, oldest context first
  // ==========================================================================
  reg [CTX-1:0] ready_beat;
  reg [2*CTX-1:0] ready_twice;
  reg pend_any;
  reg [CTX_W-1:0] pend_ctx;
  reg [CTX_W-1:0] pend_offset;
  integer r;

  always @(*) begin
    for (r = 0; r < CTX; r = r + 1) begin
      ready_beat[r] = owed_q[r] & ctx_decided[r] &
                      ((ctx_decision[r*DEC_W+:DEC_W] == OFG_DEC_NONE) | ctx_mapped_seen[r]);
    end
    ready_twice = {ready_beat, ready_beat} >> retire_ctx;
    pend_any    = |ready_beat;
    pend_offset = {CTX_W{1'b0}};
    for (r = CTX - 1; r >= 0; r = r - 1) begin
      if (ready_twice[r]) begin
        pend_offset = r[CTX_W-1:0];
      end
    end
    pend_ctx = retire_ctx + pend_offset;
  end

  wire                   pend_go = pend_any & ~acc_pass;

  // ==========================================================================
  // Frame-end FIFO
  // ==========================================================================
  // Each frame end keeps the set of contexts that owed a beat when it
  // arrived, and leaves once that set is empty.
  reg  [OFG_FRAME_W-1:0] eof_frame_q                    [0:EOF_DEPTH-1];
  reg                    eof_ok_q                       [0:EOF_DEPTH-1];
  reg  [        CTX-1:0] eof_wait_q                     [0:EOF_DEPTH-1];
  reg  [  EOF_PTR_W-1:0] eof_rd_q;
  reg  [  EOF_PTR_W-1:0] eof_wr_q;
  reg  [  EOF_CNT_W-1:0] eof_count_q;
  reg                    run_q;

  assign fsb_msg_eof_ready = run_q & (eof_count_q != EOF_FULL);

  wire eof_push = msg_fsb_eof_valid & fsb_msg_eof_ready;
  wire eof_head_clear = (eof_count_q != {EOF_CNT_W{1'b0}}) && (eof_wait_q[eof_rd_q] == {CTX{1'b0}});
  wire eof_go = eof_head_clear & ~acc_pass & ~pend_any;

  integer q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q       <= 1'b0;
      eof_rd_q    <= {EOF_PTR_W{1'b0}};
      eof_wr_q    <= {EOF_PTR_W{1'b0}};
      eof_count_q <= {EOF_CNT_W{1'b0}};
      for (q = 0; q < EOF_DEPTH; q = q + 1) begin
        eof_wait_q[q] <= {CTX{1'b0}};
      end
    end else begin
      run_q <= 1'b1;
      for (q = 0; q < EOF_DEPTH; q = q + 1) begin
        eof_wait_q[q] <= eof_wait_q[q] & ~sent;
      end
      if (eof_push) begin
        eof_wait_q[eof_wr_q] <= owed_q & ~sent;
        eof_wr_q             <= eof_wr_q + ONE_PTR;
      end
      if (eof_go) begin
        eof_rd_q <= eof_rd_q + ONE_PTR;
      end
      if (eof_push && !eof_go) begin
        eof_count_q <= eof_count_q + ONE_EOF;
      end else if (!eof_push && eof_go) begin
        eof_count_q <= eof_count_q - ONE_EOF;
      end
    end
  end

  always @(posedge clk) begin
    if (eof_push) begin
      eof_frame_q[eof_wr_q] <= msg_fsb_eof_frame;
      eof_ok_q[eof_wr_q]    <= msg_fsb_eof_ok;
    end
  end

  // ==========================================================================
  // Beat select
  // ==========================================================================
  reg [CTX-1:0] sent_onehot;

  always @(*) begin
    sent_onehot = {CTX{1'b0}};
    if (acc_pass) begin
      sent_onehot[acc_fsb_dec_ctx] = 1'b1;
    end else if (pend_go) begin
      sent_onehot[pend_ctx] = 1'b1;
    end
  end

  assign sent          = sent_onehot;
  assign fsb_trg_valid = acc_pass | pend_go | eof_go;
  assign fsb_trg_kind  = eof_go ? OFG_RET_FRAME_END : OFG_RET_DECISION;
  assign fsb_trg_ok    = eof_go & eof_ok_q[eof_rd_q];

  // A decision taken before its abort stands, so the beat carries ABORT only
  // when the abort itself gave the none.
  function [OFG_FLAGS_W-1:0] beat_flags;
    input [OFG_FLAGS_W-1:0] flags;
    input abort_none;
    begin
      beat_flags = flags;
      beat_flags[OFG_FLAG_ABORT] = abort_none;
    end
  endfunction

  // Each source indexes the context state on its own, so the pass-through
  // from acc does not wait on the select.
  wire [CTX_W-1:0] acc_ctx = acc_fsb_dec_ctx;
  wire [OFG_FLAGS_W-1:0] acc_flags = ctx_flags[acc_ctx*OFG_FLAGS_W+:OFG_FLAGS_W];
  wire [OFG_FLAGS_W-1:0] pend_flags = ctx_flags[pend_ctx*OFG_FLAGS_W+:OFG_FLAGS_W];

  always @(*) begin
    if (acc_pass) begin
      fsb_trg_decision              = acc_fsb_dec_decision;
      fsb_trg_early                 = acc_fsb_dec_early;
      fsb_trg_score                 = acc_fsb_dec_score;
      fsb_trg_seq                   = ctx_seq[acc_ctx*OFG_SEQ_W+:OFG_SEQ_W];
      fsb_trg_epoch                 = ctx_epoch[acc_ctx*OFG_EPOCH_W+:OFG_EPOCH_W];
      fsb_trg_stamp                 = ctx_stamp[acc_ctx*OFG_STAMP_W+:OFG_STAMP_W];
      fsb_trg_frame                 = ctx_frame[acc_ctx*OFG_FRAME_W+:OFG_FRAME_W];
      fsb_trg_flags                 = beat_flags(acc_flags, 1'b0);
      fsb_trg_flags[OFG_FLAG_EARLY] = acc_fsb_dec_early;
      if (acc_map_seen) begin
        fsb_trg_slot   = ctx_slot[acc_ctx*OFG_SLOT_W+:OFG_SLOT_W];
        fsb_trg_rgroup = ctx_rgroup[acc_ctx*OFG_RGRP_W+:OFG_RGRP_W];
        fsb_trg_mapped = ctx_mapped[acc_ctx];
        fsb_trg_enable = ctx_enable[acc_ctx];
      end else begin
        fsb_trg_slot   = {OFG_SLOT_W{1'b0}};
        fsb_trg_rgroup = {OFG_RGRP_W{1'b0}};
        fsb_trg_mapped = 1'b0;
        fsb_trg_enable = 1'b0;
      end
    end else begin
      fsb_trg_decision = ctx_decision[pend_ctx*DEC_W+:DEC_W];
      fsb_trg_early    = pend_flags[OFG_FLAG_EARLY];
      fsb_trg_score    = ctx_dec_score[pend_ctx*OFG_SCORE_W+:OFG_SCORE_W];
      fsb_trg_seq      = ctx_seq[pend_ctx*OFG_SEQ_W+:OFG_SEQ_W];
      fsb_trg_epoch    = ctx_epoch[pend_ctx*OFG_EPOCH_W+:OFG_EPOCH_W];
      fsb_trg_stamp    = ctx_stamp[pend_ctx*OFG_STAMP_W+:OFG_STAMP_W];
      fsb_trg_frame    = ctx_frame[pend_ctx*OFG_FRAME_W+:OFG_FRAME_W];
      fsb_trg_flags    = beat_flags(pend_flags, ctx_dec_abort[pend_ctx]);
      fsb_trg_slot     = ctx_slot[pend_ctx*OFG_SLOT_W+:OFG_SLOT_W];
      fsb_trg_rgroup   = ctx_rgroup[pend_ctx*OFG_RGRP_W+:OFG_RGRP_W];
      fsb_trg_mapped   = ctx_mapped[pend_ctx];
      fsb_trg_enable   = ctx_enable[pend_ctx];
      if (eof_go) begin
        fsb_trg_frame = eof_frame_q[eof_rd_q];
      end
    end
  end

endmodule
