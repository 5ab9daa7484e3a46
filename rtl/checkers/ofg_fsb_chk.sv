// ============================================================================
// ofg_fsb_chk.sv
// Bound assertions for the feature scoreboard
// ============================================================================

module ofg_fsb_chk #(
    parameter int LANE_BANKS  = 64,
    parameter int QUEUE_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    input logic       msg_fsb_alloc_valid,
    input logic       fsb_msg_alloc_ready,
    input logic [2:0] fsb_msg_alloc_ctx,
    input logic [5:0] msg_fsb_alloc_flags,

    input logic       msg_fsb_ann_valid,
    input logic       fsb_msg_ann_ready,
    input logic [2:0] msg_fsb_ann_ctx,
    input logic [3:0] msg_fsb_ann_mask,
    input logic       msg_fsb_land_valid,
    input logic [2:0] msg_fsb_land_ctx,
    input logic [3:0] msg_fsb_land_mask,
    input logic       ist_fsb_ann_valid,
    input logic       fsb_ist_ann_ready,
    input logic [2:0] ist_fsb_ann_ctx,
    input logic [3:0] ist_fsb_ann_mask,
    input logic       ist_fsb_land_valid,
    input logic [2:0] ist_fsb_land_ctx,
    input logic [3:0] ist_fsb_land_mask,

    input logic       msg_fsb_end_valid,
    input logic [2:0] msg_fsb_end_ctx,
    input logic [5:0] msg_fsb_end_count,
    input logic [5:0] msg_fsb_end_flags,
    input logic       msg_fsb_eof_valid,
    input logic       fsb_msg_eof_ready,
    input logic       ist_fsb_done_valid,
    input logic [2:0] ist_fsb_done_ctx,
    input logic [2:0] ist_fsb_done_count,

    input logic [  LANE_BANKS-1:0] fsb_cmp_row_valid,
    input logic [LANE_BANKS*3-1:0] fsb_cmp_row_ctx,
    input logic [             7:0] cmp_fsb_busy,
    input logic [             7:0] acc_fsb_busy,
    input logic [             7:0] acc_fsb_done,

    input logic       fsb_acc_ret_valid,
    input logic       fsb_acc_ret_kind,
    input logic [2:0] fsb_acc_ret_ctx,
    input logic       fsb_mdl_release_valid,
    input logic       fsb_pw_ready,

    input logic                             land_seen,
    input logic [                      2:0] land_ctx,
    input logic [                      2:0] land_count,
    input logic [                      3:0] hit_s2         [LANE_BANKS],
    input logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_occupancy[LANE_BANKS]
);

  localparam int CTX = 8;
  localparam logic [5:0] RESOLVED = 6'b000111;

  // ==========================================================================
  // Reference state
  // ==========================================================================
  int unsigned alloc_total;
  int unsigned retire_total;
  logic [CTX-1:0] live;
  logic [CTX-1:0] end_seen;
  logic [CTX-1:0] done_seen;
  logic [5:0] flags[CTX];
  int need[CTX];
  int landed[CTX];
  int unsigned eof_mark[16];
  int eof_head;
  int eof_tail;

  wire alloc_fire = msg_fsb_alloc_valid & fsb_msg_alloc_ready;
  wire eof_fire = msg_fsb_eof_valid & fsb_msg_eof_ready;
  wire msg_take = msg_fsb_ann_valid & fsb_msg_ann_ready;
  wire ist_take = ist_fsb_ann_valid & fsb_ist_ann_ready;
  wire ret_decision = fsb_acc_ret_valid & (fsb_acc_ret_kind == 1'b0);
  wire ret_frame_end = fsb_acc_ret_valid & (fsb_acc_ret_kind == 1'b1);
  wire eof_pending = (eof_head != eof_tail);
  wire [2:0] alloc_next = alloc_total[2:0];
  wire [2:0] retire_next = retire_total[2:0];

  // Assertions wait for the first reset, because the simulator may start
  // with random register contents and an undriven reset.
  logic reset_seen = 1'b0;

  // A reset held low from time zero has no falling edge, so a clock edge in
  // reset also counts.
  always @(negedge rst_n or posedge clk) if (!rst_n) reset_seen <= 1'b1;

  wire off = !rst_n || !reset_seen;

  // busy and done as seen in the retire decision cycle
  logic [CTX-1:0] cmp_busy_prev;
  logic [CTX-1:0] acc_busy_prev;
  logic [CTX-1:0] acc_done_prev;

  always_ff @(posedge clk) begin
    cmp_busy_prev <= cmp_fsb_busy;
    acc_busy_prev <= acc_fsb_busy;
    acc_done_prev <= acc_fsb_done;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_total  <= 0;
      retire_total <= 0;
      live         <= '0;
      end_seen     <= '0;
      done_seen    <= '0;
      eof_head     <= 0;
      eof_tail     <= 0;
      for (int c = 0; c < CTX; c++) begin
        need[c]   <= 0;
        landed[c] <= 0;
        flags[c]  <= '0;
      end
    end else begin
      // a context retired in this cycle can be allocated again at once
      if (ret_decision) begin
        retire_total <= retire_total + 1;
        live[fsb_acc_ret_ctx] <= 1'b0;
      end
      if (alloc_fire) begin
        alloc_total <= alloc_total + 1;
        live[fsb_msg_alloc_ctx] <= 1'b1;
        end_seen[fsb_msg_alloc_ctx] <= 1'b0;
        done_seen[fsb_msg_alloc_ctx] <= 1'b0;
        need[fsb_msg_alloc_ctx] <= 0;
        landed[fsb_msg_alloc_ctx] <= 0;
        flags[fsb_msg_alloc_ctx] <= msg_fsb_alloc_flags;
      end
      if (msg_fsb_end_valid) begin
        end_seen[msg_fsb_end_ctx] <= 1'b1;
        flags[msg_fsb_end_ctx] <= flags[msg_fsb_end_ctx] | msg_fsb_end_flags;
      end
      if (msg_fsb_end_valid && ist_fsb_done_valid && msg_fsb_end_ctx == ist_fsb_done_ctx) begin
        need[msg_fsb_end_ctx] <= need[msg_fsb_end_ctx] + msg_fsb_end_count + ist_fsb_done_count;
      end else begin
        if (msg_fsb_end_valid) need[msg_fsb_end_ctx] <= need[msg_fsb_end_ctx] + msg_fsb_end_count;
        if (ist_fsb_done_valid)
          need[ist_fsb_done_ctx] <= need[ist_fsb_done_ctx] + ist_fsb_done_count;
      end
      if (ist_fsb_done_valid) begin
        done_seen[ist_fsb_done_ctx] <= 1'b1;
      end
      if (land_seen) begin
        landed[land_ctx] <= landed[land_ctx] + land_count;
      end
      if (eof_fire) begin
        eof_mark[eof_tail%16] <= alloc_total;
        eof_tail <= eof_tail + 1;
      end
      if (ret_frame_end) begin
        eof_head <= eof_head + 1;
      end
    end
  end

  // ==========================================================================
  // Allocation and retire order
  // ==========================================================================
  a_alloc_in_order :
  assert property (@(posedge clk) disable iff (off) alloc_fire |-> fsb_msg_alloc_ctx == alloc_next);

  a_alloc_free :
  assert property (@(posedge clk) disable iff (off) alloc_fire |-> (alloc_total - retire_total - 32'(ret_decision)) < CTX);

  a_retire_in_order :
  assert property (@(posedge clk) disable iff (off)
      ret_decision |-> fsb_acc_ret_ctx == retire_next && alloc_total != retire_total);

  a_retire_counts :
  assert property (@(posedge clk) disable iff (off)
      ret_decision |-> end_seen[fsb_acc_ret_ctx] && done_seen[fsb_acc_ret_ctx] &&
                       landed[fsb_acc_ret_ctx] == need[fsb_acc_ret_ctx]);

  a_retire_resolved :
  assert property (@(posedge clk) disable iff (off)
      ret_decision |-> acc_done_prev[fsb_acc_ret_ctx] || (flags[fsb_acc_ret_ctx] & RESOLVED) != 0);

  a_retire_drained :
  assert property (@(posedge clk) disable iff (off)
      ret_decision |-> !cmp_busy_prev[fsb_acc_ret_ctx] && !acc_busy_prev[fsb_acc_ret_ctx]);

  a_release_with_retire :
  assert property (@(posedge clk) disable iff (off) fsb_mdl_release_valid |-> ret_decision);

  // ==========================================================================
  // Frame ends
  // ==========================================================================
  a_frame_end_after_allocs :
  assert property (@(posedge clk) disable iff (off)
      ret_frame_end |-> eof_pending && eof_mark[eof_head%16] == retire_total);

  a_decision_behind_frame_end :
  assert property (@(posedge clk) disable iff (off)
      ret_decision |-> !(eof_pending && eof_mark[eof_head%16] == retire_total));

  // ==========================================================================
  // Landing protocol
  // ==========================================================================
  a_one_announce :
  assert property (@(posedge clk) disable iff (off) !(msg_take && ist_take));

  a_msg_land_follows :
  assert property (@(posedge clk) disable iff (off)
      msg_take |-> ##2 msg_fsb_land_valid && msg_fsb_land_ctx == $past(
      msg_fsb_ann_ctx, 2
  ) && msg_fsb_land_mask == $past(
      msg_fsb_ann_mask, 2
  ));

  a_ist_land_follows :
  assert property (@(posedge clk) disable iff (off)
      ist_take |-> ##2 ist_fsb_land_valid && ist_fsb_land_ctx == $past(
      ist_fsb_ann_ctx, 2
  ) && ist_fsb_land_mask == $past(
      ist_fsb_ann_mask, 2
  ));

  a_msg_land_announced :
  assert property (@(posedge clk) disable iff (off) msg_fsb_land_valid |-> $past(msg_take, 2));

  a_ist_land_announced :
  assert property (@(posedge clk) disable iff (off) ist_fsb_land_valid |-> $past(ist_take, 2));

  a_land_live :
  assert property (@(posedge clk) disable iff (off) land_seen |-> live[land_ctx]);

  a_end_once :
  assert property (@(posedge clk) disable iff (off)
      msg_fsb_end_valid |-> live[msg_fsb_end_ctx] && !end_seen[msg_fsb_end_ctx]);

  a_done_once :
  assert property (@(posedge clk) disable iff (off)
      ist_fsb_done_valid |-> live[ist_fsb_done_ctx] && !done_seen[ist_fsb_done_ctx]);

  // ==========================================================================
  // Reset
  // ==========================================================================
  a_ready_in_reset :
  assert property (@(posedge clk)
      reset_seen && !rst_n |-> !fsb_msg_alloc_ready && !fsb_msg_ann_ready && !fsb_ist_ann_ready &&
                 !fsb_msg_eof_ready && !fsb_pw_ready);

  // ==========================================================================
  // Lane-bank queues
  // ==========================================================================
  for (genvar b = 0; b < LANE_BANKS; b++) begin : g_bank
    a_queue_no_overflow :
    assert property (@(posedge clk) disable iff (off) queue_occupancy[b] + $countones(
        hit_s2[b]
    ) <= QUEUE_DEPTH);

    a_row_of_live_ctx :
    assert property (@(posedge clk) disable iff (off)
        fsb_cmp_row_valid[b] |-> live[fsb_cmp_row_ctx[b*3+:3]]);
  end

endmodule

bind ofg_fsb ofg_fsb_chk #(
    .LANE_BANKS (LANE_BANKS),
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_chk (.*);
