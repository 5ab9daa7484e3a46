// ============================================================================
// ofg_msg_chk.sv
// Bound assertions for ofg_msg
// ============================================================================

module ofg_msg_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        rx_msg_valid,
    input logic [ 3:0] rx_msg_bytes,
    input logic        msg_rx_ready,
    input logic        msg_mdl_start,
    input logic        msg_fsb_alloc_valid,
    input logic        fsb_msg_alloc_ready,
    input logic [ 2:0] fsb_msg_alloc_ctx,
    input logic        msg_fsb_ann_valid,
    input logic        fsb_msg_ann_ready,
    input logic [ 2:0] msg_fsb_ann_ctx,
    input logic [ 7:0] msg_fsb_ann_mask,
    input logic        msg_fsb_ann_open,
    input logic [ 7:0] msg_fsb_ann_now,
    input logic [ 7:0] msg_fsb_ann_wait,
    input logic [23:0] msg_fsb_ann_lane,
    input logic        msg_fsb_ann_rx,
    input logic        msg_fsb_land_valid,
    input logic [ 2:0] msg_fsb_land_ctx,
    input logic [ 7:0] msg_fsb_land_mask,
    input logic        msg_fsb_end_valid,
    input logic [ 2:0] msg_fsb_end_ctx,
    input logic [ 5:0] msg_fsb_end_count,
    input logic [ 5:0] msg_fsb_end_flags,
    input logic        msg_fsb_eof_valid,
    input logic        fsb_msg_eof_ready,
    input logic        ist_msg_ready,
    input logic        msg_ist_start_valid,
    input logic        msg_ist_key_valid,
    input logic        msg_ist_price_valid,
    input logic        msg_ist_size_valid,
    input logic        msg_ist_end_valid,
    input logic [ 2:0] msg_ist_end_ctx,
    input logic        end_valid,
    input logic [ 2:0] end_ctx,
    input logic [11:0] wq_q,
    input logic [11:0] retain,
    input logic        take_data,
    input logic        mdl_pw_valid,
    input logic [ 2:0] mdl_pw_table,
    input logic        mdl_pw_bank,
    input logic [11:0] mdl_pw_addr,
    input logic        msg_pw_ready
);

  // Assertions sample rst_n for disable iff, which Verilator reports against
  // the asynchronous reset of the design.
  /* verilator lint_off SYNCASYNCNET */

  localparam int FLAG_ABORT = 2;

  wire alloc_fire = msg_fsb_alloc_valid && fsb_msg_alloc_ready;
  wire ann_fire = msg_fsb_ann_valid && fsb_msg_ann_ready;

  // ==========================================================================
  // First reset
  // ==========================================================================
  // Assertions wait for the first reset, because the simulator may start
  // with random register contents and with rst_n high until the first
  // edge. A reset held low from time zero has no falling edge, so a clock
  // edge in reset also counts.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(negedge rst_n or posedge clk) if (!rst_n) reset_seen <= 1'b1;

  wire off = !rst_n || !reset_seen;

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  // Outputs in reset are checked from the second clock edge in reset. A
  // reset held low from time zero has no falling edge, so in simulation the
  // flops take it only at the first edge.
  logic reset_held;

  initial reset_held = 1'b0;

  always @(posedge clk) reset_held <= !rst_n;

  a_no_ready_in_reset :
  assert property (@(posedge clk) reset_held && !rst_n |-> !msg_rx_ready);

  a_start_is_alloc :
  assert property (@(posedge clk) disable iff (off) msg_mdl_start == alloc_fire);

  a_alloc_hold :
  assert property (@(posedge clk) disable iff (off)
                   msg_fsb_alloc_valid && !fsb_msg_alloc_ready |=> msg_fsb_alloc_valid);

  a_eof_hold :
  assert property (@(posedge clk) disable iff (off)
                   msg_fsb_eof_valid && !fsb_msg_eof_ready |=> msg_fsb_eof_valid);

  a_ist_hold :
  assert property (@(posedge clk) disable iff (off)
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

  // framer at most two words behind
  a_framer_behind :
  assert property (@(posedge clk) disable iff (off)
                   ofg_msg.u_receive.wq_q - ofg_msg.frame_word <= 12'd2);

  // ==========================================================================
  // Beats
  // ==========================================================================
  a_ann_lands :
  assert property (@(posedge clk) disable iff (off)
                   msg_fsb_ann_valid |-> (msg_fsb_ann_mask != 8'd0) &&
                   ($countones(
      msg_fsb_ann_mask
  ) <= 8));

  // fsb completes the announce from the split and the rx byte count, and
  // must get exactly the announce of the walk.
  logic [7:0] split_mask;

  always_comb begin
    for (int s = 0; s < 8; s++) begin
      split_mask[s] = msg_fsb_ann_now[s] ||
          (msg_fsb_ann_rx && msg_fsb_ann_wait[s] && ({1'b0, msg_fsb_ann_lane[3*s+:3]} < rx_msg_bytes));
    end
  end

  a_ann_split :
  assert property (@(posedge clk) disable iff (off)
                   split_mask == msg_fsb_ann_mask &&
                   (msg_fsb_ann_open && split_mask != 8'd0) == msg_fsb_ann_valid);

  a_ann_to_land :
  assert property (@(posedge clk) disable iff (off)
                   ann_fire |-> ##2 msg_fsb_land_valid &&
                   (msg_fsb_land_ctx == $past(
      msg_fsb_ann_ctx, 2
  )) && (msg_fsb_land_mask == $past(
      msg_fsb_ann_mask, 2
  )));

  a_land_announced :
  assert property (@(posedge clk) disable iff (off) msg_fsb_land_valid |-> $past(ann_fire, 2));

  // ==========================================================================
  // Word ring
  // ==========================================================================
  a_ring_bound :
  assert property (@(posedge clk) disable iff (off) take_data |-> (12'(wq_q - retain) < 12'd8));

  // ==========================================================================
  // Message order, landings and ends
  // ==========================================================================
  // Contexts are started, walked and ended in one order. Every announce goes
  // to the oldest started message the walk has not finished, and the end
  // carries the number of landings made.
  logic [2:0] order_q[$];
  logic [2:0] walk_q[$];
  logic [7:0] open_q;
  logic [7:0] ist_open_q;
  logic [5:0] landed_q[8];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_q.delete();
      walk_q.delete();
      open_q     <= '0;
      ist_open_q <= '0;
      for (int c = 0; c < 8; c++) landed_q[c] <= '0;
    end else if (reset_seen) begin
      if (ann_fire) begin
        a_ann_oldest : assert (walk_q.size() != 0 && walk_q[0] == msg_fsb_ann_ctx);
      end
      if (end_valid) begin
        a_walk_order : assert (walk_q.size() != 0 && walk_q[0] == end_ctx);
        if (walk_q.size() != 0) void'(walk_q.pop_front());
      end
      if (msg_fsb_land_valid) begin
        a_land_open : assert (open_q[msg_fsb_land_ctx]);
        landed_q[msg_fsb_land_ctx] <= landed_q[msg_fsb_land_ctx] + 6'($countones(
            msg_fsb_land_mask
        ));
      end
      if (msg_fsb_end_valid) begin
        a_end_open : assert (open_q[msg_fsb_end_ctx]);
        a_end_order : assert (order_q.size() != 0 && order_q[0] == msg_fsb_end_ctx);
        a_end_count : assert (msg_fsb_end_count == landed_q[msg_fsb_end_ctx]);
        open_q[msg_fsb_end_ctx] <= 1'b0;
        if (order_q.size() != 0) void'(order_q.pop_front());
      end
      if (msg_ist_end_valid && ist_msg_ready) begin
        a_ist_end_open : assert (ist_open_q[msg_ist_end_ctx]);
        ist_open_q[msg_ist_end_ctx] <= 1'b0;
      end
      if (alloc_fire) begin
        a_alloc_free : assert (!open_q[fsb_msg_alloc_ctx] && !ist_open_q[fsb_msg_alloc_ctx]);
        order_q.push_back(fsb_msg_alloc_ctx);
        walk_q.push_back(fsb_msg_alloc_ctx);
        open_q[fsb_msg_alloc_ctx]     <= 1'b1;
        ist_open_q[fsb_msg_alloc_ctx] <= 1'b1;
        landed_q[fsb_msg_alloc_ctx]   <= '0;
      end
    end
  end

  // an aborted message lands nothing after its end, and its end follows its
  // last landing
  a_abort_after_landing :
  assert property (@(posedge clk) disable iff (off)
                   msg_fsb_end_valid && msg_fsb_end_flags[FLAG_ABORT] |->
                   !(msg_fsb_land_valid && (msg_fsb_land_ctx == msg_fsb_end_ctx)));

  // ==========================================================================
  // Profile writes
  // ==========================================================================
  // A beat copied while ready is new unless the bus has held it since an
  // earlier copy. Each new type, quantizer or template beat is owed one
  // write, and a template beat can wait in the copy for the list rows.
  localparam logic [2:0] TBL_TYPE = 3'd0;
  localparam logic [2:0] TBL_TEMPLATE = 3'd1;
  localparam logic [2:0] TBL_QUANT = 3'd2;

  wire pw_written = ofg_msg.u_tables.type_we || ofg_msg.u_tables.template_we ||
      ofg_msg.u_tables.quant_we;
  wire pw_busy = ofg_msg.u_tables.pw_valid_q || ofg_msg.u_tables.flush_q;

  logic pw_seen_q;
  logic [15:0] pw_seen_key_q;
  logic [1:0] pw_owed_q;
  logic pw_new_q;
  logic pw_idle_q;

  wire [15:0] pw_bus_key = {mdl_pw_table, mdl_pw_bank, mdl_pw_addr};
  wire pw_mine = mdl_pw_table == TBL_TYPE || mdl_pw_table == TBL_TEMPLATE ||
      mdl_pw_table == TBL_QUANT;
  wire pw_new = mdl_pw_valid && msg_pw_ready && pw_mine &&
      !(pw_seen_q && pw_bus_key == pw_seen_key_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pw_seen_q     <= 1'b0;
      pw_seen_key_q <= '0;
      pw_owed_q     <= '0;
      pw_new_q      <= 1'b0;
      pw_idle_q     <= 1'b0;
    end else begin
      if (!mdl_pw_valid) begin
        pw_seen_q <= 1'b0;
      end else if (msg_pw_ready) begin
        pw_seen_q     <= 1'b1;
        pw_seen_key_q <= pw_bus_key;
      end
      pw_owed_q <= pw_owed_q + 2'(pw_new) - 2'(pw_written);
      pw_new_q  <= pw_new;
      pw_idle_q <= !pw_busy;
    end
  end

  // no write without a beat owed, and the copy holds one at most
  a_pw_write_once :
  assert property (@(posedge clk) disable iff (off)
                   !(pw_written && pw_owed_q == '0) && pw_owed_q <= 2'd1);

  // a ready msg owes no list rows and no beat but the one it copied in the
  // cycle before
  a_pw_ready_settled :
  assert property (@(posedge clk) disable iff (off)
                   msg_pw_ready && !pw_new_q |-> pw_owed_q == '0 && !ofg_msg.u_tables.flush_q);

  // with nothing in hand a cycle earlier, ready is high whatever the bus holds
  a_pw_ready_from_state :
  assert property (@(posedge clk) disable iff (off) pw_idle_q |-> msg_pw_ready);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind ofg_msg ofg_msg_chk u_chk (.*);
