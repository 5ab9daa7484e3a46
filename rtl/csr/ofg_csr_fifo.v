// ============================================================================
// ofg_csr_fifo.v
// Small flop FIFO for command and status queues
// ============================================================================

module ofg_csr_fifo #(
    parameter integer WIDTH  = 32,
    parameter integer ADDR_W = 4
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             push,
    input  wire [WIDTH-1:0] push_data,
    input  wire             pop,
    output wire [WIDTH-1:0] head,
    output wire             empty,
    output wire             full,
    output wire [ ADDR_W:0] count
);

  localparam integer DEPTH = 1 << ADDR_W;

  reg [WIDTH-1:0] mem_q[0:DEPTH-1];
  reg [ADDR_W:0] wr_ptr_q;
  reg [ADDR_W:0] rd_ptr_q;

  // words are read only while counted
  always @(posedge clk) begin
    if (push) begin
      mem_q[wr_ptr_q[ADDR_W-1:0]] <= push_data;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {(ADDR_W + 1) {1'b0}};
      rd_ptr_q <= {(ADDR_W + 1) {1'b0}};
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
    end
  end

  assign count = wr_ptr_q - rd_ptr_q;
  assign empty = (wr_ptr_q == rd_ptr_q);
  assign full  = (count == DEPTH[ADDR_W:0]);
  assign head  = mem_q[rd_ptr_q[ADDR_W-1:0]];

endmodule
