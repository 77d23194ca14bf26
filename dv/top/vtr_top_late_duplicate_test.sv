// A late duplicate of a completed SEND, after its buffer was reposted, is dropped.
module vtr_top_late_duplicate_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  initial if (test_chosen("top_late_duplicate")) begin
    conn_cfg_t cfg;
    vtr_frame copy;
    longint unsigned before_drops;
    longint unsigned after_drops;

    env.keep_frames = 1;
    env.start();
    env.basic_setup(0, 64'h0010_0000);
    cfg = env.default_conn(12, 12);
    cfg.mtu_code = 0;
    env.conn_pair(cfg);

    // A one-packet SEND completes
    void'(env.transfer(0, 12, DESC_SEND, 500, 1));
    env.ring_both(0, 12);
    env.wait_quiet(200000);
    foreach (env.sent[0][index])
    if (env.sent[0][index].get8(TH_OFS4) == OPC_SEND) copy = env.sent[0][index].copy();
    if (copy == null) env.fail("the SEND frame was not captured");

    // A fresh receive descriptor, then the old frame again
    void'(env.post_recv(1, 12, env.buffer(1, 600, 0), env.data_key[1], 600));
    env.ring_rq(1, 12);
    env.drop_counter(1, DROP_DUPLICATE, before_drops);
    if (copy != null) env.u_link.ab.inject(copy);
    repeat (5000) @(posedge env.clk);
    env.drop_counter(1, DROP_DUPLICATE, after_drops);
    if (after_drops != before_drops + 1)
      env.fail("the late duplicate was not dropped as DUPLICATE");
    env.check_memory();

    // The next SEND fills the reposted buffer
    void'(env.post(0, 12, DESC_SEND, env.buffer(0, 300, 1), env.data_key[0], 64'h0, 32'h0, 300, 1));
    env.ring_sq(0, 12);
    env.wait_quiet(200000);
    env.end_checks();
    env.finish();
  end

endmodule
