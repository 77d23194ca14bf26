// Receive rate of 64-byte payload packets offered one every six cycles.
module vtr_top_rx_small_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  localparam int DEFAULT_PACKETS = 2000;
  localparam int SPACING = 6;
  localparam int PAYLOAD_BYTES = 64;
  localparam int RECV_CREDIT = 64;  // largest receive read-ahead per connection
  localparam int NEAR_LATENCY = 100;  // host latency in cycles for one connection of SENDs

  // Cycles of the first and last CQE instance A writes
  longint first_cqe;
  longint last_cqe;
  int cqes_seen;

  // Page-table reads of instance A for the buffers' region
  longint unsigned table_low;
  longint unsigned table_high;
  int walk_reads;

  always @(posedge env.clk)
    if (env.u_a.u_mem.s_axi_arvalid && env.u_a.u_mem.s_axi_arready &&
        env.u_a.u_mem.s_axi_araddr >= table_low && env.u_a.u_mem.s_axi_araddr < table_high)
      walk_reads++;

  initial if (test_chosen("top_rx_small")) begin
    conn_cfg_t cfg;
    vtr_conn conns[$];
    vtr_region region;
    vtr_frame frames[$];
    longint unsigned targets[$];
    longint unsigned value;
    longint cycles;
    real spacing;
    bit send;
    bit apart;
    int packets;
    int ahead;
    int per_conn;
    int conn_count;
    int rq_log;
    int missing;
    string name;

    // +rx_send offers SENDs into posted receive descriptors in place of
    // WRITEs, and +rx_conns spreads the packets over connections in turn
    send = $test$plusargs("rx_send");
    if (!$value$plusargs("rx_conns=%d", conn_count)) conn_count = 1;
    if (!$value$plusargs("rx_packets=%d", packets)) packets = DEFAULT_PACKETS;
    if (!$value$plusargs("rx_ahead=%d", ahead)) ahead = 4000;
    name = {"top_rx_small", send ? "_send" : "", conn_count > 1 ? "_conns" : ""};
    per_conn = (packets + conn_count - 1) / conn_count;
    rq_log = 1;
    while ((1 << rq_log) < per_conn) rq_log++;

    // +rx_apart gives each connection its own run of consecutive buffers in
    // place of interleaving them, so that every connection walks pages of
    // its own
    apart = $test$plusargs("rx_apart");
    if (apart) name = {name, "_apart"};

    // Instance A alone; the frames stand for a peer that sends nothing else.
    // Receive CQEs go to the model, which knows each SEND from the bench.
    env.model_frames = 0;
    env.model_cqes = send;
    env.u_link.ab.cut = 1;
    env.start();

    // A single connection takes one receive descriptor every 6 cycles, and
    // a read-ahead of at most 64 covers only 384 cycles of host round trip,
    // less once admission catches up after a stall, so that case runs
    // against a nearer host. Spread over connections the default 1 us
    // latency stays.
    if (send) begin
      env.reg_write(0, REG_DESC_CREDIT, 32'(RECV_CREDIT) << 16 | 32'h10);
      if (conn_count == 1) env.host_latency(NEAR_LATENCY, 0);
    end
    env.basic_setup_end(0, 0, 64'h0010_0000);
    table_low  = env.model.ends[0].regions[1].table_pa;
    table_high = table_low + 64'(8 * env.model.ends[0].regions[1].pages.size());

    for (int index = 0; index < conn_count; index++) begin
      vtr_conn conn;
      vtr_conn peer;
      cfg = env.default_conn(1 + index, 1 + index);
      cfg.mtu_code = 0;
      cfg.rq_log = rq_log;
      conn = env.conn_object(0, 1 + index, cfg);
      peer = env.conn_object(1, 1 + index, cfg);
      conn.local_number = 24'h001000 + 24'(1 + index);
      conn.remote_number = 24'h000777 + 24'(index);
      peer.local_number = conn.remote_number;
      peer.remote_number = conn.local_number;
      env.conn_create(conn, cfg, ERR_OK);
      env.model.add_conn(conn, peer);
      conns.push_back(conn);
    end

    // 64-byte messages to consecutive aligned addresses, taking the
    // connections in turn, at consecutive PSNs of each
    for (int index = 0; index < packets; index++) begin
      vtr_hdr_t header;
      vtr_conn conn;
      byte unsigned payload[$];
      longint unsigned va;
      int number;
      conn = conns[index%conn_count];
      number = index / conn_count;
      va = env.data_va[0] + 64'(PAYLOAD_BYTES * (apart ? (index % conn_count) * per_conn + number : index));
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
      header.opcode = send ? OPC_SEND : OPC_WRITE;
      header.flags = 8'b0001_1000 | (number % 32 == 31 ? 8'h80 : 8'h00);
      header.dconn = conn.local_number;
      header.psn = conn.recv_psn + 24'(number);
      header.msg_id = 32'(number);
      header.msg_len = 32'(PAYLOAD_BYTES);
      if (!send) begin
        header.key = env.data_key[0];
        header.vaddr = va;
      end
      frames.push_back(build_frame(header, payload));

      // The peer's SEND as the model sees it, and its receive buffer
      if (send) begin
        vtr_msg msg;
        msg = new();
        msg.end_index = 1;
        msg.conn = conn.index;
        msg.opcode = DESC_SEND;
        msg.length = PAYLOAD_BYTES;
        msg.seq_number = number;
        msg.status = ST_SUCCESS;
        msg.transfers = 1;
        msg.data = payload;
        conn.sends_in.push_back(msg);
        env.fill(0, env.data_key[0], va, PAYLOAD_BYTES, 0, 8'h5A);
        void'(env.post_recv(0, conn.index, va, env.data_key[0], PAYLOAD_BYTES));
      end
    end
    if (send) begin
      foreach (conns[index]) env.ring_rq(0, conns[index].index);
      repeat (ahead) @(posedge env.clk);
    end

    // Offered one every six cycles
    fork
      forever begin
        @(posedge env.clk);
        if (send && env.model.ends[0].cqs[0].produced != cqes_seen) begin
          if (cqes_seen == 0) first_cqe = env.cycle;
          last_cqe  = env.cycle;
          cqes_seen = env.model.ends[0].cqs[0].produced;
        end
      end
    join_none
    foreach (frames[index]) begin
      env.u_link.ba.inject(frames[index]);
      repeat (SPACING) @(posedge env.clk);
    end
    for (int wait_cycles = 0; wait_cycles < 100000 && !env.u_link.ba.idle(); wait_cycles++)
      @(posedge env.clk);
    if (!env.u_link.ba.idle())
      env.fail($sformatf("the receive port took %0d of %0d frames", env.u_link.ba.frames_out, packets));
    // Waiting on the model's count alone, because its quiet check walks
    // every posted receive against every SEND
    if (send && env.u_link.ba.idle()) begin
      for (int wait_cycles = 0; wait_cycles < 200000 && cqes_seen < packets; wait_cycles++)
        @(posedge env.clk);
      env.wait_quiet(1000);
    end
    repeat (5000) @(posedge env.clk);

    cycles  = env.u_link.ba.last_out - env.u_link.ba.first_out + 1;
    spacing = real'(cycles) / real'(env.u_link.ba.frames_out > 0 ? env.u_link.ba.frames_out : 1);
    $display(
        "MEASURE %s: %0d of %0d packets of 64-byte payload on %0d connections taken in %0d cycles, one every %0.2f cycles (target 6, make test)",
        name, env.u_link.ba.frames_out, packets, conn_count, cycles, spacing);
    if (env.u_link.ba.frames_out == packets && cycles > longint'(SPACING * packets + 64))
      env.fail($sformatf("receive path took one packet every %0.2f cycles", spacing));
    if (send) begin
      real cqe_spacing;
      cqe_spacing = cqes_seen > 1 ? real'(last_cqe - first_cqe) / real'(cqes_seen - 1) : 0.0;
      $display(
          "MEASURE %s: %0d receive CQEs written in %0d cycles, one every %0.2f cycles (target 6, make test)",
          name, cqes_seen, last_cqe - first_cqe + 1, cqe_spacing);
      if (cqes_seen != packets) env.fail($sformatf("%0d of %0d receive CQEs written", cqes_seen, packets));
      else if (last_cqe - first_cqe > longint'(SPACING * (packets - 1) + 64))
        env.fail($sformatf("receive CQEs came one every %0.2f cycles", cqe_spacing));
    end
    $display("MEASURE %s: %0d page-table reads for a region of %0d pages of 4 KiB (make test)", name,
             walk_reads, env.model.ends[0].regions[1].pages.size());
    env.report_drops(0);
    env.counter(0, STAT_RX_ADMITTED, value);
    if (value != packets) env.fail($sformatf("%0d of %0d packets admitted", value, packets));

    // Every payload in host memory, and for SENDs the whole image and every
    // CQE against the model
    region = env.model.ends[0].regions[1];
    missing = 0;
    foreach (frames[index])
    for (int offset = 0; offset < PAYLOAD_BYTES; offset++)
    if (env.host_read8(
            0, region.translate(targets[index] + 64'(offset))
        ) != frames[index].get8(
            90 + offset
        )) begin
      if (missing++ < 4) env.fail($sformatf("packet %0d byte %0d not in host memory", index, offset));
      break;
    end
    if (missing > 4) env.fail($sformatf("%0d packets not in host memory", missing));
    if (send) env.check_memory();
    env.check_rx_balance(0);
    env.finish();
  end

endmodule
