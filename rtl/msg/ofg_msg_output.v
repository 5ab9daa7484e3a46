// ============================================================================
// ofg_msg_output.v
// Landing, end, instrument state and event outputs
// ============================================================================

module ofg_msg_output (
    clk,
    rst_n,
    ann_valid,
    ann_ready,
    ann_ctx,
    ann_mask,
    land_valid,
    land_ctx,
    land_mask,
    end_valid,
    end_ctx,
    end_count,
    end_flags,
    ends_idle,
    fsb_end_valid,
    fsb_end_ctx,
    fsb_end_count,
    fsb_end_flags,
    rec_fire,
    rec_time,
    fire_class,
    fire_type,
    summary,
    bank,
    alloc_ctx,
    cur_ctx,
    key_valid,
    key,
    price_valid,
    price,
    size_valid,
    size,
    ist_ready,
    ist_free,
    ist_ok,
    ist_start_valid,
    ist_start_ctx,
    ist_start_bank,
    ist_start_flags,
    ist_start_has_key,
    ist_start_has_price,
    ist_start_has_size,
    ist_start_dmask,
    ist_start_dfeat,
    ist_start_time,
    ist_key_valid,
    ist_key_ctx,
    ist_key,
    ist_price_valid,
    ist_price_ctx,
    ist_price,
    ist_size_valid,
    ist_size_ctx,
    ist_size,
    ist_end_valid,
    ist_end_ctx,
    ist_end_abort,
    rx_valid,
    rx_ready,
    ev_zero,
    ev_datagram,
    ev_held,
    csr_event
);

  `include "ofg_params.vh"
  `include "ofg_msg_layout.vh"

  parameter integer LANDINGS = OFG_MSG_LAND;
  parameter integer TYPES = OFG_TYPES;

  // --------------------------------------------------------------------------
  // Local layout
  // --------------------------------------------------------------------------
  localparam integer TABLES = 2 * TYPES;

  // message classes
  localparam [1:0] CL_NORMAL = 2'd0;
  localparam [1:0] CL_ABORT = 2'd1;
  localparam [1:0] CL_UNKNOWN = 2'd2;
  localparam [1:0] CL_NO_MODEL = 2'd3;

  // statistics events
  localparam integer EV_MESSAGE = 0;
  localparam integer EV_UNKNOWN = 1;
  localparam integer EV_ABORT = 2;
  localparam integer EV_NO_MODEL = 3;
  localparam integer EV_ZERO = 4;
  localparam integer EV_DATAGRAM = 5;
  localparam integer EV_HELD = 6;
  localparam integer EV_STALL = 7;

  input wire clk;
  input wire rst_n;

  // announce and landing
  input wire ann_valid;
  input wire ann_ready;
  input wire [OFG_CTX_W-1:0] ann_ctx;
  input wire [LANDINGS-1:0] ann_mask;
  output wire land_valid;
  output wire [OFG_CTX_W-1:0] land_ctx;
  output wire [LANDINGS-1:0] land_mask;

  // message end from the walk and to fsb
  input wire end_valid;
  input wire [OFG_CTX_W-1:0] end_ctx;
  input wire [OFG_TPL_COUNT_W-1:0] end_count;
  input wire [OFG_FLAGS_W-1:0] end_flags;
  output wire ends_idle;
  output wire fsb_end_valid;
  output wire [OFG_CTX_W-1:0] fsb_end_ctx;
  output wire [OFG_TPL_COUNT_W-1:0] fsb_end_count;
  output wire [OFG_FLAGS_W-1:0] fsb_end_flags;

  // message start
  input wire rec_fire;
  input wire [OFG_TIME_W-1:0] rec_time;
  input wire [1:0] fire_class;
  input wire [OFG_TYPE_W-1:0] fire_type;
  input wire [TABLES*SUM_W-1:0] summary;
  input wire bank;
  input wire [OFG_CTX_W-1:0] alloc_ctx;

  // raw values of the message under walk
  input wire [OFG_CTX_W-1:0] cur_ctx;
  input wire key_valid;
  input wire [OFG_KEY_W-1:0] key;
  input wire price_valid;
  input wire [OFG_RAW_W-1:0] price;
  input wire size_valid;
  input wire [OFG_RAW_W-1:0] size;

  // instrument state
  input wire ist_ready;
  output wire ist_free;
  output wire ist_ok;
  output reg ist_start_valid;
  output reg [OFG_CTX_W-1:0] ist_start_ctx;
  output reg ist_start_bank;
  output reg [OFG_FLAGS_W-1:0] ist_start_flags;
  output reg ist_start_has_key;
  output reg ist_start_has_price;
  output reg ist_start_has_size;
  output reg [OFG_DERIVED-1:0] ist_start_dmask;
  output reg [OFG_DERIVED*OFG_FEAT_ID_W-1:0] ist_start_dfeat;
  output reg [OFG_TIME_W-1:0] ist_start_time;
  output reg ist_key_valid;
  output reg [OFG_CTX_W-1:0] ist_key_ctx;
  output reg [OFG_KEY_W-1:0] ist_key;
  output reg ist_price_valid;
  output reg [OFG_CTX_W-1:0] ist_price_ctx;
  output reg [OFG_RAW_W-1:0] ist_price;
  output reg ist_size_valid;
  output reg [OFG_CTX_W-1:0] ist_size_ctx;
  output reg [OFG_RAW_W-1:0] ist_size;
  output reg ist_end_valid;
  output reg [OFG_CTX_W-1:0] ist_end_ctx;
  output reg ist_end_abort;

  // statistics
  input wire rx_valid;
  input wire rx_ready;
  input wire ev_zero;
  input wire ev_datagram;
  input wire ev_held;
  output reg [7:0] csr_event;

  // ==========================================================================
  // Landing beats and message ends
  // ==========================================================================
  wire                          beat = ann_valid && ann_ready;
  reg                           land_s2;
  reg     [      OFG_CTX_W-1:0] land_ctx_s2;
  reg     [       LANDINGS-1:0] land_mask_s2;
  reg                           land_s3;
  reg     [      OFG_CTX_W-1:0] land_ctx_s3;
  reg     [       LANDINGS-1:0] land_mask_s3;
  reg     [                2:0] end_v_q;
  reg     [      OFG_CTX_W-1:0] end_ctx_q                                     [0:2];
  reg     [OFG_TPL_COUNT_W-1:0] end_count_q                                   [0:2];
  reg     [    OFG_FLAGS_W-1:0] end_flags_q                                   [0:2];
  integer                       s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_s2 <= 1'b0;
      land_s3 <= 1'b0;
      end_v_q <= 3'd0;
    end else begin
      land_s2 <= beat;
      land_s3 <= land_s2;

      // the end trails the message's last landing by one cycle
      end_v_q <= {end_v_q[1:0], end_valid};
    end
  end

  always @(posedge clk) begin
    land_ctx_s2    <= ann_ctx;
    land_mask_s2   <= ann_mask;
    land_ctx_s3    <= land_ctx_s2;
    land_mask_s3   <= land_mask_s2;
    end_ctx_q[0]   <= end_ctx;
    end_count_q[0] <= end_count;
    end_flags_q[0] <= end_flags;
    for (s = 1; s < 3; s = s + 1) begin
      end_ctx_q[s]   <= end_ctx_q[s-1];
      end_count_q[s] <= end_count_q[s-1];
      end_flags_q[s] <= end_flags_q[s-1];
    end
  end

  assign ends_idle     = end_v_q == 3'd0;
  assign land_valid    = land_s3;
  assign land_ctx      = land_ctx_s3;
  assign land_mask     = land_mask_s3;

  assign fsb_end_valid = end_v_q[2];
  assign fsb_end_ctx   = end_ctx_q[2];
  assign fsb_end_count = end_count_q[2];
  assign fsb_end_flags = end_flags_q[2];

  // ==========================================================================
  // Instrument state events
  // ==========================================================================
  // All outputs to ist move as one bundle. A start that cannot join the
  // bundle waits in start_pend, and a message end always waits one bundle
  // so that it trails the message's own key, price and size.
  reg alive_q;
  reg start_pend_q;
  reg [OFG_CTX_W-1:0] pend_ctx_q;
  reg pend_bank_q;
  reg [OFG_FLAGS_W-1:0] pend_flags_q;
  reg [SUM_W-1:0] pend_summary_q;
  reg [OFG_TIME_W-1:0] pend_time_q;
  reg end_pend_q;
  reg [OFG_CTX_W-1:0] end_pend_ctx_q;
  reg end_pend_abort_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  wire bundle_busy = ist_start_valid || ist_key_valid || ist_price_valid || ist_size_valid ||
                     ist_end_valid;
  wire bundle_load = alive_q && (!bundle_busy || ist_ready);

  assign ist_free = !start_pend_q;
  assign ist_ok   = bundle_load && !(start_pend_q && (pend_ctx_q == cur_ctx));

  reg [OFG_FLAGS_W-1:0] start_flags;
  always @(*) begin
    start_flags                    = {OFG_FLAGS_W{1'b0}};
    start_flags[OFG_FLAG_NO_MODEL] = fire_class == CL_NO_MODEL;
    start_flags[OFG_FLAG_UNKNOWN]  = fire_class == CL_UNKNOWN;
    start_flags[OFG_FLAG_ABORT]    = fire_class == CL_ABORT;
  end

  wire [SUM_W-1:0] fire_summary = (fire_class == CL_NORMAL) ?
      summary[SUM_W*TYPES*bank+SUM_W*fire_type+:SUM_W] : {SUM_W{1'b0}};
  wire start_v = start_pend_q || rec_fire;
  wire [OFG_CTX_W-1:0] start_ctx = start_pend_q ? pend_ctx_q : alloc_ctx;
  wire start_bank = start_pend_q ? pend_bank_q : bank;
  wire [OFG_FLAGS_W-1:0] start_flag_v = start_pend_q ? pend_flags_q : start_flags;
  wire [SUM_W-1:0] start_summary = start_pend_q ? pend_summary_q : fire_summary;
  wire [OFG_TIME_W-1:0] start_time = start_pend_q ? pend_time_q : rec_time;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_pend_q    <= 1'b0;
      end_pend_q      <= 1'b0;
      ist_start_valid <= 1'b0;
      ist_key_valid   <= 1'b0;
      ist_price_valid <= 1'b0;
      ist_size_valid  <= 1'b0;
      ist_end_valid   <= 1'b0;
    end else if (bundle_load) begin
      start_pend_q    <= 1'b0;
      ist_start_valid <= start_v;
      ist_key_valid   <= key_valid;
      ist_price_valid <= price_valid;
      ist_size_valid  <= size_valid;
      ist_end_valid   <= end_pend_q;
      end_pend_q      <= end_valid;
    end else if (rec_fire) begin
      start_pend_q <= 1'b1;
    end
  end

  // bundle contents, each qualified by its own valid
  always @(posedge clk) begin
    if (bundle_load) begin
      ist_start_ctx       <= start_ctx;
      ist_start_bank      <= start_bank;
      ist_start_flags     <= start_flag_v;
      ist_start_has_key   <= start_summary[SUM_KEY];
      ist_start_has_price <= start_summary[SUM_PRICE];
      ist_start_has_size  <= start_summary[SUM_SIZE];
      ist_start_dmask     <= start_summary[SUM_DMASK+:OFG_DERIVED];
      ist_start_dfeat     <= start_summary[SUM_DFEAT+:OFG_DERIVED*OFG_FEAT_ID_W];
      ist_start_time      <= start_time;
      ist_key_ctx         <= cur_ctx;
      ist_key             <= key;
      ist_price_ctx       <= cur_ctx;
      ist_price           <= price;
      ist_size_ctx        <= cur_ctx;
      ist_size            <= size;
      ist_end_ctx         <= end_pend_ctx_q;
      ist_end_abort       <= end_pend_abort_q;
      end_pend_ctx_q      <= end_ctx;
      end_pend_abort_q    <= end_flags[OFG_FLAG_ABORT];
    end else if (rec_fire) begin
      pend_ctx_q     <= alloc_ctx;
      pend_bank_q    <= bank;
      pend_flags_q   <= start_flags;
      pend_summary_q <= fire_summary;
      pend_time_q    <= rec_time;
    end
  end

  // ==========================================================================
  // Statistics
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_event <= 8'd0;
    end else begin
      csr_event[EV_MESSAGE]  <= rec_fire;
      csr_event[EV_UNKNOWN]  <= rec_fire && (fire_class == CL_UNKNOWN);
      csr_event[EV_ABORT]    <= end_valid && end_flags[OFG_FLAG_ABORT];
      csr_event[EV_NO_MODEL] <= rec_fire && (fire_class == CL_NO_MODEL);
      csr_event[EV_ZERO]     <= ev_zero;
      csr_event[EV_DATAGRAM] <= ev_datagram;
      csr_event[EV_HELD]     <= ev_held;
      csr_event[EV_STALL]    <= rx_valid && !rx_ready;
    end
  end

endmodule
