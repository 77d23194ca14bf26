// Paced connections end to end: release and port lateness, each connection's rate and peak.
module vtr_top_pacing_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  localparam int FIRST_CONN = 50;
  localparam int BURST_PACKETS = 4;
  localparam int PAYLOAD_BYTES = 1024;  // 1 KiB MTU
  localparam int FRAME_BYTES = 1118;  // payload at byte 90, 4-byte trailer
  localparam int STREAM_BEATS = 18;  // beats of such a frame on the stream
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

  // Releases of instance A that sent a frame, by connection: the cycle of
  // the release and the frame bytes of its report. The release is inside the
  // design, so the bench watches the pacer's release and report handshakes.
  longint release_at[int][$];
  int release_bytes[int][$];
  longint waiting_release[int];
  longint refused;  // cycles with a release offered and not taken

  function automatic int keep_count(bit [63:0] keep);
    int count = 0;
    for (int lane = 0; lane < 64; lane++) count += keep[lane];
    return count;
  endfunction

  // The transport header follows a 14-byte Ethernet header and a 20-byte
  // IPv4 or 40-byte IPv6 header and an 8-byte UDP header, so its opcode
  // and connection number are in the first beat. Handshakes seen at the
  // first edge of reset are dropped, because the ports only drive valid low
  // from that edge and Verilator starts both sides from random values.
  always @(posedge env.clk) begin
    now++;
    if (env.rst_a) begin
      in_frame = 1'b0;
    end else begin
      if (env.u_a.u_dut.release_valid && env.u_a.u_dut.release_ready)
        waiting_release[int'(env.u_a.u_dut.release_conn)] = now;
      if (env.u_a.u_dut.release_valid && !env.u_a.u_dut.release_ready) refused++;
      if (env.u_a.u_dut.report_valid && env.u_a.u_dut.report_ready && env.u_a.u_dut.report_bytes != 0 &&
          waiting_release.exists(int'(env.u_a.u_dut.report_conn))) begin
        release_at[int'(env.u_a.u_dut.report_conn)].push_back(waiting_release[int'(env.u_a.u_dut.report_conn)]);
        release_bytes[int'(env.u_a.u_dut.report_conn)].push_back(int'(env.u_a.u_dut.report_bytes));
      end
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

  // Ideal departures of every connection from its programmed rates alone,
  // starting at its first release: packet k of a burst leaves at the burst's
  // start plus k frames at the peak, and bursts of four frames start four
  // frames at the average apart. A doorbell wakes its connection only once
  // the work-queue fetch has read the descriptor, so the first releases
  // follow the fetch and not the doorbells. Reports the most departures in any
  // 1,000 cycles beside the stream's drain, and the backlog that the schedule
  // leaves at that drain, which the builder must hold as taken releases.
  task automatic report_ideal(int conn_count, real average[], real peak[], int packets[]);
    real due[$];
    real work;
    real previous;
    real backlog;
    longint free_cycle;
    longint floor_late;
    int floor_count;
    int most;
    int most_long;
    int last;
    for (int conn = 0; conn < conn_count; conn++)
    for (int packet = 0; packet < packets[conn] && release_at.exists(FIRST_CONN + conn); packet++)
    due.push_back(real'(release_at[FIRST_CONN+conn][0]) +
                  real'(packet / BURST_PACKETS) * real'(BURST_PACKETS * FRAME_BYTES) / average[conn] +
                  real'(packet % BURST_PACKETS) * real'(FRAME_BYTES) / peak[conn]);
    due.sort();
    most = 0;
    most_long = 0;
    last = 0;
    for (int first = 0; first < due.size(); first++) begin
      while (last < due.size() && due[last] < due[first] + 1000.0) last++;
      if (last - first > most) most = last - first;
    end
    last = 0;
    for (int first = 0; first < due.size(); first++) begin
      while (last < due.size() && due[last] < due[first] + 10000.0) last++;
      if (last - first > most_long) most_long = last - first;
    end
    work = 0.0;
    backlog = 0.0;
    previous = due.size() != 0 ? due[0] : 0.0;
    foreach (due[index]) begin
      work = work - (due[index] - previous);
      if (work < 0.0) work = 0.0;
      previous = due[index];
      work += real'(STREAM_BEATS);
      if (work / real'(STREAM_BEATS) > backlog) backlog = work / real'(STREAM_BEATS);
    end
    $display(
        "MEASURE top_pacing: ideal departures at most %0d in any 1,000 cycles and %0d in any 10,000, where the stream drains %0.1f and %0.1f frames of %0d bytes (one every %0d beats), leaving up to %0d released frames not yet sent (make test)",
        most, most_long, 1000.0 / real'(STREAM_BEATS), 10000.0 / real'(STREAM_BEATS), FRAME_BYTES,
        STREAM_BEATS, $rtoi(backlog));

    // A pacer that releases one connection a cycle, each at its departure
    // rounded up or in the next free cycle, is this late on this schedule
    // however its wheel is built
    free_cycle = 0;
    floor_late = 0;
    floor_count = 0;
    foreach (due[index]) begin
      longint at;
      at = longint'($ceil(due[index]));
      if (free_cycle > at) at = free_cycle;
      if (at - longint'($ceil(due[index])) > floor_late) floor_late = at - longint'($ceil(due[index]));
      if (at - longint'($ceil(due[index])) > 16) floor_count++;
      free_cycle = at + 1;
    end
    $display(
        "MEASURE top_pacing: at one release a cycle the ideal schedule alone makes releases up to %0d cycles late, %0d of them more than 16 (make test)",
        floor_late, floor_count);
  endtask

  // Most data frames whose first beat left in any 1,000 cycles
  task automatic report_drain();
    longint start[$];
    int most;
    int last;
    foreach (beats[number]) foreach (beats[number][packet]) start.push_back(beats[number][packet]);
    start.sort();
    most = 0;
    last = 0;
    for (int first = 0; first < start.size(); first++) begin
      while (last < start.size() && start[last] < start[first] + 1000) last++;
      if (last - first > most) most = last - first;
    end
    $display("MEASURE top_pacing: the port sent at most %0d data frames in any 1,000 cycles (make test)", most);
  endtask

  initial if (test_chosen("top_pacing")) begin
    conn_cfg_t cfg;
    longint unsigned late[8];
    longint unsigned release_max[2];
    longint unsigned port_max[2];
    longint window;
    real average[];
    real peak[];
    int packets[];
    real total;
    real low_gbps;
    real spread;
    real worst;
    real port_worst;
    int conn_count;
    int longest;
    int passed;
    int outside;
    int order_faults;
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
    average = new[conn_count];
    peak = new[conn_count];
    packets = new[conn_count];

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
      packets[conn] = bursts * BURST_PACKETS;
      void'(env.post(0, FIRST_CONN + conn, DESC_WRITE, source_va, env.data_key[0], sink_va, env.data_key[1],
                     length, 1));
      sink_va += 64'(length + 64);
    end
    if (sink_va > env.data_end[1]) env.fail("the sinks do not fit in the region");
    for (int conn = 0; conn < conn_count; conn++) env.ring_sq(0, FIRST_CONN + conn);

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
    $display("MEASURE top_pacing: release lateness at most %0d cycles (target 16), %0d releases more than 16 cycles late, %0d connections, %0d retransmissions, %0d cycles with a release refused by the builder (make test)",
             release_max[1], late[5] + late[6] + late[7], conn_count, retransmits, refused);
    if (late[5] + late[6] + late[7] != 0 || release_max[1] > 16)
      env.fail($sformatf("%0d releases more than 16 cycles late, the latest by %0d",
                         late[5] + late[6] + late[7], release_max[1]));

    // Each connection's rate over whole bursts at the release, from the first
    // packet to the first packet of the last burst, and the peak as a leaky
    // bucket on the releases. Every frame must leave after its release, with
    // the bytes of its report.
    worst = 0.0;
    port_worst = 0.0;
    passed = 0;
    outside = 0;
    bucket_faults = 0;
    order_faults = 0;
    fewest = 0;
    most = 0;
    for (int conn = 0; conn < conn_count; conn++) begin
      int number;
      int last;
      longint bytes;
      real span;
      real rate;
      real port_rate;
      real theoretical;
      number = FIRST_CONN + conn;
      if (!beats.exists(number) || !release_at.exists(number)) begin
        env.fail($sformatf("connection %0d sent nothing", number));
        continue;
      end
      if (beats[number].size() != release_at[number].size()) begin
        env.fail($sformatf("connection %0d: %0d frames for %0d releases that reported bytes", number,
                           beats[number].size(), release_at[number].size()));
        continue;
      end
      foreach (beats[number][packet]) begin
        if (beats[number][packet] < release_at[number][packet] ||
            sizes[number][packet] != release_bytes[number][packet]) begin
          if (order_faults++ < 8)
            env.fail($sformatf(
                     "connection %0d: packet %0d of %0d bytes left at cycle %0d, released at %0d with %0d bytes",
                     number,
                     packet,
                     sizes[number][packet],
                     beats[number][packet],
                     release_at[number][packet],
                     release_bytes[number][packet]
                     ));
        end
      end
      last = (beats[number].size() / BURST_PACKETS - 1) * BURST_PACKETS;
      if (last < BURST_PACKETS) begin
        env.fail($sformatf("connection %0d sent no two whole bursts", number));
        continue;
      end
      if (fewest == 0 || last < fewest) fewest = last;
      if (last > most) most = last;
      bytes = 0;
      for (int packet = 0; packet < last; packet++) bytes += release_bytes[number][packet];
      span = real'(release_at[number][last] - release_at[number][0]);
      rate = real'(bytes) / span;
      port_rate = real'(bytes) / real'(beats[number][last] - beats[number][0]);
      if ((rate / average[conn] - 1.0) > worst) worst = rate / average[conn] - 1.0;
      if ((1.0 - rate / average[conn]) > worst) worst = 1.0 - rate / average[conn];
      if ((port_rate / average[conn] - 1.0) > port_worst) port_worst = port_rate / average[conn] - 1.0;
      if ((1.0 - port_rate / average[conn]) > port_worst) port_worst = 1.0 - port_rate / average[conn];
      if (verbose)
        $display(
            "MEASURE top_pacing: connection %0d %0d packets over %0d cycles, %0.6f bytes per cycle at the release, %0.6f at the port, programmed %0.6f",
            number, last, $rtoi(span), rate, port_rate, average[conn]);
      if (rate < (1.0 - TOLERANCE) * average[conn] || rate > (1.0 + TOLERANCE) * average[conn]) begin
        if (outside++ < 8)
          env.fail($sformatf(
                   "connection %0d: rate at the release %0.6f bytes per cycle, outside 0.1%% of the programmed %0.6f",
                   number,
                   rate,
                   average[conn]
                   ));
      end else passed++;

      // A release of L bytes at t conforms when t >= T - 16, and T becomes
      // max(t, T) + L / peak
      theoretical = real'(release_at[number][0]);
      foreach (release_at[number][packet]) begin
        real at;
        at = real'(release_at[number][packet]);
        if (at < theoretical - real'(PEAK_TOLERANCE)) begin
          if (bucket_faults++ < 8)
            env.fail($sformatf(
                     "connection %0d: packet %0d released at cycle %0d, %0.1f cycles ahead of the peak's leaky bucket",
                     number,
                     packet,
                     release_at[number][packet],
                     theoretical - at
                     ));
        end
        theoretical = (at > theoretical ? at : theoretical) +
            real'(release_bytes[number][packet]) / peak[conn];
      end
    end
    report_ideal(conn_count, average, peak, packets);
    report_drain();
    $display(
        "MEASURE top_pacing: rate at the release within 0.1%% on %0d of %0d connections, outside on %0d, over %0d to %0d packets each (make test)",
        passed, conn_count, outside, fewest, most);
    $display(
        "MEASURE top_pacing: largest rate error at the release %0.4f%% (tolerance %0.1f%%), at the port %0.4f%%, %0d releases ahead of the peak (make test)",
        100.0 * worst, 100.0 * TOLERANCE, 100.0 * port_worst, bucket_faults);
    if (outside != 0) env.fail($sformatf("%0d connections outside 0.1%% in all", outside));
    if (bucket_faults != 0) env.fail($sformatf("%0d releases ahead of the peak in all", bucket_faults));
    if (order_faults != 0) env.fail($sformatf("%0d frames before their release or of other bytes", order_faults));
    env.end_checks();
    env.finish();
  end

endmodule
