// ============================================================================
// ofg_cmp.v
// Comparator lanes, leaf vectors and tree exits
// ============================================================================

module ofg_cmp (
    clk,
    rst_n,
    mdl_cfg_shape,
    fsb_cmp_row_valid,
    fsb_cmp_row_ctx,
    fsb_cmp_row_bank,
    fsb_cmp_row_addr,
    fsb_cmp_row_value,
    fsb_ctx_alloc_valid,
    fsb_ctx_alloc_ctx,
    fsb_ctx_alloc_bank,
    fsb_ctx_alloc_live,
    cmp_fsb_busy,
    cmp_acc_slot_valid,
    cmp_acc_slot_ctx,
    cmp_acc_exit_valid,
    cmp_acc_exit_slot,
    cmp_acc_exit_leaf,
    mdl_pw_valid,
    mdl_pw_table,
    mdl_pw_bank,
    mdl_pw_addr,
    mdl_pw_data,
    cmp_pw_ready
);

  `include "ofg_params.vh"

  parameter integer GROUPS = OFG_GROUPS;
  parameter integer LB_PER_GROUP = OFG_LB_PER_GROUP;
  parameter integer LANES = OFG_LANES;
  parameter integer ROW_W = OFG_ROW_W;
  parameter integer POS_W = OFG_POS_W;
  parameter integer DEPTH_MIN = 4;
  parameter integer CTX = OFG_CTX;
  parameter integer CTX_W = OFG_CTX_W;

  localparam integer LANE_BANKS = GROUPS * LB_PER_GROUP;
  localparam integer LB_W = (LANE_BANKS > 1) ? $clog2(LANE_BANKS) : 1;
  localparam integer EXITS = 2 * GROUPS;
  localparam integer LEAVES = 1 << POS_W;
  localparam integer REC_W = OFG_THR_W + POS_W;
  localparam integer NODE_W = LANES * REC_W;

  input wire clk;
  input wire rst_n;
  input wire [3:0] mdl_cfg_shape;

  // row issue
  input wire [LANE_BANKS-1:0] fsb_cmp_row_valid;
  input wire [LANE_BANKS*CTX_W-1:0] fsb_cmp_row_ctx;
  input wire [LANE_BANKS-1:0] fsb_cmp_row_bank;
  input wire [LANE_BANKS*ROW_W-1:0] fsb_cmp_row_addr;
  input wire [LANE_BANKS*OFG_FEAT_W-1:0] fsb_cmp_row_value;

  // context allocation
  input wire fsb_ctx_alloc_valid;
  input wire [CTX_W-1:0] fsb_ctx_alloc_ctx;
  input wire fsb_ctx_alloc_bank;
  // A context without a bank gets no rows, so it never resolves or exits.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire fsb_ctx_alloc_live;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [CTX-1:0] cmp_fsb_busy;

  // exits
  output wire [1:0] cmp_acc_slot_valid;
  output wire [2*CTX_W-1:0] cmp_acc_slot_ctx;
  output wire [EXITS-1:0] cmp_acc_exit_valid;
  output wire [EXITS-1:0] cmp_acc_exit_slot;
  output wire [EXITS*POS_W-1:0] cmp_acc_exit_leaf;

  // profile writes
  input wire mdl_pw_valid;
  input wire [OFG_PW_TABLE_W-1:0] mdl_pw_table;
  input wire mdl_pw_bank;
  /* verilator lint_off UNUSEDSIGNAL */
  // reduced configurations leave the top address bits unused
  input wire [OFG_PW_ADDR_W-1:0] mdl_pw_addr;
  // the high beat of a row carries padding above the last record
  input wire [OFG_PW_DATA_W-1:0] mdl_pw_data;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire cmp_pw_ready;

  genvar gw;
  genvar gb;
  genvar gg;
  genvar gc;
  genvar go;

  // ==========================================================================
  // Profile writes
  // ==========================================================================
  // The low beat of a row is held until its high beat arrives. The high beat
  // waits for a cycle in which its lane bank issues no row.
  reg                      run_q;
  reg  [OFG_PW_DATA_W-1:0] low_beat_q;

  wire                     pw_half = mdl_pw_addr[0];
  wire [        ROW_W-1:0] pw_row = mdl_pw_addr[ROW_W:1];
  wire [         LB_W-1:0] pw_lb = mdl_pw_addr[ROW_W+1+:LB_W];
  wire                     pw_node = mdl_pw_valid & (mdl_pw_table == OFG_TBL_NODE);
  wire                     lb_busy = fsb_cmp_row_valid[pw_lb];
  wire                     pw_write = pw_node & pw_half & ~lb_busy & run_q;

  assign cmp_pw_ready = run_q & ~(pw_node & pw_half & lb_busy);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (pw_node & ~pw_half & run_q) begin
      low_beat_q <= mdl_pw_data;
    end
  end

  // Image records are 32 bits apart, memory records are packed.
  // bits 31:23 of every image record are padding
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*OFG_PW_DATA_W-1:0] pw_image_row = {mdl_pw_data, low_beat_q};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [         NODE_W-1:0] pw_row_data;

  generate
    for (gw = 0; gw < LANES; gw = gw + 1) begin : g_repack
      assign pw_row_data[gw*REC_W+:REC_W] = pw_image_row[gw*32+:REC_W];
    end
  endgenerate

  // ==========================================================================
  // Context shape
  // ==========================================================================
  reg [2*CTX-1:0] ctx_shape_q;
  integer c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_shape_q <= {2 * CTX{1'b0}};
    end else if (fsb_ctx_alloc_valid) begin
      for (c = 0; c < CTX; c = c + 1) begin
        if (fsb_ctx_alloc_ctx == c[CTX_W-1:0]) begin
          ctx_shape_q[2*c+:2] <= mdl_cfg_shape[2*fsb_ctx_alloc_bank+:2];
        end
      end
    end
  end

  // ==========================================================================
  // Lane banks
  // ==========================================================================
  wire [LANE_BANKS-1:0] upd_valid;
  wire [LANE_BANKS*CTX_W-1:0] upd_ctx;
  wire [LANE_BANKS*LEAVES-1:0] upd_eval;
  wire [LANE_BANKS*LEAVES-1:0] upd_clear;

  generate
    for (gb = 0; gb < LANE_BANKS; gb = gb + 1) begin : g_lane
      ofg_cmp_lane #(
          .LANES    (LANES),
          .ROW_W    (ROW_W),
          .POS_W    (POS_W),
          .DEPTH_MIN(DEPTH_MIN),
          .CTX_W    (CTX_W)
      ) u_lane (
          .clk          (clk),
          .rst_n        (rst_n),
          .mdl_cfg_shape(mdl_cfg_shape),
          .row_valid    (fsb_cmp_row_valid[gb]),
          .row_ctx      (fsb_cmp_row_ctx[gb*CTX_W+:CTX_W]),
          .row_bank     (fsb_cmp_row_bank[gb]),
          .row_addr     (fsb_cmp_row_addr[gb*ROW_W+:ROW_W]),
          .row_value    (fsb_cmp_row_value[gb*OFG_FEAT_W+:OFG_FEAT_W]),
          .pw_write     (pw_write & (pw_lb == gb)),
          .pw_bank      (mdl_pw_bank),
          .pw_row       (pw_row),
          .pw_data      (pw_row_data),
          .upd_valid_q  (upd_valid[gb]),
          .upd_ctx_q    (upd_ctx[gb*CTX_W+:CTX_W]),
          .upd_eval     (upd_eval[gb*LEAVES+:LEAVES]),
          .upd_clear    (upd_clear[gb*LEAVES+:LEAVES])
      );
    end
  endgenerate

  // ==========================================================================
  // Exit slots
  // ==========================================================================
  // older_q[a*CTX+b] is set when context a was allocated before context b.
  reg     [   CTX*CTX-1:0] older_q;
  wire    [GROUPS*CTX-1:0] group_pending;
  wire    [       CTX-1:0] pending_any;
  wire    [       CTX-1:0] slot0_sel;
  wire    [       CTX-1:0] slot1_sel;
  integer                  a;
  integer                  b;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (a = 0; a < CTX; a = a + 1) begin
        for (b = 0; b < CTX; b = b + 1) begin
          older_q[a*CTX+b] <= (a < b);
        end
      end
    end else if (fsb_ctx_alloc_valid) begin
      for (a = 0; a < CTX; a = a + 1) begin
        if (fsb_ctx_alloc_ctx == a[CTX_W-1:0]) begin
          for (b = 0; b < CTX; b = b + 1) begin
            older_q[a*CTX+b] <= 1'b0;
            older_q[b*CTX+a] <= (b != a);
          end
        end
      end
    end
  end

  // oldest and next oldest contexts with pending exits
  generate
    for (gc = 0; gc < CTX; gc = gc + 1) begin : g_slot
      wire [GROUPS-1:0] pending_in;
      wire [   CTX-1:0] older;

      for (gg = 0; gg < GROUPS; gg = gg + 1) begin : g_pending
        assign pending_in[gg] = group_pending[gg*CTX+gc];
      end

      for (go = 0; go < CTX; go = go + 1) begin : g_other
        assign older[go] = older_q[go*CTX+gc];
      end

      assign pending_any[gc] = |pending_in;
      assign slot0_sel[gc] = pending_any[gc] & ~|(pending_any & older);
      assign slot1_sel[gc] = pending_any[gc] & ~slot0_sel[gc] & ~|(pending_any & ~slot0_sel & older);
    end
  endgenerate

  reg [CTX_W-1:0] slot0_ctx;
  reg [CTX_W-1:0] slot1_ctx;

  always @(*) begin
    slot0_ctx = {CTX_W{1'b0}};
    slot1_ctx = {CTX_W{1'b0}};
    for (c = 0; c < CTX; c = c + 1) begin
      if (slot0_sel[c]) begin
        slot0_ctx = slot0_ctx | c[CTX_W-1:0];
      end
      if (slot1_sel[c]) begin
        slot1_ctx = slot1_ctx | c[CTX_W-1:0];
      end
    end
  end

  assign cmp_acc_slot_valid = {|slot1_sel, |slot0_sel};
  assign cmp_acc_slot_ctx   = {slot1_ctx, slot0_ctx};

  // ==========================================================================
  // Groups
  // ==========================================================================
  // all_evaluated is observed by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [GROUPS*CTX-1:0] group_evaluated;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (gg = 0; gg < GROUPS; gg = gg + 1) begin : g_group
      ofg_cmp_group #(
          .LB_PER_GROUP(LB_PER_GROUP),
          .POS_W       (POS_W),
          .DEPTH_MIN   (DEPTH_MIN),
          .CTX         (CTX),
          .CTX_W       (CTX_W)
      ) u_group (
          .clk          (clk),
          .rst_n        (rst_n),
          .ctx_shape    (ctx_shape_q),
          .upd_valid    (upd_valid[gg*LB_PER_GROUP+:LB_PER_GROUP]),
          .upd_ctx      (upd_ctx[gg*LB_PER_GROUP*CTX_W+:LB_PER_GROUP*CTX_W]),
          .upd_eval     (upd_eval[gg*LB_PER_GROUP*LEAVES+:LB_PER_GROUP*LEAVES]),
          .upd_clear    (upd_clear[gg*LB_PER_GROUP*LEAVES+:LB_PER_GROUP*LEAVES]),
          .alloc_valid  (fsb_ctx_alloc_valid),
          .alloc_ctx    (fsb_ctx_alloc_ctx),
          .slot0_sel    (slot0_sel),
          .slot1_sel    (slot1_sel),
          .pending_any  (group_pending[gg*CTX+:CTX]),
          .exit_valid   (cmp_acc_exit_valid[2*gg+:2]),
          .exit_slot    (cmp_acc_exit_slot[2*gg+:2]),
          .exit_leaf    (cmp_acc_exit_leaf[2*gg*POS_W+:2*POS_W]),
          .all_evaluated(group_evaluated[gg*CTX+:CTX])
      );
    end
  endgenerate

  // ==========================================================================
  // Busy
  // ==========================================================================
  // A row is in flight in its compare cycle and in the resolution cycle
  // after it. From then on the pending exits hold the context busy.
  wire [CTX-1:0] compare_busy;
  // ctx_evaluated is observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CTX-1:0] ctx_evaluated;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [CTX-1:0] resolve_busy_q;

  generate
    for (gc = 0; gc < CTX; gc = gc + 1) begin : g_busy
      localparam [CTX_W-1:0] CODE = gc;

      wire [LANE_BANKS-1:0] compare_hit;
      wire [    GROUPS-1:0] evaluated_in;

      for (gb = 0; gb < LANE_BANKS; gb = gb + 1) begin : g_bank
        assign compare_hit[gb] = upd_valid[gb] & (upd_ctx[gb*CTX_W+:CTX_W] == CODE);
      end

      for (gg = 0; gg < GROUPS; gg = gg + 1) begin : g_evaluated
        assign evaluated_in[gg] = group_evaluated[gg*CTX+gc];
      end

      assign compare_busy[gc]  = |compare_hit;
      assign ctx_evaluated[gc] = &evaluated_in;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resolve_busy_q <= {CTX{1'b0}};
    end else begin
      resolve_busy_q <= compare_busy;
    end
  end

  assign cmp_fsb_busy = compare_busy | resolve_busy_q | pending_any;

endmodule
