// SEND before its receive descriptor, and a bounds fault in mid-message.
module vtr_top_admission_refusal_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  initial if (test_chosen("top_admission_refusal")) begin
    conn_cfg_t cfg;
    vtr_conn conn;
    vtr_msg faulty;
    vtr_msg msg;
    longint unsigned value;
    longint unsigned remote_va;
    bit [1:0] state;
    bit [7:0] cause;
    cmd_results_t results;

    env.start();
    for (int end_index = 0; end_index < 2; end_index++)
    env.reg_write(end_index, REG_RNR_DELAY, 32'd8);
    env.basic_setup(0, 64'h0010_0000);
    cfg = env.default_conn(5, 5);
    cfg.mtu_code = 0;
    env.conn_pair(cfg);
    cfg = env.default_conn(6, 6);
    cfg.mtu_code = 0;
    env.conn_pair(cfg);

    // SEND with no receive descriptor: RNR NAKs, no retry counted
    conn = env.conn_at(0, 5);
    msg = env.post(0, 5, DESC_SEND, env.buffer(0, 3000, 1), env.data_key[0], 64'h0, 32'h0, 3000, 1);
    env.ring_sq(0, 5);
    repeat (30000) @(posedge env.clk);
    env.counter(1, STAT_NAK_TX_RNR, value);
    if (value == 0) env.fail("no RNR NAK was sent for a SEND without a receive descriptor");
    env.counter(0, STAT_NAK_RX_RNR, value);
    if (value == 0) env.fail("no RNR NAK was received");
    env.drop_counter(1, DROP_RNR, value);
    if (value == 0) env.fail("no RNR drop was counted");
    env.conn_query(0, 5, results);
    if (results[0][1:0] != 2'd1 || results[5][3:0] != 0)
      env.fail("RNR waits counted as retries or moved to error");

    // The descriptor posted late completes the SEND
    void'(env.post_recv(1, 5, env.buffer(1, 3100, 0), env.data_key[1], 3100));
    env.ring_rq(1, 5);
    env.wait_quiet(300000);

    // A WRITE whose target leaves the region after five packets, between a
    // good WRITE and two more messages
    void'(env.transfer(0, 6, DESC_WRITE, 2000, 1));
    remote_va = env.data_end[1] - 64'd5000;
    env.fill(1, env.data_key[1], remote_va, 5000, 0, 8'h3C);
    faulty = env.post(
        0,
        6,
        DESC_WRITE,
        env.buffer(
            0, 8192, 1
        ),
        env.data_key[0],
        remote_va,
        env.data_key[1],
        8192,
        1
    );
    void'(env.transfer(0, 6, DESC_WRITE, 1000, 0));
    void'(env.transfer(0, 6, DESC_SEND, 500, 1));
    env.model.expect_error(env.conn_at(0, 6), faulty.ring_index, ST_REMOTE_ACCESS);
    env.model.forget_bytes(1, env.data_key[1], remote_va, 5000);
    env.ring_both(0, 6);
    env.wait_quiet(300000);
    env.query_state(0, 6, state, cause);
    if (state != 2'd2 || cause != ST_REMOTE_ACCESS)
      env.fail($sformatf("A after the access NAK: state %0d cause %0d", state, cause));
    env.expect_event(0, 1, ST_REMOTE_ACCESS, 6);
    env.counter(1, STAT_NAK_TX_ACCESS, value);
    if (value != 1) env.fail($sformatf("%0d access NAKs sent for one fault", value));
    env.drop_counter(1, DROP_ACCESS, value);
    if (value == 0) env.fail("no ACCESS drop counted");
    env.query_state(1, 6, state, cause);
    if (state != 2'd1) env.fail("the receiver's connection left READY after refusing a packet");
    env.end_checks();
    env.finish();
  end

endmodule
