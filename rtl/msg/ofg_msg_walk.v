// ============================================================================
// ofg_msg_walk.v
// Landing list walk, field select and landing beats
// ============================================================================

module ofg_msg_walk (
    clk,
    rst_n,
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
    cur_word,
    rows,
    row_written,
    walk_step,
    walk_done,
    walk_p,
    walk_landed,
    walk_row,
    walk_row_hot,
    walk_lane_hot,
    row_free,
    word_ring,
    word_next,
    rx_data,
    avail_word,
    avail_valid,
    avail_bytes,
    avail_at_rx,
    avail_first,
    avail_ring_bytes,
    ann_ready,
    ist_ok,
    ends_idle,
    ann_valid,
    ann_ctx,
    ann_mask,
    ann_open,
    ann_now,
    ann_wait,
    ann_lane,
    ann_feat,
    slot_bank,
    slot_raw,
    slot_const,
    slot_arg,
    key_valid,
    key,
    price_valid,
    price,
    size_valid,
    size,
    end_valid,
    end_ctx,
    end_count,
    end_flags,
    eof_valid,
    eof_ready,
    need_valid,
    need_word,
    ev_held
);

  `include "ofg_params.vh"
  `include "ofg_msg_layout.vh"
  `include "ofg_image.vh"

  parameter integer SLOTS = OFG_MSG_LAND;

  // --------------------------------------------------------------------------
  // Local layout
  // --------------------------------------------------------------------------

  localparam [1:0] CL_NORMAL = 2'd0;
  localparam [1:0] CL_ABORT = 2'd1;
  localparam [1:0] CL_UNKNOWN = 2'd2;
  localparam [1:0] CL_NO_MODEL = 2'd3;

  input wire clk;
  input wire rst_n;

  // message under walk
  input wire cur_valid;
  input wire cur_eof;
  input wire [OFG_CTX_W-1:0] cur_ctx;
  input wire cur_bank;
  input wire [1:0] cur_class;
  input wire [OFG_GPOS_W-1:0] cur_epos;
  input wire cur_cut;
  input wire [P_W-1:0] cur_p;
  input wire [P_W-1:0] cur_pend;
  input wire [ROW_PTR_W-1:0] cur_rb;
  input wire [ROW_PTR_W-1:0] cur_row;
  input wire [RING_ROWS-1:0] cur_row_hot;
  input wire [7:0] cur_lane_hot;
  input wire [ROWS_W-1:0] cur_rows;
  input wire [OFG_TPL_COUNT_W-1:0] cur_landed;
  input wire [OFG_GWORD_W-1:0] cur_word;

  // landing list rows
  input wire [RING_ROWS*OFG_LIST_ROW_W-1:0] rows;
  input wire [ROW_PTR_W-1:0] row_written;

  // walk progress
  output wire walk_step;
  output wire walk_done;
  output wire [P_W-1:0] walk_p;
  output wire [OFG_TPL_COUNT_W-1:0] walk_landed;
  output wire [ROW_PTR_W-1:0] walk_row;
  output wire [RING_ROWS-1:0] walk_row_hot;
  output wire [7:0] walk_lane_hot;
  output reg [ROW_PTR_W-1:0] row_free;

  // payload words and the framer's position
  input wire [RING_WORDS*64-1:0] word_ring;
  input wire [OFG_GWORD_W-1:0] word_next;
  input wire [63:0] rx_data;
  input wire [OFG_GWORD_W-1:0] avail_word;
  input wire avail_valid;
  input wire [3:0] avail_bytes;
  input wire avail_at_rx;
  input wire avail_first;
  input wire [3:0] avail_ring_bytes;

  // back-pressure
  input wire ann_ready;
  input wire ist_ok;
  input wire ends_idle;

  // announce and slots
  output wire ann_valid;
  output wire [OFG_CTX_W-1:0] ann_ctx;
  output wire [SLOTS-1:0] ann_mask;
  output wire ann_open;
  output wire [SLOTS-1:0] ann_now;
  output wire [SLOTS-1:0] ann_wait;
  output wire [SLOTS*3-1:0] ann_lane;
  output wire [SLOTS*OFG_FEAT_ID_W-1:0] ann_feat;
  output wire slot_bank;
  output wire [SLOTS*OFG_RAW_W-1:0] slot_raw;
  output wire [SLOTS-1:0] slot_const;
  output wire [SLOTS*OFG_FEAT_W-1:0] slot_arg;

  // raw values for instrument state
  output reg key_valid;
  output reg [OFG_KEY_W-1:0] key;
  output reg price_valid;
  output reg [OFG_RAW_W-1:0] price;
  output reg size_valid;
  output reg [OFG_RAW_W-1:0] size;

  // message end and frame end
  output wire end_valid;
  output wire [OFG_CTX_W-1:0] end_ctx;
  output wire [OFG_TPL_COUNT_W-1:0] end_count;
  output reg [OFG_FLAGS_W-1:0] end_flags;
  output wire eof_valid;
  input wire eof_ready;

  // oldest word the walk still needs
  output wire need_valid;
  output wire [OFG_GWORD_W-1:0] need_word;
  output wire ev_held;

  // ==========================================================================
  // Arrival against the framer's position
  // ==========================================================================
  function automatic arrived;
    input [OFG_GPOS_W-1:0] at;
    input [OFG_GWORD_W-1:0] word;
    input word_valid;
    input [3:0] bytes;
    reg [OFG_GWORD_W-1:0] ahead;
    begin
      ahead = word - at[OFG_GPOS_W-1:3];
      arrived = ((ahead != {OFG_GWORD_W{1'b0}}) && !ahead[OFG_GWORD_W-1]) ||
                ((ahead == {OFG_GWORD_W{1'b0}}) && word_valid && ({1'b0, at[2:0]} < bytes));
    end
  endfunction

  // at lies before limit
  function automatic lies_before;
    input [OFG_GPOS_W-1:0] at;
    input [OFG_GPOS_W-1:0] limit;
    reg [OFG_GPOS_W-1:0] gap;
    begin
      gap = limit - at;
      lies_before = (gap != {OFG_GPOS_W{1'b0}}) && !gap[OFG_GPOS_W-1];
    end
  endfunction

  function automatic row_present;
    input [ROW_PTR_W-1:0] row;
    input [ROW_PTR_W-1:0] written;
    reg [ROW_PTR_W-1:0] gap;
    begin
      gap = written - row;
      row_present = (gap != {ROW_PTR_W{1'b0}}) && (gap <= RING_ROWS[ROW_PTR_W-1:0]);
    end
  endfunction

  // ==========================================================================
  // Slots
  // ==========================================================================
  // Slot s holds list entry p + s, taken from the row holding entry p and
  // the row after it.
  wire normal = cur_valid && !cur_eof && (cur_class == CL_NORMAL);
  wire [ROW_PTR_W-1:0] row_a = cur_row;
  wire [ROW_PTR_W-1:0] row_b = row_a + 1'b1;
  wire present_a = row_present(row_a, row_written);
  wire present_b = row_present(row_b, row_written);
  wire [2*OFG_LIST_ROW_W-1:0] pair = {
    rows[OFG_LIST_ROW_W*row_b[2:0]+:OFG_LIST_ROW_W], rows[OFG_LIST_ROW_W*row_a[2:0]+:OFG_LIST_ROW_W]
  };
  wire [P_W-1:0] remain = cur_pend - cur_p;

  reg [OFG_LIST_W-1:0] entry[0:SLOTS-1];
  reg [OFG_GPOS_W-1:0] gpos[0:SLOTS-1];
  reg [SLOTS-1:0] valid;
  reg [SLOTS-1:0] field;
  reg [SLOTS-1:0] ready;
  reg [SLOTS-1:0] beyond;
  reg [SLOTS-1:0] taken;
  reg [SLOTS-1:0] lands;
  reg [3:0] index;
  reg [OFG_GWORD_W-1:0] slot_ahead;
  reg chain;
  integer s;
  integer t;

  // The word count arrives late, so everything else is settled first and
  // kept apart for synthesis, which leaves the count to the last gates.
  (* keep *) reg [SLOTS-1:0] settled;
  (* keep *) reg [SLOTS-1:0] waiting;

  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      index = {1'b0, cur_p[2:0]} + s[3:0];
      entry[s] = pair[OFG_LIST_W*index+:OFG_LIST_W];
      gpos[s] = entry[s][OFG_GPOS_W-1:0];
      valid[s] = ({1'b0, s[P_W-1:0]} < {1'b0, remain}) && (index[3] ? present_b : present_a);
      field[s] = !entry[s][OFG_LIST_CONST_BIT];
      beyond[s] = cur_cut && field[s] && !lies_before(gpos[s], cur_epos);
      slot_ahead = avail_word - gpos[s][OFG_GPOS_W-1:3];
      settled[s] = valid[s] && (!field[s] ||
          (!beyond[s] && (slot_ahead != {OFG_GWORD_W{1'b0}}) && !slot_ahead[OFG_GWORD_W-1]));
      waiting[s] = valid[s] && field[s] && !beyond[s] && (slot_ahead == {OFG_GWORD_W{1'b0}});
    end
  end

  always @(*) begin
    chain = 1'b1;
    for (t = 0; t < SLOTS; t = t + 1) begin
      ready[t] = settled[t] ||
          (waiting[t] && avail_valid && ({1'b0, gpos[t][2:0]} < avail_bytes));
      taken[t] = ready[t] && chain;
      chain = taken[t];
      lands[t] = taken[t] && entry[t][OFG_TPL_LAND_BIT];
    end
  end

  // ==========================================================================
  // Announce split on the rx byte count
  // ==========================================================================
  // The announce is sent to fsb in two parts, so that the byte count of the
  // word arriving from rx in this cycle goes to fsb directly and not through
  // this unit. A slot lands now when it and every slot before it are ready
  // without that count. It waits on the count when every slot up to it that
  // is not ready lies in the arriving word, and it then lands when the count
  // exceeds the highest lane among them. fsb rebuilds ann_mask exactly.

  // index of the highest set bit, flat for depth
  function automatic [2:0] top_lane;
    // lane 0 gives the same index as no lane
    /* verilator lint_off UNUSEDSIGNAL */
    input [7:0] lanes;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      top_lane[2] = |lanes[7:4];
      top_lane[1] = (|lanes[7:6]) || (!(|lanes[5:4]) && (|lanes[3:2]));
      top_lane[0] = lanes[7] || (lanes[5] && !lanes[6]) || (lanes[3] && !(|lanes[6:4])) ||
                    (lanes[1] && !(|lanes[6:2]));
    end
  endfunction

  reg [SLOTS-1:0] ready_now;
  reg [SLOTS-1:0] ready_late;
  reg [8*SLOTS-1:0] lane_late;
  integer u;

  always @(*) begin
    lane_late = {8 * SLOTS{1'b0}};
    for (u = 0; u < SLOTS; u = u + 1) begin
      ready_now[u] = settled[u] ||
          (waiting[u] && !avail_at_rx && !avail_first && ({1'b0, gpos[u][2:0]} < avail_ring_bytes));
      ready_late[u] = ready_now[u] || (waiting[u] && avail_at_rx && !avail_first);
      if (!ready_now[u]) begin
        lane_late[SLOTS*gpos[u][2:0]+u] = 1'b1;
      end
    end
  end

  // lane_late holds lane k of slot s at SLOTS * k + s, so every prefix
  // below is a reduction and maps to a balanced tree
  genvar h;
  genvar k;
  generate
    for (h = 0; h < SLOTS; h = h + 1) begin : g_split
      wire [7:0] lanes_up_to;

      for (k = 0; k < 8; k = k + 1) begin : g_lane
        assign lanes_up_to[k] = |lane_late[SLOTS*k+:h+1];
      end

      assign ann_now[h]       = (&ready_now[h:0]) && entry[h][OFG_TPL_LAND_BIT];
      assign ann_wait[h]      = (&ready_late[h:0]) && entry[h][OFG_TPL_LAND_BIT];
      assign ann_lane[3*h+:3] = top_lane(lanes_up_to);
    end
  endgenerate

  assign ann_open = normal && ist_ok;

  // ==========================================================================
  // Beat and progress
  // ==========================================================================
  reg     cut_stop;
  reg     all_taken;
  reg     taken_before;
  integer n;

  always @(*) begin
    cut_stop     = 1'b0;
    all_taken    = remain <= SLOTS[P_W-1:0];
    taken_before = 1'b1;
    for (n = 0; n < SLOTS; n = n + 1) begin
      if ((n < remain) && !taken[n]) begin
        all_taken = 1'b0;
      end
      // entries behind a cut never arrive, the first of them ends the walk
      if (valid[n] && beyond[n] && !taken[n] && taken_before) begin
        cut_stop = 1'b1;
      end
      taken_before = taken[n];
    end
  end

  wire [OFG_GPOS_W-1:0] last_gpos = cur_epos - 1'b1;
  wire last_arrived = arrived(last_gpos, avail_word, avail_valid, avail_bytes);
  wire normal_done = (all_taken || cut_stop) && last_arrived;
  wire need_ann = |lands;

  // The walk position, landed count, row and one-hot copies are formed for
  // every count of slots taken, and taken, a run from slot 0, selects one, so
  // that the late byte count reaches no adder.
  localparam [RING_ROWS-1:0] ROW_FIRST = 1;

  wire [SLOTS+1:0] run = {1'b0, taken, 1'b1};
  wire [SLOTS:0] count_hot = run[SLOTS:0] & ~run[SLOTS+1:1];
  reg [3:0] land_upto[0:SLOTS];
  reg hot;
  reg [P_W-1:0] step_p;
  reg [OFG_TPL_COUNT_W-1:0] step_landed;
  reg [ROW_PTR_W-1:0] step_row;
  reg [P_W-1:0] beat_p;
  reg [OFG_TPL_COUNT_W-1:0] beat_landed;
  reg [ROW_PTR_W-1:0] beat_row;
  reg [RING_ROWS-1:0] beat_row_hot;
  reg [7:0] beat_lane_hot;
  integer entry_index;
  integer taken_count;

  always @(*) begin
    land_upto[0] = 4'd0;
    for (entry_index = 0; entry_index < SLOTS; entry_index = entry_index + 1) begin
      land_upto[entry_index+1] = land_upto[entry_index] +
          {3'd0, entry[entry_index][OFG_TPL_LAND_BIT]};
    end
  end

  always @(*) begin
    beat_p        = {P_W{1'b0}};
    beat_landed   = {OFG_TPL_COUNT_W{1'b0}};
    beat_row      = {ROW_PTR_W{1'b0}};
    beat_row_hot  = {RING_ROWS{1'b0}};
    beat_lane_hot = 8'd0;
    for (taken_count = 0; taken_count <= SLOTS; taken_count = taken_count + 1) begin
      hot           = count_hot[taken_count];
      step_p        = cur_p + taken_count[P_W-1:0];
      step_landed   = cur_landed + {2'd0, land_upto[taken_count]};
      step_row      = cur_rb + {1'b0, step_p[5:3]};
      beat_p        = beat_p | ({P_W{hot}} & step_p);
      beat_landed   = beat_landed | ({OFG_TPL_COUNT_W{hot}} & step_landed);
      beat_row      = beat_row | ({ROW_PTR_W{hot}} & step_row);
      beat_row_hot  = beat_row_hot | ({RING_ROWS{hot}} & (ROW_FIRST << step_row[2:0]));
      beat_lane_hot = beat_lane_hot | ({8{hot}} & (8'd1 << step_p[2:0]));
    end
  end

  wire go = normal && ist_ok && (!need_ann || ann_ready);
  assign walk_step     = go;
  assign walk_p        = beat_p;
  assign walk_landed   = beat_landed;
  assign walk_row      = beat_row;
  assign walk_row_hot  = beat_row_hot;
  assign walk_lane_hot = beat_lane_hot;
  assign walk_done     = cur_valid && (cur_eof ? (eof_valid && eof_ready) :
                                       (cur_class == CL_NORMAL) ? (go && normal_done) : ist_ok);

  // rows behind the walk go back to the loader
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_free <= {ROW_PTR_W{1'b0}};
    end else if (walk_done && normal) begin
      row_free <= cur_rb + {1'b0, cur_rows};
    end else if (go) begin
      row_free <= walk_row;
    end
  end

  // ==========================================================================
  // Feature ids
  // ==========================================================================
  // The feature ids are selected with one-hot copies of the row and lane
  // registers, so a flop reaches the port through two AND-OR levels. A
  // binary select of the list rows is too slow for the output budget.
  reg [OFG_FEAT_ID_W-1:0] feat_a[0:OFG_LIST_ROW-1];
  reg [OFG_FEAT_ID_W-1:0] feat_b[0:OFG_LIST_ROW-1];
  reg [OFG_FEAT_ID_W-1:0] feat_pick[0:SLOTS-1];
  integer ring_row;
  integer column;
  integer slot;
  integer lane;

  always @(*) begin
    for (column = 0; column < OFG_LIST_ROW; column = column + 1) begin
      feat_a[column] = {OFG_FEAT_ID_W{1'b0}};
      feat_b[column] = {OFG_FEAT_ID_W{1'b0}};
      for (ring_row = 0; ring_row < RING_ROWS; ring_row = ring_row + 1) begin
        feat_a[column] = feat_a[column] |
            ({OFG_FEAT_ID_W{cur_row_hot[ring_row]}} &
             rows[OFG_LIST_ROW_W*ring_row+OFG_LIST_W*column+OFG_TPL_FEAT_LSB+:OFG_FEAT_ID_W]);
        feat_b[column] = feat_b[column] |
            ({OFG_FEAT_ID_W{cur_row_hot[(ring_row+RING_ROWS-1)%RING_ROWS]}} &
             rows[OFG_LIST_ROW_W*ring_row+OFG_LIST_W*column+OFG_TPL_FEAT_LSB+:OFG_FEAT_ID_W]);
      end
    end
  end

  // slot s takes column k of the first row for lane k - s, else of the second
  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      feat_pick[slot] = {OFG_FEAT_ID_W{1'b0}};
      for (lane = 0; lane < OFG_LIST_ROW; lane = lane + 1) begin
        feat_pick[slot] = feat_pick[slot] |
            ({OFG_FEAT_ID_W{cur_lane_hot[(lane+OFG_LIST_ROW-slot)%OFG_LIST_ROW]}} &
             ((lane >= slot) ? feat_a[lane] : feat_b[lane]));
      end
    end
  end

  // ==========================================================================
  // Announce
  // ==========================================================================
  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_slot
      wire [OFG_GWORD_W-1:0] word = gpos[g][OFG_GPOS_W-1:3];
      wire [2:0] low = word[2:0] - 3'd1;
      wire [63:0] word_hi = (word == word_next) ? rx_data : word_ring[64*word[2:0]+:64];

      assign ann_feat[OFG_FEAT_ID_W*g+:OFG_FEAT_ID_W] = feat_pick[g];
      assign slot_const[g] = !field[g];
      assign slot_arg[OFG_FEAT_W*g+:OFG_FEAT_W] = entry[g][OFG_LIST_VAL_LSB+:OFG_FEAT_W];

      ofg_msg_field u_field (
          .word_hi      (word_hi),
          .word_lo      (word_ring[64*low+:64]),
          .lane         (gpos[g][2:0]),
          .width_code   (entry[g][OFG_TPL_WIDTH_LSB+:3]),
          .little_endian(entry[g][OFG_TPL_LE_BIT]),
          .sign         (entry[g][OFG_TPL_SIGNED_BIT]),
          .value        (slot_raw[OFG_RAW_W*g+:OFG_RAW_W])
      );
    end
  endgenerate

  assign ann_valid = normal && ist_ok && need_ann;
  assign ann_ctx   = cur_ctx;
  assign ann_mask  = lands;
  assign slot_bank = cur_bank;

  // ==========================================================================
  // Raw values
  // ==========================================================================
  integer r;

  always @(*) begin
    key_valid   = 1'b0;
    key         = {OFG_KEY_W{1'b0}};
    price_valid = 1'b0;
    price       = {OFG_RAW_W{1'b0}};
    size_valid  = 1'b0;
    size        = {OFG_RAW_W{1'b0}};
    for (r = 0; r < SLOTS; r = r + 1) begin
      if (taken[r] && field[r]) begin
        case (entry[r][OFG_TPL_ROLE_LSB+:2])
          OFG_ROLE_KEY: begin
            key_valid = go;
            key       = slot_raw[OFG_RAW_W*r+:OFG_KEY_W];
          end
          OFG_ROLE_PRICE: begin
            price_valid = go;
            price       = slot_raw[OFG_RAW_W*r+:OFG_RAW_W];
          end
          OFG_ROLE_SIZE: begin
            size_valid = go;
            size       = slot_raw[OFG_RAW_W*r+:OFG_RAW_W];
          end
          default: ;
        endcase
      end
    end
  end

  // ==========================================================================
  // Message end and frame end
  // ==========================================================================
  assign end_valid = walk_done && !cur_eof;
  assign end_ctx   = cur_ctx;
  assign end_count = (cur_class == CL_NORMAL) ? walk_landed : {OFG_TPL_COUNT_W{1'b0}};
  assign eof_valid = cur_valid && cur_eof && ends_idle;

  always @(*) begin
    end_flags                    = {OFG_FLAGS_W{1'b0}};
    end_flags[OFG_FLAG_NO_MODEL] = cur_class == CL_NO_MODEL;
    end_flags[OFG_FLAG_UNKNOWN]  = cur_class == CL_UNKNOWN;
    end_flags[OFG_FLAG_ABORT]    = (cur_class == CL_ABORT) || ((cur_class == CL_NORMAL) && cur_cut);
  end

  // ==========================================================================
  // Word ring retention
  // ==========================================================================
  // a field of up to eight bytes starts in its last byte's word or the one before
  wire [OFG_GWORD_W-1:0] last_word = gpos[0][OFG_GPOS_W-1:3];
  wire [OFG_GWORD_W-1:0] first_word = (gpos[0][2:0] == 3'd7) ? last_word : last_word - 1'b1;
  wire [OFG_GWORD_W-1:0] first_ahead = first_word - cur_word;
  wire first_later = (first_ahead != {OFG_GWORD_W{1'b0}}) && !first_ahead[OFG_GWORD_W-1];
  assign need_valid = normal && (cur_p != cur_pend);
  assign need_word  = (valid[0] && field[0] && first_later) ? first_word : cur_word;
  assign ev_held    = normal && ready[0] && !go;

endmodule
