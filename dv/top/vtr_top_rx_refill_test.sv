// Receive descriptor read-ahead of several connections refilled over rounds of SENDs.
module vtr_top_rx_refill_test #(
    parameter int CONN_COUNT = 4096
);
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  localparam int ROUNDS = 4;
  localparam int PER_ROUND = 64;  // receive descriptors posted per connection and round
  localparam int RECV_CREDIT = 64;
  localparam int IDLE_CYCLES = 8000;
  localparam int SPACING = 6;
  localparam int PAYLOAD_BYTES = 64;
  localparam int RQ_LOG = 7;

  // Receive ring reads of instance A, by connection and ring slot, counted
  // in descriptors. A read covers two descriptors a beat.
  longint unsigned ring_low[$];
  longint unsigned ring_high[$];
  int slot_reads[int][int];
  int ring_reads[int];
  int again_reads[int];  // reads whose first descriptor was read before
  int outside_reads[int];

  always @(posedge env.clk)
    if (env.u_a.u_mem.s_axi_arvalid && env.u_a.u_mem.s_axi_arready) begin
      longint unsigned addr;
      addr = 64'(env.u_a.u_mem.s_axi_araddr);
      foreach (ring_low[conn])
      if (addr >= ring_low[conn] && addr < ring_high[conn]) begin
        int first;
        first = int'((addr - ring_low[conn]) / 64'(RDESC_BYTES));
        ring_reads[conn]++;
        if (slot_reads[conn].exists(first) && slot_reads[conn][first] != 0) again_reads[conn]++;
        for (int slot = first; slot < first + 2 * (int'(env.u_a.u_mem.s_axi_arlen) + 1); slot++)
          if (slot_reads[conn].exists(slot)) slot_reads[conn][slot]++;
          else outside_reads[conn]++;
      end
    end

  initial if (test_chosen("top_rx_refill")) begin
    conn_cfg_t cfg;
    vtr_conn conns[$];
    vtr_frame frames[int][$];
    longint unsigned value;
    longint unsigned rnr_before;
    int conn_count;
    int numbers[$];
    int stride;
    int cqes_expected;
    int refused_total;
    int reread_total;
    int short_total;
    string name;

    if (!$value$plusargs("refill_conns=%d", conn_count)) conn_count = 8;
    name = $sformatf("top_rx_refill_%0d", conn_count);

    // Instance A alone, fed SENDs by the bench as a peer that sends nothing
    // else and never needs an ACK
    env.model_frames = 0;
    env.model_cqes = 1;
    env.u_link.ab.cut = 1;
    env.start();
    env.reg_write(0, REG_DESC_CREDIT, 32'(RECV_CREDIT) << 16 | 32'h10);
    env.basic_setup_end(0, 2, 64'h0020_0000);

    // Connection indices drawn at random, so that a seed sweep meets every
    // way the descriptor store can be shared out, or with +refill_stride a
    // fixed run of them that stride apart
    if ($value$plusargs("refill_stride=%d", stride))
      for (int index = 0; index < conn_count; index++) numbers.push_back((1 + stride * index) % CONN_COUNT);
    while (numbers.size() < conn_count) begin
      int number;
      number = int'(env.rng.range(1, CONN_COUNT - 1));
      if (numbers.find(item) with (item == number).size() == 0) numbers.push_back(number);
    end
    env.note($sformatf("%s: connections %p", name, numbers));

    for (int index = 0; index < conn_count; index++) begin
      vtr_conn conn;
      vtr_conn peer;
      cfg = env.default_conn(numbers[index], numbers[index]);
      cfg.mtu_code = 0;
      cfg.rq_log = RQ_LOG;
      conn = env.conn_object(0, numbers[index], cfg);
      peer = env.conn_object(1, numbers[index], cfg);
      conn.local_number = 24'h002000 + 24'(index);
      conn.remote_number = 24'h000888 + 24'(index);
      peer.local_number = conn.remote_number;
      peer.remote_number = conn.local_number;
      env.conn_create(conn, cfg, ERR_OK);
      env.model.add_conn(conn, peer);
      conns.push_back(conn);
      ring_low.push_back(conn.rq_base);
      ring_high.push_back(conn.rq_base + 64'(RDESC_BYTES << RQ_LOG));
      ring_reads[index] = 0;
      again_reads[index] = 0;
      outside_reads[index] = 0;
    end

    cqes_expected = 0;
    refused_total = 0;
    reread_total = 0;
    short_total = 0;
    for (int round = 0; round < ROUNDS; round++) begin
      int unread;
      int reread;
      int round_reads;
      int refused;

      // POST AND RING
      foreach (conns[index]) begin
        again_reads[index] = 0;
        slot_reads[index].delete();
        for (int number = round * PER_ROUND; number < (round + 1) * PER_ROUND; number++)
          slot_reads[index][number%(1<<RQ_LOG)] = 0;
      end
      foreach (conns[index]) begin
        vtr_conn conn;
        conn = conns[index];
        for (int number = round * PER_ROUND; number < (round + 1) * PER_ROUND; number++) begin
          vtr_hdr_t header;
          vtr_msg msg;
          byte unsigned payload[$];
          longint unsigned va;
          va = env.data_va[0] + 64'(PAYLOAD_BYTES * (index * ROUNDS * PER_ROUND + number));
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
          header.opcode = OPC_SEND;
          header.flags = 8'b0001_1000 | (number % 32 == 31 ? 8'h80 : 8'h00);
          header.dconn = conn.local_number;
          header.psn = conn.recv_psn + 24'(number);
          header.msg_id = 32'(number);
          header.msg_len = 32'(PAYLOAD_BYTES);
          frames[index].push_back(build_frame(header, payload));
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
      foreach (conns[index]) env.ring_rq(0, conns[index].index);

      // IDLE WINDOW
      // Nothing is freed here, so every posted descriptor must be read once
      // and none again.
      repeat (IDLE_CYCLES) @(posedge env.clk);
      unread = 0;
      reread = 0;
      round_reads = 0;
      foreach (conns[index]) begin
        int read_count;
        int extra;
        read_count = 0;
        extra = 0;
        foreach (slot_reads[index][slot]) begin
          if (slot_reads[index][slot] != 0) read_count++;
          if (slot_reads[index][slot] > 1) extra += slot_reads[index][slot] - 1;
        end
        round_reads += ring_reads[index];
        if (read_count < PER_ROUND) begin
          if (unread == 0)
            env.fail($sformatf("%s round %0d: connection %0d has %0d of its %0d posted descriptors read after %0d idle cycles",
                               name, round, conns[index].index, read_count, PER_ROUND, IDLE_CYCLES));
          unread += PER_ROUND - read_count;
        end
        if (extra != 0) begin
          if (reread == 0)
            env.fail($sformatf("%s round %0d: connection %0d read %0d descriptors again while nothing was freed",
                               name, round, conns[index].index, extra));
          reread += extra;
        end
      end
      $display(
          "MEASURE %s: round %0d, %0d ring reads in %0d idle cycles, %0d posted descriptors unread, %0d read again (make test)",
          name, round, round_reads, IDLE_CYCLES, unread, reread);
      short_total += unread;
      reread_total += reread;
      foreach (conns[index]) ring_reads[index] = 0;

      // SENDS
      // One SEND every six cycles, taking the connections in turn
      env.counter(0, STAT_NAK_TX_RNR, rnr_before);
      for (int number = 0; number < PER_ROUND; number++)
      foreach (conns[index]) begin
        env.u_link.ba.inject(frames[index][round*PER_ROUND+number]);
        repeat (SPACING) @(posedge env.clk);
      end
      cqes_expected += conn_count * PER_ROUND;
      for (int wait_cycles = 0; wait_cycles < 20000 && env.model.ends[0].cqs[0].produced < cqes_expected;
           wait_cycles++)
        @(posedge env.clk);
      env.counter(0, STAT_NAK_TX_RNR, value);
      refused = int'(value - rnr_before);
      refused_total += refused;

      // A refused SEND is sent again from the connection's expected PSN, as
      // its peer would after the RNR wait, so that later rounds start clean
      for (int attempt = 0; attempt < 4 && env.model.ends[0].cqs[0].produced < cqes_expected; attempt++)
      foreach (conns[index]) begin
        cmd_results_t results;
        int first;
        env.conn_query(0, conns[index].index, results);
        first = int'(24'(results[3][23:0] - conns[index].recv_psn));
        for (int number = first; number < (round + 1) * PER_ROUND; number++) begin
          env.u_link.ba.inject(frames[index][number]);
          repeat (SPACING) @(posedge env.clk);
        end
        repeat (4000) @(posedge env.clk);
      end
      env.wait_quiet(40000);
      $display("MEASURE %s: round %0d, %0d SENDs refused with RNR (make test)", name, round, refused);
      if (refused != 0)
        env.fail($sformatf("%s round %0d: %0d SENDs refused with RNR, their descriptors posted %0d cycles before",
                           name, round, refused, IDLE_CYCLES));

      // Every read again needs an entry freed, and the round freed one per
      // SEND
      round_reads = 0;
      foreach (conns[index]) round_reads += again_reads[index];
      $display("MEASURE %s: round %0d, %0d reads again in all for %0d entries freed (make test)", name, round,
               round_reads, conn_count * PER_ROUND);
      if (round_reads > conn_count * PER_ROUND)
        env.fail($sformatf("%s round %0d: %0d reads again for %0d entries freed",
                           name, round, round_reads, conn_count * PER_ROUND));
    end

    $display(
        "MEASURE %s: %0d connections, %0d rounds, %0d descriptors unread after the idle window, %0d read again while nothing was freed, %0d RNR NAKs (make test)",
        name, conn_count, ROUNDS, short_total, reread_total, refused_total);
    foreach (conns[index])
    if (outside_reads[index] != 0)
      env.fail($sformatf("connection %0d: %0d descriptors read outside the posted slots", conns[index].index,
                         outside_reads[index]));
    env.report_drops(0);
    env.check_memory();
    env.check_rx_balance(0);
    env.finish();
  end

endmodule
