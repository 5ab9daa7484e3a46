// ============================================================================
// ofg_msg_tables.v
// Profile pw_write copy, type tables, landing lists
// ============================================================================

module ofg_msg_tables (
    clk,
    rst_n,
    mdl_pw_valid,
    mdl_pw_table,
    mdl_pw_bank,
    mdl_pw_addr,
    mdl_pw_data,
    pw_ready,
    quant_we,
    quant_bank,
    quant_feat,
    quant_data,
    type_table,
    info_count,
    info_start,
    info_need,
    summary,
    rd_en0,
    rd_en1,
    rd_addr0,
    rd_addr1,
    rd_row0,
    rd_row1
);

  `include "ofg_params.vh"
  `include "ofg_msg_layout.vh"
  `include "ofg_image.vh"

  parameter integer TYPES = OFG_TYPES;

  // --------------------------------------------------------------------------
  // Local layout
  // --------------------------------------------------------------------------
  localparam integer TABLES = 2 * TYPES;
  localparam integer ROWS = OFG_TPL_ENTRIES / OFG_LIST_ROW;
  localparam integer KEY_W = OFG_PW_TABLE_W + 1 + OFG_PW_ADDR_W;

  input wire clk;
  input wire rst_n;

  // profile writes, address is the beat within the section
  input wire mdl_pw_valid;
  input wire [OFG_PW_TABLE_W-1:0] mdl_pw_table;
  input wire mdl_pw_bank;
  input wire [OFG_PW_ADDR_W-1:0] mdl_pw_addr;
  input wire [OFG_PW_DATA_W-1:0] mdl_pw_data;
  output wire pw_ready;

  // quantizer writes, one per beat
  output wire quant_we;
  output wire quant_bank;
  output wire [OFG_FEAT_ID_W-1:0] quant_feat;
  output wire [QUANT_W-1:0] quant_data;

  // per bank and type, item bank*16+type
  output wire [TABLES*16-1:0] type_table;
  output wire [TABLES*OFG_TPL_COUNT_W-1:0] info_count;
  output wire [TABLES*START_W-1:0] info_start;
  output wire [TABLES*NEED_W-1:0] info_need;
  output wire [TABLES*SUM_W-1:0] summary;

  // landing list rows, one memory per bank
  input wire rd_en0;
  input wire rd_en1;
  input wire [RAM_ADDR_W-1:0] rd_addr0;
  input wire [RAM_ADDR_W-1:0] rd_addr1;
  output wire [OFG_LIST_ROW_W-1:0] rd_row0;
  output wire [OFG_LIST_ROW_W-1:0] rd_row1;

  // ==========================================================================
  // Input copy
  // ==========================================================================
  // The bus is registered before any use. A beat is copied only while ready
  // is high. The loader holds a beat until every unit of its table is ready,
  // so the same beat can be copied again in a later cycle. The key of the
  // last beat retired is kept until the bus shows no beat, and a copy with
  // that key is dropped.
  reg pw_ready_q;
  reg pw_valid_q;
  reg [OFG_PW_TABLE_W-1:0] pw_table_q;
  reg pw_bank_q;
  reg [OFG_PW_ADDR_W-1:0] pw_addr_q;
  reg [OFG_PW_DATA_W-1:0] pw_data_q;
  reg pw_offered_q;
  reg pw_last_valid_q;
  reg [KEY_W-1:0] pw_last_key_q;
  reg flush_q;
  reg [1:0] flush_row_q;

  wire pw_accept = mdl_pw_valid && pw_ready_q;
  wire [KEY_W-1:0] pw_key = {pw_table_q, pw_bank_q, pw_addr_q};
  wire pw_repeat = pw_last_valid_q && (pw_key == pw_last_key_q);
  wire pw_template = (pw_table_q == OFG_TBL_TEMPLATE) && (pw_addr_q < 12'd128);
  wire pw_wait = pw_template && !pw_repeat && flush_q;
  wire pw_retire = pw_valid_q && !pw_wait;
  wire pw_write = pw_retire && !pw_repeat;

  wire type_we = pw_write && (pw_table_q == OFG_TBL_TYPE) && (pw_addr_q < 12'd2);
  wire template_we = pw_write && pw_template;

  assign quant_we   = pw_write && (pw_table_q == OFG_TBL_QUANT) && (pw_addr_q < 12'd64);
  assign quant_bank = pw_bank_q;
  assign quant_feat = pw_addr_q[OFG_FEAT_ID_W-1:0];
  assign quant_data = pw_data_q[QUANT_W-1:0];

  wire [2:0] beat_index = pw_addr_q[2:0];
  wire beat_final = beat_index == 3'd7;
  wire flush_next = (template_we && beat_final) || (flush_q && (flush_row_q != ROWS[1:0] - 2'd1));

  // Ready is dropped while list rows are still to be written, and while a
  // template beat waits for them, so a ready unit never owes a write.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pw_ready_q      <= 1'b0;
      pw_valid_q      <= 1'b0;
      pw_offered_q    <= 1'b0;
      pw_last_valid_q <= 1'b0;
    end else begin
      pw_ready_q   <= !flush_next && !(pw_valid_q && !pw_retire);
      pw_offered_q <= mdl_pw_valid;
      if (pw_accept) begin
        pw_valid_q <= 1'b1;
      end else if (pw_retire) begin
        pw_valid_q <= 1'b0;
      end
      if (!pw_offered_q) begin
        pw_last_valid_q <= 1'b0;
      end else if (pw_retire) begin
        pw_last_valid_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (pw_offered_q && pw_retire) begin
      pw_last_key_q <= pw_key;
    end
    if (pw_accept) begin
      pw_table_q <= mdl_pw_table;
      pw_bank_q  <= mdl_pw_bank;
      pw_addr_q  <= mdl_pw_addr;
      pw_data_q  <= mdl_pw_data;
    end
  end

  assign pw_ready = pw_ready_q;

  // ==========================================================================
  // Type tables
  // ==========================================================================
  reg [15:0] type_q[0:TABLES-1];

  genvar g;
  generate
    for (g = 0; g < TABLES; g = g + 1) begin : g_type
      localparam integer BANK = g / TYPES;
      localparam integer TYPE = g % TYPES;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          type_q[g] <= 16'd0;
        end else if (type_we && (pw_bank_q == BANK[0]) && (pw_addr_q[0] == TYPE[3])) begin
          type_q[g] <= pw_data_q[16*(TYPE%8)+:16];
        end
      end
      assign type_table[16*g+:16] = type_q[g];
    end
  endgenerate

  // ==========================================================================
  // Beat decode
  // ==========================================================================
  // Fields fill the list from entry 0 up and constants from entry 31 down, so
  // the list read from the constants' first entry and wrapping at 32 has the
  // constants ahead of the fields in template order.
  wire [OFG_TYPE_W-1:0] beat_type = pw_addr_q[6:3];
  wire beat_first = beat_index == 3'd0;

  reg [OFG_TPL_COUNT_W-1:0] fields_q;
  reg [OFG_TPL_COUNT_W-1:0] consts_q;
  reg [NEED_W-1:0] need_q;
  reg [SUM_W-1:0] sum_q;
  reg [OFG_LIST_W-1:0] stage_q[0:OFG_TPL_ENTRIES-1];

  reg [OFG_TPL_COUNT_W-1:0] fields_next;
  reg [OFG_TPL_COUNT_W-1:0] consts_next;
  reg [NEED_W-1:0] need_next;
  reg [SUM_W-1:0] sum_next;
  reg [3:0] put;
  reg [4:0] put_index[0:3];
  reg [OFG_LIST_W-1:0] put_entry[0:3];
  reg [31:0] entry;
  reg [1:0] kind;
  reg [3:0] width;
  reg [NEED_W-1:0] field_end;
  integer select;
  integer j;

  wire [OFG_TPL_COUNT_W-1:0] fields_from = beat_first ? {OFG_TPL_COUNT_W{1'b0}} : fields_q;
  wire [OFG_TPL_COUNT_W-1:0] consts_from = beat_first ? {OFG_TPL_COUNT_W{1'b0}} : consts_q;
  wire [NEED_W-1:0] need_from = beat_first ? {NEED_W{1'b0}} : need_q;
  wire [SUM_W-1:0] sum_from = beat_first ? {SUM_W{1'b0}} : sum_q;

  always @(*) begin
    fields_next = fields_from;
    consts_next = consts_from;
    need_next   = need_from;
    sum_next    = sum_from;
    for (j = 0; j < 4; j = j + 1) begin
      entry        = pw_data_q[32*j+:32];
      kind         = entry[OFG_TPL_KIND_LSB+:2];
      width        = {1'b0, entry[OFG_TPL_WIDTH_LSB+:3]} + 4'd1;
      field_end    = {1'b0, entry[OFG_TPL_ARG_LSB+:16]} + {13'd0, width};
      select       = {29'd0, entry[OFG_TPL_ARG_LSB+:3]};
      put[j]       = 1'b0;
      put_index[j] = 5'd0;
      put_entry[j] = {OFG_LIST_W{1'b0}};
      case (kind)
        OFG_TPL_FIELD: begin
          if (field_end > need_next) begin
            need_next = field_end;
          end
          if (entry[OFG_TPL_LAND_BIT] || (entry[OFG_TPL_ROLE_LSB+:2] != OFG_ROLE_NONE)) begin
            put[j] = 1'b1;
            put_index[j] = fields_next[4:0];
            put_entry[j] = {1'b0, entry[29:16], field_end[16] ? 16'hFFFF : field_end[15:0] - 16'd1};
            fields_next = fields_next + 1'b1;
          end
          case (entry[OFG_TPL_ROLE_LSB+:2])
            OFG_ROLE_KEY:   sum_next[SUM_KEY] = 1'b1;
            OFG_ROLE_PRICE: sum_next[SUM_PRICE] = 1'b1;
            OFG_ROLE_SIZE:  sum_next[SUM_SIZE] = 1'b1;
            default:        ;
          endcase
        end
        OFG_TPL_CONST: begin
          put[j] = 1'b1;
          put_index[j] = 5'd31 - consts_next[4:0];
          put_entry[j] = {
            1'b1, entry[OFG_TPL_FEAT_LSB+:OFG_FEAT_ID_W], 1'b1, 7'd0, entry[OFG_TPL_ARG_LSB+:16]
          };
          consts_next = consts_next + 1'b1;
        end
        OFG_TPL_DERIVED: begin
          if (select < OFG_DERIVED) begin
            sum_next[SUM_DMASK+select] = 1'b1;
            sum_next[SUM_DFEAT+OFG_FEAT_ID_W*select+:OFG_FEAT_ID_W] =
                entry[OFG_TPL_FEAT_LSB+:OFG_FEAT_ID_W];
          end
        end
        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Staging and row write-out
  // ==========================================================================
  reg flush_bank_q;
  reg [OFG_TYPE_W-1:0] flush_type_q;
  integer e;
  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q      <= 1'b0;
      flush_row_q  <= 2'd0;
      flush_bank_q <= 1'b0;
    end else begin
      if (template_we && beat_final) begin
        flush_q      <= 1'b1;
        flush_row_q  <= 2'd0;
        flush_bank_q <= pw_bank_q;
      end else if (flush_q) begin
        flush_row_q <= flush_row_q + 2'd1;
        if (flush_row_q == ROWS[1:0] - 2'd1) begin
          flush_q <= 1'b0;
        end
      end
    end
  end

  // The loader sends every template from its first beat, so the running
  // counts are always loaded before a later beat adds to them.
  always @(posedge clk) begin
    if (template_we) begin
      fields_q <= fields_next;
      consts_q <= consts_next;
      need_q   <= need_next;
      sum_q    <= sum_next;
    end
    if (template_we && beat_final) begin
      flush_type_q <= beat_type;
    end
  end

  always @(posedge clk) begin
    if (template_we) begin
      for (e = 0; e < OFG_TPL_ENTRIES; e = e + 1) begin
        for (k = 0; k < 4; k = k + 1) begin
          if (put[k] && (put_index[k] == e[4:0])) begin
            stage_q[e] <= put_entry[k];
          end
        end
      end
    end
  end

  reg [OFG_LIST_ROW_W-1:0] flush_data;
  integer r;

  always @(*) begin
    flush_data = {OFG_LIST_ROW_W{1'b0}};
    for (r = 0; r < OFG_LIST_ROW; r = r + 1) begin
      flush_data[OFG_LIST_W*r+:OFG_LIST_W] = stage_q[{flush_row_q, r[2:0]}];
    end
  end

  ofg_ram_1r1w #(
      .WIDTH (OFG_LIST_ROW_W),
      .DEPTH (1 << RAM_ADDR_W),
      .ADDR_W(RAM_ADDR_W)
  ) u_bank0 (
      .clk    (clk),
      .rd_en  (rd_en0),
      .rd_addr(rd_addr0),
      .rd_data(rd_row0),
      .wr_en  (flush_q && !flush_bank_q),
      .wr_addr({flush_type_q, flush_row_q}),
      .wr_data(flush_data)
  );

  ofg_ram_1r1w #(
      .WIDTH (OFG_LIST_ROW_W),
      .DEPTH (1 << RAM_ADDR_W),
      .ADDR_W(RAM_ADDR_W)
  ) u_bank1 (
      .clk    (clk),
      .rd_en  (rd_en1),
      .rd_addr(rd_addr1),
      .rd_data(rd_row1),
      .wr_en  (flush_q && flush_bank_q),
      .wr_addr({flush_type_q, flush_row_q}),
      .wr_data(flush_data)
  );

  // ==========================================================================
  // Per-type list length, first entry, extent and summary
  // ==========================================================================
  reg [OFG_TPL_COUNT_W-1:0] count_q[0:TABLES-1];
  reg [START_W-1:0] start_q[0:TABLES-1];
  reg [NEED_W-1:0] extent_q[0:TABLES-1];
  reg [SUM_W-1:0] summary_q[0:TABLES-1];

  wire [OFG_TPL_COUNT_W-1:0] list_count = fields_next + consts_next;
  wire [START_W-1:0] list_start = 5'd0 - consts_next[4:0];

  // Count and start feed the row space of both banks as soon as the type
  // entry is valid, which the loader writes ahead of the templates, so they
  // keep their reset. Only the active bank's extent and summary are used, and
  // a bank becomes active only after a clean load.
  generate
    for (g = 0; g < TABLES; g = g + 1) begin : g_info
      localparam integer BANK = g / TYPES;
      localparam integer TYPE = g % TYPES;
      wire info_we = template_we && beat_final && (pw_bank_q == BANK[0]) &&
          (beat_type == TYPE[OFG_TYPE_W-1:0]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q[g] <= {OFG_TPL_COUNT_W{1'b0}};
          start_q[g] <= {START_W{1'b0}};
        end else if (info_we) begin
          count_q[g] <= list_count;
          start_q[g] <= list_start;
        end
      end

      always @(posedge clk) begin
        if (info_we) begin
          extent_q[g]  <= need_next;
          summary_q[g] <= sum_next;
        end
      end
      assign info_count[OFG_TPL_COUNT_W*g+:OFG_TPL_COUNT_W] = count_q[g];
      assign info_start[START_W*g+:START_W] = start_q[g];
      assign info_need[NEED_W*g+:NEED_W] = extent_q[g];
      assign summary[SUM_W*g+:SUM_W] = summary_q[g];
    end
  endgenerate

endmodule
