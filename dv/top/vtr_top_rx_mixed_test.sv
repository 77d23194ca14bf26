// WRITE, READ_REQUEST and SEND packets of one connection offered one every six cycles.
module vtr_top_rx_mixed_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  localparam int GROUPS = 500;  // each a WRITE, a READ_REQUEST of its bytes, a SEND and a WRITE
  localparam int PACKETS = 4 * GROUPS;
  localparam int SPACING = 6;
  localparam int PAYLOAD_BYTES = 64;
  localparam int RECV_CREDIT = 32;
  localparam int NEAR_LATENCY = 100;
  localparam int ACK_EVERY = 32;  // cycles between the bench's ACKs of READ_RESPONSE packets
  localparam int RNR_TICKS = 8;
  localparam int TICK_CYCLES = 333;
  localparam int MAX_BACKLOG = 4;  // frames waiting at the port before it counts as slow
  localparam bit [31:0] SINK_KEY = 32'h5EED_0000;
  localparam longint unsigned SINK_BASE = 64'h0000_7000_0000_0000;

  function automatic vtr_hdr_t peer_header(vtr_conn conn, bit [7:0] opcode);
    vtr_hdr_t header;
    header = '0;
    header.dst_mac = env.end_mac(0);
    header.src_mac = env.end_mac(1);
    header.src_ip = {96'h0, env.end_ip4(1)};
    header.dst_ip = {96'h0, env.end_ip4(0)};
    header.ecn = opcode == OPC_ACK ? ECN_NOT_ECT : ECN_ECT0;
    header.sport = conn.sport;
    header.dport = 16'h12B8;
    header.opcode = opcode;
    header.dconn = conn.local_number;
    return header;
  endfunction

  initial if (test_chosen("top_rx_mixed")) begin
    conn_cfg_t cfg;
    vtr_conn conn;
    vtr_conn peer;
    vtr_frame frames[$];
    byte unsigned first_write[GROUPS][$];  // the bytes each READ_REQUEST must read back
    longint unsigned write_va[$];
    byte unsigned write_bytes[$][$];
    longint unsigned value;
    longint unsigned drops;
    longint cycles;
    cmd_results_t results;
    bit [23:0] recv_next;
    bit [23:0] send_next;
    int responses;
    int reads_acked;
    int ack_frames;
    bit [23:0] acked;
    bit any_ack;
    int scanned;
    int rq_log;
    bit [63:0] acked_map;
    bit stopped;
    int resume_from;
    longint resume_at;
    int rnr_naks;
    int injections;
    int index;
    longint give_up;
    int backlog;
    longint allowed;

    env.model_frames = 0;
    env.model_cqes = 1;
    env.keep_frames = 1;
    env.u_link.ab.cut = 1;
    env.start();
    env.reg_write(0, REG_DESC_CREDIT, 32'(RECV_CREDIT) << 16 | 32'h10);
    env.host_latency(NEAR_LATENCY, 0);
    env.basic_setup_end(0, 0, 64'h0010_0000);

    rq_log = 1;
    while ((1 << rq_log) < GROUPS) rq_log++;
    cfg = env.default_conn(3, 3);
    cfg.mtu_code = 0;
    cfg.rq_log = rq_log;
    conn = env.conn_object(0, 3, cfg);
    peer = env.conn_object(1, 3, cfg);
    conn.local_number = 24'h002003;
    conn.remote_number = 24'h000903;
    peer.local_number = conn.remote_number;
    peer.remote_number = conn.local_number;
    env.conn_create(conn, cfg, ERR_OK);
    env.model.add_conn(conn, peer);

    // PACKETS
    // Group g: a WRITE to x_g, a READ_REQUEST of x_g, a SEND into the next
    // receive buffer and a WRITE to y_g, at consecutive PSNs. Every packet is
    // a whole message, so each asks for an ACK.
    for (int group = 0; group < GROUPS; group++) begin
      for (int slot = 0; slot < 4; slot++) begin
        vtr_hdr_t header;
        byte unsigned payload[$];
        longint unsigned va;
        int number;
        number = 4 * group + slot;
        payload.delete();
        header = peer_header(conn, slot == 1 ? OPC_READ_REQ : slot == 2 ? OPC_SEND : OPC_WRITE);
        header.flags = 8'b1001_1000;
        header.psn = conn.recv_psn + 24'(number);
        header.msg_len = 32'(PAYLOAD_BYTES);
        case (slot)
          1: begin
            va = env.data_va[0] + 64'(PAYLOAD_BYTES * group);
            header.msg_id = 32'(group);
            header.key = env.data_key[0];
            header.vaddr = va;
            for (int index = 0; index < 4; index++) payload.push_back(SINK_KEY[31-8*index-:8]);
            for (int index = 0; index < 4; index++) payload.push_back(8'h00);
            for (int index = 0; index < 8; index++)
              payload.push_back(8'((SINK_BASE + 64'(PAYLOAD_BYTES * group)) >> (56 - 8 * index)));
          end
          2: begin
            vtr_msg msg;
            for (int offset = 0; offset < PAYLOAD_BYTES; offset++)
              payload.push_back(env.rng.byte_value());
            header.msg_id = 32'(group);
            msg = new();
            msg.end_index = 1;
            msg.conn = conn.index;
            msg.opcode = DESC_SEND;
            msg.length = PAYLOAD_BYTES;
            msg.seq_number = group;
            msg.status = ST_SUCCESS;
            msg.transfers = 1;
            msg.data = payload;
            conn.sends_in.push_back(msg);
            va = env.data_va[0] + 64'h2_0000 + 64'(PAYLOAD_BYTES * group);
            env.fill(0, env.data_key[0], va, PAYLOAD_BYTES, 0, 8'h5A);
            void'(env.post_recv(0, conn.index, va, env.data_key[0], PAYLOAD_BYTES));
          end
          default: begin
            va = env.data_va[0] + (slot == 0 ? 64'h0 : 64'h1_0000) + 64'(PAYLOAD_BYTES * group);
            for (int offset = 0; offset < PAYLOAD_BYTES; offset++)
              payload.push_back(env.rng.byte_value());
            env.fill(0, env.data_key[0], va, PAYLOAD_BYTES, 0, 8'h5A);
            header.msg_id = 32'(number);
            header.key = env.data_key[0];
            header.vaddr = va;
            write_va.push_back(va);
            write_bytes.push_back(payload);
            if (slot == 0) first_write[group] = payload;
          end
        endcase
        frames.push_back(build_frame(header, payload));
      end
    end
    env.ring_rq(0, conn.index);
    repeat (4000) @(posedge env.clk);

    // A's READ_RESPONSE packets and ACKs, checked as they leave. The bench
    // acknowledges the responses, as the peer would, so A's window stays open.
    responses = 0;
    reads_acked = 0;
    stopped = 0;
    rnr_naks = 0;
    injections = 0;
    resume_at = 0;
    backlog = 0;
    acked_map = '0;
    ack_frames = 0;
    any_ack = 0;
    scanned = 0;
    fork
      forever begin
        @(posedge env.clk);
        while (scanned < env.sent[0].size()) begin
          vtr_frame frame;
          vtr_hdr_t header;
          int payload_offset;
          int payload_length;
          frame = env.sent[0][scanned];
          scanned++;
          if (parse_frame(frame, header, payload_offset, payload_length) != PARSE_OK) begin
            env.fail("A sent a frame that fails its checks");
            continue;
          end
          if (header.dconn != conn.remote_number)
            env.fail($sformatf("A sent a frame to connection number %h", header.dconn));
          if (header.opcode == OPC_ACK) begin
            int refused;
            ack_frames++;
            refused = psn_diff(header.msg_id[23:0], conn.recv_psn);
            if (psn_diff(header.psn, conn.recv_psn) > PACKETS ||
                (any_ack && psn_diff(header.psn, acked) >= PSN_MOD / 2))
              env.fail($sformatf(
                       "ACK in cycle %0d: cumulative %h after %h", frame.cycle, header.psn, acked));
            acked = header.psn;
            acked_map = header.sack_map;
            any_ack = 1;

            // A SEND may meet a receive descriptor that is posted but not yet
            // cached. The bench then stops and resends as a sender must.
            if (header.syndrome == 8'd1 && refused % 4 == 2) begin
              rnr_naks++;
              if (!stopped) begin
                stopped = 1;
                resume_from = refused;
                resume_at = frame.cycle + longint'(RNR_TICKS * TICK_CYCLES);
              end
            end else if (header.syndrome != 0)
              env.fail($sformatf(
                       "NAK in cycle %0d: syndrome %0d for packet %0d",
                       frame.cycle,
                       header.syndrome,
                       refused
                       ));
          end else if (header.opcode != OPC_READ_RESP) begin
            env.fail($sformatf("A sent a data frame of opcode %0d", header.opcode));
          end else begin
            int group;
            group = psn_diff(header.psn, conn.send_psn);
            if (group != responses || header.msg_id != 32'(group))
              env.fail($sformatf(
                       "READ_RESPONSE PSN %h for read %0d, expected read %0d",
                       header.psn,
                       header.msg_id,
                       responses
                       ));
            else if (header.flags[FLAG_FIRST] != 1'b1 || header.flags[FLAG_LAST] != 1'b1 ||
                     header.offset != 0 || header.msg_len != 32'(PAYLOAD_BYTES) ||
                     payload_length != PAYLOAD_BYTES || header.key != SINK_KEY ||
                     header.vaddr != SINK_BASE + 64'(PAYLOAD_BYTES * group))
              env.fail($sformatf("READ_RESPONSE of read %0d: header fields", group));
            else
              for (int index = 0; index < PAYLOAD_BYTES; index++)
              if (frame.get8(payload_offset + index) != first_write[group][index]) begin
                env.fail($sformatf(
                         "READ_RESPONSE of read %0d byte %0d is %h, the WRITE before it wrote %h",
                         group,
                         index,
                         frame.get8(
                             payload_offset + index
                         ),
                         first_write[group][index]
                         ));
                break;
              end
            if (group == responses) responses++;
          end
        end
      end
      forever begin
        repeat (ACK_EVERY) @(posedge env.clk);
        if (responses > reads_acked) begin
          vtr_hdr_t header;
          byte unsigned none[$];
          header = peer_header(conn, OPC_ACK);
          header.psn = conn.send_psn + 24'(responses);
          header.sack_base = header.psn;
          env.u_link.ba.inject(build_frame(header, none));
          reads_acked = responses;
        end
      end
    join_none

    // Offered one every six cycles, less the RNR waits. After a wait every
    // packet from the refused one on that A has not acknowledged is sent again.
    index = 0;
    give_up = env.cycle + 400000;
    while (!(any_ack && acked == conn.recv_psn + 24'(PACKETS)) && env.cycle < give_up) begin
      int distance;
      if (stopped) begin
        while (env.cycle < resume_at) @(posedge env.clk);
        index = resume_from;
        stopped = 0;
      end
      if (index >= PACKETS) begin
        @(posedge env.clk);
        continue;
      end
      distance = psn_diff(conn.recv_psn + 24'(index), acked);
      if (any_ack && (distance >= PSN_MOD / 2 || (distance < 64 && acked_map[distance]))) begin
        index++;
        continue;
      end
      if (env.u_link.ba.pending.size() > backlog) backlog = env.u_link.ba.pending.size();
      env.u_link.ba.inject(frames[index]);
      injections++;
      index++;
      repeat (SPACING) @(posedge env.clk);
    end
    for (int wait_cycles = 0; wait_cycles < 100000 && !env.u_link.ba.idle(); wait_cycles++)
      @(posedge env.clk);
    if (!env.u_link.ba.idle())
      env.fail($sformatf("the receive port took %0d frames", env.u_link.ba.frames_out));
    for (int wait_cycles = 0; wait_cycles < 200000 && (env.model.ends[0].cqs[0].produced < GROUPS ||
         responses < GROUPS || reads_acked < GROUPS); wait_cycles++)
      @(posedge env.clk);
    env.wait_quiet(1000);
    repeat (5000) @(posedge env.clk);

    // RATE
    // The port must take each frame as it is offered. RNR waits are allowed
    // by the specification and are reported with the SENDs they stopped.
    cycles = env.u_link.ba.last_out - env.u_link.ba.first_out + 1;
    $display(
        "MEASURE top_rx_mixed: %0d packets offered one every 6 cycles on one connection, at most %0d frames waiting at the port, %0d RNR NAKs for SENDs, %0d packets sent again, %0d cycles from first to last frame (make test)",
        injections, backlog, rnr_naks, injections - PACKETS, cycles);
    if (backlog > MAX_BACKLOG)
      env.fail($sformatf("%0d frames waited at the receive port", backlog));

    // RECEIVE STATE
    // Every packet admitted once, every READ answered with the bytes of the
    // WRITE before it, every SEND in its own buffer
    drops = 0;
    allowed = 0;
    for (int cause = 0; cause < DROP_CAUSES; cause++) begin
      env.drop_counter(0, cause, value);
      if (rnr_naks != 0 && (cause == DROP_RNR || cause == DROP_NO_RANGE || cause == DROP_WINDOW ||
                            cause == DROP_DUPLICATE))
        allowed += value;
      else drops += value;
    end
    env.report_drops(0);
    if (drops != 0) env.fail($sformatf("%0d frames dropped under causes other than an RNR wait", drops));
    env.counter(0, STAT_RX_ADMITTED, value);
    if (value != PACKETS) env.fail($sformatf("%0d of %0d packets admitted", value, PACKETS));
    if (responses != GROUPS) env.fail($sformatf("%0d of %0d READs answered", responses, GROUPS));
    if (env.model.ends[0].cqs[0].produced != GROUPS)
      env.fail($sformatf(
               "%0d of %0d receive CQEs written", env.model.ends[0].cqs[0].produced, GROUPS));
    recv_next = conn.recv_psn + 24'(PACKETS);
    send_next = conn.send_psn + 24'(GROUPS);
    if (!any_ack || acked != recv_next)
      env.fail($sformatf("A's last ACK covers up to %h, not %h", acked, recv_next));
    env.conn_query(0, conn.index, results);
    if (results[3][23:0] != recv_next || results[4][23:0] != recv_next)
      env.fail($sformatf(
               "expected PSN %h and placed PSN %h, not %h",
               results[3][23:0],
               results[4][23:0],
               recv_next
               ));
    if (results[1][23:0] != send_next || results[2][23:0] != send_next)
      env.fail($sformatf(
               "next PSN %h and oldest unacknowledged %h, not %h",
               results[1][23:0],
               results[2][23:0],
               send_next
               ));
    if (results[7][31:16] != 16'(GROUPS))
      env.fail($sformatf("receive queue consumer %0d, not %0d", results[7][31:16], GROUPS));
    foreach (write_va[index]) env.model.ends[0].expect_bytes(env.data_key[0], write_va[index], write_bytes[index]);
    env.check_memory();
    env.check_rx_balance(0);
    env.note($sformatf("A sent %0d READ_RESPONSE packets and %0d ACK frames", responses, ack_frames));
    env.finish();
  end

endmodule
