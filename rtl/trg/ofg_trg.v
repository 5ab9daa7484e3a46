// ============================================================================
// ofg_trg.v
// Trigger admission, regulators and trigger records
// ============================================================================

module ofg_trg (
    input wire clk,
    // the bound checker samples reset in its disable conditions
    /* verilator lint_off SYNCASYNCNET */
    input wire rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // decisions and frame ends from fsb
    input wire        fsb_trg_valid,
    input wire        fsb_trg_kind,
    input wire [ 1:0] fsb_trg_decision,
    input wire        fsb_trg_early,
    input wire [23:0] fsb_trg_score,
    input wire [31:0] fsb_trg_seq,
    input wire [11:0] fsb_trg_slot,
    input wire [ 5:0] fsb_trg_rgroup,
    input wire        fsb_trg_mapped,
    input wire        fsb_trg_enable,
    input wire [ 5:0] fsb_trg_flags,
    input wire [15:0] fsb_trg_epoch,
    input wire [38:0] fsb_trg_stamp,
    input wire [ 7:0] fsb_trg_frame,
    input wire        fsb_trg_ok,

    // commands
    input  wire         csr_trg_halt,
    input  wire         csr_trg_cmd_valid,
    output wire         trg_csr_cmd_ready,
    // reg_set uses only the opcode, tag and argument fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [255:0] csr_cmd_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire         trg_csr_sts_valid,
    input  wire         csr_trg_sts_ready,
    output wire [ 31:0] trg_csr_sts_word,
    output wire [  7:0] trg_csr_event,

    // trigger stream
    output wire [127:0] m_axis_tdata,
    output wire         m_axis_tvalid,
    input  wire         m_axis_tready,
    output wire         m_axis_tlast
);

  `include "ofg_params.vh"
  `include "ofg_regs.vh"

  localparam integer REGS = OFG_RGRPS + 1;
  localparam integer OCTETS = OFG_RGRPS / 8;
  localparam integer GLOBAL = OFG_RGRPS;
  localparam integer TW = OFG_TOKEN_W;
  localparam integer ENTRIES = OFG_OUTSTANDING;
  localparam integer PTR_W = 7;
  localparam integer IDX_W = 6;
  localparam integer ENTRY_W = 2 + OFG_SLOT_W + OFG_SEQ_W + OFG_EPOCH_W + OFG_STAMP_W;
  localparam integer PF_W = ENTRY_W + 1;

  // reg_set descriptor fields
  localparam integer ARG_INDEX_LSB = 32;
  localparam integer ARG_INDEX_W = 7;
  localparam integer ARG_SIGMA_LSB = 64;
  localparam integer ARG_NUM_LSB = 72;
  localparam integer ARG_DEN_LSB = 80;

  localparam [OFG_FLAGS_W-1:0] BLOCK_FLAGS =
      (6'd1 << OFG_FLAG_NO_MODEL) | (6'd1 << OFG_FLAG_UNKNOWN) |
      (6'd1 << OFG_FLAG_ABORT) | (6'd1 << OFG_FLAG_CANARY) |
      (6'd1 << OFG_FLAG_UNMAPPED);

  // ==========================================================================
  // Output stage state
  // ==========================================================================
  reg out_valid_q;
  reg out_trigger_q;
  reg out_cancel_q;
  reg [OFG_RGRP_W-1:0] out_group_q;
  reg [OFG_AXIS_W-1:0] out_data_q;

  // trigger admitted behind a presented confirm or cancel
  reg wait_valid_q;
  reg [OFG_RGRP_W-1:0] wait_group_q;
  reg [OFG_AXIS_W-1:0] wait_data_q;

  // A halt withdraws a waiting trigger, also when the record ahead of it
  // completes its handshake in the same cycle.
  wire withdraw = wait_valid_q & csr_trg_halt;
  wire wait_take = wait_valid_q & !csr_trg_halt;

  wire stage_free = !out_valid_q | m_axis_tready;
  wire stage_hs = out_valid_q & m_axis_tready;
  wire trigger_hs = stage_hs & out_trigger_q;
  wire close_hs = stage_hs & !out_trigger_q;
  wire stage_trigger = out_valid_q & out_trigger_q;
  wire stage_busy = wait_valid_q | (stage_trigger & !m_axis_tready);

  // ==========================================================================
  // Regulators
  // ==========================================================================
  wire [REGS*TW-1:0] bucket_tokens;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [REGS*TW-1:0] bucket_fraction;
  wire [REGS*TW-1:0] bucket_sigma;
  wire [REGS*TW-1:0] bucket_num;
  wire [REGS*TW-1:0] bucket_den;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [REGS-1:0] bucket_set;
  wire [REGS-1:0] bucket_take;
  wire [OFG_RGRPS-1:0] groups_ready;

  reg cmd_pending_q;
  reg [ARG_INDEX_W-1:0] cmd_index_q;
  reg [TW-1:0] cmd_sigma_q;
  reg [TW-1:0] cmd_num_q;
  reg [TW-1:0] cmd_den_q;
  reg [7:0] cmd_op_q;
  reg [7:0] cmd_tag_q;

  wire cmd_is_reg_set = (cmd_op_q == {4'd0, OFG_OP_REG_SET});
  wire cmd_args_ok = (cmd_index_q <= GLOBAL[ARG_INDEX_W-1:0]) &
                     (cmd_den_q != {TW{1'b0}}) & (cmd_num_q <= cmd_den_q);
  wire cmd_apply = cmd_pending_q & cmd_is_reg_set & cmd_args_ok;

  genvar g;
  generate
    for (g = 0; g < REGS; g = g + 1) begin : g_bucket
      assign bucket_set[g] = cmd_apply & (cmd_index_q == g[ARG_INDEX_W-1:0]);

      if (g == GLOBAL) begin : g_global
        assign bucket_take[g] = trigger_hs;
      end else begin : g_group
        // ready bit ahead of the beat
        wire [TW-1:0] tokens = bucket_tokens[g*TW+:TW];
        wire owed = (stage_trigger & (out_group_q == g[OFG_RGRP_W-1:0])) |
                    (wait_valid_q & (wait_group_q == g[OFG_RGRP_W-1:0]));

        assign bucket_take[g]  = trigger_hs & (out_group_q == g[OFG_RGRP_W-1:0]);
        assign groups_ready[g] = (|tokens[TW-1:1]) | (tokens[0] & !owed);
      end

      ofg_trg_bucket u_bucket (
          .clk      (clk),
          .rst_n    (rst_n),
          .set      (bucket_set[g]),
          .set_sigma(cmd_sigma_q),
          .set_num  (cmd_num_q),
          .set_den  (cmd_den_q),
          .take     (bucket_take[g]),
          .tokens   (bucket_tokens[g*TW+:TW]),
          .fraction (bucket_fraction[g*TW+:TW]),
          .sigma    (bucket_sigma[g*TW+:TW]),
          .num      (bucket_num[g*TW+:TW]),
          .den      (bucket_den[g*TW+:TW])
      );
    end
  endgenerate

  // ==========================================================================
  // Admission
  // ==========================================================================
  reg [PTR_W-1:0] alloc_ptr_q;
  reg [PTR_W-1:0] fetch_ptr_q;
  reg [PTR_W-1:0] send_ptr_q;

  wire [PTR_W-1:0] table_count = alloc_ptr_q - send_ptr_q;
  wire [PTR_W-1:0] fetch_next_ptr = fetch_ptr_q + 1'b1;
  wire table_full = (table_count == ENTRIES[PTR_W-1:0]);

  wire beat_decision = fsb_trg_valid & (fsb_trg_kind == OFG_RET_DECISION);
  wire beat_frame_end = fsb_trg_valid & (fsb_trg_kind == OFG_RET_FRAME_END);
  wire beat_side = (fsb_trg_decision == OFG_DEC_BUY) | (fsb_trg_decision == OFG_DEC_SELL);
  wire candidate = beat_decision & beat_side;
  wire disabled = !fsb_trg_mapped | !fsb_trg_enable | (|(fsb_trg_flags & BLOCK_FLAGS));

  // A presented or waiting trigger still owes its tokens, so one token of
  // each regulator it draws on is not available to the next decision. The
  // two never hold a trigger at the same time.
  wire [TW-1:0] global_tokens = bucket_tokens[GLOBAL*TW+:TW];
  wire trigger_owed = stage_trigger | wait_valid_q;
  wire global_ready = (|global_tokens[TW-1:1]) | (global_tokens[0] & !trigger_owed);

  // The decision beat arrives late in the cycle. Every group is judged from
  // registers beforehand, so the beat only selects one bit and gates it.
  wire admit_room = !csr_trg_halt & global_ready & !stage_busy & !table_full;
  wire [OCTETS-1:0] group_octet = {{(OCTETS - 1) {1'b0}}, 1'b1} << fsb_trg_rgroup[OFG_RGRP_W-1:3];
  wire [7:0] group_member = 8'd1 << fsb_trg_rgroup[2:0];
  wire [OCTETS-1:0] octets_ready;

  genvar o;
  generate
    for (o = 0; o < OCTETS; o = o + 1) begin : g_octet
      assign octets_ready[o] = |(groups_ready[o*8+:8] & group_member);
    end
  endgenerate

  wire group_ready = |(octets_ready & group_octet);
  wire beat_open = candidate & !disabled;
  wire admit = beat_open & group_ready & admit_room;
  wire admit_stage = admit & stage_free;

  wire block_halt = csr_trg_halt;
  wire block_disabled = !block_halt & disabled;
  wire block_group = !block_halt & !disabled & !group_ready;
  wire block_global = !block_halt & !disabled & group_ready & !global_ready;
  wire pass_tokens = !block_halt & !disabled & group_ready & global_ready;
  wire block_busy = pass_tokens & stage_busy;
  wire block_table = pass_tokens & !stage_busy & table_full;

  wire [OFG_AXIS_W-1:0] trigger_record = {
    OFG_REC_TRIGGER,
    fsb_trg_decision,
    fsb_trg_early,
    fsb_trg_slot,
    fsb_trg_seq,
    fsb_trg_score,
    fsb_trg_epoch,
    fsb_trg_stamp
  };

  wire [ENTRY_W-1:0] entry_record = {
    fsb_trg_decision, fsb_trg_slot, fsb_trg_seq, fsb_trg_epoch, fsb_trg_stamp
  };

  // ==========================================================================
  // Outstanding-trigger table
  // ==========================================================================
  // Entries are allocated and freed in order. An entry is open from admission
  // until its frame end or a halt resolves it, and is freed when its confirm
  // or cancel record completes its handshake. A halt also turns every confirm
  // not yet presented into a cancel, wherever it is queued.
  //
  // A waiting trigger is the newest allocation. Its entry is not fetched
  // while it waits, so a halt can hand it back by stepping the allocation
  // pointer back, with no record queued for it.
  //
  // Decisions arrive out of message order, so a trigger of the next frame can
  // be admitted ahead of the last trigger of this one. Each frame end resolves
  // only the entries tagged with its frame, and the fetch still waits on the
  // oldest entry, so confirm and cancel records keep trigger order.
  reg [ENTRIES-1:0] entry_open_q;
  reg [ENTRIES-1:0] entry_confirm_q;
  reg [ENTRIES*OFG_FRAME_W-1:0] entry_frame_q;
  wire [ENTRIES-1:0] entry_match;
  wire [ENTRIES-1:0] resolve;

  wire [IDX_W-1:0] alloc_index = alloc_ptr_q[IDX_W-1:0];
  wire [IDX_W-1:0] fetch_index = fetch_ptr_q[IDX_W-1:0];

  genvar e;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
      assign entry_match[e] = (entry_frame_q[e*OFG_FRAME_W+:OFG_FRAME_W] == fsb_trg_frame);
    end
  endgenerate

  // halt wins over a frame end in the same cycle
  assign resolve = csr_trg_halt ? entry_open_q :
                   beat_frame_end ? (entry_open_q & entry_match) : {ENTRIES{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_open_q    <= {ENTRIES{1'b0}};
      entry_confirm_q <= {ENTRIES{1'b0}};
    end else begin
      entry_open_q <= (entry_open_q & ~resolve) | ({{(ENTRIES - 1) {1'b0}}, admit} << alloc_index);
      if (csr_trg_halt) begin
        entry_confirm_q <= {ENTRIES{1'b0}};
      end else begin
        entry_confirm_q <= (entry_confirm_q & ~resolve) | (resolve & {ENTRIES{fsb_trg_ok}});
      end
    end
  end

  // Frame tags are only compared for open entries. The free entry at the
  // allocation pointer takes the tag of every beat, so admit is not needed
  // on the write.
  always @(posedge clk) begin
    if (!table_full) begin
      entry_frame_q[alloc_index*OFG_FRAME_W+:OFG_FRAME_W] <= fsb_trg_frame;
    end
  end

  // Resolved entries are fetched into a two-slot prefetch ring. A pop only
  // moves the head pointer, so the late admit decision reaches no slot.
  reg rd_pending_q;
  reg rd_confirm_q;
  reg [1:0] pf_count_q;
  reg pf_head_ptr_q;
  reg [2*PF_W-1:0] pf_slots_q;
  wire [ENTRY_W-1:0] rd_data;

  wire close_valid = (pf_count_q != 2'd0);
  wire fetch_waiting = wait_valid_q & (fetch_next_ptr == alloc_ptr_q);
  wire fetch_ready = (fetch_ptr_q != alloc_ptr_q) & !entry_open_q[fetch_index] & !fetch_waiting;

  // An admitted trigger keeps the head from popping. Both outcomes are
  // prepared from registers, and admit picks one at the end.
  wire close_ready = close_valid & stage_free & !wait_take;
  wire close_pop = close_ready & !admit;
  wire [2:0] pf_fill = {1'b0, pf_count_q} + {2'd0, rd_pending_q};
  wire [2:0] pf_fill_popped = pf_fill - 3'd1;
  wire fetch_kept = fetch_ready & (pf_fill < 3'd2);
  wire fetch_popped = fetch_ready & (pf_fill_popped < 3'd2);
  wire fetch = close_pop ? fetch_popped : fetch_kept;
  wire [1:0] pf_count_next = close_pop ? pf_fill_popped[1:0] : pf_fill[1:0];

  // a read lands only while the ring holds one word or none
  wire pf_write_ptr = pf_head_ptr_q ^ pf_count_q[0];
  wire [PF_W-1:0] pf_head = pf_slots_q[pf_head_ptr_q*PF_W+:PF_W];

  ofg_ram_1r1w #(
      .WIDTH (ENTRY_W),
      .DEPTH (ENTRIES),
      .ADDR_W(IDX_W)
  ) u_table (
      .clk    (clk),
      .rd_en  (fetch),
      .rd_addr(fetch_index),
      .rd_data(rd_data),
      .wr_en  (admit),
      .wr_addr(alloc_index),
      .wr_data(entry_record)
  );

  wire [ENTRY_W:0] rd_entry = {rd_confirm_q, rd_data};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr_q  <= {PTR_W{1'b0}};
      fetch_ptr_q  <= {PTR_W{1'b0}};
      send_ptr_q   <= {PTR_W{1'b0}};
      rd_pending_q  <= 1'b0;
      pf_count_q    <= 2'd0;
      pf_head_ptr_q <= 1'b0;
    end else begin
      if (admit) begin
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
      end else if (withdraw) begin
        alloc_ptr_q <= alloc_ptr_q - 1'b1;
      end
      if (fetch) begin
        fetch_ptr_q <= fetch_ptr_q + 1'b1;
      end
      if (close_hs) begin
        send_ptr_q <= send_ptr_q + 1'b1;
      end
      rd_pending_q  <= fetch;
      pf_count_q    <= pf_count_next;
      pf_head_ptr_q <= pf_head_ptr_q ^ close_pop;
    end
  end

  // Prefetch words are read only while pf_count_q or rd_pending_q covers
  // them. The confirm bit of the next entry is taken in every cycle, because
  // it is read only after a fetch and fetch arrives late.
  always @(posedge clk) begin
    rd_confirm_q <= entry_confirm_q[fetch_index];

    if (rd_pending_q) begin
      pf_slots_q[pf_write_ptr*PF_W+:PF_W] <= rd_entry;
    end

    // cancel everything queued behind the halt
    if (csr_trg_halt) begin
      rd_confirm_q             <= 1'b0;
      pf_slots_q[ENTRY_W]      <= 1'b0;
      pf_slots_q[PF_W+ENTRY_W] <= 1'b0;
    end
  end

  wire close_confirm = pf_head[ENTRY_W] & !csr_trg_halt;
  wire [1:0] close_side = pf_head[ENTRY_W-1-:2];
  wire [OFG_SLOT_W-1:0] close_slot = pf_head[ENTRY_W-3-:OFG_SLOT_W];
  wire [OFG_SEQ_W-1:0] close_seq = pf_head[OFG_SEQ_W+OFG_EPOCH_W+OFG_STAMP_W-1-:OFG_SEQ_W];
  wire [OFG_EPOCH_W-1:0] close_epoch = pf_head[OFG_EPOCH_W+OFG_STAMP_W-1-:OFG_EPOCH_W];
  wire [OFG_STAMP_W-1:0] close_stamp = pf_head[OFG_STAMP_W-1:0];

  wire [OFG_AXIS_W-1:0] close_record = {
    close_confirm ? OFG_REC_CONFIRM : OFG_REC_CANCEL,
    close_side,
    1'b0,
    close_slot,
    close_seq,
    {OFG_SCORE_W{1'b0}},
    close_epoch,
    close_stamp
  };

  // ==========================================================================
  // Output stage
  // ==========================================================================
  // Triggers take the stage ahead of any confirm or cancel record. A trigger
  // admitted while a confirm or cancel is held by tready waits in its own
  // register, because a presented record cannot be withdrawn, and takes the
  // stage in the cycle after that record's handshake, unless a halt
  // withdraws it first.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q   <= 1'b0;
      out_trigger_q <= 1'b0;
      out_cancel_q  <= 1'b0;
    end else if (stage_free) begin
      out_valid_q   <= wait_take | admit | close_valid;
      out_trigger_q <= wait_take | admit;
      out_cancel_q  <= !wait_take & !admit & close_valid & !close_confirm;
    end
  end

  // A waiting trigger blocks admission, so admit is tested first and selects
  // between the beat and a record already prepared from registers.
  wire [OFG_AXIS_W-1:0] stage_record = wait_take ? wait_data_q : close_record;
  wire stage_load = stage_free & (wait_take | close_valid);

  // record is read only while presented, group only for a presented trigger
  always @(posedge clk) begin
    if (admit_stage) begin
      out_group_q <= fsb_trg_rgroup;
      out_data_q  <= trigger_record;
    end else begin
      if (stage_free & wait_take) begin
        out_group_q <= wait_group_q;
      end
      if (stage_load) begin
        out_data_q <= stage_record;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_valid_q <= 1'b0;
    end else begin
      wait_valid_q <= !stage_free & (wait_valid_q | admit) & !csr_trg_halt;
    end
  end

  // Group and record are read only while a trigger waits. They are loaded
  // in every cycle that the stage is held with no trigger waiting, so admit
  // is not needed on the enable.
  always @(posedge clk) begin
    if (!stage_free & !wait_valid_q) begin
      wait_group_q <= fsb_trg_rgroup;
      wait_data_q  <= trigger_record;
    end
  end

  assign m_axis_tvalid = out_valid_q;
  assign m_axis_tdata  = out_data_q;
  assign m_axis_tlast  = 1'b1;

  // ==========================================================================
  // Regulator commands
  // ==========================================================================
  reg sts_valid_q;
  reg [31:0] sts_word_q;

  wire cmd_accept = csr_trg_cmd_valid & trg_csr_cmd_ready;
  wire [7:0] cmd_code = !cmd_is_reg_set ? OFG_ST_BAD_OPCODE :
                        !cmd_args_ok ? OFG_ST_REG_ARG : OFG_ST_OK;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_pending_q <= 1'b0;
      sts_valid_q   <= 1'b0;
    end else begin
      if (cmd_accept) begin
        cmd_pending_q <= 1'b1;
      end else if (cmd_pending_q) begin
        cmd_pending_q <= 1'b0;
      end

      if (cmd_pending_q) begin
        sts_valid_q <= 1'b1;
      end else if (sts_valid_q & csr_trg_sts_ready) begin
        sts_valid_q <= 1'b0;
      end
    end
  end

  // descriptor fields are read only while cmd_pending_q is set
  always @(posedge clk) begin
    if (cmd_accept) begin
      cmd_op_q    <= csr_cmd_desc[OFG_CMD_OP_LSB+:8];
      cmd_tag_q   <= csr_cmd_desc[OFG_CMD_TAG_LSB+:8];
      cmd_index_q <= csr_cmd_desc[ARG_INDEX_LSB+:ARG_INDEX_W];
      cmd_sigma_q <= csr_cmd_desc[ARG_SIGMA_LSB+:TW];
      cmd_num_q   <= csr_cmd_desc[ARG_NUM_LSB+:TW];
      cmd_den_q   <= csr_cmd_desc[ARG_DEN_LSB+:TW];
    end
    if (cmd_pending_q) begin
      sts_word_q <= {1'b1, 3'd0, cmd_op_q[3:0], cmd_tag_q, cmd_code, 1'b0, cmd_index_q};
    end
  end

  assign trg_csr_cmd_ready = !cmd_pending_q & !sts_valid_q;
  assign trg_csr_sts_valid = sts_valid_q;
  assign trg_csr_sts_word  = sts_word_q;

  // ==========================================================================
  // Statistics events
  // ==========================================================================
  reg [OFG_TRG_EV_W-1:0] event_q;

  // The counter takes one event a cycle. A withdrawn trigger and a decision
  // refused by the halt can meet in the halt's first cycle, so one of them is
  // carried until a cycle that refuses no decision as halted.
  reg [1:0] halted_owed_q;
  wire [1:0] halted_now = {1'b0, candidate & block_halt} + {1'b0, withdraw} + halted_owed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q       <= {OFG_TRG_EV_W{1'b0}};
      halted_owed_q <= 2'd0;
    end else begin
      halted_owed_q                <= halted_now - {1'b0, halted_now != 2'd0};
      event_q[OFG_TRG_EV_SENT]     <= trigger_hs;
      event_q[OFG_TRG_EV_HALTED]   <= (halted_now != 2'd0);
      event_q[OFG_TRG_EV_DISABLED] <= candidate & block_disabled;
      event_q[OFG_TRG_EV_GROUP]    <= candidate & block_group;
      event_q[OFG_TRG_EV_GLOBAL]   <= candidate & block_global;
      event_q[OFG_TRG_EV_BUSY]     <= candidate & block_busy;
      event_q[OFG_TRG_EV_TABLE]    <= candidate & block_table;
      event_q[OFG_TRG_EV_CANCEL]   <= close_hs & out_cancel_q;
    end
  end

  assign trg_csr_event = event_q;

endmodule
