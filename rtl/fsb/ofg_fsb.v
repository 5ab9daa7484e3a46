// ============================================================================
// ofg_fsb.v
// Feature scoreboard and row issue unit
// ============================================================================

module ofg_fsb (
    clk,
    rst_n,
    msg_fsb_alloc_valid,
    fsb_msg_alloc_ready,
    fsb_msg_alloc_ctx,
    msg_fsb_alloc_bank,
    msg_fsb_alloc_epoch,
    msg_fsb_alloc_seq,
    msg_fsb_alloc_frame,
    msg_fsb_alloc_stamp,
    msg_fsb_alloc_flags,
    msg_fsb_ann_valid,
    fsb_msg_ann_ready,
    msg_fsb_ann_ctx,
    msg_fsb_ann_mask,
    msg_fsb_ann_feat,
    msg_fsb_land_valid,
    msg_fsb_land_ctx,
    msg_fsb_land_mask,
    msg_fsb_land_value,
    msg_fsb_end_valid,
    msg_fsb_end_ctx,
    msg_fsb_end_count,
    msg_fsb_end_flags,
    msg_fsb_eof_valid,
    fsb_msg_eof_ready,
    msg_fsb_eof_frame,
    msg_fsb_eof_ok,
    ist_fsb_ann_valid,
    fsb_ist_ann_ready,
    ist_fsb_ann_ctx,
    ist_fsb_ann_mask,
    ist_fsb_ann_feat,
    ist_fsb_land_valid,
    ist_fsb_land_ctx,
    ist_fsb_land_mask,
    ist_fsb_land_value,
    ist_fsb_done_valid,
    ist_fsb_done_ctx,
    ist_fsb_done_count,
    ist_fsb_done_slot,
    ist_fsb_done_mapped,
    ist_fsb_done_enable,
    ist_fsb_done_rgroup,
    fsb_cmp_row_valid,
    fsb_cmp_row_ctx,
    fsb_cmp_row_bank,
    fsb_cmp_row_addr,
    fsb_cmp_row_value,
    fsb_ctx_alloc_valid,
    fsb_ctx_alloc_ctx,
    fsb_ctx_alloc_bank,
    fsb_ctx_alloc_live,
    cmp_fsb_busy,
    acc_fsb_busy,
    acc_fsb_done,
    fsb_acc_ret_valid,
    fsb_acc_ret_kind,
    fsb_acc_ret_ctx,
    fsb_acc_ret_bank,
    fsb_acc_ret_seq,
    fsb_acc_ret_slot,
    fsb_acc_ret_rgroup,
    fsb_acc_ret_mapped,
    fsb_acc_ret_enable,
    fsb_acc_ret_flags,
    fsb_acc_ret_epoch,
    fsb_acc_ret_stamp,
    fsb_acc_ret_frame,
    fsb_acc_ret_ok,
    fsb_mdl_release_valid,
    fsb_mdl_release_bank,
    mdl_pw_valid,
    mdl_pw_table,
    mdl_pw_bank,
    mdl_pw_addr,
    mdl_pw_data,
    fsb_pw_ready
);

  `include "ofg_params.vh"

  parameter integer LANE_BANKS = 64;
  parameter integer QUEUE_DEPTH = 8;
  parameter integer EOF_DEPTH = 4;

  localparam integer DIR_LANE_W = LANE_BANKS * OFG_DIR_ENTRY_W;
  localparam integer PLAN_W = $clog2(OFG_LAND + 1);
  localparam integer QCOUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam integer IST_COUNT_W = 3;

  input wire clk;
  input wire rst_n;

  // allocation
  input wire msg_fsb_alloc_valid;
  output wire fsb_msg_alloc_ready;
  output wire [OFG_CTX_W-1:0] fsb_msg_alloc_ctx;
  input wire msg_fsb_alloc_bank;
  input wire [OFG_EPOCH_W-1:0] msg_fsb_alloc_epoch;
  input wire [OFG_SEQ_W-1:0] msg_fsb_alloc_seq;
  input wire [OFG_FRAME_W-1:0] msg_fsb_alloc_frame;
  input wire [OFG_STAMP_W-1:0] msg_fsb_alloc_stamp;
  input wire [OFG_FLAGS_W-1:0] msg_fsb_alloc_flags;

  // message landing
  input wire msg_fsb_ann_valid;
  output wire fsb_msg_ann_ready;
  input wire [OFG_CTX_W-1:0] msg_fsb_ann_ctx;
  input wire [OFG_LAND-1:0] msg_fsb_ann_mask;
  input wire [OFG_LAND*OFG_FEAT_ID_W-1:0] msg_fsb_ann_feat;
  input wire msg_fsb_land_valid;
  input wire [OFG_CTX_W-1:0] msg_fsb_land_ctx;
  input wire [OFG_LAND-1:0] msg_fsb_land_mask;
  input wire [OFG_LAND*OFG_FEAT_W-1:0] msg_fsb_land_value;

  // message end and frame end
  input wire msg_fsb_end_valid;
  input wire [OFG_CTX_W-1:0] msg_fsb_end_ctx;
  input wire [OFG_TPL_COUNT_W-1:0] msg_fsb_end_count;
  input wire [OFG_FLAGS_W-1:0] msg_fsb_end_flags;
  input wire msg_fsb_eof_valid;
  output wire fsb_msg_eof_ready;
  input wire [OFG_FRAME_W-1:0] msg_fsb_eof_frame;
  input wire msg_fsb_eof_ok;

  // derived landing
  input wire ist_fsb_ann_valid;
  output wire fsb_ist_ann_ready;
  input wire [OFG_CTX_W-1:0] ist_fsb_ann_ctx;
  input wire [OFG_LAND-1:0] ist_fsb_ann_mask;
  input wire [OFG_LAND*OFG_FEAT_ID_W-1:0] ist_fsb_ann_feat;
  input wire ist_fsb_land_valid;
  input wire [OFG_CTX_W-1:0] ist_fsb_land_ctx;
  input wire [OFG_LAND-1:0] ist_fsb_land_mask;
  input wire [OFG_LAND*OFG_FEAT_W-1:0] ist_fsb_land_value;
  input wire ist_fsb_done_valid;
  input wire [OFG_CTX_W-1:0] ist_fsb_done_ctx;
  input wire [IST_COUNT_W-1:0] ist_fsb_done_count;
  input wire [OFG_SLOT_W-1:0] ist_fsb_done_slot;
  input wire ist_fsb_done_mapped;
  input wire ist_fsb_done_enable;
  input wire [OFG_RGRP_W-1:0] ist_fsb_done_rgroup;

  // row issue
  output wire [LANE_BANKS-1:0] fsb_cmp_row_valid;
  output wire [LANE_BANKS*OFG_CTX_W-1:0] fsb_cmp_row_ctx;
  output wire [LANE_BANKS-1:0] fsb_cmp_row_bank;
  output wire [LANE_BANKS*OFG_ROW_W-1:0] fsb_cmp_row_addr;
  output wire [LANE_BANKS*OFG_FEAT_W-1:0] fsb_cmp_row_value;

  // context allocation and drain state
  output wire fsb_ctx_alloc_valid;
  output wire [OFG_CTX_W-1:0] fsb_ctx_alloc_ctx;
  output wire fsb_ctx_alloc_bank;
  output wire fsb_ctx_alloc_live;
  input wire [OFG_CTX-1:0] cmp_fsb_busy;
  input wire [OFG_CTX-1:0] acc_fsb_busy;
  input wire [OFG_CTX-1:0] acc_fsb_done;

  // retire stream
  output wire fsb_acc_ret_valid;
  output wire fsb_acc_ret_kind;
  output wire [OFG_CTX_W-1:0] fsb_acc_ret_ctx;
  output wire fsb_acc_ret_bank;
  output wire [OFG_SEQ_W-1:0] fsb_acc_ret_seq;
  output wire [OFG_SLOT_W-1:0] fsb_acc_ret_slot;
  output wire [OFG_RGRP_W-1:0] fsb_acc_ret_rgroup;
  output wire fsb_acc_ret_mapped;
  output wire fsb_acc_ret_enable;
  output wire [OFG_FLAGS_W-1:0] fsb_acc_ret_flags;
  output wire [OFG_EPOCH_W-1:0] fsb_acc_ret_epoch;
  output wire [OFG_STAMP_W-1:0] fsb_acc_ret_stamp;
  output wire [OFG_FRAME_W-1:0] fsb_acc_ret_frame;
  output wire fsb_acc_ret_ok;
  output wire fsb_mdl_release_valid;
  output wire fsb_mdl_release_bank;

  // profile writes
  input wire mdl_pw_valid;
  input wire [OFG_PW_TABLE_W-1:0] mdl_pw_table;
  input wire mdl_pw_bank;
  input wire [OFG_PW_ADDR_W-1:0] mdl_pw_addr;
  input wire [OFG_PW_DATA_W-1:0] mdl_pw_data;
  output wire fsb_pw_ready;

  // ==========================================================================
  // Context table
  // ==========================================================================
  wire [OFG_CTX_W-1:0] oldest_ctx;
  wire [  OFG_CTX-1:0] ctx_bank;
  wire [  OFG_CTX-1:0] queue_busy;
  reg                  land_valid_s2;
  reg  [OFG_CTX_W-1:0] land_ctx_s2;
  wire                 land_seen;
  wire [OFG_CTX_W-1:0] land_ctx;
  wire [          2:0] land_count;

  ofg_fsb_ctx #(
      .EOF_DEPTH(EOF_DEPTH)
  ) u_ctx (
      .clk                  (clk),
      .rst_n                (rst_n),
      .msg_fsb_alloc_valid  (msg_fsb_alloc_valid),
      .fsb_msg_alloc_ready  (fsb_msg_alloc_ready),
      .fsb_msg_alloc_ctx    (fsb_msg_alloc_ctx),
      .msg_fsb_alloc_bank   (msg_fsb_alloc_bank),
      .msg_fsb_alloc_epoch  (msg_fsb_alloc_epoch),
      .msg_fsb_alloc_seq    (msg_fsb_alloc_seq),
      .msg_fsb_alloc_frame  (msg_fsb_alloc_frame),
      .msg_fsb_alloc_stamp  (msg_fsb_alloc_stamp),
      .msg_fsb_alloc_flags  (msg_fsb_alloc_flags),
      .msg_fsb_end_valid    (msg_fsb_end_valid),
      .msg_fsb_end_ctx      (msg_fsb_end_ctx),
      .msg_fsb_end_count    (msg_fsb_end_count),
      .msg_fsb_end_flags    (msg_fsb_end_flags),
      .msg_fsb_eof_valid    (msg_fsb_eof_valid),
      .fsb_msg_eof_ready    (fsb_msg_eof_ready),
      .msg_fsb_eof_frame    (msg_fsb_eof_frame),
      .msg_fsb_eof_ok       (msg_fsb_eof_ok),
      .ist_fsb_done_valid   (ist_fsb_done_valid),
      .ist_fsb_done_ctx     (ist_fsb_done_ctx),
      .ist_fsb_done_count   (ist_fsb_done_count),
      .ist_fsb_done_slot    (ist_fsb_done_slot),
      .ist_fsb_done_mapped  (ist_fsb_done_mapped),
      .ist_fsb_done_enable  (ist_fsb_done_enable),
      .ist_fsb_done_rgroup  (ist_fsb_done_rgroup),
      .land_valid           (land_seen),
      .land_ctx             (land_ctx),
      .land_count           (land_count),
      .queue_busy           (queue_busy),
      .cmp_fsb_busy         (cmp_fsb_busy),
      .acc_fsb_busy         (acc_fsb_busy),
      .acc_fsb_done         (acc_fsb_done),
      .oldest_ctx           (oldest_ctx),
      .ctx_bank             (ctx_bank),
      .fsb_ctx_alloc_valid  (fsb_ctx_alloc_valid),
      .fsb_ctx_alloc_ctx    (fsb_ctx_alloc_ctx),
      .fsb_ctx_alloc_bank   (fsb_ctx_alloc_bank),
      .fsb_ctx_alloc_live   (fsb_ctx_alloc_live),
      .fsb_acc_ret_valid    (fsb_acc_ret_valid),
      .fsb_acc_ret_kind     (fsb_acc_ret_kind),
      .fsb_acc_ret_ctx      (fsb_acc_ret_ctx),
      .fsb_acc_ret_bank     (fsb_acc_ret_bank),
      .fsb_acc_ret_seq      (fsb_acc_ret_seq),
      .fsb_acc_ret_slot     (fsb_acc_ret_slot),
      .fsb_acc_ret_rgroup   (fsb_acc_ret_rgroup),
      .fsb_acc_ret_mapped   (fsb_acc_ret_mapped),
      .fsb_acc_ret_enable   (fsb_acc_ret_enable),
      .fsb_acc_ret_flags    (fsb_acc_ret_flags),
      .fsb_acc_ret_epoch    (fsb_acc_ret_epoch),
      .fsb_acc_ret_stamp    (fsb_acc_ret_stamp),
      .fsb_acc_ret_frame    (fsb_acc_ret_frame),
      .fsb_acc_ret_ok       (fsb_acc_ret_ok),
      .fsb_mdl_release_valid(fsb_mdl_release_valid),
      .fsb_mdl_release_bank (fsb_mdl_release_bank)
  );

  // ==========================================================================
  // Announce arbitration
  // ==========================================================================
  reg                   run_q;
  wire [LANE_BANKS-1:0] queue_room;

  // Age counts from the oldest live context, so the older message wins even
  // across the context number wrap. On a tie both beats belong to one
  // message and msg goes first.
  wire [ OFG_CTX_W-1:0] msg_age = msg_fsb_ann_ctx - oldest_ctx;
  wire [ OFG_CTX_W-1:0] ist_age = ist_fsb_ann_ctx - oldest_ctx;
  wire                  ist_older = (ist_age < msg_age);
  wire                  ann_open = run_q & (&queue_room);

  assign fsb_msg_ann_ready = ann_open & ~(ist_fsb_ann_valid & ist_older);
  assign fsb_ist_ann_ready = ann_open & ~(msg_fsb_ann_valid & ~ist_older);

  wire msg_take = msg_fsb_ann_valid & fsb_msg_ann_ready;
  wire ist_take = ist_fsb_ann_valid & fsb_ist_ann_ready;
  wire ann_take = msg_take | ist_take;

  wire [OFG_CTX_W-1:0] ann_ctx = ist_take ? ist_fsb_ann_ctx : msg_fsb_ann_ctx;
  wire [OFG_LAND-1:0] ann_mask = ist_take ? ist_fsb_ann_mask : msg_fsb_ann_mask;
  wire [OFG_LAND*OFG_FEAT_ID_W-1:0] ann_feat = ist_take ? ist_fsb_ann_feat : msg_fsb_ann_feat;

  assign fsb_pw_ready = run_q;

  // ==========================================================================
  // Directory lookup
  // ==========================================================================
  wire [OFG_LAND*DIR_LANE_W-1:0] dir_data_s1;

  ofg_fsb_dir #(
      .LANE_BANKS(LANE_BANKS)
  ) u_dir (
      .clk         (clk),
      .rd_en       (ann_mask & {OFG_LAND{ann_take}}),
      .rd_bank     (ctx_bank[ann_ctx]),
      .rd_feat     (ann_feat),
      .rd_data     (dir_data_s1),
      .mdl_pw_valid(mdl_pw_valid),
      .mdl_pw_table(mdl_pw_table),
      .mdl_pw_bank (mdl_pw_bank),
      .mdl_pw_addr (mdl_pw_addr),
      .mdl_pw_data (mdl_pw_data),
      .pw_take     (fsb_pw_ready)
  );

  // ==========================================================================
  // Announce stage
  // ==========================================================================
  reg                 ann_valid_s1;
  reg                 ann_ist_s1;
  reg [OFG_CTX_W-1:0] ann_ctx_s1;
  reg [ OFG_LAND-1:0] ann_mask_s1;
  reg                 ann_bank_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q        <= 1'b0;
      ann_valid_s1 <= 1'b0;
      ann_ist_s1   <= 1'b0;
      ann_ctx_s1   <= {OFG_CTX_W{1'b0}};
      ann_mask_s1  <= {OFG_LAND{1'b0}};
      ann_bank_s1  <= 1'b0;
    end else begin
      run_q        <= 1'b1;
      ann_valid_s1 <= ann_take;
      ann_ist_s1   <= ist_take;
      ann_ctx_s1   <= ann_ctx;
      ann_mask_s1  <= ann_mask & {OFG_LAND{ann_take}};
      ann_bank_s1  <= ctx_bank[ann_ctx];
    end
  end

  // ==========================================================================
  // Push plan per lane bank
  // ==========================================================================
  reg [OFG_LAND-1:0] hit_s1[0:LANE_BANKS-1];
  reg [PLAN_W-1:0] plan_s1[0:LANE_BANKS-1];
  integer b;
  integer l;

  always @(*) begin
    for (b = 0; b < LANE_BANKS; b = b + 1) begin
      plan_s1[b] = {PLAN_W{1'b0}};
      for (l = 0; l < OFG_LAND; l = l + 1) begin
        hit_s1[b][l] = ann_mask_s1[l] &
            (dir_data_s1[l*DIR_LANE_W+b*OFG_DIR_ENTRY_W+OFG_ROW_W+:OFG_ROW_COUNT_W] != 0);
        plan_s1[b] = plan_s1[b] + {{(PLAN_W - 1) {1'b0}}, hit_s1[b][l]};
      end
    end
  end

  // ==========================================================================
  // Landing stage
  // ==========================================================================
  reg                           land_ist_s2;
  reg                           land_bank_s2;
  reg [           OFG_LAND-1:0] hit_s2       [0:LANE_BANKS-1];
  reg [OFG_LAND*DIR_LANE_W-1:0] dir_data_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_valid_s2 <= 1'b0;
      land_ist_s2   <= 1'b0;
      land_ctx_s2   <= {OFG_CTX_W{1'b0}};
      land_bank_s2  <= 1'b0;
      for (b = 0; b < LANE_BANKS; b = b + 1) begin
        hit_s2[b] <= {OFG_LAND{1'b0}};
      end
    end else begin
      land_valid_s2 <= ann_valid_s1;
      land_ist_s2   <= ann_ist_s1;
      land_ctx_s2   <= ann_ctx_s1;
      land_bank_s2  <= ann_bank_s1;
      for (b = 0; b < LANE_BANKS; b = b + 1) begin
        hit_s2[b] <= hit_s1[b];
      end
    end
  end

  always @(posedge clk) begin
    dir_data_s2 <= dir_data_s1;
  end

  // The scoreboard counts what the source lands; the checker holds it to
  // the announce.
  wire                src_land_valid = land_ist_s2 ? ist_fsb_land_valid : msg_fsb_land_valid;
  wire [OFG_LAND-1:0] src_land_mask = land_ist_s2 ? ist_fsb_land_mask : msg_fsb_land_mask;

  assign land_ctx = land_ist_s2 ? ist_fsb_land_ctx : msg_fsb_land_ctx;
  assign land_seen = land_valid_s2 & src_land_valid;
  assign land_count = {2'b00, src_land_mask[0]} + {2'b00, src_land_mask[1]} +
                      {2'b00, src_land_mask[2]} + {2'b00, src_land_mask[3]};

  // The value is taken from the source in the landing cycle, so the first
  // row of an empty queue reaches cmp with no register in between.
  wire [OFG_LAND*OFG_FEAT_W-1:0] land_value = land_ist_s2 ? ist_fsb_land_value : msg_fsb_land_value;

  // ==========================================================================
  // Lane-bank queues
  // ==========================================================================
  wire [OFG_CTX-1:0] busy_bank[0:LANE_BANKS-1];
  /* verilator lint_off UNUSEDSIGNAL */
  // occupancy is read by the bound checker only
  wire [QCOUNT_W-1:0] queue_occupancy[0:LANE_BANKS-1];
  /* verilator lint_on UNUSEDSIGNAL */

  genvar lb;
  genvar lane;
  generate
    for (lb = 0; lb < LANE_BANKS; lb = lb + 1) begin : g_bank
      wire [OFG_LAND*OFG_ROW_W-1:0] first;
      wire [OFG_LAND*OFG_ROW_COUNT_W-1:0] rows;

      for (lane = 0; lane < OFG_LAND; lane = lane + 1) begin : g_lane
        localparam integer BASE = lane * DIR_LANE_W + lb * OFG_DIR_ENTRY_W;
        assign first[lane*OFG_ROW_W+:OFG_ROW_W] = dir_data_s2[BASE+:OFG_ROW_W];
        assign rows[lane*OFG_ROW_COUNT_W+:OFG_ROW_COUNT_W] =
            dir_data_s2[BASE+OFG_ROW_W+:OFG_ROW_COUNT_W];
      end

      ofg_fsb_queue #(
          .DEPTH(QUEUE_DEPTH)
      ) u_queue (
          .clk       (clk),
          .rst_n     (rst_n),
          .plan_count(plan_s1[lb]),
          .room      (queue_room[lb]),
          .push_valid(hit_s2[lb]),
          .push_ctx  (land_ctx_s2),
          .push_bank (land_bank_s2),
          .push_value(land_value),
          .push_first(first),
          .push_rows (rows),
          .row_valid (fsb_cmp_row_valid[lb]),
          .row_ctx   (fsb_cmp_row_ctx[lb*OFG_CTX_W+:OFG_CTX_W]),
          .row_bank  (fsb_cmp_row_bank[lb]),
          .row_addr  (fsb_cmp_row_addr[lb*OFG_ROW_W+:OFG_ROW_W]),
          .row_value (fsb_cmp_row_value[lb*OFG_FEAT_W+:OFG_FEAT_W]),
          .ctx_busy  (busy_bank[lb]),
          .occupancy (queue_occupancy[lb])
      );
    end
  endgenerate

  // ==========================================================================
  // Drain state per context
  // ==========================================================================
  reg [OFG_CTX-1:0] busy_any;

  always @(*) begin
    busy_any = {OFG_CTX{1'b0}};
    for (b = 0; b < LANE_BANKS; b = b + 1) begin
      busy_any = busy_any | busy_bank[b];
    end
  end

  assign queue_busy = busy_any;

endmodule
