// Packets that fail two admission checks are refused under the lower cause.
module vtr_top_admission_causes_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  localparam int WRITE_CONN = 90;
  localparam int SEND_CONN = 91;
  localparam int LENGTH = 100;
  localparam int RNR_TICKS = 8;

  bit replaced;

  // Puts a copy of the first frame of A with one PSN on the link in its
  // place, at an offset that is no multiple of the MTU. The link drops the
  // original. With flip_key the key tag is wrong as well.
  task automatic replace_first(bit [7:0] opcode, bit [23:0] psn, int offset, bit flip_key);
    int seen;
    replaced = 0;
    seen = 0;
    while (!replaced) begin
      @(posedge env.clk);
      while (seen < env.sent[0].size()) begin
        vtr_frame frame;
        vtr_hdr_t header;
        byte unsigned payload[$];
        int payload_offset;
        int payload_length;
        frame = env.sent[0][seen];
        seen++;
        if (parse_frame(frame, header, payload_offset, payload_length) != PARSE_OK) continue;
        if (header.opcode != opcode || header.psn != psn || replaced) continue;
        payload.delete();
        for (int index = offset; index < payload_length; index++)
        payload.push_back(frame.get8(payload_offset + index));
        header.offset = 32'(offset);
        header.flags[FLAG_FIRST] = 1'b0;
        if (flip_key) header.key = header.key ^ 32'h0000_0400;
        env.u_link.ab.inject(build_frame(header, payload));
        replaced = 1;
      end
    end
  endtask

  // The first NAK B sent toward a connection number
  task automatic check_first_nak(string name, bit [23:0] number, bit [23:0] psn,
                                 bit [7:0] syndrome);
    foreach (env.sent[1][index]) begin
      vtr_hdr_t header;
      int payload_offset;
      int payload_length;
      if (parse_frame(env.sent[1][index], header, payload_offset, payload_length) != PARSE_OK)
        continue;
      if (header.opcode != OPC_ACK || header.dconn != number || header.syndrome == 0) continue;
      if (header.syndrome != syndrome || header.msg_id[23:0] != psn)
        env.fail($sformatf("%s: first NAK has syndrome %0d for PSN %h, expected %0d for %h", name,
                           header.syndrome, header.msg_id[23:0], syndrome, psn));
      return;
    end
    env.fail($sformatf("%s: B sent no NAK", name));
  endtask

  // Drop counts and NAKs sent by B since the last call
  longint unsigned last_drops[3];
  longint unsigned last_naks[3];

  task automatic refusals(output longint unsigned drops[3], output longint unsigned naks[3]);
    longint unsigned value;
    for (int cause = 0; cause < 3; cause++) begin
      env.drop_counter(1, DROP_RNR + cause, value);
      drops[cause] = value - last_drops[cause];
      last_drops[cause] = value;
      env.counter(1, STAT_NAK_TX_RNR + 16'(8 * cause), value);
      naks[cause] = value - last_naks[cause];
      last_naks[cause] = value;
    end
  endtask

  initial if (test_chosen("top_admission_causes")) begin
    conn_cfg_t cfg;
    vtr_conn conn;
    vtr_msg msg;
    longint unsigned drops[3];
    longint unsigned naks[3];
    bit [1:0] state;
    bit [7:0] cause;

    env.keep_frames = 1;
    env.start();
    for (int end_index = 0; end_index < 2; end_index++)
    env.reg_write(end_index, REG_RNR_DELAY, 32'(RNR_TICKS));
    env.basic_setup(0, 64'h0010_0000);
    foreach (last_drops[cause]) begin
      last_drops[cause] = 0;
      last_naks[cause]  = 0;
    end

    // WRITE WITH A WRONG KEY TAG AT OFFSET 5
    // ACCESS (18) comes before INVALID (19): an access NAK, and A's
    // descriptor completes with REMOTE_ACCESS.
    cfg = env.default_conn(WRITE_CONN, WRITE_CONN);
    cfg.mtu_code = 0;
    env.conn_pair(cfg);
    conn = env.conn_at(0, WRITE_CONN);
    env.u_link.ab.drop_packet(OPC_WRITE, conn.remote_number, conn.send_psn, 1);
    msg = env.transfer(0, WRITE_CONN, DESC_WRITE, LENGTH, 1);
    env.model.expect_error(conn, msg.ring_index, ST_REMOTE_ACCESS);
    env.model.forget_bytes(1, msg.rkey, msg.rva, LENGTH);
    env.ring_both(0, WRITE_CONN);
    replace_first(OPC_WRITE, conn.send_psn, 5, 1);
    env.wait_quiet(200000);
    repeat (2000) @(posedge env.clk);
    refusals(drops, naks);
    env.note($sformatf("WRITE: drops RNR %0d ACCESS %0d INVALID %0d, NAKs %0d %0d %0d", drops[0],
                       drops[1], drops[2], naks[0], naks[1], naks[2]));
    if (drops[1] != 1 || drops[2] != 0 || naks[1] != 1 || naks[2] != 0)
      env.fail("WRITE with a wrong key tag at offset 5 was not refused as ACCESS alone");
    check_first_nak("WRITE", conn.local_number, conn.send_psn, 8'd2);
    env.query_state(0, WRITE_CONN, state, cause);
    if (state != 2'd2 || cause != ST_REMOTE_ACCESS)
      env.fail($sformatf("A after the refused WRITE: state %0d cause %0d", state, cause));
    env.expect_event(0, 1, ST_REMOTE_ACCESS, WRITE_CONN);

    // SEND WITH NO RECEIVE DESCRIPTOR AT OFFSET 17
    // RNR (17) comes before INVALID (19): an RNR NAK, A waits and sends
    // the SEND again, and it completes once the descriptor is posted.
    cfg = env.default_conn(SEND_CONN, SEND_CONN);
    cfg.mtu_code = 0;
    env.conn_pair(cfg);
    conn = env.conn_at(0, SEND_CONN);
    env.u_link.ab.drop_packet(OPC_SEND, conn.remote_number, conn.send_psn, 1);
    void'(env.post(0, SEND_CONN, DESC_SEND, env.buffer(0, LENGTH, 1), env.data_key[0], 64'h0, 32'h0,
                   LENGTH, 1));
    env.ring_sq(0, SEND_CONN);
    replace_first(OPC_SEND, conn.send_psn, 17, 0);
    repeat (2000) @(posedge env.clk);
    refusals(drops, naks);
    env.note($sformatf("SEND: drops RNR %0d ACCESS %0d INVALID %0d, NAKs %0d %0d %0d", drops[0],
                       drops[1], drops[2], naks[0], naks[1], naks[2]));
    if (drops[0] != 1 || drops[2] != 0 || naks[0] != 1 || naks[2] != 0)
      env.fail("SEND with no receive descriptor at offset 17 was not refused as RNR alone");
    check_first_nak("SEND", conn.local_number, conn.send_psn, 8'd1);
    void'(env.post_recv(1, SEND_CONN, env.buffer(1, LENGTH + 32, 0), env.data_key[1], LENGTH + 32));
    env.ring_rq(1, SEND_CONN);
    env.wait_quiet(200000);
    env.query_state(0, SEND_CONN, state, cause);
    if (state != 2'd1) env.fail($sformatf("A after the RNR: state %0d cause %0d", state, cause));
    env.end_checks();
    env.finish();
  end

endmodule
