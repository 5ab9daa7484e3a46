// ============================================================================
// ofg_msg.v
// Message framer and feature extractor
// ============================================================================

module ofg_msg (
    clk,
    rst_n,
    cfg_hdr_len,
    cfg_seq_off,
    cfg_seq_width,
    cfg_type_off,
    rx_msg_valid,
    msg_rx_ready,
    rx_msg_kind,
    rx_msg_data,
    rx_msg_bytes,
    rx_msg_last,
    rx_msg_frame,
    rx_msg_ok,
    msg_mdl_start,
    msg_mdl_seq,
    mdl_msg_bank,
    mdl_msg_bank_valid,
    mdl_msg_epoch,
    msg_fsb_alloc_valid,
    fsb_msg_alloc_ready,
    fsb_msg_alloc_ctx,
    msg_fsb_alloc_bank,
    msg_fsb_alloc_epoch,
    msg_fsb_alloc_seq,
    msg_fsb_alloc_frame,
    msg_fsb_alloc_stamp,
    msg_fsb_alloc_flags,
    msg_fsb_ann_valid,
    fsb_msg_ann_ready,
    msg_fsb_ann_ctx,
    msg_fsb_ann_mask,
    msg_fsb_ann_feat,
    msg_fsb_land_valid,
    msg_fsb_land_ctx,
    msg_fsb_land_mask,
    msg_fsb_land_value,
    msg_fsb_end_valid,
    msg_fsb_end_ctx,
    msg_fsb_end_count,
    msg_fsb_end_flags,
    msg_fsb_eof_valid,
    fsb_msg_eof_ready,
    msg_fsb_eof_frame,
    msg_fsb_eof_ok,
    ist_msg_ready,
    msg_ist_start_valid,
    msg_ist_start_ctx,
    msg_ist_start_bank,
    msg_ist_start_flags,
    msg_ist_start_has_key,
    msg_ist_start_has_price,
    msg_ist_start_has_size,
    msg_ist_start_dmask,
    msg_ist_start_dfeat,
    msg_ist_start_time,
    msg_ist_key_valid,
    msg_ist_key_ctx,
    msg_ist_key,
    msg_ist_price_valid,
    msg_ist_price_ctx,
    msg_ist_price,
    msg_ist_size_valid,
    msg_ist_size_ctx,
    msg_ist_size,
    msg_ist_end_valid,
    msg_ist_end_ctx,
    msg_ist_end_abort,
    mdl_pw_valid,
    mdl_pw_table,
    mdl_pw_bank,
    mdl_pw_addr,
    mdl_pw_data,
    msg_pw_ready,
    msg_csr_event
);

  `include "ofg_params.vh"
  `include "ofg_image.vh"

  // --------------------------------------------------------------------------
  // Local layout
  // --------------------------------------------------------------------------
  localparam integer POS_W = 17;
  localparam integer ROW_W = 192;
  localparam integer TPL_ADDR_W = 7;
  localparam integer SUM_PRICE = 1;
  localparam integer SUM_SIZE = 2;
  localparam integer SUM_DMASK = 3;
  localparam integer SUM_DFEAT = SUM_DMASK + OFG_DERIVED;
  localparam integer SUM_W = SUM_DFEAT + OFG_DERIVED * OFG_FEAT_ID_W;
  localparam integer QUANT_W = OFG_RAW_W + OFG_QSHIFT_W;

  // statistics events
  localparam integer EV_MESSAGE = 0;
  localparam integer EV_UNKNOWN = 1;
  localparam integer EV_ABORT = 2;
  localparam integer EV_NO_MODEL = 3;
  localparam integer EV_ZERO = 4;
  localparam integer EV_DATAGRAM = 5;
  localparam integer EV_SPILL = 6;
  localparam integer EV_STALL = 7;

  input wire clk;
  // the bound checker samples rst_n in its disable iff clauses
  /* verilator lint_off SYNCASYNCNET */
  input wire rst_n;
  /* verilator lint_on SYNCASYNCNET */

  // feed configuration
  input wire [7:0] cfg_hdr_len;
  input wire [7:0] cfg_seq_off;
  input wire [3:0] cfg_seq_width;
  input wire [7:0] cfg_type_off;

  // payload stream
  input wire rx_msg_valid;
  output wire msg_rx_ready;
  input wire [1:0] rx_msg_kind;
  input wire [63:0] rx_msg_data;
  input wire [3:0] rx_msg_bytes;
  input wire rx_msg_last;
  input wire [OFG_FRAME_W-1:0] rx_msg_frame;
  input wire rx_msg_ok;

  // bank and epoch
  output wire msg_mdl_start;
  output wire [OFG_SEQ_W-1:0] msg_mdl_seq;
  input wire mdl_msg_bank;
  input wire mdl_msg_bank_valid;
  input wire [OFG_EPOCH_W-1:0] mdl_msg_epoch;

  // context allocation
  output wire msg_fsb_alloc_valid;
  input wire fsb_msg_alloc_ready;
  input wire [OFG_CTX_W-1:0] fsb_msg_alloc_ctx;
  output wire msg_fsb_alloc_bank;
  output wire [OFG_EPOCH_W-1:0] msg_fsb_alloc_epoch;
  output wire [OFG_SEQ_W-1:0] msg_fsb_alloc_seq;
  output wire [OFG_FRAME_W-1:0] msg_fsb_alloc_frame;
  output wire [OFG_STAMP_W-1:0] msg_fsb_alloc_stamp;
  output wire [OFG_FLAGS_W-1:0] msg_fsb_alloc_flags;

  // feature landing
  output wire msg_fsb_ann_valid;
  input wire fsb_msg_ann_ready;
  output wire [OFG_CTX_W-1:0] msg_fsb_ann_ctx;
  output wire [OFG_LAND-1:0] msg_fsb_ann_mask;
  output wire [OFG_LAND*OFG_FEAT_ID_W-1:0] msg_fsb_ann_feat;
  output wire msg_fsb_land_valid;
  output wire [OFG_CTX_W-1:0] msg_fsb_land_ctx;
  output wire [OFG_LAND-1:0] msg_fsb_land_mask;
  output reg [OFG_LAND*OFG_FEAT_W-1:0] msg_fsb_land_value;

  // message end and frame end
  output wire msg_fsb_end_valid;
  output wire [OFG_CTX_W-1:0] msg_fsb_end_ctx;
  output wire [OFG_TPL_COUNT_W-1:0] msg_fsb_end_count;
  output wire [OFG_FLAGS_W-1:0] msg_fsb_end_flags;
  output wire msg_fsb_eof_valid;
  input wire fsb_msg_eof_ready;
  output wire [OFG_FRAME_W-1:0] msg_fsb_eof_frame;
  output wire msg_fsb_eof_ok;

  // instrument state
  input wire ist_msg_ready;
  output reg msg_ist_start_valid;
  output reg [OFG_CTX_W-1:0] msg_ist_start_ctx;
  output reg msg_ist_start_bank;
  output reg [OFG_FLAGS_W-1:0] msg_ist_start_flags;
  output reg msg_ist_start_has_key;
  output reg msg_ist_start_has_price;
  output reg msg_ist_start_has_size;
  output reg [OFG_DERIVED-1:0] msg_ist_start_dmask;
  output reg [OFG_DERIVED*OFG_FEAT_ID_W-1:0] msg_ist_start_dfeat;
  output reg [OFG_TIME_W-1:0] msg_ist_start_time;
  output reg msg_ist_key_valid;
  output reg [OFG_CTX_W-1:0] msg_ist_key_ctx;
  output reg [OFG_KEY_W-1:0] msg_ist_key;
  output reg msg_ist_price_valid;
  output reg [OFG_CTX_W-1:0] msg_ist_price_ctx;
  output reg [OFG_RAW_W-1:0] msg_ist_price;
  output reg msg_ist_size_valid;
  output reg [OFG_CTX_W-1:0] msg_ist_size_ctx;
  output reg [OFG_RAW_W-1:0] msg_ist_size;
  output reg msg_ist_end_valid;
  output reg [OFG_CTX_W-1:0] msg_ist_end_ctx;
  output reg msg_ist_end_abort;

  // profile writes
  input wire mdl_pw_valid;
  input wire [OFG_PW_TABLE_W-1:0] mdl_pw_table;
  input wire mdl_pw_bank;
  input wire [OFG_PW_ADDR_W-1:0] mdl_pw_addr;
  input wire [OFG_PW_DATA_W-1:0] mdl_pw_data;
  output wire msg_pw_ready;

  // statistics
  output reg [7:0] msg_csr_event;

  // ==========================================================================
  // Receive items
  // ==========================================================================
  reg ready_q;
  reg [POS_W-1:0] pos_q;
  reg done_q;
  reg [POS_W-1:0] dgram_end_q;
  reg [63:0] hist1_q;
  reg [63:0] hist2_q;
  reg [OFG_FRAME_W-1:0] frame_q;
  reg [OFG_STAMP_W-1:0] stamp_q;

  wire is_start = rx_msg_valid && (rx_msg_kind == OFG_RXK_START);
  wire is_data = rx_msg_valid && (rx_msg_kind == OFG_RXK_DATA);
  wire is_end = rx_msg_valid && (rx_msg_kind == OFG_RXK_END);

  wire [POS_W-1:0] avail = is_data ? pos_q + {13'd0, rx_msg_bytes} : done_q ? dgram_end_q : pos_q;
  wire stream_done = (is_data && rx_msg_last) || done_q;
  wire [191:0] window = {rx_msg_data, hist1_q, hist2_q};

  wire frame_done;
  wire walk_done;
  wire walk_idle;

  wire take_start = ready_q && is_start && walk_idle;
  wire take_data = ready_q && is_data && frame_done && walk_done;

  assign msg_rx_ready = ready_q && (is_start ? walk_idle :
                                    is_data  ? (frame_done && walk_done) :
                                    is_end   ? (walk_idle && fsb_msg_eof_ready) : 1'b1);

  assign msg_fsb_eof_valid = ready_q && is_end && walk_idle;
  assign msg_fsb_eof_frame = rx_msg_frame;
  assign msg_fsb_eof_ok = rx_msg_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q     <= 1'b0;
      pos_q       <= {POS_W{1'b0}};
      done_q      <= 1'b0;
      dgram_end_q <= {POS_W{1'b0}};
      frame_q     <= {OFG_FRAME_W{1'b0}};
      stamp_q     <= {OFG_STAMP_W{1'b0}};
    end else begin
      ready_q <= 1'b1;
      if (take_start) begin
        pos_q   <= {POS_W{1'b0}};
        done_q  <= 1'b0;
        frame_q <= rx_msg_frame;
        stamp_q <= rx_msg_data[OFG_STAMP_W-1:0];
      end
      if (take_data) begin
        pos_q <= pos_q + 17'd8;
        if (rx_msg_last) begin
          done_q      <= 1'b1;
          dgram_end_q <= avail;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (take_data) begin
      hist2_q <= hist1_q;
      hist1_q <= rx_msg_data;
    end
  end

  // ==========================================================================
  // Tables
  // ==========================================================================
  wire                         pw_take = mdl_pw_valid && ready_q;
  wire [   2*OFG_TYPES*16-1:0] type_table;
  wire [2*OFG_TYPES*SUM_W-1:0] summary;
  wire [       TPL_ADDR_W-1:0] even_addr;
  wire [       TPL_ADDR_W-1:0] odd_addr;
  wire [            ROW_W-1:0] even_row;
  wire [            ROW_W-1:0] odd_row;

  assign msg_pw_ready = ready_q;

  ofg_msg_tables u_tables (
      .clk           (clk),
      .rst_n         (rst_n),
      .pw_type_we    (pw_take && (mdl_pw_table == OFG_TBL_TYPE) && (mdl_pw_addr < 12'd2)),
      .pw_template_we(pw_take && (mdl_pw_table == OFG_TBL_TEMPLATE) && (mdl_pw_addr < 12'd128)),
      .pw_bank       (mdl_pw_bank),
      .pw_addr       (mdl_pw_addr[TPL_ADDR_W-1:0]),
      .pw_data       (mdl_pw_data),
      .type_table    (type_table),
      .summary       (summary),
      .even_addr     (even_addr),
      .odd_addr      (odd_addr),
      .even_row      (even_row),
      .odd_row       (odd_row)
  );

  // ==========================================================================
  // Framing
  // ==========================================================================
  wire                       fire;
  wire                       rec_free;
  wire                       start_pend_q_free;
  wire [      OFG_CTX_W-1:0] rec_ctx;
  wire                       rec_bank;
  wire                       rec_live;
  wire [     OFG_TYPE_W-1:0] rec_type;
  wire [OFG_TPL_COUNT_W-1:0] rec_count;
  wire                       rec_abort;
  wire                       rec_unknown;
  wire [          POS_W-1:0] rec_body;
  wire [          POS_W-1:0] rec_end;
  wire [          SUM_W-1:0] rec_summary;
  wire                       ev_zero;
  wire                       guess_bank;
  wire [     OFG_TYPE_W-1:0] guess_type;

  ofg_msg_frame u_frame (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_hdr_len   (cfg_hdr_len),
      .cfg_seq_off   (cfg_seq_off),
      .cfg_seq_width (cfg_seq_width),
      .cfg_type_off  (cfg_type_off),
      .start_take    (take_start),
      .data_take     (take_data),
      .data_valid    (is_data && ready_q),
      .data          (rx_msg_data),
      .data_bytes    (rx_msg_bytes),
      .data_last     (rx_msg_last),
      .pos           (pos_q),
      .prev_byte     (hist1_q[63:56]),
      .type_table    (type_table),
      .summary       (summary),
      .mdl_bank      (mdl_msg_bank),
      .mdl_bank_valid(mdl_msg_bank_valid),
      .rec_free      (rec_free && start_pend_q_free),
      .alloc_valid   (msg_fsb_alloc_valid),
      .alloc_ready   (fsb_msg_alloc_ready),
      .alloc_ctx     (fsb_msg_alloc_ctx),
      .fire          (fire),
      .seq           (msg_fsb_alloc_seq),
      .rec_ctx       (rec_ctx),
      .rec_bank      (rec_bank),
      .rec_live      (rec_live),
      .rec_type      (rec_type),
      .rec_count     (rec_count),
      .rec_abort     (rec_abort),
      .rec_unknown   (rec_unknown),
      .rec_body      (rec_body),
      .rec_end       (rec_end),
      .rec_summary   (rec_summary),
      .guess_bank    (guess_bank),
      .guess_type    (guess_type),
      .word_done     (frame_done),
      .ev_zero       (ev_zero)
  );

  reg [OFG_FLAGS_W-1:0] alloc_flags;
  always @(*) begin
    alloc_flags                    = {OFG_FLAGS_W{1'b0}};
    alloc_flags[OFG_FLAG_NO_MODEL] = !mdl_msg_bank_valid;
  end

  assign msg_mdl_start       = fire;
  assign msg_mdl_seq         = msg_fsb_alloc_seq;
  assign msg_fsb_alloc_bank  = mdl_msg_bank;
  assign msg_fsb_alloc_epoch = mdl_msg_epoch;
  assign msg_fsb_alloc_frame = frame_q;
  assign msg_fsb_alloc_stamp = stamp_q;
  assign msg_fsb_alloc_flags = alloc_flags;

  // ==========================================================================
  // Template walk
  // ==========================================================================
  wire                              ist_ok;
  wire                              walk_bank;
  wire [             OFG_CTX_W-1:0] walk_ctx;
  wire                              beat_valid;
  wire [            2*OFG_LAND-1:0] beat_select;
  wire [    OFG_LAND*OFG_RAW_W-1:0] slot_value;
  wire [OFG_LAND*OFG_FEAT_ID_W-1:0] slot_feat;
  wire [              OFG_LAND-1:0] slot_const;
  wire [   OFG_LAND*OFG_FEAT_W-1:0] slot_arg;
  wire                              key_valid;
  wire [             OFG_KEY_W-1:0] key;
  wire                              price_valid;
  wire [             OFG_RAW_W-1:0] price;
  wire                              size_valid;
  wire [             OFG_RAW_W-1:0] size;
  wire                              end_valid;
  wire [             OFG_CTX_W-1:0] end_ctx;
  wire [       OFG_TPL_COUNT_W-1:0] end_count;
  wire [           OFG_FLAGS_W-1:0] end_flags;
  wire                              ev_spill;

  ofg_msg_walk u_walk (
      .clk        (clk),
      .rst_n      (rst_n),
      .rec_valid  (fire),
      .rec_ctx    (rec_ctx),
      .rec_bank   (rec_bank),
      .rec_live   (rec_live),
      .rec_type   (rec_type),
      .rec_count  (rec_count),
      .rec_abort  (rec_abort),
      .rec_unknown(rec_unknown),
      .rec_body   (rec_body),
      .rec_end    (rec_end),
      .rec_free   (rec_free),
      .guess_bank (guess_bank),
      .guess_type (guess_type),
      .pos        (pos_q),
      .data_valid (is_data),
      .data_bytes (rx_msg_bytes),
      .done       (done_q),
      .dgram_end  (dgram_end_q),
      .stream_done(stream_done),
      .window     (window),
      .even_addr  (even_addr),
      .odd_addr   (odd_addr),
      .even_row   (even_row),
      .odd_row    (odd_row),
      .ann_ready  (fsb_msg_ann_ready),
      .ist_ok     (ist_ok),
      .ann_valid  (msg_fsb_ann_valid),
      .ann_ctx    (msg_fsb_ann_ctx),
      .ann_mask   (msg_fsb_ann_mask),
      .ann_feat   (msg_fsb_ann_feat),
      .beat_valid (beat_valid),
      .beat_select(beat_select),
      .walk_bank  (walk_bank),
      .slot_value (slot_value),
      .slot_feat  (slot_feat),
      .slot_const (slot_const),
      .slot_arg   (slot_arg),
      .key_valid  (key_valid),
      .key        (key),
      .price_valid(price_valid),
      .price      (price),
      .size_valid (size_valid),
      .size       (size),
      .end_valid  (end_valid),
      .end_ctx    (end_ctx),
      .end_count  (end_count),
      .end_flags  (end_flags),
      .walk_ctx   (walk_ctx),
      .word_done  (walk_done),
      .idle       (walk_idle),
      .ev_spill   (ev_spill)
  );

  // ==========================================================================
  // Quantizers
  // ==========================================================================
  wire [OFG_LAND*OFG_FEAT_W-1:0] slot_land;
  wire quant_we = pw_take && (mdl_pw_table == OFG_TBL_QUANT) && (mdl_pw_addr < 12'd64);

  genvar g;
  generate
    for (g = 0; g < OFG_LAND; g = g + 1) begin : g_quant
      ofg_msg_quant u_quant (
          .clk     (clk),
          .pw_we   (quant_we),
          .pw_bank (mdl_pw_bank),
          .pw_feat (mdl_pw_addr[OFG_FEAT_ID_W-1:0]),
          .pw_data (mdl_pw_data[QUANT_W-1:0]),
          .bank    (walk_bank),
          .feat    (slot_feat[OFG_FEAT_ID_W*g+:OFG_FEAT_ID_W]),
          .raw     (slot_value[OFG_RAW_W*g+:OFG_RAW_W]),
          .is_const(slot_const[g]),
          .arg     (slot_arg[OFG_FEAT_W*g+:OFG_FEAT_W]),
          .value   (slot_land[OFG_FEAT_W*g+:OFG_FEAT_W])
      );
    end
  endgenerate

  // ==========================================================================
  // Landing beats and message ends
  // ==========================================================================
  reg                           land_s2;
  reg     [      OFG_CTX_W-1:0] land_ctx_s2;
  reg     [       OFG_LAND-1:0] land_mask_s2;
  reg     [     2*OFG_LAND-1:0] land_select_s2;
  reg                           land_s3;
  reg     [      OFG_CTX_W-1:0] land_ctx_s3;
  reg     [       OFG_LAND-1:0] land_mask_s3;
  reg     [     2*OFG_LAND-1:0] land_select_s3;
  reg     [                2:0] end_v_q;
  reg     [      OFG_CTX_W-1:0] end_ctx_q      [0:2];
  reg     [OFG_TPL_COUNT_W-1:0] end_count_q    [0:2];
  reg     [    OFG_FLAGS_W-1:0] end_flags_q    [0:2];
  integer                       s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_s2        <= 1'b0;
      land_ctx_s2    <= {OFG_CTX_W{1'b0}};
      land_mask_s2   <= {OFG_LAND{1'b0}};
      land_select_s2 <= {2 * OFG_LAND{1'b0}};
      land_s3        <= 1'b0;
      land_ctx_s3    <= {OFG_CTX_W{1'b0}};
      land_mask_s3   <= {OFG_LAND{1'b0}};
      land_select_s3 <= {2 * OFG_LAND{1'b0}};
      end_v_q        <= 3'd0;
      for (s = 0; s < 3; s = s + 1) begin
        end_ctx_q[s]   <= {OFG_CTX_W{1'b0}};
        end_count_q[s] <= {OFG_TPL_COUNT_W{1'b0}};
        end_flags_q[s] <= {OFG_FLAGS_W{1'b0}};
      end
    end else begin
      land_s2        <= beat_valid;
      land_ctx_s2    <= msg_fsb_ann_ctx;
      land_mask_s2   <= msg_fsb_ann_mask;
      land_select_s2 <= beat_select;
      land_s3        <= land_s2;
      land_ctx_s3    <= land_ctx_s2;
      land_mask_s3   <= land_mask_s2;
      land_select_s3 <= land_select_s2;

      // the end trails the message's last landing by one cycle
      end_v_q        <= {end_v_q[1:0], end_valid};
      end_ctx_q[0]   <= end_ctx;
      end_count_q[0] <= end_count;
      end_flags_q[0] <= end_flags;
      for (s = 1; s < 3; s = s + 1) begin
        end_ctx_q[s]   <= end_ctx_q[s-1];
        end_count_q[s] <= end_count_q[s-1];
        end_flags_q[s] <= end_flags_q[s-1];
      end
    end
  end

  assign msg_fsb_land_valid = land_s3;
  assign msg_fsb_land_ctx   = land_ctx_s3;
  assign msg_fsb_land_mask  = land_mask_s3;

  integer l;
  always @(*) begin
    for (l = 0; l < OFG_LAND; l = l + 1) begin
      msg_fsb_land_value[OFG_FEAT_W*l+:OFG_FEAT_W] =
          slot_land[OFG_FEAT_W*land_select_s3[2*l+:2]+:OFG_FEAT_W];
    end
  end

  assign msg_fsb_end_valid = end_v_q[2];
  assign msg_fsb_end_ctx   = end_ctx_q[2];
  assign msg_fsb_end_count = end_count_q[2];
  assign msg_fsb_end_flags = end_flags_q[2];

  // ==========================================================================
  // Instrument state events
  // ==========================================================================
  // All outputs to ist move as one bundle. A start that cannot join the
  // bundle waits in start_pend, and a message end always waits one bundle
  // so that it trails the message's own key, price and size.
  reg start_pend_q;
  reg [OFG_CTX_W-1:0] pend_ctx_q;
  reg pend_bank_q;
  reg [OFG_FLAGS_W-1:0] pend_flags_q;
  reg [SUM_W-1:0] pend_summary_q;
  reg end_pend_q;
  reg [OFG_CTX_W-1:0] end_pend_ctx_q;
  reg end_pend_abort_q;

  wire bundle_busy = msg_ist_start_valid || msg_ist_key_valid || msg_ist_price_valid ||
                     msg_ist_size_valid || msg_ist_end_valid;
  wire bundle_load = ready_q && (!bundle_busy || ist_msg_ready);

  assign start_pend_q_free = !start_pend_q;
  assign ist_ok = bundle_load && !(start_pend_q && (pend_ctx_q == walk_ctx));

  reg [OFG_FLAGS_W-1:0] start_flags;
  always @(*) begin
    start_flags                    = {OFG_FLAGS_W{1'b0}};
    start_flags[OFG_FLAG_NO_MODEL] = !rec_live;
    start_flags[OFG_FLAG_UNKNOWN]  = rec_unknown;
    start_flags[OFG_FLAG_ABORT]    = rec_abort;
  end

  wire                   start_v = start_pend_q || fire;
  wire [  OFG_CTX_W-1:0] start_ctx = start_pend_q ? pend_ctx_q : rec_ctx;
  wire                   start_bank = start_pend_q ? pend_bank_q : rec_bank;
  wire [OFG_FLAGS_W-1:0] start_flag_v = start_pend_q ? pend_flags_q : start_flags;
  wire [      SUM_W-1:0] start_summary = start_pend_q ? pend_summary_q : rec_summary;
  wire                   walk_end = end_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_pend_q            <= 1'b0;
      pend_ctx_q              <= {OFG_CTX_W{1'b0}};
      pend_bank_q             <= 1'b0;
      pend_flags_q            <= {OFG_FLAGS_W{1'b0}};
      pend_summary_q          <= {SUM_W{1'b0}};
      end_pend_q              <= 1'b0;
      end_pend_ctx_q          <= {OFG_CTX_W{1'b0}};
      end_pend_abort_q        <= 1'b0;
      msg_ist_start_valid     <= 1'b0;
      msg_ist_start_ctx       <= {OFG_CTX_W{1'b0}};
      msg_ist_start_bank      <= 1'b0;
      msg_ist_start_flags     <= {OFG_FLAGS_W{1'b0}};
      msg_ist_start_has_key   <= 1'b0;
      msg_ist_start_has_price <= 1'b0;
      msg_ist_start_has_size  <= 1'b0;
      msg_ist_start_dmask     <= {OFG_DERIVED{1'b0}};
      msg_ist_start_dfeat     <= {OFG_DERIVED * OFG_FEAT_ID_W{1'b0}};
      msg_ist_start_time      <= {OFG_TIME_W{1'b0}};
      msg_ist_key_valid       <= 1'b0;
      msg_ist_key_ctx         <= {OFG_CTX_W{1'b0}};
      msg_ist_key             <= {OFG_KEY_W{1'b0}};
      msg_ist_price_valid     <= 1'b0;
      msg_ist_price_ctx       <= {OFG_CTX_W{1'b0}};
      msg_ist_price           <= {OFG_RAW_W{1'b0}};
      msg_ist_size_valid      <= 1'b0;
      msg_ist_size_ctx        <= {OFG_CTX_W{1'b0}};
      msg_ist_size            <= {OFG_RAW_W{1'b0}};
      msg_ist_end_valid       <= 1'b0;
      msg_ist_end_ctx         <= {OFG_CTX_W{1'b0}};
      msg_ist_end_abort       <= 1'b0;
    end else if (bundle_load) begin
      start_pend_q            <= 1'b0;
      msg_ist_start_valid     <= start_v;
      msg_ist_start_ctx       <= start_ctx;
      msg_ist_start_bank      <= start_bank;
      msg_ist_start_flags     <= start_flag_v;
      msg_ist_start_has_key   <= start_summary[0];
      msg_ist_start_has_price <= start_summary[SUM_PRICE];
      msg_ist_start_has_size  <= start_summary[SUM_SIZE];
      msg_ist_start_dmask     <= start_summary[SUM_DMASK+:OFG_DERIVED];
      msg_ist_start_dfeat     <= start_summary[SUM_DFEAT+:OFG_DERIVED*OFG_FEAT_ID_W];
      msg_ist_start_time      <= stamp_q[OFG_TIME_W-1:0];
      msg_ist_key_valid       <= key_valid;
      msg_ist_key_ctx         <= walk_ctx;
      msg_ist_key             <= key;
      msg_ist_price_valid     <= price_valid;
      msg_ist_price_ctx       <= walk_ctx;
      msg_ist_price           <= price;
      msg_ist_size_valid      <= size_valid;
      msg_ist_size_ctx        <= walk_ctx;
      msg_ist_size            <= size;
      msg_ist_end_valid       <= end_pend_q;
      msg_ist_end_ctx         <= end_pend_ctx_q;
      msg_ist_end_abort       <= end_pend_abort_q;
      end_pend_q              <= walk_end;
      end_pend_ctx_q          <= end_ctx;
      end_pend_abort_q        <= end_flags[OFG_FLAG_ABORT];
    end else if (fire) begin
      start_pend_q   <= 1'b1;
      pend_ctx_q     <= rec_ctx;
      pend_bank_q    <= rec_bank;
      pend_flags_q   <= start_flags;
      pend_summary_q <= rec_summary;
    end
  end

  // ==========================================================================
  // Statistics
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_csr_event <= 8'd0;
    end else begin
      msg_csr_event[EV_MESSAGE]  <= fire;
      msg_csr_event[EV_UNKNOWN]  <= fire && rec_unknown;
      msg_csr_event[EV_ABORT]    <= end_valid && end_flags[OFG_FLAG_ABORT];
      msg_csr_event[EV_NO_MODEL] <= fire && !mdl_msg_bank_valid;
      msg_csr_event[EV_ZERO]     <= ev_zero;
      msg_csr_event[EV_DATAGRAM] <= take_start;
      msg_csr_event[EV_SPILL]    <= ev_spill;
      msg_csr_event[EV_STALL]    <= is_data && ready_q && !take_data;
    end
  end

endmodule
