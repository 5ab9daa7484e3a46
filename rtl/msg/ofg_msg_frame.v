// ============================================================================
// ofg_msg_frame.v
// Feed header, length prefixes and message start
// ============================================================================

module ofg_msg_frame (
    clk,
    rst_n,
    cfg_hdr_len,
    cfg_seq_off,
    cfg_seq_width,
    cfg_type_off,
    start_take,
    data_take,
    data_valid,
    data,
    data_bytes,
    data_last,
    pos,
    prev_byte,
    type_table,
    summary,
    mdl_bank,
    mdl_bank_valid,
    rec_free,
    alloc_valid,
    alloc_ready,
    alloc_ctx,
    fire,
    seq,
    rec_ctx,
    rec_bank,
    rec_live,
    rec_type,
    rec_count,
    rec_abort,
    rec_unknown,
    rec_body,
    rec_end,
    rec_summary,
    guess_bank,
    guess_type,
    word_done,
    ev_zero
);

  `include "ofg_params.vh"
  `include "ofg_image.vh"

  // --------------------------------------------------------------------------
  // Local layout
  // --------------------------------------------------------------------------
  localparam integer POS_W = 17;
  localparam integer SUM_DFEAT = 3 + OFG_DERIVED;
  localparam integer SUM_W = SUM_DFEAT + OFG_DERIVED * OFG_FEAT_ID_W;

  localparam [1:0] PH_HEADER = 2'd0;
  localparam [1:0] PH_PREFIX = 2'd1;
  localparam [1:0] PH_TYPE = 2'd2;
  localparam [1:0] PH_STOP = 2'd3;

  input wire clk;
  input wire rst_n;

  // feed configuration
  input wire [7:0] cfg_hdr_len;
  input wire [7:0] cfg_seq_off;
  input wire [3:0] cfg_seq_width;
  input wire [7:0] cfg_type_off;

  // receive word
  input wire start_take;
  input wire data_take;
  input wire data_valid;
  input wire [63:0] data;
  input wire [3:0] data_bytes;
  input wire data_last;
  input wire [POS_W-1:0] pos;
  input wire [7:0] prev_byte;

  // tables
  input wire [2*OFG_TYPES*16-1:0] type_table;
  input wire [2*OFG_TYPES*SUM_W-1:0] summary;

  // bank, context and record hand-off
  input wire mdl_bank;
  input wire mdl_bank_valid;
  input wire rec_free;
  output reg alloc_valid;
  input wire alloc_ready;
  input wire [OFG_CTX_W-1:0] alloc_ctx;
  output wire fire;
  output wire [OFG_SEQ_W-1:0] seq;
  output wire [OFG_CTX_W-1:0] rec_ctx;
  output wire rec_bank;
  output wire rec_live;
  output reg [OFG_TYPE_W-1:0] rec_type;
  output wire [OFG_TPL_COUNT_W-1:0] rec_count;
  output wire rec_abort;
  output wire rec_unknown;
  output wire [POS_W-1:0] rec_body;
  output wire [POS_W-1:0] rec_end;
  output wire [SUM_W-1:0] rec_summary;
  output reg guess_bank;
  output wire [OFG_TYPE_W-1:0] guess_type;

  // status
  output reg word_done;
  output wire ev_zero;

  // ==========================================================================
  // State
  // ==========================================================================
  reg [          1:0] phase_q;
  reg [    POS_W-1:0] prefix_q;
  reg [    POS_W-1:0] type_pos_q;
  reg [    POS_W-1:0] body_q;
  reg [    POS_W-1:0] end_q;
  reg [    POS_W-1:0] trigger_q;
  reg                 short_q;
  reg [OFG_SEQ_W-1:0] seq_acc_q;
  reg [OFG_SEQ_W-1:0] seq_q;

  // x < pos + data_bytes, with the byte count kept off the long compare
  function automatic below_avail;
    input [POS_W-1:0] x;
    input [POS_W-1:0] word_pos;
    input [3:0] word_bytes;
    begin
      below_avail = (x < word_pos) ||
                    ((x[POS_W-1:3] == word_pos[POS_W-1:3]) && ({1'b0, x[2:0]} < word_bytes));
    end
  endfunction
  wire    [    POS_W-1:0] type_off = {9'd0, cfg_type_off};

  // ==========================================================================
  // Feed header sequence
  // ==========================================================================
  wire    [    POS_W-1:0] seq_first = {9'd0, cfg_seq_off};
  wire    [          3:0] seq_bytes = (cfg_seq_width == 4'd0) ? 4'd8 : cfg_seq_width;
  wire    [    POS_W-1:0] seq_stop = seq_first + {13'd0, seq_bytes};
  wire    [    POS_W-1:0] hdr_len = {9'd0, cfg_hdr_len};
  reg     [OFG_SEQ_W-1:0] seq_acc;
  reg     [    POS_W-1:0] lane_pos;
  integer                 k;

  always @(*) begin
    seq_acc = seq_acc_q;
    for (k = 0; k < 8; k = k + 1) begin
      lane_pos = pos + k[POS_W-1:0];
      if ((k < data_bytes) && (lane_pos >= seq_first) && (lane_pos < seq_stop) &&
          (lane_pos < hdr_len)) begin
        seq_acc = {seq_acc[23:0], data[8*k+:8]};
      end
    end
  end

  wire header_here = data_valid && (phase_q == PH_HEADER);
  wire header_ends = (hdr_len == {POS_W{1'b0}}) || below_avail(hdr_len - 1'b1, pos, data_bytes);
  wire header_cover = !below_avail(hdr_len, pos, data_bytes);

  // ==========================================================================
  // Length prefix
  // ==========================================================================
  // The prefix may start in lane 7 of the previous word, so bytes are taken
  // from a nine-byte window with that lane at index 0.
  wire [71:0] window = {data, prev_byte};
  wire [3:0] prefix_index = prefix_q[3:0] - pos[3:0] + 4'd1;
  wire [7:0] length_hi = window[{prefix_index, 3'd0}+:8];
  wire [7:0] length_lo = window[{prefix_index+4'd1, 3'd0}+:8];
  wire [15:0] length = {length_hi, length_lo};
  wire prefix_here = data_valid && (phase_q == PH_PREFIX) && below_avail(
      prefix_q + 1'b1, pos, data_bytes
  );
  wire zero_length = prefix_here && (length == 16'd0);
  wire parsed = prefix_here && !zero_length;
  wire parsed_short = length <= {8'd0, cfg_type_off};
  wire [POS_W-1:0] parsed_body = prefix_q + 17'd2;
  wire [POS_W-1:0] parsed_end = parsed_body + {1'b0, length};

  assign ev_zero = zero_length;

  // ==========================================================================
  // Message start
  // ==========================================================================
  // A message whose prefix and type byte share a word starts in the parse
  // cycle. A short message starts one cycle later from the registered end.
  wire typed = data_valid && (phase_q == PH_TYPE);
  wire start_now = parsed ? (!parsed_short && below_avail(
      type_pos_q, pos, data_bytes
  )) : typed ? (below_avail(
      trigger_q, pos, data_bytes
  ) || data_last) : 1'b0;
  wire start_cut = parsed ? 1'b0 : (short_q || !below_avail(trigger_q, pos, data_bytes));

  always @(*) begin
    alloc_valid = start_now && rec_free;
  end

  assign fire = alloc_valid && alloc_ready;
  assign seq  = seq_q;

  // ==========================================================================
  // Type lookup
  // ==========================================================================
  wire    [ 2:0] type_lane = type_pos_q[2:0] - pos[2:0];
  wire    [ 7:0] type_byte = data[{type_lane, 3'd0}+:8];
  reg     [ 1:0] hit;
  reg     [ 3:0] hit_type                               [0:1];
  reg     [15:0] type_entry;
  integer        b;
  integer        t;

  always @(*) begin
    for (b = 0; b < 2; b = b + 1) begin
      hit[b]      = 1'b0;
      hit_type[b] = 4'd0;
      for (t = OFG_TYPES - 1; t >= 0; t = t - 1) begin
        type_entry = type_table[16*(16*b+t)+:16];
        if (type_entry[OFG_TYPE_VALID_BIT] && (type_entry[OFG_TYPE_CODE_LSB+:8] == type_byte)) begin
          hit[b]      = 1'b1;
          hit_type[b] = t[3:0];
        end
      end
    end
    rec_type = hit_type[mdl_bank];
  end

  // bank of the last start, for the template address
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guess_bank <= 1'b0;
    end else if (fire && mdl_bank_valid) begin
      guess_bank <= mdl_bank;
    end
  end

  assign guess_type = hit_type[guess_bank];

  wire [OFG_TPL_COUNT_W-1:0] found =
      type_table[16*{mdl_bank, rec_type}+OFG_TYPE_COUNT_LSB+:OFG_TPL_COUNT_W];
  wire known = mdl_bank_valid && !start_cut && hit[mdl_bank];

  assign rec_ctx     = alloc_ctx;
  assign rec_bank    = mdl_bank;
  assign rec_live    = mdl_bank_valid;
  assign rec_abort   = start_cut;
  assign rec_unknown = mdl_bank_valid && !start_cut && !hit[mdl_bank];
  assign rec_count   = known ? found : {OFG_TPL_COUNT_W{1'b0}};
  assign rec_body    = parsed ? parsed_body : body_q;
  assign rec_end     = parsed ? parsed_end : end_q;
  assign rec_summary = known ? summary[SUM_W*{mdl_bank, rec_type}+:SUM_W] : {SUM_W{1'b0}};

  // ==========================================================================
  // Word completion
  // ==========================================================================
  wire [POS_W-1:0] next_prefix = parsed ? parsed_end : end_q;

  always @(*) begin
    word_done = 1'b1;
    case (phase_q)
      PH_HEADER: word_done = header_cover;
      PH_PREFIX: begin
        if (parsed) begin
          if (fire) begin
            word_done = !below_avail(next_prefix + 1'b1, pos, data_bytes);
          end else begin
            word_done = !parsed_short && !below_avail(type_pos_q, pos, data_bytes) && !data_last;
          end
        end
      end
      PH_TYPE: begin
        if (fire) begin
          word_done = !below_avail(next_prefix + 1'b1, pos, data_bytes);
        end else begin
          word_done = !below_avail(trigger_q, pos, data_bytes) && !data_last;
        end
      end
      default:   word_done = 1'b1;
    endcase
  end

  // ==========================================================================
  // State update
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q    <= PH_STOP;
      prefix_q   <= {POS_W{1'b0}};
      type_pos_q <= {POS_W{1'b0}};
      body_q     <= {POS_W{1'b0}};
      end_q      <= {POS_W{1'b0}};
      trigger_q  <= {POS_W{1'b0}};
      short_q    <= 1'b0;
      seq_acc_q  <= {OFG_SEQ_W{1'b0}};
      seq_q      <= {OFG_SEQ_W{1'b0}};
    end else if (start_take) begin
      phase_q    <= (cfg_hdr_len == 8'd0) ? PH_PREFIX : PH_HEADER;
      prefix_q   <= hdr_len;
      type_pos_q <= hdr_len + 17'd2 + type_off;
      seq_acc_q  <= {OFG_SEQ_W{1'b0}};
      seq_q      <= {OFG_SEQ_W{1'b0}};
    end else begin
      // header bytes are taken once per word, also when the word is held
      if (header_here && (data_take || header_ends)) begin
        seq_acc_q <= seq_acc;
        if (header_ends) begin
          phase_q <= PH_PREFIX;
          seq_q   <= seq_acc;
        end
      end
      if (zero_length) begin
        phase_q <= PH_STOP;
      end
      if (parsed) begin
        phase_q   <= PH_TYPE;
        body_q    <= parsed_body;
        end_q     <= parsed_end;
        short_q   <= parsed_short;
        trigger_q <= parsed_short ? parsed_end - 1'b1 : type_pos_q;
      end
      if (fire) begin
        phase_q    <= PH_PREFIX;
        prefix_q   <= next_prefix;
        type_pos_q <= next_prefix + 17'd2 + type_off;
        seq_q      <= seq_q + 1'b1;
      end
    end
  end

endmodule
