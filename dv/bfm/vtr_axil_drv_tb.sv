// AXI4-Lite driver against a small register slave written here.
module vtr_axil_drv_tb;
  import vtr_dv_pkg::*;

  localparam int INIT_CYCLES = 300;
  localparam int WATCHDOG_CYCLES = 200000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #5 clk = ~clk;

  logic [15:0] awaddr;
  logic [2:0] awprot;
  logic awvalid;
  logic awready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic wvalid;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [15:0] araddr;
  logic [2:0] arprot;
  logic arvalid;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready;

  vtr_axil_drv #(
      .SALT(3)
  ) u_drv (
      .clk           (clk),
      .rst           (rst),
      .m_axil_awaddr (awaddr),
      .m_axil_awprot (awprot),
      .m_axil_awvalid(awvalid),
      .m_axil_awready(awready),
      .m_axil_wdata  (wdata),
      .m_axil_wstrb  (wstrb),
      .m_axil_wvalid (wvalid),
      .m_axil_wready (wready),
      .m_axil_bresp  (bresp),
      .m_axil_bvalid (bvalid),
      .m_axil_bready (bready),
      .m_axil_araddr (araddr),
      .m_axil_arprot (arprot),
      .m_axil_arvalid(arvalid),
      .m_axil_arready(arready),
      .m_axil_rdata  (rdata),
      .m_axil_rresp  (rresp),
      .m_axil_rvalid (rvalid),
      .m_axil_rready (rready)
  );

  // ==========================================================================
  // SLAVE
  // ==========================================================================

  // Registers at 0x000 to 0x0FC, read-only 0x0F0, a command mailbox shaped
  // like the block's, and a doorbell page that logs what it receives.
  vtr_rng rng;
  longint cycle;
  int errors;
  bit [31:0] regs[64];
  bit [31:0] args[24];
  bit [31:0] results[8];
  bit [7:0] cmd_opcode;
  bit [7:0] cmd_error;
  int cmd_countdown;
  int init_countdown;
  bit [31:0] doorbells[$];
  bit aw_held;
  bit w_held;
  bit [15:0] aw_addr_held;
  bit [31:0] w_data_held;
  bit [3:0] w_strb_held;
  longint first_access_cycle;
  longint first_write_cycle;
  longint first_read_cycle;
  longint reset_end_cycle;

  function automatic void fail(string message);
    errors++;
    $display("FAIL cycle %0d: %s", cycle, message);
  endfunction

  function automatic bit [1:0] slave_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb);
    if (strb != 4'hF) return RESP_SLVERR;
    if (addr >= REG_CMD_ARG0 && addr < REG_CMD_ARG0 + 16'd96) begin
      if (cmd_countdown != 0) return RESP_SLVERR;
      args[5'((addr-REG_CMD_ARG0)>>2)] = data;
    end else if (addr == REG_CMD_OPCODE) begin
      if (init_countdown != 0 || cmd_countdown != 0) return RESP_SLVERR;
      cmd_opcode = data[7:0];
      cmd_countdown = rng.range(1, 40);
      cmd_error = data[7:0] == 8'hEE ? ERR_NOT_FOUND : ERR_OK;
      foreach (results[index]) results[index] = args[index] + {24'h0, data[7:0]};
    end else if (addr >= REG_SQ_DOORBELL && addr <= REG_CQ_DOORBELL) begin
      if (init_countdown != 0) return RESP_SLVERR;
      doorbells.push_back(data);
    end else if (addr < 16'h0100 && addr != 16'h00F0) begin
      regs[addr[7:2]] = data;
    end
    return RESP_OKAY;
  endfunction

  function automatic bit [31:0] slave_read(bit [15:0] addr);
    if (addr == 16'h00F0) return 32'h5654524E;
    if (addr == REG_CMD_STATUS)
      return {cmd_countdown != 0, 15'h0, cmd_opcode, cmd_countdown != 0 ? 8'h00 : cmd_error};
    if (addr >= REG_CMD_RES0 && addr < REG_CMD_RES0 + 16'd32)
      return cmd_countdown != 0 ? 32'h0 : results[3'((addr-REG_CMD_RES0)>>2)];
    if (addr < 16'h0100) return regs[addr[7:2]];
    return 32'h0;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (rst) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      arready <= 1'b0;
      rvalid  <= 1'b0;
      aw_held = 0;
      w_held = 0;
      cmd_countdown = 0;
      init_countdown = INIT_CYCLES;
      first_access_cycle = -1;
      first_write_cycle = -1;
      first_read_cycle = -1;
      reset_end_cycle = cycle + 1;
    end else begin
      if (first_access_cycle < 0 && (awvalid || wvalid || arvalid)) first_access_cycle = cycle;
      if (first_write_cycle < 0 && (awvalid || wvalid)) first_write_cycle = cycle;
      if (first_read_cycle < 0 && arvalid) first_read_cycle = cycle;
      if (cmd_countdown != 0) cmd_countdown--;
      if (init_countdown != 0) init_countdown--;

      // Write address and data in either order, one write at a time
      if (awvalid && awready) begin
        aw_held = 1;
        aw_addr_held = awaddr;
      end
      if (wvalid && wready) begin
        w_held = 1;
        w_data_held = wdata;
        w_strb_held = wstrb;
      end
      if (bvalid && bready) bvalid <= 1'b0;
      if (aw_held && w_held && !(bvalid && !bready)) begin
        if (!bvalid || bready) begin
          bresp  <= slave_write(aw_addr_held, w_data_held, w_strb_held);
          bvalid <= 1'b1;
          aw_held = 0;
          w_held  = 0;
        end
      end
      awready <= !aw_held && !(awvalid && awready) && rng.percent(60);
      wready  <= !w_held && !(wvalid && wready) && rng.percent(60);

      // Reads
      if (rvalid && rready) rvalid <= 1'b0;
      if (arvalid && arready) begin
        rdata  <= slave_read(araddr);
        rresp  <= RESP_OKAY;
        rvalid <= 1'b1;
      end
      arready <= !(arvalid && arready) && !(rvalid && !rready) && rng.percent(60);
    end
  end

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================

  task automatic finish(string reason);
    if (reason != "") fail(reason);
    errors += u_drv.errors;
    $display("driver writes %0d reads %0d doorbells %0d", u_drv.writes, u_drv.reads,
             doorbells.size());
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  endtask

  initial begin
    bit [31:0] shadow[64];
    bit [31:0] value;
    bit [1:0] resp;
    bit [7:0] status;
    cmd_args_t command_args;
    cmd_results_t command_results;
    int answered;

    rng = new(plusarg_seed(), 64'h77);
    repeat (4) @(posedge clk);

    // An access in the first cycle after reset ends
    rst <= 1'b0;
    u_drv.write(16'h0010, 32'h1234_5678, 4'hF, resp);
    if (first_access_cycle != reset_end_cycle)
      fail($sformatf(
           "first access in cycle %0d, reset ended in %0d", first_access_cycle, reset_end_cycle));
    if (resp != RESP_OKAY) fail("first write after reset was refused");
    shadow[4] = 32'h1234_5678;

    // Commands and doorbells during initialization answer SLVERR
    u_drv.write_expect(REG_CMD_OPCODE, 32'h01, RESP_SLVERR);
    u_drv.write_expect(REG_SQ_DOORBELL, 32'h0010_0001, RESP_SLVERR);
    while (init_countdown != 0) @(posedge clk);

    // Random register traffic with the driver's own random delays
    foreach (shadow[index]) if (index != 4) shadow[index] = 32'h0;
    for (int step = 0; step < 400; step++) begin
      int word;
      word = rng.range(0, 63);
      if (word == 60) continue;
      if (rng.percent(50)) begin
        value = rng.next32();
        u_drv.write_reg(16'(word * 4), value);
        shadow[word] = value;
      end else begin
        u_drv.read_expect(16'(word * 4), shadow[word], '1);
      end
    end
    u_drv.read_expect(16'h00F0, 32'h5654524E, '1);

    // A partial strobe answers SLVERR and changes nothing
    u_drv.write(16'h0020, 32'hFFFF_FFFF, 4'h3, resp);
    if (resp != RESP_SLVERR) fail("partial strobe write was not refused");
    u_drv.read_expect(16'h0020, shadow[8], '1);

    // Commands
    for (int index = 0; index < 24; index++) command_args[index] = rng.next32();
    u_drv.command(8'h21, command_args, 24, status, command_results);
    if (status != ERR_OK) fail($sformatf("command returned %0d", status));
    foreach (command_results[index])
    if (command_results[index] != command_args[index] + 32'h21)
      fail($sformatf("command result %0d wrong", index));
    u_drv.command_expect(8'hEE, command_args, 3, ERR_NOT_FOUND, command_results);

    // Doorbells carry their index in the value
    u_drv.sq_doorbell(32'hABC, 32'h1234);
    u_drv.rq_doorbell(7, 3);
    u_drv.cq_doorbell(32'h3FF, 1, 32'hFFFF);
    if (doorbells.size() != 3) fail($sformatf("%0d doorbells logged", doorbells.size()));
    else begin
      if (doorbells[0] != 32'hABC0_1234) fail($sformatf("SQ doorbell %h", doorbells[0]));
      if (doorbells[1] != 32'h0070_0003) fail($sformatf("RQ doorbell %h", doorbells[1]));
      if (doorbells[2] != 32'hFFD0_FFFF) fail($sformatf("CQ doorbell %h", doorbells[2]));
    end

    // Reset in the middle of a read, then a read in the first cycle after it
    fork
      begin
        u_drv.read(16'h0010, value, resp);
      end
      begin
        @(posedge clk);
        rst <= 1'b1;
      end
    join
    if (!u_drv.aborted) fail("an access cut by reset was not reported");
    repeat (3) @(posedge clk);
    rst <= 1'b0;
    u_drv.read(16'h00F0, value, resp);
    if (first_access_cycle != reset_end_cycle)
      fail("read after the second reset was not in its first cycle");
    if (value != 32'h5654524E) fail("read after the second reset returned the wrong value");

    // Concurrent callers from one call site, each with its own response
    answered = 0;
    for (int index = 0; index < 4; index++) begin
      fork
        automatic int caller = index;
        begin
          bit [1:0] answer;
          u_drv.write(16'h0040 + 16'(4 * caller), 32'(caller + 1), caller % 2 == 0 ? 4'hF : 4'h3,
                      answer);
          if (answer != (caller % 2 == 0 ? RESP_OKAY : RESP_SLVERR))
            fail($sformatf("concurrent write %0d answered %0d", caller, answer));
          answered++;
        end
      join_none
    end
    wait (answered == 4);
    u_drv.read_expect(16'h0040, 32'h1, '1);
    u_drv.read_expect(16'h0048, 32'h3, '1);

    // A write and a read cut at the end of a reset, then a write and a read
    // queued in the same cycle, which must be on the port in the first cycle
    // after it
    rst <= 1'b1;
    repeat (3) @(posedge clk);
    fork
      begin
        bit [1:0] answer;
        u_drv.write(16'h0050, 32'h0000_00C7, 4'hF, answer);
        if (answer != RESP_DECERR) fail($sformatf("write cut by reset answered %0d", answer));
      end
      begin
        bit [31:0] data;
        bit [ 1:0] answer;
        u_drv.read(16'h0040, data, answer);
        if (answer != RESP_DECERR) fail($sformatf("read cut by reset answered %0d", answer));
      end
    join_none
    @(posedge clk);
    rst <= 1'b0;
    fork
      u_drv.write(16'h0054, 32'h0000_00D5, 4'hF, resp);
      u_drv.read(16'h00F0, value, status[1:0]);
    join
    if (first_write_cycle != reset_end_cycle || first_read_cycle != reset_end_cycle)
      fail($sformatf("write in cycle %0d and read in cycle %0d after a reset that ended in %0d",
                     first_write_cycle, first_read_cycle, reset_end_cycle));
    if (resp != RESP_OKAY) fail($sformatf("write after the third reset answered %0d", resp));
    if (status[1:0] != RESP_OKAY || value != 32'h5654524E)
      fail($sformatf("read after the third reset gave %h, response %0d", value, status[1:0]));
    u_drv.read_expect(16'h0050, shadow[20], '1);
    u_drv.read_expect(16'h0054, 32'hD5, '1);
    finish("");
  end

  initial begin
    #(10 * WATCHDOG_CYCLES);
    finish("watchdog expired");
  end

endmodule
