// READ_REQUESTs reordered on the link while responder slots are nearly full; all complete.
module vtr_top_read_slots_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  localparam int PAIRS = 20;
  localparam int READS = 60;

  initial if (test_chosen("top_read_slots")) begin
    conn_cfg_t cfg;

    env.start();
    for (int end_index = 0; end_index < 2; end_index++)
    env.reg_write(end_index, REG_DESC_CREDIT, 32'h0008_0040);
    env.basic_setup(0, 64'h0040_0000);
    for (int pair = 0; pair < PAIRS; pair++) begin
      cfg = env.default_conn(600 + pair, 600 + pair);
      cfg.mtu_code = 0;
      cfg.sq_log = 7;
      env.conn_pair(cfg);
    end

    // A third of the frames towards B overtaken by later ones
    env.u_link.ab.reorder_ppm   = 300000;
    env.u_link.ab.reorder_delay = 3000;
    for (int pair = 0; pair < PAIRS; pair++) begin
      for (int step = 0; step < READS; step++)
      void'(env.transfer(0, 600 + pair, DESC_READ, 128, step == READS - 1));
      env.ring_both(0, 600 + pair);
    end
    env.wait_quiet(3000000);
    if (env.u_link.ab.reordered == 0) env.fail("the link reordered nothing");
    env.end_checks();
    env.finish();
  end

endmodule
