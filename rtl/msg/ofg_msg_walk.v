// ============================================================================
// ofg_msg_walk.v
// Template walk, field select and landing beats
// ============================================================================

module ofg_msg_walk (
    clk,
    rst_n,
    rec_valid,
    rec_ctx,
    rec_bank,
    rec_live,
    rec_type,
    rec_count,
    rec_abort,
    rec_unknown,
    rec_body,
    rec_end,
    rec_free,
    guess_bank,
    guess_type,
    pos,
    data_valid,
    data_bytes,
    done,
    dgram_end,
    stream_done,
    window,
    even_addr,
    odd_addr,
    even_row,
    odd_row,
    ann_ready,
    ist_ok,
    ann_valid,
    ann_ctx,
    ann_mask,
    ann_feat,
    beat_valid,
    beat_select,
    walk_bank,
    slot_value,
    slot_feat,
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
    walk_ctx,
    word_done,
    idle,
    ev_spill
);

  `include "ofg_params.vh"
  `include "ofg_image.vh"

  // --------------------------------------------------------------------------
  // Local layout
  // --------------------------------------------------------------------------
  localparam integer POS_W = 17;
  localparam integer ENTRY_W = 48;
  localparam integer ROW_W = 4 * ENTRY_W;
  localparam integer TPL_ADDR_W = 7;
  localparam integer LAST_LSB = 32;
  localparam integer IDX_W = 6;

  input wire clk;
  input wire rst_n;

  // message record
  input wire rec_valid;
  input wire [OFG_CTX_W-1:0] rec_ctx;
  input wire rec_bank;
  input wire rec_live;
  input wire [OFG_TYPE_W-1:0] rec_type;
  input wire [OFG_TPL_COUNT_W-1:0] rec_count;
  input wire rec_abort;
  input wire rec_unknown;
  input wire [POS_W-1:0] rec_body;
  input wire [POS_W-1:0] rec_end;
  output wire rec_free;
  input wire guess_bank;
  input wire [OFG_TYPE_W-1:0] guess_type;

  // receive word and window, history words below the current word
  input wire [POS_W-1:0] pos;
  input wire data_valid;
  input wire [3:0] data_bytes;
  input wire done;
  input wire [POS_W-1:0] dgram_end;
  input wire stream_done;
  input wire [191:0] window;

  // template rows
  output wire [TPL_ADDR_W-1:0] even_addr;
  output wire [TPL_ADDR_W-1:0] odd_addr;
  input wire [ROW_W-1:0] even_row;
  input wire [ROW_W-1:0] odd_row;

  // announce and beat
  input wire ann_ready;
  input wire ist_ok;
  output wire ann_valid;
  output wire [OFG_CTX_W-1:0] ann_ctx;
  output reg [OFG_LAND-1:0] ann_mask;
  output reg [OFG_LAND*OFG_FEAT_ID_W-1:0] ann_feat;
  output wire beat_valid;
  output reg [2*OFG_LAND-1:0] beat_select;

  // slots
  output wire walk_bank;
  output wire [OFG_LAND*OFG_RAW_W-1:0] slot_value;
  output reg [OFG_LAND*OFG_FEAT_ID_W-1:0] slot_feat;
  output reg [OFG_LAND-1:0] slot_const;
  output reg [OFG_LAND*OFG_FEAT_W-1:0] slot_arg;

  // raw values
  output reg key_valid;
  output reg [OFG_KEY_W-1:0] key;
  output reg price_valid;
  output reg [OFG_RAW_W-1:0] price;
  output reg size_valid;
  output reg [OFG_RAW_W-1:0] size;

  // message end
  output wire end_valid;
  output wire [OFG_CTX_W-1:0] end_ctx;
  output wire [OFG_TPL_COUNT_W-1:0] end_count;
  output wire [OFG_FLAGS_W-1:0] end_flags;

  // status
  output wire [OFG_CTX_W-1:0] walk_ctx;
  output wire word_done;
  output wire idle;
  output wire ev_spill;

  // ==========================================================================
  // Current and next message
  // ==========================================================================
  reg                       act_q;
  reg [      OFG_CTX_W-1:0] ctx_q;
  reg                       bank_q;
  reg                       live_q;
  reg [     OFG_TYPE_W-1:0] type_q;
  reg [OFG_TPL_COUNT_W-1:0] count_q;
  reg                       abort_q;
  reg                       unknown_q;
  reg [          POS_W-1:0] body_q;
  reg [          POS_W-1:0] end_q;
  reg [          IDX_W-1:0] idx_q;
  reg [OFG_TPL_COUNT_W-1:0] landed_q;
  reg                       rows_bank_q;
  reg [     OFG_TYPE_W-1:0] rows_type_q;

  reg                       next_v_q;
  reg [      OFG_CTX_W-1:0] next_ctx_q;
  reg                       next_bank_q;
  reg                       next_live_q;
  reg [     OFG_TYPE_W-1:0] next_type_q;
  reg [OFG_TPL_COUNT_W-1:0] next_count_q;
  reg                       next_abort_q;
  reg                       next_unknown_q;
  reg [          POS_W-1:0] next_body_q;
  reg [          POS_W-1:0] next_end_q;

  assign rec_free  = !next_v_q;
  assign walk_ctx  = ctx_q;
  assign walk_bank = bank_q;
  assign idle      = !act_q && !next_v_q;

  // ==========================================================================
  // Entry window
  // ==========================================================================
  // Rows r and r+1 of the template are always on the two memory outputs, one
  // even and one odd, so the walk can start anywhere in row r.
  wire [        3:0] row = idx_q[5:2];
  wire [        1:0] skip = idx_q[1:0];
  wire [2*ROW_W-1:0] rows = row[0] ? {even_row, odd_row} : {odd_row, even_row};

  // Positions are compared with the registered word position, and only the
  // low three bits meet the byte count of the word, to keep the receive
  // inputs off the long compares. pos is always a multiple of eight.
  function automatic below_avail;
    input [POS_W:0] x;
    input [POS_W-1:0] word_pos;
    input word_valid;
    input [3:0] word_bytes;
    input stream_end;
    input [POS_W-1:0] end_pos;
    reg before_word;
    reg in_word;
    begin
      before_word = x < {1'b0, word_pos};
      in_word = (x[POS_W:3] == {1'b0, word_pos[POS_W-1:3]}) && ({1'b0, x[2:0]} < word_bytes);
      below_avail = word_valid ? (before_word || in_word) :
                    stream_end ? (x < {1'b0, end_pos}) : before_word;
    end
  endfunction

  reg     [   31:0] entry       [0:7];
  reg     [    1:0] kind        [0:7];
  reg     [    7:0] exists;
  reg     [    7:0] complete;
  reg     [    7:0] ready;
  reg     [    6:0] entry_index;
  reg     [POS_W:0] entry_last;
  integer           j;

  always @(*) begin
    for (j = 0; j < 8; j = j + 1) begin
      entry[j] = rows[ENTRY_W*j+:32];
      kind[j] = entry[j][OFG_TPL_KIND_LSB+:2];
      entry_index = {1'b0, row, 2'd0} + j[6:0];
      exists[j] = entry_index < {1'b0, count_q};
      entry_last = {1'b0, body_q} + {2'd0, rows[ENTRY_W*j+LAST_LSB+:16]};
      complete[j] = (entry_last < {1'b0, end_q}) &&
          below_avail(entry_last, pos, data_valid, data_bytes, done, dgram_end);
      ready[j] = exists[j] && ((kind[j] != OFG_TPL_FIELD) || complete[j]);
    end
  end

  // ==========================================================================
  // Walk
  // ==========================================================================
  // Fields and constants take one of four slots. Derived and unused entries
  // take none, so they are stepped over anywhere in the window.
  reg     [3:0] walked;
  reg           running;
  reg     [2:0] slot_pos;
  reg           spill;
  reg     [3:0] stop_pos;
  integer       p;

  always @(*) begin
    walked  = 4'd0;
    running = 1'b1;
    for (p = 0; p < 8; p = p + 1) begin
      slot_pos = p[2:0] - {1'b0, skip};
      if (p >= skip) begin
        if (running && exists[p] &&
            ((kind[p] == OFG_TPL_DERIVED) || (kind[p] == OFG_TPL_UNUSED) ||
             ((slot_pos < 3'd4) && ready[p]))) begin
          walked = walked + 4'd1;
        end else begin
          running = 1'b0;
        end
      end
    end
    stop_pos = {2'd0, skip} + walked;
    spill    = 1'b0;
    for (p = 0; p < 8; p = p + 1) begin
      if (stop_pos == p[3:0]) begin
        spill = ready[p];
      end
    end
    if (stop_pos[3]) begin
      spill = ({1'b0, row, 2'd0} + 7'd8) < {1'b0, count_q};
    end
  end

  // ==========================================================================
  // Slots
  // ==========================================================================
  reg     [        31:0] slot_entry  [0:OFG_LAND-1];
  reg     [OFG_LAND-1:0] slot_taken;
  reg     [OFG_LAND-1:0] slot_lands;
  reg     [OFG_LAND-1:0] slot_field;
  reg     [         4:0] slot_last   [0:OFG_LAND-1];
  reg     [OFG_LAND-1:0] slot_static;
  reg     [         4:0] slot_end;
  integer                i;

  // A slot is taken when it and every slot below it are ready, which is the
  // same as i < walked but without the count.
  always @(*) begin
    for (i = 0; i < OFG_LAND; i = i + 1) begin
      slot_entry[i] = rows[ENTRY_W*(i+{30'd0, skip})+:32];
      slot_end = rows[ENTRY_W*(i+{30'd0, skip})+LAST_LSB+:5];
      slot_last[i] = body_q[4:0] + slot_end - pos[4:0] + 5'd16;
      slot_taken[i] = ready[i+{30'd0, skip}] && ((i == 0) || slot_taken[i-1]);
      slot_field[i] = slot_taken[i] && (slot_entry[i][OFG_TPL_KIND_LSB+:2] == OFG_TPL_FIELD);
      slot_static[i] = ((slot_entry[i][OFG_TPL_KIND_LSB+:2] == OFG_TPL_FIELD) &&
                        slot_entry[i][OFG_TPL_LAND_BIT]) ||
                       (slot_entry[i][OFG_TPL_KIND_LSB+:2] == OFG_TPL_CONST);
      slot_lands[i] = slot_taken[i] && slot_static[i];
      slot_feat[OFG_FEAT_ID_W*i+:OFG_FEAT_ID_W] = slot_entry[i][OFG_TPL_FEAT_LSB+:OFG_FEAT_ID_W];
      slot_const[i] = slot_entry[i][OFG_TPL_KIND_LSB+:2] == OFG_TPL_CONST;
      slot_arg[OFG_FEAT_W*i+:OFG_FEAT_W] = slot_entry[i][OFG_TPL_ARG_LSB+:16];
    end
  end

  genvar g;
  generate
    for (g = 0; g < OFG_LAND; g = g + 1) begin : g_field
      ofg_msg_field u_field (
          .window       (window),
          .last_index   (slot_last[g]),
          .width_code   (slot_entry[g][OFG_TPL_WIDTH_LSB+:3]),
          .little_endian(slot_entry[g][OFG_TPL_LE_BIT]),
          .sign         (slot_entry[g][OFG_TPL_SIGNED_BIT]),
          .value        (slot_value[OFG_RAW_W*g+:OFG_RAW_W])
      );
    end
  endgenerate

  // ==========================================================================
  // Lane packing
  // ==========================================================================
  // The beat is packed for every count of taken slots from the template rows
  // alone, and the taken count picks one, so the receive word only drives
  // the final select.
  reg     [                       2:0] lane;
  reg     [              OFG_LAND-1:0] pack_mask  [0:OFG_LAND];
  reg     [OFG_LAND*OFG_FEAT_ID_W-1:0] pack_feat  [0:OFG_LAND];
  reg     [            2*OFG_LAND-1:0] pack_select[0:OFG_LAND];
  integer                              n;
  integer                              t;

  always @(*) begin
    for (t = 0; t <= OFG_LAND; t = t + 1) begin
      pack_mask[t]   = {OFG_LAND{1'b0}};
      pack_feat[t]   = {OFG_LAND * OFG_FEAT_ID_W{1'b0}};
      pack_select[t] = {2 * OFG_LAND{1'b0}};
      lane           = 3'd0;
      for (n = 0; n < OFG_LAND; n = n + 1) begin
        if ((n < t) && slot_static[n]) begin
          pack_mask[t][lane[1:0]] = 1'b1;
          pack_feat[t][OFG_FEAT_ID_W*lane[1:0]+:OFG_FEAT_ID_W] =
              slot_feat[OFG_FEAT_ID_W*n+:OFG_FEAT_ID_W];
          pack_select[t][2*lane[1:0]+:2] = n[1:0];
          lane = lane + 3'd1;
        end
      end
    end
  end

  // taken count, one-hot
  wire [OFG_LAND:0] taken_count = {slot_taken, 1'b1} & ~{1'b0, slot_taken};
  integer c;

  always @(*) begin
    ann_mask    = {OFG_LAND{1'b0}};
    ann_feat    = {OFG_LAND * OFG_FEAT_ID_W{1'b0}};
    beat_select = {2 * OFG_LAND{1'b0}};
    for (c = 0; c <= OFG_LAND; c = c + 1) begin
      if (taken_count[c]) begin
        ann_mask    = ann_mask | pack_mask[c];
        ann_feat    = ann_feat | pack_feat[c];
        beat_select = beat_select | pack_select[c];
      end
    end
  end

  wire need_ann = |ann_mask;
  wire rows_ok = (rows_bank_q == bank_q) && (rows_type_q == type_q);
  wire go = act_q && rows_ok && ist_ok && (!need_ann || ann_ready);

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
    for (r = OFG_LAND - 1; r >= 0; r = r - 1) begin
      if (slot_field[r]) begin
        case (slot_entry[r][OFG_TPL_ROLE_LSB+:2])
          OFG_ROLE_KEY: begin
            key_valid = go;
            key       = slot_value[OFG_RAW_W*r+:OFG_KEY_W];
          end
          OFG_ROLE_PRICE: begin
            price_valid = go;
            price       = slot_value[OFG_RAW_W*r+:OFG_RAW_W];
          end
          OFG_ROLE_SIZE: begin
            size_valid = go;
            size       = slot_value[OFG_RAW_W*r+:OFG_RAW_W];
          end
          default: ;
        endcase
      end
    end
  end

  // ==========================================================================
  // Progress and message end
  // ==========================================================================
  wire [IDX_W-1:0] idx_next = idx_q + {2'd0, walked};
  wire [POS_W-1:0] end_last = end_q - 1'b1;
  wire received = below_avail({1'b0, end_last}, pos, data_valid, data_bytes, done, dgram_end);
  wire finish = !spill && (received || stream_done);
  wire left_over = idx_next < count_q;
  wire [2:0]                 land_count = {2'd0, slot_lands[0]} + {2'd0, slot_lands[1]} +
                                          {2'd0, slot_lands[2]} + {2'd0, slot_lands[3]};
  wire [OFG_TPL_COUNT_W-1:0] landed_next = landed_q + {3'd0, land_count};
  wire take = !act_q || (go && finish);

  assign ann_valid  = act_q && rows_ok && need_ann && ist_ok;
  assign ann_ctx    = ctx_q;
  assign beat_valid = go && need_ann;
  assign word_done  = !act_q || (go && !spill);
  assign ev_spill   = go && spill;

  assign end_valid  = go && finish;
  assign end_ctx    = ctx_q;
  assign end_count  = landed_next;

  reg [OFG_FLAGS_W-1:0] flags;
  always @(*) begin
    flags                    = {OFG_FLAGS_W{1'b0}};
    flags[OFG_FLAG_NO_MODEL] = !live_q;
    flags[OFG_FLAG_UNKNOWN]  = unknown_q;
    flags[OFG_FLAG_ABORT]    = abort_q || !received || left_over;
  end
  assign end_flags = flags;

  // ==========================================================================
  // Row addresses for the next cycle
  // ==========================================================================
  // A message taken straight from the frame is read with the bank of the
  // previous start and that bank's type, so the address does not wait for
  // the bank answer. Rows read for another bank or type are read again and
  // cost one cycle, which happens only at a bank switch.
  wire                  new_bank = next_v_q ? next_bank_q : guess_bank;
  wire [OFG_TYPE_W-1:0] new_type = next_v_q ? next_type_q : guess_type;
  wire [           2:0] row_next = take ? 3'd0 : go ? idx_next[4:2] : idx_q[4:2];
  wire [           1:0] row_even = row_next[2:1] + {1'b0, row_next[0]};
  wire                  addr_bank = take ? new_bank : bank_q;
  wire [OFG_TYPE_W-1:0] addr_type = take ? new_type : type_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_bank_q <= 1'b0;
      rows_type_q <= {OFG_TYPE_W{1'b0}};
    end else begin
      rows_bank_q <= addr_bank;
      rows_type_q <= addr_type;
    end
  end

  assign even_addr = {addr_bank, addr_type, row_even};
  assign odd_addr  = {addr_bank, addr_type, row_next[2:1]};

  // ==========================================================================
  // State update
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_q          <= 1'b0;
      ctx_q          <= {OFG_CTX_W{1'b0}};
      bank_q         <= 1'b0;
      live_q         <= 1'b0;
      type_q         <= {OFG_TYPE_W{1'b0}};
      count_q        <= {OFG_TPL_COUNT_W{1'b0}};
      abort_q        <= 1'b0;
      unknown_q      <= 1'b0;
      body_q         <= {POS_W{1'b0}};
      end_q          <= {POS_W{1'b0}};
      idx_q          <= {IDX_W{1'b0}};
      landed_q       <= {OFG_TPL_COUNT_W{1'b0}};
      next_v_q       <= 1'b0;
      next_ctx_q     <= {OFG_CTX_W{1'b0}};
      next_bank_q    <= 1'b0;
      next_live_q    <= 1'b0;
      next_type_q    <= {OFG_TYPE_W{1'b0}};
      next_count_q   <= {OFG_TPL_COUNT_W{1'b0}};
      next_abort_q   <= 1'b0;
      next_unknown_q <= 1'b0;
      next_body_q    <= {POS_W{1'b0}};
      next_end_q     <= {POS_W{1'b0}};
    end else begin
      if (go) begin
        idx_q    <= idx_next;
        landed_q <= landed_next;
      end

      if (take) begin
        act_q    <= next_v_q || rec_valid;
        idx_q    <= {IDX_W{1'b0}};
        landed_q <= {OFG_TPL_COUNT_W{1'b0}};
        if (next_v_q) begin
          ctx_q     <= next_ctx_q;
          bank_q    <= next_bank_q;
          live_q    <= next_live_q;
          type_q    <= next_type_q;
          count_q   <= next_count_q;
          abort_q   <= next_abort_q;
          unknown_q <= next_unknown_q;
          body_q    <= next_body_q;
          end_q     <= next_end_q;
        end else begin
          ctx_q     <= rec_ctx;
          bank_q    <= rec_bank;
          live_q    <= rec_live;
          type_q    <= rec_type;
          count_q   <= rec_count;
          abort_q   <= rec_abort;
          unknown_q <= rec_unknown;
          body_q    <= rec_body;
          end_q     <= rec_end;
        end
      end

      if (rec_valid && !(take && !next_v_q)) begin
        next_v_q       <= 1'b1;
        next_ctx_q     <= rec_ctx;
        next_bank_q    <= rec_bank;
        next_live_q    <= rec_live;
        next_type_q    <= rec_type;
        next_count_q   <= rec_count;
        next_abort_q   <= rec_abort;
        next_unknown_q <= rec_unknown;
        next_body_q    <= rec_body;
        next_end_q     <= rec_end;
      end else if (take) begin
        next_v_q <= 1'b0;
      end
    end
  end

endmodule
