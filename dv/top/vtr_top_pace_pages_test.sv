// One paced connection whose WRITEs read their source from 4 KiB pages.
module vtr_top_pace_pages_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  localparam int CONN = 90;
  localparam real UNIT = 16777216.0;  // 8.24 fixed point
  localparam real TOLERANCE = 0.001;
  localparam int SKIP_FRAMES = 8;  // start-up frames left out of the rate at the port

  // Data frames of instance A on the wire: cycle of the first beat and bytes
  longint now;
  bit in_frame;
  bit data_frame;
  int frame_bytes;
  longint frame_start;
  longint starts[$];
  int sizes[$];

  function automatic int keep_count(bit [63:0] keep);
    int count = 0;
    for (int lane = 0; lane < 64; lane++) count += keep[lane];
    return count;
  endfunction

  // Handshakes seen at the first edge of reset are dropped, because the port
  // only drives valid low from that edge and Verilator starts both sides
  // from random values.
  always @(posedge env.clk) begin
    now++;
    if (env.rst_a) begin
      in_frame = 1'b0;
    end else begin
      if (env.a_tx_tvalid && env.a_tx_tready) begin
        if (!in_frame) begin
          int header;
          header = {env.a_tx_tdata[8*12+:8], env.a_tx_tdata[8*13+:8]} == 16'h86DD ? 62 : 42;
          data_frame = env.a_tx_tdata[8*header+:8] != OPC_ACK;
          frame_start = now;
          frame_bytes = 0;
        end
        frame_bytes += keep_count(env.a_tx_tkeep);
        in_frame = !env.a_tx_tlast;
        if (env.a_tx_tlast && data_frame) begin
          starts.push_back(frame_start);
          sizes.push_back(frame_bytes);
        end
      end
    end
  end

  initial if (test_chosen("top_pace_pages")) begin
    conn_cfg_t cfg;
    longint unsigned late[8];
    longint unsigned late_max;
    longint unsigned source_va;
    longint unsigned sink_va;
    longint bytes;
    real average;
    real rate;
    int pace_case;
    int messages;
    int length;
    int burst_frames;
    int first;
    int last;
    int latency;
    int page_code;
    string name;

    // Case 1 is a bursty connection with a near host and quick ACKs, case 2
    // a steady 50 Gb/s with 4 KiB packets at 1 us
    if (!$value$plusargs("pace_case=%d", pace_case)) pace_case = 1;
    if (!$value$plusargs("pace_page_code=%d", page_code)) page_code = 0;
    name = $sformatf("top_pace_pages_%0d%s", pace_case, page_code == 2 ? "_large" : "");
    cfg = env.default_conn(CONN, CONN);
    cfg.rto = 1000000;
    if (pace_case == 1) begin
      cfg.mtu_code = 0;
      cfg.peak = 32'h1321_CAC0;
      cfg.average = 32'h0AFF_0186;
      cfg.burst = 32'd7406;
      messages = 8;
      length = 56 * 1024;
      latency = 20;
    end else begin
      cfg.mtu_code = 2;
      cfg.peak = 32'h12C0_0000;
      cfg.average = 32'h12C0_0000;
      cfg.burst = 32'd65536;
      messages = 12;
      length = 64 * 1024;
      latency = 333;
    end
    average = real'(cfg.average) / UNIT;

    env.start();
    env.host_latency(latency, 0);
    if (pace_case == 1) begin
      // Every packet acknowledged within 30 cycles of leaving
      env.u_link.ab.delay = 2;
      env.u_link.ba.delay = 2;
      env.reg_write(1, REG_ACK_COALESCE, 32'd1);
    end
    env.basic_setup(page_code, 64'h0100_0000);
    env.conn_pair(cfg);

    // Every WRITE has a source and a sink of its own, so that each walks
    // pages of its own
    for (int index = 0; index < messages; index++) begin
      source_va = env.buffer(0, length, 1);
      sink_va = env.buffer(1, length, 0);
      void'(env.post(0, CONN, DESC_WRITE, source_va, env.data_key[0], sink_va, env.data_key[1], length, 1));
    end
    env.ring_sq(0, CONN);
    env.wait_quiet(2000000);

    // RELEASE LATENESS
    for (int bin = 0; bin < 8; bin++) env.counter(0, STAT_RELEASE_LATE_BIN0 + 16'(8 * bin), late[bin]);
    late_max = 0;
    env.reg_read(0, STAT_RELEASE_LATE_MAX, late_max[31:0]);
    $display(
        "MEASURE %s: %0d data frames, release lateness bins %0d %0d %0d %0d %0d %0d %0d %0d, at most %0d cycles (target 16, make test)",
        name, starts.size(), late[0], late[1], late[2], late[3], late[4], late[5], late[6], late[7], late_max);
    if (late[5] + late[6] + late[7] != 0)
      env.fail($sformatf("%0d releases more than 16 cycles late, the latest by %0d", late[5] + late[6] + late[7],
                         late_max));

    // RATE ON THE WIRE
    // Over whole bursts from the first frame of one burst to the first of a
    // later one. Every frame is full, so a burst is a fixed number of frames.
    // The first bursts are left out, so that the payload reads of the
    // start-up do not count.
    burst_frames = (int'(cfg.burst) + sizes[0] - 1) / sizes[0];
    if (cfg.peak == cfg.average) burst_frames = 1;
    first = ((SKIP_FRAMES + burst_frames - 1) / burst_frames) * burst_frames;
    last = ((starts.size() - 1) / burst_frames) * burst_frames;
    if (last <= first) begin
      env.fail($sformatf("%0d data frames are too few to measure a rate", starts.size()));
    end else begin
      bytes = 0;
      for (int index = first; index < last; index++) bytes += sizes[index];
      rate = real'(bytes) / real'(starts[last] - starts[first]);
      $display(
          "MEASURE %s: %0.4f bytes per cycle on the wire over frames %0d to %0d, programmed %0.4f, error %0.3f%% (tolerance 0.1%%, make test)",
          name, rate, first, last, average, 100.0 * (rate / average - 1.0));
      if (rate < (1.0 - TOLERANCE) * average || rate > (1.0 + TOLERANCE) * average)
        env.fail($sformatf("rate on the wire %0.4f bytes per cycle, outside 0.1%% of %0.4f", rate, average));
    end
    env.end_checks();
    env.finish();
  end

endmodule
