// A connection re-created over a receive refusal mark places its new traffic.
module vtr_top_refusal_recreate_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  localparam int INDEX = 6;
  localparam int FIT_BYTES = 5000;  // bytes of the faulty WRITE inside the region

  initial if (test_chosen("top_refusal_recreate")) begin
    conn_cfg_t cfg;
    vtr_conn sender;
    vtr_msg faulty;
    longint unsigned remote_va;
    longint unsigned access_before;
    longint unsigned access_after;
    longint unsigned admitted_before;
    longint unsigned admitted_after;
    longint unsigned value;
    cmd_results_t results;
    bit [23:0] refused;
    bit [1:0] state;
    bit [7:0] cause;

    env.start();
    env.basic_setup(0, 64'h0010_0000);
    cfg = env.default_conn(INDEX, INDEX);
    cfg.mtu_code = 0;
    env.conn_pair(cfg);
    sender = env.conn_at(0, INDEX);

    // ACCESS REFUSAL
    // The first message runs off the end of B's region in its fifth packet,
    // so B refuses PSN psn_a + 4 and marks it. A later WRITE follows on the
    // wire and is dropped under the mark.
    remote_va = env.data_end[1] - 64'(FIT_BYTES);
    env.fill(1, env.data_key[1], remote_va, FIT_BYTES, 0, 8'h3C);
    faulty = env.post(0, INDEX, DESC_WRITE, env.buffer(0, 8192, 1), env.data_key[0], remote_va,
                      env.data_key[1], 8192, 1);
    void'(env.transfer(0, INDEX, DESC_WRITE, 2000, 1));
    env.model.expect_error(sender, faulty.ring_index, ST_REMOTE_ACCESS);
    env.model.forget_bytes(1, env.data_key[1], remote_va, FIT_BYTES);
    env.ring_both(0, INDEX);
    env.wait_quiet(300000);
    repeat (2000) @(posedge env.clk);

    refused = cfg.psn_a + 24'(FIT_BYTES / 1024);
    env.query_state(0, INDEX, state, cause);
    if (state != 2'd2 || cause != ST_REMOTE_ACCESS)
      env.fail($sformatf("A after the access NAK: state %0d cause %0d", state, cause));
    env.expect_event(0, 1, ST_REMOTE_ACCESS, INDEX);
    env.counter(1, STAT_NAK_TX_ACCESS, value);
    if (value != 1) env.fail($sformatf("%0d access NAKs sent for one fault", value));
    env.conn_query(1, INDEX, results);
    if (results[0][1:0] != 2'd1 || results[3][23:0] != refused)
      env.fail($sformatf(
               "B after the refusal: state word %h, expected PSN %h where %h was refused",
               results[0],
               results[3][23:0],
               refused
               ));
    env.drop_counter(1, DROP_ACCESS, access_before);
    env.note($sformatf("B refused PSN %h and dropped %0d packets as ACCESS", refused, access_before));

    // RE-CREATION
    // Both ends are destroyed and created again on the same indices. A's new
    // initial PSN is one above the refused one, so every new packet of the
    // new connection lies in the old mark's range.
    env.conn_destroy(0, INDEX);
    env.conn_destroy(1, INDEX);
    cfg = env.default_conn(INDEX, INDEX);
    cfg.mtu_code = 0;
    cfg.psn_a = refused + 24'd1;
    env.conn_pair(cfg);
    env.counter(1, STAT_RX_ADMITTED, admitted_before);

    // NEW TRAFFIC
    // Every opcode that B judges on A's PSNs, then traffic back to A
    void'(env.transfer(0, INDEX, DESC_WRITE, 3000, 1));
    void'(env.transfer(0, INDEX, DESC_SEND, 2500, 1));
    void'(env.transfer(0, INDEX, DESC_READ, 1500, 1));
    void'(env.transfer(0, INDEX, DESC_WRITE, 64, 1));
    void'(env.transfer(1, INDEX, DESC_WRITE, 4000, 1));
    env.ring_both(0, INDEX);
    env.ring_both(1, INDEX);
    env.wait_quiet(400000);

    env.drop_counter(1, DROP_ACCESS, access_after);
    if (access_after != access_before)
      env.fail($sformatf(
               "%0d packets of the new connection dropped as ACCESS", access_after - access_before));
    env.counter(1, STAT_RX_ADMITTED, admitted_after);
    if (admitted_after - admitted_before != 8)
      env.fail($sformatf(
               "B admitted %0d packets of the new connection, expected 8",
               admitted_after - admitted_before
               ));
    env.query_state(1, INDEX, state, cause);
    if (state != 2'd1) env.fail($sformatf("B's new connection in state %0d", state));
    env.end_checks();
    env.finish();
  end

endmodule
