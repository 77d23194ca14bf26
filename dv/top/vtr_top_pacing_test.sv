// Paced connections end to end: release and port lateness, and each connection's rate.
module vtr_top_pacing_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  localparam int CONNS = 64;
  localparam int FIRST_CONN = 50;
  localparam int BURST_PACKETS = 4;
  localparam int PAYLOAD_BYTES = 1024;  // 1 KiB MTU
  localparam int FRAME_BYTES = 1118;  // payload at byte 90, 4-byte trailer
  localparam longint SETTLE_CYCLES = 40000;  // start-up, before the statistics are cleared
  localparam longint WINDOW_CYCLES = 1200000;
  localparam real TOLERANCE = 0.001;
  localparam real BYTES_PER_GBPS = 0.375;  // bytes per cycle for 1 Gb/s at 333 MHz

  // First beat of every frame instance A sends, in stream order
  longint now;
  longint first_beats[$];
  bit in_frame;

  always @(posedge env.clk) begin
    now++;
    if (env.a_tx_tvalid && env.a_tx_tready) begin
      if (!in_frame) first_beats.push_back(now);
      in_frame = !env.a_tx_tlast;
    end
  end

  task automatic read_lateness(output longint unsigned late[8], output longint unsigned release_max,
                               output longint unsigned port_max);
    release_max = 0;
    port_max = 0;
    for (int bin = 0; bin < 8; bin++)
    env.counter(0, STAT_RELEASE_LATE_BIN0 + 16'(8 * bin), late[bin]);
    env.reg_read(0, STAT_RELEASE_LATE_MAX, release_max[31:0]);
    env.reg_read(0, STAT_PORT_LATE_MAX, port_max[31:0]);
  endtask

  initial if (test_chosen("top_pacing")) begin
    conn_cfg_t cfg;
    longint unsigned late[8];
    longint unsigned release_max[2];
    longint unsigned port_max[2];
    longint clear_cycle;
    real average[CONNS];
    real worst;
    longint cycles[int][$];
    int sizes[int][$];

    env.keep_frames = 1;
    env.start();
    env.basic_setup(1, 64'h0200_0000);

    // Averages from 0.1 to 1.99 Gb/s, 66.9 Gb/s in all, and peaks a quarter
    // above them (83.6 Gb/s in all), bursts of four packets
    for (int conn = 0; conn < CONNS; conn++) begin
      real gbps;
      real frame_bytes;
      int bursts;
      cfg = env.default_conn(FIRST_CONN + conn, FIRST_CONN + conn);
      cfg.mtu_code = 0;
      gbps = 0.1 + 0.03 * real'(conn);
      cfg.average = 32'($rtoi(gbps * BYTES_PER_GBPS * 16777216.0));
      cfg.peak = cfg.average + cfg.average / 4;
      cfg.burst = 32'(BURST_PACKETS * PAYLOAD_BYTES);
      average[conn] = real'(cfg.average) / 16777216.0;
      env.conn_pair(cfg);

      // Work for the whole window and some more, in whole bursts
      frame_bytes = average[conn] * real'(SETTLE_CYCLES + WINDOW_CYCLES + 20000);
      bursts = $rtoi(frame_bytes / real'(BURST_PACKETS * FRAME_BYTES)) + 3;
      void'(env.transfer(0, FIRST_CONN + conn, DESC_WRITE, bursts * BURST_PACKETS * PAYLOAD_BYTES, 1));
    end
    for (int conn = 0; conn < CONNS; conn++) env.ring_both(0, FIRST_CONN + conn);

    // Start-up lateness, then clear so the maximums cover the window alone
    repeat (SETTLE_CYCLES) @(posedge env.clk);
    read_lateness(late, release_max[0], port_max[0]);
    if (late[5] + late[6] + late[7] != 0 || release_max[0] > 16)
      env.fail("a release was more than 16 cycles late during start-up");
    env.reg_write(0, REG_STATS_CONTROL, 32'h1);
    clear_cycle = now;

    env.wait_quiet(6000000);
    read_lateness(late, release_max[1], port_max[1]);
    $display("MEASURE top_pacing: release lateness at most %0d cycles (target 16), port lateness at most %0d cycles at start-up and %0d after it, %0d connections (make test)",
             release_max[0] > release_max[1] ? release_max[0] : release_max[1], port_max[0], port_max[1],
             CONNS);
    if (late[5] + late[6] + late[7] != 0 || release_max[1] > 16)
      env.fail("a release was more than 16 cycles late");

    // Data frames of each connection with the cycle of their first beat
    if (first_beats.size() != env.sent[0].size())
      env.fail($sformatf("%0d first beats seen for %0d frames", first_beats.size(), env.sent[0].size()));
    foreach (env.sent[0][index]) begin
      vtr_hdr_t header;
      int payload_offset;
      int payload_length;
      if (index >= first_beats.size()) break;
      if (parse_frame(env.sent[0][index], header, payload_offset, payload_length) != PARSE_OK)
        continue;
      if (header.opcode == OPC_ACK) continue;
      cycles[int'(header.dconn[11:0]) - FIRST_CONN].push_back(first_beats[index]);
      sizes[int'(header.dconn[11:0]) - FIRST_CONN].push_back(env.sent[0][index].size());
    end

    // A release is never before its ideal departure nor after its frame's
    // first beat, and port lateness is the first beat less the ideal
    // departure, so each release lies within the window's port maximum
    // before its first beat. The rate over whole bursts at the release is
    // bounded from the first beats by that margin at both ends.
    worst = 0.0;
    for (int conn = 0; conn < CONNS; conn++) begin
      int first;
      int last;
      longint bytes;
      real span;
      real rate;
      real low;
      real high;
      if (!cycles.exists(conn)) begin
        env.fail($sformatf("connection %0d sent nothing", FIRST_CONN + conn));
        continue;
      end
      first = 0;
      while (first < cycles[conn].size() && cycles[conn][first] <= clear_cycle + 1) first += BURST_PACKETS;
      last = (cycles[conn].size() / BURST_PACKETS - 1) * BURST_PACKETS;
      if (last - first < BURST_PACKETS) begin
        env.fail($sformatf("connection %0d has no whole burst after the clear", FIRST_CONN + conn));
        continue;
      end
      bytes = 0;
      for (int packet = first; packet < last; packet++) bytes += sizes[conn][packet];
      span = real'(cycles[conn][last] - cycles[conn][first]);
      rate = real'(bytes) / span;
      low = real'(bytes) / (span + real'(port_max[1]));
      high = real'(bytes) / (span - real'(port_max[1]));
      if ((rate / average[conn] - 1.0) > worst) worst = rate / average[conn] - 1.0;
      if ((1.0 - rate / average[conn]) > worst) worst = 1.0 - rate / average[conn];
      $display("MEASURE top_pacing: connection %0d %0d packets over %0d cycles, %0.5f bytes per cycle at the port, %0.5f to %0.5f at the release, programmed %0.5f",
               FIRST_CONN + conn, last - first, $rtoi(span), rate, low, high, average[conn]);
      if (high < (1.0 - TOLERANCE) * average[conn] || low > (1.0 + TOLERANCE) * average[conn])
        env.fail($sformatf(
                 "connection %0d: rate at the release %0.5f to %0.5f bytes per cycle, outside 0.1%% of the programmed %0.5f",
                 FIRST_CONN + conn,
                 low,
                 high,
                 average[conn]
                 ));
      else if (low < (1.0 - TOLERANCE) * average[conn] || high > (1.0 + TOLERANCE) * average[conn])
        env.fail($sformatf(
                 "connection %0d: the port lateness leaves the rate at the release between %0.5f and %0.5f, too wide to check against %0.5f within 0.1%%",
                 FIRST_CONN + conn,
                 low,
                 high,
                 average[conn]
                 ));
    end
    $display("MEASURE top_pacing: largest rate error at the port %0.4f%%, tolerance at the release %0.1f%%",
             100.0 * worst, 100.0 * TOLERANCE);
    env.end_checks();
    env.finish();
  end

endmodule
