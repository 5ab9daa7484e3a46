// ============================================================================
// ofg_msg_frame.v
// Feed header, length prefixes, type byte and message records
// ============================================================================

module ofg_msg_frame (
    clk,
    rst_n,
    cfg_hdr_len,
    cfg_seq_off,
    cfg_seq_width,
    cfg_type_off,
    word_index,
    word_avail,
    word_data,
    word_bytes,
    word_last,
    cq_valid,
    cq_end,
    cq_at,
    cq_frame,
    cq_ok,
    cq_stamp,
    cq_length,
    cq_pop,
    type_table,
    info_need,
    rec_valid,
    rec_fire,
    rec_bpos,
    rec_epos,
    rec_hit,
    rec_type0,
    rec_type1,
    rec_fits,
    rec_short,
    rec_over,
    rec_cut,
    rec_seq,
    rec_frame,
    rec_stamp,
    new_valid,
    new_type0,
    new_type1,
    eof_valid,
    eof_take,
    eof_frame,
    eof_ok,
    cut_valid,
    cut_end,
    cut_step,
    hold_valid,
    hold_word,
    ev_zero,
    ev_datagram
);

  `include "ofg_params.vh"
  `include "ofg_msg_layout.vh"
  `include "ofg_image.vh"

  parameter integer TYPES = OFG_TYPES;

  // --------------------------------------------------------------------------
  // Local layout
  // --------------------------------------------------------------------------
  localparam integer REL_W = 17;
  localparam integer TABLES = 2 * TYPES;

  localparam [2:0] PH_IDLE = 3'd0;
  localparam [2:0] PH_PREFIX = 3'd1;
  localparam [2:0] PH_TYPE = 3'd2;
  localparam [2:0] PH_SKIP = 3'd3;
  localparam [2:0] PH_TAIL = 3'd4;

  input wire clk;
  input wire rst_n;

  // feed configuration
  input wire [7:0] cfg_hdr_len;
  input wire [7:0] cfg_seq_off;
  input wire [3:0] cfg_seq_width;
  input wire [7:0] cfg_type_off;

  // payload word at word_index
  output wire [OFG_GWORD_W-1:0] word_index;
  input wire word_avail;
  input wire [63:0] word_data;
  input wire [3:0] word_bytes;
  input wire word_last;

  // start and end items
  input wire cq_valid;
  input wire cq_end;
  input wire [OFG_GWORD_W-1:0] cq_at;
  input wire [OFG_FRAME_W-1:0] cq_frame;
  input wire cq_ok;
  input wire [OFG_STAMP_W-1:0] cq_stamp;
  input wire [15:0] cq_length;
  output reg cq_pop;

  // tables
  input wire [TABLES*16-1:0] type_table;
  input wire [TABLES*NEED_W-1:0] info_need;

  // message record, held until it fires
  output reg rec_valid;
  input wire rec_fire;
  output reg [OFG_GPOS_W-1:0] rec_bpos;
  output reg [OFG_GPOS_W-1:0] rec_epos;
  output reg [1:0] rec_hit;
  output reg [OFG_TYPE_W-1:0] rec_type0;
  output reg [OFG_TYPE_W-1:0] rec_type1;
  output reg [1:0] rec_fits;
  output reg rec_short;
  output reg rec_over;
  output reg rec_cut;
  output reg [OFG_SEQ_W-1:0] rec_seq;
  output reg [OFG_FRAME_W-1:0] rec_frame;
  output reg [OFG_STAMP_W-1:0] rec_stamp;

  // record made in this cycle, for the early list read
  output wire new_valid;
  output wire [OFG_TYPE_W-1:0] new_type0;
  output wire [OFG_TYPE_W-1:0] new_type1;

  // frame end
  output wire eof_valid;
  input wire eof_take;
  output wire [OFG_FRAME_W-1:0] eof_frame;
  output wire eof_ok;

  // datagram end for records already made
  output wire cut_valid;
  output wire [OFG_GPOS_W-1:0] cut_end;
  output wire [3:0] cut_step;

  // body start still needed while the type byte is awaited
  output wire hold_valid;
  output wire [OFG_GWORD_W-1:0] hold_word;

  // events
  output wire ev_zero;
  output wire ev_datagram;

  // ==========================================================================
  // State
  // ==========================================================================
  reg [2:0] phase_q;
  reg [OFG_GWORD_W-1:0] word_q;
  reg [REL_W-1:0] dpos_q;
  reg [OFG_GWORD_W-1:0] base_q;
  reg [15:0] length_q;
  reg [OFG_FRAME_W-1:0] frame_q;
  reg [OFG_STAMP_W-1:0] stamp_q;
  reg header_q;
  reg [OFG_SEQ_W-1:0] seq_acc_q;
  reg [OFG_SEQ_W-1:0] seq_q;
  reg [OFG_SEQ_W-1:0] count_q;
  reg [REL_W-1:0] prefix_q;
  reg [REL_W-1:0] type_pos_q;
  reg [OFG_GPOS_W-1:0] body_q;
  reg [REL_W-1:0] end_q;
  reg [15:0] mlen_q;
  reg over_q;
  reg [7:0] prev_q;

  assign word_index = word_q;

  // feed configuration, registered
  reg [7:0] hdr_len_q;
  reg [7:0] seq_off_q;
  reg [3:0] seq_width_q;
  reg [7:0] type_off_q;

  always @(posedge clk) begin
    hdr_len_q   <= cfg_hdr_len;
    seq_off_q   <= cfg_seq_off;
    seq_width_q <= cfg_seq_width;
    type_off_q  <= cfg_type_off;
  end

  wire [REL_W-1:0] type_off = {9'd0, type_off_q};
  wire [REL_W-1:0] hdr_len = {9'd0, hdr_len_q};
  wire [REL_W-1:0] length = {1'b0, length_q};
  wire in_datagram = (phase_q != PH_IDLE) && (phase_q != PH_TAIL);

  // x lies in the current word. Callers never pass x below the word.
  function automatic in_word;
    input [REL_W-1:0] x;
    input [REL_W-4:0] word;
    input [3:0] bytes;
    begin
      in_word = (x[REL_W-1:3] == word) && ({1'b0, x[2:0]} < bytes);
    end
  endfunction

  function automatic [OFG_GPOS_W-1:0] stream_pos;
    input [OFG_GPOS_W-1:0] x;
    input [OFG_GWORD_W-1:0] base;
    begin
      stream_pos = {base, 3'd0} + x;
    end
  endfunction

  // (base + add) mod 2^17 > (limit + step) mod 2^17, for a late add and
  // step. The caller gives late = base + ~limit + add in 19 bits and the
  // carry out of base + add. Both wraps are resolved beside the one late
  // sum, so no compare waits on a second adder.
  function automatic sum_past;
    input [REL_W+1:0] late;
    input base_wrap;
    input [REL_W-1:0] limit;
    input [3:0] step;
    reg limit_wrap;
    reg [1:0] turns;
    begin
      limit_wrap = (&limit[REL_W-1:4]) && (({1'b0, limit[3:0]} + {1'b0, step}) > 5'd15);
      turns      = 2'd1 + {1'b0, base_wrap} - {1'b0, limit_wrap};
      sum_past   = (late[REL_W+1:4] > {turns, 13'd0}) ||
                   ((late[REL_W+1:4] == {turns, 13'd0}) && (late[3:0] >= step));
    end
  endfunction

  // in_word of (base + add) mod 2^17 for a late add
  function automatic sum_in_word;
    input [REL_W-1:0] base;
    input [15:0] add;
    input [REL_W-4:0] word;
    input [3:0] bytes;
    reg [REL_W-1:0] rel;
    reg [3:0] low;
    reg same_carry;
    reg same_plain;
    begin
      rel         = base - {word, 3'd0};
      low         = {1'b0, rel[2:0]} + {1'b0, add[2:0]};
      same_carry  = {1'b0, add[15:3]} == ~rel[REL_W-1:3];
      same_plain  = {1'b0, add[15:3]} == (~rel[REL_W-1:3] + 14'd1);
      sum_in_word = (low[3] ? same_carry : same_plain) && ({1'b0, low[2:0]} < bytes);
    end
  endfunction

  // (at - (word start + step)) mod 2^15 lies in 1 .. 2^14-1, from gap = at - word start
  function automatic gap_past;
    input [OFG_GPOS_W-1:0] gap;
    input [3:0] step;
    begin
      gap_past = ((gap[OFG_GPOS_W-1:4] != 11'd0) || (gap[3:0] > step)) &&
                 (!gap[OFG_GPOS_W-1] || ((gap[OFG_GPOS_W-2:4] == 10'd0) && (gap[3:0] < step)));
    end
  endfunction

  wire [OFG_GPOS_W-1:0] word_gpos = {word_q, 3'd0};
  wire end_item = cq_valid && cq_end && (cq_at == word_q);
  wire word_go = word_avail && in_datagram;
  wire word_final = word_go && word_last;

  // ==========================================================================
  // Feed header sequence
  // ==========================================================================
  wire [REL_W-1:0] seq_first = {9'd0, seq_off_q};
  wire [3:0] seq_bytes = (seq_width_q == 4'd0) ? 4'd8 : seq_width_q;
  wire [REL_W-1:0] seq_stop = seq_first + {13'd0, seq_bytes};
  reg [OFG_SEQ_W-1:0] seq_acc;
  reg [REL_W-1:0] lane_pos;
  reg [OFG_SEQ_W-1:0] seq_lanes[0:8];
  integer k;

  // The sequence is formed after every lane of the word, and the late byte
  // count selects the one after the last lane present.
  always @(*) begin
    seq_lanes[0] = seq_acc_q;
    for (k = 0; k < 8; k = k + 1) begin
      lane_pos = dpos_q + k[REL_W-1:0];
      if ((lane_pos >= seq_first) && (lane_pos < seq_stop) && (lane_pos < hdr_len)) begin
        seq_lanes[k+1] = {seq_lanes[k][23:0], word_data[8*k+:8]};
      end else begin
        seq_lanes[k+1] = seq_lanes[k];
      end
    end
    seq_acc = word_bytes[3] ? seq_lanes[8] : seq_lanes[{1'b0, word_bytes[2:0]}];
  end

  // The first prefix may share a word with the header's last bytes. The word
  // end dpos_q + word_bytes differs from dpos_q above bit 3 by one carry at
  // most, so the header length is compared with both upper parts beforehand
  // and the late count selects.
  wire [REL_W-5:0] end_high = dpos_q[REL_W-1:4];
  wire [REL_W-5:0] end_high_carry = dpos_q[REL_W-1:4] + 1'b1;
  wire high_before = hdr_len[REL_W-1:4] < end_high;
  wire high_same = hdr_len[REL_W-1:4] == end_high;
  wire high_before_carry = hdr_len[REL_W-1:4] < end_high_carry;
  wire high_same_carry = hdr_len[REL_W-1:4] == end_high_carry;
  reg [15:0] done_at;
  reg [4:0] end_low;
  integer count;

  always @(*) begin
    for (count = 0; count < 16; count = count + 1) begin
      end_low = {1'b0, dpos_q[3:0]} + count[4:0];
      done_at[count] = end_low[4] ?
          (high_before_carry || (high_same_carry && (hdr_len[3:0] <= end_low[3:0]))) :
          (high_before || (high_same && (hdr_len[3:0] <= end_low[3:0])));
    end
  end

  wire header_done = done_at[word_bytes];

  // message i of the datagram has the header sequence plus i
  wire [OFG_SEQ_W-1:0] seq_now = header_q ? seq_acc : seq_q + count_q;

  // ==========================================================================
  // Length prefix
  // ==========================================================================
  // The prefix may start in lane 7 of the previous word, so its bytes are
  // taken from a nine-byte window with that lane at index 0.
  wire [71:0] window = {word_data, prev_q};
  wire [3:0] prefix_index = prefix_q[3:0] - dpos_q[3:0] + 4'd1;
  wire [3:0] prefix_next = prefix_index + 4'd1;

  // The byte picks are decoded from registers and kept, so the late word
  // passes only the last AND-OR.
  (* keep *) wire [8:0] hi_pick;
  (* keep *) wire [8:0] lo_pick;
  reg [7:0] length_hi;
  reg [7:0] length_lo;
  integer lane;

  genvar pick;
  generate
    for (pick = 0; pick < 9; pick = pick + 1) begin : g_pick
      assign hi_pick[pick] = prefix_index == pick;
      assign lo_pick[pick] = prefix_next == pick;
    end
  endgenerate

  always @(*) begin
    length_hi = 8'd0;
    length_lo = 8'd0;
    for (lane = 0; lane < 9; lane = lane + 1) begin
      length_hi = length_hi | (window[8*lane+:8] & {8{hi_pick[lane]}});
      length_lo = length_lo | (window[8*lane+:8] & {8{lo_pick[lane]}});
    end
  end
  wire [15:0] parsed_len = {length_hi, length_lo};
  wire prefix_here = in_word(prefix_q + 1'b1, dpos_q[REL_W-1:3], word_bytes);
  wire [REL_W-1:0] parsed_body = prefix_q + 17'd2;

  // ==========================================================================
  // Sums with the parsed length
  // ==========================================================================
  // parsed_len arrives late, so each sum with it takes a registered operand
  // and is built as a Sklansky carry tree. The tree nodes are kept because
  // the mapper would otherwise turn them into a carry chain.
  localparam integer LEN_SUMS = 5;
  localparam integer LEN_SUM_W = REL_W + 2;
  localparam integer LEN_SUM_LEVELS = 5;

  wire [REL_W-1:0] parsed_after = prefix_q + 17'd3;
  wire [REL_W-1:0] parsed_type_base = parsed_body + 17'd2 + type_off;
  wire [OFG_GPOS_W-1:0] parsed_epos_base = stream_pos(parsed_body[OFG_GPOS_W-1:0], base_q);
  wire [REL_W-1:0] held_type_pos = end_q + 17'd2 + type_off;
  wire [OFG_GPOS_W-1:0] held_epos = stream_pos(end_q[OFG_GPOS_W-1:0], base_q);

  // registered operands
  wire [LEN_SUMS*LEN_SUM_W-1:0] sum_base = {
    {4'd0, parsed_epos_base},
    {2'd0, parsed_type_base},
    {2'd0, parsed_body} + {2'd0, ~length},
    {2'd0, parsed_body} + {2'd0, ~dpos_q},
    {2'd0, parsed_body}
  };
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LEN_SUMS*LEN_SUM_W-1:0] sum_len;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar sum;
  genvar level;
  genvar at;
  generate
    for (sum = 0; sum < LEN_SUMS; sum = sum + 1) begin : g_sum
      wire [LEN_SUM_W-1:0] early = sum_base[LEN_SUM_W*sum+:LEN_SUM_W];
      wire [LEN_SUM_W-1:0] late = {3'd0, parsed_len};
      /* verilator lint_off UNUSEDSIGNAL */
      (* keep *) wire [(LEN_SUM_LEVELS+1)*LEN_SUM_W-1:0] carry_gen;
      (* keep *) wire [(LEN_SUM_LEVELS+1)*LEN_SUM_W-1:0] carry_prop;
      /* verilator lint_on UNUSEDSIGNAL */

      assign carry_gen[LEN_SUM_W-1:0]  = early & late;
      assign carry_prop[LEN_SUM_W-1:0] = early ^ late;

      for (level = 1; level <= LEN_SUM_LEVELS; level = level + 1) begin : g_level
        for (at = 0; at < LEN_SUM_W; at = at + 1) begin : g_node
          localparam integer HERE = LEN_SUM_W * level + at;
          localparam integer PREV = LEN_SUM_W * (level - 1) + at;
          localparam integer FROM = LEN_SUM_W * (level - 1) + ((at >> (level - 1)) << (level - 1)) - 1;
          if (((at >> (level - 1)) % 2) == 1) begin : g_join
            assign carry_gen[HERE]  = carry_gen[PREV] | (carry_prop[PREV] & carry_gen[FROM]);
            assign carry_prop[HERE] = carry_prop[PREV] & carry_prop[FROM];
          end else begin : g_pass
            assign carry_gen[HERE]  = carry_gen[PREV];
            assign carry_prop[HERE] = carry_prop[PREV];
          end
        end
      end

      assign sum_len[LEN_SUM_W*sum+:LEN_SUM_W] = carry_prop[LEN_SUM_W-1:0] ^
                                         {carry_gen[LEN_SUM_W*LEN_SUM_LEVELS+:LEN_SUM_W-1], 1'b0};
    end
  endgenerate

  wire [REL_W-1:0] parsed_end = sum_len[REL_W-1:0];
  wire parsed_wrap = sum_len[REL_W];
  wire [REL_W+1:0] parsed_dpos_late = sum_len[LEN_SUM_W+:LEN_SUM_W];
  wire [REL_W+1:0] parsed_length_late = sum_len[2*LEN_SUM_W+:LEN_SUM_W];
  wire [REL_W-1:0] parsed_type_pos = sum_len[3*LEN_SUM_W+:REL_W];
  wire [OFG_GPOS_W-1:0] parsed_epos = sum_len[4*LEN_SUM_W+:OFG_GPOS_W];
  wire parsed_over = sum_past(parsed_length_late, parsed_wrap, length, 4'd0);

  // ==========================================================================
  // Type byte
  // ==========================================================================
  wire [7:0] type_byte = word_data[{type_pos_q[2:0], 3'd0}+:8];
  wire type_here = in_word(type_pos_q, dpos_q[REL_W-1:3], word_bytes);
  reg [1:0] hit;
  reg [OFG_TYPE_W-1:0] hit_type[0:1];
  reg [15:0] type_entry;
  integer b;
  integer t;

  always @(*) begin
    for (b = 0; b < 2; b = b + 1) begin
      hit[b]      = 1'b0;
      hit_type[b] = {OFG_TYPE_W{1'b0}};
      for (t = 0; t < TYPES; t = t + 1) begin
        type_entry = type_table[16*(TYPES*b+t)+:16];
        if (type_entry[OFG_TYPE_VALID_BIT] && (type_entry[OFG_TYPE_CODE_LSB+:8] == type_byte)) begin
          hit[b]      = 1'b1;
          hit_type[b] = hit_type[b] | t[OFG_TYPE_W-1:0];
        end
      end
    end
  end

  // ==========================================================================
  // Phase decisions
  // ==========================================================================
  // At most one record is made per cycle. The word is kept for another cycle
  // while a further prefix lies wholly inside it.
  wire rec_free = !rec_valid || rec_fire;
  wire in_prefix = word_go && (phase_q == PH_PREFIX) && prefix_here;
  wire zero = in_prefix && (parsed_len == 16'd0);
  wire parsed = in_prefix && !zero;
  wire parsed_short = ({1'b0, parsed_len} <= type_off) || (type_pos_q >= length) ||
                      (word_last && !type_here);

  reg make;
  reg make_short;
  reg make_over;
  reg advance;
  reg [2:0] phase_next;

  always @(*) begin
    make       = 1'b0;
    make_short = 1'b0;
    make_over  = 1'b0;
    advance    = 1'b0;
    phase_next = phase_q;
    if (word_go) begin
      case (phase_q)
        PH_PREFIX: begin
          if (!prefix_here) begin
            advance = 1'b1;
          end else if (zero) begin
            phase_next = PH_SKIP;
            advance    = 1'b1;
          end else if (parsed_short || type_here) begin
            make       = rec_free;
            make_short = parsed_short;
            make_over  = parsed_over;
            advance    = rec_free && !sum_in_word(parsed_after, parsed_len, dpos_q[REL_W-1:3], word_bytes);
          end else begin
            phase_next = PH_TYPE;
            advance    = 1'b1;
          end
        end
        PH_TYPE: begin
          make_over = over_q;
          if (type_here) begin
            make       = rec_free;
            phase_next = rec_free ? PH_PREFIX : PH_TYPE;
            advance    = rec_free && !in_word(end_q + 1'b1, dpos_q[REL_W-1:3], word_bytes);
          end else if (word_last) begin
            make       = rec_free;
            make_short = 1'b1;
            advance    = rec_free;
          end else begin
            advance = 1'b1;
          end
        end
        default: advance = 1'b1;
      endcase
    end
  end

  // A type byte that never arrives aborts the message held in PH_TYPE.
  wire end_early = end_item && in_datagram;
  wire make_cut = end_early && (phase_q == PH_TYPE) && rec_free;
  wire make_any = make || make_cut;
  wire make_short_any = make_short || make_cut;

  // Every record made in PH_TYPE is the held message, so the phase register
  // alone picks the held or the parsed fields, and no sum waits on the late
  // word and end items.
  wire held_end = phase_q == PH_TYPE;
  wire [OFG_GPOS_W-1:0] make_body_any = held_end ? body_q : parsed_body[OFG_GPOS_W-1:0];
  wire [REL_W-1:0] make_end_any = held_end ? end_q : parsed_end;

  // ==========================================================================
  // Datagram end
  // ==========================================================================
  // The word start has clear low bits, so the late count only picks the
  // next word start, made from the register beforehand, and fills the lane.
  wire [OFG_GWORD_W-1:0] word_after = word_q + 1'b1;
  wire [OFG_GPOS_W-1:0] final_gpos = !word_final ? word_gpos :
                                     {word_bytes[3] ? word_after : word_q, word_bytes[2:0]};
  assign cut_valid = word_final || end_early;
  assign cut_end   = final_gpos;
  assign cut_step  = word_final ? word_bytes : 4'd0;

  // The held message and the parsed one are compared with the datagram end
  // apart, and the phase picks one. Each is compared with the end of a last
  // word and with the word start of an end item, so word_final, which comes
  // late from the rx item kind, only selects.
  wire [REL_W+1:0] held_dpos_late = {2'd0, end_q} + {2'd0, ~dpos_q};
  wire held_past_last = sum_past(held_dpos_late, 1'b0, dpos_q, word_bytes);
  wire held_past_item = sum_past(held_dpos_late, 1'b0, dpos_q, 4'd0);
  wire parsed_past_last = sum_past(parsed_dpos_late, parsed_wrap, dpos_q, word_bytes);
  wire parsed_past_item = sum_past(parsed_dpos_late, parsed_wrap, dpos_q, 4'd0);
  wire past_last = held_end ? held_past_last : parsed_past_last;
  wire past_item = held_end ? held_past_item : parsed_past_item;

  wire [OFG_GPOS_W-1:0] make_bpos = stream_pos(make_body_any, base_q);
  wire [OFG_GPOS_W-1:0] make_epos_full = held_end ? held_epos : parsed_epos;
  wire make_cut_now = word_final ? past_last : (end_early && past_item);

  // record held across a datagram end is shortened to it
  wire [OFG_GPOS_W-1:0] rec_gap = rec_epos - word_gpos;
  wire rec_cut_now = word_final ? gap_past(rec_gap, word_bytes) :
                                  (end_early && gap_past(rec_gap, 4'd0));

  // ==========================================================================
  // Extent check per bank
  // ==========================================================================
  // Every type's extent is compared with both lengths, and the late type
  // and phase pick the result.
  reg [TABLES-1:0] fits_held;
  reg [TABLES-1:0] fits_parsed;
  reg [1:0] fits;
  reg [OFG_TYPE_W:0] need_at;
  integer c;

  always @(*) begin
    for (c = 0; c < TABLES; c = c + 1) begin
      fits_held[c]   = info_need[NEED_W*c+:NEED_W] <= {1'b0, mlen_q};
      fits_parsed[c] = info_need[NEED_W*c+:NEED_W] <= {1'b0, parsed_len};
    end
    for (c = 0; c < 2; c = c + 1) begin
      need_at = TYPES[OFG_TYPE_W:0] * c[OFG_TYPE_W:0] + {1'b0, hit_type[c]};
      fits[c] = held_end ? fits_held[need_at] : fits_parsed[need_at];
    end
  end

  // A full record needs its type byte in this word. new_valid is formed from
  // that compare and flat terms rather than from the decision above, because
  // the early list read address waits on it.
  wire parsed_fits = !(({1'b0, parsed_len} <= type_off) || (type_pos_q >= length));
  wire new_parsed = (phase_q == PH_PREFIX) && prefix_here && parsed_fits;
  wire new_held = (phase_q == PH_TYPE) && !end_early;

  assign new_valid = word_go && rec_free && type_here && (new_parsed || new_held);
  assign new_type0 = hit_type[0];
  assign new_type1 = hit_type[1];

  // ==========================================================================
  // Frame end and datagram start
  // ==========================================================================
  assign eof_valid = (phase_q == PH_TAIL) && cq_valid && cq_end && !rec_valid;
  assign eof_frame = cq_frame;
  assign eof_ok = cq_ok;

  wire start_item = (phase_q == PH_IDLE) && cq_valid && !cq_end;

  always @(*) begin
    cq_pop = start_item || (eof_valid && eof_take);
  end

  assign hold_valid  = phase_q == PH_TYPE;
  assign hold_word   = base_q + body_q[OFG_GPOS_W-1:3];
  assign ev_zero     = zero;
  assign ev_datagram = start_item;

  // ==========================================================================
  // State update
  // ==========================================================================
  wire [REL_W-1:0] next_prefix = make_end_any;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q    <= PH_IDLE;
      word_q     <= {OFG_GWORD_W{1'b0}};
      dpos_q     <= {REL_W{1'b0}};
      header_q   <= 1'b0;
      count_q    <= {OFG_SEQ_W{1'b0}};
      prefix_q   <= {REL_W{1'b0}};
      type_pos_q <= {REL_W{1'b0}};
    end else if (start_item) begin
      phase_q    <= (cq_length == 16'd0) ? PH_TAIL : PH_PREFIX;
      header_q   <= hdr_len_q != 8'd0;
      word_q     <= cq_at;
      dpos_q     <= {REL_W{1'b0}};
      count_q    <= {OFG_SEQ_W{1'b0}};
      prefix_q   <= hdr_len;
      type_pos_q <= hdr_len + 17'd2 + type_off;
    end else begin
      if (cq_pop) begin
        phase_q <= PH_IDLE;
      end

      // header
      if (word_go && header_q && header_done) begin
        header_q <= 1'b0;
      end

      if (word_go) begin
        phase_q <= phase_next;
      end
      if (make_any) begin
        phase_q    <= PH_PREFIX;
        prefix_q   <= next_prefix;
        type_pos_q <= held_end ? held_type_pos : parsed_type_pos;
        count_q    <= (header_q ? {OFG_SEQ_W{1'b0}} : count_q) + 1'b1;
      end

      // word step, a datagram's last word leads to its end item
      if (word_go && advance) begin
        word_q <= word_q + 1'b1;
        dpos_q <= dpos_q + 17'd8;
        if (word_last) begin
          phase_q <= PH_TAIL;
        end
      end
      if (end_early && !(phase_q == PH_TYPE && !rec_free)) begin
        phase_q <= PH_TAIL;
      end
    end
  end

  // Datagram fields are loaded at the start item and the held message on
  // entry to PH_TYPE, before any phase that reads them.
  always @(posedge clk) begin
    if (start_item) begin
      base_q    <= cq_at;
      length_q  <= cq_length;
      frame_q   <= cq_frame;
      stamp_q   <= cq_stamp;
      seq_acc_q <= {OFG_SEQ_W{1'b0}};
      seq_q     <= {OFG_SEQ_W{1'b0}};
    end else begin
      if (word_go && header_q) begin
        seq_acc_q <= seq_acc;
        if (header_done) begin
          seq_q <= seq_acc;
        end
      end
      if (parsed && !(parsed_short || type_here)) begin
        body_q <= parsed_body[OFG_GPOS_W-1:0];
        end_q  <= parsed_end;
        mlen_q <= parsed_len;
        over_q <= parsed_end > length;
      end
      if (word_go && advance) begin
        prev_q <= word_data[63:56];
      end
    end
  end

  // ==========================================================================
  // Record
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid <= 1'b0;
    end else if (make_any) begin
      rec_valid <= 1'b1;
    end else if (rec_fire) begin
      rec_valid <= 1'b0;
    end
  end

  // every record field is qualified by rec_valid
  always @(posedge clk) begin
    if (make_any) begin
      rec_bpos  <= make_bpos;
      rec_epos  <= make_cut_now ? cut_end : make_epos_full;
      rec_hit   <= make_short_any ? 2'd0 : hit;
      rec_type0 <= hit_type[0];
      rec_type1 <= hit_type[1];
      rec_fits  <= fits;
      rec_short <= make_short_any;
      rec_over  <= make_over && !make_short_any;
      rec_cut   <= make_cut_now;
      rec_seq   <= seq_now;
      rec_frame <= frame_q;
      rec_stamp <= stamp_q;
    end else if (rec_cut_now) begin
      rec_epos <= cut_end;
      rec_cut  <= 1'b1;
    end
  end

endmodule
