// Wait mode, a 256-packet WRITE whose first packet is lost: one retransmission, no error.
module vtr_top_wait_lost_first_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  initial if (test_chosen("top_wait_lost_first")) begin
    conn_cfg_t cfg;
    vtr_conn conn;
    longint unsigned value;
    bit [1:0] state;
    bit [7:0] cause;

    env.start();
    env.basic_setup(0, 64'h0010_0000);
    cfg = env.default_conn(11, 11);
    cfg.mtu_code = 0;
    cfg.wait_mode = 1;
    env.conn_pair(cfg);
    conn = env.conn_at(0, 11);

    env.u_link.ab.drop_packet(OPC_WRITE, conn.remote_number, conn.send_psn, 1);
    void'(env.transfer(0, 11, DESC_WRITE, 256 * 1024, 1));
    env.ring_both(0, 11);
    env.wait_quiet(1000000);
    if (env.u_link.ab.rule_drops != 1) env.fail("the first packet was not dropped");
    if (conn.retransmissions != 1)
      env.fail($sformatf(
               "%0d packets sent again on the wire for one lost packet", conn.retransmissions));
    env.counter(0, STAT_TX_RETRANSMITS, value);
    if (value != 1) env.fail($sformatf("TX_RETRANSMITS is %0d for one lost packet", value));
    env.query_state(0, 11, state, cause);
    if (state != 2'd1)
      env.fail($sformatf("connection left READY: state %0d cause %0d", state, cause));
    env.end_checks();
    env.finish();
  end

endmodule
