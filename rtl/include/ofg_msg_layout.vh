// ============================================================================
// ofg_msg_layout.vh
// Internal record and ring layout of ofg_msg
// ============================================================================

// Every file of the message unit includes the whole table and uses part of it.
/* verilator lint_off UNUSEDPARAM */

// ----------------------------------------------------------------------------
// Ring and row lists
// ----------------------------------------------------------------------------
localparam integer RING_WORDS = 8;
localparam integer RING_ROWS  = 8;
localparam integer ROW_PTR_W  = 4;
localparam integer ROWS_W     = 3;
localparam integer P_W        = 6;
localparam integer START_W    = 5;
localparam integer NEED_W     = 17;
localparam integer RAM_ADDR_W = OFG_TYPE_W + 2;
localparam integer QUANT_W    = OFG_RAW_W + OFG_QSHIFT_W;

// ----------------------------------------------------------------------------
// Type summary
// ----------------------------------------------------------------------------
localparam integer SUM_KEY    = 0;
localparam integer SUM_PRICE  = 1;
localparam integer SUM_SIZE   = 2;
localparam integer SUM_DMASK  = 3;
localparam integer SUM_DFEAT  = SUM_DMASK + OFG_DERIVED;
localparam integer SUM_W      = SUM_DFEAT + OFG_DERIVED * OFG_FEAT_ID_W;
