// Receive rate of 64-byte payload packets offered one every six cycles.
module vtr_top_rx_small_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  localparam int DEFAULT_PACKETS = 2000;
  localparam int SPACING = 6;
  localparam int PAYLOAD_BYTES = 64;
  localparam int RECV_CREDIT = 64;  // largest receive read-ahead per connection
  localparam int NEAR_LATENCY = 100;  // host latency in cycles for one connection of SENDs
  localparam int FAR_LATENCY = 333;
  localparam int SETTLE_PACKETS = 120;  // packets left out of the rate after the start
  localparam int END_SLACK = 6;  // cycles allowed over the offered spacing after the start
  localparam int ROUND_GAP = 100;  // cycles between page-table reads that start a new round
  localparam int LONG_STALL = 16;

  // Cycles of the first and last CQE instance A writes
  longint first_cqe;
  longint last_cqe;
  int cqes_seen;
  longint cqe_gap;  // longest wait between two receive CQEs, and its end
  longint cqe_gap_end;

  // Page-table reads of instance A for the buffers' region
  longint unsigned table_low;
  longint unsigned table_high;
  int walk_reads;
  longint walk_cycles[$];

  always @(posedge env.clk)
    if (env.u_a.u_mem.s_axi_arvalid && env.u_a.u_mem.s_axi_arready &&
        env.u_a.u_mem.s_axi_araddr >= table_low && env.u_a.u_mem.s_axi_araddr < table_high) begin
      walk_reads++;
      walk_cycles.push_back(env.cycle);
    end

  // Frames taken at instance A's receive port, and the cycles in which a beat
  // waits there with tready low
  longint taken_cycles[$];
  longint stall_first[$];
  longint stall_last[$];
  bit stalled;

  always @(posedge env.clk) begin
    if (env.a_rx_tvalid && env.a_rx_tready && env.a_rx_tlast) taken_cycles.push_back(env.cycle);
    if (env.a_rx_tvalid && !env.a_rx_tready) begin
      if (!stalled) stall_first.push_back(env.cycle);
      stalled = 1;
    end else begin
      if (stalled) stall_last.push_back(env.cycle - 1);
      stalled = 0;
    end
  end

  // Page-table reads in rounds, and the stall windows, for triage. A stall
  // shorter than LONG_STALL cycles is only counted, because the port takes a
  // beat now and then while the ingress buffer drains.
  function automatic void report_walks_and_stalls(string name);
    int first;
    int short_stalls;
    longint short_cycles;
    first = 0;
    for (int index = 1; index <= walk_cycles.size(); index++)
    if (index == walk_cycles.size() || walk_cycles[index] - walk_cycles[index-1] > ROUND_GAP) begin
      $display("%s: %0d page-table reads at cycles %0d to %0d", name, index - first,
               walk_cycles[first], walk_cycles[index-1]);
      first = index;
    end
    short_stalls = 0;
    short_cycles = 0;
    foreach (stall_first[index]) begin
      longint last;
      last = index < stall_last.size() ? stall_last[index] : env.cycle;
      if (last - stall_first[index] + 1 >= LONG_STALL)
        $display("%s: tready low with a beat offered from cycle %0d to %0d", name, stall_first[index],
                 last);
      else begin
        short_stalls++;
        short_cycles += last - stall_first[index] + 1;
      end
    end
    $display("%s: %0d shorter stalls, %0d cycles in all", name, short_stalls, short_cycles);
  endfunction

  // Buffers of the random layout, indexed by packet. Each starts at a random
  // byte of a line and one free line follows it. A connection's buffers form
  // one run, and the runs follow one another in the region in the order asked
  // for, or with interleave the buffers follow in packet order. With
  // straddle, a buffer that reaches into a new page is moved back to start in
  // the last 1 to 63 bytes of the page before. With first_tail, each run
  // starts in the last 63 bytes of a page.
  function automatic void lay_out(vtr_rng layout_rng, int conn_count, int per_conn, int packets,
                                  int length, string order, bit straddle, bit first_tail,
                                  longint unsigned page_bytes, ref longint unsigned buffers[$]);
    int runs[$];
    int placing[$];
    longint unsigned cursor;
    longint unsigned previous_end;

    for (int conn = 0; conn < conn_count; conn++) runs.push_back(order == "reverse" ? conn_count - 1 - conn : conn);
    if (order == "shuffle")
      for (int slot = conn_count - 1; slot > 0; slot--) begin
        int other;
        int value;
        other = int'(layout_rng.below(unsigned'(slot + 1)));
        value = runs[slot];
        runs[slot] = runs[other];
        runs[other] = value;
      end
    else if (order != "forward" && order != "reverse" && order != "interleave")
      env.fail({"unknown buffer order ", order});

    if (order == "interleave") for (int index = 0; index < packets; index++) placing.push_back(index);
    else
      foreach (runs[slot])
      for (int number = 0; number < per_conn; number++)
      if (number * conn_count + runs[slot] < packets) placing.push_back(number * conn_count + runs[slot]);

    buffers.delete();
    for (int index = 0; index < packets; index++) buffers.push_back(0);
    cursor = env.data_va[0];
    previous_end = cursor;
    foreach (placing[position]) begin
      longint unsigned start;
      longint unsigned boundary;
      bit run_start;
      run_start = order == "interleave" ? position < conn_count : placing[position] < conn_count;

      if (first_tail && run_start) begin
        boundary = (cursor + 64 + page_bytes - 1) & ~(page_bytes - 1);
        start = boundary - 64'(layout_rng.range(1, 63));
      end else begin
        start = ((cursor + 63) & ~64'h3F) + 64'(layout_rng.range(0, 63));
        boundary = (start + 64'(length) - 1) & ~(page_bytes - 1);
        if (straddle && boundary > previous_end && boundary > ((previous_end - 1) & ~(page_bytes - 1))) begin
          start = boundary - 64'(layout_rng.range(1, 63));
          if (start < previous_end) start = previous_end;
        end
      end

      buffers[placing[position]] = start;
      previous_end = start + 64'(length);
      cursor = ((previous_end + 63) & ~64'h3F) + 64;
    end
    if (cursor > env.data_end[0]) env.fail("the buffer layout passes the end of the region");
  endfunction

  initial if (test_chosen("top_rx_small")) begin
    conn_cfg_t cfg;
    vtr_conn conns[$];
    vtr_region region;
    vtr_frame frames[$];
    longint unsigned targets[$];
    longint unsigned buffers[$];
    longint unsigned value;
    longint cycles;
    real spacing;
    bit send;
    bit apart;
    bit layout;
    bit ipv6;
    int ipv6_choice;
    int layout_salt;
    vtr_rng layout_rng;
    int packets;
    int ahead;
    int per_conn;
    int conn_count;
    int rq_log;
    int missing;
    int payload_bytes;
    int spacing_cycles;
    int credit;
    int page_code;
    longint unsigned region_bytes;
    string order;
    longint injected[$];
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

    // +rx_layout also gives each connection its own run, connection 0's
    // first, but starts each buffer at a random byte of a line and leaves one
    // free line after it. IPv4 or IPv6 is drawn by the seed unless
    // +rx_ipv6= chooses. +rx_layout_salt= draws both from a generator of
    // their own, so that rows at other builds see other layouts for a seed.
    layout = $test$plusargs("rx_layout");
    ipv6 = 0;
    layout_rng = env.rng;
    if ($value$plusargs("rx_layout_salt=%d", layout_salt))
      layout_rng = new(plusarg_seed(), 64'(layout_salt));
    if (layout) begin
      name = {name, "_layout"};
      if (!$value$plusargs("rx_ipv6=%d", ipv6_choice)) ipv6_choice = layout_rng.range(0, 1);
      ipv6 = ipv6_choice != 0;
    end

    // Other loads of the receive buffer stream: +rx_payload bytes a SEND,
    // offered every +rx_spacing cycles, +rx_credit descriptors read ahead,
    // +rx_page page size code, +rx_region bytes, and for the layout the
    // +rx_order of the runs, +rx_straddle and +rx_first_tail
    if (!$value$plusargs("rx_payload=%d", payload_bytes)) payload_bytes = PAYLOAD_BYTES;
    if (!$value$plusargs("rx_spacing=%d", spacing_cycles)) spacing_cycles = 0;
    if (!$value$plusargs("rx_credit=%d", credit)) credit = RECV_CREDIT;
    if (!$value$plusargs("rx_page=%d", page_code)) page_code = 0;
    if (!$value$plusargs("rx_region=%d", region_bytes)) region_bytes = 64'h0010_0000;
    if (!$value$plusargs("rx_order=%s", order)) order = "forward";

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
      env.reg_write(0, REG_DESC_CREDIT, 32'(credit) << 16 | 32'h10);
      if (conn_count == 1) env.host_latency(NEAR_LATENCY, 0);
    end
    if (layout) env.host_latency(FAR_LATENCY, 0);
    env.basic_setup_end(0, page_code, region_bytes);
    table_low  = env.model.ends[0].regions[1].table_pa;
    table_high = table_low + 64'(8 * env.model.ends[0].regions[1].pages.size());

    for (int index = 0; index < conn_count; index++) begin
      vtr_conn conn;
      vtr_conn peer;
      cfg = env.default_conn(1 + index, 1 + index);
      cfg.mtu_code = 0;
      cfg.rq_log = rq_log;
      cfg.ipv6 = ipv6;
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

    if (layout)
      lay_out(layout_rng, conn_count, per_conn, packets, payload_bytes, order,
              $test$plusargs("rx_straddle"), $test$plusargs("rx_first_tail"),
              64'h1 << page_shift(page_code), buffers);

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
      if (layout) va = buffers[index];
      targets.push_back(va);
      payload.delete();
      for (int offset = 0; offset < payload_bytes; offset++) payload.push_back(env.rng.byte_value());
      header = '0;
      header.ipv6 = ipv6;
      header.dst_mac = env.end_mac(0);
      header.src_mac = env.end_mac(1);
      header.src_ip = ipv6 ? env.end_ip6(1) : {96'h0, env.end_ip4(1)};
      header.dst_ip = ipv6 ? env.end_ip6(0) : {96'h0, env.end_ip4(0)};
      header.ecn = ECN_ECT0;
      header.sport = conn.sport;
      header.dport = 16'h12B8;
      header.opcode = send ? OPC_SEND : OPC_WRITE;
      header.flags = 8'b0001_1000 | (number % 32 == 31 ? 8'h80 : 8'h00);
      header.dconn = conn.local_number;
      header.psn = conn.recv_psn + 24'(number);
      header.msg_id = 32'(number);
      header.msg_len = 32'(payload_bytes);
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
        msg.length = payload_bytes;
        msg.seq_number = number;
        msg.status = ST_SUCCESS;
        msg.transfers = 1;
        msg.data = payload;
        conn.sends_in.push_back(msg);
        env.fill(0, env.data_key[0], va, payload_bytes, 0, 8'h5A);
        if (layout) env.fill(0, env.data_key[0], va + 64'(payload_bytes), 16, 0, 8'hA5);
        void'(env.post_recv(0, conn.index, va, env.data_key[0], payload_bytes));
      end
    end
    if (send) begin
      foreach (conns[index]) env.ring_rq(0, conns[index].index);
      repeat (ahead) @(posedge env.clk);
    end

    // Offered one every six cycles, or larger payloads at the line rate of
    // 300 bits a cycle with 24 bytes of FCS, preamble and gap a frame
    if (spacing_cycles == 0)
      spacing_cycles = payload_bytes == PAYLOAD_BYTES ? SPACING : (8 * (frames[0].size() + 24) + 299) / 300;
    fork
      forever begin
        @(posedge env.clk);
        if (send && env.model.ends[0].cqs[0].produced != cqes_seen) begin
          if (cqes_seen == 0) first_cqe = env.cycle;
          else if (env.cycle - last_cqe > cqe_gap) begin
            cqe_gap = env.cycle - last_cqe;
            cqe_gap_end = env.cycle;
          end
          last_cqe  = env.cycle;
          cqes_seen = env.model.ends[0].cqs[0].produced;
        end
      end
    join_none
    foreach (frames[index]) begin
      env.u_link.ba.inject(frames[index]);
      injected.push_back(env.cycle);
      repeat (spacing_cycles) @(posedge env.clk);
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
        "MEASURE %s: %0d of %0d packets of %0d-byte payload on %0d connections taken in %0d cycles, one every %0.2f cycles (target %0d, make test)",
        name, env.u_link.ba.frames_out, packets, payload_bytes, conn_count, cycles, spacing, spacing_cycles);
    if (env.u_link.ba.frames_out == packets && cycles > longint'(spacing_cycles * packets + 64))
      env.fail($sformatf("receive path took one packet every %0.2f cycles", spacing));
    if (send) begin
      real cqe_spacing;
      cqe_spacing = cqes_seen > 1 ? real'(last_cqe - first_cqe) / real'(cqes_seen - 1) : 0.0;
      $display(
          "MEASURE %s: %0d receive CQEs written in %0d cycles, one every %0.2f cycles (target %0d, make test)",
          name, cqes_seen, last_cqe - first_cqe + 1, cqe_spacing, spacing_cycles);
      if (cqes_seen != packets) env.fail($sformatf("%0d of %0d receive CQEs written", cqes_seen, packets));
      else if (last_cqe - first_cqe > longint'(spacing_cycles * (packets - 1) + 64))
        env.fail($sformatf("receive CQEs came one every %0.2f cycles", cqe_spacing));
    end
    $display("MEASURE %s: %0d page-table reads for a region of %0d pages of %0d KiB (make test)", name,
             walk_reads, env.model.ends[0].regions[1].pages.size(), (1 << page_shift(page_code)) / 1024);
    // Rate from the last of the first SETTLE_PACKETS frames taken to the last
    // frame. The frames are offered exactly spacing_cycles apart, so
    // END_SLACK only covers where each end falls among the beats.
    if (layout) begin
      longint span;
      longint longest;
      longint waited;
      longint stall_cycles;
      int stalls;
      int rounds;
      real settled;
      bit slow;
      span = 0;
      settled = 0.0;
      longest = 0;
      stalls = 0;
      stall_cycles = 0;
      foreach (stall_first[index])
      if (index < stall_last.size() && stall_last[index] - stall_first[index] + 1 >= LONG_STALL) begin
        stalls++;
        stall_cycles += stall_last[index] - stall_first[index] + 1;
        if (stall_last[index] - stall_first[index] + 1 > longest)
          longest = stall_last[index] - stall_first[index] + 1;
      end
      waited = 0;
      foreach (taken_cycles[index])
      if (index < injected.size() && taken_cycles[index] - injected[index] > waited)
        waited = taken_cycles[index] - injected[index];
      rounds = walk_cycles.size() > 0 ? 1 : 0;
      for (int index = 1; index < walk_cycles.size(); index++)
      if (walk_cycles[index] - walk_cycles[index-1] > ROUND_GAP) rounds++;
      if (taken_cycles.size() == packets) begin
        span = taken_cycles[packets-1] - taken_cycles[SETTLE_PACKETS-1];
        settled = real'(span) / real'(packets - SETTLE_PACKETS);
      end
      $display(
          "MEASURE %s: %s, seed %0d: %0d packets after the first %0d taken in %0d cycles, one every %0.2f cycles, longest tready stall %0d cycles (target %0d, make test T=top_rx_small_send_layout SIM=sim)",
          name, ipv6 ? "IPv6" : "IPv4", plusarg_seed(), packets - SETTLE_PACKETS, SETTLE_PACKETS,
          span, settled, longest, spacing_cycles);
      env.counter(0, STAT_NAK_TX_RNR, value);
      $display(
          "MEASURE %s: %0d stalls of %0d cycles or more, %0d cycles in all; longest wait of a frame at the port %0d cycles; %0d page-table reads in %0d rounds; %0d RNR NAKs (make test)",
          name, stalls, LONG_STALL, stall_cycles, waited, walk_cycles.size(), rounds, value);
      slow = taken_cycles.size() != packets ||
          span > longint'(spacing_cycles * (packets - SETTLE_PACKETS) + END_SLACK);
      if (slow)
        env.fail($sformatf("receive port took one SEND every %0.2f cycles after the first %0d",
                           settled, SETTLE_PACKETS));
      if (value != 0) env.fail($sformatf("%0d RNR NAKs sent", value));
    end

    env.report_drops(0);
    env.counter(0, STAT_RX_ADMITTED, value);
    if (value != packets) env.fail($sformatf("%0d of %0d packets admitted", value, packets));
    if (layout && env.errors != 0) begin
      report_walks_and_stalls(name);
      $display("%s: first receive CQE at cycle %0d, longest wait between two %0d cycles to cycle %0d",
               name, first_cqe, cqe_gap, cqe_gap_end);
    end

    // Every payload in host memory, and for SENDs the whole image and every
    // CQE against the model
    region = env.model.ends[0].regions[1];
    missing = 0;
    foreach (frames[index])
    for (int offset = 0; offset < payload_bytes; offset++)
    if (env.host_read8(
            0, region.translate(targets[index] + 64'(offset))
        ) != frames[index].get8(
            transport_offset(ipv6) + TH_BYTES + offset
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
