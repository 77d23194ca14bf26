// SEND, WRITE and READ both ways, on IPv4 and IPv6, at every MTU.
module vtr_top_smoke_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  initial if (test_chosen("top_smoke")) begin
    conn_cfg_t cfg;
    int lengths[$];

    lengths = '{1, 63, 64, 65, 1000, 1024, 1025, 4096, 5000, 9000};
    env.start();
    env.basic_setup(0, 64'h0020_0000);

    // Six connections: each MTU on each IP version
    for (int index = 0; index < 6; index++) begin
      cfg = env.default_conn(10 + index, 20 + index);
      cfg.mtu_code = index % 3;
      cfg.ipv6 = index >= 3;
      env.conn_pair(cfg);
    end

    // Every opcode each way on every connection
    for (int index = 0; index < 6; index++) begin
      for (int side = 0; side < 2; side++) begin
        int conn_index;
        conn_index = side == 0 ? 10 + index : 20 + index;
        foreach (lengths[pick]) begin
          bit [7:0] opcode;
          opcode = pick % 3 == 0 ? DESC_SEND : pick % 3 == 1 ? DESC_WRITE : DESC_READ;
          void'(env.transfer(side, conn_index, opcode, lengths[(pick+index)%lengths.size()], 1));
        end
        env.ring_both(side, conn_index);
      end
    end
    env.wait_quiet(400000);
    env.end_checks();
    env.finish();
  end

endmodule
