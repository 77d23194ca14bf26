// Reset of each instance alone with no traffic, then an access on every port in the first cycle after it.
module vtr_top_reset_ports_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  localparam int INIT_CYCLES = 16384;  // the sweep ends within this, by the specification
  localparam int KINDS = 4;  // first-cycle accesses, one kind per reset

  // ==========================================================================
  // PORT MONITOR
  // ==========================================================================

  // Per instance: reset edges seen in a row, and the first cycle since the
  // last reset in which the block issued on the host port or the transmit
  // stream, or raised the receive stream's ready
  bit active;
  int reset_edges[2];
  longint first_issue[2] = '{-1, -1};
  string first_what[2];
  bit first_write[2];  // register write and read on the port in the first cycle
  bit first_read[2];
  longint rx_offered[2];  // first cycle with a receive beat offered

  function automatic void watch(int end_index, bit rst, bit lite_write, bit lite_read, bit awvalid,
                                bit wvalid, bit arvalid, bit tx_tvalid, bit rx_tvalid,
                                bit rx_tready);
    if (!rst && reset_edges[end_index] >= 1) begin
      first_write[end_index] = lite_write;
      first_read[end_index] = lite_read;
      rx_offered[end_index] = -1;
    end
    if (!rst && rx_tvalid && rx_offered[end_index] < 0) rx_offered[end_index] = env.cycle;
    if (rst) begin
      reset_edges[end_index]++;
      first_issue[end_index] = -1;
      return;
    end
    reset_edges[end_index] = 0;
    if (first_issue[end_index] >= 0) return;
    if (awvalid || wvalid || arvalid || tx_tvalid || rx_tready) begin
      first_issue[end_index] = env.cycle;
      first_what[end_index] = $sformatf(
          "awvalid %0b wvalid %0b arvalid %0b tx tvalid %0b rx tready %0b",
          awvalid,
          wvalid,
          arvalid,
          tx_tvalid,
          rx_tready
      );
    end
  endfunction

  always @(posedge env.clk) if (active) begin
    watch(0, env.rst_a, env.u_a.axil_awvalid || env.u_a.axil_wvalid, env.u_a.axil_arvalid,
          env.u_a.axi_awvalid, env.u_a.axi_wvalid, env.u_a.axi_arvalid, env.a_tx_tvalid,
          env.a_rx_tvalid, env.a_rx_tready);
    watch(1, env.rst_b, env.u_b.axil_awvalid || env.u_b.axil_wvalid, env.u_b.axil_arvalid,
          env.u_b.axi_awvalid, env.u_b.axi_wvalid, env.u_b.axi_arvalid, env.b_tx_tvalid,
          env.b_rx_tvalid, env.b_rx_tready);
  end

  // ==========================================================================
  // STEPS
  // ==========================================================================

  task automatic lite_write(int end_index, bit [15:0] addr, bit [31:0] data, output bit [1:0] resp);
    env.reg_write_strobe(end_index, addr, data, 4'hF, resp);
  endtask

  task automatic lite_read(int end_index, bit [15:0] addr, output bit [31:0] data,
                           output bit [1:0] resp);
    if (end_index == 0) env.u_a.u_lite.read(addr, data, resp);
    else env.u_b.u_lite.read(addr, data, resp);
  endtask

  // A write and a read queued at once, so both are on the port in the next
  // cycle; a reset in that cycle must cut both
  task automatic cut_pair(int end_index, bit [15:0] write_addr, bit [15:0] read_addr);
    fork
      begin
        bit [1:0] resp;
        lite_write(end_index, write_addr, 32'h0000_0001, resp);
        if (resp != RESP_DECERR)
          env.fail($sformatf(
                   "end %0d: write of %h in reset was answered %0d", end_index, write_addr, resp));
      end
      begin
        bit [31:0] value;
        bit [ 1:0] resp;
        lite_read(end_index, read_addr, value, resp);
        if (resp != RESP_DECERR)
          env.fail($sformatf(
                   "end %0d: read of %h in reset was answered %0d", end_index, read_addr, resp));
      end
    join_none
  endtask

  // Polls STATUS until INIT_DONE, within the sweep's bound. Returns the start
  // cycle of the last read that found the sweep still running.
  task automatic wait_sweep(int end_index, longint released, output longint running);
    bit [31:0] status;
    longint started;
    running = released;
    do begin
      started = env.cycle;
      env.reg_read(end_index, REG_STATUS, status);
      if (status[0]) break;
      running = started;
      if (started > released + INIT_CYCLES + 1) begin
        env.fail($sformatf(
                 "end %0d: INIT_DONE clear %0d cycles after reset", end_index, started - released));
        return;
      end
    end while (1);
  endtask

  // The receive counters of one instance against the drops expected since
  // its reset
  task automatic expect_drops(int end_index, longint unsigned expected[DROP_CAUSES]);
    longint unsigned value;
    longint unsigned frames;
    frames = 0;
    foreach (expected[index]) frames += expected[index];
    env.counter(end_index, STAT_RX_FRAMES, value);
    if (value != frames)
      env.fail($sformatf("end %0d: RX_FRAMES %0d, expected %0d", end_index, value, frames));
    for (int index = 0; index < DROP_CAUSES; index++) begin
      env.drop_counter(end_index, index, value);
      if (value != expected[index])
        env.fail($sformatf(
                 "end %0d: drop cause %0d counts %0d, expected %0d",
                 end_index,
                 index,
                 value,
                 expected[index]
                 ));
    end
  endtask

  task automatic wait_link_idle(int end_index);
    longint deadline;
    deadline = env.cycle + 2 * INIT_CYCLES;
    while (!(end_index == 0 ? env.u_link.ba.idle() : env.u_link.ab.idle())) begin
      if (env.cycle > deadline) begin
        env.fail($sformatf("end %0d: the frame offered at reset was never taken", end_index));
        return;
      end
      @(posedge env.clk);
    end
    repeat (2000) @(posedge env.clk);
  endtask

  function automatic bit [15:0] doorbell(int end_index);
    return end_index == 0 ? REG_RQ_DOORBELL : REG_SQ_DOORBELL;
  endfunction

  // One reset of one instance, held for the given cycles, with accesses cut
  // by it, a frame waiting on its receive stream, and one kind of access on
  // the register port in the first cycle after it
  task automatic reset_alone(int end_index, int hold, int kind, vtr_frame frame);
    bit [15:0] write_addr;
    bit [31:0] write_data;
    bit [ 1:0] write_expected;
    bit [15:0] read_addr;
    bit [31:0] read_expected;
    bit [31:0] read_mask;
    bit [31:0] value;
    bit [47:0] mac;
    longint released;
    longint running;
    longint unsigned count;
    longint unsigned drops[DROP_CAUSES];

    case (kind)
      0: begin
        mac = env.end_mac(end_index);
        write_addr = REG_MAC_LO;
        write_data = mac[31:0];
        write_expected = RESP_OKAY;
        read_addr = REG_ID;
        read_expected = 32'h5654_524E;
        read_mask = '1;
      end
      1: begin
        write_addr = doorbell(end_index);
        write_data = {12'd10, 4'h0, 16'd1};
        write_expected = RESP_SLVERR;
        read_addr = REG_UDP_PORT;
        read_expected = 32'h0000_12B8;
        read_mask = '1;
      end
      2: begin
        write_addr = REG_CMD_OPCODE;
        write_data = {24'h0, CMD_CQ_CREATE};
        write_expected = RESP_SLVERR;
        read_addr = REG_STATUS;
        read_expected = 32'h0;
        read_mask = 32'h1;
      end
      default: begin
        write_addr = REG_CQ_DOORBELL;
        write_data = {10'd0, 1'b0, 1'b1, 4'h0, 16'd0};
        write_expected = RESP_SLVERR;
        read_addr = REG_CONTROL;
        read_expected = 32'h0;
        read_mask = '1;
      end
    endcase

    // A register that the reset must bring back
    env.reg_write(end_index, REG_UDP_PORT, 32'h0000_4000);

    // Reset, with a frame waiting and register accesses cut at its edges
    env.set_reset(end_index, 1'b1);
    if (end_index == 0) env.u_link.ba.inject(frame);
    else env.u_link.ab.inject(frame);
    cut_pair(end_index, REG_IP4, REG_ID);
    repeat (hold - 1) @(posedge env.clk);
    if (hold > 1) cut_pair(end_index, doorbell(end_index), REG_STATUS);
    @(posedge env.clk);
    env.tx_base[end_index] = end_index == 0 ? env.u_link.ab.frames_in : env.u_link.ba.frames_in;

    // The first cycle after reset
    env.set_reset(end_index, 1'b0);
    released = env.cycle;
    fork
      begin
        bit [1:0] resp;
        lite_write(end_index, write_addr, write_data, resp);
        if (resp != write_expected)
          env.fail($sformatf(
                   "end %0d: write of %h to %h in the first cycle after reset answered %0d, expected %0d",
                   end_index,
                   write_data,
                   write_addr,
                   resp,
                   write_expected
                   ));
      end
      begin
        bit [1:0] resp;
        lite_read(end_index, read_addr, value, resp);
        if (resp != RESP_OKAY || (value & read_mask) != (read_expected & read_mask))
          env.fail($sformatf(
                   "end %0d: read of %h in the first cycle after reset gave %h, response %0d, expected %h",
                   end_index,
                   read_addr,
                   value,
                   resp,
                   read_expected
                   ));
      end
    join
    if (!first_write[end_index] || !first_read[end_index])
      env.fail($sformatf("end %0d: bench fault, write %0b and read %0b on the port in the first cycle",
                         end_index, first_write[end_index], first_read[end_index]));
    env.model.reset_end(end_index);

    // Nothing leaves or enters until the sweep ends
    wait_sweep(end_index, released, running);
    if (first_issue[end_index] >= 0 && first_issue[end_index] < running)
      env.fail($sformatf(
               "end %0d: %s at cycle %0d after reset, while INIT_DONE was still clear at cycle %0d",
               end_index,
               first_what[end_index],
               first_issue[end_index] - released,
               running - released
               ));
    env.note($sformatf(
             "end %0d: reset of %0d cycles, first-cycle access %0d, receive beat offered at %0d, sweep running at %0d, first issue at %0d (%s)",
             end_index,
             hold,
             kind,
             rx_offered[end_index] - released,
             running - released,
             first_issue[end_index] - released,
             first_what[end_index]
             ));

    // What the first-cycle accesses left behind
    case (kind)
      0: env.reg_expect(end_index, REG_MAC_LO, write_data, '1);
      2: env.reg_expect(end_index, REG_CMD_STATUS, {16'h0, CMD_CQ_CREATE, ERR_INITIALIZING},
                        32'h8000_FFFF);
      default: ;
    endcase
    env.reg_expect(end_index, REG_IP4, 32'h0, '1);
    env.reg_expect(end_index, REG_CONTROL, 32'h0, '1);
    env.counter(end_index, STAT_DOORBELL_ERRORS, count);
    if (count != 0)
      env.fail($sformatf("end %0d: DOORBELL_ERRORS %0d after doorbells in reset and in the sweep",
                         end_index, count));

    // The waiting frame is taken after the sweep and fails the cleared MAC
    // address, and again with the addresses programmed it finds no connection
    drops = '{default: 0};
    wait_link_idle(end_index);
    drops[DROP_DST_MAC] = 1;
    expect_drops(end_index, drops);
    env.program_globals(end_index);
    if (end_index == 0) env.u_link.ba.inject(frame);
    else env.u_link.ab.inject(frame);
    wait_link_idle(end_index);
    drops[DROP_UNKNOWN_CONN] = 1;
    expect_drops(end_index, drops);
    env.check_tx_count(end_index);
  endtask

  task automatic traffic(int index, int messages);
    for (int step = 0; step < messages; step++)
    for (int side = 0; side < 2; side++)
    void'(env.transfer(side, index, 8'(1 + (step + side) % 3), env.rng.range(64, 12000), 1));
    env.ring_both(0, index);
    env.ring_both(1, index);
  endtask

  // ==========================================================================
  // TEST
  // ==========================================================================

  initial if (test_chosen("top_reset_ports")) begin
    vtr_frame frames[2];

    active = 1;
    env.start();
    env.keep_frames = 1;
    env.basic_setup(0, 64'h0100_0000);
    env.conn_pair(env.default_conn(10, 10));
    traffic(10, 3);
    env.wait_quiet(1000000);
    for (int end_index = 0; end_index < 2; end_index++) begin
      if (env.sent[end_index].size() == 0) begin
        env.fail($sformatf("end %0d sent nothing", end_index));
        env.finish();
      end
      frames[end_index] = env.sent[end_index][env.sent[end_index].size()-1].copy();
    end
    env.keep_frames = 0;

    // Each instance in turn, the other idle, every kind of first-cycle access,
    // one reset held for a single cycle
    for (int end_index = 1; end_index >= 0; end_index--)
    for (int kind = 0; kind < KINDS; kind++)
    reset_alone(end_index, kind == 1 ? 1 : env.rng.range(2, 64), kind, frames[1-end_index]);

    // Both work again from a fresh setup
    env.basic_setup(0, 64'h0100_0000);
    env.conn_pair(env.default_conn(20, 20));
    env.conn_pair(env.default_conn(21, 21));
    traffic(20, 4);
    traffic(21, 4);
    env.wait_quiet(2000000);
    env.end_checks();
    env.finish();
  end

endmodule
