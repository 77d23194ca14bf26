// Reset and initialization of one top level with idle host, link and registers.
module vtr_top_init_tb;

  localparam int CONN_COUNT = 64;
  localparam int GAP_RANGES = 8;
  localparam int READ_TAGS = 128;
  localparam int RESET_CYCLES = 20;
  localparam int INIT_LIMIT = 16384;  // cycles from the end of reset
  localparam int READ_SLACK = 16;  // cycles a status read may add
  localparam int IDLE_CYCLES = 2000;
  localparam int WATCHDOG_CYCLES = 100000;

  localparam logic [15:0] ADDR_ID = 16'h0000;
  localparam logic [15:0] ADDR_VERSION = 16'h0004;
  localparam logic [15:0] ADDR_PARAMS = 16'h0008;
  localparam logic [15:0] ADDR_STATUS = 16'h0014;
  localparam logic [31:0] EXPECT_ID = 32'h5654_524E;
  localparam logic [31:0] EXPECT_VERSION = 32'h0001_0000;
  localparam logic [31:0] EXPECT_PARAMS = {
    8'(READ_TAGS), 4'd0, 4'(GAP_RANGES), 3'd0, 13'(CONN_COUNT)
  };
  localparam int STATUS_INIT_DONE = 0;
  localparam int STATUS_CMD_BUSY = 1;

  logic         clk = 1'b0;
  logic         rst = 1'b1;
  int           cycle = 0;
  int           errors = 0;
  int           seed = 1;
  int           rx_ready_cycle = -1;  // first cycle with s_axis_rx_tready high

  // REGISTER PORT
  logic [ 15:0] axil_awaddr = '0;
  logic [  2:0] axil_awprot = '0;
  logic         axil_awvalid = 1'b0;
  logic         axil_awready;
  logic [ 31:0] axil_wdata = '0;
  logic [  3:0] axil_wstrb = '0;
  logic         axil_wvalid = 1'b0;
  logic         axil_wready;
  logic [  1:0] axil_bresp;
  logic         axil_bvalid;
  logic         axil_bready = 1'b0;
  logic [ 15:0] axil_araddr = '0;
  logic [  2:0] axil_arprot = '0;
  logic         axil_arvalid = 1'b0;
  logic         axil_arready;
  logic [ 31:0] axil_rdata;
  logic [  1:0] axil_rresp;
  logic         axil_rvalid;
  logic         axil_rready = 1'b0;

  // HOST PORT
  logic [  7:0] axi_awid;
  logic [ 63:0] axi_awaddr;
  logic [  7:0] axi_awlen;
  logic [  2:0] axi_awsize;
  logic [  1:0] axi_awburst;
  logic         axi_awlock;
  logic [  3:0] axi_awcache;
  logic [  2:0] axi_awprot;
  logic [  3:0] axi_awqos;
  logic         axi_awvalid;
  logic [511:0] axi_wdata;
  logic [ 63:0] axi_wstrb;
  logic         axi_wlast;
  logic         axi_wvalid;
  logic         axi_bready;
  logic [  7:0] axi_arid;
  logic [ 63:0] axi_araddr;
  logic [  7:0] axi_arlen;
  logic [  2:0] axi_arsize;
  logic [  1:0] axi_arburst;
  logic         axi_arlock;
  logic [  3:0] axi_arcache;
  logic [  2:0] axi_arprot;
  logic [  3:0] axi_arqos;
  logic         axi_arvalid;
  logic         axi_rready;

  // STREAMS
  logic [511:0] tx_tdata;
  logic [ 63:0] tx_tkeep;
  logic         tx_tlast;
  logic         tx_tvalid;
  logic         rx_tready;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  vtr_top #(
      .CONN_COUNT(CONN_COUNT),
      .GAP_RANGES(GAP_RANGES),
      .READ_TAGS (READ_TAGS)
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
      .m_axi_awready   (1'b1),
      .m_axi_wdata     (axi_wdata),
      .m_axi_wstrb     (axi_wstrb),
      .m_axi_wlast     (axi_wlast),
      .m_axi_wvalid    (axi_wvalid),
      .m_axi_wready    (1'b1),
      .m_axi_bid       (8'd0),
      .m_axi_bresp     (2'd0),
      .m_axi_bvalid    (1'b0),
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
      .m_axi_arready   (1'b1),
      .m_axi_rid       (8'd0),
      .m_axi_rdata     (512'd0),
      .m_axi_rresp     (2'd0),
      .m_axi_rlast     (1'b0),
      .m_axi_rvalid    (1'b0),
      .m_axi_rready    (axi_rready),
      .m_axis_tx_tdata (tx_tdata),
      .m_axis_tx_tkeep (tx_tkeep),
      .m_axis_tx_tlast (tx_tlast),
      .m_axis_tx_tvalid(tx_tvalid),
      .m_axis_tx_tready(1'b1),
      .s_axis_rx_tdata (512'd0),
      .s_axis_rx_tkeep (64'd0),
      .s_axis_rx_tlast (1'b0),
      .s_axis_rx_tuser (1'b0),
      .s_axis_rx_tvalid(1'b0),
      .s_axis_rx_tready(rx_tready)
  );

  function automatic void fail(string message);
    errors++;
    $display("FAIL cycle %0d: %s", cycle, message);
  endfunction

  // OUTPUT CHECKS
  // Sampled at the falling edge, where every output has settled. The first
  // reset cycle is skipped because the registers start from random values.
  always @(negedge clk) begin
    if (rst && cycle >= 1) begin
      if (axil_awready || axil_wready || axil_bvalid || axil_arready || axil_rvalid)
        fail("register port valid or ready high in reset");
      if (axi_bready || axi_rready) fail("host port ready high in reset");
      if (rx_tready) fail("receive ready high in reset");
    end
    if (cycle >= 1) begin
      if (axi_awvalid || axi_wvalid || axi_arvalid) fail("host port request before any command");
      if (tx_tvalid) fail("transmit frame before any command");
    end
    if (!rst && rx_tready && rx_ready_cycle < 0) rx_ready_cycle = cycle;
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle >= WATCHDOG_CYCLES) begin
      $display("FAIL watchdog after %0d cycles", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  // REGISTER READ
  // Drives at the falling edge and looks at ready a little later, so a ready
  // that follows valid combinationally is seen.
  task automatic axil_read(input logic [15:0] address, output logic [31:0] data,
                           output int accept_cycle);
    @(negedge clk);
    axil_araddr  = address;
    axil_arvalid = 1'b1;
    #1;
    while (!axil_arready) begin
      @(negedge clk);
      #1;
    end
    accept_cycle = cycle;
    @(negedge clk);
    axil_arvalid = 1'b0;
    axil_rready  = 1'b1;
    #1;
    while (!axil_rvalid) begin
      @(negedge clk);
      #1;
    end
    data = axil_rdata;
    if (axil_rresp != 2'b00) fail($sformatf("read of 0x%04h answered %0d", address, axil_rresp));
    @(negedge clk);
    axil_rready = 1'b0;
  endtask

  task automatic check_register(input logic [15:0] address, input logic [31:0] expected,
                                input string name);
    logic [31:0] data;
    int accept_cycle;
    axil_read(address, data, accept_cycle);
    if (data === expected) $display("PASS %s 0x%08h", name, data);
    else fail($sformatf("%s read 0x%08h, expected 0x%08h", name, data, expected));
  endtask

  // SEQUENCE
  initial begin
    logic [31:0] status;
    int accept_cycle;
    int reset_end;

    void'($value$plusargs("seed=%d", seed));
    $display("seed %0d", seed);

    repeat (RESET_CYCLES) @(negedge clk);
    rst = 1'b0;
    reset_end = cycle;

    // The register port answers from the first cycle after reset.
    check_register(ADDR_ID, EXPECT_ID, "ID during initialization");

    status = '0;
    accept_cycle = cycle;
    while (!status[STATUS_INIT_DONE] && cycle - reset_end <= INIT_LIMIT + READ_SLACK) begin
      axil_read(ADDR_STATUS, status, accept_cycle);
      if (!status[STATUS_INIT_DONE] && rx_ready_cycle >= 0 && rx_ready_cycle < accept_cycle)
        fail("receive ready high during initialization");
    end
    if (status[STATUS_INIT_DONE] !== 1'b1) begin
      fail($sformatf("INIT_DONE not set %0d cycles after reset", cycle - reset_end));
    end else begin
      if (accept_cycle - reset_end > INIT_LIMIT + READ_SLACK)
        fail($sformatf("INIT_DONE read %0d cycles after reset", accept_cycle - reset_end));
      else $display("PASS INIT_DONE read %0d cycles after reset", accept_cycle - reset_end);
      if (status[STATUS_CMD_BUSY]) fail("CMD_BUSY set after initialization");
    end

    check_register(ADDR_ID, EXPECT_ID, "ID");
    check_register(ADDR_VERSION, EXPECT_VERSION, "VERSION");
    check_register(ADDR_PARAMS, EXPECT_PARAMS, "PARAMS");

    repeat (IDLE_CYCLES) @(negedge clk);
    if (errors == 0) $display("PASS no host request or frame in %0d cycles", cycle);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
