// CQ wrap and phase, arming, moderation by count and time, masked vectors, overflow and events.
module vtr_top_completions_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  // Signaled WRITEs from A on connection index, each completing on its CQ
  task automatic writes(int index, int count);
    for (int step = 0; step < count; step++) void'(env.transfer(0, index, DESC_WRITE, 300, 1));
    env.ring_both(0, index);
  endtask

  initial if (test_chosen("top_completions")) begin
    conn_cfg_t cfg;
    bit [31:0] key;
    bit [31:0] value;
    longint unsigned count;
    vtr_msg msg;

    env.start();
    env.basic_setup(0, 64'h0010_0000);
    for (int vector = 1; vector < 4; vector++) env.vector_set(0, vector, 0);

    // CQ 1: eight entries, wraps four times, phase flips each pass
    env.cq_create(0, 1, 3, 1, 4, 0);
    cfg = env.default_conn(21, 21);
    cfg.cq_a = 1;
    env.conn_pair(cfg);
    env.auto_consume = 0;
    for (int batch = 0; batch < 8; batch++) begin
      writes(21, 4);
      env.wait_quiet(400000);
      env.cq_doorbell(0, 1, 0);
    end

    // Arming: by count of four, then at once with CQEs already pending
    env.cq_doorbell(0, 1, 1);
    writes(21, 4);
    env.wait_quiet(400000);
    repeat (3000) @(posedge env.clk);
    writes(21, 2);
    env.wait_quiet(400000);
    env.cq_arm_at(0, 1, env.model.ends[0].cqs[1].produced - 2);
    repeat (3000) @(posedge env.clk);
    env.cq_doorbell(0, 1, 0);

    // Moderation by time: one CQE, count out of reach, two ticks
    env.cq_create(0, 2, 6, 2, 1000, 2);
    cfg = env.default_conn(22, 22);
    cfg.cq_a = 2;
    env.conn_pair(cfg);
    env.cq_doorbell(0, 2, 1);
    env.model.ends[0].interrupts_due[2]++;
    writes(22, 1);
    env.wait_quiet(400000);
    repeat (3000) @(posedge env.clk);

    // A masked vector holds its message until a later set clears the mask
    env.vector_set(0, 3, 1);
    env.cq_create(0, 3, 6, 3, 1, 0);
    cfg = env.default_conn(23, 23);
    cfg.cq_a = 3;
    env.conn_pair(cfg);
    env.cq_doorbell(0, 3, 1);
    writes(23, 1);
    env.wait_quiet(400000);
    env.cq_doorbell(0, 3, 1);
    writes(23, 1);
    env.wait_quiet(400000);
    repeat (3000) @(posedge env.clk);
    env.vector_set(0, 3, 0);
    repeat (3000) @(posedge env.clk);
    if (env.model.ends[0].interrupts_seen[3] != 1)
      env.fail(
          $sformatf(
          "%0d messages on the unmasked vector, expected one", env.model.ends[0].interrupts_seen[3]
          ));

    // Overflow: a two-entry CQ that nobody consumes
    env.cq_create(0, 4, 1, 0, 1, 0);
    cfg = env.default_conn(24, 24);
    cfg.cq_a = 4;
    env.conn_pair(cfg);
    writes(24, 2);
    env.wait_quiet(400000);
    for (int step = 0; step < 2; step++) begin
      msg = env.transfer(0, 24, DESC_WRITE, 300, 1);
      msg.signaled = 0;  // its CQE is discarded by the overflow
    end
    env.ring_both(0, 24);
    repeat (20000) @(posedge env.clk);
    env.counter(0, STAT_CQ_OVERFLOWS, count);
    if (count != 2) env.fail($sformatf("CQ_OVERFLOWS is %0d after two CQEs past a full CQ", count));
    env.expect_event(0, 2, 8'd0, 4);
    env.reg_expect(0, REG_STATUS, 32'h1, 32'h5);

    if (env.model.ends[0].interrupts_seen[1] != 2)
      env.fail($sformatf(
               "%0d messages on vector 1, expected two", env.model.ends[0].interrupts_seen[1]));
    if (env.model.ends[0].interrupts_seen[2] != 1) env.fail("the time moderation sent no message");
    env.end_checks();
    env.finish();
  end

endmodule
