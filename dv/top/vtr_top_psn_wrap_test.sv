// Initial PSNs just below 2^24, with loss, duplication and reordering across the wrap.
module vtr_top_psn_wrap_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  localparam int PAIRS = 4;

  initial if (test_chosen("top_psn_wrap")) begin
    conn_cfg_t cfg;

    env.start();
    env.basic_setup(0, 64'h0040_0000);
    for (int pair = 0; pair < PAIRS; pair++) begin
      cfg = env.default_conn(40 + pair, 40 + pair);
      cfg.mtu_code = 0;
      cfg.rto = 16;
      cfg.psn_a = 24'hFFFFFF - 24'(env.rng.range(0, 40));
      cfg.psn_b = 24'hFFFFFF - 24'(env.rng.range(0, 40));
      env.conn_pair(cfg);
    end
    env.u_link.ab.set_impairments(3000, 5000, 20000, 0, 0);
    env.u_link.ba.set_impairments(3000, 5000, 20000, 0, 0);
    for (int pair = 0; pair < PAIRS; pair++) begin
      for (int step = 0; step < 8; step++)
      for (int side = 0; side < 2; side++)
      void'(env.transfer(
          side, 40 + pair, 8'(1 + (step + side) % 3), env.rng.range(1, 12000), step == 7
      ));
      env.ring_both(0, 40 + pair);
      env.ring_both(1, 40 + pair);
    end
    env.wait_quiet(3000000);
    env.end_checks();
    env.finish();
  end

endmodule
