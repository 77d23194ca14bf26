// Wait mode, a message of 200 packets with losses both ways: no deadlock, no error.
module vtr_top_wait_long_message_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  initial if (test_chosen("top_wait_long_message")) begin
    conn_cfg_t cfg;
    bit [1:0] state;
    bit [7:0] cause;

    env.start();
    env.basic_setup(0, 64'h0010_0000);
    cfg = env.default_conn(14, 14);
    cfg.mtu_code = 0;
    cfg.wait_mode = 1;
    cfg.rto = 16;
    env.conn_pair(cfg);
    env.u_link.ab.set_impairments(10000, 0, 10000, 0, 0);
    env.u_link.ba.set_impairments(10000, 0, 10000, 0, 0);
    void'(env.transfer(0, 14, DESC_WRITE, 200 * 1024, 1));
    void'(env.transfer(0, 14, DESC_SEND, 3000, 1));
    env.ring_both(0, 14);
    env.wait_quiet(3000000);
    env.query_state(0, 14, state, cause);
    if (state != 2'd1)
      env.fail($sformatf("connection left READY: state %0d cause %0d", state, cause));
    env.end_checks();
    env.finish();
  end

endmodule
