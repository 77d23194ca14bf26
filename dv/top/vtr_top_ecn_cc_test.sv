// CE marks echoed in ACKs, rate decreases at most once per interval.
module vtr_top_ecn_cc_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  initial if (test_chosen("top_ecn_cc")) begin
    conn_cfg_t cfg;
    longint unsigned ce_rx;
    longint unsigned echoes;
    longint unsigned decreases;
    longint start;
    longint limit;

    env.start();
    env.basic_setup(0, 64'h0040_0000);
    env.reg_write(0, REG_CC_INTERVAL, 32'd20);
    cfg = env.default_conn(31, 31);
    env.conn_pair(cfg);

    // Every data frame from A is marked on the way
    env.u_link.ab.ecn_ppm = 1000000;
    start = env.cycle;
    for (int step = 0; step < 16; step++) void'(env.transfer(0, 31, DESC_WRITE, 32768, step == 15));
    env.ring_both(0, 31);
    env.wait_quiet(2000000);
    env.counter(1, STAT_ECN_CE_RX, ce_rx);
    env.counter(0, STAT_ECN_ECHO_RX, echoes);
    env.counter(0, STAT_CC_DECREASES, decreases);
    limit = (env.cycle - start) / (333 * 20) + 1;
    $display("MEASURE top_ecn_cc: %0d CE frames, %0d echoes, %0d decreases over %0d intervals",
             ce_rx, echoes, decreases, limit);
    if (ce_rx == 0 || echoes == 0 || decreases == 0)
      env.fail("a CE mark was not echoed or not acted on");
    if (longint'(decreases) > limit)
      env.fail($sformatf("%0d decreases in %0d intervals", decreases, limit));
    if (ce_rx != longint'(env.u_link.ab.marked))
      env.fail($sformatf("%0d CE frames counted, the link marked %0d", ce_rx, env.u_link.ab.marked
               ));
    env.end_checks();
    env.finish();
  end

endmodule
