// More READs posted at both ends than there are responder slots; all complete.
module vtr_top_read_flood_test #(
    parameter int CONN_COUNT = 4096
);
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  localparam int DEFAULT_PAIRS = 32;
  localparam int DEFAULT_READS = 96;
  localparam int BASE = 200 % CONN_COUNT;  // connection numbers that fit every build

  initial if (test_chosen("top_read_flood")) begin
    conn_cfg_t cfg;
    int pairs;
    int reads;
    int longest;
    int latency_low;
    int latency_high;

    // +flood_pairs and +flood_reads set the load, +flood_longest draws each
    // READ's length from 0 to that many bytes in place of 200, and
    // +flood_latency_low and +flood_latency_high draw host latencies from
    // that range
    if (!$value$plusargs("flood_pairs=%d", pairs)) pairs = DEFAULT_PAIRS;
    if (!$value$plusargs("flood_reads=%d", reads)) reads = DEFAULT_READS;
    if (!$value$plusargs("flood_longest=%d", longest)) longest = -1;

    env.start();
    if ($value$plusargs("flood_latency_low=%d", latency_low) &&
        $value$plusargs("flood_latency_high=%d", latency_high))
      env.host_latency(latency_low, latency_high - latency_low);
    for (int end_index = 0; end_index < 2; end_index++)
    env.reg_write(end_index, REG_DESC_CREDIT, 32'h0008_0040);
    env.basic_setup(0, 64'h0040_0000);
    for (int pair = 0; pair < pairs; pair++) begin
      cfg = env.default_conn(BASE + pair, BASE + pair);
      cfg.mtu_code = 0;
      cfg.sq_log = reads > 128 ? 8 : 7;
      env.conn_pair(cfg);
    end

    // 3,072 READs from each end by default, against 1,024 responder slots
    // at each
    for (int pair = 0; pair < pairs; pair++)
    for (int side = 0; side < 2; side++) begin
      for (int step = 0; step < reads; step++)
      void'(env.transfer(side, BASE + pair, DESC_READ, longest < 0 ? 200 : env.rng.range(0, longest),
                         step == reads - 1));
      env.ring_both(side, BASE + pair);
    end
    env.wait_quiet(3000000);
    env.end_checks();
    env.finish();
  end

endmodule
