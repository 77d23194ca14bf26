// Reference model against an ideal transport written here, then against planted faults.
module vtr_model_tb;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  localparam longint unsigned PAGE_BASE = 64'h0000_0040_0000_0000;
  localparam longint unsigned CQ_BASE = 64'h0000_0001_0000_0000;
  localparam int REGION_PAGES = 64;

  vtr_model model;
  vtr_rng rng;
  int errors;
  longint now;
  bit [7:0] host[2][longint unsigned];
  longint landed[2][longint unsigned];
  bit [23:0] next_psn[2];
  bit [23:0] expected_psn[2];  // at the receiver of each sender's direction
  int produced[2];
  vtr_conn conns[2];

  function automatic void fail(string message);
    errors++;
    $display("FAIL %s", message);
  endfunction

  // ==========================================================================
  // HOST MEMORY STAND-IN
  // ==========================================================================

  function automatic void preload(int end_index, bit [31:0] key, longint unsigned va, int count);
    vtr_region region;
    region = model.ends[end_index].region_of(key);
    for (int offset = 0; offset < count; offset++) begin
      longint unsigned pa;
      bit [7:0] value;
      pa = region.translate(va + 64'(offset));
      value = rng.byte_value();
      host[end_index][pa] = value;
      model.ends[end_index].image_set(pa, value);
    end
  endfunction

  function automatic void place(int end_index, bit [31:0] key, longint unsigned va,
                                byte unsigned bytes[$]);
    vtr_region region;
    region = model.ends[end_index].region_of(key);
    foreach (bytes[offset]) begin
      longint unsigned pa;
      pa = region.translate(va + 64'(offset));
      host[end_index][pa] = bytes[offset];
      landed[end_index][pa] = now;
    end
    now++;
  endfunction

  function automatic int check(vtr_span spans[$]);
    int faults = 0;
    foreach (spans[index])
    foreach (spans[index].bytes[offset]) begin
      longint unsigned pa;
      int end_index;
      end_index = spans[index].end_index;
      pa = spans[index].pa + 64'(offset);
      if (!host[end_index].exists(
              pa
          ) || host[end_index][pa] != spans[index].bytes[offset] ||
              (spans[index].deadline >= 0 && landed[end_index].exists(
              pa
          ) && landed[end_index][pa] > spans[index].deadline)) begin
        faults++;
        break;
      end
    end
    return faults;
  endfunction

  // ==========================================================================
  // IDEAL TRANSPORT
  // ==========================================================================

  function automatic vtr_hdr_t header_of(vtr_conn conn, bit [7:0] opcode);
    vtr_hdr_t header;
    vtr_end   here;
    here = model.ends[conn.end_index];
    header = '0;
    header.ipv6 = conn.ipv6;
    header.dst_mac = conn.remote_mac;
    header.src_mac = here.mac;
    header.src_ip = conn.ipv6 ? here.ip6 : {96'h0, here.ip4};
    header.dst_ip = conn.remote_ip;
    header.ecn = opcode == OPC_ACK ? ECN_NOT_ECT : ECN_ECT0;
    header.sport = conn.sport;
    header.dport = 16'h12B8;
    header.opcode = opcode;
    header.dconn = conn.remote_number;
    return header;
  endfunction

  int capture[2];  // open files for +capture=<prefix>, one per sending end

  function automatic int observe(int end_index, vtr_frame frame);
    vtr_span spans[$];
    frame.cycle = now;
    if (capture[end_index] != 0 && !model.faults_expected)
      $fdisplay(capture[end_index], "%0d %s", now, frame.hex());
    model.observe_frame(end_index, frame, spans);
    return check(spans);
  endfunction

  // Packets of one message in the sender's PSN space
  function automatic void send_packets(vtr_conn conn, bit [7:0] opcode, bit [31:0] msg_id,
                                       bit [31:0] key, longint unsigned vaddr,
                                       byte unsigned data[$], int corrupt_at);
    int mtu;
    int count;
    mtu   = conn.mtu();
    count = packet_count(data.size(), mtu);
    for (int packet = 0; packet < count; packet++) begin
      vtr_hdr_t header;
      byte unsigned payload[$];
      int first;
      int length;
      first = packet * mtu;
      length = data.size() - first < mtu ? data.size() - first : mtu;
      header = header_of(conn, opcode);
      header.psn = next_psn[conn.end_index];
      header.msg_id = msg_id;
      header.offset = 32'(first);
      header.msg_len = 32'(data.size());
      header.key = key;
      header.vaddr = vaddr;
      header.flags[FLAG_FIRST] = packet == 0;
      header.flags[FLAG_LAST] = packet == count - 1;
      header.flags[FLAG_ACK_REQ] = packet == count - 1;
      for (int index = 0; index < length; index++) payload.push_back(data[first+index]);
      if (corrupt_at == packet && length != 0) payload[0] = ~payload[0];
      void'(observe(conn.end_index, build_frame(header, payload)));
      next_psn[conn.end_index]++;
    end
  endfunction

  // The receiver of a direction acknowledges everything so far
  function automatic int acknowledge(vtr_conn receiver);
    vtr_hdr_t header;
    byte unsigned none[$];
    header = header_of(receiver, OPC_ACK);
    header.psn = next_psn[receiver.peer.end_index];
    header.sack_base = header.psn;
    return observe(receiver.end_index, build_frame(header, none));
  endfunction

  function automatic int complete(int end_index, vtr_conn conn, bit [63:0] wr_id, int byte_count,
                                  int ring_index, bit [7:0] opcode, bit [7:0] status,
                                  bit phase_fault);
    vtr_span spans[$];
    bit [255:0] raw;
    vtr_cq cq;
    cq = model.ends[end_index].cqs[0];
    raw = '0;
    raw[63:0] = wr_id;
    raw[95:64] = 32'(byte_count);
    raw[127:96] = 32'(conn.index);
    raw[159:128] = 32'(ring_index & 16'hFFFF);
    raw[167:160] = opcode;
    raw[175:168] = status;
    raw[191] = !((produced[end_index] >> cq.log_size) & 1) ^ phase_fault;
    model.observe_cqe(end_index, cq.base + 64'(CQE_BYTES * (produced[end_index] % cq.size())), raw,
                      now, spans);
    produced[end_index]++;
    model.consume_cq(end_index, 0, produced[end_index]);
    now++;
    return check(spans);
  endfunction

  // Carries one posted message end to end as the specification says
  function automatic int carry(vtr_msg msg, int corrupt_at);
    vtr_conn conn;
    vtr_conn peer;
    int faults = 0;
    conn = conns[msg.end_index];
    peer = conn.peer;
    case (msg.opcode)
      DESC_WRITE: begin
        send_packets(conn, OPC_WRITE, 32'(msg.ring_index), msg.rkey, msg.rva, msg.data, corrupt_at);
        place(peer.end_index, msg.rkey, msg.rva, msg.data);
        faults += acknowledge(peer);
        faults += complete(
            conn.end_index, conn, msg.wr_id, msg.length, msg.ring_index, DESC_WRITE, ST_SUCCESS, 0
        );
      end
      DESC_SEND: begin
        send_packets(conn, OPC_SEND, 32'(msg.seq_number), 32'h0, 64'h0, msg.data, corrupt_at);
        place(peer.end_index, msg.landing.key, msg.landing.va, msg.data);
        faults += acknowledge(peer);
        faults += complete(
            peer.end_index,
            peer,
            msg.landing.wr_id,
            msg.length,
            msg.landing.ring_index,
            CQE_RECV,
            ST_SUCCESS,
            0
        );
        faults += complete(
            conn.end_index, conn, msg.wr_id, msg.length, msg.ring_index, DESC_SEND, ST_SUCCESS, 0
        );
      end
      DESC_READ: begin
        vtr_hdr_t header;
        byte unsigned sink[$];
        header = header_of(conn, OPC_READ_REQ);
        header.psn = next_psn[conn.end_index];
        header.msg_id = 32'(msg.seq_number);
        header.msg_len = 32'(msg.length);
        header.key = msg.rkey;
        header.vaddr = msg.rva;
        header.flags = 8'b1001_1000;
        for (int index = 0; index < 4; index++) sink.push_back(msg.lkey[31-8*index-:8]);
        repeat (4) sink.push_back(8'h00);
        for (int index = 0; index < 8; index++) sink.push_back(msg.lva[63-8*index-:8]);
        faults += observe(conn.end_index, build_frame(header, sink));
        next_psn[conn.end_index]++;
        send_packets(peer, OPC_READ_RESP, 32'(msg.seq_number), msg.lkey, msg.lva, msg.data,
                     corrupt_at);
        place(conn.end_index, msg.lkey, msg.lva, msg.data);
        faults += acknowledge(peer);
        faults += acknowledge(conn);
        faults += complete(
            conn.end_index, conn, msg.wr_id, msg.length, msg.ring_index, DESC_READ, ST_SUCCESS, 0
        );
      end
      default: ;
    endcase
    return faults;
  endfunction

  // ==========================================================================
  // SETUP
  // ==========================================================================

  function automatic void setup();
    for (int end_index = 0; end_index < 2; end_index++) begin
      vtr_region region = new();
      vtr_cq cq = new();
      vtr_end here;
      here = model.ends[end_index];
      here.mac = 48'h02_56_54_52_00_0A + 48'(end_index);
      here.ip4 = 32'h0A00_000A + 32'(end_index);
      here.ip6 = {16'hFD00, 80'h0, 32'hA + 32'(end_index)};
      region.index = 1;
      region.key = {22'h15 + 22'(end_index), 10'd1};
      region.pd = 16'h1;
      region.rights = 4'hF;
      region.page_code = 0;
      region.base = 64'h0000_1000_0000_0000 + 64'(end_index) * 64'h1_0000_0000;
      region.length = 64'(REGION_PAGES * 4096);
      for (int page = 0; page < REGION_PAGES; page++)
      region.pages.push_back(PAGE_BASE + 64'(((page * 37) % REGION_PAGES) * 4096));
      model.add_region(end_index, region);
      cq.number = 0;
      cq.log_size = 4;
      cq.base = CQ_BASE;
      model.add_cq(end_index, cq);
      conns[end_index] = new();
      conns[end_index].end_index = end_index;
      conns[end_index].index = 3 + end_index;
      conns[end_index].mtu_code = 0;
      conns[end_index].ipv6 = 1;
      conns[end_index].remote_mac = 48'h02_56_54_52_00_0A + 48'(1 - end_index);
      conns[end_index].sport = 16'hC000;
      conns[end_index].local_number = 24'h010000 + 24'(end_index);
      conns[end_index].remote_number = 24'h010000 + 24'(1 - end_index);
      conns[end_index].send_psn = 24'hFFFFF0 + 24'(end_index);
      conns[end_index].sq_log = 6;
      conns[end_index].rq_log = 6;
      next_psn[end_index] = conns[end_index].send_psn;
    end

    // Each end names the other's address
    conns[0].remote_ip = model.ends[1].ip6;
    conns[1].remote_ip = model.ends[0].ip6;
    conns[0].recv_psn  = conns[1].send_psn;
    conns[1].recv_psn  = conns[0].send_psn;
    model.add_conn(conns[0], conns[1]);
  endfunction

  function automatic vtr_msg post(int end_index, bit [7:0] opcode, int length, bit signaled);
    vtr_conn conn;
    vtr_region here;
    vtr_region there;
    longint unsigned lva;
    longint unsigned rva;
    conn  = conns[end_index];
    here  = model.ends[end_index].regions[1];
    there = model.ends[1-end_index].regions[1];
    lva   = here.base + 64'(rng.range(0, REGION_PAGES * 4096 - length - 1));
    rva   = there.base + 64'(rng.range(0, REGION_PAGES * 4096 - length - 1));
    if (opcode == DESC_READ) preload(1 - end_index, there.key, rva, length);
    else preload(end_index, here.key, lva, length);
    if (opcode == DESC_SEND)
      void'(model.post_recv(conn.peer, rng.next64(), rva, there.key, length + 8));
    return model.post_send(
        conn, opcode, length, rng.next64(), signaled, lva, here.key, rva, there.key
    );
  endfunction

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================

  initial begin
    vtr_msg msg;
    int caught;
    int before_faults;
    vtr_span spans[$];
    string prefix;

    model = new();
    rng   = new(plusarg_seed(), 64'h30D);
    if ($value$plusargs("capture=%s", prefix)) begin
      capture[0] = $fopen({prefix, "_a.txt"}, "w");
      capture[1] = $fopen({prefix, "_b.txt"}, "w");
    end
    setup();

    // An ideal transport raises no fault, across the PSN wrap
    for (int step = 0; step < 60; step++) begin
      int side;
      bit [7:0] opcode;
      side = step % 2;
      opcode = 8'(1 + rng.range(0, 2));
      msg = post(side, opcode, rng.range(0, 5000), 1);
      model.settle(conns[side]);
      model.settle(conns[1-side]);
      caught = carry(msg, -1);
      if (caught != 0)
        fail($sformatf("message %0d: %0d byte checks failed on an ideal transport", step, caught));
    end
    if (model.errors.size() != 0)
      fail($sformatf("the model raised %0d faults on an ideal transport", model.errors.size()));
    if (!model.quiet()) fail("the model still owes completions after an ideal transport");
    for (int end_index = 0; end_index < 2; end_index++)
    foreach (model.ends[end_index].image_mask[beat])
    for (int lane = 0; lane < 64; lane++) begin
      longint unsigned pa;
      pa = (beat << 6) + 64'(lane);
      if (model.ends[end_index].image_has(
              pa
          ) && model.ends[end_index].image_get(
              pa
          ) != host[end_index][pa]) begin
        fail($sformatf("end %0d: predicted image differs at %h", end_index, pa));
        break;
      end
    end

    // Planted faults, each of which the model or its byte checks must catch
    model.faults_expected = 1;

    before_faults = model.errors.size();
    msg = post(0, DESC_WRITE, 3000, 1);
    model.settle(conns[0]);
    void'(carry(msg, 1));
    if (model.errors.size() == before_faults)
      fail("a payload byte differing from host memory went unnoticed");

    before_faults = model.errors.size();
    msg = post(1, DESC_WRITE, 100, 1);
    model.settle(conns[1]);
    send_packets(conns[1], OPC_WRITE, 0, msg.rkey, msg.rva, msg.data, -1);
    place(0, msg.rkey, msg.rva, msg.data);
    void'(acknowledge(conns[0]));
    if (complete(
            1, conns[1], msg.wr_id, msg.length + 1, msg.ring_index, DESC_WRITE, ST_SUCCESS, 0
        ) == 0 && model.errors.size() == before_faults)
      fail("a CQE with the wrong byte count went unnoticed");

    before_faults = model.errors.size();
    msg = post(0, DESC_WRITE, 500, 1);
    model.settle(conns[0]);
    send_packets(conns[0], OPC_WRITE, 0, msg.rkey, msg.rva, msg.data, -1);
    if (acknowledge(conns[1]) == 0) fail("an ACK for bytes never placed went unnoticed");
    place(1, msg.rkey, msg.rva, msg.data);
    void'(complete(0, conns[0], msg.wr_id, msg.length, msg.ring_index, DESC_WRITE, ST_SUCCESS, 1));
    if (model.errors.size() == before_faults) fail("a CQE with the wrong phase went unnoticed");

    before_faults = model.errors.size();
    begin
      vtr_hdr_t header;
      byte unsigned payload[$];
      header = header_of(conns[0], OPC_WRITE);
      header.psn = next_psn[0] - 24'd1;
      header.offset = 32'd1024;
      header.msg_len = 32'd500;
      header.flags = 8'b1001_0000;
      repeat (10) payload.push_back(8'h00);
      void'(observe(0, build_frame(header, payload)));
    end
    if (model.errors.size() == before_faults)
      fail("a retransmission differing from its first sending went unnoticed");

    before_faults = model.errors.size();
    begin
      vtr_hdr_t header;
      byte unsigned none[$];
      header = header_of(conns[1], OPC_ACK);
      header.psn = next_psn[0] + 24'd5;
      header.sack_base = header.psn;
      void'(observe(1, build_frame(header, none)));
    end
    if (model.errors.size() == before_faults) fail("an ACK beyond the next PSN went unnoticed");

    before_faults = model.errors.size();
    msg = post(1, DESC_SEND, 200, 1);
    model.settle(conns[1]);
    model.settle(conns[0]);
    if (complete(
            1, conns[1], msg.wr_id, msg.length, msg.ring_index, DESC_SEND, ST_SUCCESS, 0
        ) == 0 && model.errors.size() == before_faults)
      fail("a completion before its message was sent went unnoticed");

    model.faults_expected = 0;
    if (capture[0] != 0) $fclose(capture[0]);
    if (capture[1] != 0) $fclose(capture[1]);
    $display("model self-test: %0d frames, %0d ACKs, %0d CQEs checked, %0d planted faults caught",
             model.frames_checked, model.acks_checked, model.cqes_checked, model.errors.size());
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
