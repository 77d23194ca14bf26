// Two READs whose requests, or whose responses, the link swaps: data and completions stay in order.
module vtr_top_read_reorder_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  initial if (test_chosen("top_read_reorder")) begin
    conn_cfg_t cfg;
    bit responses;

    responses = $test$plusargs("swap_responses");
    env.start();
    env.basic_setup(0, 64'h0010_0000);
    cfg = env.default_conn(7, 7);
    cfg.mtu_code = 0;
    env.conn_pair(cfg);

    // The first READ_REQUEST, or the three READ_RESPONSE packets of the
    // first READ, held back until well after the second READ's
    if (responses) env.u_link.ba.delay_opcode(OPC_READ_RESP, 4000, 3);
    else env.u_link.ab.delay_opcode(OPC_READ_REQ, 4000, 1);
    void'(env.transfer(0, 7, DESC_READ, 3000, 1));
    void'(env.transfer(0, 7, DESC_READ, 2000, 1));
    env.ring_both(0, 7);
    env.wait_quiet(300000);
    if (responses) begin
      if (env.u_link.ba.rule_delays != 3 || env.u_link.ba.reordered == 0)
        env.fail("the link did not swap the responses");
    end else if (env.u_link.ab.rule_delays != 1 || env.u_link.ab.reordered == 0)
      env.fail("the link did not swap the requests");
    env.end_checks();
    env.finish();
  end

endmodule
