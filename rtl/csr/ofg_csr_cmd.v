// ============================================================================
// ofg_csr_cmd.v
// Command queues, dispatch, credits and status FIFO
// ============================================================================

module ofg_csr_cmd (
    input wire clk,
    input wire rst_n,

    // host side
    input  wire         doorbell,
    input  wire [255:0] staged,
    input  wire         status_pop,
    output wire [ 31:0] status_head,
    output wire [  4:0] status_count,
    output wire         status_empty,
    output wire [  4:0] credit_used,
    output wire         refused,
    output wire [ 31:0] status_word,
    output wire         halt,

    // unit side
    output wire [255:0] csr_cmd_desc,
    output wire         csr_mdl_cmd_valid,
    input  wire         mdl_csr_cmd_ready,
    output wire         csr_ist_cmd_valid,
    input  wire         ist_csr_cmd_ready,
    output wire         csr_trg_cmd_valid,
    input  wire         trg_csr_cmd_ready,
    input  wire         mdl_csr_sts_valid,
    output wire         csr_mdl_sts_ready,
    input  wire [ 31:0] mdl_csr_sts_word,
    input  wire         ist_csr_sts_valid,
    output wire         csr_ist_sts_ready,
    input  wire [ 31:0] ist_csr_sts_word,
    input  wire         trg_csr_sts_valid,
    output wire         csr_trg_sts_ready,
    input  wire [ 31:0] trg_csr_sts_word,

    // urgent model commands queued
    output wire       csr_mdl_urgent,
    output wire [4:0] urgent_count,

    // accounting, for the checker
    output wire [14:0] queue_count,
    output wire        own_pending,
    output wire        status_push,
    output wire        status_full
);

  `include "ofg_regs.vh"

  localparam integer SLOTS = OFG_CMD_CREDITS;
  localparam integer SLOT_W = 4;
  localparam integer UNITS = 3;
  localparam integer MDL = 0;
  localparam integer IST = 1;
  localparam integer TRG = 2;

  // ==========================================================================
  // Round-robin pick over the three units
  // ==========================================================================
  function [UNITS-1:0] rr_pick;
    input [UNITS-1:0] req;
    input [1:0] first;
    integer k;
    reg [2:0] idx;
    begin
      rr_pick = {UNITS{1'b0}};
      for (k = UNITS - 1; k >= 0; k = k - 1) begin
        idx = {1'b0, first} + k[2:0];
        if (idx >= UNITS[2:0]) begin
          idx = idx - UNITS[2:0];
        end
        if (req[idx[1:0]]) begin
          rr_pick = {UNITS{1'b0}};
          rr_pick[idx[1:0]] = 1'b1;
        end
      end
    end
  endfunction

  function [1:0] rr_next;
    input [UNITS-1:0] grant;
    begin
      rr_next = grant[MDL] ? 2'd1 : grant[IST] ? 2'd2 : 2'd0;
    end
  endfunction

  // rollback or forced commit
  function urgent_desc;
    input [255:0] desc;
    begin
      urgent_desc = (desc[OFG_CMD_OP_LSB+:8] == {4'd0, OFG_OP_MDL_ROLLBACK}) |
                    ((desc[OFG_CMD_OP_LSB+:8] == {4'd0, OFG_OP_MDL_COMMIT}) &
                     desc[OFG_CMD_FORCE_BIT]);
    end
  endfunction

  // ==========================================================================
  // Doorbell decode
  // ==========================================================================
  wire [      7:0] op = staged[OFG_CMD_OP_LSB+:8];
  wire [      7:0] tag = staged[OFG_CMD_TAG_LSB+:8];

  wire             op_halt = (op == {4'd0, OFG_OP_ENG_HALT});
  wire             op_resume = (op == {4'd0, OFG_OP_ENG_RESUME});
  wire             op_mdl = (op >= {4'd0, OFG_OP_MDL_LOAD}) & (op <= {4'd0, OFG_OP_MDL_ROLLBACK});
  wire             op_ist = (op == {4'd0, OFG_OP_INST_MAP}) | (op == {4'd0, OFG_OP_INST_UNMAP});
  wire             op_trg = (op == {4'd0, OFG_OP_REG_SET});
  wire             op_bad = !(op_mdl | op_ist | op_trg | op_halt | op_resume);
  wire             op_urgent = urgent_desc(staged);

  reg  [      4:0] used_q;
  reg              halt_q;

  wire             credited = doorbell & !op_halt & !op_resume;
  wire             has_credit = (used_q < SLOTS[4:0]);
  wire             accept = credited & has_credit;
  wire [UNITS-1:0] accept_unit = {UNITS{accept}} & {op_trg, op_ist, op_mdl};

  assign refused = credited & !has_credit;

  // ==========================================================================
  // Descriptor slots
  // ==========================================================================
  reg     [     255:0] pool_q      [0:SLOTS-1];
  reg     [ SLOTS-1:0] slot_busy_q;
  reg     [SLOT_W-1:0] free_slot;

  integer              s;

  always @* begin
    free_slot = {SLOT_W{1'b0}};
    for (s = SLOTS - 1; s >= 0; s = s - 1) begin
      if (!slot_busy_q[s]) begin
        free_slot = s[SLOT_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Per-unit queues and dispatch
  // ==========================================================================
  // The offer register drives the descriptor bus and one unit's valid. An
  // offer that is not taken is withdrawn and picked again, so a busy unit
  // never holds the bus against the other units. The unit that takes an
  // offer sits out the next pick because its queue head moves at that edge.
  wire [UNITS-1:0] queue_empty;
  wire [UNITS*SLOT_W-1:0] queue_head;
  wire [UNITS-1:0] unit_ready = {trg_csr_cmd_ready, ist_csr_cmd_ready, mdl_csr_cmd_ready};
  reg [1:0] cmd_first_q;
  reg [UNITS-1:0] offer_q;
  reg [SLOT_W-1:0] offer_slot_q;
  reg [255:0] offer_desc_q;

  wire [UNITS-1:0] taken = offer_q & unit_ready;
  wire [UNITS-1:0] pick = rr_pick(~queue_empty & ~taken, cmd_first_q);
  wire [SLOT_W-1:0] pick_slot = ({SLOT_W{pick[MDL]}} & queue_head[MDL*SLOT_W+:SLOT_W]) |
                                ({SLOT_W{pick[IST]}} & queue_head[IST*SLOT_W+:SLOT_W]) |
                                ({SLOT_W{pick[TRG]}} & queue_head[TRG*SLOT_W+:SLOT_W]);

  genvar u;
  generate
    for (u = 0; u < UNITS; u = u + 1) begin : g_queue
      /* verilator lint_off PINCONNECTEMPTY */
      // Queues share the 16 credits, so none can overflow.
      ofg_csr_fifo #(
          .WIDTH (SLOT_W),
          .ADDR_W(4)
      ) u_queue (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (accept_unit[u]),
          .push_data(free_slot),
          .pop      (taken[u]),
          .head     (queue_head[u*SLOT_W+:SLOT_W]),
          .empty    (queue_empty[u]),
          .full     (),
          .count    (queue_count[u*5+:5])
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  endgenerate

  // the offered descriptor is read only with its unit's valid
  always @(posedge clk) begin
    if (accept & !op_bad) begin
      pool_q[free_slot] <= staged;
    end
    if (|pick) begin
      offer_desc_q <= pool_q[pick_slot];
    end
  end

  // The offer slot keeps its reset because the busy-mask update shifts by it
  // in every cycle, and an unknown shift would spoil the mask in four-state
  // simulation.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy_q  <= {SLOTS{1'b0}};
      cmd_first_q  <= 2'd0;
      offer_q      <= {UNITS{1'b0}};
      offer_slot_q <= {SLOT_W{1'b0}};
    end else begin
      slot_busy_q <= (slot_busy_q & ~({{(SLOTS - 1) {1'b0}}, |taken} << offer_slot_q)) |
                     ({{(SLOTS - 1) {1'b0}}, accept & !op_bad} << free_slot);
      offer_q <= pick;
      if (|pick) begin
        cmd_first_q  <= rr_next(pick);
        offer_slot_q <= pick_slot;
      end
    end
  end

  // ==========================================================================
  // Urgent commands
  // ==========================================================================
  // The flag to mdl rises one cycle after the count, in the cycle after
  // BVALID of the doorbell, and falls in the cycle after mdl takes the last
  // urgent command, before mdl can take the next one.
  reg [4:0] urgent_count_q;
  reg urgent_q;

  wire offer_urgent = urgent_desc(offer_desc_q);
  wire urgent_push = accept_unit[MDL] & op_urgent;
  wire urgent_take = taken[MDL] & offer_urgent;
  wire [4:0] urgent_left = urgent_count_q - {4'd0, urgent_take};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      urgent_count_q <= 5'd0;
      urgent_q       <= 1'b0;
    end else begin
      urgent_count_q <= urgent_left + {4'd0, urgent_push};
      urgent_q       <= (urgent_left != 5'd0);
    end
  end

  assign csr_mdl_urgent    = urgent_q;
  assign urgent_count      = urgent_count_q;

  assign csr_cmd_desc      = offer_desc_q;
  assign csr_mdl_cmd_valid = offer_q[MDL];
  assign csr_ist_cmd_valid = offer_q[IST];
  assign csr_trg_cmd_valid = offer_q[TRG];

  // ==========================================================================
  // Status collection
  // ==========================================================================
  // csr answers a bad opcode itself. Its word goes ahead of the units, and
  // the credit rule keeps the status FIFO from ever being full here.
  // mdl words go ahead of ist and trg, so a canary status reaches the FIFO a
  // fixed number of cycles after its last comparison. mdl writes at most one
  // word per command, so ist and trg are never starved.
  reg own_valid_q;
  reg [31:0] own_word_q;
  reg [1:0] sts_first_q;

  wire [UNITS-1:0] sts_valid = {trg_csr_sts_valid, ist_csr_sts_valid, mdl_csr_sts_valid};
  wire [UNITS-1:0] sts_pick = sts_valid[MDL] ? 3'b001 : rr_pick(sts_valid, sts_first_q);
  wire [UNITS-1:0] sts_grant = sts_pick & {UNITS{!own_valid_q & !status_full}};
  wire own_push = own_valid_q & !status_full;

  wire [31:0] sts_word = own_valid_q ? own_word_q :
                         ({32{sts_grant[MDL]}} & mdl_csr_sts_word) |
                         ({32{sts_grant[IST]}} & ist_csr_sts_word) |
                         ({32{sts_grant[TRG]}} & trg_csr_sts_word);

  wire [1:0] sts_first_next = rr_next(sts_grant);

  assign status_push = own_push | (|sts_grant);
  assign status_word = sts_word;

  wire pop = status_pop & !status_empty;

  ofg_csr_fifo #(
      .WIDTH (32),
      .ADDR_W(4)
  ) u_status (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (status_push),
      .push_data(sts_word),
      .pop      (pop),
      .head     (status_head),
      .empty    (status_empty),
      .full     (status_full),
      .count    (status_count)
  );

  always @(posedge clk) begin
    if (accept & op_bad) begin
      own_word_q <= {1'b1, 3'd0, op[3:0], tag, OFG_ST_BAD_OPCODE, op};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_valid_q <= 1'b0;
      sts_first_q <= 2'd0;
      used_q      <= 5'd0;
      halt_q      <= 1'b0;
    end else begin
      if (accept & op_bad) begin
        own_valid_q <= 1'b1;
      end else if (own_push) begin
        own_valid_q <= 1'b0;
      end
      if (|sts_grant) begin
        sts_first_q <= sts_first_next;
      end
      used_q <= used_q + {4'd0, accept} - {4'd0, pop};
      if (doorbell & op_halt) begin
        halt_q <= 1'b1;
      end else if (doorbell & op_resume) begin
        halt_q <= 1'b0;
      end
    end
  end

  assign csr_mdl_sts_ready = sts_grant[MDL];
  assign csr_ist_sts_ready = sts_grant[IST];
  assign csr_trg_sts_ready = sts_grant[TRG];

  assign credit_used       = used_q;
  assign own_pending       = own_valid_q;
  assign halt              = halt_q;

endmodule
