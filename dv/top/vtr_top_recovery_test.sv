// Goodput under 0.1% loss and 1% reordering against the same load without loss.
module vtr_top_recovery_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  localparam int PAIRS = 8;
  localparam int MESSAGES = 64;
  localparam int LENGTH = 8192;
  localparam real TARGET = 0.95;

  // Cycles to move the same messages both ways on every connection
  task automatic run_load(int base, output longint cycles);
    longint start;
    start = env.cycle;
    for (int pair = 0; pair < PAIRS; pair++) begin
      for (int step = 0; step < MESSAGES; step++)
      for (int side = 0; side < 2; side++)
      void'(env.transfer(side, base + pair, DESC_WRITE, LENGTH, step == MESSAGES - 1));
      env.ring_both(0, base + pair);
      env.ring_both(1, base + pair);
    end
    env.wait_quiet(4000000);
    cycles = env.cycle - start;
  endtask

  initial if (test_chosen("top_recovery")) begin
    conn_cfg_t cfg;
    longint lossless;
    longint lossy;
    real ratio;
    bit tail_drop;
    longint unsigned timeouts_before;
    longint unsigned timeouts_after;
    longint unsigned resent[3];

    env.start();
    env.host_latency(333, 0);
    env.basic_setup(1, 64'h0400_0000);
    for (int pair = 0; pair < 2 * PAIRS; pair++) begin
      cfg = env.default_conn(30 + pair, 30 + pair);
      cfg.mtu_code = 0;
      cfg.rto = 16;
      env.conn_pair(cfg);
    end

    env.counter(0, STAT_TX_RETRANSMITS, resent[0]);
    run_load(30, lossless);
    env.counter(0, STAT_TX_RETRANSMITS, resent[1]);
    tail_drop = $test$plusargs("tail_drop");
    if (tail_drop) begin
      // Only the last packet of the last message of one connection is lost,
      // so no later packet shows the hole and only the timer recovers it.
      vtr_conn conn;
      conn = env.conn_at(0, 30 + PAIRS);
      env.u_link.ab.drop_packet(OPC_WRITE, conn.remote_number,
                                conn.send_psn + 24'(MESSAGES * LENGTH / 1024 - 1), 1);
    end else begin
      env.u_link.ab.set_impairments(1000, 0, 10000, 0, 0);
      env.u_link.ba.set_impairments(1000, 0, 10000, 0, 0);
    end
    env.counter(0, STAT_TIMEOUTS, timeouts_before);
    run_load(30 + PAIRS, lossy);
    env.counter(0, STAT_TIMEOUTS, timeouts_after);
    env.counter(0, STAT_TX_RETRANSMITS, resent[2]);
    $display("end 0 resent %0d packets without loss and %0d with it, %0d timeouts with loss",
             resent[1] - resent[0], resent[2] - resent[1], timeouts_after - timeouts_before);
    ratio = real'(lossless) / real'(lossy);
    if (tail_drop) begin
      $display(
          "MEASURE top_recovery_tail: goodput with one tail packet lost is %0.1f%% of lossless (%0d against %0d cycles; target 95%%, make test)",
          100.0 * ratio, lossy, lossless);
      if (env.u_link.ab.rule_drops != 1) env.fail("the tail packet was not dropped");
      // The tail-loss probe, not the timeout, must bring the packet back.
      if (timeouts_after != timeouts_before)
        env.fail($sformatf("%0d timeouts in the lossy run", timeouts_after - timeouts_before));
    end else begin
      $display(
          "MEASURE top_recovery: goodput under 0.1%% loss and 1%% reordering is %0.1f%% of lossless (%0d against %0d cycles, %0d and %0d frames lost; target 95%%, make test)",
          100.0 * ratio, lossy, lossless, env.u_link.ab.lost, env.u_link.ba.lost);
      if (env.u_link.ab.lost + env.u_link.ba.lost == 0) env.fail("the lossy run lost nothing");
    end
    if (ratio < TARGET)
      env.fail($sformatf("goodput %0.1f%% of lossless is under the 95%% target", 100.0 * ratio));
    env.end_checks();
    env.finish();
  end

endmodule
