// ============================================================================
// ofg_ist_land.v
// Derived feature beat queue, announce and land
// ============================================================================

module ofg_ist_land (
    clk,
    rst_n,
    alloc_valid,
    alloc_two,
    alloc_ctx,
    alloc_mask_a,
    alloc_feat_a,
    alloc_mask_b,
    alloc_feat_b,
    alloc_index,
    fill_valid,
    fill_two,
    fill_index,
    fill_value_a,
    fill_value_b,
    ann_valid,
    ann_ready,
    ann_ctx,
    ann_mask,
    ann_feat,
    land_valid,
    land_ctx,
    land_mask,
    land_value,
    used,
    present
);

  `include "ofg_params.vh"

  localparam integer BEAT_W = 3;
  localparam integer BEATS = 1 << BEAT_W;

  input wire clk;
  input wire rst_n;

  // state-read stage allocation
  input wire alloc_valid;
  input wire alloc_two;
  input wire [OFG_CTX_W-1:0] alloc_ctx;
  input wire [OFG_LAND-1:0] alloc_mask_a;
  input wire [OFG_LAND*OFG_FEAT_ID_W-1:0] alloc_feat_a;
  input wire [OFG_LAND-1:0] alloc_mask_b;
  input wire [OFG_LAND*OFG_FEAT_ID_W-1:0] alloc_feat_b;
  output wire [BEAT_W-1:0] alloc_index;

  // update stage values
  input wire fill_valid;
  input wire fill_two;
  input wire [BEAT_W-1:0] fill_index;
  input wire [OFG_LAND*OFG_FEAT_W-1:0] fill_value_a;
  input wire [OFG_LAND*OFG_FEAT_W-1:0] fill_value_b;

  // landing port
  output wire ann_valid;
  input wire ann_ready;
  output wire [OFG_CTX_W-1:0] ann_ctx;
  output wire [OFG_LAND-1:0] ann_mask;
  output wire [OFG_LAND*OFG_FEAT_ID_W-1:0] ann_feat;
  output wire land_valid;
  output wire [OFG_CTX_W-1:0] land_ctx;
  output wire [OFG_LAND-1:0] land_mask;
  output wire [OFG_LAND*OFG_FEAT_W-1:0] land_value;

  // occupancy
  output wire [BEAT_W:0] used;
  output reg [OFG_CTX-1:0] present;


  // ==========================================================================
  // Entries
  // ==========================================================================
  reg  [             OFG_CTX_W-1:0] ctx_q                                 [0:BEATS-1];
  reg  [              OFG_LAND-1:0] mask_q                                [0:BEATS-1];
  reg  [OFG_LAND*OFG_FEAT_ID_W-1:0] feat_q                                [0:BEATS-1];
  reg  [   OFG_LAND*OFG_FEAT_W-1:0] value_q                               [0:BEATS-1];
  reg  [                 BEATS-1:0] filled_q;
  reg  [                 BEATS-1:0] second_q;

  reg  [                  BEAT_W:0] tail_q;
  reg  [                  BEAT_W:0] ann_q;
  reg  [                  BEAT_W:0] head_q;
  reg  [                       1:0] landing_q;

  wire [                BEAT_W-1:0] tail_next = tail_q[BEAT_W-1:0] + 1'b1;
  wire [                BEAT_W-1:0] fill_next = fill_index + 1'b1;

  assign alloc_index = tail_q[BEAT_W-1:0];
  assign used        = tail_q - head_q;

  // ==========================================================================
  // Announce
  // ==========================================================================
  // With no beat waiting, the state-read stage presents its first beat
  // directly so that it lands in the update stage, two cycles later.
  wire waiting = ann_q != tail_q;
  wire [BEAT_W-1:0] ann_index = ann_q[BEAT_W-1:0];

  assign ann_valid = waiting || alloc_valid;
  assign ann_ctx   = waiting ? ctx_q[ann_index] : alloc_ctx;
  assign ann_mask  = waiting ? mask_q[ann_index] : alloc_mask_a;
  assign ann_feat  = waiting ? feat_q[ann_index] : alloc_feat_a;

  wire accept = ann_valid && ann_ready;

  // ==========================================================================
  // Land
  // ==========================================================================
  wire [BEAT_W-1:0] head_index = head_q[BEAT_W-1:0];

  assign land_valid = landing_q[1];
  assign land_ctx = ctx_q[head_index];
  assign land_mask = mask_q[head_index];
  assign land_value = filled_q[head_index] ? value_q[head_index] :
                      second_q[head_index] ? fill_value_b : fill_value_a;

  // ==========================================================================
  // Pointers
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q    <= {(BEAT_W + 1) {1'b0}};
      ann_q     <= {(BEAT_W + 1) {1'b0}};
      head_q    <= {(BEAT_W + 1) {1'b0}};
      landing_q <= 2'b00;
      filled_q  <= {BEATS{1'b0}};
      second_q  <= {BEATS{1'b0}};
    end else begin
      landing_q <= {landing_q[0], accept};
      if (accept) begin
        ann_q <= ann_q + 1'b1;
      end
      if (landing_q[1]) begin
        head_q <= head_q + 1'b1;
      end
      if (fill_valid) begin
        filled_q[fill_index] <= 1'b1;
        if (fill_two) begin
          filled_q[fill_next] <= 1'b1;
        end
      end
      if (alloc_valid) begin
        tail_q                <= tail_q + (alloc_two ? 4'd2 : 4'd1);
        filled_q[alloc_index] <= 1'b0;
        second_q[alloc_index] <= 1'b0;
        if (alloc_two) begin
          filled_q[tail_next] <= 1'b0;
          second_q[tail_next] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (alloc_valid) begin
      ctx_q[alloc_index]  <= alloc_ctx;
      mask_q[alloc_index] <= alloc_mask_a;
      feat_q[alloc_index] <= alloc_feat_a;
      if (alloc_two) begin
        ctx_q[tail_next]  <= alloc_ctx;
        mask_q[tail_next] <= alloc_mask_b;
        feat_q[tail_next] <= alloc_feat_b;
      end
    end
    if (fill_valid) begin
      value_q[fill_index] <= fill_value_a;
      if (fill_two) begin
        value_q[fill_next] <= fill_value_b;
      end
    end
  end

  // ==========================================================================
  // Contexts holding beats
  // ==========================================================================
  reg     [BEAT_W-1:0] live;
  integer              b;

  always @(*) begin
    present = {OFG_CTX{1'b0}};
    for (b = 0; b < BEATS; b = b + 1) begin
      live = b[BEAT_W-1:0] - head_index;
      if ({1'b0, live} < used) begin
        present[ctx_q[b]] = 1'b1;
      end
    end
  end

endmodule
