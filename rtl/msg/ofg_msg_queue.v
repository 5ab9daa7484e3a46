// ============================================================================
// ofg_msg_queue.v
// Message start, message queue and landing list loader
// ============================================================================

module ofg_msg_queue (
    clk,
    rst_n,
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
    new_valid,
    new_type0,
    new_type1,
    eof_valid,
    eof_take,
    eof_frame,
    eof_ok,
    eof_word,
    cut_valid,
    cut_end,
    cut_step,
    info_count,
    info_start,
    rd_en0,
    rd_en1,
    rd_addr0,
    rd_addr1,
    rd_row0,
    rd_row1,
    alloc_valid,
    alloc_ready,
    alloc_ctx,
    mdl_bank,
    mdl_bank_valid,
    ist_free,
    fire_class,
    fire_type,
    cur_valid,
    cur_eof,
    cur_ctx,
    cur_bank,
    cur_class,
    cur_epos,
    cur_cut,
    cur_p,
    cur_pend,
    cur_rb,
    cur_row,
    cur_row_hot,
    cur_lane_hot,
    cur_rows,
    cur_landed,
    cur_frame,
    cur_ok,
    cur_word,
    walk_step,
    walk_done,
    walk_p,
    walk_landed,
    walk_row,
    walk_row_hot,
    walk_lane_hot,
    row_free,
    rows,
    row_written,
    head_valid,
    head_word
);

  `include "ofg_params.vh"
  `include "ofg_msg_layout.vh"

  parameter integer TYPES = OFG_TYPES;

  // --------------------------------------------------------------------------
  // Local layout
  // --------------------------------------------------------------------------
  localparam integer TABLES = 2 * TYPES;
  localparam integer MQ_DEPTH = 4;
  localparam integer MQ_W = 2;
  localparam integer JOB_DEPTH = 4;
  localparam integer JOB_W = 2;

  // message classes
  localparam [1:0] CL_NORMAL = 2'd0;
  localparam [1:0] CL_ABORT = 2'd1;
  localparam [1:0] CL_UNKNOWN = 2'd2;
  localparam [1:0] CL_NO_MODEL = 2'd3;

  input wire clk;
  input wire rst_n;

  // record from the framer
  input wire rec_valid;
  output wire rec_fire;
  input wire [OFG_GPOS_W-1:0] rec_bpos;
  input wire [OFG_GPOS_W-1:0] rec_epos;
  input wire [1:0] rec_hit;
  input wire [OFG_TYPE_W-1:0] rec_type0;
  input wire [OFG_TYPE_W-1:0] rec_type1;
  input wire [1:0] rec_fits;
  input wire rec_short;
  input wire rec_over;
  input wire rec_cut;
  input wire new_valid;
  input wire [OFG_TYPE_W-1:0] new_type0;
  input wire [OFG_TYPE_W-1:0] new_type1;

  // frame end from the framer
  input wire eof_valid;
  output wire eof_take;
  input wire [OFG_FRAME_W-1:0] eof_frame;
  input wire eof_ok;
  input wire [OFG_GWORD_W-1:0] eof_word;

  // datagram end
  input wire cut_valid;
  input wire [OFG_GPOS_W-1:0] cut_end;
  input wire [3:0] cut_step;

  // tables
  input wire [TABLES*OFG_TPL_COUNT_W-1:0] info_count;
  input wire [TABLES*START_W-1:0] info_start;
  output wire rd_en0;
  output wire rd_en1;
  output reg [RAM_ADDR_W-1:0] rd_addr0;
  output reg [RAM_ADDR_W-1:0] rd_addr1;
  input wire [OFG_LIST_ROW_W-1:0] rd_row0;
  input wire [OFG_LIST_ROW_W-1:0] rd_row1;

  // context and bank
  output wire alloc_valid;
  input wire alloc_ready;
  input wire [OFG_CTX_W-1:0] alloc_ctx;
  input wire mdl_bank;
  input wire mdl_bank_valid;
  input wire ist_free;
  output wire [1:0] fire_class;
  output wire [OFG_TYPE_W-1:0] fire_type;

  // message under walk
  output reg cur_valid;
  output reg cur_eof;
  output reg [OFG_CTX_W-1:0] cur_ctx;
  output reg cur_bank;
  output reg [1:0] cur_class;
  output reg [OFG_GPOS_W-1:0] cur_epos;
  output reg cur_cut;
  output reg [P_W-1:0] cur_p;
  output reg [P_W-1:0] cur_pend;
  output reg [ROW_PTR_W-1:0] cur_rb;
  output reg [ROW_PTR_W-1:0] cur_row;
  output reg [RING_ROWS-1:0] cur_row_hot;
  output reg [7:0] cur_lane_hot;
  output reg [ROWS_W-1:0] cur_rows;
  output reg [OFG_TPL_COUNT_W-1:0] cur_landed;
  output reg [OFG_FRAME_W-1:0] cur_frame;
  output reg cur_ok;
  output reg [OFG_GWORD_W-1:0] cur_word;
  input wire walk_step;
  input wire walk_done;
  input wire [P_W-1:0] walk_p;
  input wire [OFG_TPL_COUNT_W-1:0] walk_landed;
  input wire [ROW_PTR_W-1:0] walk_row;
  input wire [RING_ROWS-1:0] walk_row_hot;
  input wire [7:0] walk_lane_hot;
  input wire [ROW_PTR_W-1:0] row_free;

  // row ring
  output wire [RING_ROWS*OFG_LIST_ROW_W-1:0] rows;
  output wire [ROW_PTR_W-1:0] row_written;

  // oldest queued record, for the word ring
  output wire head_valid;
  output wire [OFG_GWORD_W-1:0] head_word;

  // ==========================================================================
  // Start classification
  // ==========================================================================
  // rows touched by count entries from entry first of the first row
  function automatic [ROWS_W-1:0] row_count;
    input [OFG_TPL_COUNT_W-1:0] count;
    input [2:0] first;
    // only the row part of the rounded span is used
    /* verilator lint_off UNUSEDSIGNAL */
    reg [P_W-1:0] span;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      span = {3'd0, first} + count + 6'd7;
      row_count = span[P_W-1:3];
    end
  endfunction

  wire [OFG_TPL_COUNT_W-1:0] count0 = info_count[OFG_TPL_COUNT_W*rec_type0+:OFG_TPL_COUNT_W];
  wire [OFG_TPL_COUNT_W-1:0] count1 = info_count[OFG_TPL_COUNT_W*TYPES+OFG_TPL_COUNT_W*rec_type1+:OFG_TPL_COUNT_W];
  wire [START_W-1:0] start0 = info_start[START_W*rec_type0+:START_W];
  wire [START_W-1:0] start1 = info_start[START_W*TYPES+START_W*rec_type1+:START_W];
  wire [ROWS_W-1:0] rows0 = rec_hit[0] ? row_count(count0, start0[2:0]) : {ROWS_W{1'b0}};
  wire [ROWS_W-1:0] rows1 = rec_hit[1] ? row_count(count1, start1[2:0]) : {ROWS_W{1'b0}};
  wire [ROWS_W-1:0] rows_worst = (rows0 > rows1) ? rows0 : rows1;

  wire hit = mdl_bank ? rec_hit[1] : rec_hit[0];
  wire fits = mdl_bank ? rec_fits[1] : rec_fits[0];
  wire [OFG_TYPE_W-1:0] type_sel = mdl_bank ? rec_type1 : rec_type0;
  wire [START_W-1:0] start_sel = mdl_bank ? start1 : start0;

  reg [1:0] class_sel;
  always @(*) begin
    if (!mdl_bank_valid) begin
      class_sel = CL_NO_MODEL;
    end else if (rec_short) begin
      class_sel = CL_ABORT;
    end else if (!hit) begin
      class_sel = CL_UNKNOWN;
    end else if (rec_over || !fits) begin
      class_sel = CL_ABORT;
    end else begin
      class_sel = CL_NORMAL;
    end
  end

  // rows per bank from the record, so the late bank only selects
  wire normal0 = !rec_short && rec_hit[0] && !rec_over && rec_fits[0];
  wire normal1 = !rec_short && rec_hit[1] && !rec_over && rec_fits[1];
  wire [ROWS_W-1:0] rows_normal0 = normal0 ? row_count(count0, start0[2:0]) : {ROWS_W{1'b0}};
  wire [ROWS_W-1:0] rows_normal1 = normal1 ? row_count(count1, start1[2:0]) : {ROWS_W{1'b0}};
  wire [ROWS_W-1:0] rows_sel = !mdl_bank_valid ? {ROWS_W{1'b0}} : mdl_bank ? rows_normal1 : rows_normal0;
  wire [P_W-1:0] p_first0 = {3'd0, start0[2:0]};
  wire [P_W-1:0] p_first1 = {3'd0, start1[2:0]};
  wire [P_W-1:0] p_first = {3'd0, start_sel[2:0]};
  wire [P_W-1:0] p_end0 = normal0 ? p_first0 + count0 : p_first0;
  wire [P_W-1:0] p_end1 = normal1 ? p_first1 + count1 : p_first1;
  wire [P_W-1:0] p_end = !mdl_bank_valid ? p_first : mdl_bank ? p_end1 : p_end0;

  // row counts per bank for the loader and the row pointer
  wire [ROWS_W-1:0] rows_rest0 = rows_normal0 - 3'd2;
  wire [ROWS_W-1:0] rows_rest1 = rows_normal1 - 3'd2;
  wire rows_any = mdl_bank_valid && (mdl_bank ? (rows_normal1 != 3'd0) : (rows_normal0 != 3'd0));
  wire rows_more = mdl_bank_valid && (mdl_bank ? (rows_normal1 > 3'd1) : (rows_normal0 > 3'd1));
  wire rows_few = !mdl_bank_valid || (mdl_bank ? (rows_normal1 < 3'd3) : (rows_normal0 < 3'd3));
  wire [ROWS_W-1:0] rows_rest = !mdl_bank_valid ? 3'd6 : mdl_bank ? rows_rest1 : rows_rest0;

  assign fire_class = class_sel;
  assign fire_type  = type_sel;

  // ==========================================================================
  // Space and start
  // ==========================================================================
  reg [ROW_PTR_W-1:0] alloc_ptr_q;
  reg [MQ_W:0] mq_count_q;
  wire [ROW_PTR_W-1:0] rows_held = alloc_ptr_q - row_free;
  wire [ROW_PTR_W-1:0] alloc_ptr0 = alloc_ptr_q + {1'b0, rows_normal0};
  wire [ROW_PTR_W-1:0] alloc_ptr1 = alloc_ptr_q + {1'b0, rows_normal1};
  wire [ROW_PTR_W-1:0] alloc_ptr_next = !mdl_bank_valid ? alloc_ptr_q : mdl_bank ? alloc_ptr1 : alloc_ptr0;
  wire [ROW_PTR_W:0] rows_open = RING_ROWS[ROW_PTR_W:0] - {1'b0, rows_held};
  wire row_space = {2'd0, rows_worst} <= rows_open;
  wire mq_space = mq_count_q != MQ_DEPTH[MQ_W:0];
  wire job_space;

  assign alloc_valid = rec_valid && mq_space && job_space && row_space && ist_free;
  assign rec_fire    = alloc_valid && alloc_ready;
  assign eof_take    = eof_valid && mq_space;

  // ==========================================================================
  // Record layout
  // ==========================================================================
  localparam integer R_EOF = 0;
  localparam integer R_CTX = 1;
  localparam integer R_BANK = R_CTX + OFG_CTX_W;
  localparam integer R_CLASS = R_BANK + 1;
  localparam integer R_EPOS = R_CLASS + 2;
  localparam integer R_CUT = R_EPOS + OFG_GPOS_W;
  localparam integer R_P = R_CUT + 1;
  localparam integer R_PEND = R_P + P_W;
  localparam integer R_RB = R_PEND + P_W;
  localparam integer R_ROWS = R_RB + ROW_PTR_W;
  localparam integer R_FRAME = R_ROWS + ROWS_W;
  localparam integer R_OK = R_FRAME + OFG_FRAME_W;
  localparam integer R_WORD = R_OK + 1;
  localparam integer R_W = R_WORD + OFG_GWORD_W;

  // (at - (word start + step)) mod 2^15 lies in 1 .. 2^14-1, from gap = at - word start
  function automatic gap_past;
    input [OFG_GPOS_W-1:0] gap;
    input [3:0] step;
    begin
      gap_past = ((gap[OFG_GPOS_W-1:4] != 11'd0) || (gap[3:0] > step)) &&
                 (!gap[OFG_GPOS_W-1] || ((gap[OFG_GPOS_W-2:4] == 10'd0) && (gap[3:0] < step)));
    end
  endfunction

  // A record past the datagram end is shortened to it. The datagram end is
  // the framer's word start plus a late byte count, so the distance to the
  // word start is taken first and only the count is compared late.
  wire [OFG_GPOS_W-1:0] cut_word = {eof_word, 3'd0};

  function automatic [R_W-1:0] shorten;
    input [R_W-1:0] record;
    input apply;
    input [OFG_GPOS_W-1:0] limit;
    input [OFG_GPOS_W-1:0] word;
    input [3:0] step;
    begin
      shorten = record;
      if (apply && !record[R_EOF] && gap_past(record[R_EPOS+:OFG_GPOS_W] - word, step)) begin
        shorten[R_EPOS+:OFG_GPOS_W] = limit;
        shorten[R_CUT] = 1'b1;
      end
    end
  endfunction

  reg [R_W-1:0] start_record;
  reg [R_W-1:0] eof_record;
  wire push = rec_fire || eof_take;

  always @(*) begin
    eof_record = {R_W{1'b0}};
    eof_record[R_EOF] = 1'b1;
    eof_record[R_FRAME+:OFG_FRAME_W] = eof_frame;
    eof_record[R_OK] = eof_ok;
    eof_record[R_WORD+:OFG_GWORD_W] = eof_word;

    start_record = {R_W{1'b0}};
    start_record[R_CTX+:OFG_CTX_W] = alloc_ctx;
    start_record[R_BANK] = mdl_bank;
    start_record[R_CLASS+:2] = class_sel;
    start_record[R_EPOS+:OFG_GPOS_W] = rec_epos;
    start_record[R_CUT] = rec_cut;
    start_record[R_P+:P_W] = p_first;
    start_record[R_PEND+:P_W] = p_end;
    start_record[R_RB+:ROW_PTR_W] = alloc_ptr_q;
    start_record[R_ROWS+:ROWS_W] = rows_sel;
    start_record[R_WORD+:OFG_GWORD_W] = rec_bpos[OFG_GPOS_W-1:3];
  end

  // A frame end record is never shortened, so the late eof_take selects
  // after the shortening of the start record.
  wire [R_W-1:0] push_record = eof_take ? eof_record :
                               shorten(start_record, cut_valid, cut_end, cut_word, cut_step);

  // ==========================================================================
  // Message queue and current message
  // ==========================================================================
  reg [R_W-1:0] mq_q[0:MQ_DEPTH-1];
  reg [MQ_W-1:0] mq_head_q;
  reg [MQ_W-1:0] mq_tail_q;

  wire cur_free = !cur_valid || walk_done;
  wire mq_empty = mq_count_q == {(MQ_W + 1) {1'b0}};
  wire take_head = cur_free && !mq_empty;
  wire take_push = cur_free && mq_empty && push;
  wire mq_push = push && !take_push;
  wire [R_W-1:0] head_record = mq_q[mq_head_q];
  // push_record is already shortened, and a second shorten leaves it as is
  wire [R_W-1:0] head_short = shorten(head_record, cut_valid, cut_end, cut_word, cut_step);
  wire [R_W-1:0] next_record = take_head ? head_short : push_record;

  // the late start and push only select the next count
  wire [MQ_W:0] mq_count_up = mq_count_q + 1'b1;
  wire [MQ_W:0] mq_count_down = mq_count_q - 1'b1;
  wire [MQ_W:0] mq_count_next = (mq_push == take_head) ? mq_count_q :
                                mq_push ? mq_count_up : mq_count_down;

  assign head_valid = !mq_empty;
  assign head_word  = head_record[R_WORD+:OFG_GWORD_W];

  integer q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mq_head_q  <= {MQ_W{1'b0}};
      mq_tail_q  <= {MQ_W{1'b0}};
      mq_count_q <= {(MQ_W + 1) {1'b0}};
    end else begin
      if (mq_push) begin
        mq_tail_q <= mq_tail_q + 1'b1;
      end
      if (take_head) begin
        mq_head_q <= mq_head_q + 1'b1;
      end
      mq_count_q <= mq_count_next;
    end
  end

  always @(posedge clk) begin
    for (q = 0; q < MQ_DEPTH; q = q + 1) begin
      if (mq_push && (mq_tail_q == q[MQ_W-1:0])) begin
        mq_q[q] <= push_record;
      end else begin
        mq_q[q] <= shorten(mq_q[q], cut_valid, cut_end, cut_word, cut_step);
      end
    end
  end

  wire cur_short = cut_valid && !cur_eof && gap_past(cur_epos - cut_word, cut_step);

  // Row of entry cur_p, with one-hot copies for the feature id select. The
  // row and its copies are formed for every record that can start, and the
  // late start select picks one. Shortening leaves these fields alone.
  wire [ROW_PTR_W-1:0] head_row = head_record[R_RB+:ROW_PTR_W] + {1'b0, head_record[R_P+3+:3]};
  wire [ROW_PTR_W-1:0] start_row = start_record[R_RB+:ROW_PTR_W] + {1'b0, start_record[R_P+3+:3]};
  wire [ROW_PTR_W-1:0] eof_row = eof_record[R_RB+:ROW_PTR_W] + {1'b0, eof_record[R_P+3+:3]};
  wire [RING_ROWS-1:0] head_row_hot = {{(RING_ROWS - 1) {1'b0}}, 1'b1} << head_row[2:0];
  wire [RING_ROWS-1:0] start_row_hot = {{(RING_ROWS - 1) {1'b0}}, 1'b1} << start_row[2:0];
  wire [RING_ROWS-1:0] eof_row_hot = {{(RING_ROWS - 1) {1'b0}}, 1'b1} << eof_row[2:0];
  wire [7:0] head_lane_hot = 8'd1 << head_record[R_P+:3];
  wire [7:0] start_lane_hot = 8'd1 << start_sel[2:0];
  wire [7:0] eof_lane_hot = 8'd1 << eof_record[R_P+:3];

  wire [ROW_PTR_W-1:0] next_row = take_head ? head_row : eof_take ? eof_row : start_row;
  wire [RING_ROWS-1:0] next_row_hot = take_head ? head_row_hot : eof_take ? eof_row_hot : start_row_hot;
  wire [7:0] next_lane_hot = take_head ? head_lane_hot : eof_take ? eof_lane_hot : start_lane_hot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_row      <= {ROW_PTR_W{1'b0}};
      cur_row_hot  <= {{(RING_ROWS - 1) {1'b0}}, 1'b1};
      cur_lane_hot <= 8'd1;
    end else if (cur_free) begin
      cur_row      <= next_row;
      cur_row_hot  <= next_row_hot;
      cur_lane_hot <= next_lane_hot;
    end else if (walk_step) begin
      cur_row      <= walk_row;
      cur_row_hot  <= walk_row_hot;
      cur_lane_hot <= walk_lane_hot;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid  <= 1'b0;
      cur_eof    <= 1'b0;
      cur_class  <= CL_NORMAL;
      cur_epos   <= {OFG_GPOS_W{1'b0}};
      cur_cut    <= 1'b0;
      cur_p      <= {P_W{1'b0}};
      cur_pend   <= {P_W{1'b0}};
      cur_rb     <= {ROW_PTR_W{1'b0}};
      cur_rows   <= {ROWS_W{1'b0}};
      cur_landed <= {OFG_TPL_COUNT_W{1'b0}};
      cur_word   <= {OFG_GWORD_W{1'b0}};
    end else if (cur_free) begin
      cur_valid  <= take_head || take_push;
      cur_eof    <= next_record[R_EOF];
      cur_class  <= next_record[R_CLASS+:2];
      cur_epos   <= next_record[R_EPOS+:OFG_GPOS_W];
      cur_cut    <= next_record[R_CUT];
      cur_p      <= next_record[R_P+:P_W];
      cur_pend   <= next_record[R_PEND+:P_W];
      cur_rb     <= next_record[R_RB+:ROW_PTR_W];
      cur_rows   <= next_record[R_ROWS+:ROWS_W];
      cur_landed <= {OFG_TPL_COUNT_W{1'b0}};
      cur_word   <= next_record[R_WORD+:OFG_GWORD_W];
    end else begin
      if (walk_step) begin
        cur_p      <= walk_p;
        cur_landed <= walk_landed;
      end
      if (cur_short) begin
        cur_epos <= cut_end;
        cur_cut  <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (cur_free) begin
      cur_ctx   <= next_record[R_CTX+:OFG_CTX_W];
      cur_bank  <= next_record[R_BANK];
      cur_frame <= next_record[R_FRAME+:OFG_FRAME_W];
      cur_ok    <= next_record[R_OK];
    end
  end

  // ==========================================================================
  // List loader
  // ==========================================================================
  // Rows are read one per cycle in start order. While the loader has no
  // work it reads the first row of the record waiting to start, so a record
  // that starts with the loader idle has that row in hand in its start cycle.
  reg job_bank_q[0:JOB_DEPTH-1];
  reg [OFG_TYPE_W-1:0] job_type_q[0:JOB_DEPTH-1];
  reg [1:0] job_row_q[0:JOB_DEPTH-1];
  reg [ROWS_W-1:0] job_left_q[0:JOB_DEPTH-1];
  reg [OFG_GPOS_W-1:0] job_bpos_q[0:JOB_DEPTH-1];
  reg [JOB_W-1:0] job_head_q;
  reg [JOB_W-1:0] job_tail_q;
  reg [JOB_W:0] job_count_q;
  reg read_valid_q;
  reg read_bank_q;
  reg [OFG_GPOS_W-1:0] read_bpos_q;
  reg early_q;

  wire job_busy = job_count_q != {(JOB_W + 1) {1'b0}};
  assign job_space = job_count_q != JOB_DEPTH[JOB_W:0];
  wire fast = rec_fire && early_q && !job_busy && rows_any;
  wire fast_more = fast && rows_more;
  wire job_push = rec_fire && rows_any && !(fast && rows_few);
  wire job_pop = job_busy && (job_left_q[job_head_q] == 3'd1);

  wire [1:0] first_row = start_sel[4:3];
  wire [1:0] fast_row = mdl_bank ? start1[4:3] + 2'd2 : start0[4:3] + 2'd2;
  wire [1:0] early_row0 = new_valid ? info_start[START_W*new_type0+3+:2] : start0[4:3];
  wire [1:0] early_row1 = new_valid ? info_start[START_W*TYPES+START_W*new_type1+3+:2] : start1[4:3];
  wire early_read = !job_busy && !fast_more && (new_valid || (rec_valid && !rec_fire));

  // The job and waiting record addresses come from registers. A record
  // made this cycle and a fast start arrive late, so they select last.
  wire [RAM_ADDR_W-1:0] job_addr = {job_type_q[job_head_q], job_row_q[job_head_q]};
  wire [RAM_ADDR_W-1:0] wait_addr0 = job_busy ? job_addr : {rec_type0, start0[4:3]};
  wire [RAM_ADDR_W-1:0] wait_addr1 = job_busy ? job_addr : {rec_type1, start1[4:3]};
  wire [RAM_ADDR_W-1:0] fast_addr0 = {rec_type0, start0[4:3] + 2'd1};
  wire [RAM_ADDR_W-1:0] fast_addr1 = {rec_type1, start1[4:3] + 2'd1};
  wire new_read = new_valid && !job_busy && !fast_more;

  always @(*) begin
    if (new_read) begin
      rd_addr0 = {new_type0, early_row0};
      rd_addr1 = {new_type1, early_row1};
    end else if (fast_more) begin
      rd_addr0 = fast_addr0;
      rd_addr1 = fast_addr1;
    end else begin
      rd_addr0 = wait_addr0;
      rd_addr1 = wait_addr1;
    end
  end

  integer w;

  // A row read serves the next cycle. The head job needs its own bank only.
  // Without a job, a waiting or new record can start in that cycle on either
  // bank, so both are read.
  wire job_bank = job_bank_q[job_head_q];
  wire wait_read = rec_valid || new_valid;

  assign rd_en0 = job_busy ? !job_bank : wait_read;
  assign rd_en1 = job_busy ? job_bank : wait_read;

  // the late push only selects the next count
  wire [JOB_W:0] job_count_up = job_count_q + 1'b1;
  wire [JOB_W:0] job_count_down = job_count_q - 1'b1;
  wire [JOB_W:0] job_count_next = (job_push == job_pop) ? job_count_q :
                                  job_push ? job_count_up : job_count_down;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_head_q   <= {JOB_W{1'b0}};
      job_tail_q   <= {JOB_W{1'b0}};
      job_count_q  <= {(JOB_W + 1) {1'b0}};
      read_valid_q <= 1'b0;
      early_q      <= 1'b0;
    end else begin
      read_valid_q <= job_busy || fast_more;
      early_q      <= early_read;
      if (job_pop) begin
        job_head_q <= job_head_q + 1'b1;
      end
      if (job_push) begin
        job_tail_q <= job_tail_q + 1'b1;
      end
      job_count_q <= job_count_next;
    end
  end

  always @(posedge clk) begin
    read_bank_q <= job_busy ? job_bank : mdl_bank;
    read_bpos_q <= job_busy ? job_bpos_q[job_head_q] : rec_bpos;
  end

  always @(posedge clk) begin
    for (w = 0; w < JOB_DEPTH; w = w + 1) begin
      if (job_push && (job_tail_q == w[JOB_W-1:0])) begin
        job_bank_q[w] <= mdl_bank;
        job_type_q[w] <= type_sel;
        job_row_q[w]  <= fast ? fast_row : first_row;
        job_left_q[w] <= fast ? rows_rest : rows_sel;
        job_bpos_q[w] <= rec_bpos;
      end else if (job_busy && (job_head_q == w[JOB_W-1:0])) begin
        job_row_q[w]  <= job_row_q[w] + 2'd1;
        job_left_q[w] <= job_left_q[w] - 3'd1;
      end
    end
  end

  // ==========================================================================
  // Row ring
  // ==========================================================================
  // A field's last body byte becomes its position in the word stream.
  function automatic [OFG_LIST_ROW_W-1:0] place;
    input [OFG_LIST_ROW_W-1:0] row;
    input [OFG_GPOS_W-1:0] bpos;
    reg [OFG_LIST_W-1:0] entry;
    integer i;
    begin
      place = row;
      for (i = 0; i < OFG_LIST_ROW; i = i + 1) begin
        entry = row[OFG_LIST_W*i+:OFG_LIST_W];
        if (!entry[OFG_LIST_CONST_BIT]) begin
          place[OFG_LIST_W*i+:16] = {1'b0, bpos + entry[OFG_GPOS_W-1:0]};
        end
      end
    end
  endfunction

  reg [OFG_LIST_ROW_W-1:0] ring_q[0:RING_ROWS-1];
  reg [ROW_PTR_W-1:0] write_ptr_q;

  wire row_write = read_valid_q || fast;
  wire write_bank = read_valid_q ? read_bank_q : mdl_bank;
  wire [OFG_GPOS_W-1:0] write_bpos = read_valid_q ? read_bpos_q : rec_bpos;

  // Both banks are placed and the bank picks the result, because mdl_bank
  // arrives late and the position adders would otherwise wait for it.
  wire [OFG_LIST_ROW_W-1:0] placed0 = place(rd_row0, write_bpos);
  wire [OFG_LIST_ROW_W-1:0] placed1 = place(rd_row1, write_bpos);
  wire [OFG_LIST_ROW_W-1:0] write_row = write_bank ? placed1 : placed0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= {ROW_PTR_W{1'b0}};
      alloc_ptr_q <= {ROW_PTR_W{1'b0}};
    end else begin
      if (row_write) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (rec_fire) begin
        alloc_ptr_q <= alloc_ptr_next;
      end
    end
  end

  always @(posedge clk) begin
    if (row_write) begin
      ring_q[write_ptr_q[2:0]] <= write_row;
    end
  end

  genvar g;
  generate
    for (g = 0; g < RING_ROWS; g = g + 1) begin : g_rows
      assign rows[OFG_LIST_ROW_W*g+:OFG_LIST_ROW_W] = ring_q[g];
    end
  endgenerate

  assign row_written = write_ptr_q;

endmodule
