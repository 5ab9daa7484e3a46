// ============================================================================
// ofg_msg_tables.v
// Type tables, template summaries and template memories
// ============================================================================

module ofg_msg_tables (
    clk,
    rst_n,
    pw_type_we,
    pw_template_we,
    pw_bank,
    pw_addr,
    pw_data,
    type_table,
    summary,
    even_addr,
    odd_addr,
    even_row,
    odd_row
);

  `include "ofg_params.vh"
  `include "ofg_image.vh"

  // --------------------------------------------------------------------------
  // Local layout
  // --------------------------------------------------------------------------
  localparam integer ENTRY_W = 48;
  localparam integer ROW_W = 4 * ENTRY_W;
  localparam integer TPL_ADDR_W = 7;
  localparam integer SUM_KEY = 0;
  localparam integer SUM_PRICE = 1;
  localparam integer SUM_SIZE = 2;
  localparam integer SUM_DMASK = 3;
  localparam integer SUM_DFEAT = SUM_DMASK + OFG_DERIVED;
  localparam integer SUM_W = SUM_DFEAT + OFG_DERIVED * OFG_FEAT_ID_W;

  input wire clk;
  input wire rst_n;

  // profile writes
  input wire pw_type_we;
  input wire pw_template_we;
  input wire pw_bank;
  input wire [TPL_ADDR_W-1:0] pw_addr;
  input wire [OFG_PW_DATA_W-1:0] pw_data;

  // type tables and summaries, item bank*16+type
  output wire [2*OFG_TYPES*16-1:0] type_table;
  output wire [2*OFG_TYPES*SUM_W-1:0] summary;

  // template rows
  input wire [TPL_ADDR_W-1:0] even_addr;
  input wire [TPL_ADDR_W-1:0] odd_addr;
  output wire [ROW_W-1:0] even_row;
  output wire [ROW_W-1:0] odd_row;

  localparam integer TABLES = 2 * OFG_TYPES;

  // ==========================================================================
  // Type tables
  // ==========================================================================
  reg [15:0] type_q[0:TABLES-1];

  genvar g;
  generate
    for (g = 0; g < TABLES; g = g + 1) begin : g_type
      localparam [4:0] INDEX = g;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          type_q[g] <= 16'd0;
        end else if (pw_type_we && (INDEX[4:3] == {pw_bank, pw_addr[0]})) begin
          type_q[g] <= pw_data[16*(g%8)+:16];
        end
      end
      assign type_table[16*g+:16] = type_q[g];
    end
  endgenerate

  // ==========================================================================
  // Template rows
  // ==========================================================================
  // Each entry is stored with its last body byte, offset + width - 1, clamped
  // to 16 bits, so the walk compares without an adder.
  wire [3:0] tpl_type = pw_addr[6:3];
  wire [2:0] tpl_row = pw_addr[2:0];
  wire [OFG_TPL_COUNT_W-1:0] tpl_count = type_table[16*{pw_bank, tpl_type}+OFG_TYPE_COUNT_LSB+:OFG_TPL_COUNT_W];
  reg [ROW_W-1:0] row_wdata;
  reg [SUM_W-1:0] row_summary;
  integer j;
  reg [31:0] entry;
  reg [16:0] last_byte;
  reg [3:0] width;
  reg [5:0] index;
  reg [31:0] select;

  always @(*) begin
    row_summary = {SUM_W{1'b0}};
    row_wdata   = {ROW_W{1'b0}};
    for (j = 0; j < 4; j = j + 1) begin
      entry     = pw_data[32*j+:32];
      width     = {1'b0, entry[OFG_TPL_WIDTH_LSB+:3]} + 4'd1;
      last_byte = {1'b0, entry[OFG_TPL_ARG_LSB+:16]} + {13'd0, width} - 17'd1;
      if (last_byte[16]) begin
        last_byte = 17'h0_FFFF;
      end
      row_wdata[ENTRY_W*j+:ENTRY_W] = {last_byte[15:0], entry};
      select = {29'd0, entry[OFG_TPL_ARG_LSB+:3]};
      index = {1'b0, tpl_row, 2'd0} + j[5:0];
      if (index < tpl_count) begin
        if (entry[OFG_TPL_KIND_LSB+:2] == OFG_TPL_FIELD) begin
          case (entry[OFG_TPL_ROLE_LSB+:2])
            OFG_ROLE_KEY:   row_summary[SUM_KEY] = 1'b1;
            OFG_ROLE_PRICE: row_summary[SUM_PRICE] = 1'b1;
            OFG_ROLE_SIZE:  row_summary[SUM_SIZE] = 1'b1;
            default:        ;
          endcase
        end
        if ((entry[OFG_TPL_KIND_LSB+:2] == OFG_TPL_DERIVED) && (select < OFG_DERIVED)) begin
          row_summary[SUM_DMASK+select] = 1'b1;
          row_summary[SUM_DFEAT+OFG_FEAT_ID_W*select+:OFG_FEAT_ID_W] =
              entry[OFG_TPL_FEAT_LSB+:OFG_FEAT_ID_W];
        end
      end
    end
  end

  ofg_ram_1r1w #(
      .WIDTH (ROW_W),
      .DEPTH (1 << TPL_ADDR_W),
      .ADDR_W(TPL_ADDR_W)
  ) u_even (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(even_addr),
      .rd_data(even_row),
      .wr_en  (pw_template_we && !tpl_row[0]),
      .wr_addr({pw_bank, tpl_type, tpl_row[2:1]}),
      .wr_data(row_wdata)
  );

  ofg_ram_1r1w #(
      .WIDTH (ROW_W),
      .DEPTH (1 << TPL_ADDR_W),
      .ADDR_W(TPL_ADDR_W)
  ) u_odd (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(odd_addr),
      .rd_data(odd_row),
      .wr_en  (pw_template_we && tpl_row[0]),
      .wr_addr({pw_bank, tpl_type, tpl_row[2:1]}),
      .wr_data(row_wdata)
  );

  // ==========================================================================
  // Template summaries
  // ==========================================================================
  // Rows of one type arrive in order, so row 0 restarts the summary. A later
  // derived entry with the same select overwrites the feature id.
  reg     [          SUM_W-1:0] summary_q  [0:TABLES-1];
  reg     [SUM_W-SUM_DFEAT-1:0] dfeat_keep;
  integer                       s;

  always @(*) begin
    dfeat_keep = summary[SUM_W*{pw_bank, tpl_type}+SUM_DFEAT+:SUM_W-SUM_DFEAT];
    for (s = 0; s < OFG_DERIVED; s = s + 1) begin
      if (row_summary[SUM_DMASK+s]) begin
        dfeat_keep[OFG_FEAT_ID_W*s+:OFG_FEAT_ID_W] =
            row_summary[SUM_DFEAT+OFG_FEAT_ID_W*s+:OFG_FEAT_ID_W];
      end
    end
  end

  generate
    for (g = 0; g < TABLES; g = g + 1) begin : g_summary
      localparam [4:0] INDEX = g;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          summary_q[g] <= {SUM_W{1'b0}};
        end else if (pw_template_we && (INDEX == {pw_bank, tpl_type})) begin
          if (tpl_row == 3'd0) begin
            summary_q[g] <= row_summary;
          end else begin
            summary_q[g] <= {dfeat_keep, summary_q[g][SUM_DFEAT-1:0] | row_summary[SUM_DFEAT-1:0]};
          end
        end
      end
      assign summary[SUM_W*g+:SUM_W] = summary_q[g];
    end
  endgenerate

endmodule
