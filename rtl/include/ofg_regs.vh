// ============================================================================
// ofg_regs.vh
// Register map, command descriptors and status codes
// ============================================================================

// Every unit includes the whole table and uses part of it.
/* verilator lint_off UNUSEDPARAM */

// ----------------------------------------------------------------------------
// Register byte addresses
// ----------------------------------------------------------------------------
localparam integer OFG_CSR_ADDR_W    = 16;
localparam [15:0] OFG_REG_ID         = 16'h0000;
localparam [15:0] OFG_REG_VERSION    = 16'h0004;
localparam [15:0] OFG_REG_IRQ_STATUS = 16'h0010;
localparam [15:0] OFG_REG_IRQ_MASK   = 16'h0014;
localparam [15:0] OFG_REG_ENGINE     = 16'h0020;
localparam [15:0] OFG_REG_BANKS      = 16'h0024;
localparam [15:0] OFG_REG_DESC0      = 16'h0100;
localparam [15:0] OFG_REG_DOORBELL   = 16'h0120;
localparam [15:0] OFG_REG_CREDIT     = 16'h0124;
localparam [15:0] OFG_REG_STATUS     = 16'h0128;
localparam [15:0] OFG_REG_STATUS_CNT = 16'h012C;
localparam [15:0] OFG_REG_FEED       = 16'h0200;
localparam [15:0] OFG_REG_UDP_PORT   = 16'h0204;
localparam [15:0] OFG_REG_VLAN       = 16'h0208;
localparam [15:0] OFG_REG_GROUP_EN   = 16'h0210;
localparam [15:0] OFG_REG_GROUP0     = 16'h0220;
localparam [15:0] OFG_REG_STATS      = 16'h0400;

localparam [31:0] OFG_ID_VALUE       = 32'h4F46_4731;
localparam [31:0] OFG_VERSION_VALUE  = 32'h0001_0000;
localparam integer OFG_DESC_WORDS    = 8;
localparam integer OFG_DESC_W        = 256;
localparam integer OFG_GROUP_ADDRS   = 8;
localparam integer OFG_CMD_CREDITS   = 16;
localparam integer OFG_STATS         = 32;

// reset values
localparam [31:0] OFG_FEED_RESET     = 32'h0004_0010;
localparam [31:0] OFG_VLAN_RESET     = 32'h0000_0003;

// interrupt causes
localparam integer OFG_IRQ_STATUS    = 0;
localparam integer OFG_IRQ_REFUSED   = 1;

// ----------------------------------------------------------------------------
// Command descriptor, word 0
// ----------------------------------------------------------------------------
localparam integer OFG_CMD_OP_LSB    = 0;
localparam integer OFG_CMD_TAG_LSB   = 8;
localparam integer OFG_CMD_BANK_BIT  = 16;
localparam integer OFG_CMD_FORCE_BIT = 17;
localparam integer OFG_CMD_NEXT_BIT  = 18;
localparam integer OFG_CMD_ENABLE_BIT = 19;
localparam integer OFG_CMD_RESET_BIT = 20;

localparam [3:0] OFG_OP_MDL_LOAD     = 4'd1;
localparam [3:0] OFG_OP_MDL_CANARY   = 4'd2;
localparam [3:0] OFG_OP_MDL_COMMIT   = 4'd3;
localparam [3:0] OFG_OP_MDL_ROLLBACK = 4'd4;
localparam [3:0] OFG_OP_INST_MAP     = 4'd5;
localparam [3:0] OFG_OP_INST_UNMAP   = 4'd6;
localparam [3:0] OFG_OP_REG_SET      = 4'd7;
localparam [3:0] OFG_OP_ENG_HALT     = 4'd8;
localparam [3:0] OFG_OP_ENG_RESUME   = 4'd9;

// ----------------------------------------------------------------------------
// Status word
// ----------------------------------------------------------------------------
localparam integer OFG_STS_VALID_BIT = 31;
localparam integer OFG_STS_OP_LSB    = 24;
localparam integer OFG_STS_TAG_LSB   = 16;
localparam integer OFG_STS_CODE_LSB  = 8;
localparam integer OFG_STS_DETAIL_LSB = 0;

localparam [7:0] OFG_ST_OK           = 8'h00;
localparam [7:0] OFG_ST_BUSY         = 8'h01;
localparam [7:0] OFG_ST_BAD_OPCODE   = 8'h02;
localparam [7:0] OFG_ST_BAD_ARG      = 8'h03;
localparam [7:0] OFG_ST_UNSUPPORTED  = 8'h04;
localparam [7:0] OFG_ST_NOT_CLEAN    = 8'h20;
localparam [7:0] OFG_ST_NO_CANARY    = 8'h21;
localparam [7:0] OFG_ST_SUPERSEDED   = 8'h22;
localparam [7:0] OFG_ST_ACTIVE       = 8'h23;
localparam [7:0] OFG_ST_NO_PREVIOUS  = 8'h30;
localparam [7:0] OFG_ST_MAP_FULL     = 8'h40;
localparam [7:0] OFG_ST_NOT_MAPPED   = 8'h41;
localparam [7:0] OFG_ST_REG_ARG      = 8'h50;

/* verilator lint_on UNUSEDPARAM */
