// ============================================================================
// ofg_cmp_lanes.v
// Group node records, landing queue and lane picks
// ============================================================================

module ofg_cmp_lanes (
    clk,
    rst_n,
    pw_write,
    pw_bank,
    pw_word,
    pw_data,
    push_valid,
    push_start,
    push_len,
    stage_ctx,
    stage_bank,
    stage_value,
    older,
    lane_valid_q,
    lane_port_q,
    lane_pos_q,
    lane_right_q,
    upd_valid_q,
    upd_ctx_q,
    ctx_queued,
    ready_q
);

  // Not inlined, so the simulator keeps the code of each instance in
  // functions of its own.
  /* verilator no_inline_module */

  parameter integer LANES = 32;
  parameter integer SLOTS = 4;
  parameter integer FEATS = 8;
  parameter integer PORTS = 2;
  parameter integer POS_W = 7;
  parameter integer FEAT_W = 16;
  parameter integer CTX = 8;
  parameter integer CTX_W = 3;
  parameter integer DEPTH = 16;

  localparam integer RECS = LANES * SLOTS;
  localparam integer REC_W = $clog2(RECS);
  localparam integer LEN_W = REC_W + 1;
  localparam integer NODE_W = FEAT_W + POS_W;
  localparam integer PER_WORD = 4;
  localparam integer WORDS = RECS / PER_WORD;
  localparam integer WORD_W = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam integer IDX_W = $clog2(DEPTH);
  localparam integer PTR_W = IDX_W + 1;
  localparam integer UPDATES = 2;

  // Room kept for the landings one ready cycle can let in: the pushes of the
  // current cycle and of the three cycles it promises.
  localparam integer RESERVE = 4 * PORTS;
  localparam integer ROOM = DEPTH - RESERVE;

  input wire clk;
  input wire rst_n;

  // node record writes, four records per word
  input wire pw_write;
  input wire pw_bank;
  input wire [WORD_W-1:0] pw_word;
  input wire [PER_WORD*NODE_W-1:0] pw_data;

  // landing, cycle 3
  input wire [PORTS-1:0] push_valid;
  input wire [PORTS*FEATS*REC_W-1:0] push_start;
  input wire [PORTS*FEATS*LEN_W-1:0] push_len;

  // landing registered for every group, cycle 4
  input wire [PORTS*CTX_W-1:0] stage_ctx;
  input wire [PORTS-1:0] stage_bank;
  input wire [PORTS*FEATS*FEAT_W-1:0] stage_value;

  // older[a*CTX+b] is set when context a was allocated before context b
  input wire [CTX*CTX-1:0] older;

  // lane results, cycle 5
  output reg [LANES-1:0] lane_valid_q;
  output reg [LANES-1:0] lane_port_q;
  output reg [LANES*POS_W-1:0] lane_pos_q;
  output reg [LANES-1:0] lane_right_q;
  output reg [UPDATES-1:0] upd_valid_q;
  output reg [UPDATES*CTX_W-1:0] upd_ctx_q;

  output wire [CTX-1:0] ctx_queued;
  output reg ready_q;

  genvar gp;
  genvar gf;
  genvar ge;
  genvar gl;
  genvar gk;

  // ==========================================================================
  // Node records
  // ==========================================================================
  // Record (b, k) is bits (b*RECS + k)*NODE_W of the array.
  wire [2*RECS*NODE_W-1:0] records;

  ofg_ram_flop #(
      .WIDTH (PER_WORD * NODE_W),
      .DEPTH (2 * WORDS),
      .ADDR_W(WORD_W + 1)
  ) u_records (
      .clk    (clk),
      .wr_en  (pw_write),
      .wr_addr({pw_bank, pw_word}),
      .wr_data(pw_data),
      .rd_data(records)
  );

  // ==========================================================================
  // Landing stage, cycle 3
  // ==========================================================================
  // A beat enters the group only when one of its features has a run here.
  reg  [            PORTS-1:0] beat_valid_q;
  reg  [PORTS*FEATS*REC_W-1:0] start_q;
  reg  [PORTS*FEATS*LEN_W-1:0] limit_q;
  wire [            PORTS-1:0] push_here;
  wire [PORTS*FEATS*LEN_W-1:0] limit_d;

  generate
    for (gp = 0; gp < PORTS; gp = gp + 1) begin : g_stage
      wire [FEATS-1:0] has_run;

      for (gf = 0; gf < FEATS; gf = gf + 1) begin : g_feat
        localparam integer N = gp * FEATS + gf;

        assign has_run[gf] = |push_len[N*LEN_W+:LEN_W];
        assign limit_d[N*LEN_W+:LEN_W] = {1'b0, push_start[N*REC_W+:REC_W]} + push_len[N*LEN_W+:LEN_W];
      end

      assign push_here[gp] = push_valid[gp] & |has_run;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= {PORTS{1'b0}};
    end else begin
      beat_valid_q <= push_here;
    end
  end

  always @(posedge clk) begin
    start_q <= push_start;
    limit_q <= limit_d;
  end

  // ==========================================================================
  // Compare at landing, cycle 4
  // ==========================================================================
  // Every record a beat covers is compared as the beat lands, so an entry
  // keeps one result bit per record and a lane never selects a value.
  wire [PORTS*RECS-1:0] beat_cover;
  wire [PORTS*RECS-1:0] beat_right;
  wire [     PORTS-1:0] beat_live = beat_valid_q;

  generate
    for (gp = 0; gp < PORTS; gp = gp + 1) begin : g_push
      wire [RECS*FEAT_W-1:0] threshold;

      for (gk = 0; gk < RECS; gk = gk + 1) begin : g_record
        assign threshold[gk*FEAT_W+:FEAT_W] = stage_bank[gp] ?
            records[(RECS+gk)*NODE_W+:FEAT_W] : records[gk*NODE_W+:FEAT_W];
      end

      ofg_cmp_push #(
          .LANES (LANES),
          .SLOTS (SLOTS),
          .FEATS (FEATS),
          .FEAT_W(FEAT_W)
      ) u_push (
          .start    (start_q[gp*FEATS*REC_W+:FEATS*REC_W]),
          .limit    (limit_q[gp*FEATS*LEN_W+:FEATS*LEN_W]),
          .value    (stage_value[gp*FEATS*FEAT_W+:FEATS*FEAT_W]),
          .threshold(threshold),
          .hits     (beat_cover[gp*RECS+:RECS]),
          .right    (beat_right[gp*RECS+:RECS])
      );
    end
  endgenerate

  // ==========================================================================
  // Queue state
  // ==========================================================================
  reg  [ DEPTH*RECS-1:0] pend_q;
  reg  [ DEPTH*RECS-1:0] right_q;
  reg  [DEPTH*CTX_W-1:0] ctx_q;
  reg  [      DEPTH-1:0] bank_q;
  reg  [      DEPTH-1:0] live_q;
  reg  [      PTR_W-1:0] head_q;
  reg  [      PTR_W-1:0] tail_q;
  // ahead_q[e] is set for entries at or after the head, the older lap
  reg  [      DEPTH-1:0] ahead_q;

  wire [      DEPTH-1:0] has_pend;

  generate
    for (ge = 0; ge < DEPTH; ge = ge + 1) begin : g_has
      assign has_pend[ge] = |pend_q[ge*RECS+:RECS];
    end
  endgenerate

  // ==========================================================================
  // Open contexts
  // ==========================================================================
  // Each group updates the vectors of two contexts per cycle, the two oldest
  // with records waiting here. Lanes pick only records of these two.
  reg [CTX-1:0] ctx_pending;

  always @(*) begin : b_pending
    integer e;
    integer p;
    integer c;

    ctx_pending = {CTX{1'b0}};
    for (e = 0; e < DEPTH; e = e + 1) begin
      for (c = 0; c < CTX; c = c + 1) begin
        if (has_pend[e] && ctx_q[e*CTX_W+:CTX_W] == c[CTX_W-1:0]) begin
          ctx_pending[c] = 1'b1;
        end
      end
    end
    for (p = 0; p < PORTS; p = p + 1) begin
      for (c = 0; c < CTX; c = c + 1) begin
        if (beat_live[p] && stage_ctx[p*CTX_W+:CTX_W] == c[CTX_W-1:0]) begin
          ctx_pending[c] = 1'b1;
        end
      end
    end
  end

  wire [  CTX-1:0] open_first;
  wire [  CTX-1:0] open_second;
  wire [CTX_W-1:0] first_code;
  wire [CTX_W-1:0] second_code;

  ofg_cmp_oldest #(
      .CTX  (CTX),
      .CTX_W(CTX_W)
  ) u_open (
      .pending    (ctx_pending),
      .older      (older),
      .first      (open_first),
      .second     (open_second),
      .first_code (first_code),
      .second_code(second_code)
  );

  wire [DEPTH-1:0] entry_open;
  wire [DEPTH-1:0] entry_port;
  wire [PORTS-1:0] beat_open;
  wire [PORTS-1:0] beat_port;

  generate
    for (ge = 0; ge < DEPTH; ge = ge + 1) begin : g_entry_open
      wire [CTX_W-1:0] code = ctx_q[ge*CTX_W+:CTX_W];

      assign entry_open[ge] = open_first[code] | open_second[code];
      assign entry_port[ge] = open_second[code];
    end

    for (gp = 0; gp < PORTS; gp = gp + 1) begin : g_beat_open
      wire [CTX_W-1:0] code = stage_ctx[gp*CTX_W+:CTX_W];

      assign beat_open[gp] = beat_live[gp] & (open_first[code] | open_second[code]);
      assign beat_port[gp] = open_second[code];
    end
  endgenerate

  // ==========================================================================
  // Lane picks, cycle 4
  // ==========================================================================
  // Each lane takes its oldest record: queue entries from the head, then the
  // beats landing now (the bypass), port 0 first. Within an entry the lowest
  // slot goes first. Every step works on one bit per lane.
  reg [DEPTH*LANES-1:0] entry_pick;
  reg [PORTS*LANES-1:0] beat_pick;
  reg [SLOTS*LANES-1:0] slot_pick;
  reg [DEPTH*RECS-1:0] clear_entry;
  reg [PORTS*RECS-1:0] clear_beat;
  reg [LANES-1:0] pick_valid;
  reg [LANES-1:0] pick_port;
  reg [LANES-1:0] pick_bank;
  reg [LANES-1:0] pick_right;

  reg [LANES-1:0] mine;
  reg [LANES-1:0] taken;
  reg [LANES-1:0] lower;
  reg [LANES-1:0] slots;

  always @(*) begin : b_pick
    integer lap;
    integer e;
    integer p;
    integer s;

    // entries at or after the head first, then those of the next lap
    taken      = {LANES{1'b0}};
    entry_pick = {DEPTH * LANES{1'b0}};
    for (lap = 0; lap < 2; lap = lap + 1) begin
      for (e = 0; e < DEPTH; e = e + 1) begin
        mine = {LANES{1'b0}};
        for (s = 0; s < SLOTS; s = s + 1) begin
          mine = mine | pend_q[e*RECS+s*LANES+:LANES];
        end
        mine = mine & {LANES{entry_open[e] & (ahead_q[e] == (lap == 0))}};
        entry_pick[e*LANES+:LANES] = entry_pick[e*LANES+:LANES] | (mine & ~taken);
        taken = taken | mine;
      end
    end
    for (p = 0; p < PORTS; p = p + 1) begin
      mine = {LANES{1'b0}};
      for (s = 0; s < SLOTS; s = s + 1) begin
        mine = mine | beat_cover[p*RECS+s*LANES+:LANES];
      end
      mine = mine & {LANES{beat_open[p]}};
      beat_pick[p*LANES+:LANES] = mine & ~taken;
      taken = taken | mine;
    end
    pick_valid = taken;

    lower = {LANES{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      slots = {LANES{1'b0}};
      for (e = 0; e < DEPTH; e = e + 1) begin
        slots = slots | (entry_pick[e*LANES+:LANES] & pend_q[e*RECS+s*LANES+:LANES]);
      end
      for (p = 0; p < PORTS; p = p + 1) begin
        slots = slots | (beat_pick[p*LANES+:LANES] & beat_cover[p*RECS+s*LANES+:LANES]);
      end
      slot_pick[s*LANES+:LANES] = slots & ~lower;
      lower = lower | slots;
    end

    pick_port  = {LANES{1'b0}};
    pick_bank  = {LANES{1'b0}};
    pick_right = {LANES{1'b0}};
    for (e = 0; e < DEPTH; e = e + 1) begin
      pick_port = pick_port | (entry_pick[e*LANES+:LANES] & {LANES{entry_port[e]}});
      pick_bank = pick_bank | (entry_pick[e*LANES+:LANES] & {LANES{bank_q[e]}});
      for (s = 0; s < SLOTS; s = s + 1) begin
        clear_entry[e*RECS+s*LANES+:LANES] = entry_pick[e*LANES+:LANES] & slot_pick[s*LANES+:LANES];
        pick_right = pick_right | (clear_entry[e*RECS+s*LANES+:LANES] &
            right_q[e*RECS+s*LANES+:LANES]);
      end
    end
    for (p = 0; p < PORTS; p = p + 1) begin
      pick_port = pick_port | (beat_pick[p*LANES+:LANES] & {LANES{beat_port[p]}});
      pick_bank = pick_bank | (beat_pick[p*LANES+:LANES] & {LANES{stage_bank[p]}});
      for (s = 0; s < SLOTS; s = s + 1) begin
        clear_beat[p*RECS+s*LANES+:LANES] = beat_pick[p*LANES+:LANES] & slot_pick[s*LANES+:LANES];
        pick_right = pick_right | (clear_beat[p*RECS+s*LANES+:LANES] &
            beat_right[p*RECS+s*LANES+:LANES]);
      end
    end
  end

  // node position of the picked slot
  wire [LANES*POS_W-1:0] pick_pos;

  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_lane
      reg     [POS_W-1:0] pos;
      integer             si;

      always @(*) begin
        pos = {POS_W{1'b0}};
        for (si = 0; si < SLOTS; si = si + 1) begin
          if (slot_pick[si*LANES+gl]) begin
            pos = pos | (pick_bank[gl] ? records[(RECS+si*LANES+gl)*NODE_W+FEAT_W+:POS_W] :
                records[(si*LANES+gl)*NODE_W+FEAT_W+:POS_W]);
          end
        end
      end

      assign pick_pos[gl*POS_W+:POS_W] = pos;
    end
  endgenerate

  // ==========================================================================
  // Lane results
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_q <= {LANES{1'b0}};
      upd_valid_q  <= {UPDATES{1'b0}};
    end else begin
      lane_valid_q <= pick_valid;
      upd_valid_q  <= {|(pick_valid & pick_port), |(pick_valid & ~pick_port)};
    end
  end

  always @(posedge clk) begin
    lane_port_q  <= pick_port;
    lane_pos_q   <= pick_pos;
    lane_right_q <= pick_right;
    upd_ctx_q    <= {second_code, first_code};
  end

  // ==========================================================================
  // Queue update
  // ==========================================================================
  // Beats that land take entries at the tail in port order, whether or not
  // the bypass has already taken every record. An entry leaves the cycle
  // after its last record is taken, and the head moves to the oldest entry
  // still live.
  reg [PTR_W-1:0] write_ptr[0:PORTS-1];
  reg [PTR_W-1:0] tail_d;

  always @(*) begin : b_tail
    integer p;

    tail_d = tail_q;
    for (p = 0; p < PORTS; p = p + 1) begin
      write_ptr[p] = tail_d;
      if (beat_live[p]) begin
        tail_d = tail_d + 1'b1;
      end
    end
  end

  reg [DEPTH-1:0] write_hit[0:PORTS-1];
  reg [DEPTH-1:0] written;

  always @(*) begin : b_write
    integer e;
    integer p;

    written = {DEPTH{1'b0}};
    for (p = 0; p < PORTS; p = p + 1) begin
      write_hit[p] = {DEPTH{1'b0}};
      for (e = 0; e < DEPTH; e = e + 1) begin
        write_hit[p][e] = beat_live[p] && write_ptr[p][IDX_W-1:0] == e[IDX_W-1:0];
      end
      written = written | write_hit[p];
    end
  end

  wire [DEPTH-1:0] live_d = (live_q & has_pend) | written;

  reg [DEPTH*RECS-1:0] pend_d;

  always @(*) begin : b_pend
    integer e;
    integer p;

    pend_d = pend_q & ~clear_entry;
    for (e = 0; e < DEPTH; e = e + 1) begin
      for (p = 0; p < PORTS; p = p + 1) begin
        if (write_hit[p][e]) begin
          pend_d[e*RECS+:RECS] = beat_cover[p*RECS+:RECS] & ~clear_beat[p*RECS+:RECS];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= {DEPTH{1'b0}};
      pend_q <= {DEPTH * RECS{1'b0}};
    end else begin
      live_q <= live_d;
      pend_q <= pend_d;
    end
  end

  always @(posedge clk) begin : b_entry
    integer e;
    integer p;

    for (e = 0; e < DEPTH; e = e + 1) begin
      for (p = 0; p < PORTS; p = p + 1) begin
        if (write_hit[p][e]) begin
          right_q[e*RECS+:RECS] <= beat_right[p*RECS+:RECS];
          ctx_q[e*CTX_W+:CTX_W] <= stage_ctx[p*CTX_W+:CTX_W];
          bank_q[e]             <= stage_bank[p];
        end
      end
    end
  end

  // ==========================================================================
  // Head, occupancy and ready
  // ==========================================================================
  wire [DEPTH-1:0] live_ahead = live_d & ahead_q;
  wire [DEPTH-1:0] live_order = (|live_ahead) ? live_ahead : live_d;
  wire [DEPTH-1:0] live_first = live_order & (~live_order + 1'b1);

  reg  [IDX_W-1:0] first_index;

  always @(*) begin : b_first
    integer e;

    first_index = {IDX_W{1'b0}};
    for (e = 0; e < DEPTH; e = e + 1) begin
      if (live_first[e]) begin
        first_index = first_index | e[IDX_W-1:0];
      end
    end
  end

  // A live entry below the head index lies in the next lap.
  wire [PTR_W-1:0] head_d = ~|live_d ? tail_d : {head_q[IDX_W] ^ ~|live_ahead, first_index};
  wire [PTR_W-1:0] span_d = tail_d - head_d;

  reg  [PTR_W-1:0] landing_d;

  always @(*) begin : b_landing
    integer p;

    landing_d = {PTR_W{1'b0}};
    for (p = 0; p < PORTS; p = p + 1) begin
      landing_d = landing_d + {{(PTR_W - 1) {1'b0}}, push_here[p]};
    end
  end

  wire [  PTR_W:0] occupied_d = {1'b0, span_d} + {1'b0, landing_d};

  reg  [DEPTH-1:0] ahead_d;

  always @(*) begin : b_ahead
    integer e;

    for (e = 0; e < DEPTH; e = e + 1) begin
      ahead_d[e] = e[IDX_W-1:0] >= head_d[IDX_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= {PTR_W{1'b0}};
      tail_q  <= {PTR_W{1'b0}};
      ahead_q <= {DEPTH{1'b1}};
      ready_q <= 1'b0;
    end else begin
      head_q  <= head_d;
      tail_q  <= tail_d;
      ahead_q <= ahead_d;
      ready_q <= occupied_d <= ROOM[PTR_W:0];
    end
  end

  assign ctx_queued = ctx_pending;

endmodule
