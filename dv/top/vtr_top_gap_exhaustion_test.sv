// Smallest build: every connection lossy until the gap pool runs dry, then full recovery.
module vtr_top_gap_exhaustion_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  localparam int PAIRS = 8;
  localparam int MESSAGE_BYTES = 256 * 1024;

  initial if (test_chosen("top_gap_exhaustion")) begin
    conn_cfg_t cfg;
    longint unsigned drops;
    longint unsigned total;

    env.start();
    env.basic_setup(0, 64'h0080_0000);
    for (int pair = 0; pair < PAIRS; pair++) begin
      cfg = env.default_conn(pair, pair);
      cfg.mtu_code = 0;
      cfg.rto = 16;
      env.conn_pair(cfg);
    end
    // Few pairs with a long link keep a full window in flight on each
    // connection, so 10% loss opens more holes than the two ranges hold.
    env.u_link.ab.delay = 3000;
    env.u_link.ba.delay = 3000;
    env.u_link.ab.set_impairments(100000, 0, 40000, 0, 0);
    env.u_link.ba.set_impairments(100000, 0, 40000, 0, 0);
    for (int pair = 0; pair < PAIRS; pair++) begin
      for (int side = 0; side < 2; side++)
      void'(env.transfer(side, pair, DESC_WRITE, MESSAGE_BYTES, 1));
      env.ring_both(0, pair);
      env.ring_both(1, pair);
    end
    env.wait_quiet(6000000);
    total = 0;
    for (int end_index = 0; end_index < 2; end_index++) begin
      env.drop_counter(end_index, DROP_NO_RANGE, drops);
      total += drops;
    end
    $display("MEASURE top_gap_exhaustion: %0d packets dropped as NO_RANGE", total);
    if (total == 0) env.fail("the gap pool never ran out, so the test did not reach its case");
    env.end_checks();
    env.finish();
  end

endmodule
