// ============================================================================
// ofg_fsb_ctx_fv.sv
// Formal harness of the fsb context ring
// ============================================================================

module ofg_fsb_ctx_fv (
    input wire        clk,
    input wire        rst_n,
    input wire        msg_alloc_valid,
    input wire        msg_alloc_bank,
    input wire [15:0] msg_alloc_epoch,
    input wire [ 5:0] msg_alloc_flags,
    input wire        cny_alloc_valid,
    input wire        cny_alloc_bank,
    input wire [15:0] cny_alloc_epoch,
    input wire        msg_end_valid,
    input wire [ 1:0] msg_end_ctx,
    input wire [ 5:0] msg_end_count,
    input wire [ 5:0] msg_end_flags,
    input wire        cny_end_valid,
    input wire [ 1:0] cny_end_ctx,
    input wire [ 6:0] cny_end_count,
    input wire [ 5:0] cny_end_flags,
    input wire        map_valid,
    input wire [ 1:0] map_ctx,
    input wire        map_mapped,
    input wire        done_valid,
    input wire [ 1:0] done_ctx,
    input wire [ 2:0] done_count,
    input wire [ 1:0] land_valid,
    input wire [ 3:0] land_ctx,
    input wire [ 7:0] land_count,
    input wire [ 3:0] cmp_busy,
    input wire [ 3:0] acc_busy,
    input wire        dec_valid,
    input wire [ 1:0] dec_ctx,
    input wire [ 1:0] dec_decision,
    input wire        dec_early,
    input wire        score_valid,
    input wire [ 1:0] score_ctx,
    input wire [ 3:0] beat_owed
);

  localparam integer CTX = 4;
  localparam integer CTX_W = 2;

  // ==========================================================================
  // Design
  // ==========================================================================
  wire              msg_alloc_ready;
  wire [ CTX_W-1:0] msg_alloc_ctx;
  wire              cny_alloc_ready;
  wire [ CTX_W-1:0] cny_alloc_ctx;
  wire              alloc_fire;
  wire [ CTX_W-1:0] alloc_ctx;
  wire              retire_fire;
  wire [ CTX_W-1:0] retire_ctx;
  wire [   CTX-1:0] ctx_bank;
  wire [CTX*16-1:0] ctx_epoch;
  wire              alloc_valid;
  wire [ CTX_W-1:0] alloc_valid_ctx;
  wire              alloc_valid_bank;
  wire              log_valid;
  wire [      15:0] log_epoch;
  wire              release_valid;
  wire              release_bank;
  wire              cny_done_valid;

  ofg_fsb_ctx #(
      .CTX  (CTX),
      .CTX_W(CTX_W)
  ) u_ctx (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .msg_fsb_alloc_valid    (msg_alloc_valid),
      .fsb_msg_alloc_ready    (msg_alloc_ready),
      .fsb_msg_alloc_ctx      (msg_alloc_ctx),
      .msg_fsb_alloc_bank     (msg_alloc_bank),
      .msg_fsb_alloc_epoch    (msg_alloc_epoch),
      .msg_fsb_alloc_seq      (32'd0),
      .msg_fsb_alloc_frame    (8'd0),
      .msg_fsb_alloc_stamp    (39'd0),
      .msg_fsb_alloc_flags    (msg_alloc_flags),
      .mdl_fsb_cny_alloc_valid(cny_alloc_valid),
      .fsb_mdl_cny_alloc_ready(cny_alloc_ready),
      .fsb_mdl_cny_alloc_ctx  (cny_alloc_ctx),
      .mdl_fsb_cny_alloc_bank (cny_alloc_bank),
      .mdl_fsb_cny_alloc_epoch(cny_alloc_epoch),
      .mdl_fsb_cny_alloc_seq  (32'd0),
      .msg_fsb_end_valid      (msg_end_valid),
      .msg_fsb_end_ctx        (msg_end_ctx),
      .msg_fsb_end_count      (msg_end_count),
      .msg_fsb_end_flags      (msg_end_flags),
      .mdl_fsb_cny_end_valid  (cny_end_valid),
      .mdl_fsb_cny_end_ctx    (cny_end_ctx),
      .mdl_fsb_cny_end_count  (cny_end_count),
      .mdl_fsb_cny_end_flags  (cny_end_flags),
      .ist_fsb_map_valid      (map_valid),
      .ist_fsb_map_ctx        (map_ctx),
      .ist_fsb_map_slot       (12'd0),
      .ist_fsb_map_mapped     (map_mapped),
      .ist_fsb_map_enable     (1'b1),
      .ist_fsb_map_rgroup     (6'd0),
      .ist_fsb_done_valid     (done_valid),
      .ist_fsb_done_ctx       (done_ctx),
      .ist_fsb_done_count     (done_count),
      .land_valid             (land_valid),
      .land_ctx               (land_ctx),
      .land_count             (land_count),
      .cmp_fsb_busy           (cmp_busy),
      .acc_fsb_busy           (acc_busy),
      .acc_fsb_dec_valid      (dec_valid),
      .acc_fsb_dec_ctx        (dec_ctx),
      .acc_fsb_dec_decision   (dec_decision),
      .acc_fsb_dec_early      (dec_early),
      .acc_fsb_dec_score      (24'd0),
      .acc_fsb_score_valid    (score_valid),
      .acc_fsb_score_ctx      (score_ctx),
      .acc_fsb_score          (24'd0),
      .fsb_acc_abort_valid    (),
      .fsb_acc_abort_ctx      (),
      .beat_owed              (beat_owed),
      .alloc_fire             (alloc_fire),
      .alloc_ctx              (alloc_ctx),
      .alloc_canary           (),
      .retire_fire            (retire_fire),
      .retire_ctx             (retire_ctx),
      .ctx_bank               (ctx_bank),
      .ctx_mapped_seen        (),
      .ctx_decided            (),
      .ctx_dec_abort          (),
      .ctx_decision           (),
      .ctx_dec_score          (),
      .ctx_flags              (),
      .ctx_seq                (),
      .ctx_epoch              (ctx_epoch),
      .ctx_stamp              (),
      .ctx_frame              (),
      .ctx_slot               (),
      .ctx_rgroup             (),
      .ctx_mapped             (),
      .ctx_enable             (),
      .fsb_ctx_alloc_valid    (alloc_valid),
      .fsb_ctx_alloc_ctx      (alloc_valid_ctx),
      .fsb_ctx_alloc_bank     (alloc_valid_bank),
      .fsb_ctx_alloc_live     (),
      .fsb_log_valid          (log_valid),
      .fsb_log_seq            (),
      .fsb_log_slot           (),
      .fsb_log_score          (),
      .fsb_log_decision       (),
      .fsb_log_flags          (),
      .fsb_log_epoch          (log_epoch),
      .fsb_log_cycle          (),
      .fsb_mdl_release_valid  (release_valid),
      .fsb_mdl_release_bank   (release_bank),
      .fsb_mdl_cny_done_valid (cny_done_valid),
      .fsb_mdl_cny_done_score (),
      .fsb_mdl_cny_done_abort ()
  );

  // ==========================================================================
  // Owner shadow
  // ==========================================================================
  // Every input is free. Each context records the bank and epoch it was
  // given at allocation, and whether it holds a bank for mdl.
  wire msg_alloc = msg_alloc_valid && msg_alloc_ready;
  wire cny_alloc = cny_alloc_valid && cny_alloc_ready;
  wire given_bank = msg_alloc ? msg_alloc_bank : cny_alloc_bank;
  wire [15:0] given_epoch = msg_alloc ? msg_alloc_epoch : cny_alloc_epoch;

  reg [CTX-1:0] held_q;
  reg [CTX-1:0] bank_q;
  reg [CTX-1:0] holds_q;
  reg [CTX-1:0] canary_q;
  reg [15:0] epoch_q[0:CTX-1];
  reg [CTX_W-1:0] oldest_q;
  reg [CTX_W-1:0] newest_q;
  reg released_q;
  reg released_bank_q;
  reg released_holds_q;
  reg released_canary_q;
  reg [15:0] released_epoch_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q     <= {CTX{1'b0}};
      oldest_q   <= {CTX_W{1'b0}};
      newest_q   <= {CTX_W{1'b0}};
      released_q <= 1'b0;
    end else begin
      released_q <= retire_fire;
      if (retire_fire) begin
        held_q[retire_ctx] <= 1'b0;
        oldest_q           <= oldest_q + 1'b1;
      end
      if (alloc_fire) begin
        held_q[alloc_ctx] <= 1'b1;
        newest_q          <= newest_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (alloc_fire) begin
      bank_q[alloc_ctx]   <= given_bank;
      epoch_q[alloc_ctx]  <= given_epoch;
      holds_q[alloc_ctx]  <= msg_alloc && !msg_alloc_flags[0];
      canary_q[alloc_ctx] <= cny_alloc;
    end
    released_bank_q   <= bank_q[retire_ctx];
    released_holds_q  <= holds_q[retire_ctx];
    released_canary_q <= canary_q[retire_ctx];
    released_epoch_q  <= epoch_q[retire_ctx];
  end

  wire [CTX_W:0] held_count = held_q[0] + held_q[1] + held_q[2] + held_q[3];

  // ==========================================================================
  // Properties
  // ==========================================================================
  reg init_q = 1'b1;

  always @(posedge clk) init_q <= 1'b0;

  integer c;

  always @(*) begin
    assume (rst_n == !init_q);
    if (!init_q) begin
      f_alloc_free : assert (!alloc_fire || !held_q[alloc_ctx]);
      f_alloc_newest : assert (!alloc_fire || alloc_ctx == newest_q);
      f_one_alloc : assert (!(msg_alloc && cny_alloc));
      f_release_held : assert (!retire_fire || (held_q[retire_ctx] && retire_ctx == oldest_q));
      f_alloc_pulse : assert (!alloc_valid || alloc_valid_bank == bank_q[alloc_valid_ctx]);
      f_release_bank :
      assert (!release_valid || (released_holds_q && release_bank == released_bank_q));
      f_release_owed : assert (!released_q || release_valid == released_holds_q);
      f_log_epoch : assert (!log_valid || (!released_canary_q && log_epoch == released_epoch_q));
      f_canary_done : assert (cny_done_valid == (released_q && released_canary_q));
      f_pointers : assert (alloc_ctx == newest_q && retire_ctx == oldest_q);
      f_ring :
      assert (held_count == {1'b0, newest_q - oldest_q} ||
                       (held_count == CTX[CTX_W:0] && newest_q == oldest_q));
      for (c = 0; c < CTX; c = c + 1) begin
        if (held_q[c]) begin
          assert (ctx_bank[c] == bank_q[c]);
          assert (ctx_epoch[16*c+:16] == epoch_q[c]);
        end
      end
    end
  end

endmodule
