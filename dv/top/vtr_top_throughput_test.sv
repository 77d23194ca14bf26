// Payload rate both ways at once: 64 connections of 64 KiB writes at 4 KiB MTU.
module vtr_top_throughput_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  localparam int PAIRS = 64;
  localparam int LENGTH = 65536;
  localparam real TARGET_GBPS = 100.0;
  localparam real CYCLE_NS = 3.0;

  initial if (test_chosen("top_throughput")) begin
    conn_cfg_t cfg;
    real rate[2];

    env.start();
    env.host_latency(333, 0);
    env.backpressure(95);
    env.check_acks = 0;
    env.basic_setup(1, 64'h0200_0000);
    for (int pair = 0; pair < PAIRS; pair++) begin
      cfg = env.default_conn(pair, pair);
      cfg.ipv6 = pair % 2;
      env.conn_pair(cfg);
    end

    for (int pair = 0; pair < PAIRS; pair++)
    for (int side = 0; side < 2; side++) void'(env.transfer(side, pair, DESC_WRITE, LENGTH, 1));
    for (int pair = 0; pair < PAIRS; pair++) begin
      env.ring_both(0, pair);
      env.ring_both(1, pair);
    end
    env.wait_quiet(3000000);

    // Rate over the span of each direction's data frames
    for (int side = 0; side < 2; side++) begin
      longint cycles;
      cycles = env.last_data[side] - env.first_data[side];
      rate[side] = cycles > 0 ? 8.0 * real'(PAIRS * LENGTH) / (real'(cycles) * CYCLE_NS) : 0.0;
    end
    $display(
        "MEASURE top_throughput: payload %0.1f Gb/s A to B and %0.1f Gb/s B to A at once, peak host reads in flight %0d and %0d (target 100 Gb/s each way, make test)",
        rate[0], rate[1], env.u_a.u_mem.peak_reads, env.u_b.u_mem.peak_reads);
    for (int side = 0; side < 2; side++)
    if (rate[side] < TARGET_GBPS)
      env.fail($sformatf(
               "payload rate %0.1f Gb/s from instance %0d is under 100 Gb/s", rate[side], side));
    env.end_checks();
    env.finish();
  end

endmodule
