// ============================================================================
// ofg_log_fifo_fv.sv
// Formal harness of the log record FIFO
// ============================================================================

module ofg_log_fifo_fv (
    input wire       clk,
    input wire       rst_n,
    input wire       flush,
    input wire       push,
    input wire [1:0] push_data,
    input wire       pop
);

  localparam integer DEPTH = 4;
  localparam integer ADDR_W = 2;

  // Records are unmarked (0) except two marked ones, A (1) and then B (2),
  // whose place in the queue the harness follows.
  localparam [1:0] MARK_A = 2'd1;
  localparam [1:0] MARK_B = 2'd2;

  wire [1:0] head;
  wire head_valid;
  wire [ADDR_W:0] count;
  wire full;

  ofg_log_fifo #(
      .WIDTH (2),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .push      (push),
      .push_data (push_data),
      .pop       (pop),
      .head      (head),
      .head_valid(head_valid),
      .count     (count),
      .full      (full)
  );

  // ==========================================================================
  // Queue shadow
  // ==========================================================================
  reg [ADDR_W:0] stored_q;
  reg a_sent_q;
  reg b_sent_q;
  reg a_queued_q;
  reg b_queued_q;
  reg [ADDR_W:0] a_ahead_q;
  reg [ADDR_W:0] b_ahead_q;
  reg [1:0] waiting_q;

  wire [ADDR_W:0] stored_next = stored_q + push - pop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_q   <= {(ADDR_W + 1) {1'b0}};
      a_sent_q   <= 1'b0;
      b_sent_q   <= 1'b0;
      a_queued_q <= 1'b0;
      b_queued_q <= 1'b0;
      a_ahead_q  <= {(ADDR_W + 1) {1'b0}};
      b_ahead_q  <= {(ADDR_W + 1) {1'b0}};
      waiting_q  <= 2'd0;
    end else if (flush) begin
      stored_q   <= {(ADDR_W + 1) {1'b0}};
      a_sent_q   <= 1'b0;
      b_sent_q   <= 1'b0;
      a_queued_q <= 1'b0;
      b_queued_q <= 1'b0;
      waiting_q  <= 2'd0;
    end else begin
      stored_q <= stored_next;
      if (pop && a_queued_q) begin
        if (a_ahead_q == 0) a_queued_q <= 1'b0;
        else a_ahead_q <= a_ahead_q - 1'b1;
      end
      if (pop && b_queued_q) begin
        if (b_ahead_q == 0) b_queued_q <= 1'b0;
        else b_ahead_q <= b_ahead_q - 1'b1;
      end
      if (push && push_data == MARK_A) begin
        a_sent_q   <= 1'b1;
        a_queued_q <= 1'b1;
        a_ahead_q  <= stored_q - pop;
      end
      if (push && push_data == MARK_B) begin
        b_sent_q   <= 1'b1;
        b_queued_q <= 1'b1;
        b_ahead_q  <= stored_q - pop;
      end
      waiting_q <= (stored_q != 0 && !head_valid) ? waiting_q + 2'd1 : 2'd0;
    end
  end

  // ==========================================================================
  // Environment and properties
  // ==========================================================================
  reg init_q = 1'b1;

  always @(posedge clk) init_q <= 1'b0;

  always @(*) begin
    assume (rst_n == !init_q);
    if (push) begin
      assume (!full);
      assume (push_data != 2'd3);
      assume (push_data != MARK_A || !a_sent_q);
      assume (push_data != MARK_B || (a_sent_q && !b_sent_q));
    end
    if (pop) assume (head_valid);
    if (!init_q) begin
      f_count : assert (count == stored_q);
      f_bound : assert (stored_q <= DEPTH);
      f_head_stored : assert (!head_valid || stored_q != 0);
      f_head_soon : assert (waiting_q != 2'd3);
      f_a_in_place : assert (!head_valid || (head == MARK_A) == (a_queued_q && a_ahead_q == 0));
      f_b_in_place : assert (!head_valid || (head == MARK_B) == (b_queued_q && b_ahead_q == 0));
      f_a_inside : assert (!a_queued_q || a_ahead_q < stored_q);
      f_b_inside : assert (!b_queued_q || b_ahead_q < stored_q);
      f_order : assert (!(a_queued_q && b_queued_q) || a_ahead_q < b_ahead_q);
    end
  end

endmodule
