// Destroy and re-create with a new number while old packets and ACKs are in flight.
module vtr_top_reincarnation_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  initial if (test_chosen("top_reincarnation")) begin
    conn_cfg_t cfg;
    vtr_msg old[$];
    longint unsigned unknown_a;
    longint unsigned unknown_b;
    int old_frames_ab;
    int old_frames_ba;

    env.start();
    env.basic_setup(0, 64'h0010_0000);
    cfg = env.default_conn(9, 9);
    env.conn_pair(cfg);

    // A long way back from B, so its ACKs and data are still in the link
    env.u_link.ab.delay = 2000;
    env.u_link.ba.delay = 30000;
    for (int step = 0; step < 6; step++) old.push_back(env.transfer(0, 9, DESC_WRITE, 4096, 1));
    for (int step = 0; step < 4; step++) old.push_back(env.transfer(1, 9, DESC_WRITE, 4096, 1));
    env.ring_both(0, 9);
    env.ring_both(1, 9);
    repeat (5000) @(posedge env.clk);
    for (int step = 0; step < 4; step++) old.push_back(env.transfer(0, 9, DESC_WRITE, 4096, 1));
    env.ring_both(0, 9);
    repeat (1000) @(posedge env.clk);

    // Both ends destroyed with their traffic in the link, then re-created
    old_frames_ab = env.u_link.ab.pending.size();
    old_frames_ba = env.u_link.ba.pending.size();
    if (old_frames_ab + old_frames_ba == 0) env.fail("nothing was in flight at the destroy");
    env.conn_destroy(0, 9);
    env.conn_destroy(1, 9);
    foreach (old[index]) begin
      if (old[index].end_index == 0)
        env.model.forget_bytes(1, old[index].rkey, old[index].rva, old[index].length);
      else env.model.forget_bytes(0, old[index].rkey, old[index].rva, old[index].length);
    end
    cfg = env.default_conn(9, 9);
    env.conn_pair(cfg);
    env.u_link.ab.delay = 100;
    env.u_link.ba.delay = 100;
    for (int step = 0; step < 6; step++)
    void'(env.transfer(step % 2, 9, 8'(1 + step % 3), 5000, 1));
    env.ring_both(0, 9);
    env.ring_both(1, 9);
    env.wait_quiet(400000);

    // The old incarnation's frames miss in the hash table
    env.drop_counter(1, DROP_UNKNOWN_CONN, unknown_b);
    env.drop_counter(0, DROP_UNKNOWN_CONN, unknown_a);
    if ((old_frames_ab != 0 && unknown_b == 0) || (old_frames_ba != 0 && unknown_a == 0))
      env.fail($sformatf(
               "UNKNOWN_CONN drops: A %0d, B %0d, with %0d and %0d old frames in flight",
               unknown_a,
               unknown_b,
               old_frames_ba,
               old_frames_ab
               ));
    env.end_checks();
    env.finish();
  end

endmodule
