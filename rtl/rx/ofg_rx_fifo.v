// ============================================================================
// ofg_rx_fifo.v
// Payload FIFO with bypass and two-entry output stage
// ============================================================================

module ofg_rx_fifo (
    clk,
    rst_n,
    in_valid,
    in_item,
    out_valid,
    out_ready,
    out_item,
    used,
    ram_used,
    empty
);

  `include "ofg_params.vh"

  parameter integer ITEM_W = 80;
  parameter integer DEPTH = OFG_FIFO_WORDS;
  parameter integer ADDR_W = OFG_FIFO_ADDR_W;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [ITEM_W-1:0] in_item;
  output wire out_valid;
  input wire out_ready;
  output wire [ITEM_W-1:0] out_item;
  output wire [9:0] used;
  output wire [9:0] ram_used;
  output wire empty;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  // Items leave from head_q. Behind it come next_q, the RAM word in flight
  // (read_pend_q) and the RAM. An item is written to the registers instead of
  // the RAM whenever nothing is queued in the RAM, so a short queue costs no
  // RAM round trip.
  reg               head_valid_q;
  reg               next_valid_q;
  reg  [ITEM_W-1:0] head_q;
  reg  [ITEM_W-1:0] next_q;
  reg               read_pend_q;
  reg  [       9:0] ram_count_q;
  reg  [ADDR_W-1:0] write_addr_q;
  reg  [ADDR_W-1:0] read_addr_q;
  wire [ITEM_W-1:0] read_data;

  // --------------------------------------------------------------------------
  // Output and bypass
  // --------------------------------------------------------------------------
  wire              ram_empty = (ram_count_q == 10'd0);
  assign empty     = ~head_valid_q & ~read_pend_q & ram_empty;
  assign out_valid = head_valid_q | (empty & in_valid);
  assign out_item  = head_valid_q ? head_q : in_item;

  wire              pass = empty & in_valid & out_ready;
  wire              pop = head_valid_q & out_ready;
  wire              keep = in_valid & ~pass;

  // --------------------------------------------------------------------------
  // Placement
  // --------------------------------------------------------------------------
  wire [       1:0] regs_held = {1'b0, head_valid_q} + {1'b0, next_valid_q};
  wire [       1:0] regs_left = regs_held - {1'b0, pop};
  wire [       2:0] regs_fill = {1'b0, regs_left} + {2'b00, read_pend_q};

  wire              to_regs = keep & ram_empty & (regs_fill < 3'd2);
  wire              to_ram = keep & ~to_regs;
  wire              read_issue = ~ram_empty & (regs_fill < 3'd2);
  (* keep *)wire [       9:0] ram_count_up = ram_count_q + 10'd1;
  (* keep *)wire [       9:0] ram_count_down = ram_count_q - 10'd1;

  // --------------------------------------------------------------------------
  // Output stage
  // --------------------------------------------------------------------------
  // Order after the pop: the surviving register, the RAM word, the new item.
  wire              keep_valid = pop ? next_valid_q : head_valid_q;
  wire [ITEM_W-1:0] keep_item = pop ? next_q : head_q;
  wire              keep_second = ~pop & next_valid_q;

  reg               head_valid_d;
  reg               next_valid_d;
  reg  [ITEM_W-1:0] head_d;
  reg  [ITEM_W-1:0] next_d;

  always @* begin
    head_valid_d = keep_valid | read_pend_q | to_regs;
    head_d       = keep_valid ? keep_item : (read_pend_q ? read_data : in_item);
    if (keep_valid) begin
      next_valid_d = keep_second | read_pend_q | to_regs;
      next_d       = keep_second ? next_q : (read_pend_q ? read_data : in_item);
    end else begin
      next_valid_d = read_pend_q & to_regs;
      next_d       = in_item;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      next_valid_q <= 1'b0;
      read_pend_q  <= 1'b0;
      ram_count_q  <= 10'd0;
      write_addr_q <= {ADDR_W{1'b0}};
      read_addr_q  <= {ADDR_W{1'b0}};
    end else begin
      head_valid_q <= head_valid_d;
      next_valid_q <= next_valid_d;
      read_pend_q  <= read_issue;
      if (to_ram & ~read_issue) ram_count_q <= ram_count_up;
      else if (~to_ram & read_issue) ram_count_q <= ram_count_down;
      if (to_ram) begin
        write_addr_q <= write_addr_q + 1'b1;
      end
      if (read_issue) begin
        read_addr_q <= read_addr_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    head_q <= head_d;
    next_q <= next_d;
  end

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------
  ofg_ram_1r1w #(
      .WIDTH (ITEM_W),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .rd_en  (read_issue),
      .rd_addr(read_addr_q),
      .rd_data(read_data),
      .wr_en  (to_ram),
      .wr_addr(write_addr_q),
      .wr_data(in_item)
  );

  assign used = {8'd0, regs_held} + {9'd0, read_pend_q} + ram_count_q;
  assign ram_used = ram_count_q;

endmodule
