// ============================================================================
// ofg_mdl_reader.v
// AXI4 burst read engine for profile images
// ============================================================================

module ofg_mdl_reader #(
    parameter integer MAX_BURST    = 16,
    parameter integer MAX_INFLIGHT = 16
) (
    input wire clk,
    input wire rst_n,

    // request
    input  wire        start,
    input  wire [63:0] start_addr,
    input  wire [15:0] start_beats,
    input  wire        discard,
    output wire        busy,
    output wire        draining,
    output reg  [ 1:0] error_resp,
    output wire [ 1:0] error_now,

    // beats out
    output wire         beat_valid,
    input  wire         beat_ready,
    output wire [127:0] beat_data,

    // AXI4 read
    output wire [  3:0] m_axi_arid,
    output wire [ 63:0] m_axi_araddr,
    output wire [  7:0] m_axi_arlen,
    output wire [  2:0] m_axi_arsize,
    output wire [  1:0] m_axi_arburst,
    output wire         m_axi_arlock,
    output wire [  3:0] m_axi_arcache,
    output wire [  2:0] m_axi_arprot,
    output wire         m_axi_arvalid,
    input  wire         m_axi_arready,
    input  wire [  3:0] m_axi_rid,
    input  wire [127:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready
);

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [2:0] SIZE_16B = 3'd4;
  localparam [1:0] BURST_INCR = 2'b01;

  // ==========================================================================
  // Address issue
  // ==========================================================================
  reg [63:0] issue_addr_q;
  reg [15:0] issue_left_q;
  reg        ar_valid_q;
  reg [ 7:0] ar_len_q;
  reg [63:0] ar_addr_q;
  reg [ 4:0] inflight_q;
  reg [15:0] beats_left_q;
  reg        stop_issue_q;
  reg        discard_q;

  localparam [8:0] BURST_BEATS = MAX_BURST[8:0];
  localparam [4:0] INFLIGHT_MAX = MAX_INFLIGHT[4:0];

  wire [8:0] to_boundary = 9'd256 - {1'b0, issue_addr_q[11:4]};
  wire [8:0] burst_cap = (to_boundary < BURST_BEATS) ? to_boundary : BURST_BEATS;
  wire [8:0] burst_beats = (issue_left_q < {7'd0, burst_cap}) ? issue_left_q[8:0] : burst_cap;
  wire ar_fire = ar_valid_q && m_axi_arready;
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire burst_done = r_fire && m_axi_rlast;
  wire        can_issue   = !ar_valid_q && (issue_left_q != 16'd0) && !stop_issue_q &&
                            !discard && (inflight_q < INFLIGHT_MAX);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_addr_q <= 64'd0;
      issue_left_q <= 16'd0;
      ar_valid_q   <= 1'b0;
      ar_len_q     <= 8'd0;
      ar_addr_q    <= 64'd0;
      inflight_q   <= 5'd0;
    end else begin
      if (start) begin
        issue_addr_q <= start_addr;
        issue_left_q <= start_beats;
      end else if (can_issue) begin
        ar_valid_q   <= 1'b1;
        ar_addr_q    <= issue_addr_q;
        ar_len_q     <= burst_beats[7:0] - 8'd1;
        issue_addr_q <= issue_addr_q + {51'd0, burst_beats, 4'd0};
        issue_left_q <= issue_left_q - {7'd0, burst_beats};
      end else if (ar_fire) begin
        ar_valid_q <= 1'b0;
      end

      case ({
        ar_fire, burst_done
      })
        2'b10:   inflight_q <= inflight_q + 5'd1;
        2'b01:   inflight_q <= inflight_q - 5'd1;
        default: inflight_q <= inflight_q;
      endcase
    end
  end

  assign m_axi_arid    = 4'd0;
  assign m_axi_araddr  = ar_addr_q;
  assign m_axi_arlen   = ar_len_q;
  assign m_axi_arsize  = SIZE_16B;
  assign m_axi_arburst = BURST_INCR;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot  = 3'b000;
  assign m_axi_arvalid = ar_valid_q;

  // ==========================================================================
  // Data return
  // ==========================================================================
  // Every burst uses ID 0, so beats return in request order. After an error
  // response no new burst is issued, the bursts in flight are drained and
  // their beats are dropped. A discard does the same at once and also empties
  // the skid buffer.
  reg  [127:0] skid_data_q                                                [0:1];
  reg  [  1:0] skid_count_q;
  reg          skid_rd_q;
  reg          skid_wr_q;
  wire         keep = (error_resp == RESP_OKAY) && !discard && !discard_q;
  wire         pop = beat_valid && beat_ready;
  wire         push = r_fire && (m_axi_rresp == RESP_OKAY) && keep;

  assign m_axi_rready = rst_n && (skid_count_q != 2'd2);

  always @(posedge clk) begin
    if (push) begin
      skid_data_q[skid_wr_q] <= m_axi_rdata;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_count_q <= 2'd0;
      skid_rd_q    <= 1'b0;
      skid_wr_q    <= 1'b0;
      error_resp   <= RESP_OKAY;
      beats_left_q <= 16'd0;
      stop_issue_q <= 1'b0;
      discard_q    <= 1'b0;
    end else begin
      if (discard) begin
        skid_wr_q    <= 1'b0;
        skid_rd_q    <= 1'b0;
        skid_count_q <= 2'd0;
      end else begin
        if (push) begin
          skid_wr_q <= ~skid_wr_q;
        end
        if (pop) begin
          skid_rd_q <= ~skid_rd_q;
        end
        case ({
          push, pop
        })
          2'b10:   skid_count_q <= skid_count_q + 2'd1;
          2'b01:   skid_count_q <= skid_count_q - 2'd1;
          default: skid_count_q <= skid_count_q;
        endcase
      end

      if (start) begin
        error_resp   <= RESP_OKAY;
        beats_left_q <= start_beats;
        stop_issue_q <= 1'b0;
        discard_q    <= 1'b0;
      end else if (discard) begin
        stop_issue_q <= 1'b1;
        discard_q    <= 1'b1;
      end else begin
        if (r_fire) begin
          beats_left_q <= beats_left_q - 16'd1;
        end
        if (r_fire && (m_axi_rresp != RESP_OKAY) && (error_resp == RESP_OKAY)) begin
          error_resp   <= m_axi_rresp;
          stop_issue_q <= 1'b1;
        end
      end
    end
  end

  assign beat_valid = skid_count_q != 2'd0;
  assign draining = discard_q && busy;
  assign beat_data = skid_data_q[skid_rd_q];

  // error response of this cycle's beat included
  assign error_now = (error_resp != RESP_OKAY) ? error_resp :
                     (r_fire && !discard_q) ? m_axi_rresp : RESP_OKAY;

  // busy until every issued burst has returned and the skid is empty
  assign busy = (beats_left_q != 16'd0 && !(stop_issue_q && inflight_q == 5'd0 && !ar_valid_q))
              || ar_valid_q || (inflight_q != 5'd0) || (skid_count_q != 2'd0);

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_rid = ^m_axi_rid;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
