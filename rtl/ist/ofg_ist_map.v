// ============================================================================
// ofg_ist_map.v
// Two-way hashed instrument key map
// ============================================================================

module ofg_ist_map (
    clk,
    rst_n,
    rd_valid,
    rd_key,
    s1_effective,
    s1_key,
    s1_edit,
    s1_edit_map,
    s1_edit_slot,
    hazard_valid,
    hazard_slot,
    s2_hold,
    hit,
    hit_slot,
    hit_hazard,
    edit_ok,
    edit_way,
    edit_state,
    edit_move,
    port_free,
    move_start,
    move_request,
    move_refused,
    walk_valid,
    walk_bucket
);

  `include "ofg_params.vh"

  input wire clk;
  input wire rst_n;

  // map-read stage
  input wire rd_valid;
  input wire [OFG_KEY_W-1:0] rd_key;

  // compare stage
  input wire s1_effective;
  input wire [OFG_KEY_W-1:0] s1_key;
  input wire s1_edit;
  input wire s1_edit_map;
  input wire [OFG_SLOT_W-1:0] s1_edit_slot;
  input wire hazard_valid;
  input wire [OFG_SLOT_W-1:0] hazard_slot;
  input wire s2_hold;
  output wire hit;
  output wire [OFG_SLOT_W-1:0] hit_slot;
  output wire hit_hazard;
  output wire edit_ok;
  output wire edit_way;
  output wire edit_state;
  output wire edit_move;

  // resident move
  input wire port_free;
  output wire move_start;
  output wire move_request;
  output wire move_refused;

  // reset walk
  input wire walk_valid;
  input wire [OFG_MAP_BUCKET_W-1:0] walk_bucket;

  localparam integer ENTRY_W = 1 + OFG_KEY_W + OFG_SLOT_W;
  localparam integer BUCKET_W = OFG_MAP_ENTRIES * ENTRY_W;
  localparam integer VALID_B = OFG_KEY_W + OFG_SLOT_W;
  localparam integer KEY_LSB = OFG_SLOT_W;

  // ==========================================================================
  // Hashes
  // ==========================================================================
  `include "ofg_map_hash.vh"

  wire [OFG_MAP_BUCKET_W-1:0] s1_bucket0 = hash0(s1_key);
  wire [OFG_MAP_BUCKET_W-1:0] s1_bucket1 = hash1(s1_key);

  // ==========================================================================
  // Memories, one bucket per word
  // ==========================================================================
  wire [        BUCKET_W-1:0] ram_data0;
  wire [        BUCKET_W-1:0] ram_data1;
  reg                         wr_en0;
  reg                         wr_en1;
  reg  [OFG_MAP_BUCKET_W-1:0] wr_addr0;
  reg  [OFG_MAP_BUCKET_W-1:0] wr_addr1;
  reg  [        BUCKET_W-1:0] wr_word;

  // a move probes both ways in a cycle in which no lookup or edit reads
  wire                        probe_read;
  wire [OFG_MAP_BUCKET_W-1:0] probe_addr0;
  wire [OFG_MAP_BUCKET_W-1:0] probe_addr1;
  wire [OFG_MAP_BUCKET_W-1:0] rd_addr0 = probe_read ? probe_addr0 : hash0(rd_key);
  wire [OFG_MAP_BUCKET_W-1:0] rd_addr1 = probe_read ? probe_addr1 : hash1(rd_key);
  wire                        rd_en = rd_valid || probe_read;

  ofg_ram_1r1w #(
      .WIDTH (BUCKET_W),
      .DEPTH (OFG_MAP_BUCKETS),
      .ADDR_W(OFG_MAP_BUCKET_W)
  ) u_way0 (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr0),
      .rd_data(ram_data0),
      .wr_en  (wr_en0),
      .wr_addr(wr_addr0),
      .wr_data(wr_word)
  );

  ofg_ram_1r1w #(
      .WIDTH (BUCKET_W),
      .DEPTH (OFG_MAP_BUCKETS),
      .ADDR_W(OFG_MAP_BUCKET_W)
  ) u_way1 (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr1),
      .rd_data(ram_data1),
      .wr_en  (wr_en1),
      .wr_addr(wr_addr1),
      .wr_data(wr_word)
  );

  // ==========================================================================
  // Write forwarding
  // ==========================================================================
  // An edit writes its bucket in the compare stage while the pass behind it
  // reads the same bucket, and the memory returns the old word. The written
  // word is kept while that edit sits in the state-read stage.
  reg fwd_valid_q;
  reg fwd_way_q;
  reg [OFG_MAP_BUCKET_W-1:0] fwd_bucket_q;
  reg [BUCKET_W-1:0] fwd_word_q;

  wire fwd0 = fwd_valid_q && !fwd_way_q && (fwd_bucket_q == s1_bucket0);
  wire fwd1 = fwd_valid_q && fwd_way_q && (fwd_bucket_q == s1_bucket1);

  wire [BUCKET_W-1:0] word0 = fwd0 ? fwd_word_q : ram_data0;
  wire [BUCKET_W-1:0] word1 = fwd1 ? fwd_word_q : ram_data1;

  // ==========================================================================
  // Eight-entry compare
  // ==========================================================================
  wire [2*OFG_MAP_ENTRIES*ENTRY_W-1:0] entries = {word1, word0};

  reg [2*OFG_MAP_ENTRIES-1:0] match;
  reg [2*OFG_MAP_ENTRIES-1:0] free;
  reg [OFG_SLOT_W-1:0] slot_or;
  reg hazard_or;
  integer e;

  always @(*) begin
    slot_or   = {OFG_SLOT_W{1'b0}};
    hazard_or = 1'b0;
    for (e = 0; e < 2 * OFG_MAP_ENTRIES; e = e + 1) begin
      match[e] = entries[e*ENTRY_W+VALID_B] && (entries[e*ENTRY_W+KEY_LSB+:OFG_KEY_W] == s1_key);
      free[e]  = !entries[e*ENTRY_W+VALID_B];
      if (match[e]) begin
        slot_or = slot_or | entries[e*ENTRY_W+:OFG_SLOT_W];
      end
      if (match[e] && (entries[e*ENTRY_W+:OFG_SLOT_W] == hazard_slot)) begin
        hazard_or = 1'b1;
      end
    end
  end

  assign hit        = |match;
  assign hit_slot   = slot_or;
  assign hit_hazard = hazard_valid && hazard_or;

  // ==========================================================================
  // Edit decision
  // ==========================================================================
  reg [2:0] used0;
  reg [2:0] used1;
  reg [1:0] free0;
  reg [1:0] free1;
  integer i;

  always @(*) begin
    used0 = 3'd0;
    used1 = 3'd0;
    free0 = 2'd0;
    free1 = 2'd0;
    for (i = OFG_MAP_ENTRIES - 1; i >= 0; i = i - 1) begin
      used0 = used0 + {2'b0, !free[i]};
      used1 = used1 + {2'b0, !free[OFG_MAP_ENTRIES+i]};
      if (free[i]) begin
        free0 = i[1:0];
      end
      if (free[OFG_MAP_ENTRIES+i]) begin
        free1 = i[1:0];
      end
    end
  end

  wire       present = |match;
  wire       hit_way = |match[2*OFG_MAP_ENTRIES-1:OFG_MAP_ENTRIES];
  wire       both_full = (used0 == 3'd4) && (used1 == 3'd4);
  wire       ins_way = used1 < used0;
  wire [1:0] ins_entry = ins_way ? free1 : free0;

  // the second pass of a move puts the key over the moved resident
  wire       move_second;
  wire       move_way;
  wire [1:0] move_entry;
  wire       second = s1_edit && move_second;
  wire [1:0] place_entry = second ? move_entry : ins_entry;

  assign edit_ok    = second || present || (s1_edit_map && !both_full);
  assign edit_way   = second ? move_way : present ? hit_way : ins_way;
  assign edit_state = s1_edit_map && edit_ok;
  assign edit_move  = second;
  assign move_start = s1_effective && s1_edit && s1_edit_map && !second && !present && both_full;

  // new bucket word
  reg     [BUCKET_W-1:0] edit_word;
  integer                n;

  always @(*) begin
    edit_word = edit_way ? word1 : word0;
    for (n = 0; n < OFG_MAP_ENTRIES; n = n + 1) begin
      if (present) begin
        if (match[(edit_way?OFG_MAP_ENTRIES : 0)+n]) begin
          if (s1_edit_map) begin
            edit_word[n*ENTRY_W+:OFG_SLOT_W] = s1_edit_slot;
          end else begin
            edit_word[n*ENTRY_W+VALID_B] = 1'b0;
          end
        end
      end else if (place_entry == n[1:0]) begin
        edit_word[n*ENTRY_W+:ENTRY_W] = {1'b1, s1_key, s1_edit_slot};
      end
    end
  end

  wire                        edit_write = s1_effective && s1_edit && edit_ok;

  // ==========================================================================
  // Resident move
  // ==========================================================================
  wire                        move_write;
  wire                        move_write_way;
  wire [OFG_MAP_BUCKET_W-1:0] move_write_addr;
  wire [        BUCKET_W-1:0] move_write_word;

  ofg_ist_move u_move (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (move_start),
      .start_word0   (word0),
      .start_word1   (word1),
      .port_free     (port_free),
      .probe_read    (probe_read),
      .probe_addr0   (probe_addr0),
      .probe_addr1   (probe_addr1),
      .probe_word0   (ram_data0),
      .probe_word1   (ram_data1),
      .write_en      (move_write),
      .write_way     (move_write_way),
      .write_addr    (move_write_addr),
      .write_word    (move_write_word),
      .second_request(move_request),
      .second_wait   (move_second),
      .second_done   (s1_effective && second),
      .move_way      (move_way),
      .move_entry    (move_entry),
      .refused       (move_refused)
  );

  // ==========================================================================
  // Write port
  // ==========================================================================
  always @(*) begin
    if (walk_valid) begin
      wr_en0   = 1'b1;
      wr_en1   = 1'b1;
      wr_addr0 = walk_bucket;
      wr_addr1 = walk_bucket;
      wr_word  = {BUCKET_W{1'b0}};
    end else if (move_write) begin
      wr_en0   = !move_write_way;
      wr_en1   = move_write_way;
      wr_addr0 = move_write_addr;
      wr_addr1 = move_write_addr;
      wr_word  = move_write_word;
    end else begin
      wr_en0   = edit_write && !edit_way;
      wr_en1   = edit_write && edit_way;
      wr_addr0 = s1_bucket0;
      wr_addr1 = s1_bucket1;
      wr_word  = edit_word;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_valid_q <= 1'b0;
    end else if (!s2_hold) begin
      fwd_valid_q <= edit_write;
    end
  end

  always @(posedge clk) begin
    if (edit_write && !s2_hold) begin
      fwd_way_q    <= edit_way;
      fwd_bucket_q <= edit_way ? s1_bucket1 : s1_bucket0;
      fwd_word_q   <= edit_word;
    end
  end

endmodule
