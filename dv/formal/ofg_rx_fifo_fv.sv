// ============================================================================
// ofg_rx_fifo_fv.sv
// Formal harness of the rx payload FIFO
// ============================================================================

module ofg_rx_fifo_fv (
    input wire       clk,
    input wire       rst_n,
    input wire       in_valid,
    input wire [1:0] in_item,
    input wire       out_ready
);

  localparam integer DEPTH = 4;
  localparam integer ADDR_W = 2;

  // The RAM holds DEPTH items and the output stage two more.
  localparam [9:0] CAPACITY = DEPTH + 2;

  // Items are unmarked (0) except two marked ones, A (1) and then B (2),
  // whose place in the queue the harness follows.
  localparam [1:0] MARK_A = 2'd1;
  localparam [1:0] MARK_B = 2'd2;

  wire       out_valid;
  wire [1:0] out_item;
  wire [9:0] used;
  wire [9:0] ram_used;
  wire       empty;

  ofg_rx_fifo #(
      .ITEM_W(2),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_item  (in_item),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_item (out_item),
      .used     (used),
      .ram_used (ram_used),
      .empty    (empty)
  );

  // ==========================================================================
  // Queue shadow
  // ==========================================================================
  // stored_q counts the items held, so an item that passes the bypass in the
  // cycle it arrives is never counted.
  reg  [9:0] stored_q;
  reg        a_sent_q;
  reg        b_sent_q;
  reg        a_queued_q;
  reg        b_queued_q;
  reg  [9:0] a_ahead_q;
  reg  [9:0] b_ahead_q;

  wire       take = out_valid & out_ready;
  wire       pass = take & (stored_q == 10'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_q   <= 10'd0;
      a_sent_q   <= 1'b0;
      b_sent_q   <= 1'b0;
      a_queued_q <= 1'b0;
      b_queued_q <= 1'b0;
      a_ahead_q  <= 10'd0;
      b_ahead_q  <= 10'd0;
    end else begin
      stored_q <= stored_q + in_valid - take;
      if (take && a_queued_q) begin
        if (a_ahead_q == 0) a_queued_q <= 1'b0;
        else a_ahead_q <= a_ahead_q - 1'b1;
      end
      if (take && b_queued_q) begin
        if (b_ahead_q == 0) b_queued_q <= 1'b0;
        else b_ahead_q <= b_ahead_q - 1'b1;
      end
      if (in_valid && in_item == MARK_A) begin
        a_sent_q   <= 1'b1;
        a_queued_q <= !pass;
        a_ahead_q  <= stored_q - take;
      end
      if (in_valid && in_item == MARK_B) begin
        b_sent_q   <= 1'b1;
        b_queued_q <= !pass;
        b_ahead_q  <= stored_q - take;
      end
    end
  end

  // ==========================================================================
  // Environment and properties
  // ==========================================================================
  reg init_q = 1'b1;

  always @(posedge clk) init_q <= 1'b0;

  always @(*) begin
    assume (rst_n == !init_q);
    if (in_valid) begin
      assume (stored_q < CAPACITY || take);
      assume (in_item != 2'd3);
      assume (in_item != MARK_A || !a_sent_q);
      assume (in_item != MARK_B || (a_sent_q && !b_sent_q));
    end
    if (!init_q) begin
      f_used : assert (used == stored_q);
      f_empty : assert (empty == (stored_q == 10'd0));
      f_bound : assert (stored_q <= CAPACITY);
      f_ram_bound : assert (ram_used <= DEPTH);
      f_bypass :
      assert (stored_q != 0 || (out_valid == in_valid && (!in_valid || out_item == in_item)));
      f_head_ready : assert (stored_q == 0 || out_valid);
      f_a_in_place :
      assert (stored_q == 0 || !out_valid || (out_item == MARK_A) == (a_queued_q && a_ahead_q == 0));
      f_b_in_place :
      assert (stored_q == 0 || !out_valid || (out_item == MARK_B) == (b_queued_q && b_ahead_q == 0));
      f_a_inside : assert (!a_queued_q || a_ahead_q < stored_q);
      f_b_inside : assert (!b_queued_q || b_ahead_q < stored_q);
      f_order : assert (!(a_queued_q && b_queued_q) || a_ahead_q < b_ahead_q);
    end
  end

endmodule
