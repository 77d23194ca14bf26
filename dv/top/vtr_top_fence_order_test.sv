// Slow B responses at the receivers: no ACK, read service or CQE runs ahead of its writes.
module vtr_top_fence_order_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  initial if (test_chosen("top_fence_order")) begin
    conn_cfg_t cfg;

    env.start();
    env.basic_setup(0, 64'h0040_0000);
    for (int pair = 0; pair < 2; pair++) begin
      cfg = env.default_conn(13 + pair, 13 + pair);
      cfg.mtu_code = pair;
      env.conn_pair(cfg);
    end

    // B responses come late and slowly at both hosts
    env.u_a.u_mem.set_latency(3000, 2000);
    env.u_b.u_mem.set_latency(3000, 2000);
    env.u_a.u_mem.b_valid_percent = 20;
    env.u_b.u_mem.b_valid_percent = 20;
    for (int pair = 0; pair < 2; pair++) begin
      for (int step = 0; step < 12; step++) begin
        bit [7:0] opcode;
        opcode = step % 4 == 3 ? DESC_READ : step % 2 == 0 ? DESC_WRITE : DESC_SEND;
        void'(env.transfer(step % 2, 13 + pair, opcode, env.rng.range(100, 9000), 1));
      end
      env.ring_both(0, 13 + pair);
      env.ring_both(1, 13 + pair);
    end
    env.wait_quiet(2000000);
    env.end_checks();
    env.finish();
  end

endmodule
