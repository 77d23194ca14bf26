// ACK frames at the MAC with one ACK request per applied packet.
module vtr_top_ack_rate_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  localparam int PACKETS = 2000;
  localparam int SPACING = 6;
  localparam int PAYLOAD_BYTES = 64;
  localparam int KEEP_PERCENT = 98;  // ACK frames per packet needed when no request has to merge

  longint injected_at[PACKETS];

  initial if (test_chosen("top_ack_rate")) begin
    vtr_conn conns[$];
    vtr_region region;
    vtr_frame frames[$];
    longint unsigned targets[$];
    longint unsigned value;
    int conn_count;
    int position_of[bit [23:0]];  // connection position by the number A puts in its ACKs
    bit [23:0] cumulative[$];
    int covered[$];  // packets of each connection that its ACKs cover
    int ack_count;
    int data_count;
    longint first_ack;
    longint last_ack;
    longint latency_sum;
    longint latency_max;
    longint cycles;
    real ack_spacing;
    string name;

    if (!$value$plusargs("ack_conns=%d", conn_count)) conn_count = 1;
    name = conn_count > 1 ? "top_ack_rate_conns" : "top_ack_rate";

    // Instance A alone, fed by the bench as in top_rx_small. Every frame
    // A sends is kept and read here, and the link drops it.
    env.model_frames = 0;
    env.model_cqes = 0;
    env.keep_frames = 1;
    env.u_link.ab.cut = 1;
    env.start();
    env.reg_write(0, REG_ACK_COALESCE, 32'd1);
    env.basic_setup_end(0, 0, 64'h0010_0000);
    region = env.model.ends[0].regions[1];

    for (int index = 0; index < conn_count; index++) begin
      conn_cfg_t cfg;
      vtr_conn conn;
      vtr_conn peer;
      cfg = env.default_conn(1 + index, 1 + index);
      cfg.mtu_code = 0;
      conn = env.conn_object(0, 1 + index, cfg);
      peer = env.conn_object(1, 1 + index, cfg);
      conn.local_number = 24'h001000 + 24'(1 + index);
      conn.remote_number = 24'h000777 + 24'(index);
      peer.local_number = conn.remote_number;
      peer.remote_number = conn.local_number;
      env.conn_create(conn, cfg, ERR_OK);
      env.model.add_conn(conn, peer);
      conns.push_back(conn);
      position_of[conn.remote_number] = index;
      cumulative.push_back(conn.recv_psn);
      covered.push_back(0);
    end

    // One-packet WRITEs without ACK_REQ, so only the coalescing count of
    // one asks for each ACK
    for (int index = 0; index < PACKETS; index++) begin
      vtr_hdr_t header;
      vtr_conn conn;
      byte unsigned payload[$];
      longint unsigned va;
      int number;
      conn = conns[index%conn_count];
      number = index / conn_count;
      va = env.data_va[0] + 64'(PAYLOAD_BYTES * index);
      targets.push_back(va);
      payload.delete();
      for (int offset = 0; offset < PAYLOAD_BYTES; offset++) payload.push_back(env.rng.byte_value());
      header = '0;
      header.dst_mac = env.end_mac(0);
      header.src_mac = env.end_mac(1);
      header.src_ip = {96'h0, env.end_ip4(1)};
      header.dst_ip = {96'h0, env.end_ip4(0)};
      header.ecn = ECN_ECT0;
      header.sport = conn.sport;
      header.dport = 16'h12B8;
      header.opcode = OPC_WRITE;
      header.flags = 8'b0001_1000;
      header.dconn = conn.local_number;
      header.psn = conn.recv_psn + 24'(number);
      header.msg_id = 32'(number);
      header.msg_len = 32'(PAYLOAD_BYTES);
      header.key = env.data_key[0];
      header.vaddr = va;
      frames.push_back(build_frame(header, payload));
    end

    foreach (frames[index]) begin
      env.u_link.ba.inject(frames[index]);
      injected_at[index] = env.cycle;
      repeat (SPACING) @(posedge env.clk);
    end
    for (int wait_cycles = 0; wait_cycles < 100000 && !env.u_link.ba.idle(); wait_cycles++)
      @(posedge env.clk);
    if (!env.u_link.ba.idle())
      env.fail($sformatf("the receive port took %0d of %0d frames", env.u_link.ba.frames_out, PACKETS));
    repeat (5000) @(posedge env.clk);

    // ACK FRAMES
    // Each ACK only moves forward, carries no bitmap on in-order traffic,
    // and covers only packets whose bytes had landed when it was sent
    ack_count = 0;
    data_count = 0;
    latency_sum = 0;
    latency_max = 0;
    foreach (env.sent[0][frame_index]) begin
      vtr_frame frame;
      vtr_hdr_t header;
      int payload_offset;
      int payload_length;
      int position;
      int advance;
      frame = env.sent[0][frame_index];
      if (parse_frame(frame, header, payload_offset, payload_length) != PARSE_OK) begin
        env.fail("A sent a frame that fails its checks");
        continue;
      end
      if (header.opcode != OPC_ACK) begin
        data_count++;
        continue;
      end
      if (ack_count == 0) first_ack = frame.cycle;
      last_ack = frame.cycle;
      ack_count++;
      if (!position_of.exists(header.dconn)) begin
        env.fail($sformatf("ACK for connection number %h", header.dconn));
        continue;
      end
      position = position_of[header.dconn];
      if (header.syndrome != 0 || header.sack_map != 0)
        env.fail($sformatf(
                 "ACK with syndrome %0d and bitmap %h on in-order traffic",
                 header.syndrome,
                 header.sack_map
                 ));
      advance = psn_diff(header.psn, cumulative[position]);
      if (advance >= PSN_MOD / 2 || covered[position] + advance > (PACKETS - position + conn_count - 1) / conn_count) begin
        env.fail($sformatf(
                 "connection %0d: ACK for %h after %h", position, header.psn, cumulative[position]));
        continue;
      end
      for (int step = 0; step < advance; step++) begin
        int packet;
        longint landed;
        packet = (covered[position] + step) * conn_count + position;
        landed = env.host_landed(0, region.translate(targets[packet]));
        if (landed < 0 || landed > frame.cycle)
          env.fail($sformatf(
                   "ACK in cycle %0d covers packet %0d, which landed in cycle %0d",
                   frame.cycle,
                   packet,
                   landed
                   ));
        if (frame.cycle - injected_at[packet] > latency_max)
          latency_max = frame.cycle - injected_at[packet];
        latency_sum += frame.cycle - injected_at[packet];
      end
      covered[position] += advance;
      cumulative[position] = header.psn;
    end
    foreach (conns[position]) begin
      int expected;
      expected = (PACKETS - position + conn_count - 1) / conn_count;
      if (covered[position] != expected)
        env.fail($sformatf(
                 "connection %0d: the last ACK covers %0d of %0d packets",
                 position,
                 covered[position],
                 expected
                 ));
    end
    if (data_count != 0) env.fail($sformatf("A sent %0d data frames", data_count));
    env.counter(0, STAT_TX_ACKS, value);
    if (value != longint'(ack_count))
      env.fail($sformatf("TX_ACKS reads %0d, the port showed %0d ACK frames", value, ack_count));

    // RATES
    cycles = env.u_link.ba.last_out - env.u_link.ba.first_out + 1;
    $display(
        "MEASURE %s: %0d 64-byte WRITEs on %0d connection%s taken in %0d cycles, one every %0.2f cycles (target 6, make test)",
        name, env.u_link.ba.frames_out, conn_count, conn_count > 1 ? "s" : "", cycles,
        real'(cycles) / real'(PACKETS));
    if (env.u_link.ba.frames_out == PACKETS && cycles > longint'(SPACING * PACKETS + 64))
      env.fail($sformatf("receive path took one packet every %0.2f cycles", real'(cycles) / real'(PACKETS)));
    ack_spacing = ack_count > 1 ? real'(last_ack - first_ack) / real'(ack_count - 1) : 0.0;
    $display(
        "MEASURE %s: ACK_COALESCE 1, %0d ACK frames for %0d packets (%0.3f a packet), one every %0.2f cycles, packet to covering ACK %0.1f cycles on average and %0d at most (make test)",
        name, ack_count, PACKETS, real'(ack_count) / real'(PACKETS), ack_spacing,
        real'(latency_sum) / real'(PACKETS), latency_max);
    if (ack_count > PACKETS)
      env.fail($sformatf("%0d ACK frames for %0d ACK requests", ack_count, PACKETS));

    // Over several connections in turn a request never needs to merge with
    // an earlier one of its connection if the ACK path keeps up with one
    // request every 6 cycles, the receive budget of every per-packet loop
    if (conn_count > 1 && ack_count * 100 < PACKETS * KEEP_PERCENT)
      env.fail($sformatf(
               "%0d ACK frames for %0d requests on %0d connections, where one per request was due",
               ack_count,
               PACKETS,
               conn_count
               ));

    env.report_drops(0);
    env.counter(0, STAT_RX_ADMITTED, value);
    if (value != PACKETS) env.fail($sformatf("%0d of %0d packets admitted", value, PACKETS));
    env.check_rx_balance(0);
    env.finish();
  end

endmodule
