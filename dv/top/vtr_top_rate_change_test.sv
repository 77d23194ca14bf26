// Rates respecified in mid-burst: the old rate before the change, the new one after it.
module vtr_top_rate_change_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  localparam real OLD_RATE = 3.75;  // 10 Gb/s in bytes per cycle
  localparam real NEW_RATE = 7.5;  // 20 Gb/s

  // Frame bytes per cycle over the data frames sent between two cycles
  function automatic real rate_between(longint first, longint last);
    longint bytes;
    longint start;
    longint stop;
    bytes = 0;
    start = -1;
    stop  = -1;
    foreach (env.sent[0][index]) begin
      longint cycle;
      cycle = env.sent[0][index].cycle;
      if (cycle < first || cycle > last || env.sent[0][index].get8(TH_OFS4) == OPC_ACK) continue;
      if (start < 0) start = cycle;
      else bytes += env.sent[0][index].size();
      stop = cycle;
    end
    return stop > start ? real'(bytes) / real'(stop - start) : 0.0;
  endfunction

  initial if (test_chosen("top_rate_change")) begin
    conn_cfg_t cfg;
    cmd_args_t args;
    cmd_results_t results;
    longint changed;
    real before_rate;
    real after_rate;

    env.keep_frames = 1;
    env.start();
    env.basic_setup(1, 64'h0100_0000);
    cfg = env.default_conn(70, 70);
    cfg.average = 32'(OLD_RATE * 16777216.0);
    cfg.peak = 32'(2.0 * OLD_RATE * 16777216.0);
    cfg.burst = 32'd8192;
    env.conn_pair(cfg);
    void'(env.transfer(0, 70, DESC_WRITE, 1024 * 1024, 1));
    env.ring_both(0, 70);
    repeat (150000) @(posedge env.clk);

    // New rates while a burst is under way
    args = '{default: 0};
    args[0] = 32'd70;
    args[21] = 32'h1;
    args[18] = 32'(2.0 * NEW_RATE * 16777216.0);
    args[19] = 32'(NEW_RATE * 16777216.0);
    args[20] = 32'd8192;
    env.command_expect(0, CMD_CONN_MODIFY, args, 22, ERR_OK, results);
    changed = env.cycle;
    env.wait_quiet(2000000);

    before_rate = rate_between(20000, changed - 10000);
    after_rate  = rate_between(changed + 10000, env.last_data[0]);
    $display(
        "MEASURE top_rate_change: %0.3f bytes per cycle before the change (programmed %0.3f), %0.3f after (programmed %0.3f)",
        before_rate, OLD_RATE, after_rate, NEW_RATE);
    if (before_rate > 1.02 * OLD_RATE || before_rate < 0.98 * OLD_RATE)
      env.fail("rate before the change is off");
    if (after_rate > 1.02 * NEW_RATE || after_rate < 0.98 * NEW_RATE)
      env.fail("rate after the change is off");
    env.end_checks();
    env.finish();
  end

endmodule
