// Reset of instance B in mid-traffic: A's connections time out into error, then all works again.
module vtr_top_reset_traffic_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  localparam int PAIRS = 4;

  task automatic traffic(int base, int messages);
    for (int pair = 0; pair < PAIRS; pair++) begin
      for (int step = 0; step < messages; step++)
      for (int side = 0; side < 2; side++)
      void'(env.transfer(
          side, base + pair, 8'(1 + (step + side) % 2), env.rng.range(2000, 30000), 1
      ));
      env.ring_both(0, base + pair);
      env.ring_both(1, base + pair);
    end
  endtask

  initial if (test_chosen("top_reset_traffic")) begin
    conn_cfg_t cfg;
    bit seen[int];
    bit [31:0] value;

    env.start();
    env.backpressure(85);
    for (int end_index = 0; end_index < 2; end_index++)
    env.reg_write(end_index, REG_RETRY_LIMIT, 32'd1);
    env.basic_setup(0, 64'h0100_0000);
    for (int pair = 0; pair < PAIRS; pair++) begin
      cfg = env.default_conn(10 + pair, 10 + pair);
      cfg.rto = 8;
      env.conn_pair(cfg);
    end

    // Traffic both ways, then B is reset with bursts open on every port
    traffic(10, 12);
    repeat (200000) begin
      if (env.model.cqes_checked >= 8) break;
      @(posedge env.clk);
    end
    if (env.model.cqes_checked < 8) env.fail("traffic made no progress before the reset");
    env.reset_end(1, 20);

    // Every connection at A ends in error with RETRY_EXCEEDED and raises one event
    env.wait_quiet(2000000);
    for (int pair = 0; pair < PAIRS; pair++) begin
      bit [1:0] state;
      bit [7:0] cause;
      env.query_state(0, 10 + pair, state, cause);
      if (state != 2'd2 || cause != ST_RETRY_EXCEEDED)
        env.fail($sformatf(
                 "connection %0d at A: state %0d cause %0d after the peer's reset",
                 10 + pair,
                 state,
                 cause
                 ));
    end
    for (int event_index = 0; event_index < PAIRS; event_index++) begin
      env.event_data(0, value);
      if (!value[31] || value[30:28] != 3'd1 || value[27:20] != ST_RETRY_EXCEEDED)
        env.fail($sformatf("event %h", value));
      seen[int'(value[11:0])] = 1;
    end
    if (seen.size() != PAIRS)
      env.fail($sformatf("events named %0d connections, expected %0d", seen.size(), PAIRS));

    // The reset instance works again after re-creation
    for (int pair = 0; pair < PAIRS; pair++) env.conn_destroy(0, 10 + pair);
    env.basic_setup_end(1, 0, 64'h0100_0000);
    for (int pair = 0; pair < PAIRS; pair++) env.conn_pair(env.default_conn(20 + pair, 20 + pair));
    traffic(20, 4);
    env.wait_quiet(2000000);
    env.end_checks();
    env.finish();
  end

endmodule
