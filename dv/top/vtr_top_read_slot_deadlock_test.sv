// Both ends post more READs than they have responder slots, at once; all must complete.
module vtr_top_read_slot_deadlock_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  localparam int INDEX = 40;
  localparam int READS = 3;  // one more than the slots of the build
  localparam longint LIMIT = 150000;  // about six RNR waits

  initial
    if (test_chosen("top_read_slot_deadlock")) begin
      conn_cfg_t cfg;
      longint unsigned refusals[2];

      env.start();
      env.basic_setup(0, 64'h0040_0000);
      cfg = env.default_conn(INDEX, INDEX);
      cfg.mtu_code = 0;
      env.conn_pair(cfg);

      // Each end sends all its READ_REQUESTs before the first request of the
      // other end arrives, so each admits two, refuses the third with RNR, and
      // sends both responses at PSNs above its own refused request.
      for (int end_index = 0; end_index < 2; end_index++)
      for (int step = 0; step < READS; step++)
      void'(env.transfer(end_index, INDEX, DESC_READ, 64, step == READS - 1));
      env.ring_sq(0, INDEX);
      env.ring_sq(1, INDEX);

      env.wait_quiet(LIMIT);
      for (int end_index = 0; end_index < 2; end_index++)
      env.counter(end_index, STAT_NAK_TX_RNR, refusals[end_index]);
      $display("MEASURE top_read_slot_deadlock: RNR NAKs sent %0d and %0d (make test)",
               refusals[0], refusals[1]);
      env.end_checks();
      env.finish();
    end

endmodule
