// Goodput on the throughput load under 0.1% loss and 1% reordering, against the same load without loss.
module vtr_top_recovery_throughput_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  localparam int PAIRS = 64;
  localparam int LENGTH = 65536;
  localparam int LOSS_PPM = 1000;
  localparam int REORDER_PPM = 10000;
  localparam real TARGET = 0.95;

  // Cycles from the first doorbell until every write of the load has completed
  task automatic run_load(int base, output longint cycles);
    longint start;
    for (int pair = 0; pair < PAIRS; pair++)
    for (int side = 0; side < 2; side++) void'(env.transfer(side, base + pair, DESC_WRITE, LENGTH, 1));
    start = env.cycle;
    for (int pair = 0; pair < PAIRS; pair++) begin
      env.ring_both(0, base + pair);
      env.ring_both(1, base + pair);
    end
    env.wait_quiet(3000000);
    cycles = env.cycle - start;
  endtask

  initial if (test_chosen("top_recovery_throughput")) begin
    conn_cfg_t cfg;
    longint lossless;
    longint lossy;
    real ratio;

    env.start();
    env.host_latency(333, 0);
    env.backpressure(95);
    env.check_acks = 0;
    env.basic_setup(1, 64'h0400_0000);

    // One set of connections for each run, so the lossy run starts from clean state
    for (int pair = 0; pair < 2 * PAIRS; pair++) begin
      cfg = env.default_conn(pair, pair);
      cfg.ipv6 = pair % 2;
      cfg.rto = 16;
      env.conn_pair(cfg);
    end

    run_load(0, lossless);
    env.u_link.ab.set_impairments(LOSS_PPM, 0, REORDER_PPM, 0, 0);
    env.u_link.ba.set_impairments(LOSS_PPM, 0, REORDER_PPM, 0, 0);
    run_load(PAIRS, lossy);
    ratio = lossy > 0 ? real'(lossless) / real'(lossy) : 0.0;
    $display(
        "MEASURE top_recovery_throughput: goodput under 0.1%% loss and 1%% reordering is %0.1f%% of lossless on 64 connections of 64 KiB writes (%0d against %0d cycles, %0d and %0d frames lost; target 95%%, make test)",
        100.0 * ratio, lossy, lossless, env.u_link.ab.lost, env.u_link.ba.lost);
    if (ratio < TARGET)
      env.fail($sformatf("goodput %0.1f%% of lossless is under the 95%% target", 100.0 * ratio));
    if (env.u_link.ab.lost + env.u_link.ba.lost == 0) env.fail("the lossy run lost nothing");
    env.end_checks();
    env.finish();
  end

endmodule
