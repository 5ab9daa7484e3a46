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
  // result has not arrived waits as a pending beat. The decision arrives
  // late in the cycle, so every context is judged from registers first and
  // the decision's context only selects through a one-hot. The prepared
  // terms, the one-hot and the pass are kept nets, because the mapper sees
  // no port budget and would otherwise chain the select into the gate.
  (* keep *) wire [CTX-1:0] take_none = owed_q & ~ctx_decided;
  (* keep *) wire [CTX-1:0] take_any = take_none & ctx_mapped_seen;

  (* keep *) wire [CTX-1:0] acc_hot = {{(CTX - 1) {1'b0}}, 1'b1} << acc_fsb_dec_ctx;
  wire acc_none = (acc_fsb_dec_decision == OFG_DEC_NONE);
  wire [CTX-1:0] acc_take = acc_none ? take_none : take_any;
  (* keep *) wire acc_pass = acc_fsb_dec_valid & |(acc_hot & acc_take);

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

  // ==========================================================================
  // Frame-end FIFO
  // ==========================================================================
  // Each frame end keeps the set of contexts that owed a beat when it
  // arrived, and leaves once that set is empty.
  reg [OFG_FRAME_W-1:0] eof_frame_q [0:EOF_DEPTH-1];
  reg                   eof_ok_q    [0:EOF_DEPTH-1];
  reg [        CTX-1:0] eof_wait_q  [0:EOF_DEPTH-1];
  reg [  EOF_PTR_W-1:0] eof_rd_q;
  reg [  EOF_PTR_W-1:0] eof_wr_q;
  reg [  EOF_CNT_W-1:0] eof_count_q;
  reg                   run_q;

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
  wire [CTX-1:0] pend_hot = {{(CTX - 1) {1'b0}}, pend_any} << pend_ctx;

  assign sent = acc_pass ? acc_hot : pend_hot;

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

  // Acc beat fields per context
  (* keep *) reg [CTX*OFG_FLAGS_W-1:0] acc_flags;
  (* keep *) reg [CTX*OFG_SLOT_W-1:0] acc_slot;
  (* keep *) reg [CTX*OFG_RGRP_W-1:0] acc_rgroup;
  (* keep *) reg [CTX-1:0] acc_mapped;
  (* keep *) reg [CTX-1:0] acc_enable;
  integer c;

  always @(*) begin
    for (c = 0; c < CTX; c = c + 1) begin
      acc_flags[c*OFG_FLAGS_W+:OFG_FLAGS_W] =
          beat_flags(ctx_flags[c*OFG_FLAGS_W+:OFG_FLAGS_W], 1'b0);
      acc_slot[c*OFG_SLOT_W+:OFG_SLOT_W] = ctx_slot[c*OFG_SLOT_W+:OFG_SLOT_W] &
                                           {OFG_SLOT_W{ctx_mapped_seen[c]}};
      acc_rgroup[c*OFG_RGRP_W+:OFG_RGRP_W] = ctx_rgroup[c*OFG_RGRP_W+:OFG_RGRP_W] &
                                             {OFG_RGRP_W{ctx_mapped_seen[c]}};
      acc_mapped[c] = ctx_mapped[c] & ctx_mapped_seen[c];
      acc_enable[c] = ctx_enable[c] & ctx_mapped_seen[c];
    end
  end

  // Waiting beat and frame end, from registers
  wire eof_alone = eof_head_clear & ~pend_any;

  (* keep *) wire [DEC_W-1:0] pend_decision = ctx_decision[pend_ctx*DEC_W+:DEC_W];
  (* keep *) wire [OFG_SCORE_W-1:0] pend_score = ctx_dec_score[pend_ctx*OFG_SCORE_W+:OFG_SCORE_W];
  (* keep *) wire [OFG_SEQ_W-1:0] pend_seq = ctx_seq[pend_ctx*OFG_SEQ_W+:OFG_SEQ_W];
  (* keep *) wire [OFG_EPOCH_W-1:0] pend_epoch = ctx_epoch[pend_ctx*OFG_EPOCH_W+:OFG_EPOCH_W];
  (* keep *) wire [OFG_STAMP_W-1:0] pend_stamp = ctx_stamp[pend_ctx*OFG_STAMP_W+:OFG_STAMP_W];
  (* keep *)
  wire [OFG_FRAME_W-1:0] pend_frame = eof_alone ? eof_frame_q[eof_rd_q] :
                                                  ctx_frame[pend_ctx*OFG_FRAME_W+:OFG_FRAME_W];
  (* keep *)
  wire [OFG_FLAGS_W-1:0] pend_flags = beat_flags(
      ctx_flags[pend_ctx*OFG_FLAGS_W+:OFG_FLAGS_W], ctx_dec_abort[pend_ctx]
  );
  (* keep *) wire [OFG_SLOT_W-1:0] pend_slot = ctx_slot[pend_ctx*OFG_SLOT_W+:OFG_SLOT_W];
  (* keep *) wire [OFG_RGRP_W-1:0] pend_rgroup = ctx_rgroup[pend_ctx*OFG_RGRP_W+:OFG_RGRP_W];
  (* keep *) wire pend_mapped = ctx_mapped[pend_ctx];
  (* keep *) wire pend_enable = ctx_enable[pend_ctx];
  (* keep *) wire pend_valid = pend_any | eof_head_clear;
  (* keep *) wire eof_ok = eof_alone & eof_ok_q[eof_rd_q];

  // fsb_trg_kind relies on OFG_RET_FRAME_END being 1. Written as a select of
  // the two kinds, the same logic mapped 67 ps slower to fsb_trg_decision.
  assign fsb_trg_valid = acc_pass | pend_valid;
  assign fsb_trg_kind  = eof_alone & ~acc_pass;
  assign fsb_trg_ok    = eof_ok & ~acc_pass;

  // Select by the decision's context
  reg [OFG_FLAGS_W-1:0] hot_flags;
  reg [OFG_SEQ_W-1:0] hot_seq;
  reg [OFG_EPOCH_W-1:0] hot_epoch;
  reg [OFG_STAMP_W-1:0] hot_stamp;
  reg [OFG_FRAME_W-1:0] hot_frame;
  reg [OFG_SLOT_W-1:0] hot_slot;
  reg [OFG_RGRP_W-1:0] hot_rgroup;
  reg hot_mapped;
  reg hot_enable;
  integer h;

  always @(*) begin
    hot_flags  = {OFG_FLAGS_W{1'b0}};
    hot_seq    = {OFG_SEQ_W{1'b0}};
    hot_epoch  = {OFG_EPOCH_W{1'b0}};
    hot_stamp  = {OFG_STAMP_W{1'b0}};
    hot_frame  = {OFG_FRAME_W{1'b0}};
    hot_slot   = {OFG_SLOT_W{1'b0}};
    hot_rgroup = {OFG_RGRP_W{1'b0}};
    hot_mapped = 1'b0;
    hot_enable = 1'b0;
    for (h = 0; h < CTX; h = h + 1) begin
      hot_flags  = hot_flags | (acc_flags[h*OFG_FLAGS_W+:OFG_FLAGS_W] & {OFG_FLAGS_W{acc_hot[h]}});
      hot_seq    = hot_seq | (ctx_seq[h*OFG_SEQ_W+:OFG_SEQ_W] & {OFG_SEQ_W{acc_hot[h]}});
      hot_epoch  = hot_epoch | (ctx_epoch[h*OFG_EPOCH_W+:OFG_EPOCH_W] & {OFG_EPOCH_W{acc_hot[h]}});
      hot_stamp  = hot_stamp | (ctx_stamp[h*OFG_STAMP_W+:OFG_STAMP_W] & {OFG_STAMP_W{acc_hot[h]}});
      hot_frame  = hot_frame | (ctx_frame[h*OFG_FRAME_W+:OFG_FRAME_W] & {OFG_FRAME_W{acc_hot[h]}});
      hot_slot   = hot_slot | (acc_slot[h*OFG_SLOT_W+:OFG_SLOT_W] & {OFG_SLOT_W{acc_hot[h]}});
      hot_rgroup = hot_rgroup | (acc_rgroup[h*OFG_RGRP_W+:OFG_RGRP_W] & {OFG_RGRP_W{acc_hot[h]}});
      hot_mapped = hot_mapped | (acc_mapped[h] & acc_hot[h]);
      hot_enable = hot_enable | (acc_enable[h] & acc_hot[h]);
    end
    hot_flags[OFG_FLAG_EARLY] = acc_fsb_dec_early;
  end

  // Acc beat or prepared values
  always @(*) begin
    if (acc_pass) begin
      fsb_trg_decision = acc_fsb_dec_decision;
      fsb_trg_early    = acc_fsb_dec_early;
      fsb_trg_score    = acc_fsb_dec_score;
      fsb_trg_seq      = hot_seq;
      fsb_trg_epoch    = hot_epoch;
      fsb_trg_stamp    = hot_stamp;
      fsb_trg_frame    = hot_frame;
      fsb_trg_flags    = hot_flags;
      fsb_trg_slot     = hot_slot;
      fsb_trg_rgroup   = hot_rgroup;
      fsb_trg_mapped   = hot_mapped;
      fsb_trg_enable   = hot_enable;
    end else begin
      fsb_trg_decision = pend_decision;
      fsb_trg_early    = pend_flags[OFG_FLAG_EARLY];
      fsb_trg_score    = pend_score;
      fsb_trg_seq      = pend_seq;
      fsb_trg_epoch    = pend_epoch;
      fsb_trg_stamp    = pend_stamp;
      fsb_trg_frame    = pend_frame;
      fsb_trg_flags    = pend_flags;
      fsb_trg_slot     = pend_slot;
      fsb_trg_rgroup   = pend_rgroup;
      fsb_trg_mapped   = pend_mapped;
      fsb_trg_enable   = pend_enable;
    end
  end

endmodule
