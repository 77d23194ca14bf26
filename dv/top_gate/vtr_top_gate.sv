// The synthesized top level under the parameters of the RTL, with its control outputs watched.
`include "vtr_defs.vh"

module vtr_top #(
    parameter CONN_COUNT = 256,
    parameter GAP_RANGES = `VTR_GAP_RANGES_MAX,
    parameter READ_TAGS  = `VTR_TAG_MAX,
    parameter READ_SLOTS = `VTR_READ_WORK_COUNT
) (
    input wire clk,
    input wire rst,

    // REGISTER PORT
    input  wire [`VTR_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire [                 2:0] s_axil_awprot,
    input  wire                        s_axil_awvalid,
    output wire                        s_axil_awready,
    input  wire [`VTR_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [                 3:0] s_axil_wstrb,
    input  wire                        s_axil_wvalid,
    output wire                        s_axil_wready,
    output wire [                 1:0] s_axil_bresp,
    output wire                        s_axil_bvalid,
    input  wire                        s_axil_bready,
    input  wire [`VTR_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire [                 2:0] s_axil_arprot,
    input  wire                        s_axil_arvalid,
    output wire                        s_axil_arready,
    output wire [`VTR_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [                 1:0] s_axil_rresp,
    output wire                        s_axil_rvalid,
    input  wire                        s_axil_rready,

    // HOST PORT
    output wire [`VTR_AXI_ID_W-1:0] m_axi_awid,
    output wire [             63:0] m_axi_awaddr,
    output wire [              7:0] m_axi_awlen,
    output wire [              2:0] m_axi_awsize,
    output wire [              1:0] m_axi_awburst,
    output wire                     m_axi_awlock,
    output wire [              3:0] m_axi_awcache,
    output wire [              2:0] m_axi_awprot,
    output wire [              3:0] m_axi_awqos,
    output wire                     m_axi_awvalid,
    input  wire                     m_axi_awready,
    output wire [            511:0] m_axi_wdata,
    output wire [             63:0] m_axi_wstrb,
    output wire                     m_axi_wlast,
    output wire                     m_axi_wvalid,
    input  wire                     m_axi_wready,
    input  wire [`VTR_AXI_ID_W-1:0] m_axi_bid,
    input  wire [              1:0] m_axi_bresp,
    input  wire                     m_axi_bvalid,
    output wire                     m_axi_bready,
    output wire [`VTR_AXI_ID_W-1:0] m_axi_arid,
    output wire [             63:0] m_axi_araddr,
    output wire [              7:0] m_axi_arlen,
    output wire [              2:0] m_axi_arsize,
    output wire [              1:0] m_axi_arburst,
    output wire                     m_axi_arlock,
    output wire [              3:0] m_axi_arcache,
    output wire [              2:0] m_axi_arprot,
    output wire [              3:0] m_axi_arqos,
    output wire                     m_axi_arvalid,
    input  wire                     m_axi_arready,
    input  wire [`VTR_AXI_ID_W-1:0] m_axi_rid,
    input  wire [            511:0] m_axi_rdata,
    input  wire [              1:0] m_axi_rresp,
    input  wire                     m_axi_rlast,
    input  wire                     m_axi_rvalid,
    output wire                     m_axi_rready,

    // TRANSMIT STREAM
    output wire [`VTR_AXIS_DATA_W-1:0] m_axis_tx_tdata,
    output wire [`VTR_AXIS_KEEP_W-1:0] m_axis_tx_tkeep,
    output wire                        m_axis_tx_tlast,
    output wire                        m_axis_tx_tvalid,
    input  wire                        m_axis_tx_tready,

    // RECEIVE STREAM
    input  wire [`VTR_AXIS_DATA_W-1:0] s_axis_rx_tdata,
    input  wire [`VTR_AXIS_KEEP_W-1:0] s_axis_rx_tkeep,
    input  wire                        s_axis_rx_tlast,
    input  wire                        s_axis_rx_tuser,
    input  wire                        s_axis_rx_tvalid,
    output wire                        s_axis_rx_tready
);

  // NETLIST
  vtr_top_netlist u_netlist (
      .clk(clk),
      .rst(rst),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awqos(m_axi_awqos),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arqos(m_axi_arqos),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axis_tx_tdata(m_axis_tx_tdata),
      .m_axis_tx_tkeep(m_axis_tx_tkeep),
      .m_axis_tx_tlast(m_axis_tx_tlast),
      .m_axis_tx_tvalid(m_axis_tx_tvalid),
      .m_axis_tx_tready(m_axis_tx_tready),
      .s_axis_rx_tdata(s_axis_rx_tdata),
      .s_axis_rx_tkeep(s_axis_rx_tkeep),
      .s_axis_rx_tlast(s_axis_rx_tlast),
      .s_axis_rx_tuser(s_axis_rx_tuser),
      .s_axis_rx_tvalid(s_axis_rx_tvalid),
      .s_axis_rx_tready(s_axis_rx_tready)
  );

  // SIZE
  // The netlist is built at one size, so the bench must ask for that size.
  initial begin
    if (CONN_COUNT != 256 || GAP_RANGES != `VTR_GAP_RANGES_MAX || READ_TAGS != `VTR_TAG_MAX ||
        READ_SLOTS != `VTR_READ_WORK_COUNT) begin
      $fatal(1, "%m: the netlist is built for 256 connections and the default gap ranges, tags and read slots");
    end
  end

  // CONTROL OUTPUTS
  // From the first edge after reset falls, every valid and ready is known,
  // and a last is known whenever its valid is asserted. A last rides in its
  // port's data queue, which is not reset, and the AXI reset rules ask only
  // for the valids to be driven low.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst) begin
      reset_seen <= 1'b1;
    end
  end

  a_control_known :
  assert property (@(posedge clk) disable iff (rst) reset_seen |-> !$isunknown(
      {
        s_axil_awready,
        s_axil_wready,
        s_axil_bvalid,
        s_axil_arready,
        s_axil_rvalid,
        m_axi_awvalid,
        m_axi_wvalid,
        m_axi_bready,
        m_axi_arvalid,
        m_axi_rready,
        m_axis_tx_tvalid,
        s_axis_rx_tready
      }
  ))
  else $error("%m: a control output is unknown after reset");

  a_last_known :
  assert property (@(posedge clk) disable iff (rst) reset_seen |-> !$isunknown(
      {m_axi_wvalid && m_axi_wlast, m_axis_tx_tvalid && m_axis_tx_tlast}
  ))
  else $error("%m: a last is unknown while its valid is asserted");

endmodule
