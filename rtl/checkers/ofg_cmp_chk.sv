// ============================================================================
// ofg_cmp_chk.sv
// Assertions for landing queues, lanes and tree exits
// ============================================================================

module ofg_cmp_chk #(
    parameter int GROUPS    = 16,
    parameter int POS_W     = 7,
    parameter int DEPTH_MIN = 4,
    parameter int CTX       = 8,
    parameter int CTX_W     = 3,
    parameter int PORTS     = 2,
    parameter int FEATS     = 8,
    parameter int IST_FEATS = 6,
    parameter int FEAT_W    = 16
) (
    input wire                          clk,
    input wire                          rst_n,
    input wire                          fsb_ctx_alloc_valid,
    input wire [             CTX_W-1:0] fsb_ctx_alloc_ctx,
    input wire [             PORTS-1:0] fsb_cmp_push_valid,
    input wire                          fsb_cmp_push_cny,
    input wire [      FEATS*FEAT_W-1:0] msg_cmp_land_value,
    input wire [  IST_FEATS*FEAT_W-1:0] ist_cmp_land_value,
    input wire [      FEATS*FEAT_W-1:0] mdl_cmp_cny_land_value,
    input wire [PORTS*FEATS*FEAT_W-1:0] stage_value_q,
    input wire                          cmp_fsb_ready,
    input wire [               CTX-1:0] cmp_fsb_busy,
    input wire [                   1:0] cmp_acc_slot_valid,
    input wire [           2*CTX_W-1:0] cmp_acc_slot_ctx,
    input wire [          2*GROUPS-1:0] cmp_acc_exit_valid,
    input wire [          2*GROUPS-1:0] cmp_acc_exit_slot,
    input wire [    2*GROUPS*POS_W-1:0] cmp_acc_exit_leaf,
    input wire [             2*CTX-1:0] ctx_shape_q,
    input wire [               CTX-1:0] ctx_evaluated,
    input wire [               CTX-1:0] update_busy,
    input wire                          mdl_pw_valid,
    input wire [                   2:0] mdl_pw_table,
    input wire                          mdl_pw_bank,
    input wire [                  11:0] mdl_pw_addr,
    input wire                          pw_write,
    input wire                          cmp_pw_ready
);

  // Assertions sample rst_n for disable iff, which Verilator reports against
  // the asynchronous reset of the design.
  /* verilator lint_off SYNCASYNCNET */

  localparam int TREES = 1 << (POS_W - DEPTH_MIN);
  localparam int WAIT_LIMIT = 8 * CTX * TREES;

  // ==========================================================================
  // First reset
  // ==========================================================================
  // Assertions wait for the first reset, because the simulator may start
  // with random register contents and with rst_n high until the first
  // edge. A reset held low from time zero has no falling edge, so a clock
  // edge in reset also counts.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(negedge rst_n or posedge clk) if (!rst_n) reset_seen <= 1'b1;

  wire off = !rst_n || !reset_seen;

  // ==========================================================================
  // Shadow state
  // ==========================================================================
  logic [CTX-1:0] allocated_q;
  logic [CTX*GROUPS*TREES-1:0] exited_q;
  int exits_q[CTX];
  int wait_q[CTX];

  logic [CTX*GROUPS*TREES-1:0] exit_now;
  logic duplicate;
  logic orphan;
  logic before_alloc;
  logic idle_exit;
  logic [CTX_W-1:0] ctx;
  int depth;
  int tree;
  /* verilator lint_off UNUSEDSIGNAL */
  int index;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    exit_now = '0;
    duplicate = 1'b0;
    orphan = 1'b0;
    before_alloc = 1'b0;
    idle_exit = 1'b0;
    ctx = '0;
    depth = 0;
    tree = 0;
    index = 0;
    for (int p = 0; p < 2 * GROUPS; p++) begin
      if (cmp_acc_exit_valid[p]) begin
        ctx = cmp_acc_slot_ctx[cmp_acc_exit_slot[p]*CTX_W+:CTX_W];
        depth = DEPTH_MIN + int'(ctx_shape_q[2*ctx+:2]);
        tree = int'(cmp_acc_exit_leaf[p*POS_W+:POS_W]) >> depth;
        index = (int'(ctx) * GROUPS + p / 2) * TREES + tree;
        duplicate = duplicate | exited_q[index] | exit_now[index];
        exit_now[index] = 1'b1;
        orphan = orphan | ~cmp_acc_slot_valid[cmp_acc_exit_slot[p]];
        before_alloc = before_alloc | ~allocated_q[ctx];
        idle_exit = idle_exit | ~cmp_fsb_busy[ctx];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated_q <= '0;
      exited_q <= '0;
      for (int c = 0; c < CTX; c++) begin
        exits_q[c] <= 0;
        wait_q[c]  <= 0;
      end
    end else begin
      exited_q <= exited_q | exit_now;
      for (int c = 0; c < CTX; c++) begin
        exits_q[c] <= exits_q[c] + $countones(exit_now[c*GROUPS*TREES+:GROUPS*TREES]);
        if (ctx_evaluated[c] && allocated_q[c]) wait_q[c] <= wait_q[c] + 1;
        else wait_q[c] <= 0;
        if (fsb_ctx_alloc_valid && fsb_ctx_alloc_ctx == CTX_W'(c)) begin
          allocated_q[c] <= 1'b1;
          exited_q[c*GROUPS*TREES+:GROUPS*TREES] <= '0;
          exits_q[c] <= 0;
          wait_q[c] <= 0;
        end
      end
    end
  end

  // ==========================================================================
  // Landing protocol
  // ==========================================================================
  // A push is allowed only in the three cycles after a cycle with ready.
  logic [2:0] ready_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ready_seen_q <= '0;
    else ready_seen_q <= {ready_seen_q[1:0], cmp_fsb_ready};
  end

  logic push_unpromised;
  logic alloc_busy;

  assign push_unpromised = fsb_cmp_push_valid != '0 && ready_seen_q == '0;
  assign alloc_busy = fsb_ctx_alloc_valid && cmp_fsb_busy[fsb_ctx_alloc_ctx];

  a_push_promised :
  assert property (@(posedge clk) disable iff (off) !push_unpromised);

  a_alloc_idle :
  assert property (@(posedge clk) disable iff (off) !alloc_busy);

  // ==========================================================================
  // Landing values
  // ==========================================================================
  // The staged values of a pushed port are those of its source in the push
  // cycle, the canary vector on port 0 when fsb_cmp_push_cny is set.
  logic [           PORTS-1:0] value_due_q;
  logic [    FEATS*FEAT_W-1:0] main_value_q;
  logic [IST_FEATS*FEAT_W-1:0] ist_value_q;
  logic                        value_bad;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) value_due_q <= '0;
    else value_due_q <= fsb_cmp_push_valid;
  end

  always_ff @(posedge clk) begin
    main_value_q <= fsb_cmp_push_cny ? mdl_cmp_cny_land_value : msg_cmp_land_value;
    ist_value_q  <= ist_cmp_land_value;
  end

  assign value_bad =
      (value_due_q[0] && stage_value_q[0+:FEATS*FEAT_W] != main_value_q) ||
      (value_due_q[1] && stage_value_q[FEATS*FEAT_W+:IST_FEATS*FEAT_W] != ist_value_q);

  a_stage_values :
  assert property (@(posedge clk) disable iff (off) !value_bad);

  // ==========================================================================
  // Exit slots
  // ==========================================================================
  logic slot_bad;

  assign slot_bad = cmp_acc_slot_valid[1] && (!cmp_acc_slot_valid[0] ||
      cmp_acc_slot_ctx[0+:CTX_W] == cmp_acc_slot_ctx[CTX_W+:CTX_W]);

  a_slot_order :
  assert property (@(posedge clk) disable iff (off) !slot_bad);

  a_exit_has_slot :
  assert property (@(posedge clk) disable iff (off) !orphan);

  a_exit_after_alloc :
  assert property (@(posedge clk) disable iff (off) !before_alloc);

  a_one_exit_per_tree :
  assert property (@(posedge clk) disable iff (off) !duplicate);

  // ==========================================================================
  // Busy
  // ==========================================================================
  a_busy_exit :
  assert property (@(posedge clk) disable iff (off) !idle_exit);

  logic [CTX-1:0] update_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) update_busy_q <= '0;
    else update_busy_q <= update_busy;
  end

  a_busy_update :
  assert property (@(posedge clk) disable iff (off) (update_busy & ~cmp_fsb_busy) == '0);

  a_busy_resolve :
  assert property (@(posedge clk) disable iff (off) (update_busy_q & ~cmp_fsb_busy) == '0);

  // ==========================================================================
  // Progress
  // ==========================================================================
  // A context whose every node position is evaluated must have exited all
  // of its trees once the exit queues have drained.
  logic [CTX-1:0] stuck;

  always_comb begin
    for (int c = 0; c < CTX; c++) begin
      stuck[c] = wait_q[c] == WAIT_LIMIT &&
          (exits_q[c] != (GROUPS * TREES >> ctx_shape_q[2*c+:2]) || cmp_fsb_busy[c]);
    end
  end

  a_evaluated_resolves :
  assert property (@(posedge clk) disable iff (off) stuck == '0);

  // ==========================================================================
  // Profile writes
  // ==========================================================================
  // A beat copied while ready is new unless the bus has held it since an
  // earlier copy. Each new node beat is written once, in the next cycle.
  logic pw_seen_q;
  logic [15:0] pw_seen_key_q;
  logic pw_owed_q;
  logic pw_ready_q;

  wire [15:0] pw_bus_key = {mdl_pw_table, mdl_pw_bank, mdl_pw_addr};
  wire pw_new = mdl_pw_valid && cmp_pw_ready && mdl_pw_table == 3'd4 &&
      !(pw_seen_q && pw_bus_key == pw_seen_key_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pw_seen_q     <= 1'b0;
      pw_seen_key_q <= '0;
      pw_owed_q     <= 1'b0;
      pw_ready_q    <= 1'b0;
    end else begin
      if (!mdl_pw_valid) begin
        pw_seen_q <= 1'b0;
      end else if (cmp_pw_ready) begin
        pw_seen_q     <= 1'b1;
        pw_seen_key_q <= pw_bus_key;
      end
      pw_owed_q  <= pw_new;
      pw_ready_q <= cmp_pw_ready;
    end
  end

  logic pw_write_bad;
  logic pw_ready_fell;

  assign pw_write_bad  = pw_write != pw_owed_q;
  assign pw_ready_fell = pw_ready_q && !cmp_pw_ready;

  a_pw_write_once :
  assert property (@(posedge clk) disable iff (off) !pw_write_bad);

  // ready never falls, whatever the bus carries
  a_pw_ready_steady :
  assert property (@(posedge clk) disable iff (off) !pw_ready_fell);

  // ==========================================================================
  // Immediate twins for the formal tools
  // ==========================================================================
`ifdef FORMAL
  always @(*) begin
    if (rst_n) begin
      f_pw_write_once : assert (!pw_write_bad);
      f_pw_ready_steady : assert (!pw_ready_fell);
      f_push_promised : assert (!push_unpromised);
      f_alloc_idle : assert (!alloc_busy);
      f_stage_values : assert (!value_bad);
      f_slot_order : assert (!slot_bad);
      f_exit_has_slot : assert (!orphan);
      f_exit_after_alloc : assert (!before_alloc);
      f_one_exit_per_tree : assert (!duplicate);
      f_busy_exit : assert (!idle_exit);
      f_busy_update : assert ((update_busy & ~cmp_fsb_busy) == '0);
      f_busy_resolve : assert ((update_busy_q & ~cmp_fsb_busy) == '0);
      f_evaluated_resolves : assert (stuck == '0);
    end
  end
`endif

  // ==========================================================================
  // Reset
  // ==========================================================================
  // in_reset is set by a falling rst_n or by a clock edge with rst_n low, the
  // events that reset the unit's flops. A simulation that starts with rst_n
  // already low has no falling edge, so the check begins one edge later.
  logic in_reset;

  initial in_reset = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_reset <= 1'b1;
    else in_reset <= 1'b0;
  end

  logic reset_bad;

  assign reset_bad = in_reset &&
      (cmp_pw_ready || cmp_fsb_ready || cmp_acc_exit_valid != '0 || cmp_fsb_busy != '0);

  a_idle_reset :
  assert property (@(posedge clk) !reset_bad);

  /* verilator lint_on SYNCASYNCNET */

endmodule

// ============================================================================
// Landing queue of one group
// ============================================================================
// The queue checker shares the unit's checker file.
/* verilator lint_off DECLFILENAME */
module ofg_cmp_lanes_chk #(
    parameter int LANES = 32,
    parameter int SLOTS = 4,
    parameter int PORTS = 2,
    parameter int CTX   = 8,
    parameter int CTX_W = 3,
    parameter int DEPTH = 16
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire [DEPTH*LANES*SLOTS-1:0] pend_q,
    input wire [DEPTH*LANES*SLOTS-1:0] clear_entry,
    input wire [PORTS*LANES*SLOTS-1:0] clear_beat,
    input wire [PORTS*LANES*SLOTS-1:0] beat_cover,
    input wire [            PORTS-1:0] beat_live,
    input wire [            DEPTH-1:0] live_q,
    input wire [            DEPTH-1:0] live_d,
    input wire [            DEPTH-1:0] written,
    input wire [      $clog2(DEPTH):0] head_q,
    input wire [      $clog2(DEPTH):0] tail_q,
    input wire [            LANES-1:0] pick_valid,
    input wire [              CTX-1:0] open_first,
    input wire [              CTX-1:0] open_second,
    input wire [      DEPTH*CTX_W-1:0] ctx_q
);

  /* verilator lint_off SYNCASYNCNET */

  localparam int RECS = LANES * SLOTS;
  localparam int IDX_W = $clog2(DEPTH);
  // An entry of a context that is not open waits for the two open ones to
  // drain. The limit assumes the landings of a message come without long
  // gaps, as fsb lands them.
  localparam int AGE_LIMIT = 64 * CTX;

  // ==========================================================================
  // First reset
  // ==========================================================================
  // Assertions wait for the first reset, because the simulator may start
  // with random register contents and with rst_n high until the first
  // edge. A reset held low from time zero has no falling edge, so a clock
  // edge in reset also counts.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(negedge rst_n or posedge clk) if (!rst_n) reset_seen <= 1'b1;

  wire off = !rst_n || !reset_seen;

  // ==========================================================================
  // One pick per lane
  // ==========================================================================
  logic [LANES-1:0] lane_picks_ok;
  logic [LANES-1:0] lane_picked;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      automatic int count = 0;
      for (int e = 0; e < DEPTH; e++) begin
        for (int s = 0; s < SLOTS; s++) count += int'(clear_entry[e*RECS+s*LANES+l]);
      end
      for (int p = 0; p < PORTS; p++) begin
        for (int s = 0; s < SLOTS; s++) count += int'(clear_beat[p*RECS+s*LANES+l]);
      end
      lane_picks_ok[l] = count <= 1;
      lane_picked[l]   = count == 1;
    end
  end

  a_one_eval_per_lane :
  assert property (@(posedge clk) disable iff (off) &lane_picks_ok);

  a_pick_reported :
  assert property (@(posedge clk) disable iff (off) lane_picked == pick_valid);

  // ==========================================================================
  // Picks take pending records of open contexts
  // ==========================================================================
  logic [DEPTH-1:0] entry_open;
  logic [PORTS*RECS-1:0] live_cover;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      live_cover[p*RECS+:RECS] = beat_live[p] ? beat_cover[p*RECS+:RECS] : '0;
    end
    for (int e = 0; e < DEPTH; e++) begin
      automatic logic [CTX_W-1:0] code = ctx_q[e*CTX_W+:CTX_W];
      entry_open[e] = open_first[code] | open_second[code];
    end
  end

  a_pick_pending :
  assert property (@(posedge clk) disable iff (off) (clear_entry & ~pend_q) == '0);

  a_pick_landing :
  assert property (@(posedge clk) disable iff (off) (clear_beat & ~live_cover) == '0);

  logic [DEPTH-1:0] shut_pick;
  logic [DEPTH-1:0] early_leave;
  logic [DEPTH-1:0] dead_pend;
  logic [DEPTH-1:0] old_entry;
  int age_q[DEPTH];

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      shut_pick[e]   = clear_entry[e*RECS+:RECS] != '0 && !entry_open[e];
      // an entry leaves only when every record it held has been evaluated
      early_leave[e] = live_q[e] && !live_d[e] && pend_q[e*RECS+:RECS] != '0;
      dead_pend[e]   = pend_q[e*RECS+:RECS] != '0 && !live_q[e];
      old_entry[e]   = age_q[e] >= AGE_LIMIT;
    end
  end

  // no entry left behind
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < DEPTH; e++) age_q[e] <= 0;
    end else begin
      for (int e = 0; e < DEPTH; e++) begin
        if (live_q[e] && !written[e]) age_q[e] <= age_q[e] + 1;
        else age_q[e] <= 0;
      end
    end
  end

  a_pick_open :
  assert property (@(posedge clk) disable iff (off) shut_pick == '0);

  a_leave_done :
  assert property (@(posedge clk) disable iff (off) early_leave == '0);

  a_pend_live :
  assert property (@(posedge clk) disable iff (off) dead_pend == '0);

  a_entry_drains :
  assert property (@(posedge clk) disable iff (off) old_entry == '0);

  // ==========================================================================
  // No overflow, no record lost
  // ==========================================================================
  logic [IDX_W:0] span;

  assign span = tail_q - head_q;

  a_span :
  assert property (@(posedge clk) disable iff (off) int'(span) <= DEPTH);

  a_write_free :
  assert property (@(posedge clk) disable iff (off) (written & live_q) == '0);

  int pending_count;
  int landing_count;
  int taken_count;

  always_comb begin
    pending_count = $countones(pend_q);
    taken_count   = $countones(clear_entry) + $countones(clear_beat);
    landing_count = 0;
    for (int p = 0; p < PORTS; p++) begin
      if (beat_live[p]) landing_count += $countones(beat_cover[p*RECS+:RECS]);
    end
  end

  int   expect_q;
  logic armed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_q <= 0;
      armed_q  <= 1'b0;
    end else begin
      expect_q <= pending_count + landing_count - taken_count;
      armed_q  <= 1'b1;
    end
  end

  logic lost;

  assign lost = armed_q && pending_count != expect_q;

  a_records_kept :
  assert property (@(posedge clk) disable iff (off) !lost);

  // ==========================================================================
  // Immediate twins for the formal tools
  // ==========================================================================
`ifdef FORMAL
  always @(*) begin
    if (rst_n) begin
      f_one_eval_per_lane : assert (&lane_picks_ok);
      f_pick_reported : assert (lane_picked == pick_valid);
      f_pick_pending : assert ((clear_entry & ~pend_q) == '0);
      f_pick_landing : assert ((clear_beat & ~live_cover) == '0);
      f_pick_open : assert (shut_pick == '0);
      f_leave_done : assert (early_leave == '0);
      f_pend_live : assert (dead_pend == '0);
      f_span : assert (int'(span) <= DEPTH);
      f_write_free : assert ((written & live_q) == '0);
      f_records_kept : assert (!lost);
    end
  end
`endif

  /* verilator lint_on SYNCASYNCNET */

endmodule
/* verilator lint_on DECLFILENAME */

bind ofg_cmp ofg_cmp_chk #(
    .GROUPS   (GROUPS),
    .POS_W    (POS_W),
    .DEPTH_MIN(DEPTH_MIN),
    .CTX      (CTX),
    .CTX_W    (CTX_W),
    .PORTS    (PORTS),
    .FEATS    (FEATS),
    .IST_FEATS(IST_FEATS),
    .FEAT_W   (OFG_FEAT_W)
) u_chk (.*);

bind ofg_cmp_lanes ofg_cmp_lanes_chk #(
    .LANES(LANES),
    .SLOTS(SLOTS),
    .PORTS(PORTS),
    .CTX  (CTX),
    .CTX_W(CTX_W),
    .DEPTH(DEPTH)
) u_chk (.*);
