// ============================================================================
// ofg_rx_hdr.v
// VLAN, IPv4 and UDP header check and filter
// ============================================================================

module ofg_rx_hdr (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         frame_start,
    input  wire         busy,
    input  wire         busy_next,
    input  wire         preamble_ok,
    input  wire         preamble_ok_next,
    input  wire [  7:0] half_index,
    input  wire [  7:0] half_index_next,
    input  wire [ 31:0] word_next,
    input  wire [ 63:0] word,
    input  wire [63:48] word_prev,
    input  wire [  3:0] term_lanes,
    input  wire [  3:0] stop_lanes_next,
    input  wire         room_ok_next,
    input  wire [ 15:0] cfg_udp_port,
    input  wire         cfg_vlan_untagged,
    input  wire         cfg_vlan_tagged,
    input  wire         cfg_vlan_match,
    input  wire [ 11:0] cfg_vlan_id,
    input  wire [  7:0] cfg_group_en,
    input  wire [255:0] cfg_group_addr,
    output wire         decide,
    output wire         admit,
    output wire         header_bad,
    output wire         filter_bad,
    output wire         split_high,
    output reg          decided_q,
    output reg          tagged_q,
    output reg  [ 15:0] ip_length_q,
    output reg  [ 15:0] payload_q,
    output reg  [ 13:0] items_q
);

  `include "ofg_params.vh"
  `include "ofg_regs.vh"

  // --------------------------------------------------------------------------
  // Half-word stream
  // --------------------------------------------------------------------------
  // Every header field after the destination MAC starts at a frame offset of
  // 2 mod 4 for both start lanes, so each input word completes exactly two
  // 32-bit halves: lanes 6..1 (low half) and lanes 2..5 (high half). Half n
  // holds frame bytes 4n+2 .. 4n+5, and the input word with half_index h
  // completes halves h-3 (low) and h-2 (high).
  localparam [15:0] TPID_VLAN = 16'h8100;
  localparam [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam [3:0] IP_VERSION = 4'd4;
  localparam [3:0] IP_IHL_MIN = 4'd5;
  localparam [7:0] IP_PROTO_UDP = 8'd17;
  localparam [15:0] IP_FRAGMENT_MASK = 16'h3FFF;
  localparam integer HALF_TPID = 2;
  localparam integer HALF_IP = 3;

  wire [31:0] half_lo = {word[15:0], word_prev[63:48]};
  wire [31:0] half_hi = word[47:16];

  function [15:0] be16;
    input [15:0] bytes;
    be16 = {bytes[7:0], bytes[15:8]};
  endfunction

  function [31:0] be32;
    input [31:0] bytes;
    be32 = {bytes[7:0], bytes[15:8], bytes[23:16], bytes[31:24]};
  endfunction

  // --------------------------------------------------------------------------
  // Fixed header captures
  // --------------------------------------------------------------------------
  // Halves 2..6 hold the tag, EtherType and the first 12 IPv4 bytes for both
  // tagged and untagged frames.
  reg     [31:0] cap_q      [2:6];
  reg     [ 6:2] cap_seen_q;
  wire    [ 6:2] cap_lo;
  wire    [ 6:2] cap_hi;
  integer        n;

  genvar gh;
  generate
    for (gh = 2; gh <= 6; gh = gh + 1) begin : g_cap
      assign cap_lo[gh] = half_index == gh + 3;
      assign cap_hi[gh] = half_index == gh + 2;

      always @(posedge clk) begin
        if (cap_lo[gh]) cap_q[gh] <= half_lo;
        else if (cap_hi[gh]) cap_q[gh] <= half_hi;
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_seen_q <= 5'd0;
    end else if (frame_start) begin
      cap_seen_q <= 5'd0;
    end else if (busy) begin
      cap_seen_q <= cap_seen_q | cap_lo | cap_hi;
    end
  end

  wire vlan_tag = cap_seen_q[HALF_TPID] & (be16(cap_q[2][31:16]) == TPID_VLAN);
  wire [7:0] ip_first = vlan_tag ? cap_q[4][7:0] : cap_q[3][7:0];
  wire [15:0] ip_length = be16(vlan_tag ? cap_q[4][31:16] : cap_q[3][31:16]);
  wire [15:0] ip_fragment = be16(vlan_tag ? cap_q[5][31:16] : cap_q[4][31:16]);
  wire [7:0] ip_proto = vlan_tag ? cap_q[6][15:8] : cap_q[5][15:8];
  wire [15:0] ethertype = vlan_tag ? be16(cap_q[3][31:16]) : be16(cap_q[2][31:16]);
  wire [11:0] vlan_id = {cap_q[3][3:0], cap_q[3][15:8]};
  wire [3:0] ihl_untagged = cap_q[3][3:0];
  wire [3:0] ihl_tagged = cap_q[4][3:0];
  wire [3:0] ihl = ip_first[3:0];
  // an IHL below 5 places the decision as IHL 5 does
  wire [3:0] place_untagged = (ihl_untagged < IP_IHL_MIN) ? IP_IHL_MIN : ihl_untagged;
  wire [3:0] place_tagged = (ihl_tagged < IP_IHL_MIN) ? IP_IHL_MIN : ihl_tagged;

  // --------------------------------------------------------------------------
  // Registered field checks
  // --------------------------------------------------------------------------
  reg fixed_bad_q;
  reg vlan_bad_q;
  reg length_bad_q;
  reg at_hi_q;
  reg at_lo_q;

  wire [16:0] header_bytes = {11'd0, ihl, 2'b00};
  wire [16:0] udp_length = {1'b0, ip_length} - header_bytes;
  // The low bits are the remainder of the divide by 8.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [16:0] item_bytes = {1'b0, ip_length} + 17'd15 - header_bytes;
  /* verilator lint_on UNUSEDSIGNAL */
  wire vlan_pass = vlan_tag ? (cfg_vlan_tagged & (~cfg_vlan_match | (vlan_id == cfg_vlan_id)))
                          : cfg_vlan_untagged;

  wire fixed_bad_d = (ethertype != ETHERTYPE_IPV4) | (ip_first[7:4] != IP_VERSION) |
                     (ihl < IP_IHL_MIN) | ((ip_fragment & IP_FRAGMENT_MASK) != 16'd0) |
                     (ip_proto != IP_PROTO_UDP);
  wire vlan_bad_d = ~vlan_pass;
  wire length_bad_d = udp_length[16] | (udp_length[15:0] < 16'd8);

  always @(posedge clk) begin
    fixed_bad_q <= fixed_bad_d;
    vlan_bad_q <= vlan_bad_d;
    length_bad_q <= length_bad_d;
    payload_q <= udp_length[15:0] - 16'd8;
    items_q <= item_bytes[16:3];
    ip_length_q <= ip_length;
    tagged_q <= vlan_tag;
  end

  // The decision word is half u+1 (UDP length), u = 3 + tag + IHL. It is
  // completed as the high half when half_index = u + 3. The compare is made
  // against the next half index, so the decision word is flagged by a
  // register.
  wire target_ok = (vlan_tag ? cap_seen_q[HALF_IP+1] : cap_seen_q[HALF_IP]) & ~frame_start;
  wire [7:0] target_high = vlan_tag ? 8'd7 + {4'd0, place_tagged} : 8'd6 + {4'd0, place_untagged};
  wire [7:0] target_low = target_high + 8'd1;
  wire at_hi_d = target_ok & (half_index_next == target_high);
  wire at_lo_d = target_ok & (half_index_next == target_low);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      at_hi_q <= 1'b0;
      at_lo_q <= 1'b0;
    end else begin
      at_hi_q <= at_hi_d;
      at_lo_q <= at_lo_d;
    end
  end

  // --------------------------------------------------------------------------
  // Header checksum
  // --------------------------------------------------------------------------
  // The sum is kept modulo 2^16-1 in carry-save form with end-around carries,
  // two accumulators for the two possible header starts. Byte order does not
  // matter for a one's complement sum, so halves are added as they arrive.
  reg [15:0] sum_u_q, carry_u_q, sum_t_q, carry_t_q;
  reg [7:0] end_u, end_t;

  wire [7:0] index_lo = half_index - 8'd3;
  wire [7:0] index_hi = half_index - 8'd2;

  always @* begin
    end_u = cap_seen_q[HALF_IP] ? 8'd3 + {4'd0, ihl_untagged} : 8'd8;
    end_t = cap_seen_q[HALF_IP+1] ? 8'd4 + {4'd0, ihl_tagged} : 8'd9;
  end

  wire use_u_lo = busy & (half_index >= 8'd6) & (index_lo < end_u);
  wire use_u_hi = busy & (half_index >= 8'd5) & (index_hi < end_u);
  wire use_t_lo = busy & (half_index >= 8'd7) & (index_lo < end_t);
  wire use_t_hi = busy & (half_index >= 8'd6) & (index_hi < end_t);

  function [31:0] csa_wrap;
    input [15:0] a;
    input [15:0] b;
    input [15:0] c;
    reg [15:0] carry;
    begin
      carry    = (a & b) | (a & c) | (b & c);
      csa_wrap = {a ^ b ^ c, carry[14:0], carry[15]};
    end
  endfunction

  function [31:0] sum_step;
    input [15:0] sum;
    input [15:0] carry;
    input [31:0] lo;
    input [31:0] hi;
    reg [31:0] s1, s2, s3;
    begin
      s1 = csa_wrap(sum, carry, lo[15:0]);
      s2 = csa_wrap(lo[31:16], hi[15:0], hi[31:16]);
      s3 = csa_wrap(s1[31:16], s1[15:0], s2[31:16]);
      sum_step = csa_wrap(s3[31:16], s3[15:0], s2[15:0]);
    end
  endfunction

  function sum_ok;
    input [15:0] sum;
    input [15:0] carry;
    sum_ok = ((sum ^ carry) == 16'hFFFF) | ((sum | carry) == 16'h0000) | ((sum & carry) == 16'hFFFF);
  endfunction

  wire [31:0] step_u = sum_step(
      sum_u_q, carry_u_q, use_u_lo ? half_lo : 32'd0, use_u_hi ? half_hi : 32'd0
  );
  wire [31:0] step_t = sum_step(
      sum_t_q, carry_t_q, use_t_lo ? half_lo : 32'd0, use_t_hi ? half_hi : 32'd0
  );

  reg sum_good_q;
  wire sum_good_u = sum_ok(step_u[31:16], step_u[15:0]);
  wire sum_good_t = sum_ok(step_t[31:16], step_t[15:0]);
  wire sum_good_d = frame_start | (vlan_tag ? sum_good_t : sum_good_u);

  always @(posedge clk) begin
    if (frame_start) begin
      sum_u_q   <= 16'd0;
      carry_u_q <= 16'd0;
      sum_t_q   <= 16'd0;
      carry_t_q <= 16'd0;
    end else begin
      {sum_u_q, carry_u_q} <= step_u;
      {sum_t_q, carry_t_q} <= step_t;
    end
    sum_good_q <= sum_good_d;
  end

  // --------------------------------------------------------------------------
  // Destination group
  // --------------------------------------------------------------------------
  reg         group_ok_q;
  reg  [ 7:0] group_hit;
  wire        dest_lo = busy & (half_index == (vlan_tag ? 8'd11 : 8'd10));
  wire        dest_hi = busy & (half_index == (vlan_tag ? 8'd10 : 8'd9));
  wire [31:0] dest = be32(dest_lo ? half_lo : half_hi);

  always @* begin
    for (n = 0; n < OFG_GROUP_ADDRS; n = n + 1) begin
      group_hit[n] = cfg_group_en[n] & (cfg_group_addr[32*n+:32] == dest);
    end
  end

  wire group_ok_d = ~frame_start & ((dest_lo | dest_hi) ? |group_hit : group_ok_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_ok_q <= 1'b0;
    end else begin
      group_ok_q <= group_ok_d;
    end
  end

  // --------------------------------------------------------------------------
  // Decision
  // --------------------------------------------------------------------------
  // The UDP length and port are compared in both halves one word early, with
  // the word entering the input register and the high half of the current
  // one.
  wire [31:0] udp_expect = {be16(udp_length[15:0]), be16(cfg_udp_port)};
  wire length_hi_ok_d = word_next[31:16] == udp_expect[31:16];
  wire port_hi_ok_d = word_next[15:0] == udp_expect[15:0];
  wire length_lo_ok_d = word[63:48] == udp_expect[31:16];
  wire port_lo_ok_d = word[47:32] == udp_expect[15:0];
  reg length_hi_ok_q;
  reg port_hi_ok_q;
  reg length_lo_ok_q;
  reg port_lo_ok_q;

  always @(posedge clk) begin
    length_hi_ok_q <= length_hi_ok_d;
    port_hi_ok_q   <= port_hi_ok_d;
    length_lo_ok_q <= length_lo_ok_d;
    port_lo_ok_q   <= port_lo_ok_d;
  end

  // Taken in the word that completes the UDP header. The first payload item
  // is complete one word later, so the START item is decided here without a
  // register stage. A frame that ends in this word is still decided once its
  // UDP length field is complete, which takes lanes 0 to 3 for at_hi.
  wire at_hi = at_hi_q;
  wire at_lo = at_lo_q;
  wire cut = at_hi & |term_lanes[3:0];
  wire sum_good = sum_good_q;
  wire length_ok = at_hi ? length_hi_ok_q : length_lo_ok_q;
  wire port_ok = at_hi ? port_hi_ok_q : port_lo_ok_q;
  wire header_any = fixed_bad_q | length_bad_q | ~sum_good | ~length_ok;

  // One count per datagram, with VLAN ahead of the IPv4 and UDP length
  // checks.
  assign decide = busy & preamble_ok & ~decided_q & (at_hi | at_lo) & ~cut;
  assign header_bad = ~vlan_bad_q & header_any;
  assign filter_bad = vlan_bad_q | ~group_ok_q | ~port_ok;
  assign split_high = at_hi;

  wire decided_d = ~frame_start & (decided_q | decide);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decided_q <= 1'b0;
    end else begin
      decided_q <= decided_d;
    end
  end

  // --------------------------------------------------------------------------
  // Admission
  // --------------------------------------------------------------------------
  // The START item runs on through the FIFO bypass into msg in the cycle of
  // its decision, so admit is formed one cycle ahead from the next state of
  // every term, the end lanes of the arriving word included. It equals
  // decide & ~header_any & ~filter_bad while the FIFO has room.
  wire admit_next = busy_next & preamble_ok_next & ~decided_d & ~fixed_bad_d & ~length_bad_d &
                    sum_good_d & ~vlan_bad_d & group_ok_d & room_ok_next;
  reg admit_hi_q;
  reg admit_lo_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_hi_q <= 1'b0;
      admit_lo_q <= 1'b0;
    end else begin
      admit_hi_q <= admit_next & at_hi_d & ~|stop_lanes_next & length_hi_ok_d & port_hi_ok_d;
      admit_lo_q <= admit_next & at_lo_d & length_lo_ok_d & port_lo_ok_d;
    end
  end

  assign admit = admit_hi_q | admit_lo_q;

endmodule
