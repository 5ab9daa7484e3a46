// ============================================================================
// ofg_fsb_dir.v
// Feature directory, four lookups per cycle
// ============================================================================

module ofg_fsb_dir (
    clk,
    rd_en,
    rd_bank,
    rd_feat,
    rd_data,
    mdl_pw_valid,
    mdl_pw_table,
    mdl_pw_bank,
    mdl_pw_addr,
    mdl_pw_data,
    pw_take
);

  `include "ofg_params.vh"

  parameter integer LANE_BANKS = 64;

  // One image beat holds the entries of eight lane banks, and each beat maps
  // onto one slice memory so that writes need no assembly.
  localparam integer SLICE_BANKS = OFG_PW_DATA_W / 16;
  localparam integer SLICES = (LANE_BANKS + SLICE_BANKS - 1) / SLICE_BANKS;
  localparam integer SLICE_SEL_W = $clog2(SLICE_BANKS);
  localparam integer SLICE_W = SLICE_BANKS * OFG_DIR_ENTRY_W;
  localparam integer WORDS = 2 * OFG_FEATS;
  localparam integer WORD_ADDR_W = 1 + OFG_FEAT_ID_W;
  localparam integer ENTRY_STRIDE = 16;
  localparam integer LANE_DATA_W = LANE_BANKS * OFG_DIR_ENTRY_W;
  localparam integer BEAT_ADDR_TOP = SLICE_SEL_W + OFG_FEAT_ID_W;

  input wire clk;

  // lookups, one per landing lane
  input wire [OFG_LAND-1:0] rd_en;
  input wire rd_bank;
  input wire [OFG_LAND*OFG_FEAT_ID_W-1:0] rd_feat;
  output wire [OFG_LAND*LANE_DATA_W-1:0] rd_data;

  // profile writes
  input wire mdl_pw_valid;
  input wire [OFG_PW_TABLE_W-1:0] mdl_pw_table;
  input wire mdl_pw_bank;
  input wire [OFG_PW_ADDR_W-1:0] mdl_pw_addr;
  input wire [OFG_PW_DATA_W-1:0] mdl_pw_data;
  input wire pw_take;

  // ==========================================================================
  // Write decode
  // ==========================================================================
  wire [SLICE_SEL_W-1:0] wr_slice = mdl_pw_addr[SLICE_SEL_W-1:0];
  wire [OFG_FEAT_ID_W-1:0] wr_feat = mdl_pw_addr[BEAT_ADDR_TOP-1:SLICE_SEL_W];
  wire wr_in_range = (mdl_pw_addr[OFG_PW_ADDR_W-1:BEAT_ADDR_TOP] == 0);
  wire wr_hit = mdl_pw_valid & pw_take & (mdl_pw_table == OFG_TBL_DIRECTORY) & wr_in_range;
  wire [WORD_ADDR_W-1:0] wr_addr = {mdl_pw_bank, wr_feat};

  reg [SLICE_W-1:0] wr_word;
  integer j;

  always @(*) begin
    for (j = 0; j < SLICE_BANKS; j = j + 1) begin
      wr_word[j*OFG_DIR_ENTRY_W+:OFG_DIR_ENTRY_W] = mdl_pw_data[j*ENTRY_STRIDE+:OFG_DIR_ENTRY_W];
    end
  end

  // ==========================================================================
  // Slice memories, one copy per landing lane
  // ==========================================================================
  genvar lane;
  genvar slice;
  generate
    for (lane = 0; lane < OFG_LAND; lane = lane + 1) begin : g_lane
      /* verilator lint_off UNUSEDSIGNAL */
      // the last slice is partly empty when LANE_BANKS is not a multiple of eight
      wire [SLICES*SLICE_W-1:0] lane_data;
      /* verilator lint_on UNUSEDSIGNAL */

      for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
        localparam [SLICE_SEL_W-1:0] SLICE_ID = slice;

        ofg_ram_1r1w #(
            .WIDTH (SLICE_W),
            .DEPTH (WORDS),
            .ADDR_W(WORD_ADDR_W)
        ) u_ram (
            .clk    (clk),
            .rd_en  (rd_en[lane]),
            .rd_addr({rd_bank, rd_feat[lane*OFG_FEAT_ID_W+:OFG_FEAT_ID_W]}),
            .rd_data(lane_data[slice*SLICE_W+:SLICE_W]),
            .wr_en  (wr_hit && wr_slice == SLICE_ID),
            .wr_addr(wr_addr),
            .wr_data(wr_word)
        );
      end

      assign rd_data[lane*LANE_DATA_W+:LANE_DATA_W] = lane_data[LANE_DATA_W-1:0];
    end
  endgenerate

endmodule
