// CONTROL.ENABLE clear holds every release, from reset and in mid-traffic.
module vtr_top_enable_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  localparam int IDLE_CONN = 70;
  localparam int BUSY_CONN = 71;
  localparam longint HOLD = 20000;  // cycles watched with ENABLE clear
  localparam int STARTED = 16;  // frames of the long WRITE sent before the clear

  // Frames released before the clear may still be built and sent: one host
  // read for the payload and the 48 KiB staging buffer at line rate take
  // about 1,700 cycles, so the check starts after this many.
  localparam longint DRAIN = 3000;

  // Releases of instance A, watched at the pacer's release and report
  // handshakes inside the design. The pacer samples ENABLE into a register,
  // so an offer first raised in the cycle after ENABLE is seen clear is a
  // release made while it was clear. An offer raised before stays up until
  // it is taken, and that release counts as made before the clear.
  bit enable_seen;
  bit offer_held;
  int unreported;  // releases made and not yet reported
  int made_while_clear;
  longint first_while_clear;

  always @(posedge env.clk) begin
    if (env.rst_a) begin
      enable_seen = 1'b0;
      offer_held = 1'b0;
      unreported = 0;
    end else begin
      if (env.u_a.u_dut.release_valid && !offer_held && !enable_seen) begin
        if (made_while_clear == 0) first_while_clear = env.cycle;
        made_while_clear++;
      end
      if (env.u_a.u_dut.release_valid && env.u_a.u_dut.release_ready) unreported++;
      if (env.u_a.u_dut.report_valid && env.u_a.u_dut.report_ready) unreported--;
      offer_held = env.u_a.u_dut.release_valid && !env.u_a.u_dut.release_ready;
      enable_seen = env.u_a.u_dut.cfg_enable;
    end
  end

  // Data frames that end sent toward one connection number after a cycle
  function automatic int data_after(bit [23:0] number, longint after);
    int count;
    count = 0;
    foreach (env.sent[0][index]) begin
      vtr_hdr_t header;
      int payload_offset;
      int payload_length;
      if (env.sent[0][index].cycle <= after) continue;
      if (parse_frame(env.sent[0][index], header, payload_offset, payload_length) != PARSE_OK)
        continue;
      if (header.opcode != OPC_ACK && header.dconn == number) count++;
    end
    return count;
  endfunction

  // Releases that sent data, from the lateness histogram of instance A
  task automatic releases(output longint unsigned total);
    longint unsigned value;
    total = 0;
    for (int bin = 0; bin < 8; bin++) begin
      env.counter(0, STAT_RELEASE_LATE_BIN0 + 16'(8 * bin), value);
      total += value;
    end
  endtask

  initial if (test_chosen("top_enable")) begin
    conn_cfg_t cfg;
    vtr_conn conn;
    longint cleared;
    longint unsigned at_clear;
    longint unsigned at_end;
    int late;
    int waited;
    int waiting;

    env.keep_frames = 1;
    env.start_enabled[0] = 0;
    env.start();
    env.basic_setup(0, 64'h0040_0000);
    env.reg_expect(0, REG_CONTROL, 32'h0, 32'h1);

    // ENABLE NEVER WRITTEN
    cfg = env.default_conn(IDLE_CONN, IDLE_CONN);
    cfg.mtu_code = 0;
    env.conn_pair(cfg);
    conn = env.conn_at(0, IDLE_CONN);
    void'(env.transfer(0, IDLE_CONN, DESC_WRITE, 3000, 1));
    env.ring_both(0, IDLE_CONN);
    repeat (int'(HOLD)) @(posedge env.clk);
    late = data_after(conn.remote_number, 0);
    if (late != 0)
      env.fail($sformatf("%0d data frames left with ENABLE never written since reset", late));
    releases(at_end);
    if (at_end != 0) env.fail($sformatf("%0d releases with ENABLE never written since reset", at_end));

    // The WRITE posted meanwhile leaves once ENABLE is set
    env.reg_write(0, REG_CONTROL, 32'h1);
    env.wait_quiet(300000);
    if (data_after(conn.remote_number, 0) == 0) env.fail("nothing was sent after ENABLE was set");

    // CLEARED IN MID-TRAFFIC
    cfg = env.default_conn(BUSY_CONN, BUSY_CONN);
    cfg.mtu_code = 0;
    env.conn_pair(cfg);
    conn = env.conn_at(0, BUSY_CONN);
    void'(env.transfer(0, BUSY_CONN, DESC_WRITE, 256 * 1024, 1));
    env.ring_both(0, BUSY_CONN);
    waited = 0;
    while (data_after(conn.remote_number, 0) < STARTED && waited < 200000) begin
      repeat (10) @(posedge env.clk);
      waited += 10;
    end
    if (data_after(conn.remote_number, 0) < STARTED) env.fail("the long WRITE did not start");
    env.reg_write(0, REG_CONTROL, 32'h0);
    cleared = env.cycle;
    waiting = unreported;
    env.note($sformatf("ENABLE cleared with %0d frames of the long WRITE sent, %0d releases unreported",
                       data_after(conn.remote_number, 0), waiting));

    // Releases made before the clear are counted when they are reported,
    // which can wait for a page walk of an earlier packet, so the histogram
    // is read once all of them are reported and the count has settled
    waited = 0;
    while (unreported > 0 && waited < DRAIN) begin
      @(posedge env.clk);
      waited++;
    end
    if (unreported > 0)
      env.fail($sformatf("%0d releases still unreported %0d cycles after the clear", unreported, waited));
    repeat (4) @(posedge env.clk);
    releases(at_clear);
    env.note($sformatf("%0d releases made before the clear reported in %0d cycles after it",
                       waiting, waited));

    // A second WRITE posted while ENABLE is clear
    void'(env.transfer(0, BUSY_CONN, DESC_WRITE, 5000, 1));
    env.ring_both(0, BUSY_CONN);
    repeat (int'(DRAIN + HOLD)) @(posedge env.clk);

    // No release while ENABLE is clear, and none counted after the read
    // although frames released before the clear may still leave
    if (made_while_clear != 0)
      env.fail($sformatf("%0d releases made while ENABLE was clear, the first in cycle %0d",
                         made_while_clear, first_while_clear));
    releases(at_end);
    if (at_end != at_clear)
      env.fail($sformatf("%0d releases counted while ENABLE was clear", at_end - at_clear));
    late = data_after(conn.remote_number, cleared + DRAIN);
    if (late != 0)
      env.fail($sformatf(
               "%0d data frames left from %0d to %0d cycles after the B response that cleared ENABLE",
               late,
               DRAIN,
               DRAIN + HOLD
               ));

    // Both WRITEs complete once it is set again
    env.reg_write(0, REG_CONTROL, 32'h1);
    env.wait_quiet(2000000);
    env.end_checks();
    env.finish();
  end

endmodule
