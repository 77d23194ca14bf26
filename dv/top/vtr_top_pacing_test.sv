// Paced connections end to end: release and port lateness, and each connection's rate.
module vtr_top_pacing_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  localparam int PAIRS = 8;
  localparam real BYTES_PER_GBPS = 0.375;  // bytes per cycle for 1 Gb/s at 333 MHz

  initial if (test_chosen("top_pacing")) begin
    conn_cfg_t cfg;
    longint unsigned late[8];
    longint unsigned release_max;
    longint unsigned port_max;
    real programmed[PAIRS];
    longint cycles[int][$];
    int sizes[int][$];

    env.keep_frames = 1;
    env.start();
    env.basic_setup(1, 64'h0100_0000);

    // Rates from 2 to 16 Gb/s, summing under 90% of the line
    for (int pair = 0; pair < PAIRS; pair++) begin
      cfg = env.default_conn(50 + pair, 50 + pair);
      programmed[pair] = 2.0 * real'(pair + 1) * BYTES_PER_GBPS;
      cfg.average = 32'(programmed[pair] * 16777216.0);
      cfg.peak = 2 * cfg.average;
      cfg.burst = 32'd16384;
      env.conn_pair(cfg);
      void'(env.transfer(0, 50 + pair, DESC_WRITE, 65536, 1));
      env.ring_both(0, 50 + pair);
    end
    env.wait_quiet(6000000);

    // Release lateness within 16 cycles: bins 5 to 7 stay empty
    for (int bin = 0; bin < 8; bin++)
    env.counter(0, STAT_RELEASE_LATE_BIN0 + 16'(8 * bin), late[bin]);
    env.reg_read(0, STAT_RELEASE_LATE_MAX, release_max[31:0]);
    env.reg_read(0, STAT_PORT_LATE_MAX, port_max[31:0]);
    $display(
        "MEASURE top_pacing: release lateness at most %0d cycles, port lateness at most %0d cycles (release target 16 cycles, make test)",
        release_max, port_max);
    if (late[5] + late[6] + late[7] != 0 || release_max > 16)
      env.fail("a release was more than 16 cycles late");

    // Each connection's frame bytes over whole bursts of four packets, from
    // the first packet to the first of the last burst, against its average
    foreach (env.sent[0][index]) begin
      vtr_hdr_t header;
      int payload_offset;
      int payload_length;
      int conn;
      if (parse_frame(env.sent[0][index], header, payload_offset, payload_length) != PARSE_OK)
        continue;
      if (header.opcode == OPC_ACK) continue;
      conn = int'(header.dconn[11:0]) - 50;
      cycles[conn].push_back(env.sent[0][index].cycle);
      sizes[conn].push_back(env.sent[0][index].size());
    end
    foreach (cycles[conn]) begin
      real rate;
      longint bytes;
      int count;
      count = cycles[conn].size() - 4;
      bytes = 0;
      for (int packet = 0; packet < count; packet++) bytes += sizes[conn][packet];
      rate = count > 0 ? real'(bytes) / real'(cycles[conn][count] - cycles[conn][0]) : 0.0;
      $display("MEASURE top_pacing: connection %0d sent %0.4f bytes per cycle, programmed %0.4f",
               50 + conn, rate, programmed[conn]);
      if (rate > 1.01 * programmed[conn] || rate < 0.99 * programmed[conn])
        env.fail($sformatf(
                 "connection %0d ran at %0.4f bytes per cycle, programmed %0.4f",
                 50 + conn,
                 rate,
                 programmed[conn]
                 ));
    end
    env.end_checks();
    env.finish();
  end

endmodule
