// ============================================================================
// ofg_ist_chk.sv
// Instrument state unit assertions
// ============================================================================

module ofg_ist_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        ist_msg_ready,
    input logic        msg_ist_start_valid,
    input logic [ 2:0] msg_ist_start_ctx,
    input logic        msg_ist_key_valid,
    input logic [ 2:0] msg_ist_key_ctx,
    input logic        msg_ist_price_valid,
    input logic [ 2:0] msg_ist_price_ctx,
    input logic        msg_ist_size_valid,
    input logic [ 2:0] msg_ist_size_ctx,
    input logic        msg_ist_end_valid,
    input logic [ 2:0] msg_ist_end_ctx,
    input logic        ist_fsb_ann_valid,
    input logic        fsb_ist_ann_ready,
    input logic [ 2:0] ist_fsb_ann_ctx,
    input logic [ 5:0] ist_fsb_ann_mask,
    input logic [35:0] ist_fsb_ann_feat,
    input logic        ist_fsb_land_valid,
    input logic [ 2:0] ist_fsb_land_ctx,
    input logic [ 5:0] ist_fsb_land_mask,
    input logic        ist_fsb_map_valid,
    input logic [ 2:0] ist_fsb_map_ctx,
    input logic        ist_fsb_done_valid,
    input logic [ 2:0] ist_fsb_done_ctx,
    input logic [ 2:0] ist_fsb_done_count,
    input logic        csr_ist_cmd_valid,
    input logic        ist_csr_cmd_ready,
    input logic        ist_csr_sts_valid,
    input logic        csr_ist_sts_ready,
    input logic        walking_q,
    input logic        s1_valid_q,
    input logic        s1_effective,
    input logic        s1_edit_q,
    input logic        s1_lookup_q,
    input logic        s1_is_key_q,
    input logic        s1_beat_q,
    input logic        s1_update_q,
    input logic [ 2:0] s1_ctx_q,
    input logic        s1_mapped,
    input logic [11:0] s1_slot,
    input logic [31:0] s1_key_q,
    input logic        edit_state,
    input logic [11:0] edit_slot_q,
    input logic        issue_edit,
    input logic        map_read,
    input logic [31:0] map_key,
    input logic        s2_valid_q,
    input logic        s2_wasted_q,
    input logic        s2_go,
    input logic        s2_beat_q,
    input logic        s2_bank_q,
    input logic [35:0] s2_dfeat,
    input logic [ 5:0] q_rd_en,
    input logic [41:0] q_rd_addr,
    input logic        s3_valid_q,
    input logic        s3_reads_q,
    input logic [11:0] s3_slot_q,
    input logic        s4_valid_q,
    input logic        s4_writer_q,
    input logic [11:0] s4_slot_q,
    input logic [ 3:0] req_count_q,
    input logic [ 7:0] present,
    input logic        mdl_pw_valid,
    input logic [ 2:0] mdl_pw_table,
    input logic        mdl_pw_bank,
    input logic [11:0] mdl_pw_addr,
    input logic        pw_quant,
    input logic        ist_pw_ready,
    input logic        edit_pending_q,
    input logic        edit_map,
    input logic        slot_busy,
    input logic        s1_more_q,
    input logic        has_req,
    input logic        key_offer,
    input logic        issue_ok
);

  // ==========================================================================
  // First reset
  // ==========================================================================
  // Assertions wait for the first reset, because the simulator may start
  // with random register contents and with rst_n high until the first
  // edge. A reset held low from time zero has no falling edge, so a clock
  // edge in reset also counts.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(negedge rst_n or posedge clk) if (!rst_n) reset_seen <= 1'b1;

  wire out_of_reset = rst_n && reset_seen;

  // ==========================================================================
  // Message bookkeeping
  // ==========================================================================
  logic [7:0] started_q;
  logic [7:0] mapped_q;
  logic [7:0] landed_q;
  logic [1:0] commands_q;
  logic       running_q;

  // assertions start in the cycle after reset ends
  wire        off = !out_of_reset || !running_q;

  wire        start_take = msg_ist_start_valid && ist_msg_ready;
  wire        sts_take = ist_csr_sts_valid && csr_ist_sts_ready;
  wire        cmd_take = csr_ist_cmd_valid && ist_csr_cmd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q  <= 8'd0;
      mapped_q   <= 8'd0;
      landed_q   <= 8'd0;
      commands_q <= 2'd0;
      running_q  <= 1'b0;
    end else begin
      running_q <= 1'b1;
      if (start_take) begin
        started_q[msg_ist_start_ctx] <= 1'b1;
        mapped_q[msg_ist_start_ctx]  <= 1'b0;
        landed_q[msg_ist_start_ctx]  <= 1'b0;
      end
      if (ist_fsb_map_valid) begin
        mapped_q[ist_fsb_map_ctx] <= 1'b1;
      end
      if (ist_fsb_land_valid) begin
        landed_q[ist_fsb_land_ctx] <= 1'b1;
      end
      if (ist_fsb_done_valid) begin
        started_q[ist_fsb_done_ctx] <= 1'b0;
      end
      commands_q <= commands_q + {1'b0, cmd_take} - {1'b0, sts_take};
    end
  end

  // ==========================================================================
  // Landing protocol
  // ==========================================================================
  wire ann_take = ist_fsb_ann_valid && fsb_ist_ann_ready;

  a_land_after_announce :
  assert property (@(posedge clk) disable iff (off)
      ann_take |-> ##2 (ist_fsb_land_valid && (ist_fsb_land_ctx == $past(
      ist_fsb_ann_ctx, 2
  )) && (ist_fsb_land_mask == $past(
      ist_fsb_ann_mask, 2
  ))));

  a_no_land_without_announce :
  assert property (@(posedge clk) disable iff (off) ist_fsb_land_valid |-> $past(ann_take, 2));

  a_announce_held :
  assert property (@(posedge clk) disable iff (off)
      (ist_fsb_ann_valid && !fsb_ist_ann_ready) |=>
      (ist_fsb_ann_valid && $stable(
      ist_fsb_ann_ctx
  ) && $stable(
      ist_fsb_ann_mask
  ) && $stable(
      ist_fsb_ann_feat
  )));

  a_announce_mask :
  assert property (@(posedge clk) disable iff (off) ist_fsb_ann_valid |-> (ist_fsb_ann_mask != 6'd0));

  a_land_started :
  assert property (@(posedge clk) disable iff (off)
      ist_fsb_land_valid |-> started_q[ist_fsb_land_ctx]);

  a_one_beat :
  assert property (@(posedge clk) disable iff (off)
      ist_fsb_land_valid |-> !landed_q[ist_fsb_land_ctx]);

  // ==========================================================================
  // One done per started message
  // ==========================================================================
  a_start_idle :
  assert property (@(posedge clk) disable iff (off) start_take |-> !started_q[msg_ist_start_ctx]);

  // a pass of the previous message on the context must have left
  a_start_clear :
  assert property (@(posedge clk) disable iff (off) start_take |-> !present[msg_ist_start_ctx]);

  a_done_once :
  assert property (@(posedge clk) disable iff (off)
      ist_fsb_done_valid |-> started_q[ist_fsb_done_ctx]);

  a_map_once :
  assert property (@(posedge clk) disable iff (off)
      ist_fsb_map_valid |-> started_q[ist_fsb_map_ctx] && !mapped_q[ist_fsb_map_ctx]);

  a_done_after_map :
  assert property (@(posedge clk) disable iff (off)
      ist_fsb_done_valid |-> mapped_q[ist_fsb_done_ctx] ||
                             (ist_fsb_map_valid && (ist_fsb_map_ctx == ist_fsb_done_ctx)));

  // the map result leaves in the cycle after the key pass's derive stage
  wire key_result = u_record.result_valid && u_record.keyed_q[u_record.result_ctx];

  a_map_at_lookup :
  assert property (@(posedge clk) disable iff (off)
      key_result |=> ist_fsb_map_valid && (ist_fsb_map_ctx == $past(u_record.result_ctx)));

  a_done_after_land :
  assert property (@(posedge clk) disable iff (off)
      ist_fsb_done_valid |-> !(ist_fsb_land_valid && (ist_fsb_land_ctx == ist_fsb_done_ctx)));

  a_done_count :
  assert property (@(posedge clk) disable iff (off)
      ist_fsb_done_valid |-> ((ist_fsb_done_count != 3'd0) == landed_q[ist_fsb_done_ctx]));

  // fields of a message never share the cycle of its start
  a_fields_after_start :
  assert property (@(posedge clk) disable iff (off)
      start_take |-> !(msg_ist_key_valid && (msg_ist_key_ctx == msg_ist_start_ctx)) &&
                     !(msg_ist_price_valid && (msg_ist_price_ctx == msg_ist_start_ctx)) &&
                     !(msg_ist_size_valid && (msg_ist_size_ctx == msg_ist_start_ctx)));

  // ==========================================================================
  // Commands
  // ==========================================================================
  a_one_status :
  assert property (@(posedge clk) disable iff (off) sts_take |-> commands_q != 2'd0);

  a_one_command :
  assert property (@(posedge clk) disable iff (off) commands_q <= 2'd1);

  a_walk_not_ready :
  assert property (@(posedge clk) disable iff (off)
      walking_q |-> !ist_msg_ready && !ist_csr_cmd_ready);

  // ==========================================================================
  // Resident move
  // ==========================================================================
  // A move runs from the compare stage of the edit that finds both buckets
  // full to the compare stage of its second pass, or to its refusal.
  localparam int ENTRY_W = 45;
  localparam int KEY_LSB = 12;
  localparam int VALID_B = 44;

  logic moving_q;
  logic move_picked_q;
  logic move_written_q;
  logic [1:0] move_tail_q;
  logic [31:0] mover_key_q;
  logic [11:0] mover_slot_q;

  wire map_write = (u_map.wr_en0 || u_map.wr_en1) && !u_map.walk_valid;
  wire first_write = u_map.move_write;
  wire second_write = u_map.edit_write && u_map.second;
  wire [43:0] mover = u_map.u_move.mover[43:0];
  wire  [179:0] first_old = u_map.u_move.write_way ? u_map.u_move.first_word1_q :
      u_map.u_move.first_word0_q;
  wire [179:0] second_old = u_map.move_way ? u_map.word1 : u_map.word0;
  wire [1:0] first_entry = u_map.u_move.target_entry_q;
  wire [1:0] second_entry = u_map.move_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      moving_q       <= 1'b0;
      move_picked_q  <= 1'b0;
      move_written_q <= 1'b0;
      move_tail_q    <= 2'd0;
      mover_key_q    <= '0;
      mover_slot_q   <= '0;
    end else begin
      if (u_map.move_start) begin
        moving_q <= 1'b1;
      end
      if (u_map.move_request) begin
        move_picked_q <= 1'b1;
      end
      if (first_write) begin
        move_written_q <= 1'b1;
        mover_key_q    <= mover[VALID_B-1:KEY_LSB];
        mover_slot_q   <= mover[KEY_LSB-1:0];
      end
      move_tail_q <= {move_tail_q[0], second_write};
      if (second_write || u_map.move_refused) begin
        moving_q       <= 1'b0;
        move_picked_q  <= 1'b0;
        move_written_q <= 1'b0;
      end
    end
  end

  // map edits one at a time
  a_move_no_command :
  assert property (@(posedge clk) disable iff (off) cmd_take |-> !moving_q);

  a_move_no_edit_read :
  assert property (@(posedge clk) disable iff (off) (issue_edit && moving_q) |-> move_picked_q);

  a_move_edit_is_second :
  assert property (@(posedge clk) disable iff (off)
      (s1_effective && s1_edit_q && moving_q) |-> (u_map.second && move_written_q));

  a_move_status_at_end :
  assert property (@(posedge clk) disable iff (off) $rose(ist_csr_sts_valid) |-> !moving_q);

  // the two writes in order, nothing else written between them
  a_move_first_once :
  assert property (@(posedge clk) disable iff (off)
      first_write |-> (move_picked_q && !move_written_q && !second_write));

  a_move_second_after_first :
  assert property (@(posedge clk) disable iff (off) second_write |-> move_written_q);

  a_move_writes_only :
  assert property (@(posedge clk) disable iff (off)
      (moving_q && map_write) |-> (first_write || second_write));

  a_move_first_free :
  assert property (@(posedge clk) disable iff (off) first_write |-> !first_old[first_entry*ENTRY_W+VALID_B]);

  a_move_second_over_mover :
  assert property (@(posedge clk) disable iff (off)
      second_write |-> (second_old[second_entry*ENTRY_W+KEY_LSB+:32] == mover_key_q));

  // the moving key never drops out of the map, also for the lookups that
  // read it while the second write was made
  a_move_key_found :
  assert property (@(posedge clk) disable iff (off)
      (s1_effective && s1_lookup_q && (move_written_q || (move_tail_q != 2'd0)) &&
       (s1_key_q == mover_key_q)) |->
      (u_map.hit && (u_map.hit_slot == mover_slot_q)));

  // ==========================================================================
  // Pipeline hazards and map invariants
  // ==========================================================================
  // The walk shares the slot-state write port with the update stage, so no
  // pass may be in the pipeline while it runs. Checked from the first cycle
  // out of reset.
  a_walk_idle :
  assert property (@(posedge clk) disable iff (!out_of_reset)
      walking_q |-> !(s1_valid_q || s2_valid_q || s3_valid_q || s4_valid_q));

  // A pass reading a slot must never meet a write of that slot one stage
  // ahead, because the forwarding path covers only older writes.
  a_no_forward_gap :
  assert property (@(posedge clk) disable iff (off)
      (s3_valid_q && s3_reads_q && s4_writer_q) |-> (s3_slot_q != s4_slot_q));

  a_wait_once :
  assert property (@(posedge clk) disable iff (off) s2_wasted_q |=> (s2_valid_q && !s2_wasted_q));

  // a moving resident sits in both of its buckets between the two writes
  a_key_unique :
  assert property (@(posedge clk) disable iff (off)
      (s1_effective && (s1_lookup_q || s1_edit_q)) |-> $onehot0(
      u_map.match
  ) || (move_written_q && (s1_key_q == mover_key_q)));

  a_request_bound :
  assert property (@(posedge clk) disable iff (off) req_count_q <= 4'd8);

  a_msg_key_held :
  assert property (@(posedge clk) disable iff (off)
      (msg_ist_key_valid && !ist_msg_ready) |=> msg_ist_key_valid);

  // ==========================================================================
  // Read data
  // ==========================================================================
  // The macros give no read data after a cycle without a read, so a map or
  // quantizer word is used only in the cycle after a read of its own address.
  wire map_use = s1_effective && (s1_edit_q || (s1_is_key_q && s1_lookup_q));
  wire quant_use = s2_go && s2_beat_q;
  logic [41:0] quant_addr;

  always_comb begin
    for (int d = 0; d < 6; d++) begin
      quant_addr[d*7+:7] = {s2_bank_q, s2_dfeat[d*6+:6]};
    end
  end

  a_map_word_read :
  assert property (@(posedge clk) disable iff (off)
      map_use |-> ($past(map_read) && !$past(u_map.probe_read) && ($past(map_key) == s1_key_q)));

  a_quant_word_read :
  assert property (@(posedge clk) disable iff (off)
      quant_use |-> (($past(q_rd_en) == 6'h3f) && ($past(q_rd_addr) == quant_addr)));

  // ==========================================================================
  // Map edits against messages in flight
  // ==========================================================================
  // A message sees its slot wholly before or wholly after an edit, so no
  // beat or update pass of a message may follow an edit that wrote the
  // state of the slot its key pass found.
  logic [7:0] found_q;
  logic [11:0] found_slot_q[8];
  logic [7:0] overtaken_q;

  wire key_found = s1_effective && !s1_edit_q && s1_is_key_q && s1_mapped;
  wire state_edit = s1_effective && s1_edit_q && edit_state;
  wire later_pass = s1_effective && !s1_edit_q && !s1_is_key_q && s1_mapped &&
      (s1_beat_q || s1_update_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_q     <= 8'd0;
      overtaken_q <= 8'd0;
    end else begin
      if (state_edit) begin
        for (int c = 0; c < 8; c++) begin
          if (found_q[c] && (found_slot_q[c] == edit_slot_q)) begin
            overtaken_q[c] <= 1'b1;
          end
        end
      end
      if (key_found) begin
        found_q[s1_ctx_q] <= 1'b1;
      end
      if (start_take) begin
        found_q[msg_ist_start_ctx]     <= 1'b0;
        overtaken_q[msg_ist_start_ctx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (key_found) begin
      found_slot_q[s1_ctx_q] <= s1_slot;
    end
  end

  a_edit_after_message :
  assert property (@(posedge clk) disable iff (off) later_pass |-> !overtaken_q[s1_ctx_q]);

  // an inst_map that could enter the lookup in this cycle but for its hold
  wire map_held = edit_pending_q && edit_map && !has_req && !key_offer && issue_ok;

  c_ist_map_held_slot_busy :
  cover property (@(posedge clk) disable iff (off) map_held && slot_busy);

  c_ist_map_held_key_pass :
  cover property (@(posedge clk) disable iff (off) map_held && !slot_busy && s1_valid_q && s1_more_q);

  // ==========================================================================
  // Profile writes
  // ==========================================================================
  // A beat copied while ready is new unless the bus has held it since an
  // earlier copy. Each new QUANT beat is written once, in the next cycle.
  logic pw_seen_q;
  logic [15:0] pw_seen_key_q;
  logic pw_owed_q;

  wire [15:0] pw_bus_key = {mdl_pw_table, mdl_pw_bank, mdl_pw_addr};
  wire pw_new = mdl_pw_valid && ist_pw_ready && mdl_pw_table == 3'd2 &&
      !(pw_seen_q && pw_bus_key == pw_seen_key_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pw_seen_q     <= 1'b0;
      pw_seen_key_q <= '0;
      pw_owed_q     <= 1'b0;
    end else begin
      if (!mdl_pw_valid) begin
        pw_seen_q <= 1'b0;
      end else if (ist_pw_ready) begin
        pw_seen_q     <= 1'b1;
        pw_seen_key_q <= pw_bus_key;
      end
      pw_owed_q <= pw_new;
    end
  end

  a_pw_write_once :
  assert property (@(posedge clk) disable iff (off) pw_quant == pw_owed_q);

  // ready never falls, whatever the bus carries
  a_pw_ready_steady :
  assert property (@(posedge clk) disable iff (off) $past(ist_pw_ready) |-> ist_pw_ready);

endmodule

bind ofg_ist ofg_ist_chk u_chk (.*);
