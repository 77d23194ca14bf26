// The release lateness histogram counts one release per data frame sent, across idle gaps.
module vtr_top_release_count_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  localparam int INDEX = 110;
  localparam int ROUNDS = 4;
  localparam int LENGTHS[3] = '{500, 2000, 3000};  // one, two and three packets

  initial if (test_chosen("top_release_count")) begin
    conn_cfg_t cfg;
    longint unsigned value;
    longint unsigned released;
    longint unsigned frames;
    longint unsigned acks;

    env.start();
    env.basic_setup(0, 64'h0010_0000);
    cfg = env.default_conn(INDEX, INDEX);
    cfg.mtu_code = 0;
    env.conn_pair(cfg);
    for (int end_index = 0; end_index < 2; end_index++)
    env.reg_write(end_index, REG_STATS_CONTROL, 32'h1);

    // Messages posted, sent until the connection runs out of work, posted again
    for (int round = 0; round < ROUNDS; round++) begin
      foreach (LENGTHS[index]) void'(env.transfer(0, INDEX, DESC_WRITE, LENGTHS[index], 1));
      env.ring_both(0, INDEX);
      env.wait_quiet(300000);
      repeat (2000) @(posedge env.clk);

      // ACK frames are not paced and not counted, data frames each once
      for (int end_index = 0; end_index < 2; end_index++) begin
        released = 0;
        for (int bin = 0; bin < 8; bin++) begin
          env.counter(end_index, STAT_RELEASE_LATE_BIN0 + 16'(8 * bin), value);
          released += value;
        end
        env.counter(end_index, STAT_TX_FRAMES, frames);
        env.counter(end_index, STAT_TX_ACKS, acks);
        env.note($sformatf("round %0d, end %0d: %0d releases in the histogram, %0d data frames sent",
                           round, end_index, released, frames - acks));
        if (released != frames - acks)
          env.fail($sformatf(
                   "round %0d, end %0d: the release histogram holds %0d, but %0d data frames were sent",
                   round,
                   end_index,
                   released,
                   frames - acks
                   ));
      end
    end
    env.end_checks();
    env.finish();
  end

endmodule
