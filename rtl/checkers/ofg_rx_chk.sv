// ============================================================================
// ofg_rx_chk.sv
// Assertions on the receive payload stream and FIFO
// ============================================================================

module ofg_rx_chk #(
    parameter integer FIFO_WORDS = 512
) (
    input logic        clk,
    input logic        rst_n,
    input logic        rx_msg_valid,
    input logic        msg_rx_ready,
    input logic [ 1:0] rx_msg_kind,
    input logic [63:0] rx_msg_data,
    input logic [ 3:0] rx_msg_bytes,
    input logic        rx_msg_last,
    input logic [ 7:0] rx_msg_frame,
    input logic        rx_msg_ok,
    input logic        item_valid,
    input logic [ 1:0] item_kind,
    input logic [63:0] item_data,
    input logic [ 3:0] item_bytes,
    input logic        item_last,
    input logic [ 7:0] item_frame,
    input logic        item_ok,
    input logic        admit,
    input logic        data_fire,
    input logic        end_item,
    input logic [ 9:0] fifo_used,
    input logic [ 9:0] fifo_ram_used,
    input logic        fifo_empty,
    input logic        fcs_valid,
    input logic        end_fire,
    input logic        end_a_preamble_q,
    input logic [ 9:0] event_d,
    input logic [63:0] rxd_q,
    input logic [ 7:0] lane_term,
    input logic        term_now,
    input logic [ 2:0] term_lane,
    input logic        decide
);

  // Assertions sample rst_n for disable iff, which Verilator reports against
  // the asynchronous reset of the design.
  /* verilator lint_off SYNCASYNCNET */

  localparam logic [1:0] KIND_DATA = 2'd0;
  localparam logic [1:0] KIND_START = 2'd1;
  localparam logic [1:0] KIND_END = 2'd2;
  localparam integer EV_FRAME = 0;
  localparam integer EV_BAD_FCS = 1;
  localparam integer EV_ERROR = 2;
  localparam integer EV_LENGTH = 3;
  localparam integer EV_GOOD = 8;
  localparam integer EV_CUT = 9;
  localparam logic [7:0] XG_START = 8'hFB;

  // --------------------------------------------------------------------------
  // First reset
  // --------------------------------------------------------------------------
  // Assertions wait for the first reset, because the simulator may start
  // with random register contents and with rst_n high until the first
  // edge. A reset held low from time zero has no falling edge, so a clock
  // edge in reset also counts.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(negedge rst_n or posedge clk) if (!rst_n) reset_seen <= 1'b1;

  wire off = !rst_n || !reset_seen;

  // --------------------------------------------------------------------------
  // Stream bracketing state
  // --------------------------------------------------------------------------
  logic       in_datagram_q;
  logic       after_last_q;
  logic [7:0] start_frame_q;
  wire        take = rx_msg_valid & msg_rx_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_datagram_q <= 1'b0;
      after_last_q  <= 1'b0;
    end else if (take) begin
      case (rx_msg_kind)
        KIND_START: begin
          in_datagram_q <= 1'b1;
          after_last_q  <= 1'b0;
          start_frame_q <= rx_msg_frame;
        end
        KIND_END: in_datagram_q <= 1'b0;
        default:  after_last_q <= rx_msg_last;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Handshake
  // --------------------------------------------------------------------------
  // Outputs in reset are checked from the second clock edge in reset. A
  // reset held low from time zero has no falling edge, so in simulation the
  // flops take it only at the first edge.
  logic reset_held;

  initial reset_held = 1'b0;

  always @(posedge clk) reset_held <= !rst_n;

  a_no_valid_in_reset :
  assert property (@(posedge clk) reset_held && !rst_n |-> !rx_msg_valid);

  a_hold :
  assert property (@(posedge clk) disable iff (off)
      rx_msg_valid & !msg_rx_ready |=> rx_msg_valid & $stable(
      rx_msg_kind
  ) & $stable(
      rx_msg_data
  ) & $stable(
      rx_msg_bytes
  ) & $stable(
      rx_msg_last
  ) & $stable(
      rx_msg_frame
  ) & $stable(
      rx_msg_ok
  ));

  a_kind_legal :
  assert property (@(posedge clk) disable iff (off) rx_msg_valid |-> rx_msg_kind != 2'd3);

  // --------------------------------------------------------------------------
  // Bracketing
  // --------------------------------------------------------------------------
  a_start_outside :
  assert property (@(posedge clk) disable iff (off)
      take & (rx_msg_kind == KIND_START) |-> !in_datagram_q);

  a_data_inside :
  assert property (@(posedge clk) disable iff (off)
      take & (rx_msg_kind == KIND_DATA) |-> in_datagram_q & !after_last_q);

  a_data_bytes :
  assert property (@(posedge clk) disable iff (off)
      take & (rx_msg_kind == KIND_DATA) |-> (rx_msg_bytes != 4'd0) & (rx_msg_bytes <= 4'd8) &
      (rx_msg_last | (rx_msg_bytes == 4'd8)));

  a_end_inside :
  assert property (@(posedge clk) disable iff (off)
      take & (rx_msg_kind == KIND_END) |-> in_datagram_q);

  a_frame_tag :
  assert property (@(posedge clk) disable iff (off)
      take & (rx_msg_kind != KIND_START) |-> rx_msg_frame == start_frame_q);

  // --------------------------------------------------------------------------
  // FIFO
  // --------------------------------------------------------------------------
  // The RAM holds FIFO_WORDS items and the output stage two more. An item
  // that passes the bypass in the cycle it arrives is never held.
  localparam logic [9:0] FIFO_RAM = 10'(FIFO_WORDS);
  localparam logic [9:0] FIFO_CAPACITY = 10'(FIFO_WORDS + 2);

  logic [9:0] fifo_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fifo_held_q <= 10'd0;
    else fifo_held_q <= fifo_held_q + 10'(item_valid) - 10'(take);
  end

  a_one_item :
  assert property (@(posedge clk) disable iff (off) $onehot0({admit, data_fire, end_item}));

  a_fifo_room :
  assert property (@(posedge clk) disable iff (off)
      item_valid |-> fifo_held_q < FIFO_CAPACITY || take);

  a_ram_bound :
  assert property (@(posedge clk) disable iff (off) fifo_ram_used <= FIFO_RAM);

  a_used_bound :
  assert property (@(posedge clk) disable iff (off) fifo_used <= FIFO_CAPACITY);

  a_used_exact :
  assert property (@(posedge clk) disable iff (off) fifo_used == fifo_held_q);

  a_empty_exact :
  assert property (@(posedge clk) disable iff (off) fifo_empty == (fifo_held_q == 10'd0));

  a_head_ready :
  assert property (@(posedge clk) disable iff (off) fifo_held_q != 10'd0 |-> rx_msg_valid);

  a_bypass_input :
  assert property (@(posedge clk) disable iff (off)
      fifo_held_q == 10'd0 |-> rx_msg_valid == item_valid);

  a_bypass_empty :
  assert property (@(posedge clk) disable iff (off)
      rx_msg_valid & !fifo_empty |-> fifo_used != 10'd0);

  // --------------------------------------------------------------------------
  // Order through the FIFO and its bypass
  // --------------------------------------------------------------------------
  // Items must leave exactly in the order they were produced.
  logic [79:0] order_queue[$];
  wire [79:0] item_in = {item_kind, item_data, item_bytes, item_last, item_frame, item_ok};
  wire [79:0] item_out = {
    rx_msg_kind, rx_msg_data, rx_msg_bytes, rx_msg_last, rx_msg_frame, rx_msg_ok
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_queue.delete();
    end else if (reset_seen) begin
      if (item_valid) order_queue.push_back(item_in);
      if (take) begin
        a_order : assert (order_queue.size() != 0 && order_queue[0] == item_out);
        if (order_queue.size() != 0) void'(order_queue.pop_front());
      end
    end
  end

  // --------------------------------------------------------------------------
  // Frame end
  // --------------------------------------------------------------------------
  a_fcs_aligned :
  assert property (@(posedge clk) disable iff (off) end_fire & end_a_preamble_q |-> fcs_valid);

  // --------------------------------------------------------------------------
  // Frame events
  // --------------------------------------------------------------------------
  a_good_counted :
  assert property (@(posedge clk) disable iff (off)
      event_d[EV_GOOD] | event_d[EV_CUT] |-> event_d[EV_FRAME]);

  a_good_not_bad :
  assert property (@(posedge clk) disable iff (off)
      event_d[EV_GOOD] |-> !event_d[EV_BAD_FCS] & !event_d[EV_ERROR] & !event_d[EV_LENGTH]
                           & !event_d[EV_CUT]);

  a_good_item :
  assert property (@(posedge clk) disable iff (off) end_item |-> item_ok == event_d[EV_GOOD]);

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  wire [7:0] end_char = rxd_q[8*term_lane+:8];
  wire end_by_start = term_now && end_char == XG_START && term_lane[1:0] == 2'd0;
  wire ipv4_bad = u_hdr.fixed_bad_q || u_hdr.length_bad_q || !u_hdr.sum_good;

  c_rx_end_other_control :
  cover property (@(posedge clk) disable iff (off)
      term_now && !lane_term[term_lane] && !end_by_start);

  c_rx_start_inside_frame :
  cover property (@(posedge clk) disable iff (off) end_by_start);

  c_rx_vlan_and_ipv4_bad :
  cover property (@(posedge clk) disable iff (off) decide && u_hdr.vlan_bad_q && ipv4_bad);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind ofg_rx ofg_rx_chk #(.FIFO_WORDS(OFG_FIFO_WORDS)) u_chk (.*);
