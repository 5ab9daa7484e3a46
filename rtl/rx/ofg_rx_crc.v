// ============================================================================
// ofg_rx_crc.v
// Ethernet FCS check, 64 bits per cycle
// ============================================================================

module ofg_rx_crc (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        in_valid,
    input  wire        in_first,
    input  wire        in_final,
    input  wire [ 3:0] in_bytes,
    input  wire [63:0] in_data,
    output reg         fcs_valid,
    output reg         fcs_ok
);

  // --------------------------------------------------------------------------
  // Constant tables
  // --------------------------------------------------------------------------
  localparam [31:0] CRC_POLY = 32'hEDB88320;
  localparam [31:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam [31:0] CRC_RESIDUE = 32'hDEBB_20E3;

  function [31:0] crc_serial;
    input [31:0] state;
    input [63:0] data;
    input integer bits;
    integer i;
    reg [31:0] c;
    begin
      c = state;
      for (i = 0; i < bits; i = i + 1) begin
        c = (c[0] ^ data[i]) ? ((c >> 1) ^ CRC_POLY) : (c >> 1);
      end
      crc_serial = c;
    end
  endfunction

  function [32*64-1:0] data_rows;
    input integer unused;
    integer i, j;
    reg [31:0] column;
    begin
      data_rows = {32 * 64{1'b0}};
      for (j = 0; j < 64; j = j + 1) begin
        column = crc_serial(32'd0, 64'd1 << j, 64);
        for (i = 0; i < 32; i = i + 1) data_rows[i*64+j] = column[i];
      end
    end
  endfunction

  function [32*32-1:0] state_rows;
    input integer unused;
    integer i, j;
    reg [31:0] column;
    begin
      state_rows = {32 * 32{1'b0}};
      for (j = 0; j < 32; j = j + 1) begin
        column = crc_serial(32'd1 << j, 64'd0, 64);
        for (i = 0; i < 32; i = i + 1) state_rows[i*32+j] = column[i];
      end
    end
  endfunction

  // residue after m appended zero bytes, m = 0..8
  function [9*32-1:0] residue_table;
    input integer unused;
    integer m;
    begin
      residue_table = {9 * 32{1'b0}};
      for (m = 0; m < 9; m = m + 1) begin
        residue_table[m*32+:32] = crc_serial(CRC_RESIDUE, 64'd0, 8 * m);
      end
    end
  endfunction

  localparam [32*64-1:0] DATA_ROWS = data_rows(0);
  localparam [32*32-1:0] STATE_ROWS = state_rows(0);
  localparam [9*32-1:0] RESIDUES = residue_table(0);
  localparam [31:0] INIT_TERM = crc_serial(CRC_INIT, 64'd0, 64);

  // --------------------------------------------------------------------------
  // Data term
  // --------------------------------------------------------------------------
  // The data term is registered ahead of the state loop, so the loop itself
  // is one 32-input XOR per bit. A short last word is zero-padded and checked
  // against the residue advanced by the padding bytes, so no per-length
  // matrices are needed.
  reg [63:0] in_masked;
  wire [31:0] data_term;
  integer b;

  always @* begin
    for (b = 0; b < 8; b = b + 1) begin
      in_masked[8*b+:8] = (b < in_bytes) ? in_data[8*b+:8] : 8'h00;
    end
  end

  genvar gi;
  generate
    for (gi = 0; gi < 32; gi = gi + 1) begin : g_data
      assign data_term[gi] = ^(DATA_ROWS[gi*64+:64] & in_masked);
    end
  endgenerate

  reg [31:0] data_q;
  reg        data_valid_q;
  reg        data_first_q;
  reg        data_final_q;
  reg [ 3:0] data_pad_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid_q <= 1'b0;
      data_first_q <= 1'b0;
      data_final_q <= 1'b0;
    end else begin
      data_valid_q <= in_valid;
      data_first_q <= in_valid & in_first;
      data_final_q <= in_valid & in_final;
    end
  end

  always @(posedge clk) begin
    data_q     <= data_term;
    data_pad_q <= 4'd8 - in_bytes;
  end

  // --------------------------------------------------------------------------
  // State loop
  // --------------------------------------------------------------------------
  reg  [31:0] crc_q;
  reg         check_q;
  reg  [ 3:0] check_pad_q;
  wire [31:0] state_term;

  generate
    for (gi = 0; gi < 32; gi = gi + 1) begin : g_state
      assign state_term[gi] = ^(STATE_ROWS[gi*32+:32] & crc_q);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q   <= CRC_INIT;
      check_q <= 1'b0;
    end else begin
      if (data_valid_q) begin
        crc_q <= (data_first_q ? INIT_TERM : state_term) ^ data_q;
      end
      check_q <= data_final_q;
    end
  end

  always @(posedge clk) begin
    check_pad_q <= data_pad_q;
  end

  // --------------------------------------------------------------------------
  // Residue compare
  // --------------------------------------------------------------------------
  wire [31:0] residue = RESIDUES[check_pad_q*32+:32];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fcs_valid <= 1'b0;
      fcs_ok    <= 1'b0;
    end else begin
      fcs_valid <= check_q;
      fcs_ok    <= check_q & (crc_q == residue);
    end
  end

endmodule
