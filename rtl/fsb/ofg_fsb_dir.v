// ============================================================================
// ofg_fsb_dir.v
// Node-list directory, one copy per landing slot
// ============================================================================

module ofg_fsb_dir (
    clk,
    rd_en,
    rd_addr,
    rd_data,
    pw_write,
    pw_bank,
    pw_addr,
    pw_data
);

  `include "ofg_params.vh"

  parameter integer GROUPS = OFG_GROUPS;
  parameter integer READS = OFG_MSG_LAND + OFG_IST_LAND;

  // A directory beat holds one feature in eight groups, so each copy is split
  // into parts of eight groups and a beat writes one whole part word. GROUPS
  // is either at most eight or a multiple of eight.
  localparam integer BEAT_GROUPS = OFG_PW_DATA_W / 16;
  localparam integer PART_GROUPS = (GROUPS < BEAT_GROUPS) ? GROUPS : BEAT_GROUPS;
  localparam integer PARTS = (GROUPS + BEAT_GROUPS - 1) / BEAT_GROUPS;
  localparam integer PART_W = PART_GROUPS * OFG_DIR_W;
  localparam integer ENTRY_W = GROUPS * OFG_DIR_W;
  localparam integer ADDR_W = 1 + OFG_FEAT_ID_W;
  localparam integer WORDS = 2 * OFG_FEATS;
  localparam integer PART_SEL_W = 1;
  localparam integer BEAT_TOP = PART_SEL_W + OFG_FEAT_ID_W;

  input wire clk;

  // reads, address {bank, feature}
  input wire [READS-1:0] rd_en;
  input wire [READS*ADDR_W-1:0] rd_addr;
  output wire [READS*ENTRY_W-1:0] rd_data;

  // registered directory beats
  input wire pw_write;
  input wire pw_bank;
  input wire [OFG_PW_ADDR_W-1:0] pw_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  // bit 15 of every entry is reserved
  input wire [OFG_PW_DATA_W-1:0] pw_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Write decode
  // ==========================================================================
  wire [PART_SEL_W-1:0] wr_part = pw_addr[PART_SEL_W-1:0];
  wire [OFG_FEAT_ID_W-1:0] wr_feat = pw_addr[BEAT_TOP-1:PART_SEL_W];
  wire wr_in_range = (pw_addr[OFG_PW_ADDR_W-1:BEAT_TOP] == 0);
  wire wr_hit = pw_write & wr_in_range;
  wire [ADDR_W-1:0] wr_addr = {pw_bank, wr_feat};

  reg [PART_W-1:0] wr_word;
  integer j;

  always @(*) begin
    for (j = 0; j < PART_GROUPS; j = j + 1) begin
      wr_word[j*OFG_DIR_W+:OFG_DIR_W] = pw_data[j*16+:OFG_DIR_W];
    end
  end

  // ==========================================================================
  // Copies
  // ==========================================================================
  genvar read;
  genvar part;
  generate
    for (read = 0; read < READS; read = read + 1) begin : g_read
      for (part = 0; part < PARTS; part = part + 1) begin : g_part
        localparam [PART_SEL_W-1:0] PART_ID = part;

        ofg_ram_1r1w #(
            .WIDTH (PART_W),
            .DEPTH (WORDS),
            .ADDR_W(ADDR_W)
        ) u_ram (
            .clk    (clk),
            .rd_en  (rd_en[read]),
            .rd_addr(rd_addr[read*ADDR_W+:ADDR_W]),
            .rd_data(rd_data[read*ENTRY_W+part*PART_W+:PART_W]),
            .wr_en  (wr_hit && (wr_part == PART_ID)),
            .wr_addr(wr_addr),
            .wr_data(wr_word)
        );
      end
    end
  endgenerate

endmodule
