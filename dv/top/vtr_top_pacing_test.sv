// Paced connections end to end: release and port lateness, each connection's rate and peak.
module vtr_top_pacing_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  localparam int FIRST_CONN = 50;
  localparam int BURST_PACKETS = 4;
  localparam int PAYLOAD_BYTES = 1024;  // 1 KiB MTU
  localparam int FRAME_BYTES = 1118;  // payload at byte 90, 4-byte trailer
  localparam longint SETTLE_CYCLES = 40000;  // start-up, reported on its own
  localparam real TOLERANCE = 0.001;
  localparam int PEAK_TOLERANCE = 16;  // cycles of the leaky bucket at the release
  localparam real BYTES_PER_GBPS = 0.375;  // bytes per cycle for 1 Gb/s at 333 MHz
  localparam real UNIT = 16777216.0;  // 8.24 fixed point

  // Data frames instance A sends, by connection: cycle of the first beat and bytes
  longint now;
  bit in_frame;
  bit data_frame;
  int frame_conn;
  int frame_bytes;
  longint frame_start;
  longint beats[int][$];
  int sizes[int][$];

  function automatic int keep_count(bit [63:0] keep);
    int count = 0;
    for (int lane = 0; lane < 64; lane++) count += keep[lane];
    return count;
  endfunction

  // The transport header follows a 14-byte Ethernet header and a 20-byte
  // IPv4 or 40-byte IPv6 header and an 8-byte UDP header, so its opcode
  // and connection number are in the first beat
  always @(posedge env.clk) begin
    now++;
    if (env.a_tx_tvalid && env.a_tx_tready) begin
      if (!in_frame) begin
        int header;
        header = {env.a_tx_tdata[8*12+:8], env.a_tx_tdata[8*13+:8]} == 16'h86DD ? 62 : 42;
        data_frame = env.a_tx_tdata[8*header+:8] != OPC_ACK;
        frame_conn = int'({env.a_tx_tdata[8*(header+6)+:4], env.a_tx_tdata[8*(header+7)+:8]});
        frame_start = now;
        frame_bytes = 0;
      end
      frame_bytes += keep_count(env.a_tx_tkeep);
      in_frame = !env.a_tx_tlast;
      if (env.a_tx_tlast && data_frame) begin
        beats[frame_conn].push_back(frame_start);
        sizes[frame_conn].push_back(frame_bytes);
      end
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

  task automatic report_ports(string when, longint unsigned release_max, longint unsigned port_max);
    longint unsigned port[8];
    for (int bin = 0; bin < 8; bin++) env.counter(0, STAT_PORT_LATE_BIN0 + 16'(8 * bin), port[bin]);
    $display(
        "MEASURE top_pacing: %s release lateness at most %0d cycles, port lateness at most %0d cycles, port bins %0d %0d %0d %0d %0d %0d %0d %0d (make test)",
        when, release_max, port_max, port[0], port[1], port[2], port[3], port[4], port[5], port[6],
        port[7]);
  endtask

  initial if (test_chosen("top_pacing")) begin
    conn_cfg_t cfg;
    longint unsigned late[8];
    longint unsigned release_max[2];
    longint unsigned port_max[2];
    longint unsigned margin_start;
    longint unsigned margin_end;
    longint window;
    longint ring_cycle[];
    real average[];
    real peak[];
    real total;
    real low_gbps;
    real spread;
    real worst;
    int conn_count;
    int longest;
    int passed;
    int outside;
    int undecided;
    int bucket_faults;
    int fewest;
    int most;
    bit verbose;
    longint unsigned retransmits;
    longint unsigned source_va;
    longint unsigned sink_va;

    // Averages spread evenly from a lowest rate to spread times it, summing
    // to the total, with peaks a quarter above them and bursts of four
    // packets. The defaults are the pacing target's load. The RTO is near
    // its largest, because a slow connection's burst of four packets does
    // not reach ACK_COALESCE, so the peer's ACK waits for the next burst,
    // and a timeout would resend frames that the rate check counts.
    if (!$value$plusargs("pacing_conns=%d", conn_count)) conn_count = 1024;
    if (!$value$plusargs("pacing_gbps=%f", total)) total = 90.0;
    if (!$value$plusargs("pacing_spread=%f", spread)) spread = 8.0;
    if (!$value$plusargs("pacing_window=%d", window)) window = 2000000;
    verbose = $test$plusargs("pacing_verbose");
    low_gbps = 2.0 * total / (real'(conn_count) * (1.0 + spread));
    ring_cycle = new[conn_count];
    average = new[conn_count];
    peak = new[conn_count];

    env.start();
    env.basic_setup(1, 64'h0800_0000);

    // Programmed rates, and one WRITE a connection long enough for the
    // whole window and some more, in whole bursts
    longest = 0;
    total = 0.0;
    for (int conn = 0; conn < conn_count; conn++) begin
      real gbps;
      int bursts;
      gbps = low_gbps * (1.0 + (spread - 1.0) * real'(conn) / real'(conn_count > 1 ? conn_count - 1 : 1));
      cfg = env.default_conn(FIRST_CONN + conn, FIRST_CONN + conn);
      cfg.mtu_code = 0;
      cfg.rto = 1000000;
      cfg.average = 32'($rtoi(gbps * BYTES_PER_GBPS * UNIT));
      cfg.peak = cfg.average + cfg.average / 4;
      cfg.burst = 32'(BURST_PACKETS * PAYLOAD_BYTES);
      average[conn] = real'(cfg.average) / UNIT;
      peak[conn] = real'(cfg.peak) / UNIT;
      total += average[conn] / BYTES_PER_GBPS;
      env.conn_pair(cfg);
      bursts = $rtoi(average[conn] * real'(SETTLE_CYCLES + window + 20000) / real'(BURST_PACKETS * FRAME_BYTES)) + 3;
      if (bursts * BURST_PACKETS * PAYLOAD_BYTES > longest) longest = bursts * BURST_PACKETS * PAYLOAD_BYTES;
    end
    $display(
        "MEASURE top_pacing: %0d connections, averages %0.4f to %0.4f Gb/s, %0.3f Gb/s in all, peaks a quarter above (make test)",
        conn_count, average[0] / BYTES_PER_GBPS, average[conn_count-1] / BYTES_PER_GBPS, total);

    // Every connection reads the same source bytes, so that host memory
    // stays small, and writes a sink of its own, which is left unfilled.
    // Sinks cannot be shared, because the write fence check needs the last
    // write of each byte.
    source_va = env.buffer(0, longest, 1);
    sink_va = env.data_va[1];
    for (int conn = 0; conn < conn_count; conn++) begin
      int bursts;
      int length;
      bursts = $rtoi(average[conn] * real'(SETTLE_CYCLES + window + 20000) / real'(BURST_PACKETS * FRAME_BYTES)) + 3;
      length = bursts * BURST_PACKETS * PAYLOAD_BYTES;
      void'(env.post(0, FIRST_CONN + conn, DESC_WRITE, source_va, env.data_key[0], sink_va, env.data_key[1],
                     length, 1));
      sink_va += 64'(length + 64);
    end
    if (sink_va > env.data_end[1]) env.fail("the sinks do not fit in the region");
    for (int conn = 0; conn < conn_count; conn++) begin
      ring_cycle[conn] = now;
      env.ring_sq(0, FIRST_CONN + conn);
    end

    // Lateness over the start-up and then over the whole run. The statistics
    // are never cleared, so that the counter checks at the end still hold.
    repeat (SETTLE_CYCLES) @(posedge env.clk);
    read_lateness(late, release_max[0], port_max[0]);
    report_ports("start-up", release_max[0], port_max[0]);
    // The model's quiet check walks every connection, so it is polled
    // sparsely until the end is near
    for (longint waited = 0; waited < 4 * window && !env.model.quiet(); waited += 1000)
      repeat (1000) @(posedge env.clk);
    env.wait_quiet(2000000);
    read_lateness(late, release_max[1], port_max[1]);
    report_ports("whole run", release_max[1], port_max[1]);
    env.counter(0, STAT_TX_RETRANSMITS, retransmits);
    $display("MEASURE top_pacing: release lateness at most %0d cycles (target 16), %0d releases more than 16 cycles late, %0d connections, %0d retransmissions (make test)",
             release_max[1], late[5] + late[6] + late[7], conn_count, retransmits);
    if (late[5] + late[6] + late[7] != 0 || release_max[1] > 16)
      env.fail($sformatf("%0d releases more than 16 cycles late, the latest by %0d",
                         late[5] + late[6] + late[7], release_max[1]));

    // The release is not seen at the ports. It is never before its ideal
    // departure nor after its frame's first beat, and port lateness is the
    // first beat less the ideal departure, so each release lies within the
    // port maximum before its first beat. The first release also comes at
    // least 16 cycles after the doorbell. The rate over whole
    // bursts at the release, from the first packet to the first packet of
    // the last burst, is bounded from the first beats by those margins.
    worst = 0.0;
    passed = 0;
    outside = 0;
    undecided = 0;
    bucket_faults = 0;
    fewest = 0;
    most = 0;
    for (int conn = 0; conn < conn_count; conn++) begin
      int number;
      int last;
      longint bytes;
      longint earliest;
      real span;
      real rate;
      real low;
      real high;
      real theoretical;
      number = FIRST_CONN + conn;
      if (!beats.exists(number)) begin
        env.fail($sformatf("connection %0d sent nothing", number));
        continue;
      end
      last = (beats[number].size() / BURST_PACKETS - 1) * BURST_PACKETS;
      if (last < BURST_PACKETS) begin
        env.fail($sformatf("connection %0d sent no two whole bursts", number));
        continue;
      end
      if (fewest == 0 || last < fewest) fewest = last;
      if (last > most) most = last;
      bytes = 0;
      for (int packet = 0; packet < last; packet++) bytes += sizes[number][packet];
      margin_start = port_max[1];
      margin_end = port_max[1];
      earliest = beats[number][0] - longint'(margin_start);
      if (earliest < ring_cycle[conn] + 16) earliest = ring_cycle[conn] + 16;
      span = real'(beats[number][last] - beats[number][0]);
      rate = real'(bytes) / span;
      low = real'(bytes) / real'(beats[number][last] - earliest);
      high = real'(bytes) / (span - real'(margin_end));
      if ((rate / average[conn] - 1.0) > worst) worst = rate / average[conn] - 1.0;
      if ((1.0 - rate / average[conn]) > worst) worst = 1.0 - rate / average[conn];
      if (verbose)
        $display(
            "MEASURE top_pacing: connection %0d %0d packets over %0d cycles, %0.6f bytes per cycle at the port, %0.6f to %0.6f at the release, programmed %0.6f",
            number, last, $rtoi(span), rate, low, high, average[conn]);
      if (high < (1.0 - TOLERANCE) * average[conn] || low > (1.0 + TOLERANCE) * average[conn]) begin
        if (outside++ < 8)
          env.fail($sformatf(
                   "connection %0d: rate at the release %0.6f to %0.6f bytes per cycle, outside 0.1%% of the programmed %0.6f",
                   number,
                   low,
                   high,
                   average[conn]
                   ));
      end else if (low < (1.0 - TOLERANCE) * average[conn] || high > (1.0 + TOLERANCE) * average[conn]) begin
        if (undecided++ < 8)
          env.fail($sformatf(
                   "connection %0d: the port lateness leaves the rate at the release between %0.6f and %0.6f, too wide to check against %0.6f within 0.1%%",
                   number,
                   low,
                   high,
                   average[conn]
                   ));
      end else passed++;

      // A release of L bytes at t conforms when t >= T - 16, and T becomes
      // max(t, T) + L / peak. A first beat is up to the port maximum after
      // its release, so a conforming release stream also conforms at the
      // port with that maximum added to the tolerance, and a first beat
      // that does not shows a release above the peak.
      theoretical = real'(beats[number][0]);
      foreach (beats[number][packet]) begin
        real at;
        real slack;
        at = real'(beats[number][packet]);
        slack = real'(PEAK_TOLERANCE + port_max[1]);
        if (at < theoretical - slack) begin
          if (bucket_faults++ < 8)
            env.fail($sformatf(
                     "connection %0d: packet %0d at cycle %0d, %0.1f cycles ahead of the peak's leaky bucket with every margin",
                     number,
                     packet,
                     beats[number][packet],
                     theoretical - at
                     ));
        end
        theoretical = (at > theoretical ? at : theoretical) + real'(sizes[number][packet]) / peak[conn];
      end
    end
    $display(
        "MEASURE top_pacing: rate at the release within 0.1%% on %0d of %0d connections, outside on %0d, undecided on %0d, over %0d to %0d packets each (make test)",
        passed, conn_count, outside, undecided, fewest, most);
    $display(
        "MEASURE top_pacing: largest rate error at the port %0.4f%%, tolerance at the release %0.1f%%, %0d first beats ahead of the peak (make test)",
        100.0 * worst, 100.0 * TOLERANCE, bucket_faults);
    if (outside > 8) env.fail($sformatf("%0d connections outside 0.1%% in all", outside));
    if (undecided > 8) env.fail($sformatf("%0d connections undecided in all", undecided));
    if (bucket_faults > 8) env.fail($sformatf("%0d first beats ahead of the peak in all", bucket_faults));
    env.end_checks();
    env.finish();
  end

endmodule
