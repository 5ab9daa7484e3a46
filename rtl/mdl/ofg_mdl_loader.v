// ============================================================================
// ofg_mdl_loader.v
// Profile image parser, table writes and load checks
// ============================================================================

module ofg_mdl_loader (
    input wire clk,
    input wire rst_n,

    // control
    input  wire        start,
    input  wire        bank,
    input  wire [31:0] crc_expected,
    input  wire        reader_busy,
    input  wire [ 1:0] reader_error,
    output reg         done,
    output reg  [ 7:0] result,

    // image beats
    input  wire         beat_valid,
    output wire         beat_ready,
    input  wire [127:0] beat_data,

    // profile write bus
    output wire         pw_valid,
    output wire [  2:0] pw_table,
    output wire         pw_bank,
    output wire [ 11:0] pw_addr,
    output wire [127:0] pw_data,
    input  wire         msg_pw_ready,
    input  wire         ist_pw_ready,
    input  wire         fsb_pw_ready,
    input  wire         cmp_pw_ready,
    input  wire         acc_pw_ready,

    // bank settings found in the image
    output reg [ 1:0] hdr_shape,
    output reg        hdr_early,
    output reg [23:0] hdr_buy,
    output reg [23:0] hdr_sell,
    output reg [ 3:0] hdr_ewma_k,
    output reg [23:0] leaf_lsum,
    output reg [23:0] leaf_usum
);

  `include "ofg_params.vh"
  `include "ofg_image.vh"
  `include "ofg_regs.vh"

  localparam integer BEAT_W = 11;

  // section starts in 16-byte beats
  localparam integer TYPES_AT = OFG_IMG_TYPES / 16;
  localparam integer RESERVED_AT = TYPES_AT + 2;
  localparam integer QUANT_AT = OFG_IMG_QUANT / 16;
  localparam integer TEMPLATE_AT = OFG_IMG_TEMPLATE / 16;
  localparam integer DIRECTORY_AT = OFG_IMG_DIRECTORY / 16;
  localparam integer NODES_AT = OFG_IMG_NODES / 16;
  localparam integer LEAVES_AT = OFG_IMG_LEAVES / 16;

  localparam [BEAT_W-1:0] BEAT_TYPES = TYPES_AT[BEAT_W-1:0];
  localparam [BEAT_W-1:0] BEAT_RESERVED = RESERVED_AT[BEAT_W-1:0];
  localparam [BEAT_W-1:0] BEAT_QUANT = QUANT_AT[BEAT_W-1:0];
  localparam [BEAT_W-1:0] BEAT_TEMPLATE = TEMPLATE_AT[BEAT_W-1:0];
  localparam [BEAT_W-1:0] BEAT_DIRECTORY = DIRECTORY_AT[BEAT_W-1:0];
  localparam [BEAT_W-1:0] BEAT_NODES = NODES_AT[BEAT_W-1:0];
  localparam [BEAT_W-1:0] BEAT_LEAVES = LEAVES_AT[BEAT_W-1:0];
  localparam [BEAT_W-1:0] BEAT_END = OFG_IMG_BEATS[BEAT_W-1:0];

  localparam integer DIR_PER_BEAT = 8;
  localparam integer REC_PER_BEAT = 4;
  localparam integer COUNT_W = 7;
  localparam [COUNT_W-1:0] DRIVING_LIMIT = OFG_DRIVING_MAX[COUNT_W-1:0];

  // error flags, lowest index reported first
  localparam integer ERR_SLVERR = 0;
  localparam integer ERR_DECERR = 1;
  localparam integer ERR_CRC = 2;
  localparam integer ERR_HEADER = 3;
  localparam integer ERR_THRESHOLD = 4;
  localparam integer ERR_TYPES = 5;
  localparam integer ERR_TEMPLATE = 6;
  localparam integer ERR_QUANT = 7;
  localparam integer ERR_DIRECTORY = 8;
  localparam integer ERR_OVERLAP = 9;
  localparam integer ERR_RUN_SUM = 10;
  localparam integer ERR_DRIVING = 11;
  localparam integer ERR_COVERAGE = 12;
  localparam integer ERR_LEAVES = 13;
  localparam integer ERR_DELIVERY = 14;
  localparam integer ERRORS = 15;

  localparam [31:0] CRC_POLY = 32'hEDB8_8320;

  // ==========================================================================
  // CRC-32 masks
  // ==========================================================================
  // Output bit j of one 128-bit update is the parity of {data, state} under
  // mask j, so every bit becomes a balanced XOR tree.
  function automatic [32*160-1:0] crc_masks;
    input integer unused;
    reg     [159:0] term      [0:31];
    reg     [159:0] feedback;
    integer         step;
    integer         bit_index;
    begin
      for (bit_index = 0; bit_index < 32; bit_index = bit_index + 1) begin
        term[bit_index] = 160'd1 << bit_index;
      end
      for (step = 0; step < 128; step = step + 1) begin
        feedback = term[0] ^ (160'd1 << (32 + step));
        for (bit_index = 0; bit_index < 32; bit_index = bit_index + 1) begin
          if (bit_index < 31) begin
            term[bit_index] = term[bit_index+1] ^ (CRC_POLY[bit_index] ? feedback : 160'd0);
          end else begin
            term[bit_index] = CRC_POLY[bit_index] ? feedback : 160'd0;
          end
        end
      end
      crc_masks = {32 * 160{1'b0}};
      for (bit_index = 0; bit_index < 32; bit_index = bit_index + 1) begin
        crc_masks[bit_index*160+:160] = term[bit_index];
      end
    end
  endfunction

  localparam [32*160-1:0] CRC_MASKS = crc_masks(0);

  // ==========================================================================
  // Beat position
  // ==========================================================================
  reg  [BEAT_W-1:0] beat_q;
  reg               active_q;
  reg               bank_q;
  reg  [      31:0] crc_expected_q;

  wire              in_header = beat_q < BEAT_TYPES;
  wire              in_types = (beat_q >= BEAT_TYPES) && (beat_q < BEAT_RESERVED);
  wire              in_reserved = (beat_q >= BEAT_RESERVED) && (beat_q < BEAT_QUANT);
  wire              in_quant = (beat_q >= BEAT_QUANT) && (beat_q < BEAT_TEMPLATE);
  wire              in_template = (beat_q >= BEAT_TEMPLATE) && (beat_q < BEAT_DIRECTORY);
  wire              in_directory = (beat_q >= BEAT_DIRECTORY) && (beat_q < BEAT_NODES);
  wire              in_nodes = (beat_q >= BEAT_NODES) && (beat_q < BEAT_LEAVES);
  wire              in_leaves = (beat_q >= BEAT_LEAVES) && (beat_q < BEAT_END);

  wire [BEAT_W-1:0] offset_types = beat_q - BEAT_TYPES;
  wire [BEAT_W-1:0] offset_quant = beat_q - BEAT_QUANT;
  wire [BEAT_W-1:0] offset_template = beat_q - BEAT_TEMPLATE;
  wire [BEAT_W-1:0] offset_directory = beat_q - BEAT_DIRECTORY;
  wire [BEAT_W-1:0] offset_nodes = beat_q - BEAT_NODES;
  wire [BEAT_W-1:0] offset_leaves = beat_q - BEAT_LEAVES;

  // ==========================================================================
  // Profile write bus
  // ==========================================================================
  // pw_addr is the beat index within the section. fsb takes the directory
  // and node beats with cmp, and the type and template beats with msg. The
  // bus is driven from the output register, which holds a beat until every
  // unit of its table is ready in the same cycle. The checks below run on
  // the beat as it enters the register.
  reg  [       2:0] table_id;
  reg  [      11:0] table_addr;
  reg               table_beat;

  always @(*) begin
    table_beat = 1'b1;
    table_id   = OFG_TBL_TYPE;
    table_addr = 12'd0;
    if (in_types) begin
      table_id   = OFG_TBL_TYPE;
      table_addr = {{(12 - BEAT_W) {1'b0}}, offset_types};
    end else if (in_quant) begin
      table_id   = OFG_TBL_QUANT;
      table_addr = {{(12 - BEAT_W) {1'b0}}, offset_quant};
    end else if (in_template) begin
      table_id   = OFG_TBL_TEMPLATE;
      table_addr = {{(12 - BEAT_W) {1'b0}}, offset_template};
    end else if (in_directory) begin
      table_id   = OFG_TBL_DIRECTORY;
      table_addr = {{(12 - BEAT_W) {1'b0}}, offset_directory};
    end else if (in_nodes) begin
      table_id   = OFG_TBL_NODE;
      table_addr = {{(12 - BEAT_W) {1'b0}}, offset_nodes};
    end else if (in_leaves) begin
      table_id   = OFG_TBL_LEAF;
      table_addr = {{(12 - BEAT_W) {1'b0}}, offset_leaves};
    end else begin
      table_beat = 1'b0;
    end
  end

  // output register
  reg         out_valid_q;
  reg [  2:0] out_table_q;
  reg [ 11:0] out_addr_q;
  reg [127:0] out_data_q;
  reg         out_ready;

  always @(*) begin
    case (out_table_q)
      OFG_TBL_TYPE, OFG_TBL_TEMPLATE:  out_ready = msg_pw_ready && fsb_pw_ready;
      OFG_TBL_QUANT:                   out_ready = msg_pw_ready && ist_pw_ready;
      OFG_TBL_DIRECTORY, OFG_TBL_NODE: out_ready = fsb_pw_ready && cmp_pw_ready;
      OFG_TBL_LEAF:                    out_ready = acc_pw_ready;
      default:                         out_ready = 1'b0;
    endcase
  end

  wire out_take = out_valid_q && out_ready;
  wire take = active_q && beat_valid && (beat_q != BEAT_END) &&
              (!table_beat || !out_valid_q || out_take);
  wire out_load = take && table_beat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (start) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= 1'b1;
    end else if (out_take) begin
      out_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (out_load) begin
      out_table_q <= table_id;
      out_addr_q  <= table_addr;
      out_data_q  <= beat_data;
    end
  end

  assign beat_ready = take;
  assign pw_valid   = out_valid_q;
  assign pw_table   = out_table_q;
  assign pw_bank    = bank_q;
  assign pw_addr    = out_addr_q;
  assign pw_data    = out_data_q;

  // Each unit writes a taken beat from its own input copy one cycle later,
  // and keeps its ready low while a write is still pending after that. The
  // status therefore waits two cycles after the last take for every ready.
  reg [1:0] take_age_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_age_q <= 2'd0;
    end else if (out_take) begin
      take_age_q <= 2'd1;
    end else if (take_age_q != 2'd2) begin
      take_age_q <= take_age_q + 2'd1;
    end
  end

  wire units_ready = msg_pw_ready && ist_pw_ready && fsb_pw_ready && cmp_pw_ready && acc_pw_ready;
  wire writes_landed = !out_valid_q && (take_age_q == 2'd2) && units_ready;

  // ==========================================================================
  // CRC
  // ==========================================================================
  reg [31:0] crc_q;
  reg [31:0] crc_next;

  integer crc_bit;
  always @(*) begin
    for (crc_bit = 0; crc_bit < 32; crc_bit = crc_bit + 1) begin
      crc_next[crc_bit] = ^({beat_data, crc_q} & CRC_MASKS[crc_bit*160+:160]);
    end
  end

  // ==========================================================================
  // Header
  // ==========================================================================
  wire [7:0] data_byte0 = beat_data[7:0];
  wire [31:0] field_buy = beat_data[95:64];
  wire [31:0] field_sell = beat_data[127:96];

  wire buy_fits = (field_buy[31:23] == {9{field_buy[23]}});
  wire sell_fits = (field_sell[31:23] == {9{field_sell[23]}});
  wire header0_bad = (beat_data[31:0] != OFG_IMG_MAGIC) || (beat_data[47:32] != OFG_IMG_VERSION)
                   || (beat_data[55:48] > 8'd3) || (beat_data[63:57] != 7'd0);
  wire threshold_bad = !buy_fits || !sell_fits || ($signed(field_sell) >= $signed(field_buy));
  wire header1_bad = (data_byte0 > 8'd15) || (beat_data[127:8] != 120'd0);
  wire header_zero_bad = (beat_data != 128'd0);

  // nodes per group and the heap bits of a group position, by shape
  reg [COUNT_W:0] node_count;

  always @(*) begin
    case (hdr_shape)
      OFG_SHAPE_D4: node_count = 8'd120;
      OFG_SHAPE_D5: node_count = 8'd124;
      OFG_SHAPE_D6: node_count = 8'd126;
      default:      node_count = 8'd127;
    endcase
  end

  wire [6:0] heap_mask = (7'd1 << (3'd4 + {1'b0, hdr_shape})) - 7'd1;

  // ==========================================================================
  // Type table
  // ==========================================================================
  reg [15:0] type_entry_q[0:OFG_TYPES-1];
  reg types_bad;
  reg types_dup;
  integer ti;
  integer ua;
  integer ub;

  always @(*) begin
    types_bad = 1'b0;
    for (ti = 0; ti < 8; ti = ti + 1) begin
      if (beat_data[16*ti+14] || (beat_data[16*ti+8+:6] > 6'd32)) begin
        types_bad = 1'b1;
      end
    end
  end

  // distinct codes, checked on the stored table at the template section
  always @(*) begin
    types_dup = 1'b0;
    for (ua = 0; ua < OFG_TYPES; ua = ua + 1) begin
      for (ub = ua + 1; ub < OFG_TYPES; ub = ub + 1) begin
        if (type_entry_q[ua][OFG_TYPE_VALID_BIT] && type_entry_q[ub][OFG_TYPE_VALID_BIT] &&
            (type_entry_q[ua][7:0] == type_entry_q[ub][7:0])) begin
          types_dup = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Quantizers
  // ==========================================================================
  wire quant_bad = (beat_data[71:70] != 2'd0) || (beat_data[127:72] != 56'd0);

  // ==========================================================================
  // Templates
  // ==========================================================================
  wire [3:0] tpl_type = offset_template[6:3];
  wire [4:0] tpl_first = {offset_template[2:0], 2'b00};
  wire tpl_fresh = (offset_template[2:0] == 3'd0);
  wire tpl_last = (offset_template[2:0] == 3'd7);
  wire [5:0] tpl_count = type_entry_q[tpl_type][13:8];

  reg [16:0] tpl_end_q;
  reg [3:0] tpl_roles_q;
  reg [5:0] tpl_derived_q;
  reg [63:0] tpl_feats_q;
  reg [63:0] delivered_q[0:OFG_TYPES-1];

  reg [16:0] tpl_end;
  reg [3:0] tpl_roles;
  reg [5:0] tpl_derived;
  reg [63:0] tpl_feats;
  reg tpl_bad;
  reg [31:0] entry;
  reg [1:0] entry_kind;
  reg [5:0] entry_feat;
  reg [16:0] entry_end;
  reg [2:0] entry_select;
  integer ei;

  always @(*) begin
    tpl_end     = tpl_fresh ? 17'd0 : tpl_end_q;
    tpl_roles   = tpl_fresh ? 4'd0 : tpl_roles_q;
    tpl_derived = tpl_fresh ? 6'd0 : tpl_derived_q;
    tpl_feats   = tpl_fresh ? 64'd0 : tpl_feats_q;
    tpl_bad     = 1'b0;
    for (ei = 0; ei < 4; ei = ei + 1) begin
      entry        = beat_data[32*ei+:32];
      entry_kind   = entry[OFG_TPL_KIND_LSB+:2];
      entry_feat   = entry[OFG_TPL_FEAT_LSB+:6];
      entry_end    = {1'b0, entry[15:0]} + {14'd0, entry[OFG_TPL_WIDTH_LSB+:3]} + 17'd1;
      entry_select = entry[2:0];
      if ({1'b0, tpl_first} + ei[5:0] >= tpl_count) begin
        if (entry != 32'd0) begin
          tpl_bad = 1'b1;
        end
      end else begin
        case (entry_kind)
          OFG_TPL_FIELD: begin
            if (entry_end < tpl_end) begin
              tpl_bad = 1'b1;
            end
            tpl_end = entry_end;
            if (entry[OFG_TPL_ROLE_LSB+:2] != OFG_ROLE_NONE) begin
              if (tpl_roles[entry[OFG_TPL_ROLE_LSB+:2]]) begin
                tpl_bad = 1'b1;
              end
              tpl_roles[entry[OFG_TPL_ROLE_LSB+:2]] = 1'b1;
            end
            if (entry[OFG_TPL_LAND_BIT]) begin
              if (tpl_feats[entry_feat]) begin
                tpl_bad = 1'b1;
              end
              tpl_feats[entry_feat] = 1'b1;
            end
          end
          OFG_TPL_DERIVED, OFG_TPL_CONST: begin
            if (!entry[OFG_TPL_LAND_BIT] || (entry[22:16] != 7'd0) || tpl_feats[entry_feat]) begin
              tpl_bad = 1'b1;
            end
            tpl_feats[entry_feat] = 1'b1;
            if (entry_kind == OFG_TPL_DERIVED) begin
              if ((entry[15:3] != 13'd0) || (entry_select > 3'd5) ||
                  tpl_derived[entry_select]) begin
                tpl_bad = 1'b1;
              end
              tpl_derived[entry_select] = 1'b1;
            end
          end
          default: tpl_bad = 1'b1;
        endcase
      end
    end
    if (tpl_last) begin
      if ((tpl_derived != 6'd0) && !tpl_roles[OFG_ROLE_KEY]) begin
        tpl_bad = 1'b1;
      end
      if ((tpl_derived[OFG_DRV_PRICE_DIFF] || tpl_derived[OFG_DRV_EWMA_DIFF]) &&
          !tpl_roles[OFG_ROLE_PRICE]) begin
        tpl_bad = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Directory
  // ==========================================================================
  // Beat b holds the entries of feature b/2 for groups 8(b mod 2) to
  // 8(b mod 2) + 7. Each group keeps a bitmap of the list records that its
  // runs cover, so overlaps and gaps are found without comparing runs.
  wire [5:0] dir_feature = offset_directory[6:1];
  wire dir_half = offset_directory[0];

  reg [OFG_GROUP_RECS-1:0] used_q[0:OFG_GROUPS-1];
  reg [OFG_FEATS-1:0] drives_q;
  reg first_drives_q;
  reg [COUNT_W-1:0] driving_q;

  reg [OFG_GROUP_RECS-1:0] run_mask[0:DIR_PER_BEAT-1];
  reg [OFG_DIR_W:0] dir_entry;
  reg [OFG_REC_IDX_W-1:0] run_start;
  reg [OFG_RUN_LEN_W-1:0] run_length;
  reg [OFG_RUN_LEN_W:0] run_end;
  reg dir_bad;
  reg dir_overlap;
  reg dir_drives;
  integer di;
  integer dr;

  always @(*) begin
    dir_bad     = 1'b0;
    dir_overlap = 1'b0;
    dir_drives  = 1'b0;
    for (di = 0; di < DIR_PER_BEAT; di = di + 1) begin
      dir_entry  = beat_data[16*di+:16];
      run_start  = dir_entry[OFG_DIR_START_LSB+:OFG_REC_IDX_W];
      run_length = dir_entry[OFG_DIR_LEN_LSB+:OFG_RUN_LEN_W];
      run_end    = {2'b00, run_start} + {1'b0, run_length};
      for (dr = 0; dr < OFG_GROUP_RECS; dr = dr + 1) begin
        run_mask[di][dr] = (dr >= run_start) && (dr < run_end);
      end
      if (dir_entry[OFG_DIR_W] || ((run_length == 8'd0) && (dir_entry != 16'd0)) ||
          (run_end > {1'b0, node_count})) begin
        dir_bad = 1'b1;
      end
      if ((used_q[{dir_half, di[2:0]}] & run_mask[di]) != {OFG_GROUP_RECS{1'b0}}) begin
        dir_overlap = 1'b1;
      end
      if (run_length != 8'd0) begin
        dir_drives = 1'b1;
      end
    end
  end

  wire feature_drives = dir_drives || (dir_half && first_drives_q);

  // every run of a group inside [0, node count) with no overlap adds up to
  // the node count exactly when the group's bitmap is full
  reg [OFG_GROUP_RECS-1:0] list_span;
  reg run_sum_bad;
  integer ls;

  always @(*) begin
    for (ls = 0; ls < OFG_GROUP_RECS; ls = ls + 1) begin
      list_span[ls] = ls < node_count;
    end
    run_sum_bad = 1'b0;
    for (ls = 0; ls < OFG_GROUPS; ls = ls + 1) begin
      if (used_q[ls] != list_span) begin
        run_sum_bad = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Node lists
  // ==========================================================================
  // Beat b holds records 4(b mod 32) to 4(b mod 32) + 3 of group b/32, so a
  // group's records arrive together and one bitmap of seen positions serves
  // every group in turn.
  wire [4:0] node_step = offset_nodes[4:0];
  wire node_first = node_step == 5'd0;

  reg [OFG_GROUP_LEAVES-1:0] seen_q;
  wire [OFG_GROUP_LEAVES-1:0] seen_before = node_first ? {OFG_GROUP_LEAVES{1'b0}} : seen_q;

  reg [31:0] record;
  reg [OFG_POS_W-1:0] record_pos[0:REC_PER_BEAT-1];
  reg [REC_PER_BEAT-1:0] record_live;
  reg [OFG_GROUP_LEAVES-1:0] node_hits;
  reg node_bad;
  integer ni;
  integer nj;

  always @(*) begin
    node_hits = {OFG_GROUP_LEAVES{1'b0}};
    node_bad  = 1'b0;
    for (ni = 0; ni < REC_PER_BEAT; ni = ni + 1) begin
      record          = beat_data[32*ni+:32];
      record_pos[ni]  = record[OFG_REC_POS_LSB+:OFG_POS_W];
      record_live[ni] = {1'b0, node_step, ni[1:0]} < node_count;
      if (record_live[ni]) begin
        if ((record[31:23] != 9'd0) || ((record_pos[ni] & heap_mask) == 7'd0) ||
            seen_before[record_pos[ni]]) begin
          node_bad = 1'b1;
        end
        node_hits[record_pos[ni]] = 1'b1;
      end else if (record != 32'd0) begin
        node_bad = 1'b1;
      end
    end
    for (ni = 0; ni < REC_PER_BEAT; ni = ni + 1) begin
      for (nj = ni + 1; nj < REC_PER_BEAT; nj = nj + 1) begin
        if (record_live[ni] && record_live[nj] && (record_pos[ni] == record_pos[nj])) begin
          node_bad = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Leaves
  // ==========================================================================
  wire [6:0] leaf_index = {offset_leaves[5:0], 1'b0};
  wire tree_first = (leaf_index & heap_mask) == 7'd0;
  wire tree_last = ((leaf_index + 7'd2) & heap_mask) == 7'd0;

  wire signed [17:0] leaf0_value = $signed({{2{beat_data[15]}}, beat_data[15:0]});
  wire signed [17:0] leaf1_value = $signed({{2{beat_data[79]}}, beat_data[79:64]});
  wire signed [17:0] leaf0_min = leaf0_value - $signed({2'b00, beat_data[31:16]});
  wire signed [17:0] leaf1_min = leaf1_value - $signed({2'b00, beat_data[95:80]});
  wire signed [17:0] leaf0_max = leaf0_value + $signed({2'b00, beat_data[47:32]});
  wire signed [17:0] leaf1_max = leaf1_value + $signed({2'b00, beat_data[111:96]});

  reg signed [17:0] tree_min_q;
  reg signed [17:0] tree_max_q;
  reg tree_min_zero_q;
  reg tree_max_zero_q;

  wire min_zero_now = (tree_min_zero_q && !tree_first) || (beat_data[31:16] == 16'd0) ||
                      (beat_data[95:80] == 16'd0);
  wire max_zero_now = (tree_max_zero_q && !tree_first) || (beat_data[47:32] == 16'd0) ||
                      (beat_data[111:96] == 16'd0);
  wire leaf_bad = (beat_data[63:48] != 16'd0) || (beat_data[127:112] != 16'd0) ||
                  (leaf0_min != leaf1_min) || (leaf0_max != leaf1_max) ||
                  (!tree_first && ((leaf0_min != tree_min_q) || (leaf0_max != tree_max_q))) ||
                  (tree_last && (!min_zero_now || !max_zero_now));

  // ==========================================================================
  // Delivery
  // ==========================================================================
  reg delivery_bad;
  integer vi;

  always @(*) begin
    delivery_bad = 1'b0;
    for (vi = 0; vi < OFG_TYPES; vi = vi + 1) begin
      if (type_entry_q[vi][OFG_TYPE_VALID_BIT] && ((drives_q & ~delivered_q[vi]) != 64'd0)) begin
        delivery_bad = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Sequencing and error capture
  // ==========================================================================
  reg [ERRORS-1:0] errors_q;
  reg finishing_q;
  reg [7:0] code;
  integer si;

  wire stream_over = (beat_q == BEAT_END) || ((reader_error != 2'b00) && !reader_busy);

  always @(*) begin
    code = OFG_ST_OK;
    if (errors_q[ERR_SLVERR]) begin
      code = OFG_LD_SLVERR;
    end else if (errors_q[ERR_DECERR]) begin
      code = OFG_LD_DECERR;
    end else if (errors_q[ERR_CRC]) begin
      code = OFG_LD_CRC;
    end else if (errors_q[ERR_HEADER]) begin
      code = OFG_LD_HEADER;
    end else if (errors_q[ERR_THRESHOLD]) begin
      code = OFG_LD_THRESHOLD;
    end else if (errors_q[ERR_TYPES]) begin
      code = OFG_LD_TYPES;
    end else if (errors_q[ERR_TEMPLATE]) begin
      code = OFG_LD_TEMPLATE;
    end else if (errors_q[ERR_QUANT]) begin
      code = OFG_LD_QUANT;
    end else if (errors_q[ERR_DIRECTORY]) begin
      code = OFG_LD_DIRECTORY;
    end else if (errors_q[ERR_OVERLAP]) begin
      code = OFG_LD_OVERLAP;
    end else if (errors_q[ERR_RUN_SUM]) begin
      code = OFG_LD_RUN_SUM;
    end else if (errors_q[ERR_DRIVING]) begin
      code = OFG_LD_DRIVING;
    end else if (errors_q[ERR_COVERAGE]) begin
      code = OFG_LD_COVERAGE;
    end else if (errors_q[ERR_LEAVES]) begin
      code = OFG_LD_LEAVES;
    end else if (errors_q[ERR_DELIVERY]) begin
      code = OFG_LD_DELIVERY;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q        <= 1'b0;
      finishing_q     <= 1'b0;
      done            <= 1'b0;
      result          <= OFG_ST_OK;
      beat_q          <= {BEAT_W{1'b0}};
      bank_q          <= 1'b0;
      crc_expected_q  <= 32'd0;
      crc_q           <= 32'hFFFF_FFFF;
      errors_q        <= {ERRORS{1'b0}};
      hdr_shape       <= OFG_SHAPE_D4;
      hdr_early       <= 1'b0;
      hdr_buy         <= 24'd0;
      hdr_sell        <= 24'd0;
      hdr_ewma_k      <= 4'd0;
      leaf_lsum       <= 24'd0;
      leaf_usum       <= 24'd0;
      tpl_end_q       <= 17'd0;
      tpl_roles_q     <= 4'd0;
      tpl_derived_q   <= 6'd0;
      tpl_feats_q     <= 64'd0;
      drives_q        <= 64'd0;
      first_drives_q  <= 1'b0;
      driving_q       <= {COUNT_W{1'b0}};
      seen_q          <= {OFG_GROUP_LEAVES{1'b0}};
      tree_min_q      <= 18'sd0;
      tree_max_q      <= 18'sd0;
      tree_min_zero_q <= 1'b0;
      tree_max_zero_q <= 1'b0;
      for (si = 0; si < OFG_TYPES; si = si + 1) begin
        type_entry_q[si] <= 16'd0;
        delivered_q[si]  <= 64'd0;
      end
      for (si = 0; si < OFG_GROUPS; si = si + 1) begin
        used_q[si] <= {OFG_GROUP_RECS{1'b0}};
      end
    end else begin
      done <= 1'b0;

      if (start) begin
        active_q       <= 1'b1;
        finishing_q    <= 1'b0;
        beat_q         <= {BEAT_W{1'b0}};
        bank_q         <= bank;
        crc_expected_q <= crc_expected;
        crc_q          <= 32'hFFFF_FFFF;
        errors_q       <= {ERRORS{1'b0}};
        leaf_lsum      <= 24'd0;
        leaf_usum      <= 24'd0;
        drives_q       <= 64'd0;
        driving_q      <= {COUNT_W{1'b0}};
        for (si = 0; si < OFG_TYPES; si = si + 1) begin
          type_entry_q[si] <= 16'd0;
          delivered_q[si]  <= 64'd0;
        end
        for (si = 0; si < OFG_GROUPS; si = si + 1) begin
          used_q[si] <= {OFG_GROUP_RECS{1'b0}};
        end
      end else if (active_q && !finishing_q && stream_over) begin
        // final checks need the complete tables, so they run one cycle later
        finishing_q <= 1'b1;
        if (reader_error == 2'b10) begin
          errors_q[ERR_SLVERR] <= 1'b1;
        end
        if (reader_error == 2'b11) begin
          errors_q[ERR_DECERR] <= 1'b1;
        end
        if (~crc_q != crc_expected_q) begin
          errors_q[ERR_CRC] <= 1'b1;
        end
        if (run_sum_bad) begin
          errors_q[ERR_RUN_SUM] <= 1'b1;
        end
        if (driving_q > DRIVING_LIMIT) begin
          errors_q[ERR_DRIVING] <= 1'b1;
        end
        if (delivery_bad) begin
          errors_q[ERR_DELIVERY] <= 1'b1;
        end
      end else if (finishing_q) begin
        if (writes_landed) begin
          active_q    <= 1'b0;
          finishing_q <= 1'b0;
          done        <= 1'b1;
          result      <= code;
        end
      end else if (take) begin
        beat_q <= beat_q + 1'b1;
        crc_q  <= crc_next;

        if (beat_q == 0) begin
          if (header0_bad) begin
            errors_q[ERR_HEADER] <= 1'b1;
          end
          if (threshold_bad) begin
            errors_q[ERR_THRESHOLD] <= 1'b1;
          end
          hdr_shape <= beat_data[49:48];
          hdr_early <= beat_data[56];
          hdr_buy   <= field_buy[23:0];
          hdr_sell  <= field_sell[23:0];
        end
        if (beat_q == 1) begin
          if (header1_bad) begin
            errors_q[ERR_HEADER] <= 1'b1;
          end
          hdr_ewma_k <= data_byte0[3:0];
        end
        if (((in_header && (beat_q >= 2)) || in_reserved) && header_zero_bad) begin
          errors_q[ERR_HEADER] <= 1'b1;
        end

        if (in_types) begin
          if (types_bad) begin
            errors_q[ERR_TYPES] <= 1'b1;
          end
          for (si = 0; si < 8; si = si + 1) begin
            type_entry_q[{offset_types[0], si[2:0]}] <= beat_data[16*si+:16];
          end
        end

        if (in_quant && quant_bad) begin
          errors_q[ERR_QUANT] <= 1'b1;
        end

        if (in_template) begin
          if (tpl_fresh && (tpl_type == 4'd0) && types_dup) begin
            errors_q[ERR_TYPES] <= 1'b1;
          end
          if (tpl_bad) begin
            errors_q[ERR_TEMPLATE] <= 1'b1;
          end
          tpl_end_q     <= tpl_end;
          tpl_roles_q   <= tpl_roles;
          tpl_derived_q <= tpl_derived;
          tpl_feats_q   <= tpl_feats;
          if (tpl_last) begin
            delivered_q[tpl_type] <= tpl_feats;
          end
        end

        if (in_directory) begin
          if (dir_bad) begin
            errors_q[ERR_DIRECTORY] <= 1'b1;
          end
          if (dir_overlap) begin
            errors_q[ERR_OVERLAP] <= 1'b1;
          end
          for (si = 0; si < DIR_PER_BEAT; si = si + 1) begin
            used_q[{dir_half, si[2:0]}] <= used_q[{dir_half, si[2:0]}] | run_mask[si];
          end
          first_drives_q <= dir_drives;
          if (dir_half && feature_drives) begin
            drives_q[dir_feature] <= 1'b1;
            driving_q             <= driving_q + 1'b1;
          end
        end

        if (in_nodes) begin
          if (node_bad) begin
            errors_q[ERR_COVERAGE] <= 1'b1;
          end
          seen_q <= seen_before | node_hits;
        end

        if (in_leaves) begin
          if (leaf_bad) begin
            errors_q[ERR_LEAVES] <= 1'b1;
          end
          if (tree_first) begin
            tree_min_q <= leaf0_min;
            tree_max_q <= leaf0_max;
          end
          tree_min_zero_q <= min_zero_now;
          tree_max_zero_q <= max_zero_now;
          if (tree_last) begin
            leaf_lsum <= leaf_lsum + {{6{leaf0_min[17]}}, leaf0_min};
            leaf_usum <= leaf_usum + {{6{leaf0_max[17]}}, leaf0_max};
          end
        end
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_offsets = ^{offset_types[BEAT_W-1:1], offset_quant[BEAT_W-1:6],
                          offset_template[BEAT_W-1:7], offset_directory[BEAT_W-1:7],
                          offset_nodes[BEAT_W-1:9], offset_leaves[BEAT_W-1:10]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
