// ============================================================================
// ofg_ist_move.v
// Key map resident move for a full bucket pair
// ============================================================================

module ofg_ist_move (
    clk,
    rst_n,
    start,
    start_word0,
    start_word1,
    port_free,
    probe_read,
    probe_addr0,
    probe_addr1,
    probe_word0,
    probe_word1,
    write_en,
    write_way,
    write_addr,
    write_word,
    second_request,
    second_wait,
    second_done,
    move_way,
    move_entry,
    refused
);

  `include "ofg_params.vh"

  input wire clk;
  input wire rst_n;

  // compare stage of the edit that found both buckets full
  input wire start;
  input wire [OFG_MAP_ENTRIES*(1+OFG_KEY_W+OFG_SLOT_W)-1:0] start_word0;
  input wire [OFG_MAP_ENTRIES*(1+OFG_KEY_W+OFG_SLOT_W)-1:0] start_word1;

  // probe reads
  input wire port_free;
  output wire probe_read;
  output wire [OFG_MAP_BUCKET_W-1:0] probe_addr0;
  output wire [OFG_MAP_BUCKET_W-1:0] probe_addr1;
  input wire [OFG_MAP_ENTRIES*(1+OFG_KEY_W+OFG_SLOT_W)-1:0] probe_word0;
  input wire [OFG_MAP_ENTRIES*(1+OFG_KEY_W+OFG_SLOT_W)-1:0] probe_word1;

  // first write
  output wire write_en;
  output wire write_way;
  output wire [OFG_MAP_BUCKET_W-1:0] write_addr;
  output reg [OFG_MAP_ENTRIES*(1+OFG_KEY_W+OFG_SLOT_W)-1:0] write_word;

  // second write, made by the edit's second pass
  output wire second_request;
  output wire second_wait;
  input wire second_done;
  output wire move_way;
  output wire [1:0] move_entry;

  output wire refused;

  localparam integer ENTRY_W = 1 + OFG_KEY_W + OFG_SLOT_W;
  localparam integer BUCKET_W = OFG_MAP_ENTRIES * ENTRY_W;
  localparam integer VALID_B = OFG_KEY_W + OFG_SLOT_W;
  localparam integer RESIDENTS = 2 * OFG_MAP_ENTRIES;
  localparam integer PROBE_W = 2;
  localparam integer PICK_W = 3;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_PROBE = 3'd1;
  localparam [2:0] ST_PICK = 3'd2;
  localparam [2:0] ST_WRITE = 3'd3;
  localparam [2:0] ST_SECOND = 3'd4;

  // ==========================================================================
  // Hashes
  // ==========================================================================
  `include "ofg_map_hash.vh"

  // lowest free entry of a bucket word, and whether there is one
  function [2:0] free_entry;
    input [BUCKET_W-1:0] word;
    integer f;
    begin
      free_entry = 3'b000;
      for (f = OFG_MAP_ENTRIES - 1; f >= 0; f = f - 1) begin
        if (!word[f*ENTRY_W+VALID_B]) begin
          free_entry = {1'b1, f[1:0]};
        end
      end
    end
  endfunction

  // ==========================================================================
  // Residents and their other buckets
  // ==========================================================================
  // Resident r is entry r of the way-0 bucket for r < 4 and entry r - 4 of
  // the way-1 bucket otherwise. Probe p reads the other bucket of resident p
  // from way 1 and that of resident p + 4 from way 0 in the same cycle.
  reg     [                 2:0] state_q;
  reg     [         ENTRY_W-1:0] resident_q                [0:RESIDENTS-1];
  reg     [OFG_MAP_BUCKET_W-1:0] other_q                   [0:RESIDENTS-1];
  integer                        r;

  wire                           idle = state_q == ST_IDLE;

  always @(posedge clk) begin
    if (start && idle) begin
      for (r = 0; r < OFG_MAP_ENTRIES; r = r + 1) begin
        resident_q[r] <= start_word0[r*ENTRY_W+:ENTRY_W];
        resident_q[OFG_MAP_ENTRIES+r] <= start_word1[r*ENTRY_W+:ENTRY_W];
        other_q[r] <= hash1(start_word0[r*ENTRY_W+OFG_SLOT_W+:OFG_KEY_W]);
        other_q[OFG_MAP_ENTRIES+r] <= hash0(start_word1[r*ENTRY_W+OFG_SLOT_W+:OFG_KEY_W]);
      end
    end
  end

  // ==========================================================================
  // Probe reads
  // ==========================================================================
  reg  [  PROBE_W:0] issued_q;
  reg                probe_back_q;
  reg  [PROBE_W-1:0] probe_index_q;

  wire [PROBE_W-1:0] probe_next = issued_q[PROBE_W-1:0];

  assign probe_read  = (state_q == ST_PROBE) && !issued_q[PROBE_W] && port_free;
  assign probe_addr1 = other_q[{1'b0, probe_next}];
  assign probe_addr0 = other_q[{1'b1, probe_next}];

  // probe results, registered as they return
  reg [RESIDENTS-1:0] room_q;
  reg [1:0] room_entry_q[0:RESIDENTS-1];
  reg [BUCKET_W-1:0] first_word0_q;
  reg [BUCKET_W-1:0] first_word1_q;

  wire [2:0] back_free1 = free_entry(probe_word1);
  wire [2:0] back_free0 = free_entry(probe_word0);
  wire [OFG_MAP_ENTRIES-1:0] room0 = room_q[OFG_MAP_ENTRIES-1:0];
  wire [OFG_MAP_ENTRIES-1:0] room1 = room_q[RESIDENTS-1:OFG_MAP_ENTRIES];

  // The probes return in resident order within each way, so the first
  // bucket with room in each way is kept whole for the first write, which
  // has no write mask.
  always @(posedge clk) begin
    if (probe_back_q) begin
      room_entry_q[{1'b0, probe_index_q}] <= back_free1[1:0];
      room_entry_q[{1'b1, probe_index_q}] <= back_free0[1:0];
      if (back_free1[2] && (room0 == {OFG_MAP_ENTRIES{1'b0}})) begin
        first_word1_q <= probe_word1;
      end
      if (back_free0[2] && (room1 == {OFG_MAP_ENTRIES{1'b0}})) begin
        first_word0_q <= probe_word0;
      end
    end
  end

  // ==========================================================================
  // Pick
  // ==========================================================================
  reg [PICK_W-1:0] pick;
  integer k;

  always @(*) begin
    pick = {PICK_W{1'b0}};
    for (k = RESIDENTS - 1; k >= 0; k = k - 1) begin
      if (room_q[k]) begin
        pick = k[PICK_W-1:0];
      end
    end
  end

  wire                        movable = room_q != {RESIDENTS{1'b0}};

  reg  [          PICK_W-1:0] pick_q;
  reg  [                 1:0] target_entry_q;
  reg  [OFG_MAP_BUCKET_W-1:0] target_q;

  always @(posedge clk) begin
    if (state_q == ST_PICK) begin
      pick_q         <= pick;
      target_entry_q <= room_entry_q[pick];
      target_q       <= other_q[pick];
    end
  end

  // ==========================================================================
  // Control
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= ST_IDLE;
      issued_q      <= {(PROBE_W + 1) {1'b0}};
      probe_back_q  <= 1'b0;
      probe_index_q <= {PROBE_W{1'b0}};
      room_q        <= {RESIDENTS{1'b0}};
    end else begin
      probe_back_q <= probe_read;
      if (probe_read) begin
        issued_q      <= issued_q + 1'b1;
        probe_index_q <= probe_next;
      end
      if (probe_back_q) begin
        room_q[{1'b0, probe_index_q}] <= back_free1[2];
        room_q[{1'b1, probe_index_q}] <= back_free0[2];
      end

      case (state_q)
        ST_IDLE: begin
          if (start) begin
            state_q  <= ST_PROBE;
            issued_q <= {(PROBE_W + 1) {1'b0}};
            room_q   <= {RESIDENTS{1'b0}};
          end
        end
        ST_PROBE: begin
          if (probe_back_q && (probe_index_q == {PROBE_W{1'b1}})) begin
            state_q <= ST_PICK;
          end
        end
        ST_PICK: begin
          state_q <= movable ? ST_WRITE : ST_IDLE;
        end
        ST_WRITE: begin
          state_q <= ST_SECOND;
        end
        ST_SECOND: begin
          if (second_done) begin
            state_q <= ST_IDLE;
          end
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // ==========================================================================
  // First write: the resident into its other bucket
  // ==========================================================================
  wire [ENTRY_W-1:0] mover = resident_q[pick_q];
  integer n;

  assign write_en   = state_q == ST_WRITE;
  assign write_way  = !pick_q[PICK_W-1];
  assign write_addr = target_q;

  always @(*) begin
    write_word = pick_q[PICK_W-1] ? first_word0_q : first_word1_q;
    for (n = 0; n < OFG_MAP_ENTRIES; n = n + 1) begin
      if (target_entry_q == n[1:0]) begin
        write_word[n*ENTRY_W+:ENTRY_W] = mover;
      end
    end
  end

  // ==========================================================================
  // Second pass
  // ==========================================================================
  // The second pass is requested with the pick, so it reaches the compare
  // stage no earlier than the cycle after the first write.
  assign second_request = (state_q == ST_PICK) && movable;
  assign second_wait    = state_q == ST_SECOND;
  assign move_way       = pick_q[PICK_W-1];
  assign move_entry     = pick_q[1:0];
  assign refused        = (state_q == ST_PICK) && !movable;

endmodule
