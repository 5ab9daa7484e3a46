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
    msg_fsb_ann_open,
    fsb_msg_ann_ready,
    msg_fsb_ann_ctx,
    msg_fsb_ann_now,
    msg_fsb_ann_wait,
    msg_fsb_ann_lane,
    msg_fsb_ann_rx,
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
  `include "ofg_msg_layout.vh"
  `include "ofg_image.vh"

  parameter integer LANDINGS = OFG_MSG_LAND;
  parameter integer TYPES = OFG_TYPES;

  // --------------------------------------------------------------------------
  // Local layout
  // --------------------------------------------------------------------------
  localparam integer TABLES = 2 * TYPES;

  // message classes
  localparam [1:0] CL_UNKNOWN = 2'd2;
  localparam [1:0] CL_NO_MODEL = 2'd3;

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
  output wire msg_fsb_ann_open;
  input wire fsb_msg_ann_ready;
  output wire [OFG_CTX_W-1:0] msg_fsb_ann_ctx;
  output wire [LANDINGS-1:0] msg_fsb_ann_now;
  output wire [LANDINGS-1:0] msg_fsb_ann_wait;
  output wire [3*LANDINGS-1:0] msg_fsb_ann_lane;
  output wire msg_fsb_ann_rx;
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
  output wire msg_ist_start_valid;
  output wire [OFG_CTX_W-1:0] msg_ist_start_ctx;
  output wire msg_ist_start_bank;
  output wire [OFG_FLAGS_W-1:0] msg_ist_start_flags;
  output wire msg_ist_start_has_key;
  output wire msg_ist_start_has_price;
  output wire msg_ist_start_has_size;
  output wire [OFG_DERIVED-1:0] msg_ist_start_dmask;
  output wire [OFG_DERIVED*OFG_FEAT_ID_W-1:0] msg_ist_start_dfeat;
  output wire [OFG_TIME_W-1:0] msg_ist_start_time;
  output wire msg_ist_key_valid;
  output wire [OFG_CTX_W-1:0] msg_ist_key_ctx;
  output wire [OFG_KEY_W-1:0] msg_ist_key;
  output wire msg_ist_price_valid;
  output wire [OFG_CTX_W-1:0] msg_ist_price_ctx;
  output wire [OFG_RAW_W-1:0] msg_ist_price;
  output wire msg_ist_size_valid;
  output wire [OFG_CTX_W-1:0] msg_ist_size_ctx;
  output wire [OFG_RAW_W-1:0] msg_ist_size;
  output wire msg_ist_end_valid;
  output wire [OFG_CTX_W-1:0] msg_ist_end_ctx;
  output wire msg_ist_end_abort;

  // profile writes
  input wire mdl_pw_valid;
  input wire [OFG_PW_TABLE_W-1:0] mdl_pw_table;
  input wire mdl_pw_bank;
  input wire [OFG_PW_ADDR_W-1:0] mdl_pw_addr;
  input wire [OFG_PW_DATA_W-1:0] mdl_pw_data;
  output wire msg_pw_ready;

  // statistics
  output wire [7:0] msg_csr_event;

  // ==========================================================================
  // Receive items and word ring
  // ==========================================================================
  // retain is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      OFG_GWORD_W-1:0] retain;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                         take_data;
  wire [      OFG_GWORD_W-1:0] wq_q;
  wire [    RING_WORDS*64-1:0] word_ring;
  wire [      OFG_GWORD_W-1:0] frame_word;
  wire [                 63:0] word_data;
  wire [                  3:0] word_bytes;
  wire                         word_last;
  wire                         word_avail;
  wire                         word_at_rx;
  wire                         word_first;
  wire [                  3:0] word_ring_bytes;
  wire                         cq_valid;
  wire                         cq_end;
  wire [      OFG_GWORD_W-1:0] cq_at;
  wire [      OFG_FRAME_W-1:0] cq_frame;
  wire                         cq_ok;
  wire [      OFG_STAMP_W-1:0] cq_stamp;
  wire [                 15:0] cq_length;
  wire                         cq_pop;

  // oldest words still needed
  wire                         need_valid;
  wire [      OFG_GWORD_W-1:0] need_word;
  wire                         head_valid;
  wire [      OFG_GWORD_W-1:0] head_word;
  wire                         rec_valid;
  wire [       OFG_GPOS_W-1:0] rec_bpos;
  wire                         hold_valid;
  wire [      OFG_GWORD_W-1:0] hold_word;

  // Words stay in the payload FIFO until ist has walked its memories after
  // reset, so no message takes a bank before the walk ends.
  reg  walked_q;
  wire receive_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walked_q <= 1'b0;
    end else if (ist_msg_ready) begin
      walked_q <= 1'b1;
    end
  end

  assign msg_rx_ready = receive_ready && walked_q;

  ofg_msg_receive u_receive (
      .clk       (clk),
      .rst_n     (rst_n),
      .rx_valid  (rx_msg_valid && walked_q),
      .rx_ready  (receive_ready),
      .rx_kind   (rx_msg_kind),
      .rx_data   (rx_msg_data),
      .rx_bytes  (rx_msg_bytes),
      .rx_last   (rx_msg_last),
      .rx_frame  (rx_msg_frame),
      .rx_ok     (rx_msg_ok),
      .take_data (take_data),
      .word_next (wq_q),
      .word_ring (word_ring),
      .frame_word(frame_word),
      .word_data (word_data),
      .word_bytes(word_bytes),
      .word_last (word_last),
      .word_avail(word_avail),
      .word_at_rx(word_at_rx),
      .word_first(word_first),
      .word_ring_bytes(word_ring_bytes),
      .cq_valid  (cq_valid),
      .cq_end    (cq_end),
      .cq_at     (cq_at),
      .cq_frame  (cq_frame),
      .cq_ok     (cq_ok),
      .cq_stamp  (cq_stamp),
      .cq_length (cq_length),
      .cq_pop    (cq_pop),
      .need_valid(need_valid),
      .need_word (need_word),
      .head_valid(head_valid),
      .head_word (head_word),
      .rec_valid (rec_valid),
      .rec_word  (rec_bpos[OFG_GPOS_W-1:3]),
      .hold_valid(hold_valid),
      .hold_word (hold_word),
      .retain    (retain)
  );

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
  wire rd_en0;
  wire rd_en1;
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
      .rd_en0      (rd_en0),
      .rd_en1      (rd_en1),
      .rd_addr0    (rd_addr0),
      .rd_addr1    (rd_addr1),
      .rd_row0     (rd_row0),
      .rd_row1     (rd_row1)
  );

  // ==========================================================================
  // Framing
  // ==========================================================================
  wire                   rec_fire;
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
  wire [            3:0] cut_step;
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
      .cut_step     (cut_step),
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
  wire [       ROW_PTR_W-1:0] cur_row;
  wire [         RING_ROWS-1:0] cur_row_hot;
  wire [                 7:0] cur_lane_hot;
  wire [          ROWS_W-1:0] cur_rows;
  wire [ OFG_TPL_COUNT_W-1:0] cur_landed;
  wire [     OFG_FRAME_W-1:0] cur_frame;
  wire                        cur_ok;
  wire [     OFG_GWORD_W-1:0] cur_word;
  wire                        walk_step;
  wire                        walk_done;
  wire [             P_W-1:0] walk_p;
  wire [ OFG_TPL_COUNT_W-1:0] walk_landed;
  wire [       ROW_PTR_W-1:0] walk_row;
  wire [       RING_ROWS-1:0] walk_row_hot;
  wire [                 7:0] walk_lane_hot;
  wire [       ROW_PTR_W-1:0] row_free;
  wire [8*OFG_LIST_ROW_W-1:0] rows;
  wire [       ROW_PTR_W-1:0] row_written;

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
      .cut_step      (cut_step),
      .info_count    (info_count),
      .info_start    (info_start),
      .rd_en0        (rd_en0),
      .rd_en1        (rd_en1),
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
      .cur_row       (cur_row),
      .cur_row_hot   (cur_row_hot),
      .cur_lane_hot  (cur_lane_hot),
      .cur_rows      (cur_rows),
      .cur_landed    (cur_landed),
      .cur_frame     (cur_frame),
      .cur_ok        (cur_ok),
      .cur_word      (cur_word),
      .walk_step     (walk_step),
      .walk_done     (walk_done),
      .walk_p        (walk_p),
      .walk_landed   (walk_landed),
      .walk_row      (walk_row),
      .walk_row_hot  (walk_row_hot),
      .walk_lane_hot (walk_lane_hot),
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
  // The whole announce stays inside for the table reads and the checker.
  // fsb rebuilds it from the split and the rx byte count.
  wire                           msg_fsb_ann_valid;
  wire [           LANDINGS-1:0] msg_fsb_ann_mask;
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
  wire                           ev_held;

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
      .cur_row    (cur_row),
      .cur_row_hot(cur_row_hot),
      .cur_lane_hot(cur_lane_hot),
      .cur_rows   (cur_rows),
      .cur_landed (cur_landed),
      .cur_word   (cur_word),
      .rows       (rows),
      .row_written(row_written),
      .walk_step  (walk_step),
      .walk_done  (walk_done),
      .walk_p     (walk_p),
      .walk_landed(walk_landed),
      .walk_row   (walk_row),
      .walk_row_hot(walk_row_hot),
      .walk_lane_hot(walk_lane_hot),
      .row_free   (row_free),
      .word_ring  (word_ring),
      .word_next  (wq_q),
      .rx_data    (rx_msg_data),
      .avail_word (frame_word),
      .avail_valid(word_avail),
      .avail_bytes(word_bytes),
      .avail_at_rx(word_at_rx),
      .avail_first(word_first),
      .avail_ring_bytes(word_ring_bytes),
      .ann_ready  (fsb_msg_ann_ready),
      .ist_ok     (ist_ok),
      .ends_idle  (ends_idle),
      .ann_valid  (msg_fsb_ann_valid),
      .ann_ctx    (msg_fsb_ann_ctx),
      .ann_mask   (msg_fsb_ann_mask),
      .ann_open   (msg_fsb_ann_open),
      .ann_now    (msg_fsb_ann_now),
      .ann_wait   (msg_fsb_ann_wait),
      .ann_lane   (msg_fsb_ann_lane),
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

  assign msg_fsb_ann_rx    = take_data;
  assign msg_fsb_eof_frame = cur_frame;
  assign msg_fsb_eof_ok    = cur_ok;

  // ==========================================================================
  // Quantizers
  // ==========================================================================
  wire [LANDINGS*OFG_FEAT_W-1:0] slot_land;

  // A table is read only for a field that can land in this beat. The announce
  // valid is left out, because its output path is the longest of the unit and
  // a read that is not used does no harm.
  wire [LANDINGS-1:0] slot_read = {LANDINGS{fsb_msg_ann_ready}} & msg_fsb_ann_mask & ~slot_const;

  genvar g;
  generate
    for (g = 0; g < LANDINGS; g = g + 1) begin : g_quant
      ofg_msg_quant u_quant (
          .clk     (clk),
          .pw_we   (quant_we),
          .pw_bank (quant_bank),
          .pw_feat (quant_feat),
          .pw_data (quant_data),
          .read    (slot_read[g]),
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
  // Output stages
  // ==========================================================================
  ofg_msg_output #(
      .LANDINGS(LANDINGS),
      .TYPES   (TYPES)
  ) u_output (
      .clk                (clk),
      .rst_n              (rst_n),
      .ann_valid          (msg_fsb_ann_valid),
      .ann_ready          (fsb_msg_ann_ready),
      .ann_ctx            (msg_fsb_ann_ctx),
      .ann_mask           (msg_fsb_ann_mask),
      .land_valid         (msg_fsb_land_valid),
      .land_ctx           (msg_fsb_land_ctx),
      .land_mask          (msg_fsb_land_mask),
      .end_valid          (end_valid),
      .end_ctx            (end_ctx),
      .end_count          (end_count),
      .end_flags          (end_flags),
      .ends_idle          (ends_idle),
      .fsb_end_valid      (msg_fsb_end_valid),
      .fsb_end_ctx        (msg_fsb_end_ctx),
      .fsb_end_count      (msg_fsb_end_count),
      .fsb_end_flags      (msg_fsb_end_flags),
      .rec_fire           (rec_fire),
      .rec_time           (rec_stamp[OFG_TIME_W-1:0]),
      .fire_class         (fire_class),
      .fire_type          (fire_type),
      .summary            (summary),
      .bank               (mdl_msg_bank),
      .alloc_ctx          (fsb_msg_alloc_ctx),
      .cur_ctx            (cur_ctx),
      .key_valid          (key_valid),
      .key                (key),
      .price_valid        (price_valid),
      .price              (price),
      .size_valid         (size_valid),
      .size               (size),
      .ist_ready          (ist_msg_ready),
      .ist_free           (ist_free),
      .ist_ok             (ist_ok),
      .ist_start_valid    (msg_ist_start_valid),
      .ist_start_ctx      (msg_ist_start_ctx),
      .ist_start_bank     (msg_ist_start_bank),
      .ist_start_flags    (msg_ist_start_flags),
      .ist_start_has_key  (msg_ist_start_has_key),
      .ist_start_has_price(msg_ist_start_has_price),
      .ist_start_has_size (msg_ist_start_has_size),
      .ist_start_dmask    (msg_ist_start_dmask),
      .ist_start_dfeat    (msg_ist_start_dfeat),
      .ist_start_time     (msg_ist_start_time),
      .ist_key_valid      (msg_ist_key_valid),
      .ist_key_ctx        (msg_ist_key_ctx),
      .ist_key            (msg_ist_key),
      .ist_price_valid    (msg_ist_price_valid),
      .ist_price_ctx      (msg_ist_price_ctx),
      .ist_price          (msg_ist_price),
      .ist_size_valid     (msg_ist_size_valid),
      .ist_size_ctx       (msg_ist_size_ctx),
      .ist_size           (msg_ist_size),
      .ist_end_valid      (msg_ist_end_valid),
      .ist_end_ctx        (msg_ist_end_ctx),
      .ist_end_abort      (msg_ist_end_abort),
      .rx_valid           (rx_msg_valid),
      .rx_ready           (msg_rx_ready),
      .ev_zero            (ev_zero),
      .ev_datagram        (ev_datagram),
      .ev_held            (ev_held),
      .csr_event          (msg_csr_event)
  );

  assign msg_fsb_land_value = slot_land;

endmodule
