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
    acc_fsb_busy,
    acc_fsb_done,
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
    acc_trg_valid,
    acc_trg_kind,
    acc_trg_decision,
    acc_trg_score,
    acc_trg_seq,
    acc_trg_slot,
    acc_trg_rgroup,
    acc_trg_mapped,
    acc_trg_enable,
    acc_trg_flags,
    acc_trg_epoch,
    acc_trg_stamp,
    acc_trg_frame,
    acc_trg_ok,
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
  localparam integer DELTA_W = OFG_DIST_W + 1;
  localparam integer TREES = GROUPS << (POS_W - DEPTH_MIN);
  localparam integer COUNT_W = $clog2(TREES + 1);
  localparam integer WORD_W = OFG_LEAF_WORD_W;
  localparam integer PW_WORD = OFG_PW_DATA_W / 2;
  localparam [COUNT_W-1:0] TREES_COUNT = TREES[COUNT_W-1:0];

  input wire clk;
  input wire rst_n;

  // bank configuration
  input wire [3:0] mdl_cfg_shape;
  // Early decision is not built yet. Every decision uses the full score.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [1:0] mdl_cfg_early;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [2*OFG_SCORE_W-1:0] mdl_cfg_buy;
  input wire [2*OFG_SCORE_W-1:0] mdl_cfg_sell;
  input wire [2*OFG_SCORE_W-1:0] mdl_cfg_lsum;
  input wire [2*OFG_SCORE_W-1:0] mdl_cfg_usum;

  // context allocation
  input wire fsb_ctx_alloc_valid;
  input wire [CTX_W-1:0] fsb_ctx_alloc_ctx;
  input wire fsb_ctx_alloc_bank;
  // A context without a bank receives no exits.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire fsb_ctx_alloc_live;
  /* verilator lint_on UNUSEDSIGNAL */

  // exits
  /* verilator lint_off UNUSEDSIGNAL */
  // slot validity is implied by the exits that name the slot
  input wire [1:0] cmp_acc_slot_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [2*CTX_W-1:0] cmp_acc_slot_ctx;
  input wire [EXITS-1:0] cmp_acc_exit_valid;
  input wire [EXITS-1:0] cmp_acc_exit_slot;
  input wire [EXITS*POS_W-1:0] cmp_acc_exit_leaf;
  output wire [CTX-1:0] acc_fsb_busy;
  output wire [CTX-1:0] acc_fsb_done;

  // retire stream
  input wire fsb_acc_ret_valid;
  input wire fsb_acc_ret_kind;
  input wire [CTX_W-1:0] fsb_acc_ret_ctx;
  input wire fsb_acc_ret_bank;
  input wire [OFG_SEQ_W-1:0] fsb_acc_ret_seq;
  input wire [OFG_SLOT_W-1:0] fsb_acc_ret_slot;
  input wire [OFG_RGRP_W-1:0] fsb_acc_ret_rgroup;
  input wire fsb_acc_ret_mapped;
  input wire fsb_acc_ret_enable;
  input wire [OFG_FLAGS_W-1:0] fsb_acc_ret_flags;
  input wire [OFG_EPOCH_W-1:0] fsb_acc_ret_epoch;
  input wire [OFG_STAMP_W-1:0] fsb_acc_ret_stamp;
  input wire [OFG_FRAME_W-1:0] fsb_acc_ret_frame;
  input wire fsb_acc_ret_ok;

  // decisions
  output reg acc_trg_valid;
  output reg acc_trg_kind;
  output reg [1:0] acc_trg_decision;
  output reg [OFG_SCORE_W-1:0] acc_trg_score;
  output reg [OFG_SEQ_W-1:0] acc_trg_seq;
  output reg [OFG_SLOT_W-1:0] acc_trg_slot;
  output reg [OFG_RGRP_W-1:0] acc_trg_rgroup;
  output reg acc_trg_mapped;
  output reg acc_trg_enable;
  output reg [OFG_FLAGS_W-1:0] acc_trg_flags;
  output reg [OFG_EPOCH_W-1:0] acc_trg_epoch;
  output reg [OFG_STAMP_W-1:0] acc_trg_stamp;
  output reg [OFG_FRAME_W-1:0] acc_trg_frame;
  output reg acc_trg_ok;

  // profile writes
  input wire mdl_pw_valid;
  input wire [OFG_PW_TABLE_W-1:0] mdl_pw_table;
  input wire mdl_pw_bank;
  /* verilator lint_off UNUSEDSIGNAL */
  // top address bits and the padding of each 64-bit leaf word are unused
  input wire [OFG_PW_ADDR_W-1:0] mdl_pw_addr;
  input wire [OFG_PW_DATA_W-1:0] mdl_pw_data;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire acc_pw_ready;

  integer                       c;
  integer                       s;

  // ==========================================================================
  // Context state
  // ==========================================================================
  reg     [            CTX-1:0] ctx_bank_q;
  reg     [          2*CTX-1:0] ctx_shape_q;
  reg     [CTX*OFG_SCORE_W-1:0] low_q;
  reg     [CTX*OFG_SCORE_W-1:0] high_q;
  reg     [    CTX*COUNT_W-1:0] count_q;

  // ==========================================================================
  // Leaf writes
  // ==========================================================================
  // A beat carries two leaves of one group, and both land in the same
  // memory, so the beat is held and written one word per free cycle.
  reg                           run_q;
  reg     [                1:0] wb_valid_q;
  reg     [        GROUP_W-1:0] wb_group_q;
  reg                           wb_mem_q;
  reg     [        2*POS_W-1:0] wb_addr_q;
  reg     [       2*WORD_W-1:0] wb_data_q;

  wire                          pw_leaf = mdl_pw_valid & (mdl_pw_table == OFG_TBL_LEAF);
  assign acc_pw_ready = run_q & ~(pw_leaf & (|wb_valid_q));
  wire               pw_take = pw_leaf & run_q & ~(|wb_valid_q);

  wire [  POS_W-2:0] pw_pair = mdl_pw_addr[POS_W-2:0];
  wire [GROUP_W-1:0] pw_group = mdl_pw_addr[POS_W-1+:GROUP_W];
  wire [        1:0] pw_shape = mdl_cfg_shape[2*mdl_pw_bank+:2];

  // The two leaves of a beat differ in bit 0 only, so they share a memory.
  wire [2*POS_W-1:0] pw_addr;
  wire [  CODES-1:0] pw_mem_by_shape;
  wire               pw_mem = pw_mem_by_shape[pw_shape];

  genvar gw;
  genvar gs;
  genvar gg;
  genvar gc;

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

      assign pw_addr[gw*POS_W+:POS_W] = {mdl_pw_bank, index_by_shape[pw_shape*(POS_W-1)+:POS_W-1]};
    end
  endgenerate

  wire [EXITS-1:0] port_free = ~cmp_acc_exit_valid;
  wire wb_free = port_free[2*wb_group_q+wb_mem_q];
  wire wb_fire = (|wb_valid_q) & wb_free;
  wire wb_word = ~wb_valid_q[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q      <= 1'b0;
      wb_valid_q <= 2'b00;
    end else begin
      run_q <= 1'b1;
      if (pw_take) begin
        wb_valid_q <= 2'b11;
      end else if (wb_fire) begin
        wb_valid_q[wb_word] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (pw_take) begin
      wb_group_q <= pw_group;
      wb_mem_q   <= pw_mem;
      wb_addr_q  <= pw_addr;
      wb_data_q  <= {mdl_pw_data[PW_WORD+:WORD_W], mdl_pw_data[WORD_W-1:0]};
    end
  end

  // ==========================================================================
  // Leaf read and group deltas, cycles 6 and 7
  // ==========================================================================
  wire [CTX_W-1:0] slot0_ctx = cmp_acc_slot_ctx[0+:CTX_W];
  wire [CTX_W-1:0] slot1_ctx = cmp_acc_slot_ctx[CTX_W+:CTX_W];
  wire [SLOTS-1:0] slot_bank = {ctx_bank_q[slot1_ctx], ctx_bank_q[slot0_ctx]};
  wire [2*SLOTS-1:0] slot_shape = {ctx_shape_q[2*slot1_ctx+:2], ctx_shape_q[2*slot0_ctx+:2]};

  wire [GROUPS*SLOTS*DELTA_W-1:0] group_low;
  wire [GROUPS*SLOTS*DELTA_W-1:0] group_high;
  wire [GROUPS*SLOTS*2-1:0] group_count;

  generate
    for (gg = 0; gg < GROUPS; gg = gg + 1) begin : g_group
      wire [1:0] wr_en = {2{wb_fire & (wb_group_q == gg)}} & {wb_mem_q, ~wb_mem_q};

      ofg_acc_leaf #(
          .POS_W    (POS_W),
          .DEPTH_MIN(DEPTH_MIN)
      ) u_leaf (
          .clk         (clk),
          .rst_n       (rst_n),
          .slot_bank   (slot_bank),
          .slot_shape  (slot_shape),
          .exit_valid  (cmp_acc_exit_valid[2*gg+:2]),
          .exit_slot   (cmp_acc_exit_slot[2*gg+:2]),
          .exit_leaf   (cmp_acc_exit_leaf[2*gg*POS_W+:2*POS_W]),
          .wr_en       (wr_en),
          .wr_addr     (wb_addr_q[wb_word*POS_W+:POS_W]),
          .wr_data     (wb_data_q[wb_word*WORD_W+:WORD_W]),
          .delta_low_q (group_low[gg*SLOTS*DELTA_W+:SLOTS*DELTA_W]),
          .delta_high_q(group_high[gg*SLOTS*DELTA_W+:SLOTS*DELTA_W]),
          .count_q     (group_count[gg*SLOTS*2+:SLOTS*2])
      );
    end
  endgenerate

  // slot tracking through the bound pipeline
  reg [SLOTS-1:0] slot_used;
  reg [SLOTS-1:0] read_valid_q;
  reg [SLOTS*CTX_W-1:0] read_ctx_q;
  reg [SLOTS-1:0] sum_valid_q;
  reg [SLOTS*CTX_W-1:0] sum_ctx_q;
  reg [SLOTS-1:0] add_valid_q;
  reg [SLOTS*CTX_W-1:0] add_ctx_q;

  always @(*) begin
    slot_used[0] = |(cmp_acc_exit_valid & ~cmp_acc_exit_slot);
    slot_used[1] = |(cmp_acc_exit_valid & cmp_acc_exit_slot);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= {SLOTS{1'b0}};
      sum_valid_q  <= {SLOTS{1'b0}};
      add_valid_q  <= {SLOTS{1'b0}};
    end else begin
      read_valid_q <= slot_used;
      sum_valid_q  <= read_valid_q;
      add_valid_q  <= sum_valid_q;
    end
  end

  always @(posedge clk) begin
    read_ctx_q <= cmp_acc_slot_ctx;
    sum_ctx_q  <= read_ctx_q;
    add_ctx_q  <= sum_ctx_q;
  end

  // ==========================================================================
  // Carry-save stage, cycle 8
  // ==========================================================================
  wire [SLOTS*OFG_SCORE_W-1:0] low_sum;
  wire [SLOTS*OFG_SCORE_W-1:0] low_carry;
  wire [SLOTS*OFG_SCORE_W-1:0] high_sum;
  wire [SLOTS*OFG_SCORE_W-1:0] high_carry;
  wire [    SLOTS*COUNT_W-1:0] exits_in_sum;

  reg  [SLOTS*OFG_SCORE_W-1:0] low_sum_q;
  reg  [SLOTS*OFG_SCORE_W-1:0] low_carry_q;
  reg  [SLOTS*OFG_SCORE_W-1:0] high_sum_q;
  reg  [SLOTS*OFG_SCORE_W-1:0] high_carry_q;
  reg  [    SLOTS*COUNT_W-1:0] exits_q;

  generate
    for (gs = 0; gs < SLOTS; gs = gs + 1) begin : g_slot
      wire    [GROUPS*OFG_SCORE_W-1:0] low_operands;
      wire    [GROUPS*OFG_SCORE_W-1:0] high_operands;
      reg     [           COUNT_W-1:0] exits;
      integer                          group;

      for (gg = 0; gg < GROUPS; gg = gg + 1) begin : g_operand
        assign low_operands[gg*OFG_SCORE_W+:OFG_SCORE_W] = {
          {(OFG_SCORE_W - DELTA_W) {1'b0}}, group_low[(gg*SLOTS+gs)*DELTA_W+:DELTA_W]
        };
        assign high_operands[gg*OFG_SCORE_W+:OFG_SCORE_W] = {
          {(OFG_SCORE_W - DELTA_W) {1'b0}}, group_high[(gg*SLOTS+gs)*DELTA_W+:DELTA_W]
        };
      end

      always @(*) begin
        exits = {COUNT_W{1'b0}};
        for (group = 0; group < GROUPS; group = group + 1) begin
          exits = exits + {{(COUNT_W - 2) {1'b0}}, group_count[(group*SLOTS+gs)*2+:2]};
        end
      end

      assign exits_in_sum[gs*COUNT_W+:COUNT_W] = exits;

      ofg_acc_csa #(
          .N(GROUPS),
          .W(OFG_SCORE_W)
      ) u_low_csa (
          .operands(low_operands),
          .sum     (low_sum[gs*OFG_SCORE_W+:OFG_SCORE_W]),
          .carry   (low_carry[gs*OFG_SCORE_W+:OFG_SCORE_W])
      );

      ofg_acc_csa #(
          .N(GROUPS),
          .W(OFG_SCORE_W)
      ) u_high_csa (
          .operands(high_operands),
          .sum     (high_sum[gs*OFG_SCORE_W+:OFG_SCORE_W]),
          .carry   (high_carry[gs*OFG_SCORE_W+:OFG_SCORE_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    low_sum_q    <= low_sum;
    low_carry_q  <= low_carry;
    high_sum_q   <= high_sum;
    high_carry_q <= high_carry;
    exits_q      <= exits_in_sum;
  end

  // ==========================================================================
  // Bound update, cycle 9
  // ==========================================================================
  // L + sum + carry goes through one more 3:2 level. U - sum - carry is
  // U + ~sum + ~carry + 2, with one +1 in the free carry bit and one as
  // carry-in. The carry out of the top bit is dropped, so bounds are modulo
  // 2^24.
  wire [SLOTS*OFG_SCORE_W-1:0] low_next;
  wire [SLOTS*OFG_SCORE_W-1:0] high_next;

  generate
    for (gs = 0; gs < SLOTS; gs = gs + 1) begin : g_bound
      wire [CTX_W-1:0] ctx = add_ctx_q[gs*CTX_W+:CTX_W];

      wire [OFG_SCORE_W-1:0] low = low_q[ctx*OFG_SCORE_W+:OFG_SCORE_W];
      wire [OFG_SCORE_W-1:0] low_x = low_sum_q[gs*OFG_SCORE_W+:OFG_SCORE_W];
      wire [OFG_SCORE_W-1:0] low_y = low_carry_q[gs*OFG_SCORE_W+:OFG_SCORE_W];
      wire [OFG_SCORE_W-2:0] low_majority = (low[OFG_SCORE_W-2:0] & low_x[OFG_SCORE_W-2:0]) |
          (low[OFG_SCORE_W-2:0] & low_y[OFG_SCORE_W-2:0]) |
          (low_x[OFG_SCORE_W-2:0] & low_y[OFG_SCORE_W-2:0]);

      wire [OFG_SCORE_W-1:0] high = high_q[ctx*OFG_SCORE_W+:OFG_SCORE_W];
      wire [OFG_SCORE_W-1:0] high_x = ~high_sum_q[gs*OFG_SCORE_W+:OFG_SCORE_W];
      wire [OFG_SCORE_W-1:0] high_y = ~high_carry_q[gs*OFG_SCORE_W+:OFG_SCORE_W];
      wire [OFG_SCORE_W-2:0] high_majority = (high[OFG_SCORE_W-2:0] & high_x[OFG_SCORE_W-2:0]) |
          (high[OFG_SCORE_W-2:0] & high_y[OFG_SCORE_W-2:0]) |
          (high_x[OFG_SCORE_W-2:0] & high_y[OFG_SCORE_W-2:0]);

      assign low_next[gs*OFG_SCORE_W+:OFG_SCORE_W] = (low ^ low_x ^ low_y) + {low_majority, 1'b0};
      assign high_next[gs*OFG_SCORE_W+:OFG_SCORE_W] = (high ^ high_x ^ high_y) +
          {high_majority, 1'b1} + 1'b1;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_bank_q  <= {CTX{1'b0}};
      ctx_shape_q <= {2 * CTX{1'b0}};
      low_q       <= {CTX * OFG_SCORE_W{1'b0}};
      high_q      <= {CTX * OFG_SCORE_W{1'b0}};
      count_q     <= {CTX * COUNT_W{1'b0}};
    end else begin
      for (c = 0; c < CTX; c = c + 1) begin
        if (fsb_ctx_alloc_valid && fsb_ctx_alloc_ctx == c[CTX_W-1:0]) begin
          ctx_bank_q[c] <= fsb_ctx_alloc_bank;
          ctx_shape_q[2*c+:2] <= mdl_cfg_shape[2*fsb_ctx_alloc_bank+:2];
          low_q[c*OFG_SCORE_W+:OFG_SCORE_W] <=
              mdl_cfg_lsum[fsb_ctx_alloc_bank*OFG_SCORE_W+:OFG_SCORE_W];
          high_q[c*OFG_SCORE_W+:OFG_SCORE_W] <=
              mdl_cfg_usum[fsb_ctx_alloc_bank*OFG_SCORE_W+:OFG_SCORE_W];
          count_q[c*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
        end else begin
          // the two slots always hold different contexts
          for (s = 0; s < SLOTS; s = s + 1) begin
            if (add_valid_q[s] && add_ctx_q[s*CTX_W+:CTX_W] == c[CTX_W-1:0]) begin
              low_q[c*OFG_SCORE_W+:OFG_SCORE_W] <= low_next[s*OFG_SCORE_W+:OFG_SCORE_W];
              high_q[c*OFG_SCORE_W+:OFG_SCORE_W] <= high_next[s*OFG_SCORE_W+:OFG_SCORE_W];
              count_q[c*COUNT_W+:COUNT_W] <= count_q[c*COUNT_W+:COUNT_W] +
                  exits_q[s*COUNT_W+:COUNT_W];
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Busy and done
  // ==========================================================================
  wire [CTX-1:0] busy;
  wire [CTX-1:0] done;

  generate
    for (gc = 0; gc < CTX; gc = gc + 1) begin : g_ctx
      localparam [CTX_W-1:0] CODE = gc;

      wire [        SLOTS-1:0] in_pipe;
      wire [CODES*COUNT_W-1:0] trees_by_shape;

      for (gs = 0; gs < SLOTS; gs = gs + 1) begin : g_stage
        assign in_pipe[gs] = (read_valid_q[gs] & (read_ctx_q[gs*CTX_W+:CTX_W] == CODE)) |
            (sum_valid_q[gs] & (sum_ctx_q[gs*CTX_W+:CTX_W] == CODE)) |
            (add_valid_q[gs] & (add_ctx_q[gs*CTX_W+:CTX_W] == CODE));
      end

      for (gw = 0; gw < CODES; gw = gw + 1) begin : g_shape
        if (gw < SHAPES) begin : g_used
          assign trees_by_shape[gw*COUNT_W+:COUNT_W] = TREES_COUNT >> gw;
        end else begin : g_unused
          assign trees_by_shape[gw*COUNT_W+:COUNT_W] = {COUNT_W{1'b0}};
        end
      end

      assign busy[gc] = |in_pipe;
      assign done[gc] = count_q[gc*COUNT_W+:COUNT_W] ==
          trees_by_shape[ctx_shape_q[2*gc+:2]*COUNT_W+:COUNT_W];
    end
  endgenerate

  assign acc_fsb_busy = busy;
  assign acc_fsb_done = done;

  // ==========================================================================
  // Decision
  // ==========================================================================
  wire [OFG_SCORE_W-1:0] score = low_q[fsb_acc_ret_ctx*OFG_SCORE_W+:OFG_SCORE_W];
  wire [OFG_SCORE_W-1:0] buy = mdl_cfg_buy[fsb_acc_ret_bank*OFG_SCORE_W+:OFG_SCORE_W];
  wire [OFG_SCORE_W-1:0] sell = mdl_cfg_sell[fsb_acc_ret_bank*OFG_SCORE_W+:OFG_SCORE_W];
  wire no_score = (fsb_acc_ret_kind == OFG_RET_FRAME_END) |
      fsb_acc_ret_flags[OFG_FLAG_NO_MODEL] | fsb_acc_ret_flags[OFG_FLAG_UNKNOWN] |
      fsb_acc_ret_flags[OFG_FLAG_ABORT];

  reg [1:0] decision;

  always @(*) begin
    if (no_score) begin
      decision = OFG_DEC_NONE;
    end else if ($signed(score) >= $signed(buy)) begin
      decision = OFG_DEC_BUY;
    end else if ($signed(score) <= $signed(sell)) begin
      decision = OFG_DEC_SELL;
    end else begin
      decision = OFG_DEC_NONE;
    end
  end

  // outputs reset so that every field is known after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_trg_valid    <= 1'b0;
      acc_trg_kind     <= OFG_RET_DECISION;
      acc_trg_decision <= OFG_DEC_NONE;
      acc_trg_score    <= {OFG_SCORE_W{1'b0}};
      acc_trg_seq      <= {OFG_SEQ_W{1'b0}};
      acc_trg_slot     <= {OFG_SLOT_W{1'b0}};
      acc_trg_rgroup   <= {OFG_RGRP_W{1'b0}};
      acc_trg_mapped   <= 1'b0;
      acc_trg_enable   <= 1'b0;
      acc_trg_flags    <= {OFG_FLAGS_W{1'b0}};
      acc_trg_epoch    <= {OFG_EPOCH_W{1'b0}};
      acc_trg_stamp    <= {OFG_STAMP_W{1'b0}};
      acc_trg_frame    <= {OFG_FRAME_W{1'b0}};
      acc_trg_ok       <= 1'b0;
    end else begin
      acc_trg_valid <= fsb_acc_ret_valid;
      if (fsb_acc_ret_valid) begin
        acc_trg_kind     <= fsb_acc_ret_kind;
        acc_trg_decision <= decision;
        acc_trg_score    <= no_score ? {OFG_SCORE_W{1'b0}} : score;
        acc_trg_seq      <= fsb_acc_ret_seq;
        acc_trg_slot     <= fsb_acc_ret_slot;
        acc_trg_rgroup   <= fsb_acc_ret_rgroup;
        acc_trg_mapped   <= fsb_acc_ret_mapped;
        acc_trg_enable   <= fsb_acc_ret_enable;
        acc_trg_flags    <= fsb_acc_ret_flags;
        acc_trg_epoch    <= fsb_acc_ret_epoch;
        acc_trg_stamp    <= fsb_acc_ret_stamp;
        acc_trg_frame    <= fsb_acc_ret_frame;
        acc_trg_ok       <= fsb_acc_ret_ok;
      end
    end
  end

endmodule
