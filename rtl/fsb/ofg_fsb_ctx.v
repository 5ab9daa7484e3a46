// ============================================================================
// ofg_fsb_ctx.v
// Message contexts, completion and retire stream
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
    msg_fsb_end_valid,
    msg_fsb_end_ctx,
    msg_fsb_end_count,
    msg_fsb_end_flags,
    msg_fsb_eof_valid,
    fsb_msg_eof_ready,
    msg_fsb_eof_frame,
    msg_fsb_eof_ok,
    ist_fsb_done_valid,
    ist_fsb_done_ctx,
    ist_fsb_done_count,
    ist_fsb_done_slot,
    ist_fsb_done_mapped,
    ist_fsb_done_enable,
    ist_fsb_done_rgroup,
    land_valid,
    land_ctx,
    land_count,
    queue_busy,
    cmp_fsb_busy,
    acc_fsb_busy,
    acc_fsb_done,
    oldest_ctx,
    ctx_bank,
    fsb_ctx_alloc_valid,
    fsb_ctx_alloc_ctx,
    fsb_ctx_alloc_bank,
    fsb_ctx_alloc_live,
    fsb_acc_ret_valid,
    fsb_acc_ret_kind,
    fsb_acc_ret_ctx,
    fsb_acc_ret_bank,
    fsb_acc_ret_seq,
    fsb_acc_ret_slot,
    fsb_acc_ret_rgroup,
    fsb_acc_ret_mapped,
    fsb_acc_ret_enable,
    fsb_acc_ret_flags,
    fsb_acc_ret_epoch,
    fsb_acc_ret_stamp,
    fsb_acc_ret_frame,
    fsb_acc_ret_ok,
    fsb_mdl_release_valid,
    fsb_mdl_release_bank
);

  `include "ofg_params.vh"

  parameter integer EOF_DEPTH = 4;

  localparam integer TOTAL_W = OFG_CTX_W + 1;
  localparam integer EOF_PTR_W = $clog2(EOF_DEPTH);
  localparam integer EOF_CNT_W = $clog2(EOF_DEPTH + 1);
  localparam integer NEED_W = OFG_TPL_COUNT_W + 1;
  localparam integer IST_COUNT_W = 3;

  localparam [TOTAL_W-1:0] CTX_TOTAL = OFG_CTX[TOTAL_W-1:0];
  localparam [TOTAL_W-1:0] ONE_CTX = 1;
  localparam [EOF_CNT_W-1:0] EOF_FULL = EOF_DEPTH[EOF_CNT_W-1:0];
  localparam [EOF_CNT_W-1:0] ONE_EOF = 1;
  localparam [OFG_FLAGS_W-1:0] RESOLVED_FLAGS =
      (1 << OFG_FLAG_NO_MODEL) | (1 << OFG_FLAG_UNKNOWN) | (1 << OFG_FLAG_ABORT);

  input wire clk;
  input wire rst_n;

  // allocation
  input wire msg_fsb_alloc_valid;
  output wire fsb_msg_alloc_ready;
  output wire [OFG_CTX_W-1:0] fsb_msg_alloc_ctx;
  input wire msg_fsb_alloc_bank;
  input wire [OFG_EPOCH_W-1:0] msg_fsb_alloc_epoch;
  input wire [OFG_SEQ_W-1:0] msg_fsb_alloc_seq;
  input wire [OFG_FRAME_W-1:0] msg_fsb_alloc_frame;
  input wire [OFG_STAMP_W-1:0] msg_fsb_alloc_stamp;
  input wire [OFG_FLAGS_W-1:0] msg_fsb_alloc_flags;

  // message end and frame end
  input wire msg_fsb_end_valid;
  input wire [OFG_CTX_W-1:0] msg_fsb_end_ctx;
  input wire [OFG_TPL_COUNT_W-1:0] msg_fsb_end_count;
  input wire [OFG_FLAGS_W-1:0] msg_fsb_end_flags;
  input wire msg_fsb_eof_valid;
  output wire fsb_msg_eof_ready;
  input wire [OFG_FRAME_W-1:0] msg_fsb_eof_frame;
  input wire msg_fsb_eof_ok;

  // instrument state done
  input wire ist_fsb_done_valid;
  input wire [OFG_CTX_W-1:0] ist_fsb_done_ctx;
  input wire [IST_COUNT_W-1:0] ist_fsb_done_count;
  input wire [OFG_SLOT_W-1:0] ist_fsb_done_slot;
  input wire ist_fsb_done_mapped;
  input wire ist_fsb_done_enable;
  input wire [OFG_RGRP_W-1:0] ist_fsb_done_rgroup;

  // landing count
  input wire land_valid;
  input wire [OFG_CTX_W-1:0] land_ctx;
  input wire [2:0] land_count;

  // drain state
  input wire [OFG_CTX-1:0] queue_busy;
  input wire [OFG_CTX-1:0] cmp_fsb_busy;
  input wire [OFG_CTX-1:0] acc_fsb_busy;
  input wire [OFG_CTX-1:0] acc_fsb_done;

  // context state to the landing port
  output wire [OFG_CTX_W-1:0] oldest_ctx;
  output wire [OFG_CTX-1:0] ctx_bank;

  // allocation pulse
  output reg fsb_ctx_alloc_valid;
  output reg [OFG_CTX_W-1:0] fsb_ctx_alloc_ctx;
  output reg fsb_ctx_alloc_bank;
  output reg fsb_ctx_alloc_live;

  // retire stream
  output reg fsb_acc_ret_valid;
  output reg fsb_acc_ret_kind;
  output reg [OFG_CTX_W-1:0] fsb_acc_ret_ctx;
  output reg fsb_acc_ret_bank;
  output reg [OFG_SEQ_W-1:0] fsb_acc_ret_seq;
  output reg [OFG_SLOT_W-1:0] fsb_acc_ret_slot;
  output reg [OFG_RGRP_W-1:0] fsb_acc_ret_rgroup;
  output reg fsb_acc_ret_mapped;
  output reg fsb_acc_ret_enable;
  output reg [OFG_FLAGS_W-1:0] fsb_acc_ret_flags;
  output reg [OFG_EPOCH_W-1:0] fsb_acc_ret_epoch;
  output reg [OFG_STAMP_W-1:0] fsb_acc_ret_stamp;
  output reg [OFG_FRAME_W-1:0] fsb_acc_ret_frame;
  output reg fsb_acc_ret_ok;
  output reg fsb_mdl_release_valid;
  output reg fsb_mdl_release_bank;

  // ==========================================================================
  // Context table
  // ==========================================================================
  reg  [        OFG_CTX-1:0] bank_q;
  reg  [        OFG_CTX-1:0] live_q;
  reg  [        OFG_CTX-1:0] armed_q;
  reg  [        OFG_CTX-1:0] end_seen_q;
  reg  [        OFG_CTX-1:0] done_seen_q;
  reg  [        OFG_CTX-1:0] mapped_q;
  reg  [        OFG_CTX-1:0] enable_q;
  reg  [    OFG_EPOCH_W-1:0] epoch_q                                     [0:OFG_CTX-1];
  reg  [      OFG_SEQ_W-1:0] seq_q                                       [0:OFG_CTX-1];
  reg  [    OFG_FRAME_W-1:0] frame_q                                     [0:OFG_CTX-1];
  reg  [    OFG_STAMP_W-1:0] stamp_q                                     [0:OFG_CTX-1];
  reg  [    OFG_FLAGS_W-1:0] flags_q                                     [0:OFG_CTX-1];
  reg  [     OFG_SLOT_W-1:0] slot_q                                      [0:OFG_CTX-1];
  reg  [     OFG_RGRP_W-1:0] rgroup_q                                    [0:OFG_CTX-1];
  reg  [OFG_TPL_COUNT_W-1:0] msg_count_q                                 [0:OFG_CTX-1];
  reg  [    IST_COUNT_W-1:0] ist_count_q                                 [0:OFG_CTX-1];
  reg  [         NEED_W-1:0] landed_q                                    [0:OFG_CTX-1];

  // allocation and retire totals, modulo twice the context count
  reg  [        TOTAL_W-1:0] alloc_total_q;
  reg  [        TOTAL_W-1:0] retire_total_q;
  reg                        run_q;

  wire [        TOTAL_W-1:0] live_count = alloc_total_q - retire_total_q;
  wire [      OFG_CTX_W-1:0] alloc_ctx = alloc_total_q[OFG_CTX_W-1:0];
  wire [      OFG_CTX_W-1:0] retire_ctx = retire_total_q[OFG_CTX_W-1:0];

  assign fsb_msg_alloc_ready = run_q & (live_count != CTX_TOTAL);
  assign fsb_msg_alloc_ctx   = alloc_ctx;
  assign oldest_ctx          = retire_ctx;
  assign ctx_bank            = bank_q;

  wire                   alloc_fire = msg_fsb_alloc_valid & fsb_msg_alloc_ready;

  // ==========================================================================
  // Frame-end FIFO
  // ==========================================================================
  reg  [OFG_FRAME_W-1:0] eof_frame_q                                            [0:EOF_DEPTH-1];
  reg                    eof_ok_q                                               [0:EOF_DEPTH-1];
  reg  [    TOTAL_W-1:0] eof_mark_q                                             [0:EOF_DEPTH-1];
  reg  [  EOF_PTR_W-1:0] eof_rd_q;
  reg  [  EOF_PTR_W-1:0] eof_wr_q;
  reg  [  EOF_CNT_W-1:0] eof_count_q;

  assign fsb_msg_eof_ready = run_q & (eof_count_q != EOF_FULL);

  wire eof_push = msg_fsb_eof_valid & fsb_msg_eof_ready;

  // A frame end waits for every context allocated before it. An allocation
  // in the same cycle as the frame end belongs to the next frame.
  wire eof_due = (eof_count_q != {EOF_CNT_W{1'b0}}) && (eof_mark_q[eof_rd_q] == retire_total_q);

  // ==========================================================================
  // Completion of the oldest context
  // ==========================================================================
  wire [NEED_W-1:0] need = {1'b0, msg_count_q[retire_ctx]} +
                           {{(NEED_W - IST_COUNT_W) {1'b0}}, ist_count_q[retire_ctx]};
  wire counts_met = end_seen_q[retire_ctx] & done_seen_q[retire_ctx] &
                    (landed_q[retire_ctx] == need);

  // acc clears its done bit on the allocation pulse, so the bit is ignored
  // until the pulse has been seen.
  wire resolved = (armed_q[retire_ctx] & acc_fsb_done[retire_ctx]) |
                  (|(flags_q[retire_ctx] & RESOLVED_FLAGS));
  wire drained = ~queue_busy[retire_ctx] & ~cmp_fsb_busy[retire_ctx] & ~acc_fsb_busy[retire_ctx];
  wire oldest_live = (live_count != {TOTAL_W{1'b0}});
  wire complete = oldest_live & counts_met & resolved & drained;

  wire retire_decision = complete & ~eof_due;
  wire retire_eof = eof_due;

  // ==========================================================================
  // Totals and FIFO pointers
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q          <= 1'b0;
      alloc_total_q  <= {TOTAL_W{1'b0}};
      retire_total_q <= {TOTAL_W{1'b0}};
      eof_rd_q       <= {EOF_PTR_W{1'b0}};
      eof_wr_q       <= {EOF_PTR_W{1'b0}};
      eof_count_q    <= {EOF_CNT_W{1'b0}};
    end else begin
      run_q <= 1'b1;
      if (alloc_fire) begin
        alloc_total_q <= alloc_total_q + ONE_CTX;
      end
      if (retire_decision) begin
        retire_total_q <= retire_total_q + ONE_CTX;
      end
      if (eof_push) begin
        eof_wr_q <= eof_wr_q + 1'b1;
      end
      if (retire_eof) begin
        eof_rd_q <= eof_rd_q + 1'b1;
      end
      if (eof_push && !retire_eof) begin
        eof_count_q <= eof_count_q + ONE_EOF;
      end else if (!eof_push && retire_eof) begin
        eof_count_q <= eof_count_q - ONE_EOF;
      end
    end
  end

  always @(posedge clk) begin
    if (eof_push) begin
      eof_frame_q[eof_wr_q] <= msg_fsb_eof_frame;
      eof_ok_q[eof_wr_q]    <= msg_fsb_eof_ok;
      eof_mark_q[eof_wr_q]  <= alloc_total_q;
    end
  end

  // ==========================================================================
  // Flags from message end and instrument lookup
  // ==========================================================================
  reg [OFG_FLAGS_W-1:0] flags_add[0:OFG_CTX-1];
  integer k;

  always @(*) begin
    for (k = 0; k < OFG_CTX; k = k + 1) begin
      flags_add[k] = {OFG_FLAGS_W{1'b0}};
      if (msg_fsb_end_valid && msg_fsb_end_ctx == k[OFG_CTX_W-1:0]) begin
        flags_add[k] = msg_fsb_end_flags;
      end
      if (ist_fsb_done_valid && ist_fsb_done_ctx == k[OFG_CTX_W-1:0] &&
          !ist_fsb_done_mapped && !flags_q[k][OFG_FLAG_CANARY]) begin
        flags_add[k][OFG_FLAG_UNMAPPED] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Context control state
  // ==========================================================================
  integer c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_q      <= {OFG_CTX{1'b0}};
      live_q      <= {OFG_CTX{1'b0}};
      armed_q     <= {OFG_CTX{1'b0}};
      end_seen_q  <= {OFG_CTX{1'b0}};
      done_seen_q <= {OFG_CTX{1'b0}};
      mapped_q    <= {OFG_CTX{1'b0}};
      enable_q    <= {OFG_CTX{1'b0}};
      for (c = 0; c < OFG_CTX; c = c + 1) begin
        flags_q[c]     <= {OFG_FLAGS_W{1'b0}};
        msg_count_q[c] <= {OFG_TPL_COUNT_W{1'b0}};
        ist_count_q[c] <= {IST_COUNT_W{1'b0}};
        landed_q[c]    <= {NEED_W{1'b0}};
      end
    end else begin
      for (c = 0; c < OFG_CTX; c = c + 1) begin
        if (alloc_fire && alloc_ctx == c[OFG_CTX_W-1:0]) begin
          bank_q[c]      <= msg_fsb_alloc_bank;
          live_q[c]      <= ~msg_fsb_alloc_flags[OFG_FLAG_NO_MODEL];
          armed_q[c]     <= 1'b0;
          end_seen_q[c]  <= 1'b0;
          done_seen_q[c] <= 1'b0;
          mapped_q[c]    <= 1'b0;
          enable_q[c]    <= 1'b0;
          flags_q[c]     <= msg_fsb_alloc_flags;
          msg_count_q[c] <= {OFG_TPL_COUNT_W{1'b0}};
          ist_count_q[c] <= {IST_COUNT_W{1'b0}};
          landed_q[c]    <= {NEED_W{1'b0}};
        end else begin
          if (fsb_ctx_alloc_valid && fsb_ctx_alloc_ctx == c[OFG_CTX_W-1:0]) begin
            armed_q[c] <= 1'b1;
          end
          if (msg_fsb_end_valid && msg_fsb_end_ctx == c[OFG_CTX_W-1:0]) begin
            end_seen_q[c]  <= 1'b1;
            msg_count_q[c] <= msg_fsb_end_count;
          end
          if (ist_fsb_done_valid && ist_fsb_done_ctx == c[OFG_CTX_W-1:0]) begin
            done_seen_q[c] <= 1'b1;
            ist_count_q[c] <= ist_fsb_done_count;
            mapped_q[c]    <= ist_fsb_done_mapped;
            enable_q[c]    <= ist_fsb_done_enable;
          end
          flags_q[c] <= flags_q[c] | flags_add[c];
          if (land_valid && land_ctx == c[OFG_CTX_W-1:0]) begin
            landed_q[c] <= landed_q[c] + {{(NEED_W - 3) {1'b0}}, land_count};
          end
        end
      end
    end
  end

  // ==========================================================================
  // Context payload
  // ==========================================================================
  always @(posedge clk) begin
    if (alloc_fire) begin
      epoch_q[alloc_ctx] <= msg_fsb_alloc_epoch;
      seq_q[alloc_ctx]   <= msg_fsb_alloc_seq;
      frame_q[alloc_ctx] <= msg_fsb_alloc_frame;
      stamp_q[alloc_ctx] <= msg_fsb_alloc_stamp;
    end
    if (ist_fsb_done_valid) begin
      slot_q[ist_fsb_done_ctx]   <= ist_fsb_done_slot;
      rgroup_q[ist_fsb_done_ctx] <= ist_fsb_done_rgroup;
    end
  end

  // ==========================================================================
  // Allocation pulse
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsb_ctx_alloc_valid <= 1'b0;
      fsb_ctx_alloc_ctx   <= {OFG_CTX_W{1'b0}};
      fsb_ctx_alloc_bank  <= 1'b0;
      fsb_ctx_alloc_live  <= 1'b0;
    end else begin
      fsb_ctx_alloc_valid <= alloc_fire;
      fsb_ctx_alloc_ctx   <= alloc_ctx;
      fsb_ctx_alloc_bank  <= msg_fsb_alloc_bank;
      fsb_ctx_alloc_live  <= ~msg_fsb_alloc_flags[OFG_FLAG_NO_MODEL];
    end
  end

  // ==========================================================================
  // Retire stream
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsb_acc_ret_valid     <= 1'b0;
      fsb_acc_ret_kind      <= OFG_RET_DECISION;
      fsb_acc_ret_ctx       <= {OFG_CTX_W{1'b0}};
      fsb_acc_ret_bank      <= 1'b0;
      fsb_acc_ret_seq       <= {OFG_SEQ_W{1'b0}};
      fsb_acc_ret_slot      <= {OFG_SLOT_W{1'b0}};
      fsb_acc_ret_rgroup    <= {OFG_RGRP_W{1'b0}};
      fsb_acc_ret_mapped    <= 1'b0;
      fsb_acc_ret_enable    <= 1'b0;
      fsb_acc_ret_flags     <= {OFG_FLAGS_W{1'b0}};
      fsb_acc_ret_epoch     <= {OFG_EPOCH_W{1'b0}};
      fsb_acc_ret_stamp     <= {OFG_STAMP_W{1'b0}};
      fsb_acc_ret_frame     <= {OFG_FRAME_W{1'b0}};
      fsb_acc_ret_ok        <= 1'b0;
      fsb_mdl_release_valid <= 1'b0;
      fsb_mdl_release_bank  <= 1'b0;
    end else begin
      fsb_acc_ret_valid     <= retire_decision | retire_eof;
      fsb_acc_ret_kind      <= retire_eof ? OFG_RET_FRAME_END : OFG_RET_DECISION;
      fsb_acc_ret_ctx       <= retire_ctx;
      fsb_acc_ret_bank      <= bank_q[retire_ctx];
      fsb_acc_ret_seq       <= seq_q[retire_ctx];
      fsb_acc_ret_slot      <= slot_q[retire_ctx];
      fsb_acc_ret_rgroup    <= rgroup_q[retire_ctx];
      fsb_acc_ret_mapped    <= mapped_q[retire_ctx];
      fsb_acc_ret_enable    <= enable_q[retire_ctx];
      fsb_acc_ret_flags     <= flags_q[retire_ctx];
      fsb_acc_ret_epoch     <= epoch_q[retire_ctx];
      fsb_acc_ret_stamp     <= stamp_q[retire_ctx];
      fsb_acc_ret_frame     <= retire_eof ? eof_frame_q[eof_rd_q] : frame_q[retire_ctx];
      fsb_acc_ret_ok        <= retire_eof & eof_ok_q[eof_rd_q];
      fsb_mdl_release_valid <= retire_decision & live_q[retire_ctx];
      fsb_mdl_release_bank  <= bank_q[retire_ctx];
    end
  end

endmodule
