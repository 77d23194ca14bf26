// More READs posted at both ends than there are responder slots; all complete.
module vtr_top_read_flood_test #(
    parameter int CONN_COUNT = 4096
);
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  localparam int PAIRS = 32;
  localparam int READS = 96;
  localparam int BASE = 200 % CONN_COUNT;  // connection numbers that fit every build

  initial if (test_chosen("top_read_flood")) begin
    conn_cfg_t cfg;

    env.start();
    for (int end_index = 0; end_index < 2; end_index++)
    env.reg_write(end_index, REG_DESC_CREDIT, 32'h0008_0040);
    env.basic_setup(0, 64'h0040_0000);
    for (int pair = 0; pair < PAIRS; pair++) begin
      cfg = env.default_conn(BASE + pair, BASE + pair);
      cfg.mtu_code = 0;
      cfg.sq_log = 7;
      env.conn_pair(cfg);
    end

    // 3,072 READs from each end, against 1,024 responder slots at each
    for (int pair = 0; pair < PAIRS; pair++)
    for (int side = 0; side < 2; side++) begin
      for (int step = 0; step < READS; step++)
      void'(env.transfer(side, BASE + pair, DESC_READ, 200, step == READS - 1));
      env.ring_both(side, BASE + pair);
    end
    env.wait_quiet(3000000);
    env.end_checks();
    env.finish();
  end

endmodule
