// ============================================================================
// ofg_mdl_canary.v
// Canary vector reads, injection and score check
// ============================================================================

module ofg_mdl_canary (
    input wire clk,
    input wire rst_n,

    // command
    input  wire        start,
    input  wire        start_bank,
    input  wire [63:0] start_src,
    input  wire [15:0] start_count,
    input  wire [15:0] epoch,
    output wire        running,
    output wire        bank,
    output reg         done,
    output reg  [ 7:0] result,
    output reg  [15:0] mismatch_index,
    output reg  [23:0] mismatch_expected,
    output reg  [23:0] mismatch_score,
    output reg         mismatch_seen,
    output wire [15:0] checked,

    // receive activity and urgent commands
    input wire rx_busy,
    input wire urgent,

    // vector reads
    output wire         read_start,
    output wire [ 63:0] read_addr,
    output wire         read_discard,
    input  wire         reader_busy,
    input  wire [  1:0] reader_error,
    input  wire         beat_valid,
    output wire         beat_ready,
    input  wire [127:0] beat_data,

    // canary landing port of fsb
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
    input  wire         fsb_mdl_cny_done_abort
);

  `include "ofg_params.vh"
  `include "ofg_image.vh"
  `include "ofg_regs.vh"

  // ==========================================================================
  // Vector layout and limits
  // ==========================================================================
  localparam integer FEATURE_BEATS = OFG_FEATS / OFG_MSG_LAND;
  localparam integer VECTOR_BEATS = FEATURE_BEATS + 1;
  localparam integer VECTOR_BYTES = VECTOR_BEATS * 16;
  localparam integer BEAT_W = 4;
  localparam integer INDEX_W = 16;
  localparam integer SLOTS = 2;
  localparam integer LIVE = 2;
  localparam integer LIVE_W = 2;
  localparam integer IDLE_W = 3;

  // A vector starts only after this many receive-idle cycles, so the minimum
  // gap between two back-to-back frames never starts one that is abandoned.
  localparam [IDLE_W-1:0] IDLE_HOLD = 3'd4;

  localparam [1:0] RESP_SLVERR = 2'b10;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_ANNOUNCE = 2'd1;
  localparam [1:0] ST_ENDING = 2'd2;
  localparam [1:0] ST_DRAIN = 2'd3;

  localparam [BEAT_W-1:0] LAST_FEATURE_BEAT = FEATURE_BEATS[BEAT_W-1:0] - 4'd1;
  localparam [BEAT_W-1:0] SCORE_BEAT = FEATURE_BEATS[BEAT_W-1:0];
  localparam [BEAT_W-1:0] VECTOR_BEATS_B = VECTOR_BEATS[BEAT_W-1:0];
  localparam [63:0] VECTOR_STRIDE = {32'd0, VECTOR_BYTES[31:0]};

  // ==========================================================================
  // Run state
  // ==========================================================================
  reg                run_q;
  reg                bank_q;
  reg  [INDEX_W-1:0] count_q;
  reg                failed_q;
  reg                error_q;
  reg  [        7:0] error_code_q;
  reg  [INDEX_W-1:0] cursor_q;
  reg  [INDEX_W-1:0] checked_q;
  reg  [ LIVE_W-1:0] live_q;
  reg                stopped_q;

  // An urgent command halts the run from its first cycle. Comparisons of
  // that cycle still count, later ones do not.
  wire               halt = urgent | stopped_q;
  wire               stop_now = run_q & urgent & ~stopped_q;
  wire               stop = failed_q | error_q | halt;
  wire               read_error;

  // Running covers the status cycle, so no command is taken beside it.
  assign running = run_q | done;
  assign bank    = bank_q;

  // ==========================================================================
  // Vector reads
  // ==========================================================================
  // Each vector is one read of nine beats into a free slot, so no burst is
  // issued that the engine cannot take at once.
  reg  [       63:0] read_addr_q;
  reg  [INDEX_W-1:0] read_index_q;
  reg                read_open_q;
  reg                fill_slot_q;
  reg  [ BEAT_W-1:0] fill_beat_q;
  reg  [  SLOTS-1:0] slot_full_q;
  reg  [       23:0] slot_score_q                          [0:SLOTS-1];

  wire               beat_fire = beat_valid & beat_ready;
  wire               read_end = read_open_q & ~reader_busy;

  assign read_start = run_q & ~stop & ~read_open_q & ~reader_busy & (read_index_q != count_q) &
                      ~slot_full_q[fill_slot_q];
  assign read_addr = read_addr_q;
  assign read_error = read_open_q & (reader_error != 2'b00) & ~stopped_q;
  assign read_discard = stop_now & read_open_q;
  assign beat_ready = read_open_q;

  // ==========================================================================
  // Receive idle window
  // ==========================================================================
  reg [IDLE_W-1:0] idle_q;
  wire quiet = (idle_q == IDLE_HOLD);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= {IDLE_W{1'b0}};
    end else if (rx_busy) begin
      idle_q <= {IDLE_W{1'b0}};
    end else if (!quiet) begin
      idle_q <= idle_q + 3'd1;
    end
  end

  // ==========================================================================
  // Injection
  // ==========================================================================
  reg [1:0] stage_held_q;
  reg [2:0] ctx_q;
  reg [BEAT_W-1:0] beat_held_q;
  reg run_slot_q;
  reg [2:0] land_ctx_s1;
  reg land_s2;
  reg [2:0] land_ctx_s2;
  reg [127:0] land_value_s2;

  // fsb takes an announce in the cycle it is offered and reports it one
  // cycle later, because its arbitration with the live announce is too late
  // for this unit. The held stage and beat leave that announce out, and the
  // report adds it, so the stage and beat equal those of a same-cycle ready.
  wire land_s1 = fsb_mdl_cny_ann_taken;
  wire [BEAT_W-1:0] beat = beat_held_q + {{(BEAT_W - 1) {1'b0}}, land_s1};
  wire [1:0] stage = (land_s1 && (beat_held_q == LAST_FEATURE_BEAT)) ? ST_ENDING : stage_held_q;

  wire alloc_valid = run_q & ~stop & (stage == ST_IDLE) & slot_full_q[run_slot_q] & quiet &
                     (live_q != LIVE[LIVE_W-1:0]) & (cursor_q != count_q);
  wire alloc_fire = alloc_valid & fsb_mdl_cny_alloc_ready;
  wire ann_valid = (stage == ST_ANNOUNCE) & quiet & ~halt;
  wire end_valid = ((stage == ST_ENDING) | (stage == ST_DRAIN)) & ~land_s1 & ~land_s2;
  wire end_abort = (stage == ST_DRAIN);

  assign mdl_fsb_cny_alloc_valid = alloc_valid;
  assign mdl_fsb_cny_alloc_bank  = bank_q;
  assign mdl_fsb_cny_alloc_epoch = epoch;
  assign mdl_fsb_cny_alloc_seq   = {16'd0, cursor_q};

  // features 8b to 8b+7 in beat b
  genvar lane;
  generate
    for (lane = 0; lane < OFG_MSG_LAND; lane = lane + 1) begin : g_feat
      assign mdl_fsb_cny_ann_feat[lane*OFG_FEAT_ID_W+:OFG_FEAT_ID_W] = {beat[2:0], lane[2:0]};
    end
  endgenerate

  assign mdl_fsb_cny_ann_valid  = ann_valid;
  assign mdl_fsb_cny_ann_ctx    = ctx_q;
  assign mdl_fsb_cny_ann_mask   = {OFG_MSG_LAND{1'b1}};

  assign mdl_fsb_cny_land_valid = land_s2;
  assign mdl_fsb_cny_land_ctx   = land_ctx_s2;
  assign mdl_fsb_cny_land_mask  = {OFG_MSG_LAND{1'b1}};
  assign mdl_fsb_cny_land_value = land_value_s2;

  assign mdl_fsb_cny_end_valid  = end_valid;
  assign mdl_fsb_cny_end_ctx    = ctx_q;
  assign mdl_fsb_cny_end_count  = {beat[3:0], 3'd0};
  assign mdl_fsb_cny_end_flags  = end_abort ? (6'd1 << OFG_FLAG_ABORT) : 6'd0;

  // ==========================================================================
  // Vector buffer
  // ==========================================================================
  wire [127:0] buffer_rd_data;

  ofg_ram_1r1w #(
      .WIDTH (128),
      .DEPTH (SLOTS * 8),
      .ADDR_W(4)
  ) u_buffer (
      .clk    (clk),
      .rd_en  (stage == ST_ANNOUNCE),
      .rd_addr({run_slot_q, beat[2:0]}),
      .rd_data(buffer_rd_data),
      .wr_en  (beat_fire && (fill_beat_q != SCORE_BEAT)),
      .wr_addr({fill_slot_q, fill_beat_q[2:0]}),
      .wr_data(beat_data)
  );

  // ==========================================================================
  // Vector contexts in fsb, in allocation order
  // ==========================================================================
  reg  [INDEX_W-1:0] live_index_q                                                      [0:LIVE-1];
  reg  [       23:0] live_expect_q                                                     [0:LIVE-1];
  reg  [   LIVE-1:0] live_aborted_q;
  reg                live_wr_q;
  reg                live_rd_q;

  wire               head_aborted = live_aborted_q[live_rd_q];
  wire               head_match = (fsb_mdl_cny_done_score == live_expect_q[live_rd_q]);
  wire               head_check = fsb_mdl_cny_done_valid & ~head_aborted & ~stopped_q;
  wire               end_fire = end_valid;

  always @(posedge clk) begin
    if (land_s1) begin
      land_value_s2 <= buffer_rd_data;
    end
    if (alloc_fire) begin
      live_index_q[live_wr_q]  <= cursor_q;
      live_expect_q[live_wr_q] <= slot_score_q[run_slot_q];
    end
  end

  // ==========================================================================
  // Run completion
  // ==========================================================================
  wire finish = run_q & (stage == ST_IDLE) & (live_q == {LIVE_W{1'b0}}) & ~read_open_q &
                (stop | (checked_q == count_q));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q             <= 1'b0;
      bank_q            <= 1'b0;
      count_q           <= {INDEX_W{1'b0}};
      failed_q          <= 1'b0;
      error_q           <= 1'b0;
      error_code_q      <= OFG_ST_OK;
      cursor_q          <= {INDEX_W{1'b0}};
      checked_q         <= {INDEX_W{1'b0}};
      live_q            <= {LIVE_W{1'b0}};
      stopped_q         <= 1'b0;
      read_addr_q       <= 64'd0;
      read_index_q      <= {INDEX_W{1'b0}};
      read_open_q       <= 1'b0;
      fill_slot_q       <= 1'b0;
      fill_beat_q       <= {BEAT_W{1'b0}};
      slot_full_q       <= {SLOTS{1'b0}};
      slot_score_q[0]   <= 24'd0;
      slot_score_q[1]   <= 24'd0;
      stage_held_q      <= ST_IDLE;
      ctx_q             <= 3'd0;
      beat_held_q       <= {BEAT_W{1'b0}};
      run_slot_q        <= 1'b0;
      land_ctx_s1       <= 3'd0;
      land_s2           <= 1'b0;
      land_ctx_s2       <= 3'd0;
      live_aborted_q    <= {LIVE{1'b0}};
      live_wr_q         <= 1'b0;
      live_rd_q         <= 1'b0;
      done              <= 1'b0;
      result            <= OFG_ST_OK;
      mismatch_index    <= {INDEX_W{1'b0}};
      mismatch_expected <= 24'd0;
      mismatch_score    <= 24'd0;
      mismatch_seen     <= 1'b0;
    end else begin
      done <= 1'b0;

      // command start
      if (start) begin
        run_q             <= 1'b1;
        bank_q            <= start_bank;
        count_q           <= start_count;
        failed_q          <= 1'b0;
        error_q           <= 1'b0;
        cursor_q          <= {INDEX_W{1'b0}};
        checked_q         <= {INDEX_W{1'b0}};
        stopped_q         <= urgent;
        read_addr_q       <= start_src;
        read_index_q      <= {INDEX_W{1'b0}};
        fill_slot_q       <= 1'b0;
        run_slot_q        <= 1'b0;
        slot_full_q       <= {SLOTS{1'b0}};
        mismatch_index    <= {INDEX_W{1'b0}};
        mismatch_expected <= 24'd0;
        mismatch_score    <= 24'd0;
        mismatch_seen     <= 1'b0;
      end

      // vector read
      if (read_start) begin
        read_open_q <= 1'b1;
        fill_beat_q <= {BEAT_W{1'b0}};
        read_addr_q <= read_addr_q + VECTOR_STRIDE;
      end
      if (beat_fire) begin
        fill_beat_q <= fill_beat_q + 4'd1;
        if (fill_beat_q == SCORE_BEAT) begin
          slot_score_q[fill_slot_q] <= beat_data[23:0];
        end
      end
      if (stop_now) begin
        stopped_q <= 1'b1;
      end

      // An error response seen by the stop cycle still decides the result.
      if ((read_end | stop_now) & read_error) begin
        if (!error_q) begin
          error_code_q <= (reader_error == RESP_SLVERR) ? OFG_LD_SLVERR : OFG_LD_DECERR;
        end
        error_q <= 1'b1;
      end
      if (read_end) begin
        read_open_q <= 1'b0;
        if ((reader_error == 2'b00) && !halt && (fill_beat_q == VECTOR_BEATS_B)) begin
          slot_full_q[fill_slot_q] <= 1'b1;
          fill_slot_q              <= ~fill_slot_q;
          read_index_q             <= read_index_q + 16'd1;
        end
      end

      // announce and landing pipeline
      land_ctx_s1  <= ctx_q;
      land_s2      <= land_s1;
      land_ctx_s2  <= land_ctx_s1;

      stage_held_q <= stage;
      beat_held_q  <= beat;
      case (stage)
        ST_IDLE: begin
          if (alloc_fire) begin
            stage_held_q <= ST_ANNOUNCE;
            ctx_q        <= fsb_mdl_cny_alloc_ctx;
            beat_held_q  <= {BEAT_W{1'b0}};
          end
        end
        ST_ANNOUNCE: begin
          if (!quiet || halt) begin
            stage_held_q <= ST_DRAIN;
          end
        end
        default: begin
          if (end_fire) begin
            stage_held_q <= ST_IDLE;
          end
        end
      endcase

      // Vector end
      // An abandoned vector keeps its slot and runs again.
      if (end_fire && !end_abort) begin
        cursor_q                <= cursor_q + 16'd1;
        slot_full_q[run_slot_q] <= 1'b0;
        run_slot_q              <= ~run_slot_q;
      end

      // vector contexts
      if (alloc_fire) begin
        live_aborted_q[live_wr_q] <= 1'b0;
        live_wr_q                 <= ~live_wr_q;
      end
      if (end_fire && end_abort) begin
        live_aborted_q[~live_wr_q] <= 1'b1;
      end
      if (fsb_mdl_cny_done_valid) begin
        live_rd_q <= ~live_rd_q;
      end
      case ({
        alloc_fire, fsb_mdl_cny_done_valid
      })
        2'b10:   live_q <= live_q + 2'd1;
        2'b01:   live_q <= live_q - 2'd1;
        default: live_q <= live_q;
      endcase

      // score check
      if (head_check) begin
        checked_q <= checked_q + 16'd1;
        if (!head_match && !failed_q) begin
          failed_q          <= 1'b1;
          mismatch_seen     <= 1'b1;
          mismatch_index    <= live_index_q[live_rd_q];
          mismatch_expected <= live_expect_q[live_rd_q];
          mismatch_score    <= fsb_mdl_cny_done_score;
        end
      end

      // status, a mismatch ahead of a later read error
      if (finish) begin
        run_q <= 1'b0;
        done  <= 1'b1;
        if (failed_q) begin
          result <= OFG_ST_MISMATCH;
        end else if (error_q) begin
          result <= error_code_q;
        end else if (checked_q == count_q) begin
          result <= OFG_ST_OK;
        end else begin
          result <= OFG_ST_STOPPED;
        end
      end
    end
  end

  assign checked = checked_q;

  // The done carries fsb's own abort mark, which the checker compares with
  // the vector's record.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_done_abort = fsb_mdl_cny_done_abort;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
