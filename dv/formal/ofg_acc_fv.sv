// ============================================================================
// ofg_acc_fv.sv
// Formal harness of acc, two trees of depth 2
// ============================================================================

module ofg_acc_fv (
    input wire         clk,
    input wire         rst_n,
    input wire         alloc_request,
    input wire         alloc_bank,
    input wire         alloc_live,
    input wire [  3:0] alloc_leaves,
    input wire [  1:0] slot_request,
    input wire [  1:0] slot_ctx,
    input wire [  3:0] exit_request,
    input wire [  3:0] exit_slot,
    input wire         abort_request,
    input wire         abort_ctx,
    input wire [  1:0] release_request,
    input wire [255:0] leaf_value_in,
    input wire [ 47:0] buy_in,
    input wire [ 47:0] sell_in,
    input wire [  1:0] early_in
);

  localparam integer GROUPS = 2;
  localparam integer POS_W = 2;
  localparam integer CTX = 2;
  localparam integer EXITS = 2 * GROUPS;
  localparam integer SW = 24;

  reg init_q = 1'b1;

  always @(posedge clk) init_q <= 1'b0;

  // ==========================================================================
  // Bank contents
  // ==========================================================================
  // Leaf values and thresholds are free, taken in the reset cycle and held.
  // Only the bits the environment leaves free are held, and every word
  // derived from them is a function of the held bits. Each group holds one
  // tree of four leaves, and a leaf word carries its value and its distances
  // to the tree minimum and maximum, as the image builder writes them.
  reg [31:0] leaf_held;
  reg [ 9:0] buy_held;
  reg [ 9:0] sell_held;
  reg [ 1:0] early_on;
  integer k;

  always @(posedge clk) begin
    if (init_q) begin
      for (k = 0; k < 16; k = k + 1) begin
        leaf_held[2*k+:2] <= leaf_value_in[16*k+:2];
      end
      buy_held  <= {buy_in[24+:5], buy_in[0+:5]};
      sell_held <= {sell_in[24+:5], sell_in[0+:5]};
      early_on  <= early_in;
    end
  end

  wire [255:0] leaf_value;
  wire [ 47:0] buy = {{19{buy_held[9]}}, buy_held[9:5], {19{buy_held[4]}}, buy_held[4:0]};
  wire [ 47:0] sell = {{19{sell_held[9]}}, sell_held[9:5], {19{sell_held[4]}}, sell_held[4:0]};

  genvar gl;
  generate
    for (gl = 0; gl < 16; gl = gl + 1) begin : g_leaf
      assign leaf_value[16*gl+:16] = {{14{leaf_held[2*gl+1]}}, leaf_held[2*gl+:2]};
    end
  endgenerate

  function automatic signed [23:0] buy_of(input bank);
    buy_of = buy[24*bank+:24];
  endfunction

  function automatic signed [23:0] sell_of(input bank);
    sell_of = sell[24*bank+:24];
  endfunction

  function automatic signed [15:0] held_value(input bank, input group, input [1:0] leaf);
    held_value = leaf_value[16*{bank, group, leaf}+:16];
  endfunction

  function automatic signed [15:0] tree_min(input bank, input group);
    integer i;
    begin
      tree_min = held_value(bank, group, 2'd0);
      for (i = 1; i < 4; i = i + 1) begin
        if (held_value(bank, group, i[1:0]) < tree_min) tree_min = held_value(bank, group, i[1:0]);
      end
    end
  endfunction

  function automatic signed [15:0] tree_max(input bank, input group);
    integer i;
    begin
      tree_max = held_value(bank, group, 2'd0);
      for (i = 1; i < 4; i = i + 1) begin
        if (held_value(bank, group, i[1:0]) > tree_max) tree_max = held_value(bank, group, i[1:0]);
      end
    end
  endfunction

  function automatic [47:0] leaf_word(input bank, input group, input [1:0] leaf);
    reg signed [16:0] to_min;
    reg signed [16:0] to_max;
    begin
      to_min = held_value(bank, group, leaf) - tree_min(bank, group);
      to_max = tree_max(bank, group) - held_value(bank, group, leaf);
      leaf_word = {to_max[15:0], to_min[15:0], held_value(bank, group, leaf)};
    end
  endfunction

  wire signed [SW-1:0] lower_sum[0:1];
  wire signed [SW-1:0] upper_sum[0:1];

  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bank
      assign lower_sum[b] = tree_min(b, 1'b0) + tree_min(b, 1'b1);
      assign upper_sum[b] = tree_max(b, 1'b0) + tree_max(b, 1'b1);
    end
  endgenerate

  // ==========================================================================
  // Leaf memories
  // ==========================================================================
  // Memory m of group g holds leaves {m, i} of both banks at address
  // {bank, i}. The proof script ties each memory's contents to these words.
  wire [4*48-1:0] rom_g0_m0;
  wire [4*48-1:0] rom_g0_m1;
  wire [4*48-1:0] rom_g1_m0;
  wire [4*48-1:0] rom_g1_m1;

  genvar ga;
  generate
    for (ga = 0; ga < 4; ga = ga + 1) begin : g_rom
      assign rom_g0_m0[48*ga+:48] = leaf_word(ga[1], 1'b0, {1'b0, ga[0]});
      assign rom_g0_m1[48*ga+:48] = leaf_word(ga[1], 1'b0, {1'b1, ga[0]});
      assign rom_g1_m0[48*ga+:48] = leaf_word(ga[1], 1'b1, {1'b0, ga[0]});
      assign rom_g1_m1[48*ga+:48] = leaf_word(ga[1], 1'b1, {1'b1, ga[0]});
    end
  endgenerate

  // ==========================================================================
  // Context shadow
  // ==========================================================================
  reg [  CTX-1:0] held_q;
  reg [  CTX-1:0] allocated_q;
  reg [  CTX-1:0] live_q;
  reg [  CTX-1:0] bank_q;
  reg [  CTX-1:0] aborted_q;
  reg [  CTX-1:0] decided_q;
  reg [  CTX-1:0] scored_q;
  reg [2*CTX-1:0] exited_q;
  reg [4*CTX-1:0] leaves_q;

  function automatic signed [SW-1:0] full_score(input ctx);
    full_score = held_value(bank_q[ctx], 1'b0, leaves_q[4*ctx+:2]) +
        held_value(bank_q[ctx], 1'b1, leaves_q[4*ctx+2+:2]);
  endfunction

  function automatic [1:0] decide(input signed [SW-1:0] score, input bank);
    if (score >= buy_of(bank)) decide = 2'd1;
    else if (score <= sell_of(bank)) decide = 2'd2;
    else decide = 2'd0;
  endfunction

  // ==========================================================================
  // Allocation
  // ==========================================================================
  // A context is allocated again only after its release, and the leaves each
  // tree will exit at are fixed at allocation.
  wire alloc_ctx = held_q[0];
  wire alloc_fire = alloc_request && !(&held_q);

  // ==========================================================================
  // Exits
  // ==========================================================================
  wire slot0_valid = slot_request[0] && allocated_q[slot_ctx[0]];
  wire slot1_valid = slot_request[1] && slot0_valid && allocated_q[slot_ctx[1]] &&
      slot_ctx[1] != slot_ctx[0];
  wire [1:0] slot_valid = {slot1_valid, slot0_valid};

  reg [EXITS-1:0] exit_valid;
  reg [EXITS*POS_W-1:0] exit_leaf;
  reg [2*CTX-1:0] exit_now;
  integer p;

  always @(*) begin
    exit_valid = {EXITS{1'b0}};
    exit_leaf  = {EXITS * POS_W{1'b0}};
    exit_now   = {2 * CTX{1'b0}};
    for (p = 0; p < EXITS; p = p + 1) begin
      if (exit_request[p] && slot_valid[exit_slot[p]] &&
          live_q[slot_ctx[exit_slot[p]]] && !exited_q[2*slot_ctx[exit_slot[p]]+p/2] &&
          leaves_q[4*slot_ctx[exit_slot[p]]+2*(p/2)+1] == p[0]) begin
        exit_valid[p] = 1'b1;
        exit_leaf[p*POS_W+:POS_W] = leaves_q[4*slot_ctx[exit_slot[p]]+2*(p/2)+:2];
        exit_now[2*slot_ctx[exit_slot[p]]+p/2] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Abort and release
  // ==========================================================================
  wire abort_fire = abort_request && allocated_q[abort_ctx] && live_q[abort_ctx] &&
      !aborted_q[abort_ctx];

  wire acc_dec_valid;
  wire acc_dec_ctx;
  wire [1:0] acc_dec_decision;
  wire acc_dec_early;
  wire [SW-1:0] acc_dec_score;
  wire acc_score_valid;
  wire acc_score_ctx;
  wire [SW-1:0] acc_score;
  wire [CTX-1:0] acc_busy;

  reg [CTX-1:0] release_fire;
  integer c;

  // cmp keeps a context busy in the cycle of its exits
  always @(*) begin
    for (c = 0; c < CTX; c = c + 1) begin
      release_fire[c] = release_request[c] && allocated_q[c] && !acc_busy[c] &&
          !(|exit_now[2*c+:2]) &&
          (!live_q[c] || aborted_q[c] || (exited_q[2*c+:2] == 2'b11 && decided_q[c] &&
                                          scored_q[c]));
    end
  end

  reg alloc_valid_q;
  reg alloc_ctx_q;
  reg alloc_bank_q;
  reg alloc_live_q;
  reg abort_valid_q;
  reg abort_ctx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q        <= {CTX{1'b0}};
      allocated_q   <= {CTX{1'b0}};
      live_q        <= {CTX{1'b0}};
      aborted_q     <= {CTX{1'b0}};
      decided_q     <= {CTX{1'b0}};
      scored_q      <= {CTX{1'b0}};
      exited_q      <= {2 * CTX{1'b0}};
      alloc_valid_q <= 1'b0;
      abort_valid_q <= 1'b0;
    end else begin
      alloc_valid_q <= alloc_fire;
      abort_valid_q <= abort_fire;
      exited_q      <= exited_q | exit_now;
      if (abort_fire) aborted_q[abort_ctx] <= 1'b1;
      if (acc_dec_valid) decided_q[acc_dec_ctx] <= 1'b1;
      if (acc_score_valid) scored_q[acc_score_ctx] <= 1'b1;
      held_q      <= held_q & ~release_fire;
      allocated_q <= allocated_q & ~release_fire;
      if (alloc_valid_q) begin
        allocated_q[alloc_ctx_q] <= 1'b1;
      end
      if (alloc_fire) begin
        held_q[alloc_ctx]        <= 1'b1;
        live_q[alloc_ctx]        <= alloc_live;
        aborted_q[alloc_ctx]     <= 1'b0;
        decided_q[alloc_ctx]     <= 1'b0;
        scored_q[alloc_ctx]      <= 1'b0;
        exited_q[2*alloc_ctx+:2] <= 2'b00;
      end
    end
  end

  always @(posedge clk) begin
    alloc_ctx_q  <= alloc_ctx;
    alloc_bank_q <= alloc_bank;
    alloc_live_q <= alloc_live;
    abort_ctx_q  <= abort_ctx;
    if (alloc_fire) begin
      bank_q[alloc_ctx] <= alloc_bank;
      leaves_q[4*alloc_ctx+:4] <= alloc_leaves;
    end
  end

  // ==========================================================================
  // Design
  // ==========================================================================
  ofg_acc #(
      .GROUPS   (GROUPS),
      .POS_W    (POS_W),
      .DEPTH_MIN(2),
      .CTX      (CTX),
      .CTX_W    (1)
  ) u_acc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .mdl_cfg_shape       (4'd0),
      .mdl_cfg_early       (early_on),
      .mdl_cfg_buy         (buy),
      .mdl_cfg_sell        (sell),
      .mdl_cfg_lsum        ({lower_sum[1], lower_sum[0]}),
      .mdl_cfg_usum        ({upper_sum[1], upper_sum[0]}),
      .fsb_ctx_alloc_valid (alloc_valid_q),
      .fsb_ctx_alloc_ctx   (alloc_ctx_q),
      .fsb_ctx_alloc_bank  (alloc_bank_q),
      .fsb_ctx_alloc_live  (alloc_live_q),
      .cmp_acc_slot_valid  (slot_valid),
      .cmp_acc_slot_ctx    (slot_ctx),
      .cmp_acc_exit_valid  (exit_valid),
      .cmp_acc_exit_slot   (exit_slot),
      .cmp_acc_exit_leaf   (exit_leaf),
      .fsb_acc_abort_valid (abort_valid_q),
      .fsb_acc_abort_ctx   (abort_ctx_q),
      .acc_fsb_dec_valid   (acc_dec_valid),
      .acc_fsb_dec_ctx     (acc_dec_ctx),
      .acc_fsb_dec_decision(acc_dec_decision),
      .acc_fsb_dec_early   (acc_dec_early),
      .acc_fsb_dec_score   (acc_dec_score),
      .acc_fsb_score_valid (acc_score_valid),
      .acc_fsb_score_ctx   (acc_score_ctx),
      .acc_fsb_score       (acc_score),
      .acc_fsb_busy        (acc_busy),
      .mdl_pw_valid        (1'b0),
      .mdl_pw_table        (3'd0),
      .mdl_pw_bank         (1'b0),
      .mdl_pw_addr         (12'd0),
      .mdl_pw_data         (128'd0),
      .acc_pw_ready        ()
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  always @(*) begin
    assume (rst_n == !init_q);
    for (k = 0; k < 16; k = k + 1) begin
      assume (leaf_value_in[16*k+1+:15] == {15{leaf_value_in[16*k+1]}});
    end
    assume (buy_in[23:5] == {19{buy_in[4]}} && buy_in[47:29] == {19{buy_in[28]}});
    assume (sell_in[23:5] == {19{sell_in[4]}} && sell_in[47:29] == {19{sell_in[28]}});
    assume (sell_of(1'b0) < buy_of(1'b0) && sell_of(1'b1) < buy_of(1'b1));
  end

  // ==========================================================================
  // Properties against the leaf sums
  // ==========================================================================
  wire signed [SW-1:0] dec_full = full_score(acc_dec_ctx);
  wire signed [SW-1:0] score_full = full_score(acc_score_ctx);
  wire dec_bank = bank_q[acc_dec_ctx];

  always @(*) begin
    if (!init_q) begin
      f_decision_agrees : assert (!acc_dec_valid || acc_dec_decision == decide(dec_full, dec_bank));
      f_full_score : assert (!acc_dec_valid || acc_dec_early || acc_dec_score == dec_full);
      f_score_exact : assert (!acc_score_valid || acc_score == score_full);
      f_buy_bound :
      assert (!acc_dec_valid || !acc_dec_early || acc_dec_decision != 2'd1 || ($signed(
          acc_dec_score
      ) >= buy_of(
          dec_bank
      ) && $signed(
          acc_dec_score
      ) <= dec_full));
      f_sell_bound :
      assert (!acc_dec_valid || !acc_dec_early || acc_dec_decision != 2'd2 || ($signed(
          acc_dec_score
      ) <= sell_of(
          dec_bank
      ) && $signed(
          acc_dec_score
      ) >= dec_full));
    end
  end

  // ==========================================================================
  // Invariants
  // ==========================================================================
  // These tie the context state, read pipeline and output registers of the
  // design and the shadow of its checker to the harness shadow, so that every
  // property above is 1-inductive. A context's bounds count an exit once its
  // leaf word has been read and summed, one cycle after the harness marks the
  // tree exited.
  wire [1:0] read_valid = u_acc.read_valid_q;
  wire [1:0] read_ctx = u_acc.read_ctx_q;
  wire [CTX-1:0] ctx_open = u_acc.ctx_open_q;
  wire [CTX-1:0] dec_wait = u_acc.dec_wait_q;
  wire [CTX-1:0] score_wait = u_acc.score_wait_q;
  wire [EXITS-1:0] port_valid = {
    u_acc.g_group[1].u_leaf.rd_valid_q, u_acc.g_group[0].u_leaf.rd_valid_q
  };
  wire [EXITS-1:0] port_slot = {u_acc.g_group[1].u_leaf.rd_slot_q, u_acc.g_group[0].u_leaf.rd_slot_q};
  wire [EXITS*48-1:0] port_word = {
    u_acc.g_group[1].u_leaf.g_mem[1].u_leaves.rdata_q,
    u_acc.g_group[1].u_leaf.g_mem[0].u_leaves.rdata_q,
    u_acc.g_group[0].u_leaf.g_mem[1].u_leaves.rdata_q,
    u_acc.g_group[0].u_leaf.g_mem[0].u_leaves.rdata_q
  };
  wire [CTX-1:0] abort_due = {abort_valid_q && abort_ctx_q, abort_valid_q && !abort_ctx_q};
  wire [CTX-1:0] alloc_due = {alloc_valid_q && alloc_ctx_q, alloc_valid_q && !alloc_ctx_q};
  wire [CTX-1:0] dec_out = {acc_dec_valid && acc_dec_ctx, acc_dec_valid && !acc_dec_ctx};
  wire [CTX-1:0] score_out = {acc_score_valid && acc_score_ctx, acc_score_valid && !acc_score_ctx};

  function automatic signed [15:0] leaf_of(input ctx, input group);
    leaf_of = held_value(bank_q[ctx], group, leaves_q[4*ctx+2*group+:2]);
  endfunction

  function automatic in_flight(input ctx, input group);
    reg port;
    begin
      port = leaves_q[4*ctx+2*group+1];
      in_flight = port_valid[2*group+port] && read_ctx[port_slot[2*group+port]] == ctx;
    end
  endfunction

  function automatic summed(input ctx, input group);
    summed = exited_q[2*ctx+group] && !in_flight(ctx, group);
  endfunction

  function automatic signed [SW-1:0] low_of(input ctx);
    low_of = (summed(ctx, 1'b0) ? leaf_of(ctx, 1'b0) : tree_min(bank_q[ctx], 1'b0)) +
        (summed(ctx, 1'b1) ? leaf_of(ctx, 1'b1) : tree_min(bank_q[ctx], 1'b1));
  endfunction

  function automatic signed [SW-1:0] high_of(input ctx);
    high_of = (summed(ctx, 1'b0) ? leaf_of(ctx, 1'b0) : tree_max(bank_q[ctx], 1'b0)) +
        (summed(ctx, 1'b1) ? leaf_of(ctx, 1'b1) : tree_max(bank_q[ctx], 1'b1));
  endfunction

  // a held decision word keeps every output property
  function automatic held_decision_good(input ctx, input [26:0] word);
    reg [1:0] decision;
    reg early;
    reg signed [SW-1:0] score;
    reg signed [SW-1:0] full;
    begin
      {decision, early, score} = word;
      full = full_score(ctx);
      held_decision_good = decision == decide(full, bank_q[ctx]) && (early || score == full) &&
          (!early || decision != 2'd1 || (score >= buy_of(bank_q[ctx]) && score <= full)) &&
          (!early || decision != 2'd2 || (score <= sell_of(bank_q[ctx]) && score >= full)) &&
          (!early || decision != 2'd0 || score > sell_of(bank_q[ctx]));
    end
  endfunction

  // profile writes, read slots and leaf reads
  always @(*) begin
    if (!init_q) begin
      f_no_writes :
      assert (u_acc.pw_valid_q == 1'b0 && u_acc.wb_valid_q == 2'b00 &&
              u_acc.u_chk.pw_owed_q == 3'd0 && u_acc.u_chk.pw_new_q == 1'b0 &&
              u_acc.u_chk.pw_idle_q == u_acc.pw_ready_q);
      f_checker_on : assert (u_acc.u_chk.reset_seen);
      f_slots_apart : assert (!read_valid[1] || read_ctx[0] != read_ctx[1]);
    end
  end

  genvar gs;
  genvar gp;
  genvar gc;
  generate
    for (gs = 0; gs < 2; gs = gs + 1) begin : g_slot_inv
      always @(*) begin
        if (!init_q) begin
          f_slot_ports :
          assert (read_valid[gs] == |(port_valid & (port_slot ~^ {EXITS{gs[0]}})));
          if (read_valid[gs]) f_slot_ctx : assert (allocated_q[read_ctx[gs]] && live_q[read_ctx[gs]]);
        end
      end
    end

    for (gp = 0; gp < EXITS; gp = gp + 1) begin : g_port_inv
      localparam [0:0] GROUP = gp / 2;
      localparam [0:0] MEM = gp % 2;

      wire ctx = read_ctx[port_slot[gp]];
      wire [1:0] leaf = leaves_q[4*ctx+2*GROUP+:2];

      always @(*) begin
        if (!init_q && port_valid[gp]) begin
          f_port_word :
          assert (exited_q[2*ctx+GROUP] && leaf[1] == MEM &&
                  port_word[48*gp+:48] == leaf_word(bank_q[ctx], GROUP, leaf));
        end
      end
    end

    for (gc = 0; gc < CTX; gc = gc + 1) begin : g_ctx_inv
      wire [SW-1:0] low = u_acc.low_q[SW*gc+:SW];
      wire [SW-1:0] high = u_acc.high_q[SW*gc+:SW];
      wire [2:0] remaining = u_acc.remaining_q[3*gc+:3];
      wire abort_seen = aborted_q[gc] && !abort_due[gc];

      always @(*) begin
        if (!init_q) begin
          f_shape : assert (u_acc.ctx_shape_q[2*gc+:2] == 2'd0);
          f_bounds : assert ($signed(low) <= $signed(high) && (remaining != 3'd0 || low == high));

          // allocation and abort in flight
          f_held : assert (held_q[gc] == (allocated_q[gc] || alloc_due[gc]) &&
                           !(allocated_q[gc] && alloc_due[gc]));
          if (abort_due[gc]) f_abort_due : assert (aborted_q[gc] && live_q[gc]);
          if (alloc_due[gc]) begin
            f_alloc_due :
            assert (alloc_bank_q == bank_q[gc] && alloc_live_q == live_q[gc] && !aborted_q[gc] &&
                    !decided_q[gc] && !scored_q[gc] && exited_q[2*gc+:2] == 2'b00);
          end

          // free context
          if (!allocated_q[gc]) begin
            f_free : assert (!ctx_open[gc] && !dec_wait[gc] && !score_wait[gc] && !dec_out[gc] &&
                             !score_out[gc]);
            f_free_owed :
            assert (!u_acc.u_chk.live_q[gc] || u_acc.u_chk.decided_q[gc] ||
                    u_acc.u_chk.aborted_q[gc] || abort_due[gc]);
          end

          // allocated context
          if (allocated_q[gc]) begin
            f_bank : assert (u_acc.ctx_bank_q[gc] == bank_q[gc]);
            f_low : assert (low == low_of(gc));
            f_high : assert (high == high_of(gc));
            f_remaining : assert (remaining == 3'd2 - summed(gc, 1'b0) - summed(gc, 1'b1));
            f_live_exits : assert (live_q[gc] || exited_q[2*gc+:2] == 2'b00);
            f_open :
            assert (ctx_open[gc] == (live_q[gc] && !abort_seen && !decided_q[gc] &&
                                     !dec_wait[gc] && !dec_out[gc]));

            // one decision
            f_dec_once : assert (!(dec_wait[gc] && dec_out[gc]) &&
                                 !(decided_q[gc] && (dec_wait[gc] || dec_out[gc])));
            if (dec_wait[gc] || dec_out[gc]) f_dec_live : assert (live_q[gc] && !abort_seen);
            if (dec_wait[gc]) begin
              f_dec_held : assert (held_decision_good(gc, u_acc.dec_hold_q[27*gc+:27]));
            end

            // one score, after both trees are summed
            f_score_once : assert (!(score_wait[gc] && score_out[gc]) &&
                                   !(scored_q[gc] && (score_wait[gc] || score_out[gc])));
            if (score_wait[gc] || score_out[gc] || scored_q[gc]) begin
              f_score_done : assert (exited_q[2*gc+:2] == 2'b11 && !in_flight(gc, 1'b0) &&
                                     !in_flight(gc, 1'b1));
            end

            // checker shadow
            f_checker_ctx :
            assert (u_acc.u_chk.live_q[gc] == live_q[gc] && u_acc.u_chk.bank_q[gc] == bank_q[gc] &&
                    u_acc.u_chk.decided_q[gc] == decided_q[gc] &&
                    u_acc.u_chk.scored_q[gc] == scored_q[gc] &&
                    u_acc.u_chk.aborted_q[gc] == abort_seen);
            if (decided_q[gc]) begin
              f_checker_decision :
              assert (u_acc.u_chk.decision_q[2*gc+:2] == decide(full_score(gc), bank_q[gc]));
            end
            if (scored_q[gc]) begin
              f_checker_score : assert (u_acc.u_chk.score_q[SW*gc+:SW] == full_score(gc));
            end
          end
        end
      end
    end
  endgenerate

endmodule
