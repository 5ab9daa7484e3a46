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
  // The lanes are decoded ahead of the register, where the XGMII inputs
  // leave most of the cycle, because the frame end selects the byte count of
  // the items that leave through the FIFO bypass.
  reg  [ 63:0] rxd_q;
  reg  [  7:0] rxc_q;
  reg  [63:16] prev_q;
  reg  [ 47:0] tod_q;
  reg  [  7:0] lane_term_q;
  reg          start_low_q;
  reg          start_high_q;

  wire [  7:0] in_term;
  wire [  7:0] in_stop;
  wire [  7:0] in_first;
  genvar gl;
  generate
    for (gl = 0; gl < 8; gl = gl + 1) begin : g_lane
      assign in_term[gl] = xgmii_rxc[gl] & (xgmii_rxd[8*gl+:8] == XG_TERM);
      assign in_stop[gl] = xgmii_rxc[gl] & (xgmii_rxd[8*gl+:8] != XG_ERROR);
    end
  endgenerate
  assign in_first = in_stop & ~(in_stop - 8'd1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxc_q        <= 8'h00;
      lane_term_q  <= 8'h00;
      start_low_q  <= 1'b0;
      start_high_q <= 1'b0;
    end else begin
      rxc_q        <= xgmii_rxc;
      lane_term_q  <= in_term;
      start_low_q  <= xgmii_rxc[0] & (xgmii_rxd[7:0] == XG_START);
      start_high_q <= xgmii_rxc[4] & (xgmii_rxd[39:32] == XG_START);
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
  reg                  busy_q;
  reg                  high_q;
  reg     [WORD_W-1:0] word_q;
  reg     [       7:0] half_index_q;
  reg                  preamble_ok_q;
  reg                  error_q;
  reg     [      47:0] tod_start_q;

  reg     [       7:0] term_lanes_q;
  reg     [       7:0] term_first_q;
  wire    [       7:0] lane_term = lane_term_q;

  // The frame ends at its first control character other than /E/, which is
  // /T/ for a good frame. The error check looks only for /T/, so a frame that
  // ends on another character also counts as an error character.
  wire    [       7:0] term_lanes = term_lanes_q;
  wire    [       7:0] term_char_lanes = busy_q ? lane_term : 8'h00;
  wire    [       7:0] term_first = term_first_q;
  wire                 term_now = |term_lanes;
  reg     [       2:0] term_lane;
  reg     [       7:0] before_term;
  integer              l;

  always @* begin
    term_lane   = 3'd0;
    before_term = 8'h00;
    for (l = 0; l < 8; l = l + 1) begin
      if (term_first[l]) term_lane = term_lane | l[2:0];
    end
    for (l = 0; l < 8; l = l + 1) begin
      before_term[l] = ~|(term_char_lanes & ~(8'hFE << l));
    end
  end

  wire start_low = start_low_q;
  wire start_high_lane = start_high_q;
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

  // next frame state
  wire busy_d = start_now | (busy_q & ~term_now);
  reg preamble_ok_d;
  reg [7:0] half_index_d;

  always @* begin
    preamble_ok_d = preamble_ok_q;
    half_index_d  = half_index_q;
    if (start_now) begin
      preamble_ok_d = start_high ? preamble_high : preamble_low;
      half_index_d  = start_high ? 8'd1 : 8'd2;
    end else if (busy_q) begin
      preamble_ok_d = preamble_now;
      if (half_index_q < 8'hFD) half_index_d = half_index_q + 8'd2;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q        <= 1'b0;
      high_q        <= 1'b0;
      word_q        <= {WORD_W{1'b0}};
      half_index_q  <= 8'd0;
      preamble_ok_q <= 1'b0;
      error_q       <= 1'b0;
      term_lanes_q  <= 8'h00;
      term_first_q  <= 8'h00;
    end else begin
      busy_q        <= busy_d;
      half_index_q  <= half_index_d;
      preamble_ok_q <= preamble_ok_d;
      term_lanes_q  <= busy_d ? in_stop : 8'h00;
      term_first_q  <= busy_d ? in_first : 8'h00;
      if (start_now) begin
        high_q  <= start_high;
        word_q  <= WORD_FIRST;
        error_q <= 1'b0;
      end else if (busy_q) begin
        word_q  <= (word_q == WORD_LAST) ? word_q : word_q + 1'b1;
        error_q <= error_q | error_now;
      end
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
  wire        room_ok_next;

  ofg_rx_hdr u_hdr (
      .clk              (clk),
      .rst_n            (rst_n),
      .frame_start      (start_now),
      .busy             (busy_q),
      .busy_next        (busy_d),
      .preamble_ok      (preamble_ok_q),
      .preamble_ok_next (preamble_ok_d),
      .half_index       (half_index_q),
      .half_index_next  (half_index_d),
      .word_next        (xgmii_rxd[31:0]),
      .word             (rxd_q),
      .word_prev        (prev_q[63:48]),
      .term_lanes       (term_lanes[3:0]),
      .stop_lanes_next  (in_stop[3:0]),
      .room_ok_next     (room_ok_next),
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
  reg [ST_W-1:0] end_b_q, end_c_q, end_status_q;
  reg end_b_valid_q, end_c_valid_q, end_fire_q;
  reg end_b_defer_q, end_c_defer_q;

  // A deferred frame leaves from stage d and any other from stage c. The
  // choice is registered from stages b and c, because the end item runs on
  // through the FIFO bypass.
  wire end_late = end_c_valid_q & end_c_defer_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_b_valid_q <= 1'b0;
      end_c_valid_q <= 1'b0;
      end_fire_q    <= 1'b0;
    end else begin
      end_b_valid_q <= end_a_q;
      end_c_valid_q <= end_b_valid_q;
      end_fire_q    <= (end_b_valid_q & ~end_b_defer_q) | end_late;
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
    end_status_q <= end_late ? end_c_q : end_b_q;
  end

  wire            end_fire = end_fire_q;
  wire [ST_W-1:0] end_status = end_status_q;
  wire            end_item = end_fire & end_status[5];
  wire            end_ok = end_status[4] & fcs_ok;

  // ==========================================================================
  // Payload items
  // ==========================================================================
  reg             data_fire_q;
  reg             split_q;
  reg  [    15:0] remain_q;
  reg             remain_small_q;
  reg  [     7:0] tag_q;
  reg  [     7:0] frame_count_q;
  reg             ended_q;
  wire            data_fire = data_fire_q;

  // A frame can end in the word of its decision, before split_q is loaded.
  wire [     4:0] ended_skip = (decide ? split_high : split_q) ? 5'd6 : 5'd2;

  // next item window
  reg             split_next;
  reg  [    15:0] remain_next;
  reg             remain_small_next;

  // remain_q only has to be exact while more than one item is left
  always @* begin
    split_next        = split_q;
    remain_next       = remain_q;
    remain_small_next = remain_small_q;
    if (admit) begin
      split_next        = split_high;
      remain_next       = payload_q;
      remain_small_next = payload_q <= 16'd8;
    end else if (data_fire) begin
      remain_next       = remain_q - 16'd8;
      remain_small_next = remain_q <= 16'd16;
    end
  end

  // The byte count and last flag of the next item are registered for every
  // lane the frame can end in, for the word after the end and for a word
  // inside the frame. The arriving end lanes then only select one of them.
  wire    [ 4:0] skip_next = split_next ? 5'd6 : 5'd2;
  reg     [31:0] lane_bytes_d;
  reg     [ 7:0] lane_last_d;
  reg     [ 4:0] lane_avail;
  reg     [ 3:0] lane_item;
  reg            lane_fits;
  integer        k;

  always @* begin
    for (k = 0; k < 8; k = k + 1) begin
      lane_avail           = 5'd8 + k[4:0] - skip_next;
      lane_item            = (lane_avail > 5'd8) ? 4'd8 : lane_avail[3:0];
      lane_fits            = remain_small_next & (remain_next[3:0] <= lane_item);
      lane_bytes_d[4*k+:4] = lane_fits ? remain_next[3:0] : lane_item;
      lane_last_d[k]       = lane_fits | (lane_avail <= 5'd8);
    end
  end

  wire [     3:0] ended_avail = ({1'b0, term_lane} > skip_next[3:0]) ?
                                {1'b0, term_lane} - skip_next[3:0] : 4'd0;
  wire ended_fits = remain_small_next & (remain_next[3:0] <= ended_avail);
  wire run_fits = remain_small_next & (remain_next[3:0] <= 4'd8);

  reg [31:0] lane_bytes_q;
  reg [7:0] lane_last_q;
  reg [3:0] ended_bytes_q;
  reg [3:0] run_bytes_q;
  reg run_last_q;

  always @(posedge clk) begin
    lane_bytes_q  <= lane_bytes_d;
    lane_last_q   <= lane_last_d;
    ended_bytes_q <= ended_fits ? remain_next[3:0] : ended_avail;
    run_bytes_q   <= run_fits ? remain_next[3:0] : 4'd8;
    run_last_q    <= run_fits;
  end

  // end lane select
  reg     [3:0] term_bytes;
  reg           term_last;
  integer       j;

  always @* begin
    term_bytes = 4'd0;
    term_last  = 1'b0;
    for (j = 0; j < 8; j = j + 1) begin
      if (term_first[j]) begin
        term_bytes = term_bytes | lane_bytes_q[4*j+:4];
        term_last  = term_last | lane_last_q[j];
      end
    end
  end

  reg       data_last;
  reg [3:0] data_bytes;

  always @* begin
    if (ended_q) begin
      data_last  = 1'b1;
      data_bytes = ended_bytes_q;
    end else if (term_now) begin
      data_last  = term_last;
      data_bytes = term_bytes;
    end else begin
      data_last  = run_last_q;
      data_bytes = run_bytes_q;
    end
  end

  wire [63:0] data_word = split_q ? {rxd_q[47:0], prev_q[63:48]} : {rxd_q[15:0], prev_q[63:16]};

  // The next data item is decided one cycle ahead, so that data_fire is a
  // flop. The datagram goes on after this item unless it was the last, and a
  // word after the frame end gives an item only if it holds payload bytes.
  wire        datagram_next = admit ? (payload_q != 16'd0) : data_fire & ~data_last;
  wire        ended_empty = {2'b00, term_lane} <= ended_skip;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_fire_q   <= 1'b0;
      frame_count_q <= 8'd0;
      ended_q       <= 1'b0;
    end else begin
      data_fire_q <= datagram_next & ~(term_now & ended_empty);
      ended_q     <= term_now;
      if (admit) frame_count_q <= frame_count_q + 8'd1;
    end
  end

  always @(posedge clk) begin
    split_q        <= split_next;
    remain_q       <= remain_next;
    remain_small_q <= remain_small_next;
    if (admit) tag_q <= frame_count_q;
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

  // The word is selected by data_fire alone, which keeps the data path to
  // the FIFO bypass short. An end item therefore carries the start word,
  // which msg does not read.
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

  assign room_ok_next = ({4'd0, fifo_used} + items_q) <= FIFO_ITEMS;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_ok_q <= 1'b0;
    end else begin
      room_ok_q <= room_ok_next;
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
