// ============================================================================
// ofg_csr_cmd_fv.sv
// Formal harness of command dispatch and credits
// ============================================================================

module ofg_csr_cmd_fv (
    input wire       clk,
    input wire       rst_n,
    input wire       doorbell,
    input wire [3:0] doorbell_op,
    input wire       doorbell_force,
    input wire [1:0] doorbell_tag,
    input wire       status_pop,
    input wire       mdl_cmd_ready,
    input wire       ist_cmd_ready,
    input wire       trg_cmd_ready,
    input wire       mdl_sts_valid,
    input wire       ist_sts_valid,
    input wire       trg_sts_valid
);

  `include "ofg_regs.vh"

  localparam integer UNITS = 3;
  localparam integer MDL = 0;
  localparam integer IST = 1;
  localparam integer TRG = 2;
  localparam [4:0] CREDITS = OFG_CMD_CREDITS;

  // ==========================================================================
  // Design
  // ==========================================================================
  // The descriptor carries a free opcode, force bit and two tag bits. The
  // tag stands for the rest of the descriptor.
  reg [255:0] staged;

  always @(*) begin
    staged                     = 256'd0;
    staged[OFG_CMD_OP_LSB+:8]  = {4'd0, doorbell_op};
    staged[OFG_CMD_TAG_LSB+:2] = doorbell_tag;
    staged[OFG_CMD_FORCE_BIT]  = doorbell_force;
  end

  wire [ 31:0] status_head;
  wire [  4:0] status_count;
  wire         status_empty;
  wire [  4:0] credit_used;
  wire         refused;
  wire [ 31:0] status_word;
  wire         halt;
  wire [255:0] cmd_desc;
  wire         mdl_cmd_valid;
  wire         ist_cmd_valid;
  wire         trg_cmd_valid;
  wire         mdl_sts_ready;
  wire         ist_sts_ready;
  wire         trg_sts_ready;
  wire         mdl_urgent;
  wire [  4:0] urgent_count;
  wire [ 14:0] queue_count;
  wire         own_pending;
  wire         status_push;
  wire         status_full;

  ofg_csr_cmd u_cmd (
      .clk              (clk),
      .rst_n            (rst_n),
      .doorbell         (doorbell),
      .staged           (staged),
      .status_pop       (status_pop),
      .status_head      (status_head),
      .status_count     (status_count),
      .status_empty     (status_empty),
      .credit_used      (credit_used),
      .refused          (refused),
      .status_word      (status_word),
      .halt             (halt),
      .csr_cmd_desc     (cmd_desc),
      .csr_mdl_cmd_valid(mdl_cmd_valid),
      .mdl_csr_cmd_ready(mdl_cmd_ready),
      .csr_ist_cmd_valid(ist_cmd_valid),
      .ist_csr_cmd_ready(ist_cmd_ready),
      .csr_trg_cmd_valid(trg_cmd_valid),
      .trg_csr_cmd_ready(trg_cmd_ready),
      .mdl_csr_sts_valid(mdl_sts_valid),
      .csr_mdl_sts_ready(mdl_sts_ready),
      .mdl_csr_sts_word (32'd0),
      .ist_csr_sts_valid(ist_sts_valid),
      .csr_ist_sts_ready(ist_sts_ready),
      .ist_csr_sts_word (32'd0),
      .trg_csr_sts_valid(trg_sts_valid),
      .csr_trg_sts_ready(trg_sts_ready),
      .trg_csr_sts_word (32'd0),
      .csr_mdl_urgent   (mdl_urgent),
      .urgent_count     (urgent_count),
      .queue_count      (queue_count),
      .own_pending      (own_pending),
      .status_push      (status_push),
      .status_full      (status_full)
  );

  // ==========================================================================
  // Command shadow
  // ==========================================================================
  // In the order proof, commands are unmarked (tag 0) except two marked
  // ones, A (1) and then B (2) for the same unit, whose place in that
  // unit's queue is followed.
  localparam [1:0] MARK_A = 2'd1;
  localparam [1:0] MARK_B = 2'd2;

  function urgent_of;
    input [255:0] desc;
    begin
      urgent_of = desc[OFG_CMD_OP_LSB+:8] == {4'd0, OFG_OP_MDL_ROLLBACK} ||
          (desc[OFG_CMD_OP_LSB+:8] == {4'd0, OFG_OP_MDL_COMMIT} && desc[OFG_CMD_FORCE_BIT]);
    end
  endfunction

  wire             op_halt = doorbell_op == OFG_OP_ENG_HALT;
  wire             op_resume = doorbell_op == OFG_OP_ENG_RESUME;
  wire [UNITS-1:0] op_unit;

  assign op_unit[MDL] = doorbell_op >= OFG_OP_MDL_LOAD && doorbell_op <= OFG_OP_MDL_ROLLBACK;
  assign op_unit[IST] = doorbell_op == OFG_OP_INST_MAP || doorbell_op == OFG_OP_INST_UNMAP;
  assign op_unit[TRG] = doorbell_op == OFG_OP_REG_SET;

  wire [UNITS-1:0] cmd_valid = {trg_cmd_valid, ist_cmd_valid, mdl_cmd_valid};
  wire [UNITS-1:0] cmd_ready = {trg_cmd_ready, ist_cmd_ready, mdl_cmd_ready};
  wire [UNITS-1:0] sts_valid = {trg_sts_valid, ist_sts_valid, mdl_sts_valid};
  wire [UNITS-1:0] sts_ready = {trg_sts_ready, ist_sts_ready, mdl_sts_ready};
  wire [UNITS-1:0] take = cmd_valid & cmd_ready;
  wire [UNITS-1:0] answer = sts_valid & sts_ready;

  wire credited = doorbell && !op_halt && !op_resume;
  wire pop = status_pop && !status_empty;
  wire [1:0] desc_tag = cmd_desc[OFG_CMD_TAG_LSB+:2];
  wire desc_urgent = urgent_of(cmd_desc);

  reg [4:0] used_q;
  reg [4:0] urgent_q;
  reg [4:0] queued_q[0:UNITS-1];
  reg [4:0] owed_q[0:UNITS-1];
  reg a_sent_q;
  reg b_sent_q;
  reg a_queued_q;
  reg b_queued_q;
  reg [1:0] a_unit_q;
  reg [4:0] a_ahead_q;
  reg [4:0] b_ahead_q;

  wire accept = credited && used_q < CREDITS;
  wire urgent_in = accept && op_unit[MDL] && urgent_of(staged);
  wire urgent_out = take[MDL] && desc_urgent;
  wire [1:0] doorbell_unit = op_unit[IST] ? IST[1:0] : op_unit[TRG] ? TRG[1:0] : MDL[1:0];
  wire a_take = take[a_unit_q];

  integer u;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q   <= 5'd0;
      urgent_q <= 5'd0;
      for (u = 0; u < UNITS; u = u + 1) begin
        queued_q[u] <= 5'd0;
        owed_q[u]   <= 5'd0;
      end
    end else begin
      used_q   <= used_q + accept - pop;
      urgent_q <= urgent_q + urgent_in - urgent_out;
      for (u = 0; u < UNITS; u = u + 1) begin
        queued_q[u] <= queued_q[u] + (accept && op_unit[u]) - take[u];
        owed_q[u]   <= owed_q[u] + take[u] - answer[u];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_sent_q   <= 1'b0;
      b_sent_q   <= 1'b0;
      a_queued_q <= 1'b0;
      b_queued_q <= 1'b0;
      a_unit_q   <= 2'd0;
      a_ahead_q  <= 5'd0;
      b_ahead_q  <= 5'd0;
    end else begin
      if (a_take && a_queued_q) begin
        if (a_ahead_q == 0) a_queued_q <= 1'b0;
        else a_ahead_q <= a_ahead_q - 1'b1;
      end
      if (a_take && b_queued_q) begin
        if (b_ahead_q == 0) b_queued_q <= 1'b0;
        else b_ahead_q <= b_ahead_q - 1'b1;
      end
      if (doorbell && doorbell_tag == MARK_A) begin
        a_sent_q   <= 1'b1;
        a_queued_q <= 1'b1;
        a_unit_q   <= doorbell_unit;
        a_ahead_q  <= queued_q[doorbell_unit] - take[doorbell_unit];
      end
      if (doorbell && doorbell_tag == MARK_B) begin
        b_sent_q   <= 1'b1;
        b_queued_q <= 1'b1;
        b_ahead_q  <= queued_q[a_unit_q] - a_take;
      end
    end
  end

  reg [7:0] owed_total;
  reg [7:0] held;

  always @(*) begin
    owed_total = owed_q[MDL] + owed_q[IST] + owed_q[TRG];
    held = queue_count[4:0] + queue_count[9:5] + queue_count[14:10] + owed_total + own_pending +
        status_count;
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  reg init_q = 1'b1;

  always @(posedge clk) init_q <= 1'b0;

  always @(*) begin
    assume (rst_n == !init_q);

    // a unit answers each command it took with one status word
    for (u = 0; u < UNITS; u = u + 1) begin
      if (sts_valid[u]) assume (owed_q[u] != 5'd0);
    end

`ifdef CSR_ORDER
    // marked commands are accepted and go to a unit
    assume (doorbell_tag != 2'd3);
    if (doorbell && doorbell_tag == MARK_A) begin
      assume (!a_sent_q && op_unit != 3'd0 && used_q < CREDITS);
    end
    if (doorbell && doorbell_tag == MARK_B) begin
      assume (a_sent_q && !b_sent_q && op_unit[a_unit_q] && used_q < CREDITS);
    end
`endif
  end

  // ==========================================================================
  // Credit, dispatch and slot properties
  // ==========================================================================
  // csr_cmd and csr_owner prove these in every reachable state, together
  // with the slot owner invariant below, and take no property of a later job.
  // csr_slot takes them as assumptions and proves that no two queued entries
  // share a slot. The marks of csr_order only narrow the inputs, so
  // csr_order and csr_urgent take all of them as assumptions.
`ifdef CSR_ORDER
`define OFG_SHARED assume
`define OFG_SLOT assume
`elsif CSR_SLOT
`define OFG_SHARED assume
`define OFG_SLOT assert
`else
`define OFG_SHARED assert
`endif

  localparam integer SLOTS = OFG_CMD_CREDITS;

  wire [SLOTS-1:0] slot_busy = u_cmd.slot_busy_q;
  wire [3:0] offer_slot = u_cmd.offer_slot_q;
  wire [UNITS*SLOTS-1:0] entry_held;
  wire [UNITS*SLOTS*4-1:0] entry_slot;
  wire [3:0] head_slot[0:UNITS-1];
  reg [4:0] busy_total;
  integer s;

  always @(*) begin
    busy_total = 5'd0;
    for (s = 0; s < SLOTS; s = s + 1) begin
      busy_total = busy_total + slot_busy[s];
    end
  end

  always @(*) begin
    if (!init_q) begin
      // credits
      f_used : `OFG_SHARED (credit_used == used_q);
      f_bound : `OFG_SHARED (used_q <= CREDITS);
      f_credit_sum : `OFG_SHARED (held == {3'd0, used_q});
      f_refused : `OFG_SHARED (refused == (credited && used_q >= CREDITS));
      f_status_room : `OFG_SHARED (!status_push || !status_full);
      f_status_count : `OFG_SHARED (status_count <= CREDITS);
      for (u = 0; u < UNITS; u = u + 1) begin
        `OFG_SHARED (owed_q[u] <= CREDITS);
        `OFG_SHARED (queue_count[u*5+:5] == queued_q[u]);
      end

      // dispatch
      f_one_offer : `OFG_SHARED ((cmd_valid & (cmd_valid - 3'd1)) == 3'd0);
      for (u = 0; u < UNITS; u = u + 1) begin
        if (cmd_valid[u]) `OFG_SHARED (queued_q[u] != 5'd0 && offer_slot == head_slot[u]);
      end

      // as many busy slots as queued commands
      f_busy_total : `OFG_SHARED (busy_total == queued_q[MDL] + queued_q[IST] + queued_q[TRG]);
    end
  end

  // Each queued entry names a busy slot of its own.
  genvar gu;
  genvar gj;
  genvar gs;
  generate
    for (gu = 0; gu < UNITS; gu = gu + 1) begin : g_unit
      wire [4:0] rd_ptr = u_cmd.g_queue[gu].u_queue.rd_ptr_q;

      assign head_slot[gu] = u_cmd.g_queue[gu].u_queue.mem_q[rd_ptr[3:0]];

      for (gj = 0; gj < SLOTS; gj = gj + 1) begin : g_entry
        wire [3:0] slot = u_cmd.g_queue[gu].u_queue.mem_q[gj];
        wire [3:0] place = gj[3:0] - rd_ptr[3:0];

        assign entry_held[gu*SLOTS+gj] = {1'b0, place} < queued_q[gu];
        assign entry_slot[(gu*SLOTS+gj)*4+:4] = slot;

        always @(*) begin
          if (!init_q && entry_held[gu*SLOTS+gj]) f_slot_busy : `OFG_SHARED (slot_busy[slot]);
        end
      end
    end

`ifdef OFG_SLOT
    for (gs = 0; gs < UNITS * SLOTS; gs = gs + 1) begin : g_distinct
      wire [UNITS*SLOTS-1:0] same;

      for (gj = 0; gj < UNITS * SLOTS; gj = gj + 1) begin : g_other
        if (gj > gs) begin : g_later
          assign same[gj] = entry_held[gj] && entry_slot[gj*4+:4] == entry_slot[gs*4+:4];
        end else begin : g_earlier
          assign same[gj] = 1'b0;
        end
      end

      always @(*) begin
        if (!init_q && entry_held[gs]) f_slot_once : `OFG_SLOT (same == 0);
      end
    end
`endif
  endgenerate

`ifndef CSR_ORDER
  // ==========================================================================
  // Slot owners
  // ==========================================================================
  // Each slot records the unit and queue place it was last given to. A
  // queued entry's slot names that entry as its owner, so two queued entries
  // never share a slot. csr_owner proves this in place of the pairwise
  // check, which csr_slot then derives from it within the cycle.
`ifdef CSR_SLOT
`define OFG_OWNER assume
`else
`define OFG_OWNER assert
`endif

  wire [3:0] free_slot = u_cmd.free_slot;
  wire [UNITS-1:0] push_unit = u_cmd.accept_unit;
  wire [1:0] push_index = push_unit[TRG] ? TRG[1:0] : push_unit[IST] ? IST[1:0] : MDL[1:0];
  wire [UNITS*4-1:0] write_place;
  wire [SLOTS*2-1:0] owner_unit;
  wire [SLOTS*4-1:0] owner_place;

  generate
    for (gu = 0; gu < UNITS; gu = gu + 1) begin : g_write
      wire [4:0] wr_ptr = u_cmd.g_queue[gu].u_queue.wr_ptr_q;

      assign write_place[gu*4+:4] = wr_ptr[3:0];
    end

    for (gs = 0; gs < SLOTS; gs = gs + 1) begin : g_owner
      reg [1:0] unit_q;
      reg [3:0] place_q;

      always @(posedge clk) begin
        if (|push_unit && free_slot == gs) begin
          unit_q  <= push_index;
          place_q <= write_place[push_index*4+:4];
        end
      end

      assign owner_unit[gs*2+:2]  = unit_q;
      assign owner_place[gs*4+:4] = place_q;
    end

    for (gu = 0; gu < UNITS; gu = gu + 1) begin : g_owned
      for (gj = 0; gj < SLOTS; gj = gj + 1) begin : g_entry
        wire [3:0] slot = entry_slot[(gu*SLOTS+gj)*4+:4];

        always @(*) begin
          if (!init_q && entry_held[gu*SLOTS+gj]) begin
            f_owner : `OFG_OWNER (owner_unit[slot*2+:2] == gu && owner_place[slot*4+:4] == gj);
          end
        end
      end
    end
  endgenerate

`undef OFG_OWNER
`endif

`ifdef CSR_ORDER
  // ==========================================================================
  // Order and urgency
  // ==========================================================================
  // A queued entry's descriptor carries a mark exactly at the place the
  // shadow gives that mark, and the urgent count equals the urgent
  // descriptors in the mdl queue. The offer carries its slot's descriptor.
  // With these the order and urgency properties are 1-inductive. csr_order
  // proves the offer, mark and order properties. csr_urgent takes the offer
  // property as an assumption and proves the urgency properties, which no
  // property of csr_order relies on.
`ifdef CSR_URGENT
`define OFG_OFFER assume
`else
`define OFG_OFFER assert
`endif

  wire [255:0] offer_pool = u_cmd.pool_q[offer_slot];

  always @(*) begin
    if (!init_q && cmd_valid != 3'd0) begin
      f_offer_desc :
      `OFG_OFFER (cmd_desc[OFG_CMD_OP_LSB+:8] == offer_pool[OFG_CMD_OP_LSB+:8] &&
                  desc_tag == offer_pool[OFG_CMD_TAG_LSB+:2] &&
                  cmd_desc[OFG_CMD_FORCE_BIT] == offer_pool[OFG_CMD_FORCE_BIT]);
    end
  end

`undef OFG_OFFER

`ifdef CSR_URGENT
  // urgency
  wire [SLOTS-1:0] urgent_entry;
  reg [4:0] urgent_total;

  generate
    for (gj = 0; gj < SLOTS; gj = gj + 1) begin : g_urgent_entry
      wire [255:0] desc = u_cmd.pool_q[entry_slot[(MDL*SLOTS+gj)*4+:4]];

      assign urgent_entry[gj] = entry_held[MDL*SLOTS+gj] && urgent_of(desc);
    end
  endgenerate

  always @(*) begin
    urgent_total = 5'd0;
    for (s = 0; s < SLOTS; s = s + 1) begin
      urgent_total = urgent_total + urgent_entry[s];
    end
  end

  always @(*) begin
    if (!init_q) begin
      f_urgent_total : assert (urgent_count == urgent_total);
      f_urgent : assert (urgent_count == urgent_q);
      f_urgent_queued : assert (urgent_q <= queued_q[MDL]);
    end
  end
`else
  // marks
  generate
    for (gu = 0; gu < UNITS; gu = gu + 1) begin : g_mark_unit
      for (gj = 0; gj < SLOTS; gj = gj + 1) begin : g_mark_entry
        wire held = entry_held[gu*SLOTS+gj];
        wire [255:0] desc = u_cmd.pool_q[entry_slot[(gu*SLOTS+gj)*4+:4]];
        wire [1:0] tag = desc[OFG_CMD_TAG_LSB+:2];
        wire [4:0] place = {1'b0, g_unit[gu].g_entry[gj].place};

        always @(*) begin
          if (!init_q && held) begin
            f_mark_a : assert ((tag == MARK_A) == (a_queued_q && a_unit_q == gu && place == a_ahead_q));
            f_mark_b : assert ((tag == MARK_B) == (b_queued_q && a_unit_q == gu && place == b_ahead_q));
          end
        end
      end
    end
  endgenerate

  always @(*) begin
    if (!init_q) begin
      // shadow
      f_mark_unit : assert (a_unit_q < UNITS);
      f_marks_sent :
      assert ((!a_queued_q || a_sent_q) && (!b_sent_q || a_sent_q) && (!b_queued_q || b_sent_q));

      // order
      if (cmd_valid != 3'd0) begin
        f_a_in_place :
        assert ((desc_tag == MARK_A) == (a_queued_q && cmd_valid[a_unit_q] && a_ahead_q == 0));
        f_b_in_place :
        assert ((desc_tag == MARK_B) == (b_queued_q && cmd_valid[a_unit_q] && b_ahead_q == 0));
      end
      f_a_inside : assert (!a_queued_q || a_ahead_q < queued_q[a_unit_q]);
      f_b_inside : assert (!b_queued_q || b_ahead_q < queued_q[a_unit_q]);
      f_order : assert (!(a_queued_q && b_queued_q) || a_ahead_q < b_ahead_q);
    end
  end
`endif
`endif

`undef OFG_SHARED
`undef OFG_SLOT

endmodule
