// Frame injection: each scapy case into instance A, checked by its counter and host memory.
module vtr_top_wire_format_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  `include "setup.svh"

  localparam string CASE_DIR = "dv/tests/cases";
  localparam int SETTLE_CYCLES = 3000;

  longint unsigned counts[string];
  int cause_of[string];

  function automatic void name_causes();
    string names[DROP_CAUSES];
    names = '{
        "MAC_ERROR",
        "ETHERTYPE",
        "DST_MAC",
        "IP_HEADER",
        "IP_CSUM",
        "DST_IP",
        "UDP_PORT",
        "UDP_CSUM",
        "LENGTH",
        "CRC",
        "OPCODE",
        "UNKNOWN_CONN",
        "SRC_MISMATCH",
        "NOT_READY",
        "WINDOW",
        "DUPLICATE",
        "NO_RANGE",
        "RNR",
        "ACCESS",
        "INVALID",
        "OVERFLOW"
    };
    foreach (names[cause]) cause_of[names[cause]] = cause;
  endfunction

  // Every receive counter of instance A
  task automatic snapshot(output longint unsigned values[string]);
    longint unsigned value;
    foreach (cause_of[name]) begin
      env.drop_counter(0, cause_of[name], value);
      values[name] = value;
    end
    env.counter(0, STAT_RX_FRAMES, value);
    values["RX_FRAMES"] = value;
    env.counter(0, STAT_RX_ADMITTED, value);
    values["ADMIT"] = value;
    env.counter(0, STAT_RX_ACKS, value);
    values["ACK"] = value;
  endtask

  // Injects one frame and checks that exactly the expected counter moved
  task automatic inject(string name, vtr_frame frame, string outcome);
    longint unsigned earlier[string];
    longint unsigned after  [string];
    snapshot(earlier);
    env.u_link.ba.inject(frame);
    while (!env.u_link.ba.idle()) @(posedge env.clk);
    repeat (SETTLE_CYCLES) @(posedge env.clk);
    snapshot(after);
    if (after["RX_FRAMES"] != earlier["RX_FRAMES"] + 1)
      env.fail($sformatf("%s: RX_FRAMES did not count it", name));
    foreach (after[counter]) begin
      longint unsigned expected;
      if (counter == "RX_FRAMES") continue;
      expected = earlier[counter] + (counter == outcome ? 1 : 0);
      if (after[counter] != expected)
        env.fail($sformatf(
                 "%s: %s moved from %0d to %0d, expected %0d",
                 name,
                 counter,
                 earlier[counter],
                 after[counter],
                 expected
                 ));
    end
  endtask

  // The bytes a WRITE or SEND would place, and whether they must be there
  task automatic check_target(string name, vtr_frame frame, bit placed);
    vtr_hdr_t header;
    int payload_offset;
    int payload_length;
    vtr_region region;
    longint unsigned va;
    void'(parse_frame(frame, header, payload_offset, payload_length));
    if (header.key != CASE_REGION_KEY && header.opcode != OPC_SEND) return;
    if (header.opcode == OPC_SEND) va = CASE_RECV_BUFFER_VA + 64'(header.offset);
    else if (header.opcode == OPC_WRITE || header.opcode == OPC_READ_RESP)
      va = header.vaddr + 64'(header.offset);
    else return;
    region = env.model.ends[0].regions[int'(CASE_REGION_INDEX)];
    for (int index = 0; index < payload_length; index++) begin
      longint unsigned pa;
      bit [7:0] expected;
      if (va + 64'(index) >= CASE_REGION_VA + CASE_REGION_LENGTH) break;
      pa = region.translate(va + 64'(index));
      expected = placed ? frame.get8(payload_offset + index) : env.model.ends[0].image_get(pa);
      if (env.host_read8(0, pa) != expected) begin
        env.fail($sformatf(
                 "%s: host byte %0d of the target is %h, expected %h",
                 name,
                 index,
                 env.host_read8(
                     0, pa
                 ),
                 expected
                 ));
        break;
      end
    end
    if (placed) begin
      for (int index = 0; index < payload_length; index++)
      env.model.ends[0].image_set(region.translate(va + 64'(index)), frame.get8(
                                  payload_offset + index));
    end
  endtask

  // A connection at A whose peer exists only as scapy's frames
  task automatic make_conn(bit ipv6);
    conn_cfg_t cfg;
    vtr_conn   conn;
    vtr_conn   peer;
    cfg = env.default_conn(ipv6 ? CASE_CONN6_INDEX : CASE_CONN4_INDEX, 0);
    cfg.ipv6 = ipv6;
    cfg.mtu_code = 0;
    cfg.psn_a = ipv6 ? CASE_CONN6_SEND_PSN : CASE_CONN4_SEND_PSN;
    cfg.psn_b = ipv6 ? CASE_CONN6_RECV_PSN : CASE_CONN4_RECV_PSN;
    cfg.pd_a = CASE_REGION_PD;
    conn = env.conn_object(0, cfg.index_a, cfg);
    conn.local_number = ipv6 ? CASE_CONN6_LOCAL : CASE_CONN4_LOCAL;
    conn.remote_number = ipv6 ? CASE_CONN6_REMOTE : CASE_CONN4_REMOTE;
    conn.sport = 16'hC000;
    env.conn_create(conn, cfg, ERR_OK);
    peer = env.conn_object(1, 0, cfg);
    env.model.add_conn(conn, peer);
    void'(env.post_recv(
        0, conn.index, CASE_RECV_BUFFER_VA, CASE_REGION_KEY, CASE_RECV_BUFFER_LENGTH
    ));
    env.ring_rq(0, conn.index);
  endtask

  initial if (test_chosen("top_wire_format")) begin
    frame_case_t cases[$];
    vtr_frame frame;
    vtr_frame good_write;
    int responses;
    bit answered[bit [24:0]];

    name_causes();
    load_cases(CASE_DIR, cases);
    if (cases.size() == 0) env.fail("no frame cases found");

    // Instance A alone: what it sends is kept and checked here, not delivered
    env.model_frames = 0;
    env.model_cqes = 0;
    env.keep_frames = 1;
    env.u_link.ab.cut = 1;
    env.start();
    env.cq_create(0, 0, 8, 0, 1, 0);
    env.region_keyed(0, int'(CASE_REGION_INDEX), CASE_REGION_KEY, 4'hF, 0, CASE_REGION_PD,
                     CASE_REGION_VA, CASE_REGION_LENGTH);
    env.fill(0, CASE_REGION_KEY, CASE_REGION_VA, int'(CASE_REGION_LENGTH), 1, 8'h00);
    make_conn(0);
    make_conn(1);

    // Each case in the order the generator wrote them
    foreach (cases[index]) begin
      frame = load_frame({CASE_DIR, "/", cases[index].name, ".hex"});
      if (frame == null) begin
        env.fail($sformatf("%s: frame file missing", cases[index].name));
        continue;
      end
      if (cases[index].name == "ipv4_write") good_write = frame.copy();
      inject(cases[index].name, frame, cases[index].outcome);
      check_target(cases[index].name, frame, cases[index].outcome == "ADMIT");
    end

    // Causes the bench makes itself: a MAC error, an oversized frame, ENABLE clear
    frame = good_write.copy();
    frame.mac_error = 1;
    inject("mac_error", frame, "MAC_ERROR");

    // Padding past the ingress limit leaves the IP and UDP lengths at 294
    // bytes, and LENGTH is below OVERFLOW, so LENGTH is counted.
    frame = good_write.copy();
    while (frame.size() < 4300) frame.data.push_back(8'h00);
    inject("oversized", frame, "LENGTH");

    // A self-consistent frame past the limit repeats the admitted WRITE's PSN
    // with 4,200 bytes of payload. It never reaches the PSN and admission
    // checks, so OVERFLOW is counted although DUPLICATE and INVALID apply.
    begin
      vtr_hdr_t header;
      int payload_offset;
      int payload_length;
      byte unsigned payload[$];
      void'(parse_frame(good_write, header, payload_offset, payload_length));
      for (int index = 0; index < 4200; index++) payload.push_back(byte'(index));
      frame = build_frame(header, payload);
      if (frame.size() <= 4224) env.fail("oversized_consistent: the frame is within the ingress limit");
      inject("oversized_consistent", frame, "OVERFLOW");
    end
    env.reg_write(0, REG_CONTROL, 32'h0);
    inject("not_enabled", good_write.copy(), "NOT_READY");
    env.reg_write(0, REG_CONTROL, 32'h1);

    // The two SENDs completed their receive descriptors
    for (int slot = 0; slot < 2; slot++) begin
      vtr_cq cq;
      bit [255:0] raw;
      vtr_cqe cqe;
      cq = env.model.ends[0].cqs[0];
      for (int lane = 0; lane < 32; lane++)
      raw[8*lane+:8] = env.host_read8(0, cq.base + 64'(32 * slot + lane));
      cqe = decode_cqe(raw);
      if (cqe.opcode != CQE_RECV || cqe.status != ST_SUCCESS || cqe.byte_count != 300 || !cqe.phase ||
          cqe.conn != (slot == 0 ? int'(CASE_CONN4_INDEX) : int'(CASE_CONN6_INDEX)) || cqe.ring_index != 0)
        env.fail($sformatf("receive CQE %0d: %s", slot, cqe.image()));
    end

    // The READ_REQUESTs were answered with one READ_RESPONSE each, perhaps
    // sent again because nothing acknowledges them here
    responses = 0;
    foreach (env.sent[0][index]) begin
      vtr_hdr_t header;
      int payload_offset;
      int payload_length;
      vtr_region region;
      if (parse_frame(env.sent[0][index], header, payload_offset, payload_length) != PARSE_OK) begin
        env.fail("instance A sent a frame that fails the parse");
        continue;
      end
      if (header.opcode != OPC_READ_RESP) continue;
      if (!answered.exists({header.ipv6, header.psn})) responses++;
      answered[{header.ipv6, header.psn}] = 1;
      region = env.model.ends[0].regions[int'(CASE_REGION_INDEX)];
      if (payload_length != 100 || header.msg_len != 100 || header.key != 32'h0000_2C0B ||
          header.vaddr != 64'h0000_6000_0000_1000 || header.msg_id != 0)
        env.fail($sformatf(
                 "READ_RESPONSE fields: length %0d key %h address %h",
                 payload_length,
                 header.key,
                 header.vaddr
                 ));
      for (int offset = 0; offset < payload_length; offset++)
      if (env.sent[0][index].get8(
              payload_offset + offset
          ) != env.host_read8(
              0, region.translate(CASE_REGION_VA + 64'h40 + 64'(offset))
          )) begin
        env.fail("READ_RESPONSE payload differs from host memory");
        break;
      end
    end
    if (responses != 2)
      env.fail($sformatf("%0d READ_RESPONSE frames for two READ_REQUESTs", responses));

    env.check_rx_balance(0);
    env.check_tx_count(0);
    env.finish();
  end

endmodule
