// Deregister with writes in flight: after it completes no host write reaches the region.
module vtr_top_deregister_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  initial if (test_chosen("top_deregister")) begin
    conn_cfg_t cfg;
    bit [31:0] key;
    vtr_region region;
    vtr_msg msg;
    longint done;
    longint unsigned va;

    env.start();
    env.basic_setup(0, 64'h0010_0000);
    env.region(1, 2, 4'hF, 0, 16'h1, 64'h0000_5000_0000_0000, 64'h0010_0000, key);
    region = env.model.ends[1].regions[2];
    cfg = env.default_conn(16, 16);
    cfg.mtu_code = 0;
    env.conn_pair(cfg);

    // Slow B responses at B, so placement writes are in flight
    env.u_b.u_mem.set_latency(4000, 0);
    va = 64'h0000_5000_0000_1000;
    env.fill(1, key, va, 64 * 1024, 0, 8'h66);
    msg = env.post(0, 16, DESC_WRITE, env.buffer(0, 64 * 1024, 1), env.data_key[0], va, key,
                   64 * 1024, 1);
    env.model.expect_failure(env.conn_at(0, 16), ST_REMOTE_ACCESS);
    env.ring_sq(0, 16);
    while (env.u_b.u_mem.pending_writes == 0) @(posedge env.clk);
    env.deregister(1, 2);
    done = env.cycle;
    env.wait_quiet(2000000);
    repeat (20000) @(posedge env.clk);
    foreach (region.pages[page])
    for (longint unsigned offset = 0; offset < 4096; offset += 64)
    if (env.u_b.u_mem.landed_cycle.exists(
            (region.pages[page] + offset) >> 6
        ) && env.u_b.u_mem.landed_cycle[(region.pages[page]+offset)>>6] > done) begin
      env.fail($sformatf(
               "a write to the region at %h landed after its deregister completed",
               region.pages[page] + offset
               ));
      break;
    end
    env.check_memory();
    env.finish();
  end

endmodule
