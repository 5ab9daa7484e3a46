// ============================================================================
// stub_mdl_canary.v
// Canary stand-in finishing at any time with any result
// ============================================================================

module ofg_mdl_canary (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         start,
    input  wire         start_bank,
    input  wire [ 63:0] start_src,
    input  wire [ 15:0] start_count,
    input  wire [ 15:0] epoch,
    output wire         running,
    output wire         bank,
    output wire         done,
    output wire [  7:0] result,
    output wire [ 15:0] mismatch_index,
    output wire [ 23:0] mismatch_expected,
    output wire [ 23:0] mismatch_score,
    output wire         mismatch_seen,
    output wire [ 15:0] checked,
    input  wire         rx_busy,
    input  wire         urgent,
    output wire         read_start,
    output wire [ 63:0] read_addr,
    output wire         read_discard,
    input  wire         reader_busy,
    input  wire [  1:0] reader_error,
    input  wire         beat_valid,
    output wire         beat_ready,
    input  wire [127:0] beat_data,
    output wire         mdl_fsb_cny_alloc_valid,
    input  wire         fsb_mdl_cny_alloc_ready,
    input  wire [  2:0] fsb_mdl_cny_alloc_ctx,
    output wire         mdl_fsb_cny_alloc_bank,
    output wire [ 15:0] mdl_fsb_cny_alloc_epoch,
    output wire [ 31:0] mdl_fsb_cny_alloc_seq,
    output wire         mdl_fsb_cny_ann_valid,
    input  wire         fsb_mdl_cny_ann_taken,
    output wire [  2:0] mdl_fsb_cny_ann_ctx,
    output wire [  7:0] mdl_fsb_cny_ann_mask,
    output wire [ 47:0] mdl_fsb_cny_ann_feat,
    output wire         mdl_fsb_cny_land_valid,
    output wire [  2:0] mdl_fsb_cny_land_ctx,
    output wire [  7:0] mdl_fsb_cny_land_mask,
    output wire [127:0] mdl_fsb_cny_land_value,
    output wire         mdl_fsb_cny_end_valid,
    output wire [  2:0] mdl_fsb_cny_end_ctx,
    output wire [  6:0] mdl_fsb_cny_end_count,
    output wire [  5:0] mdl_fsb_cny_end_flags,
    input  wire         fsb_mdl_cny_done_valid,
    input  wire [ 23:0] fsb_mdl_cny_done_score,
    input  wire         fsb_mdl_cny_done_abort
);

  // Undriven wires are free in every cycle of the proof.
  wire finish;
  wire [7:0] any_result;

  reg running_q;
  reg bank_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      bank_q    <= 1'b0;
    end else if (start) begin
      running_q <= 1'b1;
      bank_q    <= start_bank;
    end else if (done) begin
      running_q <= 1'b0;
    end
  end

  assign running = running_q;
  assign bank = bank_q;
  assign done = running_q && finish;
  assign result = any_result;
  assign mismatch_index = 16'd0;
  assign mismatch_expected = 24'd0;
  assign mismatch_score = 24'd0;
  assign mismatch_seen = 1'b0;
  assign checked = 16'd0;
  assign read_start = 1'b0;
  assign read_addr = 64'd0;
  assign read_discard = 1'b0;
  assign beat_ready = 1'b0;
  assign mdl_fsb_cny_alloc_valid = 1'b0;
  assign mdl_fsb_cny_alloc_bank = bank_q;
  assign mdl_fsb_cny_alloc_epoch = epoch;
  assign mdl_fsb_cny_alloc_seq = 32'd0;
  assign mdl_fsb_cny_ann_valid = 1'b0;
  assign mdl_fsb_cny_ann_ctx = 3'd0;
  assign mdl_fsb_cny_ann_mask = 8'd0;
  assign mdl_fsb_cny_ann_feat = 48'd0;
  assign mdl_fsb_cny_land_valid = 1'b0;
  assign mdl_fsb_cny_land_ctx = 3'd0;
  assign mdl_fsb_cny_land_mask = 8'd0;
  assign mdl_fsb_cny_land_value = 128'd0;
  assign mdl_fsb_cny_end_valid = 1'b0;
  assign mdl_fsb_cny_end_ctx = 3'd0;
  assign mdl_fsb_cny_end_count = 7'd0;
  assign mdl_fsb_cny_end_flags = 6'd0;

endmodule
