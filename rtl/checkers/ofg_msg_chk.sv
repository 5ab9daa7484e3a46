// ============================================================================
// ofg_msg_chk.sv
// Bound assertions for ofg_msg
// ============================================================================

module ofg_msg_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       msg_mdl_start,
    input logic       msg_fsb_alloc_valid,
    input logic       fsb_msg_alloc_ready,
    input logic [2:0] fsb_msg_alloc_ctx,
    input logic       msg_fsb_ann_valid,
    input logic       fsb_msg_ann_ready,
    input logic [2:0] msg_fsb_ann_ctx,
    input logic [3:0] msg_fsb_ann_mask,
    input logic       msg_fsb_land_valid,
    input logic [2:0] msg_fsb_land_ctx,
    input logic [3:0] msg_fsb_land_mask,
    input logic       msg_fsb_end_valid,
    input logic [2:0] msg_fsb_end_ctx,
    input logic       msg_fsb_eof_valid,
    input logic       fsb_msg_eof_ready,
    input logic       ist_msg_ready,
    input logic       msg_ist_start_valid,
    input logic       msg_ist_key_valid,
    input logic       msg_ist_price_valid,
    input logic       msg_ist_size_valid,
    input logic       msg_ist_end_valid,
    input logic [2:0] msg_ist_end_ctx
);

  // ==========================================================================
  // Allocation and start
  // ==========================================================================
  a_start_is_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
                   msg_mdl_start == (msg_fsb_alloc_valid && fsb_msg_alloc_ready));

  a_alloc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   msg_fsb_alloc_valid && !fsb_msg_alloc_ready |=> msg_fsb_alloc_valid);

  a_eof_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   msg_fsb_eof_valid && !fsb_msg_eof_ready |=> msg_fsb_eof_valid);

  // ==========================================================================
  // Announce and land
  // ==========================================================================
  a_ann_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
                   msg_fsb_ann_valid |-> msg_fsb_ann_mask inside {4'b0001, 4'b0011, 4'b0111, 4'b1111});

  a_ann_to_land :
  assert property (@(posedge clk) disable iff (!rst_n)
                   msg_fsb_ann_valid && fsb_msg_ann_ready |-> ##2 msg_fsb_land_valid &&
                   msg_fsb_land_ctx == $past(
      msg_fsb_ann_ctx, 2
  ) && msg_fsb_land_mask == $past(
      msg_fsb_ann_mask, 2
  ));

  a_land_announced :
  assert property (@(posedge clk) disable iff (!rst_n) msg_fsb_land_valid |-> $past(
      msg_fsb_ann_valid && fsb_msg_ann_ready, 2
  ));

  // ==========================================================================
  // One end per allocation
  // ==========================================================================
  logic [7:0] fsb_open_q;
  logic [7:0] ist_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsb_open_q <= '0;
      ist_open_q <= '0;
    end else begin
      if (msg_fsb_alloc_valid && fsb_msg_alloc_ready) begin
        fsb_open_q[fsb_msg_alloc_ctx] <= 1'b1;
        ist_open_q[fsb_msg_alloc_ctx] <= 1'b1;
      end
      if (msg_fsb_end_valid) begin
        fsb_open_q[msg_fsb_end_ctx] <= 1'b0;
      end
      if (msg_ist_end_valid && ist_msg_ready) begin
        ist_open_q[msg_ist_end_ctx] <= 1'b0;
      end
    end
  end

  a_alloc_free_ctx :
  assert property (@(posedge clk) disable iff (!rst_n)
                   msg_fsb_alloc_valid && fsb_msg_alloc_ready |->
                   !fsb_open_q[fsb_msg_alloc_ctx] && !ist_open_q[fsb_msg_alloc_ctx]);

  a_end_open_ctx :
  assert property (@(posedge clk) disable iff (!rst_n)
                   msg_fsb_end_valid |-> fsb_open_q[msg_fsb_end_ctx]);

  a_land_open_ctx :
  assert property (@(posedge clk) disable iff (!rst_n)
                   msg_fsb_land_valid |-> fsb_open_q[msg_fsb_land_ctx]);

  a_ist_end_open_ctx :
  assert property (@(posedge clk) disable iff (!rst_n)
                   msg_ist_end_valid |-> ist_open_q[msg_ist_end_ctx]);

  // ==========================================================================
  // Instrument state hold
  // ==========================================================================
  a_ist_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !ist_msg_ready && (msg_ist_start_valid || msg_ist_key_valid ||
                   msg_ist_price_valid || msg_ist_size_valid || msg_ist_end_valid) |=>
                   $stable(
      {
        msg_ist_start_valid,
        msg_ist_key_valid,
        msg_ist_price_valid,
        msg_ist_size_valid,
        msg_ist_end_valid
      }
  ));

endmodule

bind ofg_msg ofg_msg_chk u_chk (.*);
