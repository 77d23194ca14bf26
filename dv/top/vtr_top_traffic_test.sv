// Random messages over many connections, every page size, backpressure on every port.
module vtr_top_traffic_test #(
    parameter int CONN_COUNT = 4096
);
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  localparam int PAIRS = 16;
  localparam int MESSAGES = 40;
  localparam int BASE_A = 100 % CONN_COUNT;  // connection numbers that fit every build
  localparam int BASE_B = 300 % CONN_COUNT;

  function automatic int random_length();
    int shift;
    shift = env.rng.range(0, 16);
    if (shift > 12 && !env.rng.percent(30)) shift = env.rng.range(0, 12);
    return env.rng.range(1, 1 << shift);
  endfunction

  initial if (test_chosen("top_traffic")) begin
    conn_cfg_t cfg;
    bit [31:0] key;
    bit used[int];
    int loss_ppm;
    int reorder_ppm;

    env.start();
    env.backpressure(80);
    env.host_latency(333, 120);

    // Optional loss and reordering in both directions
    if (!$value$plusargs("loss_ppm=%d", loss_ppm)) loss_ppm = 0;
    if (!$value$plusargs("reorder_ppm=%d", reorder_ppm)) reorder_ppm = 0;
    env.u_link.ab.set_impairments(loss_ppm, 0, reorder_ppm, 0, 0);
    env.u_link.ba.set_impairments(loss_ppm, 0, reorder_ppm, 0, 0);

    // Three regions at each instance, one per page size
    for (int end_index = 0; end_index < 2; end_index++) begin
      env.vector_set(end_index, 0, 0);
      env.cq_create(end_index, 0, 12, 0, 1, 0);
      for (int page_code = 0; page_code < 3; page_code++)
      env.region(end_index, 1 + page_code, 4'hF, page_code, 16'h1,
                 64'h0000_2000_0000_0000 +
                   64'(page_code) * 64'h0000_0010_0000_0000 + 64'(end_index) * 64'h0000_0001_0000_0000 +
                   64'(env.rng.range(
                 0, 3)) * 64'h20_0000, 64'h0080_0000, key);
    end

    // Connections with random MTU, IP version and retransmit mode
    for (int pair = 0; pair < PAIRS; pair++) begin
      cfg = env.default_conn(BASE_A + pair, BASE_B + pair);
      cfg.mtu_code = env.rng.range(0, 2);
      cfg.ipv6 = env.rng.percent(50);
      cfg.wait_mode = env.rng.percent(50);
      cfg.sq_log = 8;
      cfg.rq_log = 8;
      env.conn_pair(cfg);
    end

    for (int page_code = 0; page_code < 3; page_code++) begin
      env.use_region(0, 1 + page_code);
      env.use_region(1, 1 + page_code);
      used.delete();

      // Messages interleaved across connections, then a signaled one on each
      // connection used, so that every message is known complete at its CQE
      for (int step = 0; step < MESSAGES; step++) begin
        int pair;
        int side;
        pair = env.rng.range(0, PAIRS - 1);
        side = env.rng.range(0, 1);
        void'(env.transfer(
            side,
            side == 0 ? BASE_A + pair : BASE_B + pair,
            8'(env.rng.range(
                1, 3
            )),
            random_length(),
            env.rng.percent(
                70)
        ));
        used[side*PAIRS+pair] = 1;
      end
      foreach (used[slot]) begin
        int side;
        int index;
        side  = slot / PAIRS;
        index = side == 0 ? BASE_A + slot % PAIRS : BASE_B + slot % PAIRS;
        void'(env.transfer(side, index, DESC_WRITE, 1, 1));
        env.ring_both(side, index);
      end
      env.wait_quiet(3000000);
    end
    if (loss_ppm > 0 && env.u_link.ab.lost + env.u_link.ba.lost == 0)
      env.fail("the link lost nothing, so no recovery was exercised");
    env.end_checks();
    env.finish();
  end

endmodule
