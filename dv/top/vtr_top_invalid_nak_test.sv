// An invalid-request NAK in mid-message, with later packets already on the wire.
module vtr_top_invalid_nak_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  localparam int INDEX = 7;
  localparam int MTU_BYTES = 1024;
  localparam int FAULT_PACKET = 5;  // packet of the second message that is made invalid
  localparam int RETURN_DELAY = 1500;  // B to A, so that A has sent everything before the NAK lands

  initial if (test_chosen("top_invalid_nak")) begin
    conn_cfg_t cfg;
    vtr_conn sender;
    vtr_conn receiver;
    vtr_msg faulty;
    vtr_msg msg;
    int start;
    bit [23:0] refused;
    bit injected;
    int seen;
    int placed_above;
    int distinct;
    longint unsigned value;
    cmd_results_t results;
    bit [1:0] state;
    bit [7:0] cause;

    env.keep_frames = 1;
    env.start();
    env.basic_setup(0, 64'h0040_0000);
    cfg = env.default_conn(INDEX, INDEX);
    cfg.mtu_code = 0;
    env.conn_pair(cfg);
    sender = env.conn_at(0, INDEX);
    receiver = env.conn_at(1, INDEX);
    env.u_link.ba.delay = RETURN_DELAY;

    // A good WRITE of three packets completes first. A NAK carries the
    // placed PSN of its moment, which may be short of packets admitted just
    // before the refused one, and a message it does not cover is flushed.
    void'(env.transfer(0, INDEX, DESC_WRITE, 3000, 1));
    env.ring_both(0, INDEX);
    env.wait_quiet(100000);

    // The faulty 16-packet WRITE, then three more of six packets each, 37
    // PSNs in all, well inside the window
    faulty = env.transfer(0, INDEX, DESC_WRITE, 16 * MTU_BYTES, 1);
    for (int step = 0; step < 3; step++) void'(env.transfer(0, INDEX, DESC_WRITE, 6000, 1));
    refused = cfg.psn_a + 24'(3 + FAULT_PACKET);

    // The refused packet's first transmission is replaced on the link by a
    // copy with FIRST set at a non-zero offset, which only admission refuses
    env.u_link.ab.drop_packet(OPC_WRITE, receiver.local_number, refused, 1);
    env.model.expect_error(sender, faulty.ring_index, ST_REMOTE_INVALID);
    fork
      begin
        injected = 0;
        seen = 0;
        while (!injected) begin
          @(posedge env.clk);
          while (seen < env.sent[0].size()) begin
            vtr_frame frame;
            vtr_frame bad;
            vtr_hdr_t header;
            byte unsigned payload[$];
            int payload_offset;
            int payload_length;
            frame = env.sent[0][seen];
            seen++;
            payload.delete();
            if (parse_frame(frame, header, payload_offset, payload_length) != PARSE_OK) continue;
            if (header.opcode != OPC_WRITE || header.psn != refused || injected) continue;
            for (int index = 0; index < payload_length; index++)
              payload.push_back(frame.get8(payload_offset + index));
            header.flags[FLAG_FIRST] = 1'b1;
            bad = build_frame(header, payload);
            env.u_link.ab.inject(bad);
            injected = 1;
          end
        end
      end
    join_none
    env.ring_both(0, INDEX);
    env.wait_quiet(300000);
    repeat (4000) @(posedge env.clk);
    if (!injected) env.fail("the packet to refuse was never sent");

    // SENDER
    env.query_state(0, INDEX, state, cause);
    if (state != 2'd2 || cause != ST_REMOTE_INVALID)
      env.fail($sformatf("A after the invalid NAK: state %0d cause %0d", state, cause));
    env.expect_event(0, 1, ST_REMOTE_INVALID, INDEX);
    env.counter(0, STAT_NAK_RX_INVALID, value);
    if (value != 1) env.fail($sformatf("A received %0d invalid NAKs", value));

    // RECEIVER
    // The refused PSN is never admitted, so E and the placed PSN stay at it.
    // No refusal mark is set by an invalid refusal, so every later packet
    // that reached B is judged as usual and placed.
    env.report_drops(1);
    env.counter(1, STAT_NAK_TX_INVALID, value);
    if (value != 1) env.fail($sformatf("B sent %0d invalid NAKs", value));
    env.drop_counter(1, DROP_INVALID, value);
    if (value != 1) env.fail($sformatf("B dropped %0d packets as INVALID", value));
    env.drop_counter(1, DROP_ACCESS, value);
    if (value != 0) env.fail($sformatf("B dropped %0d packets as ACCESS", value));
    env.conn_query(1, INDEX, results);
    if (results[0][1:0] != 2'd1 || results[3][23:0] != refused || results[4][23:0] != refused)
      env.fail($sformatf(
               "B: state word %h, expected PSN %h and placed PSN %h, where %h was refused",
               results[0],
               results[3][23:0],
               results[4][23:0],
               refused
               ));

    // Bytes of every PSN but the refused one that A sent, at their targets
    placed_above = 0;
    distinct = 0;
    foreach (sender.packets[psn]) begin
      vtr_packet packet;
      byte unsigned bytes[$];
      packet = sender.packets[psn];
      bytes.delete();
      distinct++;
      if (packet.msg == null) continue;
      if (24'(psn) == refused) begin
        if (packet.sent > 1) begin
          env.note("A sent the refused PSN again, so its bytes may be placed");
          env.model.forget_bytes(1, packet.msg.rkey, packet.msg.rva + 64'(packet.offset),
                                 packet.payload_length);
        end
        continue;
      end
      msg = packet.msg;
      start = int'(packet.offset);
      for (int index = 0; index < packet.payload_length; index++) bytes.push_back(msg.data[start+index]);
      env.model.ends[1].expect_bytes(msg.rkey, msg.rva + 64'(start), bytes);
      if (psn_diff(24'(psn), refused) < PSN_MOD / 2) placed_above++;
    end
    env.note($sformatf(
             "A sent %0d PSNs, %0d of them above the refused PSN %h", distinct, placed_above, refused
             ));
    if (placed_above == 0) env.fail("no packet above the refused PSN was on the wire");
    env.counter(1, STAT_RX_ADMITTED, value);
    if (sender.packets[int'(refused)].sent == 1 && value != longint'(distinct - 1))
      env.fail($sformatf("B admitted %0d packets, expected %0d", value, distinct - 1));
    env.end_checks();
    env.finish();
  end

endmodule
