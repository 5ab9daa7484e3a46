// ============================================================================
// ofg_msg_receive.v
// Receive word ring and item queue
// ============================================================================

module ofg_msg_receive (
    clk,
    rst_n,
    rx_valid,
    rx_ready,
    rx_kind,
    rx_data,
    rx_bytes,
    rx_last,
    rx_frame,
    rx_ok,
    take_data,
    word_next,
    word_ring,
    frame_word,
    word_data,
    word_bytes,
    word_last,
    word_avail,
    word_at_rx,
    word_first,
    word_ring_bytes,
    cq_valid,
    cq_end,
    cq_at,
    cq_frame,
    cq_ok,
    cq_stamp,
    cq_length,
    cq_pop,
    need_valid,
    need_word,
    head_valid,
    head_word,
    rec_valid,
    rec_word,
    hold_valid,
    hold_word,
    retain
);

  `include "ofg_params.vh"
  `include "ofg_msg_layout.vh"

  // --------------------------------------------------------------------------
  // Local layout
  // --------------------------------------------------------------------------
  localparam integer RING_W = 3;
  localparam integer CQ_DEPTH = 4;
  localparam integer CQ_W = 2;

  input wire clk;
  input wire rst_n;

  // payload stream
  input wire rx_valid;
  output wire rx_ready;
  input wire [1:0] rx_kind;
  input wire [63:0] rx_data;
  input wire [3:0] rx_bytes;
  input wire rx_last;
  input wire [OFG_FRAME_W-1:0] rx_frame;
  input wire rx_ok;

  // word ring
  output wire take_data;
  output wire [OFG_GWORD_W-1:0] word_next;
  output wire [RING_WORDS*64-1:0] word_ring;

  // framer word
  input wire [OFG_GWORD_W-1:0] frame_word;
  output wire [63:0] word_data;
  output wire [3:0] word_bytes;
  output wire word_last;
  output wire word_avail;
  output wire word_at_rx;
  output wire word_first;
  output wire [3:0] word_ring_bytes;

  // start and end items
  output wire cq_valid;
  output wire cq_end;
  output wire [OFG_GWORD_W-1:0] cq_at;
  output wire [OFG_FRAME_W-1:0] cq_frame;
  output wire cq_ok;
  output wire [OFG_STAMP_W-1:0] cq_stamp;
  output wire [15:0] cq_length;
  input wire cq_pop;

  // oldest words still needed
  input wire need_valid;
  input wire [OFG_GWORD_W-1:0] need_word;
  input wire head_valid;
  input wire [OFG_GWORD_W-1:0] head_word;
  input wire rec_valid;
  input wire [OFG_GWORD_W-1:0] rec_word;
  input wire hold_valid;
  input wire [OFG_GWORD_W-1:0] hold_word;
  output wire [OFG_GWORD_W-1:0] retain;

  // ==========================================================================
  // Receive items
  // ==========================================================================
  // Every item is taken while the word ring and the item queue have room, so
  // the ready never waits on the walk. Data words go to the ring, start and
  // end items to the item queue with the word count at their arrival.
  reg ready_q;
  reg [OFG_GWORD_W-1:0] wq_q;
  reg [63:0] ring_q[0:RING_WORDS-1];
  reg [3:0] ring_bytes_q[0:RING_WORDS-1];
  reg [RING_WORDS-1:0] ring_last_q;

  wire take = rx_valid && ready_q;
  wire take_item = take && (rx_kind != OFG_RXK_DATA);

  assign take_data = take && (rx_kind == OFG_RXK_DATA);
  assign rx_ready  = ready_q;
  assign word_next = wq_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_q        <= {OFG_GWORD_W{1'b0}};
      ring_last_q <= {RING_WORDS{1'b0}};
    end else if (take_data) begin
      wq_q                          <= wq_q + 1'b1;
      ring_last_q[wq_q[RING_W-1:0]] <= rx_last;
    end
  end

  always @(posedge clk) begin
    if (take_data) begin
      ring_q[wq_q[RING_W-1:0]]       <= rx_data;
      ring_bytes_q[wq_q[RING_W-1:0]] <= rx_bytes;
    end
  end

  genvar g;
  generate
    for (g = 0; g < RING_WORDS; g = g + 1) begin : g_ring
      assign word_ring[64*g+:64] = ring_q[g];
    end
  endgenerate

  // start and end items, an item meeting an empty queue goes straight on
  reg [CQ_DEPTH-1:0] cq_end_q;
  reg [OFG_GWORD_W-1:0] cq_at_q[0:CQ_DEPTH-1];
  reg [OFG_FRAME_W-1:0] cq_frame_q[0:CQ_DEPTH-1];
  reg [CQ_DEPTH-1:0] cq_ok_q;
  reg [OFG_STAMP_W-1:0] cq_stamp_q[0:CQ_DEPTH-1];
  reg [15:0] cq_length_q[0:CQ_DEPTH-1];
  reg [CQ_W-1:0] cq_head_q;
  reg [CQ_W-1:0] cq_tail_q;
  reg [CQ_W:0] cq_count_q;
  wire cq_held = cq_count_q != {(CQ_W + 1) {1'b0}};
  wire cq_push = take_item && !(!cq_held && cq_pop);
  wire cq_drop = cq_held && cq_pop;
  wire [CQ_W:0] cq_count_next = cq_count_q + {{CQ_W{1'b0}}, cq_push} - {{CQ_W{1'b0}}, cq_drop};

  assign cq_valid  = cq_held || take_item;
  assign cq_end    = cq_held ? cq_end_q[cq_head_q] : (rx_kind == OFG_RXK_END);
  assign cq_at     = cq_held ? cq_at_q[cq_head_q] : wq_q;
  assign cq_frame  = cq_held ? cq_frame_q[cq_head_q] : rx_frame;
  assign cq_ok     = cq_held ? cq_ok_q[cq_head_q] : rx_ok;
  assign cq_stamp  = cq_held ? cq_stamp_q[cq_head_q] : rx_data[OFG_STAMP_W-1:0];
  assign cq_length = cq_held ? cq_length_q[cq_head_q] : rx_data[63:48];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_end_q   <= {CQ_DEPTH{1'b0}};
      cq_ok_q    <= {CQ_DEPTH{1'b0}};
      cq_head_q  <= {CQ_W{1'b0}};
      cq_tail_q  <= {CQ_W{1'b0}};
      cq_count_q <= {(CQ_W + 1) {1'b0}};
    end else begin
      if (cq_push) begin
        cq_end_q[cq_tail_q] <= rx_kind == OFG_RXK_END;
        cq_ok_q[cq_tail_q]  <= rx_ok;
        cq_tail_q           <= cq_tail_q + 1'b1;
      end
      if (cq_drop) begin
        cq_head_q <= cq_head_q + 1'b1;
      end
      cq_count_q <= cq_count_next;
    end
  end

  // the start item carries the UDP payload length above the time stamp
  always @(posedge clk) begin
    if (cq_push) begin
      cq_at_q[cq_tail_q]     <= wq_q;
      cq_frame_q[cq_tail_q]  <= rx_frame;
      cq_stamp_q[cq_tail_q]  <= rx_data[OFG_STAMP_W-1:0];
      cq_length_q[cq_tail_q] <= rx_data[63:48];
    end
  end

  // ==========================================================================
  // Framer word
  // ==========================================================================
  wire at_next = frame_word == wq_q;
  wire item_first = cq_held && (cq_at_q[cq_head_q] == frame_word);

  assign word_data       = at_next ? rx_data : ring_q[frame_word[RING_W-1:0]];
  assign word_ring_bytes = ring_bytes_q[frame_word[RING_W-1:0]];
  assign word_bytes      = at_next ? rx_bytes : word_ring_bytes;
  assign word_last       = at_next ? rx_last : ring_last_q[frame_word[RING_W-1:0]];
  assign word_avail      = (!at_next || take_data) && !item_first;
  assign word_at_rx      = at_next;
  assign word_first      = item_first;

  // ==========================================================================
  // Word ring retention
  // ==========================================================================
  // The oldest record still needing payload bytes holds the ring, never
  // later than the framer's own word.
  reg [OFG_GWORD_W-1:0] keep_word;
  always @(*) begin
    if (need_valid) begin
      keep_word = need_word;
    end else if (head_valid) begin
      keep_word = head_word;
    end else if (rec_valid) begin
      keep_word = rec_word;
    end else if (hold_valid) begin
      keep_word = hold_word;
    end else begin
      keep_word = frame_word;
    end
  end

  wire [OFG_GWORD_W-1:0] keep_ahead = keep_word - frame_word;
  wire keep_later = (keep_ahead != {OFG_GWORD_W{1'b0}}) && !keep_ahead[OFG_GWORD_W-1];
  wire [OFG_GWORD_W-1:0] wq_next = wq_q + {{(OFG_GWORD_W - 1) {1'b0}}, take_data};
  wire [OFG_GWORD_W-1:0] ring_held = wq_next - retain;

  assign retain = keep_later ? frame_word : keep_word;

  // Framer distance
  // No word is taken while the framer is two words behind, so its lag waits
  // in rx, where counter 15 counts it. The late take only selects.
  wire [OFG_GWORD_W-1:0] frame_behind = wq_q - frame_word;
  wire frame_caught = frame_behind == {OFG_GWORD_W{1'b0}};
  wire frame_near = frame_behind[OFG_GWORD_W-1:1] == {(OFG_GWORD_W - 1) {1'b0}};
  wire frame_room = take_data ? frame_caught : frame_near;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= (ring_held < RING_WORDS[OFG_GWORD_W-1:0]) && (cq_count_next < CQ_DEPTH[CQ_W:0]) &&
                 frame_room;
    end
  end

endmodule
