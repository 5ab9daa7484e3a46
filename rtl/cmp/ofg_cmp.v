// ============================================================================
// ofg_cmp.v
// Comparator lanes, leaf vectors and tree exits
// ============================================================================

module ofg_cmp (
    clk,
    rst_n,
    mdl_cfg_shape,
    fsb_cmp_push_valid,
    fsb_cmp_push_ctx,
    fsb_cmp_push_bank,
    fsb_cmp_push_cny,
    fsb_cmp_push_start,
    fsb_cmp_push_len,
    msg_cmp_land_value,
    ist_cmp_land_value,
    mdl_cmp_cny_land_value,
    cmp_fsb_ready,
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
  parameter integer LANES = OFG_GROUP_LANES;
  parameter integer SLOTS = OFG_LANE_SLOTS;
  parameter integer FEATS = OFG_MSG_LAND;
  parameter integer POS_W = OFG_POS_W;
  parameter integer DEPTH_MIN = 4;
  parameter integer CTX = OFG_CTX;
  parameter integer CTX_W = OFG_CTX_W;
  parameter integer QUEUE_DEPTH = 16;

  localparam integer PORTS = OFG_LAND_PORTS;
  localparam integer IST_FEATS = OFG_IST_LAND;
  localparam integer RECS = LANES * SLOTS;
  localparam integer REC_W = $clog2(RECS);
  localparam integer LEN_W = REC_W + 1;
  localparam integer NODE_W = OFG_THR_W + POS_W;
  localparam integer PER_WORD = 4;
  localparam integer WORDS = RECS / PER_WORD;
  localparam integer WORD_W = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam integer EXITS = 2 * GROUPS;
  localparam integer LEAVES = 1 << POS_W;
  localparam integer UPDATES = 2;
  localparam integer BEAT_W = PORTS * FEATS * OFG_FEAT_W;
  localparam integer PW_KEY_W = OFG_PW_TABLE_W + 1 + OFG_PW_ADDR_W;

  input wire clk;
  input wire rst_n;
  input wire [3:0] mdl_cfg_shape;

  // group landing queues, cycle 3
  input wire [PORTS-1:0] fsb_cmp_push_valid;
  input wire [PORTS*CTX_W-1:0] fsb_cmp_push_ctx;
  input wire [PORTS-1:0] fsb_cmp_push_bank;
  input wire fsb_cmp_push_cny;
  input wire [PORTS*FEATS*GROUPS*REC_W-1:0] fsb_cmp_push_start;
  input wire [PORTS*FEATS*GROUPS*LEN_W-1:0] fsb_cmp_push_len;
  output wire cmp_fsb_ready;

  // landing values, from their sources
  input wire [FEATS*OFG_FEAT_W-1:0] msg_cmp_land_value;
  input wire [IST_FEATS*OFG_FEAT_W-1:0] ist_cmp_land_value;
  input wire [FEATS*OFG_FEAT_W-1:0] mdl_cmp_cny_land_value;

  // context allocation
  input wire fsb_ctx_alloc_valid;
  input wire [CTX_W-1:0] fsb_ctx_alloc_ctx;
  input wire fsb_ctx_alloc_bank;
  // A context without a bank gets no landings, so it never resolves or exits.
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
  input wire [OFG_PW_ADDR_W-1:0] mdl_pw_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  // bits 31:23 of every image record are zero
  input wire [OFG_PW_DATA_W-1:0] mdl_pw_data;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire cmp_pw_ready;

  genvar gw;
  genvar gg;
  genvar gc;
  genvar gp;
  genvar gf;
  genvar gu;

  // ==========================================================================
  // Profile writes
  // ==========================================================================
  // Node records are flops, so a beat is written in the cycle after it is
  // copied and ready stays high. The loader holds a beat until fsb is ready
  // too, so the same beat can be copied in several cycles. The key of the
  // last beat copied is kept until the bus shows no beat, and a copy with
  // that key is not written again.
  reg                        run_q;
  reg                        pw_valid_q;
  reg  [ OFG_PW_TABLE_W-1:0] pw_table_q;
  reg                        pw_bank_q;
  reg  [  OFG_PW_ADDR_W-1:0] pw_addr_q;
  reg  [PER_WORD*NODE_W-1:0] pw_data_q;
  reg                        pw_offered_q;
  reg                        pw_last_valid_q;
  reg  [       PW_KEY_W-1:0] pw_last_key_q;
  wire [PER_WORD*NODE_W-1:0] pw_records;

  generate
    for (gw = 0; gw < PER_WORD; gw = gw + 1) begin : g_repack
      assign pw_records[gw*NODE_W+:NODE_W] = mdl_pw_data[gw*32+:NODE_W];
    end
  endgenerate

  wire [PW_KEY_W-1:0] pw_key = {pw_table_q, pw_bank_q, pw_addr_q};
  wire pw_repeat = pw_last_valid_q && (pw_key == pw_last_key_q);
  wire pw_write = pw_valid_q && !pw_repeat && (pw_table_q == OFG_TBL_NODE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q           <= 1'b0;
      pw_valid_q      <= 1'b0;
      pw_offered_q    <= 1'b0;
      pw_last_valid_q <= 1'b0;
      pw_last_key_q   <= {PW_KEY_W{1'b0}};
    end else begin
      run_q        <= 1'b1;
      pw_valid_q   <= mdl_pw_valid && run_q;
      pw_offered_q <= mdl_pw_valid;
      if (!pw_offered_q) begin
        pw_last_valid_q <= 1'b0;
      end else if (pw_valid_q) begin
        pw_last_valid_q <= 1'b1;
        pw_last_key_q   <= pw_key;
      end
    end
  end

  always @(posedge clk) begin
    if (mdl_pw_valid && run_q) begin
      pw_table_q <= mdl_pw_table;
      pw_bank_q  <= mdl_pw_bank;
      pw_addr_q  <= mdl_pw_addr;
      pw_data_q  <= pw_records;
    end
  end

  assign cmp_pw_ready = run_q;

  // ==========================================================================
  // Context shape
  // ==========================================================================
  reg [2*CTX-1:0] ctx_shape_q;
  reg [2*CTX-1:0] ctx_shape_d;

  always @(*) begin : b_shape
    integer c;

    ctx_shape_d = ctx_shape_q;
    for (c = 0; c < CTX; c = c + 1) begin
      if (fsb_ctx_alloc_valid && fsb_ctx_alloc_ctx == c[CTX_W-1:0]) begin
        ctx_shape_d[2*c+:2] = mdl_cfg_shape[2*fsb_ctx_alloc_bank+:2];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_shape_q <= {2 * CTX{1'b0}};
    end else begin
      ctx_shape_q <= ctx_shape_d;
    end
  end

  // ==========================================================================
  // Landing stage
  // ==========================================================================
  // The context, bank and values of a beat are registered once for every
  // group. Each group registers its own runs. The values come from the
  // landing sources in the landing cycle, and fsb_cmp_push_cny selects the
  // canary vector for port 0.
  reg  [     PORTS*CTX_W-1:0] stage_ctx_q;
  reg  [           PORTS-1:0] stage_bank_q;
  reg  [          BEAT_W-1:0] stage_value_q;
  wire [FEATS*OFG_FEAT_W-1:0] main_value;
  wire [          BEAT_W-1:0] beat_value;

  assign main_value = fsb_cmp_push_cny ? mdl_cmp_cny_land_value : msg_cmp_land_value;
  assign beat_value = {
    {(FEATS - IST_FEATS) * OFG_FEAT_W{1'b0}}, ist_cmp_land_value, main_value
  };

  always @(posedge clk) begin
    stage_ctx_q   <= fsb_cmp_push_ctx;
    stage_bank_q  <= fsb_cmp_push_bank;
    stage_value_q <= beat_value;
  end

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

      for (gg = 0; gg < GROUPS; gg = gg + 1) begin : g_pending
        assign pending_in[gg] = group_pending[gg*CTX+gc];
      end

      assign pending_any[gc] = |pending_in;
    end
  endgenerate

  wire [CTX_W-1:0] slot0_ctx;
  wire [CTX_W-1:0] slot1_ctx;

  ofg_cmp_oldest #(
      .CTX  (CTX),
      .CTX_W(CTX_W)
  ) u_slots (
      .pending    (pending_any),
      .older      (older_q),
      .first      (slot0_sel),
      .second     (slot1_sel),
      .first_code (slot0_ctx),
      .second_code(slot1_ctx)
  );

  assign cmp_acc_slot_valid = {|slot1_sel, |slot0_sel};
  assign cmp_acc_slot_ctx   = {slot1_ctx, slot0_ctx};

  // ==========================================================================
  // Groups
  // ==========================================================================
  wire [          GROUPS*CTX-1:0] group_queued;
  wire [              GROUPS-1:0] group_ready;
  wire [      GROUPS*UPDATES-1:0] upd_valid;
  wire [GROUPS*UPDATES*CTX_W-1:0] upd_ctx;
  // group_evaluated is observed by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          GROUPS*CTX-1:0] group_evaluated;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (gg = 0; gg < GROUPS; gg = gg + 1) begin : g_group
      wire [PORTS*FEATS*REC_W-1:0] start;
      wire [PORTS*FEATS*LEN_W-1:0] len;
      wire [            LANES-1:0] lane_valid;
      wire [            LANES-1:0] lane_port;
      wire [      LANES*POS_W-1:0] lane_pos;
      wire [            LANES-1:0] lane_right;
      wire [   UPDATES*LEAVES-1:0] upd_eval;
      wire [   UPDATES*LEAVES-1:0] upd_clear;

      for (gp = 0; gp < PORTS; gp = gp + 1) begin : g_port
        for (gf = 0; gf < FEATS; gf = gf + 1) begin : g_feat
          localparam integer N = (gp * FEATS + gf) * GROUPS + gg;

          assign start[(gp*FEATS+gf)*REC_W+:REC_W] = fsb_cmp_push_start[N*REC_W+:REC_W];
          assign len[(gp*FEATS+gf)*LEN_W+:LEN_W]   = fsb_cmp_push_len[N*LEN_W+:LEN_W];
        end
      end

      ofg_cmp_lanes #(
          .LANES (LANES),
          .SLOTS (SLOTS),
          .FEATS (FEATS),
          .PORTS (PORTS),
          .POS_W (POS_W),
          .FEAT_W(OFG_FEAT_W),
          .CTX   (CTX),
          .CTX_W (CTX_W),
          .DEPTH (QUEUE_DEPTH)
      ) u_lanes (
          .clk         (clk),
          .rst_n       (rst_n),
          .pw_write    (pw_write && (pw_addr_q >> WORD_W) == gg),
          .pw_bank     (pw_bank_q),
          .pw_word     (pw_addr_q[WORD_W-1:0]),
          .pw_data     (pw_data_q),
          .push_valid  (fsb_cmp_push_valid),
          .push_start  (start),
          .push_len    (len),
          .stage_ctx   (stage_ctx_q),
          .stage_bank  (stage_bank_q),
          .stage_value (stage_value_q),
          .older       (older_q),
          .lane_valid_q(lane_valid),
          .lane_port_q (lane_port),
          .lane_pos_q  (lane_pos),
          .lane_right_q(lane_right),
          .upd_valid_q (upd_valid[gg*UPDATES+:UPDATES]),
          .upd_ctx_q   (upd_ctx[gg*UPDATES*CTX_W+:UPDATES*CTX_W]),
          .ctx_queued  (group_queued[gg*CTX+:CTX]),
          .ready_q     (group_ready[gg])
      );

      for (gu = 0; gu < UPDATES; gu = gu + 1) begin : g_update
        localparam [0:0] PORT = gu;

        wire [CTX_W-1:0] code = upd_ctx[(gg*UPDATES+gu)*CTX_W+:CTX_W];

        ofg_cmp_update #(
            .LANES    (LANES),
            .POS_W    (POS_W),
            .DEPTH_MIN(DEPTH_MIN)
        ) u_update (
            .shape     (ctx_shape_q[2*code+:2]),
            .lane_hit  (lane_valid & ~(lane_port ^{LANES{PORT}})),
            .lane_pos  (lane_pos),
            .lane_right(lane_right),
            .upd_eval  (upd_eval[gu*LEAVES+:LEAVES]),
            .upd_clear (upd_clear[gu*LEAVES+:LEAVES])
        );
      end

      ofg_cmp_group #(
          .UPDATES  (UPDATES),
          .POS_W    (POS_W),
          .DEPTH_MIN(DEPTH_MIN),
          .CTX      (CTX),
          .CTX_W    (CTX_W)
      ) u_group (
          .clk          (clk),
          .rst_n        (rst_n),
          .ctx_shape    (ctx_shape_q),
          .upd_valid    (upd_valid[gg*UPDATES+:UPDATES]),
          .upd_ctx      (upd_ctx[gg*UPDATES*CTX_W+:UPDATES*CTX_W]),
          .upd_eval     (upd_eval),
          .upd_clear    (upd_clear),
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

  assign cmp_fsb_ready = &group_ready;

  // ==========================================================================
  // Busy
  // ==========================================================================
  // A record is in a queue or a landing stage, then in its vector update,
  // then in the resolution cycle after it. From then on the pending exits
  // hold the context busy.
  wire [CTX-1:0] queue_busy;
  wire [CTX-1:0] update_busy;
  // ctx_evaluated is observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CTX-1:0] ctx_evaluated;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [CTX-1:0] resolve_busy_q;

  generate
    for (gc = 0; gc < CTX; gc = gc + 1) begin : g_busy
      localparam [CTX_W-1:0] CODE = gc;

      wire [GROUPS*UPDATES-1:0] update_hit;
      wire [        GROUPS-1:0] queued_in;
      wire [        GROUPS-1:0] evaluated_in;

      for (gu = 0; gu < GROUPS * UPDATES; gu = gu + 1) begin : g_update_hit
        assign update_hit[gu] = upd_valid[gu] & (upd_ctx[gu*CTX_W+:CTX_W] == CODE);
      end

      for (gg = 0; gg < GROUPS; gg = gg + 1) begin : g_group_in
        assign queued_in[gg]    = group_queued[gg*CTX+gc];
        assign evaluated_in[gg] = group_evaluated[gg*CTX+gc];
      end

      assign queue_busy[gc]    = |queued_in;
      assign update_busy[gc]   = |update_hit;
      assign ctx_evaluated[gc] = &evaluated_in;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resolve_busy_q <= {CTX{1'b0}};
    end else begin
      resolve_busy_q <= update_busy;
    end
  end

  assign cmp_fsb_busy = queue_busy | update_busy | resolve_busy_q | pending_any;

endmodule
