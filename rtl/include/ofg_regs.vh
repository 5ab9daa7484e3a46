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
localparam [15:0] OFG_REG_CYCLE_LO   = 16'h0028;
localparam [15:0] OFG_REG_CYCLE_HI   = 16'h002C;
localparam [15:0] OFG_REG_CANARY_INDEX = 16'h0030;
localparam [15:0] OFG_REG_CANARY_EXPECTED = 16'h0034;
localparam [15:0] OFG_REG_CANARY_SCORE = 16'h0038;
localparam [15:0] OFG_REG_CANARY_CHECKED = 16'h003C;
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
localparam [15:0] OFG_REG_LOG_CTRL   = 16'h0300;
localparam [15:0] OFG_REG_LOG_STATUS = 16'h0304;
localparam [15:0] OFG_REG_LOG_BASE_LO = 16'h0308;
localparam [15:0] OFG_REG_LOG_BASE_HI = 16'h030C;
localparam [15:0] OFG_REG_LOG_SIZE   = 16'h0310;
localparam [15:0] OFG_REG_LOG_WR_INDEX = 16'h0314;
localparam [15:0] OFG_REG_LOG_RD_INDEX = 16'h0318;
localparam [15:0] OFG_REG_STATS      = 16'h0400;

localparam [31:0] OFG_ID_VALUE       = 32'h4F46_4731;
localparam [31:0] OFG_VERSION_VALUE  = 32'h0002_0100;
localparam integer OFG_DESC_WORDS    = 8;
localparam integer OFG_DESC_W        = 256;
localparam integer OFG_GROUP_ADDRS   = 8;
localparam integer OFG_CMD_CREDITS   = 16;
localparam integer OFG_STATS         = 64;

// reset values
localparam [31:0] OFG_FEED_RESET     = 32'h0004_0010;
localparam [31:0] OFG_VLAN_RESET     = 32'h0000_0003;
localparam integer OFG_TYPE_OFF_MAX  = 15;

// interrupt causes
localparam integer OFG_IRQ_CAUSES    = 7;
localparam integer OFG_IRQ_STATUS    = 0;
localparam integer OFG_IRQ_REFUSED   = 1;
localparam integer OFG_IRQ_LOAD      = 2;
localparam integer OFG_IRQ_COMMIT    = 3;
localparam integer OFG_IRQ_CANARY    = 4;
localparam integer OFG_IRQ_LOG_FULL  = 5;
localparam integer OFG_IRQ_LOG_ERROR = 6;

// log control and status bits
localparam integer OFG_LOG_CTRL_ENABLE = 0;
localparam integer OFG_LOG_ST_BUSY   = 0;
localparam integer OFG_LOG_ST_FULL   = 1;
localparam integer OFG_LOG_ST_ERROR  = 2;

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
localparam [7:0] OFG_ST_MISMATCH     = 8'h24;
localparam [7:0] OFG_ST_STOPPED      = 8'h25;
localparam [7:0] OFG_ST_NO_PREVIOUS  = 8'h30;
localparam [7:0] OFG_ST_MAP_FULL     = 8'h40;
localparam [7:0] OFG_ST_NOT_MAPPED   = 8'h41;
localparam [7:0] OFG_ST_REG_ARG      = 8'h50;

// ----------------------------------------------------------------------------
// Statistics counter numbers
// ----------------------------------------------------------------------------
localparam integer OFG_STAT_FRAME    = 0;
localparam integer OFG_STAT_BAD_FCS  = 1;
localparam integer OFG_STAT_ERROR_CHAR = 2;
localparam integer OFG_STAT_LENGTH   = 3;
localparam integer OFG_STAT_HEADER   = 4;
localparam integer OFG_STAT_FILTERED = 5;
localparam integer OFG_STAT_ADMIT_DROP = 6;
localparam integer OFG_STAT_ADMITTED = 7;
localparam integer OFG_STAT_MSG_STARTED = 8;
localparam integer OFG_STAT_MSG_UNKNOWN = 9;
localparam integer OFG_STAT_MSG_ABORT = 10;
localparam integer OFG_STAT_MSG_NO_MODEL = 11;
localparam integer OFG_STAT_ZERO_PREFIX = 12;
localparam integer OFG_STAT_FRAMED   = 13;
localparam integer OFG_STAT_TPL_HELD = 14;
localparam integer OFG_STAT_PAYLOAD_STALL = 15;
localparam integer OFG_STAT_TRIGGER  = 16;
localparam integer OFG_STAT_SUP_HALTED = 17;
localparam integer OFG_STAT_SUP_DISABLED = 18;
localparam integer OFG_STAT_SUP_GROUP = 19;
localparam integer OFG_STAT_SUP_GLOBAL = 20;
localparam integer OFG_STAT_SUP_BUSY = 21;
localparam integer OFG_STAT_SUP_TABLE = 22;
localparam integer OFG_STAT_CANCEL   = 23;
localparam integer OFG_STAT_RETIRED  = 24;
localparam integer OFG_STAT_RET_ABORT = 25;
localparam integer OFG_STAT_RET_UNKNOWN = 26;
localparam integer OFG_STAT_RET_NO_MODEL = 27;
localparam integer OFG_STAT_RET_UNMAPPED = 28;
localparam integer OFG_STAT_BUY      = 29;
localparam integer OFG_STAT_SELL     = 30;
localparam integer OFG_STAT_NONE     = 31;
localparam integer OFG_STAT_EARLY    = 32;
localparam integer OFG_STAT_CONFIRM  = 33;
localparam integer OFG_STAT_LOG_WRITTEN = 34;
localparam integer OFG_STAT_LOG_RING_FULL = 35;
localparam integer OFG_STAT_LOG_FIFO_FULL = 36;
localparam integer OFG_STAT_LOG_ERROR = 37;
localparam integer OFG_STAT_CMD_OK   = 38;
localparam integer OFG_STAT_CMD_LOAD_FAIL = 39;
localparam integer OFG_STAT_CMD_FAIL = 40;
localparam integer OFG_STAT_REFUSED  = 41;
localparam integer OFG_STAT_EPOCH    = 42;
localparam integer OFG_STAT_FRAME_GOOD = 43;
localparam integer OFG_STAT_FRAME_CUT = 44;
localparam integer OFG_STAT_USED     = 45;

// ----------------------------------------------------------------------------
// Decision log ring and record, [msb:lsb]
// ----------------------------------------------------------------------------
localparam integer OFG_LOG_INDEX_W   = 24;
localparam integer OFG_LOG_REC_W     = 128;
localparam integer OFG_LOG_REC_BYTES = 16;
localparam integer OFG_LOG_SEQ_LSB   = 96;
localparam integer OFG_LOG_CYCLE_LSB = 64;
localparam integer OFG_LOG_SCORE_LSB = 40;
localparam integer OFG_LOG_EPOCH_LSB = 24;
localparam integer OFG_LOG_SLOT_LSB  = 12;
localparam integer OFG_LOG_DEC_LSB   = 10;
localparam integer OFG_LOG_FLAGS_LSB = 4;
localparam integer OFG_LOG_GAP_BIT   = 3;
localparam integer OFG_LOG_PHASE_BIT = 0;

/* verilator lint_on UNUSEDPARAM */
