// One instance under test with its host memory and register master.
module vtr_top_node #(
    parameter int CONN_COUNT = 4096,
    parameter int GAP_RANGES = 8,
    parameter int READ_TAGS  = 128,
    parameter int READ_SLOTS = 1024,
    parameter int SALT       = 1
) (
    input logic clk,
    input logic rst,

    output logic [511:0] m_axis_tx_tdata,
    output logic [ 63:0] m_axis_tx_tkeep,
    output logic         m_axis_tx_tlast,
    output logic         m_axis_tx_tvalid,
    input  logic         m_axis_tx_tready,

    input  logic [511:0] s_axis_rx_tdata,
    input  logic [ 63:0] s_axis_rx_tkeep,
    input  logic         s_axis_rx_tlast,
    input  logic         s_axis_rx_tuser,
    input  logic         s_axis_rx_tvalid,
    output logic         s_axis_rx_tready
);

  // REGISTER PORT
  logic [15:0] axil_awaddr;
  logic [2:0] axil_awprot;
  logic axil_awvalid;
  logic axil_awready;
  logic [31:0] axil_wdata;
  logic [3:0] axil_wstrb;
  logic axil_wvalid;
  logic axil_wready;
  logic [1:0] axil_bresp;
  logic axil_bvalid;
  logic axil_bready;
  logic [15:0] axil_araddr;
  logic [2:0] axil_arprot;
  logic axil_arvalid;
  logic axil_arready;
  logic [31:0] axil_rdata;
  logic [1:0] axil_rresp;
  logic axil_rvalid;
  logic axil_rready;

  // HOST PORT
  logic [7:0] axi_awid;
  logic [63:0] axi_awaddr;
  logic [7:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic axi_awlock;
  logic [3:0] axi_awcache;
  logic [2:0] axi_awprot;
  logic [3:0] axi_awqos;
  logic axi_awvalid;
  logic axi_awready;
  logic [511:0] axi_wdata;
  logic [63:0] axi_wstrb;
  logic axi_wlast;
  logic axi_wvalid;
  logic axi_wready;
  logic [7:0] axi_bid;
  logic [1:0] axi_bresp;
  logic axi_bvalid;
  logic axi_bready;
  logic [7:0] axi_arid;
  logic [63:0] axi_araddr;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic axi_arlock;
  logic [3:0] axi_arcache;
  logic [2:0] axi_arprot;
  logic [3:0] axi_arqos;
  logic axi_arvalid;
  logic axi_arready;
  logic [7:0] axi_rid;
  logic [511:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;
  logic axi_rvalid;
  logic axi_rready;

  vtr_top #(
      .CONN_COUNT(CONN_COUNT),
      .GAP_RANGES(GAP_RANGES),
      .READ_TAGS (READ_TAGS),
      .READ_SLOTS(READ_SLOTS)
  ) u_dut (
      .clk             (clk),
      .rst             (rst),
      .s_axil_awaddr   (axil_awaddr),
      .s_axil_awprot   (axil_awprot),
      .s_axil_awvalid  (axil_awvalid),
      .s_axil_awready  (axil_awready),
      .s_axil_wdata    (axil_wdata),
      .s_axil_wstrb    (axil_wstrb),
      .s_axil_wvalid   (axil_wvalid),
      .s_axil_wready   (axil_wready),
      .s_axil_bresp    (axil_bresp),
      .s_axil_bvalid   (axil_bvalid),
      .s_axil_bready   (axil_bready),
      .s_axil_araddr   (axil_araddr),
      .s_axil_arprot   (axil_arprot),
      .s_axil_arvalid  (axil_arvalid),
      .s_axil_arready  (axil_arready),
      .s_axil_rdata    (axil_rdata),
      .s_axil_rresp    (axil_rresp),
      .s_axil_rvalid   (axil_rvalid),
      .s_axil_rready   (axil_rready),
      .m_axi_awid      (axi_awid),
      .m_axi_awaddr    (axi_awaddr),
      .m_axi_awlen     (axi_awlen),
      .m_axi_awsize    (axi_awsize),
      .m_axi_awburst   (axi_awburst),
      .m_axi_awlock    (axi_awlock),
      .m_axi_awcache   (axi_awcache),
      .m_axi_awprot    (axi_awprot),
      .m_axi_awqos     (axi_awqos),
      .m_axi_awvalid   (axi_awvalid),
      .m_axi_awready   (axi_awready),
      .m_axi_wdata     (axi_wdata),
      .m_axi_wstrb     (axi_wstrb),
      .m_axi_wlast     (axi_wlast),
      .m_axi_wvalid    (axi_wvalid),
      .m_axi_wready    (axi_wready),
      .m_axi_bid       (axi_bid),
      .m_axi_bresp     (axi_bresp),
      .m_axi_bvalid    (axi_bvalid),
      .m_axi_bready    (axi_bready),
      .m_axi_arid      (axi_arid),
      .m_axi_araddr    (axi_araddr),
      .m_axi_arlen     (axi_arlen),
      .m_axi_arsize    (axi_arsize),
      .m_axi_arburst   (axi_arburst),
      .m_axi_arlock    (axi_arlock),
      .m_axi_arcache   (axi_arcache),
      .m_axi_arprot    (axi_arprot),
      .m_axi_arqos     (axi_arqos),
      .m_axi_arvalid   (axi_arvalid),
      .m_axi_arready   (axi_arready),
      .m_axi_rid       (axi_rid),
      .m_axi_rdata     (axi_rdata),
      .m_axi_rresp     (axi_rresp),
      .m_axi_rlast     (axi_rlast),
      .m_axi_rvalid    (axi_rvalid),
      .m_axi_rready    (axi_rready),
      .m_axis_tx_tdata (m_axis_tx_tdata),
      .m_axis_tx_tkeep (m_axis_tx_tkeep),
      .m_axis_tx_tlast (m_axis_tx_tlast),
      .m_axis_tx_tvalid(m_axis_tx_tvalid),
      .m_axis_tx_tready(m_axis_tx_tready),
      .s_axis_rx_tdata (s_axis_rx_tdata),
      .s_axis_rx_tkeep (s_axis_rx_tkeep),
      .s_axis_rx_tlast (s_axis_rx_tlast),
      .s_axis_rx_tuser (s_axis_rx_tuser),
      .s_axis_rx_tvalid(s_axis_rx_tvalid),
      .s_axis_rx_tready(s_axis_rx_tready)
  );

  vtr_axi_mem #(
      .ID_W(8),
      .SALT(SALT * 16 + 1)
  ) u_mem (
      .clk          (clk),
      .rst          (rst),
      .s_axi_awid   (axi_awid),
      .s_axi_awaddr (axi_awaddr),
      .s_axi_awlen  (axi_awlen),
      .s_axi_awsize (axi_awsize),
      .s_axi_awburst(axi_awburst),
      .s_axi_awvalid(axi_awvalid),
      .s_axi_awready(axi_awready),
      .s_axi_wdata  (axi_wdata),
      .s_axi_wstrb  (axi_wstrb),
      .s_axi_wlast  (axi_wlast),
      .s_axi_wvalid (axi_wvalid),
      .s_axi_wready (axi_wready),
      .s_axi_bid    (axi_bid),
      .s_axi_bresp  (axi_bresp),
      .s_axi_bvalid (axi_bvalid),
      .s_axi_bready (axi_bready),
      .s_axi_arid   (axi_arid),
      .s_axi_araddr (axi_araddr),
      .s_axi_arlen  (axi_arlen),
      .s_axi_arsize (axi_arsize),
      .s_axi_arburst(axi_arburst),
      .s_axi_arvalid(axi_arvalid),
      .s_axi_arready(axi_arready),
      .s_axi_rid    (axi_rid),
      .s_axi_rdata  (axi_rdata),
      .s_axi_rresp  (axi_rresp),
      .s_axi_rlast  (axi_rlast),
      .s_axi_rvalid (axi_rvalid),
      .s_axi_rready (axi_rready)
  );

  vtr_axil_drv #(
      .SALT(SALT * 16 + 2)
  ) u_lite (
      .clk           (clk),
      .rst           (rst),
      .m_axil_awaddr (axil_awaddr),
      .m_axil_awprot (axil_awprot),
      .m_axil_awvalid(axil_awvalid),
      .m_axil_awready(axil_awready),
      .m_axil_wdata  (axil_wdata),
      .m_axil_wstrb  (axil_wstrb),
      .m_axil_wvalid (axil_wvalid),
      .m_axil_wready (axil_wready),
      .m_axil_bresp  (axil_bresp),
      .m_axil_bvalid (axil_bvalid),
      .m_axil_bready (axil_bready),
      .m_axil_araddr (axil_araddr),
      .m_axil_arprot (axil_arprot),
      .m_axil_arvalid(axil_arvalid),
      .m_axil_arready(axil_arready),
      .m_axil_rdata  (axil_rdata),
      .m_axil_rresp  (axil_rresp),
      .m_axil_rvalid (axil_rvalid),
      .m_axil_rready (axil_rready)
  );

  // ==========================================================================
  // PORT RULES OF THE INSTANCE
  // ==========================================================================

  a_fixed_aw :
  assert property (@(posedge clk) disable iff (rst) axi_awvalid |->
      axi_awlock == 1'b0 && axi_awcache == 4'b0011 && axi_awprot == 3'b000 && axi_awqos == 4'h0 &&
      axi_awid <= 8'h02 && axi_awlen <= 8'd63)
  else $error("%m: AW fixed fields, ID or length outside the specification");
  a_fixed_ar :
  assert property (@(posedge clk) disable iff (rst) axi_arvalid |->
      axi_arlock == 1'b0 && axi_arcache == 4'b0011 && axi_arprot == 3'b000 && axi_arqos == 4'h0 &&
      int'(axi_arid) < READ_TAGS && axi_arlen <= 8'd3)
  else $error("%m: AR fixed fields or tag outside the specification");
  // Outputs are checked from the second edge of a reset, once the first has
  // cleared the registers that drive them
  int reset_edges = 0;
  always @(posedge clk) reset_edges <= rst ? reset_edges + 1 : 0;

  a_quiet_in_reset :
  assert property (@(posedge clk) rst && reset_edges >= 1 |-> !axi_awvalid && !axi_wvalid && !axi_arvalid && !axi_bready && !axi_rready &&
      !m_axis_tx_tvalid && !s_axis_rx_tready && !axil_awready && !axil_wready && !axil_arready && !axil_bvalid && !axil_rvalid)
  else $error("%m: a valid or ready output is high in reset");
  a_known_outputs :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(
      {
        axi_awvalid,
        axi_wvalid,
        axi_arvalid,
        axi_bready,
        axi_rready,
        m_axis_tx_tvalid,
        s_axis_rx_tready
      }
  ))
  else $error("%m: a handshake output is unknown");
  a_register_read_okay :
  assert property (@(posedge clk) disable iff (rst) axil_rvalid |-> axil_rresp == 2'b00)
  else $error("%m: register read answered with an error");

endmodule
