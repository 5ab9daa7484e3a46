// ============================================================================
// ofg_fsb_chk.sv
// Bound assertions for the feature scoreboard
// ============================================================================

module ofg_fsb_chk #(
    parameter int GROUPS    = 16,
    parameter int CTX       = 8,
    parameter int CTX_W     = 3,
    parameter int EOF_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    // allocation
    input logic             msg_fsb_alloc_valid,
    input logic             fsb_msg_alloc_ready,
    input logic [CTX_W-1:0] fsb_msg_alloc_ctx,
    input logic             msg_fsb_alloc_bank,
    input logic [     15:0] msg_fsb_alloc_epoch,
    input logic [     31:0] msg_fsb_alloc_seq,
    input logic [      5:0] msg_fsb_alloc_flags,
    input logic             mdl_fsb_cny_alloc_valid,
    input logic             fsb_mdl_cny_alloc_ready,
    input logic [CTX_W-1:0] fsb_mdl_cny_alloc_ctx,
    input logic             mdl_fsb_cny_alloc_bank,
    input logic [     15:0] mdl_fsb_cny_alloc_epoch,

    // landing port 0
    input logic             msg_fsb_ann_open,
    input logic             fsb_msg_ann_ready,
    input logic [CTX_W-1:0] msg_fsb_ann_ctx,
    input logic [      7:0] msg_fsb_ann_now,
    input logic [      7:0] msg_fsb_ann_wait,
    input logic [     23:0] msg_fsb_ann_lane,
    input logic             msg_fsb_ann_rx,
    input logic [      3:0] rx_msg_bytes,
    input logic             mdl_fsb_cny_ann_valid,
    input logic [     47:0] msg_fsb_ann_feat,
    input logic             msg_fsb_land_valid,
    input logic [CTX_W-1:0] msg_fsb_land_ctx,
    input logic [      7:0] msg_fsb_land_mask,
    input logic             fsb_mdl_cny_ann_taken,
    input logic [CTX_W-1:0] mdl_fsb_cny_ann_ctx,
    input logic [      7:0] mdl_fsb_cny_ann_mask,
    input logic [     47:0] mdl_fsb_cny_ann_feat,
    input logic             mdl_fsb_cny_land_valid,
    input logic [CTX_W-1:0] mdl_fsb_cny_land_ctx,
    input logic [      7:0] mdl_fsb_cny_land_mask,

    // landing port 1
    input logic             fsb_ist_ann_ready,
    input logic [CTX_W-1:0] ist_fsb_ann_ctx,
    input logic [      5:0] ist_fsb_ann_mask,
    input logic [     35:0] ist_fsb_ann_feat,
    input logic             ist_fsb_land_valid,
    input logic [CTX_W-1:0] ist_fsb_land_ctx,
    input logic [      5:0] ist_fsb_land_mask,

    // end events and map results
    input logic             msg_fsb_end_valid,
    input logic [CTX_W-1:0] msg_fsb_end_ctx,
    input logic [      5:0] msg_fsb_end_count,
    input logic [      5:0] msg_fsb_end_flags,
    input logic             mdl_fsb_cny_end_valid,
    input logic [CTX_W-1:0] mdl_fsb_cny_end_ctx,
    input logic [      6:0] mdl_fsb_cny_end_count,
    input logic [      5:0] mdl_fsb_cny_end_flags,
    input logic             msg_fsb_eof_valid,
    input logic             fsb_msg_eof_ready,
    input logic [      7:0] msg_fsb_eof_frame,
    input logic             msg_fsb_eof_ok,
    input logic             ist_fsb_map_valid,
    input logic [CTX_W-1:0] ist_fsb_map_ctx,
    input logic             ist_fsb_map_mapped,
    input logic             ist_fsb_done_valid,
    input logic [CTX_W-1:0] ist_fsb_done_ctx,
    input logic [      2:0] ist_fsb_done_count,

    // group landing queues
    input logic [            1:0] fsb_cmp_push_valid,
    input logic [    2*CTX_W-1:0] fsb_cmp_push_ctx,
    input logic [            1:0] fsb_cmp_push_bank,
    input logic                   fsb_cmp_push_cny,
    input logic [16*GROUPS*7-1:0] fsb_cmp_push_start,
    input logic [16*GROUPS*8-1:0] fsb_cmp_push_len,
    input logic                   cmp_fsb_ready,
    input logic [        CTX-1:0] cmp_fsb_busy,

    // acc
    input logic [  CTX-1:0] acc_fsb_busy,
    input logic             acc_fsb_dec_valid,
    input logic [CTX_W-1:0] acc_fsb_dec_ctx,
    input logic [      1:0] acc_fsb_dec_decision,
    input logic             acc_fsb_dec_early,
    input logic             acc_fsb_score_valid,
    input logic [CTX_W-1:0] acc_fsb_score_ctx,
    input logic [     23:0] acc_fsb_score,
    input logic             fsb_acc_abort_valid,
    input logic [CTX_W-1:0] fsb_acc_abort_ctx,

    // decision stream
    input logic        fsb_trg_valid,
    input logic        fsb_trg_kind,
    input logic [ 1:0] fsb_trg_decision,
    input logic [31:0] fsb_trg_seq,
    input logic [ 7:0] fsb_trg_frame,
    input logic        fsb_trg_ok,

    // retire stream and releases
    input logic        fsb_log_valid,
    input logic [31:0] fsb_log_seq,
    input logic [23:0] fsb_log_score,
    input logic [ 1:0] fsb_log_decision,
    input logic [ 5:0] fsb_log_flags,
    input logic [15:0] fsb_log_epoch,
    input logic        fsb_mdl_release_valid,
    input logic        fsb_mdl_release_bank,
    input logic        fsb_mdl_cny_done_valid,
    input logic        fsb_mdl_cny_done_abort,

    // profile writes
    input logic         mdl_pw_valid,
    input logic [  2:0] mdl_pw_table,
    input logic         mdl_pw_bank,
    input logic [ 11:0] mdl_pw_addr,
    input logic [127:0] mdl_pw_data,
    input logic         fsb_pw_ready,
    input logic         pw_directory,

    // internal
    input logic              ist_take,
    input logic              retire_fire,
    input logic [ CTX_W-1:0] retire_ctx,
    input logic [   CTX-1:0] beat_owed,
    input logic              fsb_ctx_alloc_valid,
    input logic [ CTX_W-1:0] fsb_ctx_alloc_ctx,
    input logic              fsb_ctx_alloc_bank,
    input logic [   CTX-1:0] ctx_bank,
    input logic [CTX*16-1:0] ctx_epoch
);

  // Assertions sample rst_n for disable iff, which Verilator reports against
  // the asynchronous reset of the design.
  /* verilator lint_off SYNCASYNCNET */

  localparam int SLOTS = 8;
  localparam int IST_SLOTS = 6;
  localparam int FEATS = 64;
  localparam int DIR_W = 15;
  localparam int EOF_SLOTS = 2 * EOF_DEPTH;
  localparam logic [2:0] TBL_DIRECTORY = 3'd3;
  localparam int F_NO_MODEL = 0;
  localparam int F_UNKNOWN = 1;
  localparam int F_ABORT = 2;
  localparam int F_UNMAPPED = 3;
  localparam int F_EARLY = 5;

  // Assertions wait for the first reset, because the simulator may start
  // with random register contents and an undriven reset.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  // A reset held low from time zero has no falling edge, so a clock edge in
  // reset also counts.
  always @(negedge rst_n or posedge clk) if (!rst_n) reset_seen <= 1'b1;

  wire off = !rst_n || !reset_seen;

  // ==========================================================================
  // Shadow directory
  // ==========================================================================
  logic [DIR_W-1:0] dir_q[2][FEATS][GROUPS];

  always_ff @(posedge clk) begin
    if (mdl_pw_valid && fsb_pw_ready && mdl_pw_table == TBL_DIRECTORY && mdl_pw_addr < 12'd128) begin
      for (int j = 0; j < 8; j++) begin
        if (8 * int'(mdl_pw_addr[0]) + j < GROUPS) begin
          dir_q[mdl_pw_bank][mdl_pw_addr[6:1]][8*int'(mdl_pw_addr[0])+j] <= mdl_pw_data[16*j+:DIR_W];
        end
      end
    end
  end

  // ==========================================================================
  // Announce handshake at the ports
  // ==========================================================================
  // The msg announce is completed by the rx byte count, and the canary takes
  // only a cycle that msg leaves free.
  logic [7:0] msg_fsb_ann_mask;

  always_comb begin
    for (int i = 0; i < 8; i++) begin
      msg_fsb_ann_mask[i] = msg_fsb_ann_now[i] ||
          (msg_fsb_ann_rx && msg_fsb_ann_wait[i] && {1'b0, msg_fsb_ann_lane[3*i+:3]} < rx_msg_bytes);
    end
  end

  wire msg_fsb_ann_valid = msg_fsb_ann_open && msg_fsb_ann_mask != 8'd0;
  wire msg_take = msg_fsb_ann_valid && fsb_msg_ann_ready;
  wire cny_take = mdl_fsb_cny_ann_valid && fsb_msg_ann_ready && !msg_fsb_ann_valid;

  // ==========================================================================
  // Announce shadow, two stages
  // ==========================================================================
  logic [1:0] main_valid_d;
  logic [1:0] main_cny_d;
  logic [CTX_W-1:0] main_ctx_d[2];
  logic [7:0] main_mask_d[2];
  logic [47:0] main_feat_d[2];
  logic [1:0] ist_valid_d;
  logic [CTX_W-1:0] ist_ctx_d[2];
  logic [5:0] ist_mask_d[2];
  logic [35:0] ist_feat_d[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid_d <= '0;
      ist_valid_d  <= '0;
      main_cny_d   <= '0;
    end else begin
      main_valid_d   <= {main_valid_d[0], msg_take | cny_take};
      main_cny_d     <= {main_cny_d[0], cny_take};
      main_ctx_d[1]  <= main_ctx_d[0];
      main_mask_d[1] <= main_mask_d[0];
      main_feat_d[1] <= main_feat_d[0];
      main_ctx_d[0]  <= cny_take ? mdl_fsb_cny_ann_ctx : msg_fsb_ann_ctx;
      main_mask_d[0] <= cny_take ? mdl_fsb_cny_ann_mask : msg_fsb_ann_mask;
      main_feat_d[0] <= cny_take ? mdl_fsb_cny_ann_feat : msg_fsb_ann_feat;
      ist_valid_d    <= {ist_valid_d[0], ist_take};
      ist_ctx_d[1]   <= ist_ctx_d[0];
      ist_mask_d[1]  <= ist_mask_d[0];
      ist_feat_d[1]  <= ist_feat_d[0];
      ist_ctx_d[0]   <= ist_fsb_ann_ctx;
      ist_mask_d[0]  <= ist_fsb_ann_mask;
      ist_feat_d[0]  <= ist_fsb_ann_feat;
    end
  end

  wire main_land_due = main_valid_d[1];
  wire main_land_cny = main_cny_d[1];
  wire ist_land_due = ist_valid_d[1];

  // ==========================================================================
  // Context shadow
  // ==========================================================================
  logic [31:0] alloc_total;
  logic [31:0] retire_total;
  logic [CTX-1:0] held;
  logic [CTX-1:0] canary;
  logic [CTX-1:0] evaluated;
  logic [CTX-1:0] bank;
  logic [CTX-1:0] end_seen;
  logic [CTX-1:0] map_seen;
  logic [CTX-1:0] done_seen;
  logic [CTX-1:0] unmapped;
  logic [CTX-1:0] abort_event;
  logic [CTX-1:0] abort_sent;
  logic [CTX-1:0] acc_decided;
  logic [CTX-1:0] early;
  logic [CTX-1:0] score_kept;
  logic [CTX-1:0] beat_sent;
  logic [1:0] acc_decision[CTX];
  logic [23:0] score[CTX];
  logic [31:0] seq[CTX];
  logic [15:0] epoch[CTX];
  logic [5:0] alloc_flags[CTX];
  logic [5:0] end_flags[CTX];
  logic [7:0] need[CTX];
  logic [7:0] landed[CTX];

  // beat shadow
  logic [CTX-1:0] owed_prev;
  logic beat_prev;
  logic [1:0] beat_decision_prev;
  logic [31:0] beat_seq_prev;
  logic [CTX-1:0] fallen;

  // retire shadow
  logic log_due;
  logic cny_due;
  logic release_due;
  logic [CTX_W-1:0] released_ctx;

  wire msg_alloc = msg_fsb_alloc_valid && fsb_msg_alloc_ready;
  wire cny_alloc = mdl_fsb_cny_alloc_valid && fsb_mdl_cny_alloc_ready;
  wire [CTX_W-1:0] alloc_next = alloc_total[CTX_W-1:0];
  wire [CTX_W-1:0] retire_next = retire_total[CTX_W-1:0];
  wire [31:0] in_flight = alloc_total - retire_total;
  wire decision_beat = fsb_trg_valid && fsb_trg_kind == 1'b0;
  wire frame_end_beat = fsb_trg_valid && fsb_trg_kind == 1'b1;

  // A context owes its beat until the owed bit falls. An owed context is
  // never released, so a falling bit is always a sent beat.
  assign fallen = owed_prev & ~beat_owed;

  logic [CTX_W-1:0] fallen_ctx;

  always_comb begin
    fallen_ctx = '0;
    for (int c = 0; c < CTX; c++) if (fallen[c]) fallen_ctx = CTX_W'(c);
  end

  function automatic logic [7:0] count8(input logic [7:0] bits);
    count8 = 8'($countones(bits));
  endfunction

  // counts, one update per context and cycle
  logic [7:0] need_add[CTX];
  logic [7:0] land_add[CTX];

  always_comb begin
    for (int c = 0; c < CTX; c++) begin
      need_add[c] = '0;
      land_add[c] = '0;
      if (msg_fsb_end_valid && msg_fsb_end_ctx == CTX_W'(c)) need_add[c] += 8'(msg_fsb_end_count);
      if (mdl_fsb_cny_end_valid && mdl_fsb_cny_end_ctx == CTX_W'(c))
        need_add[c] += 8'(mdl_fsb_cny_end_count);
      if (ist_fsb_done_valid && ist_fsb_done_ctx == CTX_W'(c))
        need_add[c] += 8'(ist_fsb_done_count);
      if (msg_fsb_land_valid && msg_fsb_land_ctx == CTX_W'(c))
        land_add[c] += count8(msg_fsb_land_mask);
      if (mdl_fsb_cny_land_valid && mdl_fsb_cny_land_ctx == CTX_W'(c))
        land_add[c] += count8(mdl_fsb_cny_land_mask);
      if (ist_fsb_land_valid && ist_fsb_land_ctx == CTX_W'(c))
        land_add[c] += count8({2'b00, ist_fsb_land_mask});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_total  <= '0;
      retire_total <= '0;
      held         <= '0;
      canary       <= '0;
      evaluated    <= '0;
      end_seen     <= '0;
      map_seen     <= '0;
      done_seen    <= '0;
      abort_event  <= '0;
      abort_sent   <= '0;
      acc_decided  <= '0;
      beat_sent    <= '0;
      owed_prev    <= '0;
      beat_prev    <= 1'b0;
      log_due      <= 1'b0;
      cny_due      <= 1'b0;
      release_due  <= 1'b0;
    end else begin
      owed_prev <= beat_owed;
      beat_prev <= decision_beat;
      beat_decision_prev <= fsb_trg_decision;
      beat_seq_prev <= fsb_trg_seq;
      beat_sent <= beat_sent | fallen;
      log_due <= retire_fire && !canary[retire_ctx];
      cny_due <= retire_fire && canary[retire_ctx];
      release_due <= retire_fire && !canary[retire_ctx] && !alloc_flags[retire_ctx][F_NO_MODEL];
      released_ctx <= retire_ctx;

      if (retire_fire) begin
        retire_total     <= retire_total + 1;
        held[retire_ctx] <= 1'b0;
      end
      if (msg_alloc || cny_alloc) begin
        alloc_total <= alloc_total + 1;
        held[alloc_next] <= 1'b1;
        canary[alloc_next] <= cny_alloc;
        bank[alloc_next] <= cny_alloc ? mdl_fsb_cny_alloc_bank : msg_fsb_alloc_bank;
        evaluated[alloc_next]    <= cny_alloc ||
            !(msg_fsb_alloc_flags[F_UNKNOWN] || msg_fsb_alloc_flags[F_NO_MODEL]);
        alloc_flags[alloc_next] <= cny_alloc ? 6'b010000 : msg_fsb_alloc_flags;
        seq[alloc_next] <= msg_fsb_alloc_seq;
        epoch[alloc_next] <= cny_alloc ? mdl_fsb_cny_alloc_epoch : msg_fsb_alloc_epoch;
        end_seen[alloc_next] <= 1'b0;
        end_flags[alloc_next] <= '0;
        map_seen[alloc_next] <= 1'b0;
        done_seen[alloc_next] <= 1'b0;
        unmapped[alloc_next] <= 1'b0;
        abort_event[alloc_next] <= 1'b0;
        abort_sent[alloc_next] <= 1'b0;
        acc_decided[alloc_next] <= 1'b0;
        early[alloc_next] <= 1'b0;
        score_kept[alloc_next] <= 1'b0;
        beat_sent[alloc_next] <= 1'b0;
        need[alloc_next] <= '0;
        landed[alloc_next] <= '0;
      end

      if (msg_fsb_end_valid) begin
        end_seen[msg_fsb_end_ctx]    <= 1'b1;
        abort_event[msg_fsb_end_ctx] <= msg_fsb_end_flags[F_ABORT];
        end_flags[msg_fsb_end_ctx]   <= msg_fsb_end_flags;
      end
      if (mdl_fsb_cny_end_valid) begin
        end_seen[mdl_fsb_cny_end_ctx]    <= 1'b1;
        abort_event[mdl_fsb_cny_end_ctx] <= mdl_fsb_cny_end_flags[F_ABORT];
      end
      if (ist_fsb_map_valid) begin
        map_seen[ist_fsb_map_ctx] <= 1'b1;
        unmapped[ist_fsb_map_ctx] <= !ist_fsb_map_mapped;
      end
      if (ist_fsb_done_valid) begin
        done_seen[ist_fsb_done_ctx] <= 1'b1;
      end
      if (fsb_acc_abort_valid) begin
        abort_sent[fsb_acc_abort_ctx] <= 1'b1;
      end
      if (acc_fsb_dec_valid) begin
        acc_decided[acc_fsb_dec_ctx]  <= 1'b1;
        acc_decision[acc_fsb_dec_ctx] <= acc_fsb_dec_decision;
        early[acc_fsb_dec_ctx]        <= acc_fsb_dec_early;
      end
      if (acc_fsb_score_valid && !abort_sent[acc_fsb_score_ctx]) begin
        score_kept[acc_fsb_score_ctx] <= 1'b1;
        score[acc_fsb_score_ctx]      <= acc_fsb_score;
      end

      for (int c = 0; c < CTX; c++) begin
        if (!((msg_alloc || cny_alloc) && alloc_next == CTX_W'(c))) begin
          need[c]   <= need[c] + need_add[c];
          landed[c] <= landed[c] + land_add[c];
        end
      end
    end
  end

  // ==========================================================================
  // Frame-end shadow
  // ==========================================================================
  logic [CTX-1:0] eof_wait[EOF_SLOTS];
  logic [7:0] eof_frame[EOF_SLOTS];
  logic eof_ok[EOF_SLOTS];
  logic [31:0] eof_head;
  logic [31:0] eof_tail;

  wire eof_push = msg_fsb_eof_valid && fsb_msg_eof_ready;
  wire [CTX-1:0] owed_shadow = held & ~canary & ~beat_sent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eof_head <= '0;
      eof_tail <= '0;
    end else begin
      for (int q = 0; q < EOF_SLOTS; q++) eof_wait[q] <= eof_wait[q] & ~fallen;
      if (eof_push) begin
        eof_wait[eof_tail%EOF_SLOTS]  <= owed_shadow & ~fallen;
        eof_frame[eof_tail%EOF_SLOTS] <= msg_fsb_eof_frame;
        eof_ok[eof_tail%EOF_SLOTS]    <= msg_fsb_eof_ok;
        eof_tail                      <= eof_tail + 1;
      end
      if (frame_end_beat) eof_head <= eof_head + 1;
    end
  end

  // ==========================================================================
  // Landing checks
  // ==========================================================================
  logic runs_ok;
  logic [DIR_W-1:0] run_entry;

  always_comb begin
    runs_ok   = 1'b1;
    run_entry = '0;
    for (int i = 0; i < 2 * SLOTS; i++) begin
      for (int g = 0; g < GROUPS; g++) begin
        logic active;
        logic [5:0] feat;
        logic [CTX_W-1:0] ctx;
        int run;
        run = i * GROUPS + g;
        if (i < SLOTS) begin
          active = main_land_due && main_mask_d[1][i];
          feat   = main_feat_d[1][6*i+:6];
          ctx    = main_ctx_d[1];
        end else if (i < SLOTS + IST_SLOTS) begin
          active = ist_land_due && ist_mask_d[1][i-SLOTS];
          feat   = ist_feat_d[1][6*(i-SLOTS)+:6];
          ctx    = ist_ctx_d[1];
        end else begin
          active = 1'b0;
          feat   = '0;
          ctx    = '0;
        end
        run_entry = dir_q[bank[ctx]][feat][g];
        if (active) begin
          runs_ok &= fsb_cmp_push_len[8*run+:8] == run_entry[14:7];
          if (run_entry[14:7] != 8'd0) runs_ok &= fsb_cmp_push_start[7*run+:7] == run_entry[6:0];
        end else begin
          runs_ok &= fsb_cmp_push_len[8*run+:8] == 8'd0;
        end
      end
    end
  end

  a_announce_with_room :
  assert property (@(posedge clk) disable iff (off)
      !(msg_take || cny_take || ist_take) || cmp_fsb_ready);

  a_canary_taken :
  assert property (@(posedge clk) disable iff (off) fsb_mdl_cny_ann_taken == $past(cny_take));

  a_main_push :
  assert property (@(posedge clk) disable iff (off)
      fsb_cmp_push_valid[0] == main_land_due &&
      (!main_land_due || (fsb_cmp_push_ctx[CTX_W-1:0] == main_ctx_d[1] &&
                          fsb_cmp_push_bank[0] == bank[main_ctx_d[1]])));

  a_ist_push :
  assert property (@(posedge clk) disable iff (off)
      fsb_cmp_push_valid[1] == ist_land_due &&
      (!ist_land_due || (fsb_cmp_push_ctx[CTX_W+:CTX_W] == ist_ctx_d[1] &&
                         fsb_cmp_push_bank[1] == bank[ist_ctx_d[1]])));

  a_msg_lands :
  assert property (@(posedge clk) disable iff (off)
      msg_fsb_land_valid == (main_land_due && !main_land_cny) &&
      (!msg_fsb_land_valid || (msg_fsb_land_ctx == main_ctx_d[1] &&
                               msg_fsb_land_mask == main_mask_d[1])));

  a_canary_lands :
  assert property (@(posedge clk) disable iff (off)
      mdl_fsb_cny_land_valid == (main_land_due && main_land_cny) &&
      (!mdl_fsb_cny_land_valid || (mdl_fsb_cny_land_ctx == main_ctx_d[1] &&
                                   mdl_fsb_cny_land_mask == main_mask_d[1])));

  a_ist_lands :
  assert property (@(posedge clk) disable iff (off)
      ist_fsb_land_valid == ist_land_due &&
      (!ist_fsb_land_valid || (ist_fsb_land_ctx == ist_ctx_d[1] &&
                               ist_fsb_land_mask == ist_mask_d[1])));

  a_push_canary :
  assert property (@(posedge clk) disable iff (off)
      !main_land_due || fsb_cmp_push_cny == main_land_cny);

  a_push_runs :
  assert property (@(posedge clk) disable iff (off) runs_ok);

  a_land_open_context :
  assert property (@(posedge clk) disable iff (off)
      (!main_land_due || (held[main_ctx_d[1]] && !end_seen[main_ctx_d[1]])) &&
      (!ist_land_due || (held[ist_ctx_d[1]] && !done_seen[ist_ctx_d[1]])));

  // ==========================================================================
  // Allocation and release
  // ==========================================================================
  a_one_alloc :
  assert property (@(posedge clk) disable iff (off) !(msg_alloc && cny_alloc));

  a_alloc_in_order :
  assert property (@(posedge clk) disable iff (off)
      (!msg_alloc || fsb_msg_alloc_ctx == alloc_next) &&
      (!cny_alloc || fsb_mdl_cny_alloc_ctx == alloc_next));

  a_alloc_free :
  assert property (@(posedge clk) disable iff (off)
      !(msg_alloc || cny_alloc) || in_flight < 32'(CTX));

  a_release_in_order :
  assert property (@(posedge clk) disable iff (off)
      !retire_fire || (retire_ctx == retire_next && in_flight != 0));

  // One epoch per message: a held context keeps the bank and epoch it was
  // allocated with, and cmp, acc, mdl and the log all see those.
  logic [CTX-1:0] owner_bad;

  always_comb begin
    for (int c = 0; c < CTX; c++) begin
      owner_bad[c] = held[c] && (ctx_bank[c] != bank[c] || ctx_epoch[16*c+:16] != epoch[c]);
    end
  end

  a_owner_kept :
  assert property (@(posedge clk) disable iff (off) owner_bad == '0);

  a_alloc_pulse_bank :
  assert property (@(posedge clk) disable iff (off)
      !fsb_ctx_alloc_valid || (held[fsb_ctx_alloc_ctx] && fsb_ctx_alloc_bank == bank[fsb_ctx_alloc_ctx]));

  a_log_epoch :
  assert property (@(posedge clk) disable iff (off)
      !fsb_log_valid || fsb_log_epoch == epoch[released_ctx]);

  a_release_complete :
  assert property (@(posedge clk) disable iff (off)
      !retire_fire || (end_seen[retire_ctx] &&
                       ((map_seen[retire_ctx] && done_seen[retire_ctx]) || canary[retire_ctx]) &&
                       landed[retire_ctx] == need[retire_ctx] &&
                       !cmp_fsb_busy[retire_ctx] && !acc_fsb_busy[retire_ctx]));

  a_release_decided :
  assert property (@(posedge clk) disable iff (off)
      !retire_fire || acc_decided[retire_ctx] || abort_event[retire_ctx] ||
      !evaluated[retire_ctx]);

  a_release_scored :
  assert property (@(posedge clk) disable iff (off)
      !retire_fire || score_kept[retire_ctx] || abort_event[retire_ctx] ||
      !evaluated[retire_ctx]);

  a_release_abort_sent :
  assert property (@(posedge clk) disable iff (off)
      !retire_fire || !abort_event[retire_ctx] || !evaluated[retire_ctx] ||
      abort_sent[retire_ctx] || (fsb_acc_abort_valid && fsb_acc_abort_ctx == retire_ctx));

  a_end_once :
  assert property (@(posedge clk) disable iff (off)
      (!msg_fsb_end_valid || (held[msg_fsb_end_ctx] && !end_seen[msg_fsb_end_ctx] &&
                              !canary[msg_fsb_end_ctx])) &&
      (!mdl_fsb_cny_end_valid || (held[mdl_fsb_cny_end_ctx] && !end_seen[mdl_fsb_cny_end_ctx] &&
                                  canary[mdl_fsb_cny_end_ctx])));

  a_map_once :
  assert property (@(posedge clk) disable iff (off)
      !ist_fsb_map_valid || (held[ist_fsb_map_ctx] && !map_seen[ist_fsb_map_ctx] &&
                             !canary[ist_fsb_map_ctx]));

  a_done_once :
  assert property (@(posedge clk) disable iff (off)
      !ist_fsb_done_valid || (held[ist_fsb_done_ctx] && !done_seen[ist_fsb_done_ctx] &&
                              !canary[ist_fsb_done_ctx]));

  // ==========================================================================
  // Aborts and acc decisions
  // ==========================================================================
  a_abort_once :
  assert property (@(posedge clk) disable iff (off)
      !fsb_acc_abort_valid || (abort_event[fsb_acc_abort_ctx] && evaluated[fsb_acc_abort_ctx] &&
                               !abort_sent[fsb_acc_abort_ctx]));

  a_decision_once :
  assert property (@(posedge clk) disable iff (off)
      !acc_fsb_dec_valid || (held[acc_fsb_dec_ctx] && evaluated[acc_fsb_dec_ctx] &&
                             !acc_decided[acc_fsb_dec_ctx] && !abort_sent[acc_fsb_dec_ctx]));

  // ==========================================================================
  // Decision stream
  // ==========================================================================
  a_beat_per_fall :
  assert property (@(posedge clk) disable iff (off) $countones(fallen) == (beat_prev ? 1 : 0));

  a_beat_once :
  assert property (@(posedge clk) disable iff (off)
      (fallen & ~(held & ~canary & ~beat_sent)) == '0);

  a_beat_of_message :
  assert property (@(posedge clk) disable iff (off) !beat_prev || beat_seq_prev == seq[fallen_ctx]);

  a_beat_waits_for_map :
  assert property (@(posedge clk) disable iff (off)
      !beat_prev || beat_decision_prev == 2'd0 || map_seen[fallen_ctx]);

  // a map result in the cycle of the decision is not yet in the context
  a_beat_not_held :
  assert property (@(posedge clk) disable iff (off)
      !(acc_fsb_dec_valid && !canary[acc_fsb_dec_ctx] &&
        (acc_fsb_dec_decision == 2'd0 || map_seen[acc_fsb_dec_ctx])) ||
      (decision_beat && fsb_trg_decision == acc_fsb_dec_decision &&
       fsb_trg_seq == seq[acc_fsb_dec_ctx]));

  a_frame_end_behind :
  assert property (@(posedge clk) disable iff (off)
      !frame_end_beat || (eof_head != eof_tail &&
                          (eof_wait[eof_head%EOF_SLOTS] & ~fallen) == '0 &&
                          fsb_trg_frame == eof_frame[eof_head%EOF_SLOTS] &&
                          fsb_trg_ok == eof_ok[eof_head%EOF_SLOTS]));

  a_release_after_beat :
  assert property (@(posedge clk) disable iff (off)
      !retire_fire || canary[retire_ctx] || beat_sent[retire_ctx] || fallen[retire_ctx]);

  // ==========================================================================
  // Retire stream
  // ==========================================================================
  wire [1:0] log_decision = acc_decided[released_ctx] ? acc_decision[released_ctx] : 2'd0;
  wire [5:0] log_flags = alloc_flags[released_ctx] | end_flags[released_ctx] |
                         (6'(early[released_ctx] && acc_decided[released_ctx]) << F_EARLY) |
                         (6'(unmapped[released_ctx]) << F_UNMAPPED) |
                         (6'(abort_event[released_ctx]) << F_ABORT);

  a_log_per_release :
  assert property (@(posedge clk) disable iff (off)
      fsb_log_valid == log_due && fsb_mdl_cny_done_valid == cny_due &&
      fsb_mdl_release_valid == release_due &&
      (!release_due || fsb_mdl_release_bank == bank[released_ctx]));

  a_log_record :
  assert property (@(posedge clk) disable iff (off)
      !fsb_log_valid || (fsb_log_seq == seq[released_ctx] &&
                         fsb_log_decision == log_decision && fsb_log_flags == log_flags &&
                         fsb_log_score == (score_kept[released_ctx] ? score[released_ctx] : 24'd0)));

  a_canary_result :
  assert property (@(posedge clk) disable iff (off)
      !fsb_mdl_cny_done_valid || fsb_mdl_cny_done_abort == abort_event[released_ctx]);

  // ==========================================================================
  // Profile writes
  // ==========================================================================
  // A beat copied while ready is new unless the bus has held it since an
  // earlier copy. Each new directory beat is written once, in the next cycle.
  logic pw_seen_q;
  logic [15:0] pw_seen_key_q;
  logic pw_owed_q;

  wire [15:0] pw_bus_key = {mdl_pw_table, mdl_pw_bank, mdl_pw_addr};
  wire pw_new = mdl_pw_valid && fsb_pw_ready && mdl_pw_table == TBL_DIRECTORY &&
      !(pw_seen_q && pw_bus_key == pw_seen_key_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pw_seen_q     <= 1'b0;
      pw_seen_key_q <= '0;
      pw_owed_q     <= 1'b0;
    end else begin
      if (!mdl_pw_valid) begin
        pw_seen_q <= 1'b0;
      end else if (fsb_pw_ready) begin
        pw_seen_q     <= 1'b1;
        pw_seen_key_q <= pw_bus_key;
      end
      pw_owed_q <= pw_new;
    end
  end

  a_pw_write_once :
  assert property (@(posedge clk) disable iff (off) pw_directory == pw_owed_q);

  // ready never falls, whatever the bus carries
  a_pw_ready_steady :
  assert property (@(posedge clk) disable iff (off) $past(fsb_pw_ready) |-> fsb_pw_ready);

  // ==========================================================================
  // Reset
  // ==========================================================================
  // checked from the second edge in reset, once the reset has surely acted
  /* verilator lint_off PROCASSINIT */
  logic reset_held = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) reset_held <= !rst_n;

  a_ready_in_reset :
  assert property (@(posedge clk)
      reset_seen && reset_held && !rst_n |-> !fsb_msg_alloc_ready && !fsb_msg_ann_ready && !fsb_ist_ann_ready &&
                 !fsb_mdl_cny_alloc_ready && !fsb_mdl_cny_ann_taken &&
                 !fsb_msg_eof_ready && !fsb_pw_ready);

endmodule

bind ofg_fsb ofg_fsb_chk #(
    .GROUPS   (GROUPS),
    .CTX      (CTX),
    .CTX_W    (CTX_W),
    .EOF_DEPTH(EOF_DEPTH)
) u_chk (.*);
