// ============================================================================
// stub_mdl_reader.v
// Idle read engine for the bank proof
// ============================================================================

module ofg_mdl_reader #(
    parameter integer MAX_BURST    = 16,
    parameter integer MAX_INFLIGHT = 16
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         start,
    input  wire [ 63:0] start_addr,
    input  wire [ 15:0] start_beats,
    input  wire         discard,
    output wire         busy,
    output wire         draining,
    output wire [  1:0] error_resp,
    output wire [  1:0] error_now,
    output wire         beat_valid,
    input  wire         beat_ready,
    output wire [127:0] beat_data,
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

  assign busy = 1'b0;
  assign draining = 1'b0;
  assign error_resp = 2'd0;
  assign error_now = 2'd0;
  assign beat_valid = 1'b0;
  assign beat_data = 128'd0;
  assign m_axi_arid = 4'd0;
  assign m_axi_araddr = 64'd0;
  assign m_axi_arlen = 8'd0;
  assign m_axi_arsize = 3'd0;
  assign m_axi_arburst = 2'd0;
  assign m_axi_arlock = 1'b0;
  assign m_axi_arcache = 4'd0;
  assign m_axi_arprot = 3'd0;
  assign m_axi_arvalid = 1'b0;
  assign m_axi_rready = 1'b0;

endmodule
