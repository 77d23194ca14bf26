// A READ then a WRITE, with the ACK covering both ahead of the read data.
module vtr_top_read_then_write_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  initial if (test_chosen("top_read_then_write")) begin
    conn_cfg_t cfg;

    env.start();
    env.basic_setup(0, 64'h0010_0000);
    cfg = env.default_conn(8, 8);
    cfg.mtu_code = 0;
    env.conn_pair(cfg);

    // Every READ_RESPONSE packet waits long enough for the ACK to pass it
    env.u_link.ba.delay_opcode(OPC_READ_RESP, 20000, 8);
    void'(env.transfer(0, 8, DESC_READ, 8192, 1));
    void'(env.transfer(0, 8, DESC_WRITE, 1000, 1));
    env.ring_both(0, 8);
    env.wait_quiet(200000);
    if (env.u_link.ba.rule_delays != 8)
      env.fail($sformatf(
               "%0d READ_RESPONSE packets held back, expected 8", env.u_link.ba.rule_delays));
    env.end_checks();
    env.finish();
  end

endmodule
