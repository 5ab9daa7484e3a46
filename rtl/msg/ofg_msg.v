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

  parameter integer LANDINGS = OFG_MSG_LAND;
  parameter integer TYPES = OFG_TYPES;

  // --------------------------------------------------------------------------
  // Local layout
  // --------------------------------------------------------------------------
  localparam integer RING_WORDS = 8;
  localparam integer RING_W = 3;
  localparam integer CQ_DEPTH = 4;
  localparam integer CQ_W = 2;
  localparam integer TABLES = 2 * TYPES;
  localparam integer START_W = 5;
  localparam integer NEED_W = 17;
  localparam integer P_W = 6;
  localparam integer ROW_PTR_W = 4;
  localparam integer ROWS_W = 3;
  localparam integer SUM_PRICE = 1;
  localparam integer SUM_SIZE = 2;
  localparam integer SUM_DMASK = 3;
  localparam integer SUM_DFEAT = SUM_DMASK + OFG_DERIVED;
  localparam integer SUM_W = SUM_DFEAT + OFG_DERIVED * OFG_FEAT_ID_W;
  localparam integer QUANT_W = OFG_RAW_W + OFG_QSHIFT_W;

  // message classes
  localparam [1:0] CL_NORMAL = 2'd0;
  localparam [1:0] CL_ABORT = 2'd1;
  localparam [1:0] CL_UNKNOWN = 2'd2;
  localparam [1:0] CL_NO_MODEL = 2'd3;

  // statistics events
  localparam integer EV_MESSAGE = 0;
  localparam integer EV_UNKNOWN = 1;
  localparam integer EV_ABORT = 2;
  localparam integer EV_NO_MODEL = 3;
  localparam integer EV_ZERO = 4;
  localparam integer EV_DATAGRAM = 5;
  localparam integer EV_HELD = 6;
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
  output wire [LANDINGS-1:0] msg_fsb_ann_mask;
  output wire [LANDINGS*OFG_FEAT_ID_W-1:0] msg_fsb_ann_feat;
  output wire msg_fsb_land_valid;
  output wire [OFG_CTX_W-1:0] msg_fsb_land_ctx;
  output wire [LANDINGS-1:0] msg_fsb_land_mask;
  output wire [LANDINGS*OFG_FEAT_W-1:0] msg_fsb_land_value;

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
  // Every item is taken while the word ring and the item queue have room, so
  // the ready never waits on the walk. Data words go to the ring, start and
  // end items to the item queue with the word count at their arrival.
  reg ready_q;
  reg [OFG_GWORD_W-1:0] wq_q;
  reg [63:0] ring_q[0:RING_WORDS-1];
  reg [3:0] ring_bytes_q[0:RING_WORDS-1];
  reg [RING_WORDS-1:0] ring_last_q;

  wire take = rx_msg_valid && ready_q;
  wire take_data = take && (rx_msg_kind == OFG_RXK_DATA);
  wire take_item = take && (rx_msg_kind != OFG_RXK_DATA);

  assign msg_rx_ready = ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_q        <= {OFG_GWORD_W{1'b0}};
      ring_last_q <= {RING_WORDS{1'b0}};
    end else if (take_data) begin
      wq_q                          <= wq_q + 1'b1;
      ring_last_q[wq_q[RING_W-1:0]] <= rx_msg_last;
    end
  end

  always @(posedge clk) begin
    if (take_data) begin
      ring_q[wq_q[RING_W-1:0]]       <= rx_msg_data;
      ring_bytes_q[wq_q[RING_W-1:0]] <= rx_msg_bytes;
    end
  end

  // start and end items, an item meeting an empty queue goes straight on
  reg [CQ_DEPTH-1:0] cq_end_q;
  reg [OFG_GWORD_W-1:0] cq_at_q[0:CQ_DEPTH-1];
  reg [OFG_FRAME_W-1:0] cq_frame_q[0:CQ_DEPTH-1];
  reg [CQ_DEPTH-1:0] cq_ok_q;
  reg [OFG_STAMP_W-1:0] cq_stamp_q[0:CQ_DEPTH-1];
  reg [15:0] cq_length_q[0:CQ_DEPTH-1];
  reg [CQ_W-1:0] cq_head_q;
  reg [CQ_W-1:0] cq_tail_q;
  reg [CQ_W:0] cq_count_q;
  wire cq_pop;
  wire cq_held = cq_count_q != {(CQ_W + 1) {1'b0}};
  wire cq_valid = cq_held || take_item;
  wire cq_push = take_item && !(!cq_held && cq_pop);
  wire cq_drop = cq_held && cq_pop;
  wire [CQ_W:0] cq_count_next = cq_count_q + {{CQ_W{1'b0}}, cq_push} - {{CQ_W{1'b0}}, cq_drop};

  wire cq_end = cq_held ? cq_end_q[cq_head_q] : (rx_msg_kind == OFG_RXK_END);
  wire [OFG_GWORD_W-1:0] cq_at = cq_held ? cq_at_q[cq_head_q] : wq_q;
  wire [OFG_FRAME_W-1:0] cq_frame = cq_held ? cq_frame_q[cq_head_q] : rx_msg_frame;
  wire cq_ok = cq_held ? cq_ok_q[cq_head_q] : rx_msg_ok;
  wire [OFG_STAMP_W-1:0] cq_stamp = cq_held ? cq_stamp_q[cq_head_q] : rx_msg_data[OFG_STAMP_W-1:0];
  wire [15:0] cq_length = cq_held ? cq_length_q[cq_head_q] : rx_msg_data[63:48];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_end_q   <= {CQ_DEPTH{1'b0}};
      cq_ok_q    <= {CQ_DEPTH{1'b0}};
      cq_head_q  <= {CQ_W{1'b0}};
      cq_tail_q  <= {CQ_W{1'b0}};
      cq_count_q <= {(CQ_W + 1) {1'b0}};
    end else begin
      if (cq_push) begin
        cq_end_q[cq_tail_q] <= rx_msg_kind == OFG_RXK_END;
        cq_ok_q[cq_tail_q]  <= rx_msg_ok;
        cq_tail_q           <= cq_tail_q + 1'b1;
      end
      if (cq_drop) begin
        cq_head_q <= cq_head_q + 1'b1;
      end
      cq_count_q <= cq_count_next;
    end
  end

  // the start item carries the UDP payload length above the time stamp
  always @(posedge clk) begin
    if (cq_push) begin
      cq_at_q[cq_tail_q]     <= wq_q;
      cq_frame_q[cq_tail_q]  <= rx_msg_frame;
      cq_stamp_q[cq_tail_q]  <= rx_msg_data[OFG_STAMP_W-1:0];
      cq_length_q[cq_tail_q] <= rx_msg_data[63:48];
    end
  end

  // ==========================================================================
  // Framer word
  // ==========================================================================
  wire [OFG_GWORD_W-1:0] frame_word;
  wire at_next = frame_word == wq_q;
  wire [63:0] word_data = at_next ? rx_msg_data : ring_q[frame_word[RING_W-1:0]];
  wire [3:0] word_bytes = at_next ? rx_msg_bytes : ring_bytes_q[frame_word[RING_W-1:0]];
  wire word_last = at_next ? rx_msg_last : ring_last_q[frame_word[RING_W-1:0]];
  wire item_first = cq_held && (cq_at_q[cq_head_q] == frame_word);
  wire word_avail = (!at_next || take_data) && !item_first;

  // ==========================================================================
  // Tables
  // ==========================================================================
  wire quant_we;
  wire quant_bank;
  wire [OFG_FEAT_ID_W-1:0] quant_feat;
  wire [QUANT_W-1:0] quant_data;
  wire [TABLES*16-1:0] type_table;
  wire [TABLES*OFG_TPL_COUNT_W-1:0] info_count;
  wire [TABLES*START_W-1:0] info_start;
  wire [TABLES*NEED_W-1:0] info_need;
  wire [TABLES*SUM_W-1:0] summary;
  wire [OFG_TYPE_W+1:0] rd_addr0;
  wire [OFG_TYPE_W+1:0] rd_addr1;
  wire [OFG_LIST_ROW_W-1:0] rd_row0;
  wire [OFG_LIST_ROW_W-1:0] rd_row1;

  ofg_msg_tables #(
      .TYPES(TYPES)
  ) u_tables (
      .clk         (clk),
      .rst_n       (rst_n),
      .mdl_pw_valid(mdl_pw_valid),
      .mdl_pw_table(mdl_pw_table),
      .mdl_pw_bank (mdl_pw_bank),
      .mdl_pw_addr (mdl_pw_addr),
      .mdl_pw_data (mdl_pw_data),
      .pw_ready    (msg_pw_ready),
      .quant_we    (quant_we),
      .quant_bank  (quant_bank),
      .quant_feat  (quant_feat),
      .quant_data  (quant_data),
      .type_table  (type_table),
      .info_count  (info_count),
      .info_start  (info_start),
      .info_need   (info_need),
      .summary     (summary),
      .rd_addr0    (rd_addr0),
      .rd_addr1    (rd_addr1),
      .rd_row0     (rd_row0),
      .rd_row1     (rd_row1)
  );

  reg alive_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Framing
  // ==========================================================================
  wire                   rec_valid;
  wire                   rec_fire;
  wire [ OFG_GPOS_W-1:0] rec_bpos;
  wire [ OFG_GPOS_W-1:0] rec_epos;
  wire [            1:0] rec_hit;
  wire [ OFG_TYPE_W-1:0] rec_type0;
  wire [ OFG_TYPE_W-1:0] rec_type1;
  wire [            1:0] rec_fits;
  wire                   rec_short;
  wire                   rec_over;
  wire                   rec_cut;
  wire [  OFG_SEQ_W-1:0] rec_seq;
  wire [OFG_FRAME_W-1:0] rec_frame;
  wire [OFG_STAMP_W-1:0] rec_stamp;
  wire                   new_valid;
  wire [ OFG_TYPE_W-1:0] new_type0;
  wire [ OFG_TYPE_W-1:0] new_type1;
  wire                   eof_valid;
  wire                   eof_take;
  wire [OFG_FRAME_W-1:0] eof_frame;
  wire                   eof_ok;
  wire                   cut_valid;
  wire [ OFG_GPOS_W-1:0] cut_end;
  wire                   hold_valid;
  wire [OFG_GWORD_W-1:0] hold_word;
  wire                   ev_zero;
  wire                   ev_datagram;

  ofg_msg_frame #(
      .TYPES(TYPES)
  ) u_frame (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_hdr_len  (cfg_hdr_len),
      .cfg_seq_off  (cfg_seq_off),
      .cfg_seq_width(cfg_seq_width),
      .cfg_type_off (cfg_type_off),
      .word_index   (frame_word),
      .word_avail   (word_avail),
      .word_data    (word_data),
      .word_bytes   (word_bytes),
      .word_last    (word_last),
      .cq_valid     (cq_valid),
      .cq_end       (cq_end),
      .cq_at        (cq_at),
      .cq_frame     (cq_frame),
      .cq_ok        (cq_ok),
      .cq_stamp     (cq_stamp),
      .cq_length    (cq_length),
      .cq_pop       (cq_pop),
      .type_table   (type_table),
      .info_need    (info_need),
      .rec_valid    (rec_valid),
      .rec_fire     (rec_fire),
      .rec_bpos     (rec_bpos),
      .rec_epos     (rec_epos),
      .rec_hit      (rec_hit),
      .rec_type0    (rec_type0),
      .rec_type1    (rec_type1),
      .rec_fits     (rec_fits),
      .rec_short    (rec_short),
      .rec_over     (rec_over),
      .rec_cut      (rec_cut),
      .rec_seq      (rec_seq),
      .rec_frame    (rec_frame),
      .rec_stamp    (rec_stamp),
      .new_valid    (new_valid),
      .new_type0    (new_type0),
      .new_type1    (new_type1),
      .eof_valid    (eof_valid),
      .eof_take     (eof_take),
      .eof_frame    (eof_frame),
      .eof_ok       (eof_ok),
      .cut_valid    (cut_valid),
      .cut_end      (cut_end),
      .hold_valid   (hold_valid),
      .hold_word    (hold_word),
      .ev_zero      (ev_zero),
      .ev_datagram  (ev_datagram)
  );

  // ==========================================================================
  // Message start and queue
  // ==========================================================================
  wire                        ist_free;
  wire [                 1:0] fire_class;
  wire [      OFG_TYPE_W-1:0] fire_type;
  wire                        cur_valid;
  wire                        cur_eof;
  wire [       OFG_CTX_W-1:0] cur_ctx;
  wire                        cur_bank;
  wire [                 1:0] cur_class;
  wire [      OFG_GPOS_W-1:0] cur_epos;
  wire                        cur_cut;
  wire [             P_W-1:0] cur_p;
  wire [             P_W-1:0] cur_pend;
  wire [       ROW_PTR_W-1:0] cur_rb;
  wire [          ROWS_W-1:0] cur_rows;
  wire [ OFG_TPL_COUNT_W-1:0] cur_landed;
  wire [     OFG_FRAME_W-1:0] cur_frame;
  wire                        cur_ok;
  wire [     OFG_GWORD_W-1:0] cur_word;
  wire                        walk_step;
  wire                        walk_done;
  wire [             P_W-1:0] walk_p;
  wire [ OFG_TPL_COUNT_W-1:0] walk_landed;
  wire [       ROW_PTR_W-1:0] row_free;
  wire [8*OFG_LIST_ROW_W-1:0] rows;
  wire [       ROW_PTR_W-1:0] row_written;
  wire                        head_valid;
  wire [     OFG_GWORD_W-1:0] head_word;

  ofg_msg_queue #(
      .TYPES(TYPES)
  ) u_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .rec_valid     (rec_valid),
      .rec_fire      (rec_fire),
      .rec_bpos      (rec_bpos),
      .rec_epos      (rec_epos),
      .rec_hit       (rec_hit),
      .rec_type0     (rec_type0),
      .rec_type1     (rec_type1),
      .rec_fits      (rec_fits),
      .rec_short     (rec_short),
      .rec_over      (rec_over),
      .rec_cut       (rec_cut),
      .new_valid     (new_valid),
      .new_type0     (new_type0),
      .new_type1     (new_type1),
      .eof_valid     (eof_valid),
      .eof_take      (eof_take),
      .eof_frame     (eof_frame),
      .eof_ok        (eof_ok),
      .eof_word      (frame_word),
      .cut_valid     (cut_valid),
      .cut_end       (cut_end),
      .info_count    (info_count),
      .info_start    (info_start),
      .rd_addr0      (rd_addr0),
      .rd_addr1      (rd_addr1),
      .rd_row0       (rd_row0),
      .rd_row1       (rd_row1),
      .alloc_valid   (msg_fsb_alloc_valid),
      .alloc_ready   (fsb_msg_alloc_ready),
      .alloc_ctx     (fsb_msg_alloc_ctx),
      .mdl_bank      (mdl_msg_bank),
      .mdl_bank_valid(mdl_msg_bank_valid),
      .ist_free      (ist_free),
      .fire_class    (fire_class),
      .fire_type     (fire_type),
      .cur_valid     (cur_valid),
      .cur_eof       (cur_eof),
      .cur_ctx       (cur_ctx),
      .cur_bank      (cur_bank),
      .cur_class     (cur_class),
      .cur_epos      (cur_epos),
      .cur_cut       (cur_cut),
      .cur_p         (cur_p),
      .cur_pend      (cur_pend),
      .cur_rb        (cur_rb),
      .cur_rows      (cur_rows),
      .cur_landed    (cur_landed),
      .cur_frame     (cur_frame),
      .cur_ok        (cur_ok),
      .cur_word      (cur_word),
      .walk_step     (walk_step),
      .walk_done     (walk_done),
      .walk_p        (walk_p),
      .walk_landed   (walk_landed),
      .row_free      (row_free),
      .rows          (rows),
      .row_written   (row_written),
      .head_valid    (head_valid),
      .head_word     (head_word)
  );

  reg [OFG_FLAGS_W-1:0] alloc_flags;
  always @(*) begin
    alloc_flags                    = {OFG_FLAGS_W{1'b0}};
    alloc_flags[OFG_FLAG_NO_MODEL] = fire_class == CL_NO_MODEL;
    alloc_flags[OFG_FLAG_UNKNOWN]  = fire_class == CL_UNKNOWN;
  end

  assign msg_mdl_start       = rec_fire;
  assign msg_mdl_seq         = rec_seq;
  assign msg_fsb_alloc_bank  = mdl_msg_bank;
  assign msg_fsb_alloc_epoch = mdl_msg_epoch;
  assign msg_fsb_alloc_seq   = rec_seq;
  assign msg_fsb_alloc_frame = rec_frame;
  assign msg_fsb_alloc_stamp = rec_stamp;
  assign msg_fsb_alloc_flags = alloc_flags;

  // ==========================================================================
  // Landing list walk
  // ==========================================================================
  wire                           ist_ok;
  wire                           ends_idle;
  wire                           slot_bank;
  wire [ LANDINGS*OFG_RAW_W-1:0] slot_raw;
  wire [           LANDINGS-1:0] slot_const;
  wire [LANDINGS*OFG_FEAT_W-1:0] slot_arg;
  wire                           key_valid;
  wire [          OFG_KEY_W-1:0] key;
  wire                           price_valid;
  wire [          OFG_RAW_W-1:0] price;
  wire                           size_valid;
  wire [          OFG_RAW_W-1:0] size;
  wire                           end_valid;
  wire [          OFG_CTX_W-1:0] end_ctx;
  wire [    OFG_TPL_COUNT_W-1:0] end_count;
  wire [        OFG_FLAGS_W-1:0] end_flags;
  wire                           need_valid;
  wire [        OFG_GWORD_W-1:0] need_word;
  wire                           ev_held;
  wire [      RING_WORDS*64-1:0] word_ring;

  genvar g;
  generate
    for (g = 0; g < RING_WORDS; g = g + 1) begin : g_ring
      assign word_ring[64*g+:64] = ring_q[g];
    end
  endgenerate

  ofg_msg_walk #(
      .SLOTS(LANDINGS)
  ) u_walk (
      .clk        (clk),
      .rst_n      (rst_n),
      .cur_valid  (cur_valid),
      .cur_eof    (cur_eof),
      .cur_ctx    (cur_ctx),
      .cur_bank   (cur_bank),
      .cur_class  (cur_class),
      .cur_epos   (cur_epos),
      .cur_cut    (cur_cut),
      .cur_p      (cur_p),
      .cur_pend   (cur_pend),
      .cur_rb     (cur_rb),
      .cur_rows   (cur_rows),
      .cur_landed (cur_landed),
      .cur_word   (cur_word),
      .rows       (rows),
      .row_written(row_written),
      .walk_step  (walk_step),
      .walk_done  (walk_done),
      .walk_p     (walk_p),
      .walk_landed(walk_landed),
      .row_free   (row_free),
      .word_ring  (word_ring),
      .word_next  (wq_q),
      .rx_data    (rx_msg_data),
      .avail_word (frame_word),
      .avail_valid(word_avail),
      .avail_bytes(word_bytes),
      .ann_ready  (fsb_msg_ann_ready),
      .ist_ok     (ist_ok),
      .ends_idle  (ends_idle),
      .ann_valid  (msg_fsb_ann_valid),
      .ann_ctx    (msg_fsb_ann_ctx),
      .ann_mask   (msg_fsb_ann_mask),
      .ann_feat   (msg_fsb_ann_feat),
      .slot_bank  (slot_bank),
      .slot_raw   (slot_raw),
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
      .eof_valid  (msg_fsb_eof_valid),
      .eof_ready  (fsb_msg_eof_ready),
      .need_valid (need_valid),
      .need_word  (need_word),
      .ev_held    (ev_held)
  );

  assign msg_fsb_eof_frame = cur_frame;
  assign msg_fsb_eof_ok    = cur_ok;

  // ==========================================================================
  // Word ring retention
  // ==========================================================================
  // The oldest record still needing payload bytes holds the ring, never
  // later than the framer's own word.
  reg [OFG_GWORD_W-1:0] keep_word;
  always @(*) begin
    if (need_valid) begin
      keep_word = need_word;
    end else if (head_valid) begin
      keep_word = head_word;
    end else if (rec_valid) begin
      keep_word = rec_bpos[OFG_GPOS_W-1:3];
    end else if (hold_valid) begin
      keep_word = hold_word;
    end else begin
      keep_word = frame_word;
    end
  end

  wire [OFG_GWORD_W-1:0] keep_ahead = keep_word - frame_word;
  wire keep_later = (keep_ahead != {OFG_GWORD_W{1'b0}}) && !keep_ahead[OFG_GWORD_W-1];
  wire [OFG_GWORD_W-1:0] retain = keep_later ? frame_word : keep_word;
  wire [OFG_GWORD_W-1:0] wq_next = wq_q + {{(OFG_GWORD_W - 1) {1'b0}}, take_data};
  wire [OFG_GWORD_W-1:0] ring_held = wq_next - retain;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= (ring_held < RING_WORDS[OFG_GWORD_W-1:0]) && (cq_count_next < CQ_DEPTH[CQ_W:0]);
    end
  end

  // ==========================================================================
  // Quantizers
  // ==========================================================================
  wire [LANDINGS*OFG_FEAT_W-1:0] slot_land;

  generate
    for (g = 0; g < LANDINGS; g = g + 1) begin : g_quant
      ofg_msg_quant u_quant (
          .clk     (clk),
          .pw_we   (quant_we),
          .pw_bank (quant_bank),
          .pw_feat (quant_feat),
          .pw_data (quant_data),
          .bank    (slot_bank),
          .feat    (msg_fsb_ann_feat[OFG_FEAT_ID_W*g+:OFG_FEAT_ID_W]),
          .raw     (slot_raw[OFG_RAW_W*g+:OFG_RAW_W]),
          .is_const(slot_const[g]),
          .arg     (slot_arg[OFG_FEAT_W*g+:OFG_FEAT_W]),
          .value   (slot_land[OFG_FEAT_W*g+:OFG_FEAT_W])
      );
    end
  endgenerate

  // ==========================================================================
  // Landing beats and message ends
  // ==========================================================================
  wire                          beat = msg_fsb_ann_valid && fsb_msg_ann_ready;
  reg                           land_s2;
  reg     [      OFG_CTX_W-1:0] land_ctx_s2;
  reg     [       LANDINGS-1:0] land_mask_s2;
  reg                           land_s3;
  reg     [      OFG_CTX_W-1:0] land_ctx_s3;
  reg     [       LANDINGS-1:0] land_mask_s3;
  reg     [                2:0] end_v_q;
  reg     [      OFG_CTX_W-1:0] end_ctx_q                                     [0:2];
  reg     [OFG_TPL_COUNT_W-1:0] end_count_q                                   [0:2];
  reg     [    OFG_FLAGS_W-1:0] end_flags_q                                   [0:2];
  integer                       s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_s2      <= 1'b0;
      land_ctx_s2  <= {OFG_CTX_W{1'b0}};
      land_mask_s2 <= {LANDINGS{1'b0}};
      land_s3      <= 1'b0;
      land_ctx_s3  <= {OFG_CTX_W{1'b0}};
      land_mask_s3 <= {LANDINGS{1'b0}};
      end_v_q      <= 3'd0;
      for (s = 0; s < 3; s = s + 1) begin
        end_ctx_q[s]   <= {OFG_CTX_W{1'b0}};
        end_count_q[s] <= {OFG_TPL_COUNT_W{1'b0}};
        end_flags_q[s] <= {OFG_FLAGS_W{1'b0}};
      end
    end else begin
      land_s2        <= beat;
      land_ctx_s2    <= msg_fsb_ann_ctx;
      land_mask_s2   <= msg_fsb_ann_mask;
      land_s3        <= land_s2;
      land_ctx_s3    <= land_ctx_s2;
      land_mask_s3   <= land_mask_s2;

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

  assign ends_idle          = end_v_q == 3'd0;
  assign msg_fsb_land_valid = land_s3;
  assign msg_fsb_land_ctx   = land_ctx_s3;
  assign msg_fsb_land_mask  = land_mask_s3;
  assign msg_fsb_land_value = slot_land;

  assign msg_fsb_end_valid  = end_v_q[2];
  assign msg_fsb_end_ctx    = end_ctx_q[2];
  assign msg_fsb_end_count  = end_count_q[2];
  assign msg_fsb_end_flags  = end_flags_q[2];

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
  reg [OFG_TIME_W-1:0] pend_time_q;
  reg end_pend_q;
  reg [OFG_CTX_W-1:0] end_pend_ctx_q;
  reg end_pend_abort_q;

  wire bundle_busy = msg_ist_start_valid || msg_ist_key_valid || msg_ist_price_valid ||
                     msg_ist_size_valid || msg_ist_end_valid;
  wire bundle_load = alive_q && (!bundle_busy || ist_msg_ready);

  assign ist_free = !start_pend_q;
  assign ist_ok   = bundle_load && !(start_pend_q && (pend_ctx_q == cur_ctx));

  reg [OFG_FLAGS_W-1:0] start_flags;
  always @(*) begin
    start_flags                    = {OFG_FLAGS_W{1'b0}};
    start_flags[OFG_FLAG_NO_MODEL] = fire_class == CL_NO_MODEL;
    start_flags[OFG_FLAG_UNKNOWN]  = fire_class == CL_UNKNOWN;
    start_flags[OFG_FLAG_ABORT]    = fire_class == CL_ABORT;
  end

  wire [SUM_W-1:0] fire_summary = (fire_class == CL_NORMAL) ?
      summary[SUM_W*TYPES*mdl_msg_bank+SUM_W*fire_type+:SUM_W] : {SUM_W{1'b0}};
  wire start_v = start_pend_q || rec_fire;
  wire [OFG_CTX_W-1:0] start_ctx = start_pend_q ? pend_ctx_q : fsb_msg_alloc_ctx;
  wire start_bank = start_pend_q ? pend_bank_q : mdl_msg_bank;
  wire [OFG_FLAGS_W-1:0] start_flag_v = start_pend_q ? pend_flags_q : start_flags;
  wire [SUM_W-1:0] start_summary = start_pend_q ? pend_summary_q : fire_summary;
  wire [OFG_TIME_W-1:0] start_time = start_pend_q ? pend_time_q : rec_stamp[OFG_TIME_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_pend_q            <= 1'b0;
      pend_ctx_q              <= {OFG_CTX_W{1'b0}};
      pend_bank_q             <= 1'b0;
      pend_flags_q            <= {OFG_FLAGS_W{1'b0}};
      pend_summary_q          <= {SUM_W{1'b0}};
      pend_time_q             <= {OFG_TIME_W{1'b0}};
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
      msg_ist_start_time      <= start_time;
      msg_ist_key_valid       <= key_valid;
      msg_ist_key_ctx         <= cur_ctx;
      msg_ist_key             <= key;
      msg_ist_price_valid     <= price_valid;
      msg_ist_price_ctx       <= cur_ctx;
      msg_ist_price           <= price;
      msg_ist_size_valid      <= size_valid;
      msg_ist_size_ctx        <= cur_ctx;
      msg_ist_size            <= size;
      msg_ist_end_valid       <= end_pend_q;
      msg_ist_end_ctx         <= end_pend_ctx_q;
      msg_ist_end_abort       <= end_pend_abort_q;
      end_pend_q              <= end_valid;
      end_pend_ctx_q          <= end_ctx;
      end_pend_abort_q        <= end_flags[OFG_FLAG_ABORT];
    end else if (rec_fire) begin
      start_pend_q   <= 1'b1;
      pend_ctx_q     <= fsb_msg_alloc_ctx;
      pend_bank_q    <= mdl_msg_bank;
      pend_flags_q   <= start_flags;
      pend_summary_q <= fire_summary;
      pend_time_q    <= rec_stamp[OFG_TIME_W-1:0];
    end
  end

  // ==========================================================================
  // Statistics
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_csr_event <= 8'd0;
    end else begin
      msg_csr_event[EV_MESSAGE]  <= rec_fire;
      msg_csr_event[EV_UNKNOWN]  <= rec_fire && (fire_class == CL_UNKNOWN);
      msg_csr_event[EV_ABORT]    <= end_valid && end_flags[OFG_FLAG_ABORT];
      msg_csr_event[EV_NO_MODEL] <= rec_fire && (fire_class == CL_NO_MODEL);
      msg_csr_event[EV_ZERO]     <= ev_zero;
      msg_csr_event[EV_DATAGRAM] <= ev_datagram;
      msg_csr_event[EV_HELD]     <= ev_held;
      msg_csr_event[EV_STALL]    <= rx_msg_valid && !ready_q;
    end
  end

endmodule
