// ============================================================================
// ofg_rx_chk.sv
// Assertions on the receive payload stream and FIFO
// ============================================================================

module ofg_rx_chk #(
    parameter integer FIFO_WORDS = 512
) (
    input logic         clk,
    input logic         rst_n,
    input logic         rx_msg_valid,
    input logic         msg_rx_ready,
    input logic [  1:0] rx_msg_kind,
    input logic [ 63:0] rx_msg_data,
    input logic [  3:0] rx_msg_bytes,
    input logic         rx_msg_last,
    input logic [  7:0] rx_msg_frame,
    input logic         rx_msg_ok,
    input logic         item_valid,
    input logic [  1:0] item_kind,
    input logic [ 63:0] item_data,
    input logic [  3:0] item_bytes,
    input logic         item_last,
    input logic [  7:0] item_frame,
    input logic         item_ok,
    input logic         admit,
    input logic         data_fire,
    input logic         end_item,
    input logic [  9:0] fifo_used,
    input logic [  9:0] fifo_ram_used,
    input logic         fifo_empty,
    input logic         fcs_valid,
    input logic         end_fire,
    input logic         end_a_preamble_q,
    input logic [  9:0] event_d,
    input logic [ 63:0] rxd_q,
    input logic [  7:0] lane_term,
    input logic         term_now,
    input logic [  2:0] term_lane,
    input logic         decide,
    input logic [  7:0] rxc_q,
    input logic [63:16] prev_q,
    input logic         busy_q,
    input logic         start_now,
    input logic [  7:0] term_lanes,
    input logic [  7:0] term_first,
    input logic [  7:0] half_index_q,
    input logic [ 15:0] cfg_udp_port,
    input logic         filter_bad,
    input logic         room_ok_q,
    input logic         end_c_valid_q,
    input logic         end_c_defer_q,
    input logic [  6:0] end_c_q,
    input logic [  6:0] end_status,
    input logic [ 15:0] payload_q,
    input logic         split_q,
    input logic [ 15:0] remain_q,
    input logic         remain_small_q,
    input logic         ended_q,
    input logic [  4:0] ended_skip,
    input logic         data_last,
    input logic [  3:0] data_bytes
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
  localparam logic [7:0] XG_TERM = 8'hFD;
  localparam logic [7:0] XG_ERROR = 8'hFE;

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
  // Terms formed one cycle ahead
  // --------------------------------------------------------------------------
  // Each registered term must equal its form from the state of its own cycle.
  // Data flops without reset match only after their first clock edge.
  logic edge_seen;

  initial edge_seen = 1'b0;

  always @(posedge clk) edge_seen <= 1'b1;

  wire ahead_off = off || !edge_seen;

  // lane decode
  logic [7:0] stop_ref;
  logic [7:0] term_ref;

  always_comb begin
    for (int lane = 0; lane < 8; lane++) begin
      stop_ref[lane] = rxc_q[lane] && rxd_q[8*lane+:8] != XG_ERROR;
      term_ref[lane] = rxc_q[lane] && rxd_q[8*lane+:8] == XG_TERM;
    end
  end

  a_lanes_ahead :
  assert property (@(posedge clk) disable iff (ahead_off)
      term_lanes == (busy_q ? stop_ref : 8'h00) && term_first == (term_lanes & -term_lanes) &&
      lane_term == term_ref && start_now == (rxc_q[0] && rxd_q[7:0] == XG_START ||
      rxc_q[4] && rxd_q[39:32] == XG_START));

  // decision word and UDP compares
  logic        target_ok_q;
  logic [ 7:0] target_high_q;
  logic [15:0] udp_length_q;
  logic [15:0] udp_port_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) target_ok_q <= 1'b0;
    else target_ok_q <= u_hdr.target_ok;
  end

  always_ff @(posedge clk) begin
    target_high_q <= u_hdr.target_high;
    udp_length_q  <= u_hdr.udp_length[15:0];
    udp_port_q    <= cfg_udp_port;
  end

  wire [31:0] udp_ref = {udp_length_q[7:0], udp_length_q[15:8], udp_port_q[7:0], udp_port_q[15:8]};

  a_decision_ahead :
  assert property (@(posedge clk) disable iff (ahead_off)
      u_hdr.at_hi_q == (target_ok_q && half_index_q == target_high_q) &&
      u_hdr.at_lo_q == (target_ok_q && half_index_q == target_high_q + 8'd1));

  a_udp_ahead :
  assert property (@(posedge clk) disable iff (ahead_off)
      u_hdr.length_hi_ok_q == (rxd_q[31:16] == udp_ref[31:16]) &&
      u_hdr.port_hi_ok_q == (rxd_q[15:0] == udp_ref[15:0]) &&
      u_hdr.length_lo_ok_q == (prev_q[63:48] == udp_ref[31:16]) &&
      u_hdr.port_lo_ok_q == (prev_q[47:32] == udp_ref[15:0]));

  // header checksum
  function automatic logic sum_ref(logic [15:0] sum, logic [15:0] carry);
    return (sum ^ carry) == 16'hFFFF || (sum | carry) == 16'h0000 || (sum & carry) == 16'hFFFF;
  endfunction

  wire sum_u_ref = sum_ref(u_hdr.sum_u_q, u_hdr.carry_u_q);
  wire sum_t_ref = sum_ref(u_hdr.sum_t_q, u_hdr.carry_t_q);

  a_sum_ahead :
  assert property (@(posedge clk) disable iff (ahead_off)
      u_hdr.sum_good == (u_hdr.tagged_q ? sum_t_ref : sum_u_ref));

  // admission
  a_admit_ahead :
  assert property (@(posedge clk) disable iff (ahead_off)
      admit == (decide && !u_hdr.header_any && !filter_bad && room_ok_q));

  // frame end stage d
  logic       end_d_valid_q;
  logic [6:0] end_d_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) end_d_valid_q <= 1'b0;
    else end_d_valid_q <= end_c_valid_q && end_c_defer_q;
  end

  always_ff @(posedge clk) end_d_q <= end_c_q;

  a_end_ahead :
  assert property (@(posedge clk) disable iff (ahead_off)
      end_fire == (end_c_valid_q && !end_c_defer_q || end_d_valid_q) &&
      (!end_fire || end_status == (end_d_valid_q ? end_d_q : end_c_q)));

  // data items
  logic       datagram_q;
  logic       ended_empty_q;
  logic [2:0] ended_lane_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) datagram_q <= 1'b0;
    else if (admit) datagram_q <= payload_q != 16'd0;
    else if (datagram_q) datagram_q <= data_fire && !data_last;
  end

  always_ff @(posedge clk) begin
    ended_empty_q <= {2'b00, term_lane} <= ended_skip;
    ended_lane_q  <= term_lane;
  end

  logic [4:0] avail_ref;
  logic [3:0] item_ref;
  logic       fits_ref;
  wire  [4:0] skip_ref = split_q ? 5'd6 : 5'd2;

  always_comb begin
    if (ended_q)
      avail_ref = {2'b00, ended_lane_q} > skip_ref ? {2'b00, ended_lane_q} - skip_ref : 5'd0;
    else if (term_now) avail_ref = 5'd8 + {2'b00, term_lane} - skip_ref;
    else avail_ref = 5'd8;
    item_ref = avail_ref > 5'd8 ? 4'd8 : avail_ref[3:0];
    fits_ref = remain_small_q && remain_q[3:0] <= item_ref;
  end

  a_data_ahead :
  assert property (@(posedge clk) disable iff (ahead_off)
      data_fire == (datagram_q && !(ended_q && ended_empty_q)));

  a_bytes_ahead :
  assert property (@(posedge clk) disable iff (ahead_off)
      data_fire |-> data_bytes == (fits_ref ? remain_q[3:0] : item_ref) &&
      data_last == (fits_ref || ended_q || term_now && avail_ref <= 5'd8));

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
