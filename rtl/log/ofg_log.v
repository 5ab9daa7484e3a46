// ============================================================================
// ofg_log.v
// Decision log records to the host ring
// ============================================================================

module ofg_log (
    clk,
    rst_n,
    fsb_log_valid,
    fsb_log_seq,
    fsb_log_slot,
    fsb_log_score,
    fsb_log_decision,
    fsb_log_flags,
    fsb_log_epoch,
    fsb_log_cycle,
    csr_log_enable,
    csr_log_base,
    csr_log_size,
    csr_log_size_write,
    csr_log_rd_index,
    log_csr_wr_index,
    log_csr_busy,
    log_csr_full,
    log_csr_event,
    log_csr_written,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awlock,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready
);

  `include "ofg_params.vh"
  `include "ofg_regs.vh"

  input wire clk;
  input wire rst_n;
  // retire stream
  input wire fsb_log_valid;
  input wire [OFG_SEQ_W-1:0] fsb_log_seq;
  input wire [OFG_SLOT_W-1:0] fsb_log_slot;
  input wire [OFG_SCORE_W-1:0] fsb_log_score;
  input wire [1:0] fsb_log_decision;
  input wire [OFG_FLAGS_W-1:0] fsb_log_flags;
  input wire [OFG_EPOCH_W-1:0] fsb_log_epoch;
  input wire [OFG_CYCLE_W-1:0] fsb_log_cycle;

  // ring registers
  input wire csr_log_enable;
  // the ring base is 16-byte aligned
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [63:0] csr_log_base;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [OFG_LOG_INDEX_W-1:0] csr_log_size;
  input wire csr_log_size_write;
  input wire [OFG_LOG_INDEX_W-1:0] csr_log_rd_index;
  output wire [OFG_LOG_INDEX_W-1:0] log_csr_wr_index;
  output wire log_csr_busy;
  output wire log_csr_full;
  output wire [OFG_LOG_EV_W-1:0] log_csr_event;
  output wire [4:0] log_csr_written;

  // AXI4 write channels
  output wire [3:0] m_axi_awid;
  output wire [63:0] m_axi_awaddr;
  output wire [7:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire m_axi_awlock;
  output wire [3:0] m_axi_awcache;
  output wire [2:0] m_axi_awprot;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [127:0] m_axi_wdata;
  output wire [15:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  // writes use one ID, so responses return in order
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [3:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire m_axi_bvalid;
  output wire m_axi_bready;

  localparam integer IDX_W = OFG_LOG_INDEX_W;
  localparam integer FIFO_DEPTH = 128;
  localparam integer FIFO_ADDR_W = 7;
  localparam integer BURST_MAX = 16;
  localparam integer OUTSTANDING = 16;
  localparam integer BEATS_W = 5;
  localparam integer PENDING_W = 8;
  localparam integer BOOK_W = IDX_W + 1 + BEATS_W;

  localparam [2:0] SIZE_16B = 3'd4;
  localparam [1:0] BURST_INCR = 2'b01;

  // ==========================================================================
  // Retire beat
  // ==========================================================================
  reg                   in_valid_q;
  reg [  OFG_SEQ_W-1:0] in_seq_q;
  reg [ OFG_SLOT_W-1:0] in_slot_q;
  reg [OFG_SCORE_W-1:0] in_score_q;
  reg [            1:0] in_decision_q;
  reg [OFG_FLAGS_W-1:0] in_flags_q;
  reg [OFG_EPOCH_W-1:0] in_epoch_q;
  reg [OFG_CYCLE_W-1:0] in_cycle_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= fsb_log_valid;
    end
  end

  always @(posedge clk) begin
    in_seq_q      <= fsb_log_seq;
    in_slot_q     <= fsb_log_slot;
    in_score_q    <= fsb_log_score;
    in_decision_q <= fsb_log_decision;
    in_flags_q    <= fsb_log_flags;
    in_epoch_q    <= fsb_log_epoch;
    in_cycle_q    <= fsb_log_cycle;
  end

  // ==========================================================================
  // Admission to the ring
  // ==========================================================================
  // Ring slots are claimed when a record enters the FIFO, so the full check
  // covers records still queued or in flight. alloc_next_q is the slot after
  // the newest claimed one.
  reg [IDX_W-1:0] alloc_next_q;
  reg alloc_phase_q;
  reg gap_q;
  reg recover_q;
  reg resync_q;
  reg error_seen_q;
  reg off_seen_q;
  reg reenabled_q;

  wire fifo_full;
  wire [FIFO_ADDR_W:0] fifo_count;
  wire size_small = (csr_log_size[IDX_W-1:1] == {(IDX_W - 1) {1'b0}});
  wire ring_full = size_small | (alloc_next_q == csr_log_rd_index);

  // LOG_CTRL.enable falls one cycle after an error response, so in that cycle
  // it still holds the value from before the error, or a write that the error
  // overrides. A record there is taken as released with logging off, unless
  // logging had been re-enabled in the recovery under way (reenabled_q).
  wire quiet = error_seen_q & !reenabled_q;
  wire offered = in_valid_q & csr_log_enable & !quiet;
  wire stalled = recover_q | resync_q | csr_log_size_write;
  wire drop_ring = offered & !stalled & ring_full;
  wire drop_fifo = offered & (stalled | (!ring_full & fifo_full));
  wire accept = offered & !stalled & !ring_full & !fifo_full;

  wire [IDX_W-1:0] alloc_step = alloc_next_q + 1'b1;
  wire alloc_wrap = (alloc_step >= csr_log_size);

  wire [OFG_LOG_REC_W-1:0] record = {
    in_seq_q,
    in_cycle_q,
    in_score_q,
    in_epoch_q,
    in_slot_q,
    in_decision_q,
    in_flags_q,
    gap_q,
    2'b00,
    alloc_phase_q
  };

  // ==========================================================================
  // Record FIFO
  // ==========================================================================
  wire fifo_flush;
  wire fifo_pop;
  wire [OFG_LOG_REC_W-1:0] fifo_head;
  wire fifo_head_valid;

  ofg_log_fifo #(
      .WIDTH (OFG_LOG_REC_W),
      .DEPTH (FIFO_DEPTH),
      .ADDR_W(FIFO_ADDR_W)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (fifo_flush),
      .push      (accept),
      .push_data (record),
      .pop       (fifo_pop),
      .head      (fifo_head),
      .head_valid(fifo_head_valid),
      .count     (fifo_count),
      .full      (fifo_full)
  );

  // ==========================================================================
  // Burst issue
  // ==========================================================================
  // A burst takes the records queued behind the last one and stops at 16
  // beats, at the ring end and at a 4 KB boundary.
  reg [PENDING_W-1:0] pending_q;
  reg [IDX_W-1:0] issue_index_q;
  reg issue_phase_q;
  reg [IDX_W-1:0] room_q;
  reg [BEATS_W-1:0] outstanding_q;
  reg aw_valid_q;
  reg [63:0] aw_addr_q;
  reg [7:0] aw_len_q;

  wire aw_fire = aw_valid_q & m_axi_awready;
  wire b_fire = m_axi_bvalid & m_axi_bready;
  wire b_error = b_fire & m_axi_bresp[1];

  wire [7:0] page_beat = csr_log_base[11:4] + issue_index_q[7:0];
  wire [8:0] to_page = 9'd256 - {1'b0, page_beat};

  wire [BEATS_W-1:0] cap_pending = (pending_q >= BURST_MAX[PENDING_W-1:0]) ?
                                   BURST_MAX[BEATS_W-1:0] : pending_q[BEATS_W-1:0];
  wire [BEATS_W-1:0] cap_room = (room_q >= BURST_MAX[IDX_W-1:0]) ?
                                BURST_MAX[BEATS_W-1:0] : room_q[BEATS_W-1:0];
  wire [BEATS_W-1:0] cap_page = (to_page >= BURST_MAX[8:0]) ?
                                BURST_MAX[BEATS_W-1:0] : to_page[BEATS_W-1:0];
  wire [BEATS_W-1:0] cap_first = (cap_pending < cap_room) ? cap_pending : cap_room;
  wire [BEATS_W-1:0] beats = (cap_first < cap_page) ? cap_first : cap_page;

  wire                     issue = (!aw_valid_q | aw_fire) & !stalled &
                                   (pending_q != {PENDING_W{1'b0}}) &
                                   (outstanding_q < OUTSTANDING[BEATS_W-1:0]);
  wire issue_wrap = (room_q == {{(IDX_W - BEATS_W) {1'b0}}, beats});
  wire [        IDX_W-1:0] issue_next = issue_wrap ? {IDX_W{1'b0}} :
                                        issue_index_q + {{(IDX_W - BEATS_W) {1'b0}}, beats};
  wire issue_phase_next = issue_phase_q ^ issue_wrap;

  // ==========================================================================
  // Write data
  // ==========================================================================
  wire [BEATS_W-1:0] wlen_head;
  wire wlen_empty;
  reg [BEATS_W-1:0] beat_q;

  wire w_valid = !wlen_empty & fifo_head_valid;
  wire w_last = (beat_q == wlen_head);
  wire w_fire = w_valid & m_axi_wready;

  assign fifo_pop = w_fire;

  ofg_log_queue #(
      .WIDTH (BEATS_W),
      .ADDR_W(4)
  ) u_wlen (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (aw_fire),
      .push_data(aw_len_q[BEATS_W-1:0]),
      .pop      (w_fire & w_last),
      .head     (wlen_head),
      .empty    (wlen_empty)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= {BEATS_W{1'b0}};
    end else if (w_fire) begin
      beat_q <= w_last ? {BEATS_W{1'b0}} : beat_q + 1'b1;
    end
  end

  // ==========================================================================
  // Write responses
  // ==========================================================================
  // Each burst books the ring position after its last record. A response
  // moves the write index there, so the host never sees a record that is
  // not yet in memory.
  wire [ BOOK_W-1:0] book_head;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire               book_empty;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  IDX_W-1:0] book_index = book_head[BOOK_W-1-:IDX_W];
  wire               book_phase = book_head[BEATS_W];
  wire [BEATS_W-1:0] book_beats = book_head[BEATS_W-1:0];

  ofg_log_queue #(
      .WIDTH (BOOK_W),
      .ADDR_W(4)
  ) u_book (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (issue),
      .push_data({issue_next, issue_phase_next, beats - 1'b1}),
      .pop      (b_fire),
      .head     (book_head),
      .empty    (book_empty)
  );

  reg  [       IDX_W-1:0] wr_index_q;
  reg                     wr_phase_q;
  reg                     run_q;
  reg  [             4:0] written_q;
  reg  [OFG_LOG_EV_W-1:0] event_q;

  wire                    b_good = b_fire & !m_axi_bresp[1] & !recover_q;
  wire                    drained = (outstanding_q == {BEATS_W{1'b0}});

  assign fifo_flush = recover_q & drained;

  // ==========================================================================
  // Ring state
  // ==========================================================================
  wire [IDX_W-1:0] resync_step = wr_index_q + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q         <= 1'b0;
      alloc_next_q  <= {{(IDX_W - 1) {1'b0}}, 1'b1};
      alloc_phase_q <= 1'b1;
      gap_q         <= 1'b0;
      recover_q     <= 1'b0;
      resync_q      <= 1'b0;
      error_seen_q  <= 1'b0;
      off_seen_q    <= 1'b0;
      reenabled_q   <= 1'b0;
      pending_q     <= {PENDING_W{1'b0}};
      issue_index_q <= {IDX_W{1'b0}};
      issue_phase_q <= 1'b1;
      room_q        <= {IDX_W{1'b0}};
      outstanding_q <= {BEATS_W{1'b0}};
      aw_valid_q    <= 1'b0;
      aw_addr_q     <= 64'd0;
      aw_len_q      <= 8'd0;
      wr_index_q    <= {IDX_W{1'b0}};
      wr_phase_q    <= 1'b1;
      written_q     <= 5'd0;
      event_q       <= {OFG_LOG_EV_W{1'b0}};
    end else begin
      run_q <= 1'b1;

      // claim
      if (accept) begin
        alloc_next_q  <= alloc_wrap ? {IDX_W{1'b0}} : alloc_step;
        alloc_phase_q <= alloc_phase_q ^ (alloc_next_q == {IDX_W{1'b0}});
      end
      // A record taken in the cycle of an error response is discarded with the
      // rest, so the error wins over the take.
      if (drop_ring | drop_fifo | b_error | fifo_flush) begin
        gap_q <= 1'b1;
      end else if (accept) begin
        gap_q <= 1'b0;
      end

      // issue
      if (issue) begin
        aw_valid_q    <= 1'b1;
        aw_addr_q     <= {csr_log_base[63:4], 4'd0} + {{(60 - IDX_W) {1'b0}}, issue_index_q, 4'd0};
        aw_len_q      <= {{(8 - BEATS_W) {1'b0}}, beats - 1'b1};
        issue_index_q <= issue_next;
        issue_phase_q <= issue_phase_next;
        room_q        <= issue_wrap ? csr_log_size : room_q - {{(IDX_W - BEATS_W) {1'b0}}, beats};
      end else if (aw_fire) begin
        aw_valid_q <= 1'b0;
      end
      if (fifo_flush) begin
        pending_q <= {PENDING_W{1'b0}};
      end else begin
        pending_q <= pending_q + {{(PENDING_W - 1) {1'b0}}, accept} -
                     (issue ? {{(PENDING_W - BEATS_W) {1'b0}}, beats} : {PENDING_W{1'b0}});
      end
      outstanding_q <= outstanding_q + {{(BEATS_W - 1) {1'b0}}, issue} -
                       {{(BEATS_W - 1) {1'b0}}, b_fire};

      // responses
      if (b_good) begin
        wr_index_q <= book_index;
        wr_phase_q <= book_phase;
      end
      written_q <= b_good ? book_beats + 5'd1 : 5'd0;
      if (b_error) begin
        recover_q <= 1'b1;
      end else if (fifo_flush) begin
        recover_q <= 1'b0;
      end

      // re-enable during recovery
      error_seen_q <= b_error;
      off_seen_q   <= recover_q & (off_seen_q | !csr_log_enable);
      reenabled_q  <= recover_q & off_seen_q & csr_log_enable;

      // A new ring size restarts the ring, and the end of a recovery restarts
      // it at the write index. Claim and issue positions follow a cycle later.
      if (csr_log_size_write) begin
        wr_index_q <= {IDX_W{1'b0}};
        wr_phase_q <= 1'b1;
      end
      resync_q <= csr_log_size_write | fifo_flush;
      if (resync_q) begin
        alloc_next_q  <= (resync_step >= csr_log_size) ? {IDX_W{1'b0}} : resync_step;
        alloc_phase_q <= wr_phase_q;
        issue_index_q <= wr_index_q;
        issue_phase_q <= wr_phase_q;
        room_q        <= csr_log_size - wr_index_q;
      end

      event_q <= {b_error, drop_fifo, drop_ring};
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign m_axi_awid = 4'd0;
  assign m_axi_awaddr = aw_addr_q;
  assign m_axi_awlen = aw_len_q;
  assign m_axi_awsize = SIZE_16B;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = 3'b000;
  assign m_axi_awvalid = aw_valid_q;
  assign m_axi_wdata = fifo_head;
  assign m_axi_wstrb = {16{1'b1}};
  assign m_axi_wlast = w_last;
  assign m_axi_wvalid = w_valid;
  assign m_axi_bready = run_q;

  assign log_csr_wr_index = wr_index_q;
  assign log_csr_busy     = (fifo_count != {(FIFO_ADDR_W + 1) {1'b0}}) | !drained | recover_q;
  assign log_csr_full = ring_full;
  assign log_csr_event = event_q;
  assign log_csr_written = written_q;

endmodule
