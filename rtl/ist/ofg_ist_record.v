// ============================================================================
// ofg_ist_record.v
// Message records, pass requests, map results and done
// ============================================================================

module ofg_ist_record (
    clk,
    rst_n,
    walking,
    ist_msg_ready,
    msg_ist_start_valid,
    msg_ist_start_ctx,
    msg_ist_start_bank,
    msg_ist_start_flags,
    msg_ist_start_has_key,
    msg_ist_start_has_price,
    msg_ist_start_has_size,
    msg_ist_start_dmask,
    msg_ist_start_dfeat,
    msg_ist_start_time,
    msg_ist_key_valid,
    msg_ist_key_ctx,
    msg_ist_key,
    msg_ist_price_valid,
    msg_ist_price_ctx,
    msg_ist_price,
    msg_ist_size_valid,
    msg_ist_size_ctx,
    msg_ist_size,
    msg_ist_end_valid,
    msg_ist_end_ctx,
    ready,
    req_count,
    has_req,
    queue_empty,
    head_ctx,
    head_is_key,
    head_key,
    head_lookup,
    head_beat,
    head_update,
    head_more,
    issue_req,
    s1_ctx,
    s1_mapped,
    s1_slot,
    s1_bank,
    s1_dfeat,
    s1_has_price,
    s1_has_size,
    s1_price,
    s1_size,
    s1_time,
    lookup_valid,
    lookup_mapped,
    lookup_slot,
    s2_ctx,
    s2_dmask,
    s2_dfeat,
    result_valid,
    result_ctx,
    result_enable,
    result_group,
    land_valid,
    land_ctx,
    queued,
    present,
    edit_slot,
    slot_busy,
    ist_fsb_map_valid,
    ist_fsb_map_ctx,
    ist_fsb_map_slot,
    ist_fsb_map_mapped,
    ist_fsb_map_enable,
    ist_fsb_map_rgroup,
    ist_fsb_done_valid,
    ist_fsb_done_ctx,
    ist_fsb_done_count
);

  `include "ofg_params.vh"

  parameter integer REQ_W = 3;

  localparam integer REQS = 1 << REQ_W;
  localparam integer DFEAT_W = OFG_DERIVED * OFG_FEAT_ID_W;
  localparam integer COUNT_W = 3;

  // three requests can arrive in the cycle after ready is seen
  localparam [REQ_W:0] REQ_LIMIT = 4'd5;

  input wire clk;
  input wire rst_n;
  input wire walking;

  // messages from msg
  output wire ist_msg_ready;
  input wire msg_ist_start_valid;
  input wire [OFG_CTX_W-1:0] msg_ist_start_ctx;
  input wire msg_ist_start_bank;
  input wire [OFG_FLAGS_W-1:0] msg_ist_start_flags;
  input wire msg_ist_start_has_key;
  input wire msg_ist_start_has_price;
  input wire msg_ist_start_has_size;
  input wire [OFG_DERIVED-1:0] msg_ist_start_dmask;
  input wire [DFEAT_W-1:0] msg_ist_start_dfeat;
  input wire [OFG_TIME_W-1:0] msg_ist_start_time;
  input wire msg_ist_key_valid;
  input wire [OFG_CTX_W-1:0] msg_ist_key_ctx;
  input wire [OFG_KEY_W-1:0] msg_ist_key;
  input wire msg_ist_price_valid;
  input wire [OFG_CTX_W-1:0] msg_ist_price_ctx;
  input wire [OFG_RAW_W-1:0] msg_ist_price;
  input wire msg_ist_size_valid;
  input wire [OFG_CTX_W-1:0] msg_ist_size_ctx;
  /* verilator lint_off UNUSEDSIGNAL */
  // the slot keeps the low 32 bits of a size
  input wire [OFG_RAW_W-1:0] msg_ist_size;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire msg_ist_end_valid;
  input wire [OFG_CTX_W-1:0] msg_ist_end_ctx;

  // queue head to the map-read stage
  output wire ready;
  output wire [REQ_W:0] req_count;
  output wire has_req;
  output wire queue_empty;
  output wire [OFG_CTX_W-1:0] head_ctx;
  output wire head_is_key;
  output wire [OFG_KEY_W-1:0] head_key;
  output wire head_lookup;
  output wire head_beat;
  output wire head_update;
  output wire head_more;
  input wire issue_req;

  // compare stage
  input wire [OFG_CTX_W-1:0] s1_ctx;
  output wire s1_mapped;
  output wire [OFG_SLOT_W-1:0] s1_slot;
  output wire s1_bank;
  output wire [DFEAT_W-1:0] s1_dfeat;
  output wire s1_has_price;
  output wire s1_has_size;
  output wire [OFG_RAW_W-1:0] s1_price;
  output wire [OFG_SIZE_W-1:0] s1_size;
  output wire [OFG_TIME_W-1:0] s1_time;
  input wire lookup_valid;
  input wire lookup_mapped;
  input wire [OFG_SLOT_W-1:0] lookup_slot;

  // state-read stage
  input wire [OFG_CTX_W-1:0] s2_ctx;
  output wire [OFG_DERIVED-1:0] s2_dmask;
  output wire [DFEAT_W-1:0] s2_dfeat;

  // derive stage
  input wire result_valid;
  input wire [OFG_CTX_W-1:0] result_ctx;
  input wire result_enable;
  input wire [OFG_RGRP_W-1:0] result_group;

  // derived beat
  input wire land_valid;
  input wire [OFG_CTX_W-1:0] land_ctx;

  // contexts with work in flight
  output reg [OFG_CTX-1:0] queued;
  input wire [OFG_CTX-1:0] present;

  // slot of the pending map edit
  input wire [OFG_SLOT_W-1:0] edit_slot;
  output wire slot_busy;

  // map result and done to fsb
  output reg ist_fsb_map_valid;
  output reg [OFG_CTX_W-1:0] ist_fsb_map_ctx;
  output reg [OFG_SLOT_W-1:0] ist_fsb_map_slot;
  output reg ist_fsb_map_mapped;
  output reg ist_fsb_map_enable;
  output reg [OFG_RGRP_W-1:0] ist_fsb_map_rgroup;
  output reg ist_fsb_done_valid;
  output reg [OFG_CTX_W-1:0] ist_fsb_done_ctx;
  output reg [COUNT_W-1:0] ist_fsb_done_count;

  // ==========================================================================
  // Message records, one per context
  // ==========================================================================
  reg ready_q;
  reg [OFG_CTX-1:0] hold_q;

  // A context is handed out again only after its done, but a pass of its
  // previous message can still be in flight. Such a start waits, so that no
  // pass reads a record that a newer message has overwritten.
  assign ist_msg_ready = ready_q && !(msg_ist_start_valid && hold_q[msg_ist_start_ctx]);

  wire start_take = msg_ist_start_valid && ist_msg_ready;
  wire key_take = msg_ist_key_valid && ist_msg_ready;
  wire price_take = msg_ist_price_valid && ist_msg_ready;
  wire size_take = msg_ist_size_valid && ist_msg_ready;
  wire end_take = msg_ist_end_valid && ist_msg_ready;

  reg [OFG_CTX-1:0] active_q;
  reg [OFG_CTX-1:0] ended_q;
  reg [OFG_CTX-1:0] keyed_q;
  reg [OFG_CTX-1:0] has_price_q;
  reg [OFG_CTX-1:0] has_size_q;
  reg [OFG_CTX-1:0] price_wait_q;
  reg [OFG_CTX-1:0] bank_q;
  reg [OFG_CTX-1:0] key_issued_q;
  reg [OFG_CTX-1:0] price_seen_q;
  reg [OFG_CTX-1:0] size_seen_q;
  reg [OFG_CTX-1:0] updated_q;
  reg [OFG_CTX-1:0] beat_sent_q;
  reg [OFG_CTX-1:0] landed_q;
  reg [OFG_CTX-1:0] looked_q;
  reg [OFG_CTX-1:0] map_sent_q;
  reg [OFG_CTX-1:0] mapped_q;
  reg [OFG_DERIVED-1:0] dmask_q[0:OFG_CTX-1];
  reg [DFEAT_W-1:0] dfeat_q[0:OFG_CTX-1];
  reg [OFG_TIME_W-1:0] time_q[0:OFG_CTX-1];
  reg [OFG_RAW_W-1:0] price_q[0:OFG_CTX-1];
  reg [OFG_SIZE_W-1:0] size_q[0:OFG_CTX-1];
  reg [OFG_SLOT_W-1:0] slot_q[0:OFG_CTX-1];

  // An end in the cycle of a start on the same context belongs to the older
  // message while that message is still open, and to the new one otherwise.
  wire end_same = end_take && start_take && (msg_ist_end_ctx == msg_ist_start_ctx);

  // ==========================================================================
  // Pass requests
  // ==========================================================================
  // A key starts the pass that looks the key up. A price or size that comes
  // after that pass has left gets a pass of its own. Requests of one cycle
  // are queued oldest message first.
  wire price_pass = price_take && key_issued_q[msg_ist_price_ctx];
  wire size_pass  = size_take && key_issued_q[msg_ist_size_ctx] &&
                    !(price_pass && (msg_ist_size_ctx == msg_ist_price_ctx));

  wire [1:0] in_count = {1'b0, price_pass} + {1'b0, size_pass} + {1'b0, key_take};

  reg [OFG_CTX_W-1:0] req_ctx_q[0:REQS-1];
  reg [REQS-1:0] req_is_key_q;
  reg [OFG_KEY_W-1:0] req_key_q[0:REQS-1];
  reg [REQ_W-1:0] req_head_q;
  reg [REQ_W-1:0] req_tail_q;
  reg [REQ_W:0] req_count_q;

  wire [REQ_W-1:0] size_index = req_tail_q + {{(REQ_W - 1) {1'b0}}, price_pass};
  wire [REQ_W-1:0] key_index = size_index + {{(REQ_W - 1) {1'b0}}, size_pass};

  wire [OFG_CTX_W-1:0] in_first_ctx = price_pass ? msg_ist_price_ctx :
                                      size_pass ? msg_ist_size_ctx : msg_ist_key_ctx;
  wire in_first_is_key = !price_pass && !size_pass;

  assign queue_empty = req_count_q == {(REQ_W + 1) {1'b0}};
  assign has_req = !queue_empty || (in_count != 2'd0);
  assign head_ctx = queue_empty ? in_first_ctx : req_ctx_q[req_head_q];
  assign head_is_key = queue_empty ? in_first_is_key : req_is_key_q[req_head_q];
  assign head_key = req_key_q[req_head_q];

  assign ready = ready_q;
  assign req_count = req_count_q;

  // record as seen by the issuing pass, including this cycle's fields
  wire price_now = price_seen_q[head_ctx] || (price_take && (msg_ist_price_ctx == head_ctx));
  wire size_now = size_seen_q[head_ctx] || (size_take && (msg_ist_size_ctx == head_ctx));
  wire key_now = head_is_key || key_issued_q[head_ctx];
  wire price_ready = !has_price_q[head_ctx] || price_now;
  wire size_ready = !has_size_q[head_ctx] || size_now;

  // every derived feature of a message goes in the one pass that has all
  // their sources
  assign head_beat = keyed_q[head_ctx] && key_now && !beat_sent_q[head_ctx] &&
                     (dmask_q[head_ctx] != {OFG_DERIVED{1'b0}}) &&
                     (!price_wait_q[head_ctx] || price_now);
  assign head_update = keyed_q[head_ctx] && key_now && !updated_q[head_ctx] && price_ready && size_ready;
  assign head_lookup = head_is_key && keyed_q[head_ctx];

  // a key pass that leaves a beat or an update to a later pass
  assign head_more = head_lookup && (!head_update || (dmask_q[head_ctx] != {OFG_DERIVED{1'b0}} &&
                                                      !head_beat));

  // ==========================================================================
  // Request queue
  // ==========================================================================
  wire [REQ_W:0] req_count_next = req_count_q + {2'b0, in_count} - {{REQ_W{1'b0}}, issue_req};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_head_q   <= {REQ_W{1'b0}};
      req_tail_q   <= {REQ_W{1'b0}};
      req_count_q  <= {(REQ_W + 1) {1'b0}};
      req_is_key_q <= {REQS{1'b0}};
      ready_q      <= 1'b0;
    end else begin
      if (price_pass) begin
        req_is_key_q[req_tail_q] <= 1'b0;
      end
      if (size_pass) begin
        req_is_key_q[size_index] <= 1'b0;
      end
      if (key_take) begin
        req_is_key_q[key_index] <= 1'b1;
      end
      req_tail_q  <= req_tail_q + {{(REQ_W - 2) {1'b0}}, in_count};
      req_count_q <= req_count_next;
      if (issue_req) begin
        req_head_q <= req_head_q + 1'b1;
      end
      ready_q <= !walking && (req_count_next <= REQ_LIMIT);
    end
  end

  always @(posedge clk) begin
    if (price_pass) begin
      req_ctx_q[req_tail_q] <= msg_ist_price_ctx;
    end
    if (size_pass) begin
      req_ctx_q[size_index] <= msg_ist_size_ctx;
    end
    if (key_take) begin
      req_ctx_q[key_index] <= msg_ist_key_ctx;
      req_key_q[key_index] <= msg_ist_key;
    end
  end

  // ==========================================================================
  // Record updates
  // ==========================================================================
  reg                     map_pick;
  reg     [OFG_CTX_W-1:0] map_ctx;
  reg                     done_pick;
  reg     [OFG_CTX_W-1:0] done_ctx;
  integer                 rc;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q     <= {OFG_CTX{1'b0}};
      ended_q      <= {OFG_CTX{1'b1}};
      keyed_q      <= {OFG_CTX{1'b0}};
      has_price_q  <= {OFG_CTX{1'b0}};
      has_size_q   <= {OFG_CTX{1'b0}};
      price_wait_q <= {OFG_CTX{1'b0}};
      bank_q       <= {OFG_CTX{1'b0}};
      key_issued_q <= {OFG_CTX{1'b0}};
      price_seen_q <= {OFG_CTX{1'b0}};
      size_seen_q  <= {OFG_CTX{1'b0}};
      updated_q    <= {OFG_CTX{1'b0}};
      beat_sent_q  <= {OFG_CTX{1'b0}};
      landed_q     <= {OFG_CTX{1'b0}};
      looked_q     <= {OFG_CTX{1'b0}};
      map_sent_q   <= {OFG_CTX{1'b0}};
      mapped_q     <= {OFG_CTX{1'b0}};
      for (rc = 0; rc < OFG_CTX; rc = rc + 1) begin
        dmask_q[rc] <= {OFG_DERIVED{1'b0}};
        slot_q[rc]  <= {OFG_SLOT_W{1'b0}};
      end
    end else begin
      // fields and ends
      if (price_take) begin
        price_seen_q[msg_ist_price_ctx] <= 1'b1;
      end
      if (size_take) begin
        size_seen_q[msg_ist_size_ctx] <= 1'b1;
      end
      if (end_take) begin
        ended_q[msg_ist_end_ctx] <= 1'b1;
      end

      // message start
      if (start_take) begin
        active_q[msg_ist_start_ctx] <= 1'b1;
        ended_q[msg_ist_start_ctx] <= end_same && ended_q[msg_ist_start_ctx];
        keyed_q[msg_ist_start_ctx]      <= msg_ist_start_has_key &&
                                           !msg_ist_start_flags[OFG_FLAG_NO_MODEL] &&
                                           !msg_ist_start_flags[OFG_FLAG_UNKNOWN];
        has_price_q[msg_ist_start_ctx] <= msg_ist_start_has_price;
        has_size_q[msg_ist_start_ctx] <= msg_ist_start_has_size;
        price_wait_q[msg_ist_start_ctx]  <= msg_ist_start_has_price &&
                                            (msg_ist_start_dmask[OFG_DRV_PRICE_DIFF] ||
                                             msg_ist_start_dmask[OFG_DRV_EWMA_DIFF]);
        bank_q[msg_ist_start_ctx] <= msg_ist_start_bank;
        key_issued_q[msg_ist_start_ctx] <= 1'b0;
        price_seen_q[msg_ist_start_ctx] <= 1'b0;
        size_seen_q[msg_ist_start_ctx] <= 1'b0;
        updated_q[msg_ist_start_ctx] <= 1'b0;
        beat_sent_q[msg_ist_start_ctx] <= 1'b0;
        landed_q[msg_ist_start_ctx] <= 1'b0;
        looked_q[msg_ist_start_ctx] <= 1'b0;
        map_sent_q[msg_ist_start_ctx] <= 1'b0;
        mapped_q[msg_ist_start_ctx] <= 1'b0;
        dmask_q[msg_ist_start_ctx] <= msg_ist_start_dmask;
        slot_q[msg_ist_start_ctx] <= {OFG_SLOT_W{1'b0}};
      end

      // pass issue
      if (issue_req) begin
        if (head_beat) begin
          beat_sent_q[head_ctx] <= 1'b1;
        end
        if (head_update) begin
          updated_q[head_ctx] <= 1'b1;
        end
        if (head_is_key) begin
          key_issued_q[head_ctx] <= 1'b1;
        end
      end

      // lookup result
      if (lookup_valid) begin
        mapped_q[s1_ctx] <= lookup_mapped;
        slot_q[s1_ctx]   <= lookup_slot;
      end
      if (result_valid) begin
        looked_q[result_ctx] <= 1'b1;
      end

      if (land_valid) begin
        landed_q[land_ctx] <= 1'b1;
      end

      if (map_pick) begin
        map_sent_q[map_ctx] <= 1'b1;
      end

      if (done_pick) begin
        active_q[done_ctx] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (start_take) begin
      dfeat_q[msg_ist_start_ctx] <= msg_ist_start_dfeat;
      time_q[msg_ist_start_ctx]  <= msg_ist_start_time;
    end
    // a template without a price field takes price 0
    if (start_take) begin
      price_q[msg_ist_start_ctx] <= {OFG_RAW_W{1'b0}};
    end
    if (price_take) begin
      price_q[msg_ist_price_ctx] <= msg_ist_price;
    end
    if (size_take) begin
      size_q[msg_ist_size_ctx] <= msg_ist_size[OFG_SIZE_W-1:0];
    end
  end

  // ==========================================================================
  // Record reads
  // ==========================================================================
  assign s1_mapped    = mapped_q[s1_ctx];
  assign s1_slot      = slot_q[s1_ctx];
  assign s1_bank      = bank_q[s1_ctx];
  assign s1_dfeat     = dfeat_q[s1_ctx];
  assign s1_has_price = has_price_q[s1_ctx];
  assign s1_has_size  = has_size_q[s1_ctx];
  assign s1_price     = price_q[s1_ctx];
  assign s1_size      = size_q[s1_ctx];
  assign s1_time      = time_q[s1_ctx];

  assign s2_dmask     = dmask_q[s2_ctx];
  assign s2_dfeat     = dfeat_q[s2_ctx];

  // ==========================================================================
  // Contexts with work in flight
  // ==========================================================================
  reg     [REQ_W-1:0] req_live;
  integer             p;

  always @(*) begin
    queued = {OFG_CTX{1'b0}};
    for (p = 0; p < REQS; p = p + 1) begin
      req_live = p[REQ_W-1:0] - req_head_q;
      if ({1'b0, req_live} < req_count_q) begin
        queued[req_ctx_q[p]] = 1'b1;
      end
    end
  end

  // work of this cycle's requests counts from the next cycle
  reg [OFG_CTX-1:0] arriving;

  always @(*) begin
    arriving = {OFG_CTX{1'b0}};
    if (key_take) begin
      arriving[msg_ist_key_ctx] = 1'b1;
    end
    if (price_pass) begin
      arriving[msg_ist_price_ctx] = 1'b1;
    end
    if (size_pass) begin
      arriving[msg_ist_size_ctx] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= {OFG_CTX{1'b0}};
    end else begin
      hold_q <= present | arriving;
    end
  end

  // ==========================================================================
  // Slot of the pending edit
  // ==========================================================================
  // A message that has looked up its slot and still owes a beat or an update
  // holds back an inst_map of that slot. Its later pass would otherwise read
  // the state the edit wrote, so the message would see part of the edit.
  // A key pass still in the compare stage is covered in ofg_ist.
  reg [OFG_CTX-1:0] owes;
  integer oc;

  always @(*) begin
    for (oc = 0; oc < OFG_CTX; oc = oc + 1) begin
      owes[oc] = key_issued_q[oc] && mapped_q[oc] && (slot_q[oc] == edit_slot) &&
                 (!ended_q[oc] || queued[oc]) &&
                 (!updated_q[oc] || ((dmask_q[oc] != {OFG_DERIVED{1'b0}}) && !beat_sent_q[oc]));
    end
  end

  assign slot_busy = owes != {OFG_CTX{1'b0}};

  // ==========================================================================
  // Map result
  // ==========================================================================
  // The map result leaves from the derive stage of the key pass, whatever
  // the derived beat does, so that a buy or sell never waits for a price,
  // and that stage wins the output. A message that looks nothing up, or
  // ends without its key, sends mapped 0 in a cycle without a result. The
  // key pass of a message without a bank finds its result already sent.
  reg [OFG_CTX-1:0] map_ready;
  integer mc;
  integer pc;

  always @(*) begin
    for (mc = 0; mc < OFG_CTX; mc = mc + 1) begin
      map_ready[mc] = active_q[mc] && !map_sent_q[mc] &&
                      (!keyed_q[mc] || (ended_q[mc] && !present[mc]));
    end
  end

  wire result_map = result_valid && !map_sent_q[result_ctx];

  always @(*) begin
    map_pick = result_map;
    map_ctx  = result_ctx;
    if (!result_map) begin
      for (pc = OFG_CTX - 1; pc >= 0; pc = pc - 1) begin
        if (map_ready[pc]) begin
          map_pick = 1'b1;
          map_ctx  = pc[OFG_CTX_W-1:0];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ist_fsb_map_valid <= 1'b0;
    end else begin
      ist_fsb_map_valid <= map_pick;
    end
  end

  // The result fields are qualified by ist_fsb_map_valid and are not reset,
  // so they map to the stronger flops without a reset pin, which reach their
  // ports within the 280 ps of the port budget.
  always @(posedge clk) begin
    if (map_pick) begin
      ist_fsb_map_ctx    <= map_ctx;
      ist_fsb_map_slot   <= slot_q[map_ctx];
      ist_fsb_map_mapped <= mapped_q[map_ctx];
      ist_fsb_map_enable <= result_map && result_enable;
      ist_fsb_map_rgroup <= result_map ? result_group : {OFG_RGRP_W{1'b0}};
    end
  end

  // ==========================================================================
  // Done
  // ==========================================================================
  // Done closes the message's work in ist and follows its map result: at
  // once for a message that looks nothing up, after the state read of the
  // key pass, and after the derived beat has landed when the message has
  // one. A message that ends first is done once none of its work is left.
  reg [OFG_CTX-1:0] landing_now;
  reg [OFG_CTX-1:0] beat_due;
  reg [OFG_CTX-1:0] result_known;
  reg [OFG_CTX-1:0] map_out;
  integer dc;

  always @(*) begin
    for (dc = 0; dc < OFG_CTX; dc = dc + 1) begin
      landing_now[dc]  = landed_q[dc] || (land_valid && (land_ctx == dc[OFG_CTX_W-1:0]));
      beat_due[dc]     = dmask_q[dc] != {OFG_DERIVED{1'b0}};
      result_known[dc] = !keyed_q[dc] || (looked_q[dc] && (!beat_due[dc] || landing_now[dc]));
      map_out[dc]      = map_sent_q[dc] || (map_pick && (map_ctx == dc[OFG_CTX_W-1:0]));
    end
  end

  wire [OFG_CTX-1:0] done_ready = active_q & map_out & (result_known | (ended_q & ~present));

  integer dp;

  always @(*) begin
    done_pick = 1'b0;
    done_ctx  = {OFG_CTX_W{1'b0}};
    for (dp = OFG_CTX - 1; dp >= 0; dp = dp - 1) begin
      if (done_ready[dp]) begin
        done_pick = 1'b1;
        done_ctx  = dp[OFG_CTX_W-1:0];
      end
    end
  end

  function [COUNT_W-1:0] count_bits;
    input [OFG_DERIVED-1:0] bits;
    integer c;
    begin
      count_bits = {COUNT_W{1'b0}};
      for (c = 0; c < OFG_DERIVED; c = c + 1) begin
        count_bits = count_bits + {{(COUNT_W - 1) {1'b0}}, bits[c]};
      end
    end
  endfunction

  wire [COUNT_W-1:0] done_lanes = count_bits(dmask_q[done_ctx]);
  wire [COUNT_W-1:0] done_count = landing_now[done_ctx] ? done_lanes : {COUNT_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ist_fsb_done_valid <= 1'b0;
      ist_fsb_done_ctx   <= {OFG_CTX_W{1'b0}};
      ist_fsb_done_count <= {COUNT_W{1'b0}};
    end else begin
      ist_fsb_done_valid <= done_pick;
      if (done_pick) begin
        ist_fsb_done_ctx   <= done_ctx;
        ist_fsb_done_count <= done_count;
      end
    end
  end

endmodule
