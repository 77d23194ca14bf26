// Destroy with reads outstanding: the command waits, then no host access for the connection.
module vtr_top_destroy_reads_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  initial if (test_chosen("top_destroy_reads")) begin
    conn_cfg_t cfg;
    vtr_msg msg;
    longint done;
    int reads_before;

    env.start();
    env.basic_setup(0, 64'h0010_0000);
    cfg = env.default_conn(15, 15);
    env.conn_pair(cfg);
    env.host_latency(333, 0);

    // A's WRITE payload reads wait 8,000 cycles in host memory
    msg = env.transfer(0, 15, DESC_WRITE, 32768, 1);
    env.u_a.u_mem.set_latency(8000, 0);
    env.ring_both(0, 15);
    while (env.u_a.u_mem.pending_reads == 0) @(posedge env.clk);
    reads_before = env.u_a.u_mem.reads_done;
    env.conn_destroy(0, 15);
    done = env.cycle;
    if (env.u_a.u_mem.pending_reads != 0)
      env.fail("destroy completed with host reads still outstanding");
    if (env.u_a.u_mem.reads_done == reads_before)
      env.fail("destroy did not wait for the outstanding reads");
    env.model.forget_bytes(1, msg.rkey, msg.rva, msg.length);

    // Nothing for the connection afterwards: no frame, no CQE
    repeat (30000) @(posedge env.clk);
    if (env.last_data[0] > done)
      env.fail("A sent data for the connection after its destroy completed");
    env.conn_destroy(1, 15);
    env.end_checks();
    env.finish();
  end

endmodule
