// Reset of one instance in mid-traffic: the peer's connections time out into error, then all works again.
module vtr_top_reset_traffic_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  localparam int PAIRS = 4;
  localparam int OPEN_WAIT = 400000;  // cycles to find every burst open at once

  // Frames part way through on each stream of each instance
  bit tx_open[2];
  bit rx_open[2];

  always @(posedge env.clk) begin
    if (env.a_tx_tvalid && env.a_tx_tready) tx_open[0] <= !env.a_tx_tlast;
    if (env.b_tx_tvalid && env.b_tx_tready) tx_open[1] <= !env.b_tx_tlast;
    if (env.a_rx_tvalid && env.a_rx_tready) rx_open[0] <= !env.a_rx_tlast;
    if (env.b_rx_tvalid && env.b_rx_tready) rx_open[1] <= !env.b_rx_tlast;
  end

  // A host write burst with beats still to come, a host read waiting for
  // data, and a frame part way through on both streams
  function automatic bit bursts_open(int end_index);
    bit write_open;
    bit read_open;
    if (end_index == 0) begin
      write_open = env.u_a.u_mem.w_open != null || env.u_a.u_mem.aw_waiting.size() != 0;
      read_open  = env.u_a.u_mem.pending_reads != 0;
    end else begin
      write_open = env.u_b.u_mem.w_open != null || env.u_b.u_mem.aw_waiting.size() != 0;
      read_open  = env.u_b.u_mem.pending_reads != 0;
    end
    return write_open && read_open && tx_open[end_index] && rx_open[end_index];
  endfunction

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
    int reset;
    int survivor;

    // +reset_end picks the instance reset (B unless told), and +reset_open
    // holds the reset until every burst of that instance is open
    if (!$value$plusargs("reset_end=%d", reset)) reset = 1;
    survivor = 1 - reset;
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

    // Traffic both ways, then one instance is reset with bursts open
    traffic(10, 12);
    repeat (200000) begin
      if (env.model.cqes_checked >= 8) break;
      @(posedge env.clk);
    end
    if (env.model.cqes_checked < 8) env.fail("traffic made no progress before the reset");
    if ($test$plusargs("reset_open")) begin
      int waited;
      for (waited = 0; waited < OPEN_WAIT && !bursts_open(reset); waited++) @(posedge env.clk);
      if (waited == OPEN_WAIT)
        env.fail($sformatf("end %0d never had every burst open at once in %0d cycles", reset, OPEN_WAIT));
      else env.note($sformatf("end %0d reset with a host write, a host read and both streams open", reset));
    end
    env.reset_end(reset, 20);

    // Every connection of the survivor ends in error with RETRY_EXCEEDED and
    // raises one event
    env.wait_quiet(2000000);
    for (int pair = 0; pair < PAIRS; pair++) begin
      bit [1:0] state;
      bit [7:0] cause;
      env.query_state(survivor, 10 + pair, state, cause);
      if (state != 2'd2 || cause != ST_RETRY_EXCEEDED)
        env.fail($sformatf(
                 "connection %0d at end %0d: state %0d cause %0d after the peer's reset",
                 10 + pair,
                 survivor,
                 state,
                 cause
                 ));
    end
    for (int event_index = 0; event_index < PAIRS; event_index++) begin
      env.event_data(survivor, value);
      if (!value[31] || value[30:28] != 3'd1 || value[27:20] != ST_RETRY_EXCEEDED)
        env.fail($sformatf("event %h", value));
      seen[int'(value[11:0])] = 1;
    end
    if (seen.size() != PAIRS)
      env.fail($sformatf("events named %0d connections, expected %0d", seen.size(), PAIRS));

    // The reset instance works again after re-creation
    for (int pair = 0; pair < PAIRS; pair++) env.conn_destroy(survivor, 10 + pair);
    env.basic_setup_end(reset, 0, 64'h0100_0000);
    for (int pair = 0; pair < PAIRS; pair++) env.conn_pair(env.default_conn(20 + pair, 20 + pair));
    traffic(20, 4);
    env.wait_quiet(2000000);
    env.end_checks();
    env.finish();
  end

endmodule
