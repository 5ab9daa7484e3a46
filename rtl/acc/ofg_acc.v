// ============================================================================
// ofg_acc.v
// Leaf fetch, score bounds and decision
// ============================================================================

module ofg_acc (
    clk,
    rst_n,
    mdl_cfg_shape,
    mdl_cfg_early,
    mdl_cfg_buy,
    mdl_cfg_sell,
    mdl_cfg_lsum,
    mdl_cfg_usum,
    fsb_ctx_alloc_valid,
    fsb_ctx_alloc_ctx,
    fsb_ctx_alloc_bank,
    fsb_ctx_alloc_live,
    cmp_acc_slot_valid,
    cmp_acc_slot_ctx,
    cmp_acc_exit_valid,
    cmp_acc_exit_slot,
    cmp_acc_exit_leaf,
    fsb_acc_abort_valid,
    fsb_acc_abort_ctx,
    acc_fsb_dec_valid,
    acc_fsb_dec_ctx,
    acc_fsb_dec_decision,
    acc_fsb_dec_early,
    acc_fsb_dec_score,
    acc_fsb_score_valid,
    acc_fsb_score_ctx,
    acc_fsb_score,
    acc_fsb_busy,
    mdl_pw_valid,
    mdl_pw_table,
    mdl_pw_bank,
    mdl_pw_addr,
    mdl_pw_data,
    acc_pw_ready
);

  `include "ofg_params.vh"

  parameter integer GROUPS = OFG_GROUPS;
  parameter integer POS_W = OFG_POS_W;
  parameter integer DEPTH_MIN = 4;
  parameter integer CTX = OFG_CTX;
  parameter integer CTX_W = OFG_CTX_W;

  localparam integer EXITS = 2 * GROUPS;
  localparam integer GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam integer SHAPES = POS_W - DEPTH_MIN + 1;
  localparam integer CODES = 4;
  localparam integer SLOTS = 2;
  localparam integer TREES = GROUPS << (POS_W - DEPTH_MIN);
  localparam integer TREES_W = $clog2(TREES + 1);
  localparam integer TAKE_W = $clog2(EXITS + 1);
  localparam integer COUNT_W = (TREES_W > TAKE_W) ? TREES_W : TAKE_W;
  localparam integer WORD_W = OFG_LEAF_WORD_W;
  localparam integer PW_WORD = OFG_PW_DATA_W / 2;
  localparam integer SW = OFG_SCORE_W;
  localparam integer DEC_W = 2 + 1 + SW;
  localparam integer PW_KEY_W = OFG_PW_TABLE_W + 1 + OFG_PW_ADDR_W;
  localparam [COUNT_W-1:0] TREES_COUNT = TREES[COUNT_W-1:0];

  input wire clk;
  input wire rst_n;

  // bank configuration
  input wire [3:0] mdl_cfg_shape;
  input wire [1:0] mdl_cfg_early;
  input wire [2*SW-1:0] mdl_cfg_buy;
  input wire [2*SW-1:0] mdl_cfg_sell;
  input wire [2*SW-1:0] mdl_cfg_lsum;
  input wire [2*SW-1:0] mdl_cfg_usum;

  // context allocation and abort
  input wire fsb_ctx_alloc_valid;
  input wire [CTX_W-1:0] fsb_ctx_alloc_ctx;
  input wire fsb_ctx_alloc_bank;
  input wire fsb_ctx_alloc_live;
  input wire fsb_acc_abort_valid;
  input wire [CTX_W-1:0] fsb_acc_abort_ctx;

  // exits
  /* verilator lint_off UNUSEDSIGNAL */
  // slot validity is implied by the exits that name the slot
  input wire [1:0] cmp_acc_slot_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [2*CTX_W-1:0] cmp_acc_slot_ctx;
  input wire [EXITS-1:0] cmp_acc_exit_valid;
  input wire [EXITS-1:0] cmp_acc_exit_slot;
  input wire [EXITS*POS_W-1:0] cmp_acc_exit_leaf;

  // decisions and scores
  output reg acc_fsb_dec_valid;
  output reg [CTX_W-1:0] acc_fsb_dec_ctx;
  output reg [1:0] acc_fsb_dec_decision;
  output reg acc_fsb_dec_early;
  output reg [SW-1:0] acc_fsb_dec_score;
  output reg acc_fsb_score_valid;
  output reg [CTX_W-1:0] acc_fsb_score_ctx;
  output reg [SW-1:0] acc_fsb_score;
  output wire [CTX-1:0] acc_fsb_busy;

  // profile writes
  input wire mdl_pw_valid;
  input wire [OFG_PW_TABLE_W-1:0] mdl_pw_table;
  input wire mdl_pw_bank;
  input wire [OFG_PW_ADDR_W-1:0] mdl_pw_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  // the padding of each 64-bit leaf word is unused
  input wire [OFG_PW_DATA_W-1:0] mdl_pw_data;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire acc_pw_ready;

  genvar gw;
  genvar gs;
  genvar gg;
  genvar gc;

  // ==========================================================================
  // Context state
  // ==========================================================================
  reg  [           CTX-1:0] ctx_bank_q;
  reg  [         2*CTX-1:0] ctx_shape_q;
  reg  [           CTX-1:0] ctx_early_q;
  reg  [           CTX-1:0] ctx_open_q;
  reg  [        CTX*SW-1:0] low_q;
  reg  [        CTX*SW-1:0] high_q;
  reg  [   CTX*COUNT_W-1:0] remaining_q;

  // decisions and scores waiting for the output register
  reg  [           CTX-1:0] dec_wait_q;
  reg  [     CTX*DEC_W-1:0] dec_hold_q;
  reg  [           CTX-1:0] score_wait_q;

  // ==========================================================================
  // Leaf writes
  // ==========================================================================
  // The bus is registered before any use. A beat carries two leaves of one
  // group, and both land in the same memory, so the copy moves to a write
  // buffer that writes one word per free cycle. Ready is high only when the
  // buffer will be empty and the copy free in the next cycle, so a ready acc
  // never owes a write. The key of the last beat retired is kept until the
  // bus shows no beat, and a copy with that key is dropped.
  reg                       run_q;
  reg                       pw_ready_q;
  reg                       pw_valid_q;
  reg  [OFG_PW_TABLE_W-1:0] pw_table_q;
  reg                       pw_bank_q;
  reg  [ OFG_PW_ADDR_W-1:0] pw_addr_q;
  reg  [      2*WORD_W-1:0] pw_data_q;
  reg                       pw_offered_q;
  reg                       pw_last_valid_q;
  reg  [      PW_KEY_W-1:0] pw_last_key_q;
  reg  [               1:0] wb_valid_q;
  reg  [       GROUP_W-1:0] wb_group_q;
  reg                       wb_mem_q;
  reg  [       2*POS_W-1:0] wb_addr_q;
  reg  [      2*WORD_W-1:0] wb_data_q;

  wire                      pw_accept = mdl_pw_valid && pw_ready_q;
  wire [      PW_KEY_W-1:0] pw_key = {pw_table_q, pw_bank_q, pw_addr_q};
  wire                      pw_repeat = pw_last_valid_q && (pw_key == pw_last_key_q);
  wire                      pw_leaf = pw_valid_q && !pw_repeat && (pw_table_q == OFG_TBL_LEAF);

  wire [         EXITS-1:0] port_free = ~cmp_acc_exit_valid;
  wire                      wb_free = port_free[2*wb_group_q+wb_mem_q];
  wire                      wb_fire = (|wb_valid_q) & wb_free;
  wire                      wb_word = ~wb_valid_q[0];
  wire                      wb_open = (wb_valid_q == 2'b00) || (wb_fire && (wb_valid_q != 2'b11));
  wire                      pw_move = pw_leaf && wb_open;
  wire                      pw_retire = pw_valid_q && (pw_move || !pw_leaf);

  wire [         POS_W-2:0] pw_pair = pw_addr_q[POS_W-2:0];
  wire [       GROUP_W-1:0] pw_group = pw_addr_q[POS_W-1+:GROUP_W];
  wire [               1:0] pw_shape = mdl_cfg_shape[2*pw_bank_q+:2];

  // The two leaves of a beat differ in bit 0 only, so they share a memory.
  wire [       2*POS_W-1:0] pw_addr;
  wire [         CODES-1:0] pw_mem_by_shape;
  wire                      pw_mem = pw_mem_by_shape[pw_shape];

  generate
    for (gw = 0; gw < 2; gw = gw + 1) begin : g_pw_leaf
      localparam [0:0] HALF = gw;

      wire [POS_W-1:0] leaf = {pw_pair, HALF};
      wire [POS_W-2:0] upper = leaf[POS_W-1:1];
      wire [CODES*(POS_W-1)-1:0] index_by_shape;

      for (gs = 0; gs < CODES; gs = gs + 1) begin : g_shape
        if (gs < SHAPES) begin : g_used
          localparam integer SEL = (DEPTH_MIN + gs < POS_W) ? DEPTH_MIN + gs : POS_W - 1;
          localparam [POS_W-2:0] LOW = (1 << SEL) - 1;
          assign index_by_shape[gs*(POS_W-1)+:POS_W-1] = (upper & ~LOW) | (leaf[POS_W-2:0] & LOW);
          if (gw == 1) begin : g_mem
            assign pw_mem_by_shape[gs] = leaf[SEL];
          end
        end else begin : g_unused
          assign index_by_shape[gs*(POS_W-1)+:POS_W-1] = {(POS_W - 1) {1'b0}};
          if (gw == 1) begin : g_mem
            assign pw_mem_by_shape[gs] = 1'b0;
          end
        end
      end

      assign pw_addr[gw*POS_W+:POS_W] = {pw_bank_q, index_by_shape[pw_shape*(POS_W-1)+:POS_W-1]};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q           <= 1'b0;
      pw_ready_q      <= 1'b0;
      pw_valid_q      <= 1'b0;
      pw_offered_q    <= 1'b0;
      pw_last_valid_q <= 1'b0;
      pw_last_key_q   <= {PW_KEY_W{1'b0}};
      wb_valid_q      <= 2'b00;
    end else begin
      run_q        <= 1'b1;
      pw_ready_q   <= run_q && wb_open && !pw_move && !(pw_valid_q && !pw_retire);
      pw_offered_q <= mdl_pw_valid;
      if (pw_accept) begin
        pw_valid_q <= 1'b1;
      end else if (pw_retire) begin
        pw_valid_q <= 1'b0;
      end
      if (!pw_offered_q) begin
        pw_last_valid_q <= 1'b0;
      end else if (pw_retire) begin
        pw_last_valid_q <= 1'b1;
        pw_last_key_q   <= pw_key;
      end
      if (pw_move) begin
        wb_valid_q <= 2'b11;
      end else if (wb_fire) begin
        wb_valid_q[wb_word] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (pw_accept) begin
      pw_table_q <= mdl_pw_table;
      pw_bank_q  <= mdl_pw_bank;
      pw_addr_q  <= mdl_pw_addr;
      pw_data_q  <= {mdl_pw_data[PW_WORD+:WORD_W], mdl_pw_data[WORD_W-1:0]};
    end
    if (pw_move) begin
      wb_group_q <= pw_group;
      wb_mem_q   <= pw_mem;
      wb_addr_q  <= pw_addr;
      wb_data_q  <= pw_data_q;
    end
  end

  assign acc_pw_ready = pw_ready_q;

  // ==========================================================================
  // Leaf read
  // ==========================================================================
  wire [CTX_W-1:0] slot0_ctx = cmp_acc_slot_ctx[0+:CTX_W];
  wire [CTX_W-1:0] slot1_ctx = cmp_acc_slot_ctx[CTX_W+:CTX_W];
  wire [SLOTS-1:0] slot_bank = {ctx_bank_q[slot1_ctx], ctx_bank_q[slot0_ctx]};
  wire [2*SLOTS-1:0] slot_shape = {ctx_shape_q[2*slot1_ctx+:2], ctx_shape_q[2*slot0_ctx+:2]};

  wire [EXITS-1:0] leaf_valid;
  wire [EXITS-1:0] leaf_slot;
  wire [EXITS*OFG_DIST_W-1:0] leaf_low;
  wire [EXITS*OFG_DIST_W-1:0] leaf_high;

  generate
    for (gg = 0; gg < GROUPS; gg = gg + 1) begin : g_group
      wire [1:0] wr_en = {2{wb_fire & (wb_group_q == gg)}} & {wb_mem_q, ~wb_mem_q};

      ofg_acc_leaf #(
          .POS_W    (POS_W),
          .DEPTH_MIN(DEPTH_MIN)
      ) u_leaf (
          .clk       (clk),
          .rst_n     (rst_n),
          .slot_bank (slot_bank),
          .slot_shape(slot_shape),
          .exit_valid(cmp_acc_exit_valid[2*gg+:2]),
          .exit_slot (cmp_acc_exit_slot[2*gg+:2]),
          .exit_leaf (cmp_acc_exit_leaf[2*gg*POS_W+:2*POS_W]),
          .wr_en     (wr_en),
          .wr_addr   (wb_addr_q[wb_word*POS_W+:POS_W]),
          .wr_data   (wb_data_q[wb_word*WORD_W+:WORD_W]),
          .read_valid(leaf_valid[2*gg+:2]),
          .read_slot (leaf_slot[2*gg+:2]),
          .dist_low  (leaf_low[2*gg*OFG_DIST_W+:2*OFG_DIST_W]),
          .dist_high (leaf_high[2*gg*OFG_DIST_W+:2*OFG_DIST_W])
      );
    end
  endgenerate

  reg [      SLOTS-1:0] slot_used;
  reg [      SLOTS-1:0] read_valid_q;
  reg [SLOTS*CTX_W-1:0] read_ctx_q;

  always @(*) begin
    slot_used[0] = |(cmp_acc_exit_valid & ~cmp_acc_exit_slot);
    slot_used[1] = |(cmp_acc_exit_valid & cmp_acc_exit_slot);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= {SLOTS{1'b0}};
      read_ctx_q   <= {SLOTS * CTX_W{1'b0}};
    end else begin
      read_valid_q <= slot_used;
      read_ctx_q   <= cmp_acc_slot_ctx;
    end
  end

  // ==========================================================================
  // Bounds and decision, one cycle after the exits
  // ==========================================================================
  wire [CTX-1:0] abort_hit = {{(CTX - 1) {1'b0}}, fsb_acc_abort_valid} << fsb_acc_abort_ctx;

  wire [SLOTS-1:0] slot_done;
  wire [SLOTS-1:0] slot_decide;
  wire [SLOTS*SW-1:0] slot_low;
  wire [SLOTS*SW-1:0] slot_high;
  wire [SLOTS*COUNT_W-1:0] slot_remaining;
  wire [SLOTS*DEC_W-1:0] slot_dec;

  generate
    for (gs = 0; gs < SLOTS; gs = gs + 1) begin : g_slot
      localparam [0:0] SLOT = gs;

      wire [CTX_W-1:0] ctx = read_ctx_q[gs*CTX_W+:CTX_W];
      wire bank = ctx_bank_q[ctx];
      wire [EXITS-1:0] take = leaf_valid & ~(leaf_slot ^{EXITS{SLOT}});

      wire done;
      wire decide;
      wire [1:0] decision;
      wire early;
      wire [SW-1:0] score;

      ofg_acc_bound #(
          .EXITS  (EXITS),
          .COUNT_W(COUNT_W)
      ) u_bound (
          .take          (take),
          .dist_low      (leaf_low),
          .dist_high     (leaf_high),
          .low           (low_q[ctx*SW+:SW]),
          .high          (high_q[ctx*SW+:SW]),
          .remaining     (remaining_q[ctx*COUNT_W+:COUNT_W]),
          .buy           (mdl_cfg_buy[bank*SW+:SW]),
          .sell          (mdl_cfg_sell[bank*SW+:SW]),
          .early_on      (ctx_early_q[ctx]),
          .open          (ctx_open_q[ctx]),
          .low_next      (slot_low[gs*SW+:SW]),
          .high_next     (slot_high[gs*SW+:SW]),
          .remaining_next(slot_remaining[gs*COUNT_W+:COUNT_W]),
          .done          (done),
          .decide        (decide),
          .decision      (decision),
          .early         (early),
          .score         (score)
      );

      // A decision that would leave after its context's abort cycle is dropped.
      assign slot_done[gs] = read_valid_q[gs] & done;
      assign slot_decide[gs] = read_valid_q[gs] & decide & ~abort_hit[ctx];
      assign slot_dec[gs*DEC_W+:DEC_W] = {decision, early, score};
    end
  endgenerate

  // ==========================================================================
  // Allocation
  // ==========================================================================
  // Starting bounds that already clear a threshold are decided at the first
  // exit, because the bounds only narrow. A message refused by its checks has
  // no exit and so never takes a decision that would race its abort.
  wire [SW-1:0] alloc_low = mdl_cfg_lsum[fsb_ctx_alloc_bank*SW+:SW];
  wire [SW-1:0] alloc_high = mdl_cfg_usum[fsb_ctx_alloc_bank*SW+:SW];
  wire [1:0] alloc_shape = mdl_cfg_shape[2*fsb_ctx_alloc_bank+:2];
  wire alloc_early = mdl_cfg_early[fsb_ctx_alloc_bank];

  wire [CODES*COUNT_W-1:0] trees_by_shape;

  generate
    for (gw = 0; gw < CODES; gw = gw + 1) begin : g_trees
      if (gw < SHAPES) begin : g_used
        assign trees_by_shape[gw*COUNT_W+:COUNT_W] = TREES_COUNT >> gw;
      end else begin : g_unused
        assign trees_by_shape[gw*COUNT_W+:COUNT_W] = {COUNT_W{1'b0}};
      end
    end
  endgenerate

  // ==========================================================================
  // Output selection
  // ==========================================================================
  // Waiting decisions leave first, lowest context first, then slot 0 and
  // slot 1. Whatever is not sent waits in its context.
  wire [CTX-1:0] dec_ready = dec_wait_q & ~abort_hit;
  wire [CTX-1:0] dec_pick = dec_ready & ~(dec_ready - 1'b1);
  wire [SLOTS-1:0] dec_send = {
    ~(|dec_ready) & ~slot_decide[0] & slot_decide[1], ~(|dec_ready) & slot_decide[0]
  };

  wire [CTX-1:0] score_pick = score_wait_q & ~(score_wait_q - 1'b1);
  wire [SLOTS-1:0] score_send = {
    ~(|score_wait_q) & ~slot_done[0] & slot_done[1], ~(|score_wait_q) & slot_done[0]
  };

  reg [CTX_W-1:0] dec_index;
  reg [CTX_W-1:0] score_index;
  integer c;

  always @(*) begin
    dec_index   = {CTX_W{1'b0}};
    score_index = {CTX_W{1'b0}};
    for (c = CTX - 1; c >= 0; c = c - 1) begin
      if (dec_pick[c]) begin
        dec_index = c[CTX_W-1:0];
      end
      if (score_pick[c]) begin
        score_index = c[CTX_W-1:0];
      end
    end
  end

  wire [DEC_W-1:0] dec_held = dec_hold_q[dec_index*DEC_W+:DEC_W];
  wire [DEC_W-1:0] dec_out = (|dec_ready) ? dec_held :
      dec_send[0] ? slot_dec[0+:DEC_W] : slot_dec[DEC_W+:DEC_W];
  wire [CTX_W-1:0] dec_ctx = (|dec_ready) ? dec_index :
      dec_send[0] ? read_ctx_q[0+:CTX_W] : read_ctx_q[CTX_W+:CTX_W];

  wire [SW-1:0] score_out = (|score_wait_q) ? low_q[score_index*SW+:SW] :
      score_send[0] ? slot_low[0+:SW] : slot_low[SW+:SW];
  wire [CTX_W-1:0] score_ctx = (|score_wait_q) ? score_index :
      score_send[0] ? read_ctx_q[0+:CTX_W] : read_ctx_q[CTX_W+:CTX_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_fsb_dec_valid    <= 1'b0;
      acc_fsb_dec_ctx      <= {CTX_W{1'b0}};
      acc_fsb_dec_decision <= OFG_DEC_NONE;
      acc_fsb_dec_early    <= 1'b0;
      acc_fsb_dec_score    <= {SW{1'b0}};
      acc_fsb_score_valid  <= 1'b0;
      acc_fsb_score_ctx    <= {CTX_W{1'b0}};
      acc_fsb_score        <= {SW{1'b0}};
    end else begin
      acc_fsb_dec_valid <= (|dec_ready) | (|slot_decide);
      if ((|dec_ready) | (|slot_decide)) begin
        acc_fsb_dec_ctx <= dec_ctx;
        {acc_fsb_dec_decision, acc_fsb_dec_early, acc_fsb_dec_score} <= dec_out;
      end
      acc_fsb_score_valid <= (|score_wait_q) | (|slot_done);
      if ((|score_wait_q) | (|slot_done)) begin
        acc_fsb_score_ctx <= score_ctx;
        acc_fsb_score     <= score_out;
      end
    end
  end

  // ==========================================================================
  // Context update
  // ==========================================================================
  reg  [CTX-1:0] busy_q;
  wire [CTX-1:0] busy_next;

  generate
    for (gc = 0; gc < CTX; gc = gc + 1) begin : g_ctx
      localparam [CTX_W-1:0] CODE = gc;

      wire alloc = fsb_ctx_alloc_valid & (fsb_ctx_alloc_ctx == CODE);
      wire [SLOTS-1:0] hit = read_valid_q & {
        read_ctx_q[CTX_W+:CTX_W] == CODE, read_ctx_q[0+:CTX_W] == CODE
      };
      wire [SLOTS-1:0] decide_here = slot_decide & hit;
      wire [SLOTS-1:0] done_here = slot_done & hit;
      wire dec_park = |(decide_here & ~dec_send);
      wire score_park = |(done_here & ~score_send);

      // next values of the busy terms
      wire hit_next = (slot_used[0] & (cmp_acc_slot_ctx[0+:CTX_W] == CODE)) |
                      (slot_used[1] & (cmp_acc_slot_ctx[CTX_W+:CTX_W] == CODE));
      wire dec_wait_next = ~alloc & (dec_park | (dec_wait_q[gc] & ~(abort_hit[gc] | dec_pick[gc])));
      wire score_wait_next = ~alloc & (score_park | (score_wait_q[gc] & ~score_pick[gc]));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ctx_bank_q[gc] <= 1'b0;
          ctx_shape_q[2*gc+:2] <= 2'd0;
          ctx_early_q[gc] <= 1'b0;
          ctx_open_q[gc] <= 1'b0;
          low_q[gc*SW+:SW] <= {SW{1'b0}};
          high_q[gc*SW+:SW] <= {SW{1'b0}};
          remaining_q[gc*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
          dec_wait_q[gc] <= 1'b0;
          dec_hold_q[gc*DEC_W+:DEC_W] <= {DEC_W{1'b0}};
          score_wait_q[gc] <= 1'b0;
        end else if (alloc) begin
          ctx_bank_q[gc] <= fsb_ctx_alloc_bank;
          ctx_shape_q[2*gc+:2] <= alloc_shape;
          ctx_early_q[gc] <= alloc_early;
          ctx_open_q[gc] <= fsb_ctx_alloc_live;
          low_q[gc*SW+:SW] <= alloc_low;
          high_q[gc*SW+:SW] <= alloc_high;
          remaining_q[gc*COUNT_W+:COUNT_W] <= trees_by_shape[alloc_shape*COUNT_W+:COUNT_W];
          dec_wait_q[gc] <= 1'b0;
          score_wait_q[gc] <= 1'b0;
        end else begin
          // the two slots always hold different contexts
          if (hit[0]) begin
            low_q[gc*SW+:SW] <= slot_low[0+:SW];
            high_q[gc*SW+:SW] <= slot_high[0+:SW];
            remaining_q[gc*COUNT_W+:COUNT_W] <= slot_remaining[0+:COUNT_W];
          end else if (hit[1]) begin
            low_q[gc*SW+:SW] <= slot_low[SW+:SW];
            high_q[gc*SW+:SW] <= slot_high[SW+:SW];
            remaining_q[gc*COUNT_W+:COUNT_W] <= slot_remaining[COUNT_W+:COUNT_W];
          end

          if (abort_hit[gc] | (|decide_here)) begin
            ctx_open_q[gc] <= 1'b0;
          end

          if (dec_park) begin
            dec_wait_q[gc] <= 1'b1;
            dec_hold_q[gc*DEC_W+:DEC_W] <= decide_here[0] ? slot_dec[0+:DEC_W] :
                slot_dec[DEC_W+:DEC_W];
          end else if (abort_hit[gc] | dec_pick[gc]) begin
            dec_wait_q[gc] <= 1'b0;
          end

          if (score_park) begin
            score_wait_q[gc] <= 1'b1;
          end else if (score_pick[gc]) begin
            score_wait_q[gc] <= 1'b0;
          end
        end
      end

      // The exit cycle is left out, because cmp holds cmp_fsb_busy for the
      // context of every exit in that cycle, and fsb releases a context only
      // while both flags are clear. Busy is registered from the next values
      // of its terms, so the port sees no logic behind the slot registers.
      assign busy_next[gc] = hit_next | dec_wait_next | score_wait_next;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= {CTX{1'b0}};
    end else begin
      busy_q <= busy_next;
    end
  end

  assign acc_fsb_busy = busy_q;

endmodule
