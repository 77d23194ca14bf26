// Two READs whose requests the link swaps: data and completions stay in order.
module vtr_top_read_reorder_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  initial if (test_chosen("top_read_reorder")) begin
    conn_cfg_t cfg;

    env.start();
    env.basic_setup(0, 64'h0010_0000);
    cfg = env.default_conn(7, 7);
    cfg.mtu_code = 0;
    env.conn_pair(cfg);

    // The first READ_REQUEST is held back until well after the second
    env.u_link.ab.delay_opcode(OPC_READ_REQ, 4000, 1);
    void'(env.transfer(0, 7, DESC_READ, 3000, 1));
    void'(env.transfer(0, 7, DESC_READ, 2000, 1));
    env.ring_both(0, 7);
    env.wait_quiet(300000);
    if (env.u_link.ab.rule_delays != 1 || env.u_link.ab.reordered == 0)
      env.fail("the link did not swap the requests");
    env.end_checks();
    env.finish();
  end

endmodule
