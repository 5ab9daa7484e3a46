// ============================================================================
// ofg_fsb_ctx.v
// Message contexts, decisions, release and retire stream
// ============================================================================

module ofg_fsb_ctx (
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
    mdl_fsb_cny_alloc_valid,
    fsb_mdl_cny_alloc_ready,
    fsb_mdl_cny_alloc_ctx,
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
    fsb_acc_abort_valid,
    fsb_acc_abort_ctx,
    beat_owed,
    alloc_fire,
    alloc_ctx,
    alloc_canary,
    retire_fire,
    retire_ctx,
    ctx_bank,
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
    fsb_ctx_alloc_valid,
    fsb_ctx_alloc_ctx,
    fsb_ctx_alloc_bank,
    fsb_ctx_alloc_live,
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
    fsb_mdl_cny_done_valid,
    fsb_mdl_cny_done_score,
    fsb_mdl_cny_done_abort
);

  `include "ofg_params.vh"

  parameter integer CTX = OFG_CTX;
  parameter integer CTX_W = OFG_CTX_W;

  localparam integer TOTAL_W = CTX_W + 1;
  localparam integer IST_COUNT_W = 3;
  localparam integer CNY_COUNT_W = OFG_FEAT_ID_W + 1;
  localparam integer LAND0_COUNT_W = 4;
  localparam integer NEED_W = CNY_COUNT_W;
  localparam integer DEC_W = 2;

  localparam [TOTAL_W-1:0] CTX_TOTAL = CTX[TOTAL_W-1:0];
  localparam [TOTAL_W-1:0] ONE_CTX = 1;
  localparam [OFG_CYCLE_W-1:0] ONE_CYCLE = 1;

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

  // canary allocation
  input wire mdl_fsb_cny_alloc_valid;
  output wire fsb_mdl_cny_alloc_ready;
  output wire [CTX_W-1:0] fsb_mdl_cny_alloc_ctx;
  input wire mdl_fsb_cny_alloc_bank;
  input wire [OFG_EPOCH_W-1:0] mdl_fsb_cny_alloc_epoch;
  input wire [OFG_SEQ_W-1:0] mdl_fsb_cny_alloc_seq;

  // end events
  input wire msg_fsb_end_valid;
  input wire [CTX_W-1:0] msg_fsb_end_ctx;
  input wire [OFG_TPL_COUNT_W-1:0] msg_fsb_end_count;
  input wire [OFG_FLAGS_W-1:0] msg_fsb_end_flags;
  input wire mdl_fsb_cny_end_valid;
  input wire [CTX_W-1:0] mdl_fsb_cny_end_ctx;
  input wire [CNY_COUNT_W-1:0] mdl_fsb_cny_end_count;
  input wire [OFG_FLAGS_W-1:0] mdl_fsb_cny_end_flags;

  // map result and done
  input wire ist_fsb_map_valid;
  input wire [CTX_W-1:0] ist_fsb_map_ctx;
  input wire [OFG_SLOT_W-1:0] ist_fsb_map_slot;
  input wire ist_fsb_map_mapped;
  input wire ist_fsb_map_enable;
  input wire [OFG_RGRP_W-1:0] ist_fsb_map_rgroup;
  input wire ist_fsb_done_valid;
  input wire [CTX_W-1:0] ist_fsb_done_ctx;
  input wire [IST_COUNT_W-1:0] ist_fsb_done_count;

  // landings, port 0 (msg or canary) and port 1 (ist)
  input wire [OFG_LAND_PORTS-1:0] land_valid;
  input wire [OFG_LAND_PORTS*CTX_W-1:0] land_ctx;
  input wire [OFG_LAND_PORTS*LAND0_COUNT_W-1:0] land_count;

  // drain state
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
  output reg fsb_acc_abort_valid;
  output reg [CTX_W-1:0] fsb_acc_abort_ctx;

  // decision stream state
  input wire [CTX-1:0] beat_owed;
  output wire alloc_fire;
  output wire [CTX_W-1:0] alloc_ctx;
  output wire alloc_canary;
  output wire retire_fire;
  output wire [CTX_W-1:0] retire_ctx;

  // context state, flattened per context
  output wire [CTX-1:0] ctx_bank;
  output wire [CTX-1:0] ctx_mapped_seen;
  output wire [CTX-1:0] ctx_decided;
  output wire [CTX-1:0] ctx_dec_abort;
  output wire [CTX*DEC_W-1:0] ctx_decision;
  output wire [CTX*OFG_SCORE_W-1:0] ctx_dec_score;
  output wire [CTX*OFG_FLAGS_W-1:0] ctx_flags;
  output wire [CTX*OFG_SEQ_W-1:0] ctx_seq;
  output wire [CTX*OFG_EPOCH_W-1:0] ctx_epoch;
  output wire [CTX*OFG_STAMP_W-1:0] ctx_stamp;
  output wire [CTX*OFG_FRAME_W-1:0] ctx_frame;
  output wire [CTX*OFG_SLOT_W-1:0] ctx_slot;
  output wire [CTX*OFG_RGRP_W-1:0] ctx_rgroup;
  output wire [CTX-1:0] ctx_mapped;
  output wire [CTX-1:0] ctx_enable;

  // allocation pulse to cmp and acc
  output reg fsb_ctx_alloc_valid;
  output reg [CTX_W-1:0] fsb_ctx_alloc_ctx;
  output reg fsb_ctx_alloc_bank;
  output wire fsb_ctx_alloc_live;

  // retire stream
  output reg fsb_log_valid;
  output reg [OFG_SEQ_W-1:0] fsb_log_seq;
  output reg [OFG_SLOT_W-1:0] fsb_log_slot;
  output reg [OFG_SCORE_W-1:0] fsb_log_score;
  output reg [DEC_W-1:0] fsb_log_decision;
  output reg [OFG_FLAGS_W-1:0] fsb_log_flags;
  output reg [OFG_EPOCH_W-1:0] fsb_log_epoch;
  output reg [OFG_CYCLE_W-1:0] fsb_log_cycle;
  output reg fsb_mdl_release_valid;
  output reg fsb_mdl_release_bank;
  output reg fsb_mdl_cny_done_valid;
  output reg [OFG_SCORE_W-1:0] fsb_mdl_cny_done_score;
  output reg fsb_mdl_cny_done_abort;

  // ==========================================================================
  // Context ring
  // ==========================================================================
  reg  [TOTAL_W-1:0] alloc_total_q;
  reg  [TOTAL_W-1:0] retire_total_q;
  reg                run_q;

  wire [TOTAL_W-1:0] held = alloc_total_q - retire_total_q;
  wire               ring_full = (held == CTX_TOTAL);
  wire               ring_empty = (held == {TOTAL_W{1'b0}});

  assign alloc_ctx               = alloc_total_q[CTX_W-1:0];
  assign retire_ctx              = retire_total_q[CTX_W-1:0];
  assign fsb_msg_alloc_ready     = run_q & ~ring_full;
  assign fsb_msg_alloc_ctx       = alloc_ctx;
  assign fsb_mdl_cny_alloc_ready = run_q & ~ring_full & ~msg_fsb_alloc_valid;
  assign fsb_mdl_cny_alloc_ctx   = alloc_ctx;

  wire msg_alloc = msg_fsb_alloc_valid & fsb_msg_alloc_ready;
  wire cny_alloc = mdl_fsb_cny_alloc_valid & fsb_mdl_cny_alloc_ready;

  assign alloc_fire   = msg_alloc | cny_alloc;
  assign alloc_canary = cny_alloc;

  wire                   alloc_bank = msg_alloc ? msg_fsb_alloc_bank : mdl_fsb_cny_alloc_bank;

  // ==========================================================================
  // Late allocation fields
  // ==========================================================================
  // The epoch and flags of a msg allocation arrive late in the cycle, so they
  // go straight into registers and are written to their context one cycle
  // after the allocation. Every reader of the epoch, flags, live and holds
  // state goes through the views below, which forward the pending write.
  reg                    late_valid_q;
  reg  [      CTX_W-1:0] late_ctx_q;
  reg  [OFG_EPOCH_W-1:0] late_epoch_q;
  reg  [OFG_FLAGS_W-1:0] late_flags_q;
  reg                    cny_alloc_q;

  // The flags reset with NO_MODEL set, so fsb_ctx_alloc_live is low in reset.
  localparam [OFG_FLAGS_W-1:0] FLAGS_RESET = 1 << OFG_FLAG_NO_MODEL;
  localparam [OFG_FLAGS_W-1:0] CNY_FLAGS = 1 << OFG_FLAG_CANARY;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_valid_q <= 1'b0;
      late_ctx_q   <= {CTX_W{1'b0}};
      late_flags_q <= FLAGS_RESET;
      cny_alloc_q  <= 1'b0;
    end else begin
      late_valid_q <= msg_alloc;
      late_ctx_q   <= alloc_ctx;
      late_flags_q <= msg_fsb_alloc_flags;
      cny_alloc_q  <= cny_alloc;
    end
  end

  always @(posedge clk) begin
    late_epoch_q <= msg_fsb_alloc_epoch;
  end

  wire late_live = ~late_flags_q[OFG_FLAG_UNKNOWN] & ~late_flags_q[OFG_FLAG_NO_MODEL];
  wire late_holds = ~late_flags_q[OFG_FLAG_NO_MODEL];
  wire [CTX-1:0] late_hit = {{(CTX - 1) {1'b0}}, late_valid_q} << late_ctx_q;

  assign fsb_ctx_alloc_live = cny_alloc_q | late_live;

  // ==========================================================================
  // Cycle counter
  // ==========================================================================
  reg [OFG_CYCLE_W-1:0] cycle_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= {OFG_CYCLE_W{1'b0}};
    end else begin
      cycle_q <= cycle_q + ONE_CYCLE;
    end
  end

  // ==========================================================================
  // Context control state
  // ==========================================================================
  reg [CTX-1:0] bank_q;
  reg [CTX-1:0] canary_q;
  reg [CTX-1:0] live_q;
  reg [CTX-1:0] holds_q;
  reg [CTX-1:0] end_seen_q;
  reg [CTX-1:0] map_seen_q;
  reg [CTX-1:0] done_seen_q;
  reg [CTX-1:0] decided_q;
  reg [CTX-1:0] dec_abort_q;
  reg [CTX-1:0] score_done_q;
  reg [CTX-1:0] abort_wait_q;
  reg [CTX-1:0] aborted_q;
  reg [CTX-1:0] mapped_q;
  reg [CTX-1:0] enable_q;
  reg [DEC_W-1:0] decision_q[0:CTX-1];
  reg [OFG_FLAGS_W-1:0] flags_q[0:CTX-1];
  reg [NEED_W-1:0] need_q[0:CTX-1];
  reg [NEED_W-1:0] landed_q[0:CTX-1];
  reg [OFG_EPOCH_W-1:0] epoch_q[0:CTX-1];

  // ==========================================================================
  // Context views
  // ==========================================================================
  reg [CTX-1:0] live_view;
  reg [CTX-1:0] holds_view;
  reg [OFG_FLAGS_W-1:0] flags_view[0:CTX-1];
  reg [OFG_EPOCH_W-1:0] epoch_view[0:CTX-1];
  integer v;

  always @(*) begin
    for (v = 0; v < CTX; v = v + 1) begin
      live_view[v]  = late_hit[v] ? late_live : live_q[v];
      holds_view[v] = late_hit[v] ? late_holds : holds_q[v];
      flags_view[v] = late_hit[v] ? late_flags_q : flags_q[v];
      epoch_view[v] = late_hit[v] ? late_epoch_q : epoch_q[v];
    end
  end

  // ==========================================================================
  // Abort events
  // ==========================================================================
  // An abort is handed to acc one context per cycle. The decision state is
  // settled in that same cycle, because acc may still decide in it.
  wire msg_end_abort = msg_fsb_end_valid & msg_fsb_end_flags[OFG_FLAG_ABORT];
  wire cny_end_abort = mdl_fsb_cny_end_valid & mdl_fsb_cny_end_flags[OFG_FLAG_ABORT];

  reg [CTX-1:0] abort_next;
  reg abort_pick;
  reg [CTX_W-1:0] abort_pick_ctx;
  integer a;

  always @(*) begin
    abort_pick     = 1'b0;
    abort_pick_ctx = {CTX_W{1'b0}};
    for (a = CTX - 1; a >= 0; a = a - 1) begin
      if (abort_wait_q[a]) begin
        abort_pick     = 1'b1;
        abort_pick_ctx = a[CTX_W-1:0];
      end
    end
  end

  always @(*) begin
    abort_next = abort_wait_q;
    if (abort_pick) begin
      abort_next[abort_pick_ctx] = 1'b0;
    end
    if (msg_end_abort && live_view[msg_fsb_end_ctx]) begin
      abort_next[msg_fsb_end_ctx] = 1'b1;
    end
    if (cny_end_abort) begin
      abort_next[mdl_fsb_cny_end_ctx] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsb_acc_abort_valid <= 1'b0;
      fsb_acc_abort_ctx   <= {CTX_W{1'b0}};
    end else begin
      fsb_acc_abort_valid <= abort_pick;
      fsb_acc_abort_ctx   <= abort_pick_ctx;
    end
  end

  // ==========================================================================
  // Per-context events
  // ==========================================================================
  wire [LAND0_COUNT_W-1:0] land0_count = land_count[0+:LAND0_COUNT_W];
  wire [LAND0_COUNT_W-1:0] land1_count = land_count[LAND0_COUNT_W+:LAND0_COUNT_W];

  reg [CTX-1:0] hit_msg_end;
  reg [CTX-1:0] hit_cny_end;
  reg [CTX-1:0] hit_map;
  reg [CTX-1:0] hit_done;
  reg [CTX-1:0] hit_score;
  reg [CTX-1:0] hit_acc_dec;
  reg [CTX-1:0] hit_abort;
  reg [CTX-1:0] own_none;
  reg [OFG_FLAGS_W-1:0] flags_add[0:CTX-1];
  reg [NEED_W-1:0] need_add[0:CTX-1];
  reg [NEED_W-1:0] land_add[0:CTX-1];
  integer e;

  always @(*) begin
    for (e = 0; e < CTX; e = e + 1) begin
      hit_msg_end[e] = msg_fsb_end_valid && (msg_fsb_end_ctx == e[CTX_W-1:0]);
      hit_cny_end[e] = mdl_fsb_cny_end_valid && (mdl_fsb_cny_end_ctx == e[CTX_W-1:0]);
      hit_map[e] = ist_fsb_map_valid && (ist_fsb_map_ctx == e[CTX_W-1:0]);
      hit_done[e] = ist_fsb_done_valid && (ist_fsb_done_ctx == e[CTX_W-1:0]);
      hit_score[e] = acc_fsb_score_valid && (acc_fsb_score_ctx == e[CTX_W-1:0]) && !aborted_q[e];
      hit_acc_dec[e] = acc_fsb_dec_valid && (acc_fsb_dec_ctx == e[CTX_W-1:0]) && !decided_q[e];
      hit_abort[e] = fsb_acc_abort_valid && (fsb_acc_abort_ctx == e[CTX_W-1:0]);

      // none of fsb's own: no evaluation at the end event, or an abort
      // before acc decided
      own_none[e] = !decided_q[e] && !hit_acc_dec[e] &&
                    ((hit_msg_end[e] && !live_view[e]) || hit_abort[e]);

      flags_add[e] = {OFG_FLAGS_W{1'b0}};
      if (hit_msg_end[e]) begin
        flags_add[e] = msg_fsb_end_flags;
      end
      if (hit_cny_end[e]) begin
        flags_add[e][OFG_FLAG_ABORT] = mdl_fsb_cny_end_flags[OFG_FLAG_ABORT];
      end
      if (hit_map[e] && !ist_fsb_map_mapped) begin
        flags_add[e][OFG_FLAG_UNMAPPED] = 1'b1;
      end
      if (hit_acc_dec[e] && acc_fsb_dec_early) begin
        flags_add[e][OFG_FLAG_EARLY] = 1'b1;
      end

      need_add[e] = {NEED_W{1'b0}};
      if (hit_msg_end[e]) begin
        need_add[e] = {{(NEED_W - OFG_TPL_COUNT_W) {1'b0}}, msg_fsb_end_count};
      end else if (hit_cny_end[e]) begin
        need_add[e] = mdl_fsb_cny_end_count;
      end
      if (hit_done[e]) begin
        need_add[e] = need_add[e] + {{(NEED_W - IST_COUNT_W) {1'b0}}, ist_fsb_done_count};
      end

      land_add[e] = {NEED_W{1'b0}};
      if (land_valid[0] && land_ctx[0+:CTX_W] == e[CTX_W-1:0]) begin
        land_add[e] = {{(NEED_W - LAND0_COUNT_W) {1'b0}}, land0_count};
      end
      if (land_valid[1] && land_ctx[CTX_W+:CTX_W] == e[CTX_W-1:0]) begin
        land_add[e] = land_add[e] + {{(NEED_W - LAND0_COUNT_W) {1'b0}}, land1_count};
      end
    end
  end

  // ==========================================================================
  // Control state update
  // ==========================================================================
  integer c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_q       <= {CTX{1'b0}};
      canary_q     <= {CTX{1'b0}};
      live_q       <= {CTX{1'b0}};
      holds_q      <= {CTX{1'b0}};
      end_seen_q   <= {CTX{1'b0}};
      map_seen_q   <= {CTX{1'b0}};
      done_seen_q  <= {CTX{1'b0}};
      decided_q    <= {CTX{1'b0}};
      dec_abort_q  <= {CTX{1'b0}};
      score_done_q <= {CTX{1'b0}};
      abort_wait_q <= {CTX{1'b0}};
      aborted_q    <= {CTX{1'b0}};
      mapped_q     <= {CTX{1'b0}};
      enable_q     <= {CTX{1'b0}};
      for (c = 0; c < CTX; c = c + 1) begin
        decision_q[c] <= OFG_DEC_NONE;
        flags_q[c]    <= {OFG_FLAGS_W{1'b0}};
        need_q[c]     <= {NEED_W{1'b0}};
        landed_q[c]   <= {NEED_W{1'b0}};
      end
    end else begin
      abort_wait_q <= abort_next;
      for (c = 0; c < CTX; c = c + 1) begin
        if (alloc_fire && alloc_ctx == c[CTX_W-1:0]) begin
          bank_q[c]       <= alloc_bank;
          canary_q[c]     <= cny_alloc;
          live_q[c]       <= cny_alloc;
          holds_q[c]      <= 1'b0;
          end_seen_q[c]   <= 1'b0;
          map_seen_q[c]   <= 1'b0;
          done_seen_q[c]  <= 1'b0;
          decided_q[c]    <= 1'b0;
          dec_abort_q[c]  <= 1'b0;
          score_done_q[c] <= 1'b0;
          aborted_q[c]    <= 1'b0;
          mapped_q[c]     <= 1'b0;
          enable_q[c]     <= 1'b0;
          decision_q[c]   <= OFG_DEC_NONE;
          flags_q[c]      <= cny_alloc ? CNY_FLAGS : {OFG_FLAGS_W{1'b0}};
          need_q[c]       <= {NEED_W{1'b0}};
          landed_q[c]     <= {NEED_W{1'b0}};
        end else begin
          if (hit_msg_end[c] || hit_cny_end[c]) begin
            end_seen_q[c] <= 1'b1;
          end
          if (hit_map[c]) begin
            map_seen_q[c] <= 1'b1;
            mapped_q[c]   <= ist_fsb_map_mapped;
            enable_q[c]   <= ist_fsb_map_enable;
          end
          if (hit_done[c]) begin
            done_seen_q[c] <= 1'b1;
          end
          if (hit_score[c]) begin
            score_done_q[c] <= 1'b1;
          end
          if (hit_abort[c]) begin
            aborted_q[c] <= 1'b1;
          end
          if (hit_acc_dec[c]) begin
            decided_q[c]  <= 1'b1;
            decision_q[c] <= acc_fsb_dec_decision;
          end else if (own_none[c]) begin
            decided_q[c]   <= 1'b1;
            dec_abort_q[c] <= hit_abort[c] | (hit_msg_end[c] & msg_fsb_end_flags[OFG_FLAG_ABORT]);
            decision_q[c]  <= OFG_DEC_NONE;
          end
          if (late_hit[c]) begin
            live_q[c]  <= late_live;
            holds_q[c] <= late_holds;
          end
          need_q[c]   <= need_q[c] + need_add[c];
          landed_q[c] <= landed_q[c] + land_add[c];

          flags_q[c]  <= flags_view[c] | flags_add[c];
        end
      end
    end
  end

  // ==========================================================================
  // Context payload
  // ==========================================================================
  reg [OFG_SEQ_W-1:0] seq_q[0:CTX-1];
  reg [OFG_STAMP_W-1:0] stamp_q[0:CTX-1];
  reg [OFG_FRAME_W-1:0] frame_q[0:CTX-1];
  reg [OFG_SLOT_W-1:0] slot_q[0:CTX-1];
  reg [OFG_RGRP_W-1:0] rgroup_q[0:CTX-1];
  reg [OFG_SCORE_W-1:0] dec_score_q[0:CTX-1];
  reg [OFG_SCORE_W-1:0] score_q[0:CTX-1];
  reg [OFG_CYCLE_W-1:0] dec_cycle_q[0:CTX-1];
  integer p;

  always @(posedge clk) begin
    if (late_valid_q) begin
      epoch_q[late_ctx_q] <= late_epoch_q;
    end
    if (msg_alloc) begin
      seq_q[alloc_ctx]   <= msg_fsb_alloc_seq;
      frame_q[alloc_ctx] <= msg_fsb_alloc_frame;
      stamp_q[alloc_ctx] <= msg_fsb_alloc_stamp;
    end else if (cny_alloc) begin
      epoch_q[alloc_ctx] <= mdl_fsb_cny_alloc_epoch;
      seq_q[alloc_ctx]   <= mdl_fsb_cny_alloc_seq;
    end
    if (ist_fsb_map_valid) begin
      slot_q[ist_fsb_map_ctx]   <= ist_fsb_map_slot;
      rgroup_q[ist_fsb_map_ctx] <= ist_fsb_map_rgroup;
    end
    if (acc_fsb_score_valid) begin
      score_q[acc_fsb_score_ctx] <= acc_fsb_score;
    end
    for (p = 0; p < CTX; p = p + 1) begin
      if (hit_acc_dec[p]) begin
        dec_score_q[p] <= acc_fsb_dec_score;
        dec_cycle_q[p] <= cycle_q;
      end else if (own_none[p]) begin
        dec_score_q[p] <= {OFG_SCORE_W{1'b0}};
        dec_cycle_q[p] <= cycle_q;
      end
    end
  end

  // ==========================================================================
  // Release of the oldest context
  // ==========================================================================
  wire ist_met = map_seen_q[retire_ctx] & done_seen_q[retire_ctx];
  wire counts_met = end_seen_q[retire_ctx] & (ist_met | canary_q[retire_ctx]) &
                    (landed_q[retire_ctx] == need_q[retire_ctx]);
  wire drained = ~cmp_fsb_busy[retire_ctx] & ~acc_fsb_busy[retire_ctx];
  wire settled = decided_q[retire_ctx] & ~beat_owed[retire_ctx] & ~abort_wait_q[retire_ctx] &
                 (score_done_q[retire_ctx] | aborted_q[retire_ctx] | ~live_view[retire_ctx]);

  assign retire_fire = ~ring_empty & counts_met & drained & settled;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q          <= 1'b0;
      alloc_total_q  <= {TOTAL_W{1'b0}};
      retire_total_q <= {TOTAL_W{1'b0}};
    end else begin
      run_q <= 1'b1;
      if (alloc_fire) begin
        alloc_total_q <= alloc_total_q + ONE_CTX;
      end
      if (retire_fire) begin
        retire_total_q <= retire_total_q + ONE_CTX;
      end
    end
  end

  // ==========================================================================
  // Allocation pulse
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsb_ctx_alloc_valid <= 1'b0;
      fsb_ctx_alloc_ctx   <= {CTX_W{1'b0}};
      fsb_ctx_alloc_bank  <= 1'b0;
    end else begin
      fsb_ctx_alloc_valid <= alloc_fire;
      fsb_ctx_alloc_ctx   <= alloc_ctx;
      fsb_ctx_alloc_bank  <= alloc_bank;
    end
  end

  // ==========================================================================
  // Retire stream and canary result
  // ==========================================================================
  wire retire_log = retire_fire & ~canary_q[retire_ctx];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsb_log_valid          <= 1'b0;
      fsb_mdl_release_valid  <= 1'b0;
      fsb_mdl_release_bank   <= 1'b0;
      fsb_mdl_cny_done_valid <= 1'b0;
      fsb_mdl_cny_done_abort <= 1'b0;
    end else begin
      fsb_log_valid          <= retire_log;
      fsb_mdl_release_valid  <= retire_fire & holds_view[retire_ctx];
      fsb_mdl_release_bank   <= bank_q[retire_ctx];
      fsb_mdl_cny_done_valid <= retire_fire & canary_q[retire_ctx];
      fsb_mdl_cny_done_abort <= flags_view[retire_ctx][OFG_FLAG_ABORT];
    end
  end

  // an unmapped message logs slot 0, and one aborted before its score logs 0
  wire [OFG_SLOT_W-1:0] log_slot = mapped_q[retire_ctx] ? slot_q[retire_ctx] : {OFG_SLOT_W{1'b0}};
  wire [OFG_SCORE_W-1:0] log_score = score_done_q[retire_ctx] ? score_q[retire_ctx] : {OFG_SCORE_W{1'b0}};

  always @(posedge clk) begin
    if (retire_fire) begin
      fsb_log_seq            <= seq_q[retire_ctx];
      fsb_log_slot           <= log_slot;
      fsb_log_score          <= log_score;
      fsb_log_decision       <= decision_q[retire_ctx];
      fsb_log_flags          <= flags_view[retire_ctx];
      fsb_log_epoch          <= epoch_view[retire_ctx];
      fsb_log_cycle          <= dec_cycle_q[retire_ctx];
      fsb_mdl_cny_done_score <= score_q[retire_ctx];
    end
  end

  // ==========================================================================
  // State to the decision stream
  // ==========================================================================
  genvar s;
  generate
    for (s = 0; s < CTX; s = s + 1) begin : g_state
      assign ctx_decision[s*DEC_W+:DEC_W]              = decision_q[s];
      assign ctx_dec_score[s*OFG_SCORE_W+:OFG_SCORE_W] = dec_score_q[s];
      assign ctx_flags[s*OFG_FLAGS_W+:OFG_FLAGS_W]     = flags_view[s];
      assign ctx_seq[s*OFG_SEQ_W+:OFG_SEQ_W]           = seq_q[s];
      assign ctx_epoch[s*OFG_EPOCH_W+:OFG_EPOCH_W]     = epoch_view[s];
      assign ctx_stamp[s*OFG_STAMP_W+:OFG_STAMP_W]     = stamp_q[s];
      assign ctx_frame[s*OFG_FRAME_W+:OFG_FRAME_W]     = frame_q[s];
      assign ctx_slot[s*OFG_SLOT_W+:OFG_SLOT_W]        = slot_q[s];
      assign ctx_rgroup[s*OFG_RGRP_W+:OFG_RGRP_W]      = rgroup_q[s];
    end
  endgenerate

  assign ctx_bank        = bank_q;
  assign ctx_mapped_seen = map_seen_q;
  assign ctx_decided     = decided_q;
  assign ctx_dec_abort   = dec_abort_q;
  assign ctx_mapped      = mapped_q;
  assign ctx_enable      = enable_q;

endmodule
