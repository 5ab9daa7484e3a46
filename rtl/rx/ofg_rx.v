// ============================================================================
// ofg_rx.v
// XGMII receive front end and payload stream
// ============================================================================

module ofg_rx (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [ 63:0] xgmii_rxd,
    input  wire [  7:0] xgmii_rxc,
    // the frame stamp keeps the low 48 bits of the time of day
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 63:0] tod_ns,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ 15:0] cfg_udp_port,
    input  wire         cfg_vlan_untagged,
    input  wire         cfg_vlan_tagged,
    input  wire         cfg_vlan_match,
    input  wire [ 11:0] cfg_vlan_id,
    input  wire [  7:0] cfg_group_en,
    input  wire [255:0] cfg_group_addr,
    output wire         rx_msg_valid,
    input  wire         msg_rx_ready,
    output wire [  1:0] rx_msg_kind,
    output wire [ 63:0] rx_msg_data,
    output wire [  3:0] rx_msg_bytes,
    output wire         rx_msg_last,
    output wire [  7:0] rx_msg_frame,
    output wire         rx_msg_ok,
    output wire         rx_busy,
    output wire [  9:0] rx_csr_event
);

  `include "ofg_params.vh"

  localparam [7:0] XG_START = 8'hFB;
  localparam [7:0] XG_TERM = 8'hFD;
  localparam [7:0] XG_ERROR = 8'hFE;
  localparam [7:0] XG_PREAMBLE = 8'h55;
  localparam [7:0] XG_SFD = 8'hD5;
  localparam integer ITEM_W = 2 + 64 + 4 + 1 + OFG_FRAME_W + 1;
  localparam integer WORD_W = 14;
  localparam integer POSITION_W = WORD_W + 3;
  localparam [WORD_W-1:0] WORD_FIRST = 1;
  localparam [WORD_W-1:0] WORD_SECOND = 2;
  localparam [WORD_W-1:0] WORD_LAST = {WORD_W{1'b1}};
  localparam [POSITION_W-1:0] FRAME_MIN = 64;
  localparam [POSITION_W-1:0] FRAME_MAX = 1518;
  localparam [POSITION_W-1:0] FRAME_MAX_TAGGED = 1522;
  localparam [POSITION_W-1:0] FRAME_OVERHEAD = 18;
  localparam [POSITION_W-1:0] TAG_LENGTH = 4;
  localparam [POSITION_W-1:0] LEAD_LOW = 8;
  localparam [POSITION_W-1:0] LEAD_HIGH = 12;
  localparam [13:0] FIFO_ITEMS = OFG_FIFO_WORDS[13:0];

  // ==========================================================================
  // Input register
  // ==========================================================================
  reg [ 63:0] rxd_q;
  reg [  7:0] rxc_q;
  reg [63:16] prev_q;
  reg [ 47:0] tod_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxc_q <= 8'h00;
    end else begin
      rxc_q <= xgmii_rxc;
    end
  end

  always @(posedge clk) begin
    rxd_q  <= xgmii_rxd;
    prev_q <= rxd_q[63:16];
    tod_q  <= tod_ns[47:0];
  end

  // ==========================================================================
  // Control decode
  // ==========================================================================
  reg               busy_q;
  reg               high_q;
  reg  [WORD_W-1:0] word_q;
  reg  [       7:0] half_index_q;
  reg               preamble_ok_q;
  reg               error_q;
  reg  [      47:0] tod_start_q;

  wire [       7:0] lane_term;
  wire [       7:0] lane_stop;
  genvar gl;
  generate
    for (gl = 0; gl < 8; gl = gl + 1) begin : g_lane
      assign lane_term[gl] = rxc_q[gl] & (rxd_q[8*gl+:8] == XG_TERM);
      assign lane_stop[gl] = rxc_q[gl] & (rxd_q[8*gl+:8] != XG_ERROR);
    end
  endgenerate

  // The frame ends at its first control character other than /E/, which is
  // /T/ for a good frame. The error check looks only for /T/, so a frame that
  // ends on another character also counts as an error character.
  wire    [7:0] term_lanes = busy_q ? lane_stop : 8'h00;
  wire    [7:0] term_char_lanes = busy_q ? lane_term : 8'h00;
  wire          term_now = |term_lanes;
  reg     [2:0] term_lane;
  reg     [7:0] before_term;
  integer       l;

  always @* begin
    term_lane   = 3'd0;
    before_term = 8'h00;
    for (l = 7; l >= 0; l = l - 1) begin
      if (term_lanes[l]) term_lane = l[2:0];
    end
    for (l = 0; l < 8; l = l + 1) begin
      before_term[l] = ~|(term_char_lanes & ~(8'hFE << l));
    end
  end

  wire start_low = rxc_q[0] & (rxd_q[7:0] == XG_START);
  wire start_high_lane = rxc_q[4] & (rxd_q[39:32] == XG_START);
  // A /S/ inside a frame ends that frame, at or before its own lane, and
  // starts the next one.
  wire start_now = start_low | start_high_lane;
  wire start_high = ~start_low;

  // preamble, whole in the /S/ word or split over two words
  wire preamble_low = (rxd_q[63:8] == {XG_SFD, {6{XG_PREAMBLE}}}) & (rxc_q[7:1] == 7'd0);
  wire preamble_high = (rxd_q[63:40] == {3{XG_PREAMBLE}}) & (rxc_q[7:5] == 3'd0);
  wire preamble_tail = (rxd_q[31:0] == {XG_SFD, {3{XG_PREAMBLE}}}) & (rxc_q[3:0] == 4'd0);
  wire sfd_word = busy_q & high_q & (word_q == WORD_FIRST);
  wire [WORD_W-1:0] first_word = high_q ? WORD_SECOND : WORD_FIRST;
  wire preamble_now = preamble_ok_q & (~sfd_word | preamble_tail);

  // error characters between the SFD and /T/
  wire [7:0] data_lanes = (sfd_word) ? 8'hF0 : 8'hFF;
  wire error_now = busy_q & |(rxc_q & data_lanes & before_term);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q        <= 1'b0;
      high_q        <= 1'b0;
      word_q        <= {WORD_W{1'b0}};
      half_index_q  <= 8'd0;
      preamble_ok_q <= 1'b0;
      error_q       <= 1'b0;
    end else if (start_now) begin
      busy_q        <= 1'b1;
      high_q        <= start_high;
      word_q        <= WORD_FIRST;
      half_index_q  <= start_high ? 8'd1 : 8'd2;
      preamble_ok_q <= start_high ? preamble_high : preamble_low;
      error_q       <= 1'b0;
    end else if (busy_q) begin
      busy_q        <= ~term_now;
      word_q        <= (word_q == WORD_LAST) ? word_q : word_q + 1'b1;
      half_index_q  <= (half_index_q >= 8'hFD) ? half_index_q : half_index_q + 8'd2;
      preamble_ok_q <= preamble_now;
      error_q       <= error_q | error_now;
    end
  end

  always @(posedge clk) begin
    if (start_now) tod_start_q <= tod_q;
  end

  // ==========================================================================
  // Header check
  // ==========================================================================
  wire        decide;
  wire        admit;
  wire        header_bad;
  wire        filter_bad;
  wire        split_high;
  wire        decided_q;
  wire        tagged_q;
  wire [15:0] ip_length_q;
  wire [15:0] payload_q;
  wire [13:0] items_q;
  reg         room_ok_q;

  ofg_rx_hdr u_hdr (
      .clk              (clk),
      .rst_n            (rst_n),
      .frame_start      (start_now),
      .busy             (busy_q),
      .preamble_ok      (preamble_ok_q),
      .half_index       (half_index_q),
      .word             (rxd_q[47:0]),
      .word_prev        (prev_q[63:32]),
      .term_lanes       (term_lanes[3:0]),
      .room_ok          (room_ok_q),
      .cfg_udp_port     (cfg_udp_port),
      .cfg_vlan_untagged(cfg_vlan_untagged),
      .cfg_vlan_tagged  (cfg_vlan_tagged),
      .cfg_vlan_match   (cfg_vlan_match),
      .cfg_vlan_id      (cfg_vlan_id),
      .cfg_group_en     (cfg_group_en),
      .cfg_group_addr   (cfg_group_addr),
      .decide           (decide),
      .admit            (admit),
      .header_bad       (header_bad),
      .filter_bad       (filter_bad),
      .split_high       (split_high),
      .decided_q        (decided_q),
      .tagged_q         (tagged_q),
      .ip_length_q      (ip_length_q),
      .payload_q        (payload_q),
      .items_q          (items_q)
  );

  // ==========================================================================
  // FCS
  // ==========================================================================
  // The frame-aligned word starts at the destination MAC. With a lane-4 start
  // a /T/ past lane 4 leaves a few bytes for one more word (defer), and a
  // frame that ends in its SFD word has no frame word at all, so it gets one
  // empty beat (sfd_end) to have its FCS checked like any other frame.
  reg         defer_q;
  reg         defer_first_q;
  reg  [ 2:0] defer_lane_q;
  // fcs_valid is observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire        fcs_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        fcs_ok;

  wire [63:0] frame_word = high_q ? {rxd_q[31:0], prev_q[63:32]} : rxd_q;
  wire        defer_now = term_now & high_q & (term_lane > 3'd4);
  wire        sfd_end = sfd_word & term_now & ~defer_now;
  wire        crc_first = (busy_q & (word_q == first_word)) | (defer_q & defer_first_q) | sfd_end;
  wire        crc_valid = (busy_q & (word_q >= first_word)) | defer_q | sfd_end;
  wire        crc_final = defer_q | (term_now & ~defer_now);
  reg  [ 3:0] crc_bytes;

  always @* begin
    if (defer_q) crc_bytes = {1'b0, defer_lane_q} - 4'd4;
    else if (sfd_word) crc_bytes = 4'd0;
    else if (~term_now | defer_now) crc_bytes = 4'd8;
    else if (high_q) crc_bytes = 4'd4 + {1'b0, term_lane};
    else crc_bytes = {1'b0, term_lane};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      defer_q <= 1'b0;
    end else begin
      defer_q <= defer_now;
    end
  end

  always @(posedge clk) begin
    defer_first_q <= word_q == WORD_FIRST;
    defer_lane_q  <= term_lane;
  end

  ofg_rx_crc u_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (crc_valid),
      .in_first (crc_first),
      .in_final (crc_final),
      .in_bytes (crc_bytes),
      .in_data  (frame_word),
      .fcs_valid(fcs_valid),
      .fcs_ok   (fcs_ok)
  );

  // ==========================================================================
  // Frame end pipeline
  // ==========================================================================
  // Stage a holds the /T/ snapshot, stage b the length checks, and stages c
  // and d wait for the FCS result.
  reg                   admitted_q;
  reg                   passed_q;
  reg                   end_a_q;
  reg  [    WORD_W-1:0] end_a_word_q;
  reg  [           2:0] end_a_lane_q;
  reg                   end_a_high_q;
  reg                   end_a_defer_q;
  reg                   end_a_error_q;
  reg                   end_a_preamble_q;
  reg                   end_a_decided_q;
  reg                   end_a_admit_q;
  reg                   end_a_passed_q;
  reg                   end_a_tagged_q;
  reg  [POSITION_W-1:0] end_a_limit_q;

  // passed: header and filter checks met, admitted or not
  wire                  pass = decide & ~header_bad & ~filter_bad;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admitted_q <= 1'b0;
      passed_q   <= 1'b0;
      end_a_q    <= 1'b0;
    end else begin
      end_a_q <= term_now;
      if (term_now) begin
        admitted_q <= 1'b0;
        passed_q   <= 1'b0;
      end else begin
        if (admit) admitted_q <= 1'b1;
        if (pass) passed_q <= 1'b1;
      end
    end
  end

  wire [POSITION_W-1:0] end_limit = {1'b0, ip_length_q} + FRAME_OVERHEAD +
                                    (tagged_q ? TAG_LENGTH : {POSITION_W{1'b0}}) +
                                    (high_q ? LEAD_HIGH : LEAD_LOW);

  always @(posedge clk) begin
    if (term_now) begin
      end_a_word_q     <= word_q;
      end_a_lane_q     <= term_lane;
      end_a_high_q     <= high_q;
      end_a_defer_q    <= defer_now;
      end_a_error_q    <= error_q | error_now;
      end_a_preamble_q <= preamble_now;
      end_a_decided_q  <= decided_q | decide;
      end_a_admit_q    <= admitted_q | admit;
      end_a_passed_q   <= passed_q | pass;
      end_a_tagged_q   <= tagged_q;
      end_a_limit_q    <= end_limit;
    end
  end

  // The end position counts lanes from lane 0 of the /S/ word, and the frame
  // starts at lane 8 or 12 (lead). The word count saturates only past the
  // longest IP total length. The limit takes the lead at /T/, so the
  // truncation check is one compare.
  wire [POSITION_W-1:0] end_position = {end_a_word_q, end_a_lane_q};
  wire [POSITION_W-1:0] frame_length = end_position - (end_a_high_q ? LEAD_HIGH : LEAD_LOW);
  wire runt = frame_length < FRAME_MIN;
  wire oversize = frame_length > (end_a_tagged_q ? FRAME_MAX_TAGGED : FRAME_MAX);
  // The IP total length is known only for a datagram that passed its checks.
  wire short = end_a_passed_q & (end_position < end_a_limit_q);

  // status bits: cut, admit, ok without FCS, header, length, error, preamble
  localparam integer ST_W = 7;
  reg [ST_W-1:0] end_b_q, end_c_q, end_d_q;
  reg end_b_valid_q, end_c_valid_q, end_d_valid_q;
  reg end_b_defer_q, end_c_defer_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_b_valid_q <= 1'b0;
      end_c_valid_q <= 1'b0;
      end_d_valid_q <= 1'b0;
    end else begin
      end_b_valid_q <= end_a_q;
      end_c_valid_q <= end_b_valid_q;
      end_d_valid_q <= end_c_valid_q & end_c_defer_q;
    end
  end

  always @(posedge clk) begin
    end_b_q <= {
      end_a_preamble_q & short,
      end_a_admit_q,
      end_a_preamble_q & ~end_a_error_q & ~runt & ~oversize & ~short,
      ~end_a_preamble_q | ~end_a_decided_q,
      end_a_preamble_q & (runt | oversize),
      end_a_preamble_q & end_a_error_q,
      end_a_preamble_q
    };
    end_b_defer_q <= end_a_defer_q;
    end_c_q <= end_b_q;
    end_c_defer_q <= end_b_defer_q;
    end_d_q <= end_c_q;
  end

  wire            end_fire = (end_c_valid_q & ~end_c_defer_q) | end_d_valid_q;
  wire [ST_W-1:0] end_status = end_d_valid_q ? end_d_q : end_c_q;
  wire            end_item = end_fire & end_status[5];
  wire            end_ok = end_status[4] & fcs_ok;

  // ==========================================================================
  // Payload items
  // ==========================================================================
  reg             datagram_q;
  reg             split_q;
  reg  [    15:0] remain_q;
  reg             remain_small_q;
  reg  [     7:0] tag_q;
  reg  [     7:0] frame_count_q;
  reg             ended_q;
  reg  [     2:0] ended_lane_q;
  reg             ended_empty_q;

  // bytes of the item window that belong to the frame
  wire [     4:0] window_skip = split_q ? 5'd6 : 5'd2;
  reg  [     4:0] avail;

  // A frame can end in the word of its decision, before split_q is loaded.
  wire [     4:0] ended_skip = (decide ? split_high : split_q) ? 5'd6 : 5'd2;

  always @* begin
    if (ended_q) begin
      avail = ({2'b00, ended_lane_q} > window_skip) ? {2'b00, ended_lane_q} - window_skip : 5'd0;
    end else if (term_now) begin
      avail = 5'd8 + {2'b00, term_lane} - window_skip;
    end else begin
      avail = 5'd8;
    end
  end

  wire [ 3:0] avail_item = (avail > 5'd8) ? 4'd8 : avail[3:0];
  wire        data_fire = datagram_q & ~(ended_q & ended_empty_q);
  wire        fits = remain_small_q & (remain_q[3:0] <= avail_item);
  wire        data_last = fits | ended_q | (term_now & (avail <= 5'd8));
  wire [ 3:0] data_bytes = fits ? remain_q[3:0] : avail_item;
  wire [63:0] data_word = split_q ? {rxd_q[47:0], prev_q[63:48]} : {rxd_q[15:0], prev_q[63:16]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      datagram_q    <= 1'b0;
      frame_count_q <= 8'd0;
      ended_q       <= 1'b0;
    end else begin
      ended_q <= term_now;
      if (admit) begin
        datagram_q    <= payload_q != 16'd0;
        frame_count_q <= frame_count_q + 8'd1;
      end else if (datagram_q) begin
        datagram_q <= data_fire & ~data_last;
      end
    end
  end

  always @(posedge clk) begin
    ended_lane_q  <= term_lane;
    ended_empty_q <= {2'b00, term_lane} <= ended_skip;
    // remain_q only has to be exact while more than one item is left
    if (admit) begin
      split_q        <= split_high;
      remain_q       <= payload_q;
      remain_small_q <= payload_q <= 16'd8;
      tag_q          <= frame_count_q;
    end else if (data_fire) begin
      remain_q       <= remain_q - 16'd8;
      remain_small_q <= remain_q <= 16'd16;
    end
  end

  // ==========================================================================
  // Item FIFO
  // ==========================================================================
  reg  [       1:0] item_kind;
  wire [      63:0] item_data;
  reg  [       3:0] item_bytes;
  reg               item_last;
  reg  [       7:0] item_frame;
  reg               item_ok;
  wire              item_valid = admit | data_fire | end_item;
  wire [ITEM_W-1:0] fifo_out;
  wire [       9:0] fifo_used;
  // FIFO state for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       9:0] fifo_ram_used;
  wire              fifo_empty;
  /* verilator lint_on UNUSEDSIGNAL */

  // The word is selected by data_fire alone, because admit settles late and
  // the word runs on through the FIFO bypass into msg. An end item therefore
  // carries the start word, which msg does not read.
  assign item_data = data_fire ? data_word : {payload_q, tod_start_q};

  always @* begin
    item_kind  = OFG_RXK_END;
    item_bytes = 4'd0;
    item_last  = 1'b0;
    item_frame = tag_q;
    item_ok    = 1'b0;
    if (admit) begin
      item_kind  = OFG_RXK_START;
      item_frame = frame_count_q;
    end else if (data_fire) begin
      item_kind  = OFG_RXK_DATA;
      item_bytes = data_bytes;
      item_last  = data_last;
    end else begin
      item_ok = end_ok;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_ok_q <= 1'b0;
    end else begin
      room_ok_q <= ({4'd0, fifo_used} + items_q) <= FIFO_ITEMS;
    end
  end

  ofg_rx_fifo #(
      .ITEM_W(ITEM_W),
      .DEPTH (OFG_FIFO_WORDS),
      .ADDR_W(OFG_FIFO_ADDR_W)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (item_valid),
      .in_item  ({item_kind, item_data, item_bytes, item_last, item_frame, item_ok}),
      .out_valid(rx_msg_valid),
      .out_ready(msg_rx_ready),
      .out_item (fifo_out),
      .used     (fifo_used),
      .ram_used (fifo_ram_used),
      .empty    (fifo_empty)
  );

  assign {rx_msg_kind, rx_msg_data, rx_msg_bytes, rx_msg_last, rx_msg_frame, rx_msg_ok} = fifo_out;

  // ==========================================================================
  // Status
  // ==========================================================================
  reg [OFG_RX_EV_W-1:0] event_q;
  reg [OFG_RX_EV_W-1:0] event_d;

  always @* begin
    event_d                     = {OFG_RX_EV_W{1'b0}};
    event_d[OFG_RX_EV_FRAME]    = end_fire;
    event_d[OFG_RX_EV_BAD_FCS]  = end_fire & end_status[0] & ~fcs_ok;
    event_d[OFG_RX_EV_ERROR]    = end_fire & end_status[1];
    event_d[OFG_RX_EV_LENGTH]   = end_fire & end_status[2];
    event_d[OFG_RX_EV_HEADER]   = (end_fire & end_status[3]) | (decide & header_bad);
    event_d[OFG_RX_EV_FILTER]   = decide & ~header_bad & filter_bad;
    event_d[OFG_RX_EV_ADMIT]    = decide & ~header_bad & ~filter_bad & ~room_ok_q;
    event_d[OFG_RX_EV_DATAGRAM] = admit;
    event_d[OFG_RX_EV_GOOD]     = end_fire & end_ok;
    event_d[OFG_RX_EV_CUT]      = end_fire & end_status[6];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= {OFG_RX_EV_W{1'b0}};
    end else begin
      event_q <= event_d;
    end
  end

  assign rx_csr_event = event_q;
  assign rx_busy      = busy_q | start_now;

endmodule
