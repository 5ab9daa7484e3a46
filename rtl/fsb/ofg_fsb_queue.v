// ============================================================================
// ofg_fsb_queue.v
// In-order row issue queue of one lane bank
// ============================================================================

module ofg_fsb_queue (
    clk,
    rst_n,
    plan_count,
    room,
    push_valid,
    push_ctx,
    push_bank,
    push_value,
    push_first,
    push_rows,
    row_valid,
    row_ctx,
    row_bank,
    row_addr,
    row_value,
    ctx_busy,
    occupancy
);

  `include "ofg_params.vh"

  parameter integer DEPTH = 8;

  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer COUNT_W = $clog2(DEPTH + 1);
  localparam integer PLAN_W = $clog2(OFG_LAND + 1);
  localparam integer ROOM = DEPTH - OFG_LAND;
  localparam [COUNT_W:0] ROOM_LIMIT = ROOM[COUNT_W:0];
  localparam [OFG_ROW_COUNT_W-1:0] ONE_ROW = 1;

  input wire clk;
  input wire rst_n;

  // reservation, one cycle ahead of the landing
  input wire [PLAN_W-1:0] plan_count;
  output wire room;

  // landing pushes, lane order
  input wire [OFG_LAND-1:0] push_valid;
  input wire [OFG_CTX_W-1:0] push_ctx;
  input wire push_bank;
  input wire [OFG_LAND*OFG_FEAT_W-1:0] push_value;
  input wire [OFG_LAND*OFG_ROW_W-1:0] push_first;
  input wire [OFG_LAND*OFG_ROW_COUNT_W-1:0] push_rows;

  // row issue
  output wire row_valid;
  output wire [OFG_CTX_W-1:0] row_ctx;
  output wire row_bank;
  output wire [OFG_ROW_W-1:0] row_addr;
  output wire [OFG_FEAT_W-1:0] row_value;

  // drain state
  output wire [OFG_CTX-1:0] ctx_busy;
  output wire [COUNT_W-1:0] occupancy;

  // ==========================================================================
  // Storage
  // ==========================================================================
  reg     [      OFG_CTX_W-1:0] entry_ctx_q  [   0:DEPTH-1];
  reg                           entry_bank_q [   0:DEPTH-1];
  reg     [     OFG_FEAT_W-1:0] entry_value_q[   0:DEPTH-1];
  reg     [      OFG_ROW_W-1:0] entry_first_q[   0:DEPTH-1];
  reg     [OFG_ROW_COUNT_W-1:0] entry_rows_q [   0:DEPTH-1];

  reg     [          PTR_W-1:0] rd_ptr_q;
  reg     [          PTR_W-1:0] wr_ptr_q;
  reg     [        COUNT_W-1:0] count_q;
  reg     [        COUNT_W-1:0] reserved_q;
  reg     [      OFG_ROW_W-1:0] offset_q;
  reg                           issued_q;
  reg     [      OFG_CTX_W-1:0] issued_ctx_q;

  // ==========================================================================
  // Push placement
  // ==========================================================================
  reg     [          PTR_W-1:0] push_slot    [0:OFG_LAND-1];
  reg     [         PLAN_W-1:0] push_count;
  reg     [       OFG_LAND-1:0] bypass_lane;
  integer                       i;

  always @(*) begin
    push_count  = {PLAN_W{1'b0}};
    bypass_lane = {OFG_LAND{1'b0}};
    for (i = 0; i < OFG_LAND; i = i + 1) begin
      push_slot[i] = wr_ptr_q + push_count[PTR_W-1:0];
      if (push_valid[i] && push_count == {PLAN_W{1'b0}}) begin
        bypass_lane[i] = 1'b1;
      end
      push_count = push_count + {{(PLAN_W - 1) {1'b0}}, push_valid[i]};
    end
  end

  // ==========================================================================
  // Head and bypass
  // ==========================================================================
  wire                       stored_head = (count_q != {COUNT_W{1'b0}});
  reg  [     OFG_FEAT_W-1:0] bypass_value;
  reg  [      OFG_ROW_W-1:0] bypass_first;
  reg  [OFG_ROW_COUNT_W-1:0] bypass_rows;

  always @(*) begin
    bypass_value = {OFG_FEAT_W{1'b0}};
    bypass_first = {OFG_ROW_W{1'b0}};
    bypass_rows  = {OFG_ROW_COUNT_W{1'b0}};
    for (i = 0; i < OFG_LAND; i = i + 1) begin
      if (bypass_lane[i]) begin
        bypass_value = push_value[i*OFG_FEAT_W+:OFG_FEAT_W];
        bypass_first = push_first[i*OFG_ROW_W+:OFG_ROW_W];
        bypass_rows  = push_rows[i*OFG_ROW_COUNT_W+:OFG_ROW_COUNT_W];
      end
    end
  end

  wire [OFG_ROW_COUNT_W-1:0] head_rows = stored_head ? entry_rows_q[rd_ptr_q] : bypass_rows;
  wire [OFG_ROW_COUNT_W-1:0] next_offset = {1'b0, offset_q} + ONE_ROW;
  wire                       last_row = (next_offset == head_rows);

  assign row_valid = stored_head | (|push_valid);
  assign row_ctx   = stored_head ? entry_ctx_q[rd_ptr_q] : push_ctx;
  assign row_bank  = stored_head ? entry_bank_q[rd_ptr_q] : push_bank;
  assign row_value = stored_head ? entry_value_q[rd_ptr_q] : bypass_value;

  // The bypass always starts a new entry, so its offset is zero and no adder
  // sits on the landing path.
  assign row_addr  = stored_head ? entry_first_q[rd_ptr_q] + offset_q : bypass_first;

  wire pop = row_valid & last_row;

  // ==========================================================================
  // Pointers and counts
  // ==========================================================================
  wire [COUNT_W-1:0] push_count_ext = {{(COUNT_W - PLAN_W) {1'b0}}, push_count};
  wire [COUNT_W-1:0] plan_count_ext = {{(COUNT_W - PLAN_W) {1'b0}}, plan_count};
  wire [COUNT_W-1:0] pop_ext = {{(COUNT_W - 1) {1'b0}}, pop};
  wire [COUNT_W:0] reserved_total = {1'b0, reserved_q} + {1'b0, plan_count_ext};

  // Space is reserved for the beat on the directory output and the beat
  // landing now, and a full beat is kept free for the next announce.
  assign room = (reserved_total <= ROOM_LIMIT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q     <= {PTR_W{1'b0}};
      wr_ptr_q     <= {PTR_W{1'b0}};
      count_q      <= {COUNT_W{1'b0}};
      reserved_q   <= {COUNT_W{1'b0}};
      offset_q     <= {OFG_ROW_W{1'b0}};
      issued_q     <= 1'b0;
      issued_ctx_q <= {OFG_CTX_W{1'b0}};
    end else begin
      rd_ptr_q     <= rd_ptr_q + {{(PTR_W - 1) {1'b0}}, pop};
      wr_ptr_q     <= wr_ptr_q + push_count_ext[PTR_W-1:0];
      count_q      <= count_q + push_count_ext - pop_ext;
      reserved_q   <= reserved_q + plan_count_ext - pop_ext;
      issued_q     <= row_valid;
      issued_ctx_q <= row_ctx;
      if (pop) begin
        offset_q <= {OFG_ROW_W{1'b0}};
      end else if (row_valid) begin
        offset_q <= next_offset[OFG_ROW_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Entry writes
  // ==========================================================================
  always @(posedge clk) begin
    for (i = 0; i < OFG_LAND; i = i + 1) begin
      if (push_valid[i]) begin
        entry_ctx_q[push_slot[i]]   <= push_ctx;
        entry_bank_q[push_slot[i]]  <= push_bank;
        entry_value_q[push_slot[i]] <= push_value[i*OFG_FEAT_W+:OFG_FEAT_W];
        entry_first_q[push_slot[i]] <= push_first[i*OFG_ROW_W+:OFG_ROW_W];
        entry_rows_q[push_slot[i]]  <= push_rows[i*OFG_ROW_COUNT_W+:OFG_ROW_COUNT_W];
      end
    end
  end

  // ==========================================================================
  // Drain state
  // ==========================================================================
  genvar c;
  generate
    for (c = 0; c < OFG_CTX; c = c + 1) begin : g_busy
      localparam [OFG_CTX_W-1:0] CTX_ID = c;
      assign ctx_busy[c] = (stored_head && entry_ctx_q[rd_ptr_q] == CTX_ID) ||
                           (issued_q && issued_ctx_q == CTX_ID);
    end
  endgenerate

  assign occupancy = count_q;

endmodule
