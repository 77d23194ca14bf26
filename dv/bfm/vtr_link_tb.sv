// Link model between two frame sources: delivery, impairments, rules and resets.
module vtr_link_tb;
  import vtr_dv_pkg::*;

  localparam int WATCHDOG_CYCLES = 2000000;
  localparam int DELAY = 150;

  logic clk = 1'b0;
  logic rst_a = 1'b1;
  logic rst_b = 1'b1;
  always #5 clk = ~clk;

  logic [511:0] a_tx_tdata, b_tx_tdata, a_rx_tdata, b_rx_tdata;
  logic [63:0] a_tx_tkeep, b_tx_tkeep, a_rx_tkeep, b_rx_tkeep;
  logic a_tx_tlast, b_tx_tlast, a_rx_tlast, b_rx_tlast;
  logic a_tx_tvalid, b_tx_tvalid, a_rx_tvalid, b_rx_tvalid;
  logic a_tx_tready, b_tx_tready, a_rx_tready, b_rx_tready;
  logic a_rx_tuser, b_rx_tuser;

  vtr_link_tb_end #(
      .SALT(1)
  ) u_end_a (
      .clk          (clk),
      .rst          (rst_a),
      .m_axis_tdata (a_tx_tdata),
      .m_axis_tkeep (a_tx_tkeep),
      .m_axis_tlast (a_tx_tlast),
      .m_axis_tvalid(a_tx_tvalid),
      .m_axis_tready(a_tx_tready),
      .s_axis_tdata (a_rx_tdata),
      .s_axis_tkeep (a_rx_tkeep),
      .s_axis_tlast (a_rx_tlast),
      .s_axis_tuser (a_rx_tuser),
      .s_axis_tvalid(a_rx_tvalid),
      .s_axis_tready(a_rx_tready)
  );

  vtr_link_tb_end #(
      .SALT(2)
  ) u_end_b (
      .clk          (clk),
      .rst          (rst_b),
      .m_axis_tdata (b_tx_tdata),
      .m_axis_tkeep (b_tx_tkeep),
      .m_axis_tlast (b_tx_tlast),
      .m_axis_tvalid(b_tx_tvalid),
      .m_axis_tready(b_tx_tready),
      .s_axis_tdata (b_rx_tdata),
      .s_axis_tkeep (b_rx_tkeep),
      .s_axis_tlast (b_rx_tlast),
      .s_axis_tuser (b_rx_tuser),
      .s_axis_tvalid(b_rx_tvalid),
      .s_axis_tready(b_rx_tready)
  );

  vtr_link #(
      .SALT(9)
  ) u_link (
      .clk            (clk),
      .rst_a          (rst_a),
      .rst_b          (rst_b),
      .s_axis_a_tdata (a_tx_tdata),
      .s_axis_a_tkeep (a_tx_tkeep),
      .s_axis_a_tlast (a_tx_tlast),
      .s_axis_a_tvalid(a_tx_tvalid),
      .s_axis_a_tready(a_tx_tready),
      .m_axis_a_tdata (a_rx_tdata),
      .m_axis_a_tkeep (a_rx_tkeep),
      .m_axis_a_tlast (a_rx_tlast),
      .m_axis_a_tuser (a_rx_tuser),
      .m_axis_a_tvalid(a_rx_tvalid),
      .m_axis_a_tready(a_rx_tready),
      .s_axis_b_tdata (b_tx_tdata),
      .s_axis_b_tkeep (b_tx_tkeep),
      .s_axis_b_tlast (b_tx_tlast),
      .s_axis_b_tvalid(b_tx_tvalid),
      .s_axis_b_tready(b_tx_tready),
      .m_axis_b_tdata (b_rx_tdata),
      .m_axis_b_tkeep (b_rx_tkeep),
      .m_axis_b_tlast (b_rx_tlast),
      .m_axis_b_tuser (b_rx_tuser),
      .m_axis_b_tvalid(b_rx_tvalid),
      .m_axis_b_tready(b_rx_tready)
  );

  // ==========================================================================
  // FRAMES
  // ==========================================================================

  vtr_rng rng;
  int errors;
  int next_psn[2];
  vtr_frame originals[2][int];  // by direction and PSN

  function automatic void fail(string message);
    errors++;
    $display("FAIL at %0t: %s", $time, message);
  endfunction

  // Queues one frame from end A (direction 0) or end B (direction 1)
  function automatic vtr_frame make_frame(int direction, int payload_bytes, bit [7:0] opcode);
    vtr_hdr_t header;
    byte unsigned payload[$];
    vtr_frame frame;
    header = '0;
    header.ipv6 = rng.percent(50);
    header.dst_mac = direction == 0 ? 48'h02_00_00_00_00_0B : 48'h02_00_00_00_00_0A;
    header.src_mac = direction == 0 ? 48'h02_00_00_00_00_0A : 48'h02_00_00_00_00_0B;
    header.src_ip = {96'h0, direction == 0 ? 32'h0A00_0001 : 32'h0A00_0002};
    header.dst_ip = {96'h0, direction == 0 ? 32'h0A00_0002 : 32'h0A00_0001};
    if (header.ipv6) begin
      header.src_ip = {16'hFD00, 80'h0, direction == 0 ? 32'h1 : 32'h2};
      header.dst_ip = {16'hFD00, 80'h0, direction == 0 ? 32'h2 : 32'h1};
    end
    header.ecn = opcode == OPC_ACK ? ECN_NOT_ECT : ECN_ECT0;
    header.sport = 16'hC000 + 16'(direction);
    header.dport = 16'h12B8;
    header.opcode = opcode;
    header.dconn = 24'(direction + 1);
    header.psn = 24'(next_psn[direction]);
    header.msg_len = 32'(payload_bytes);
    for (int index = 0; index < payload_bytes; index++) payload.push_back(rng.byte_value());
    frame = build_frame(header, payload);
    originals[direction][next_psn[direction]] = frame.copy();
    next_psn[direction]++;
    if (direction == 0) u_end_a.to_send.push_back(frame);
    else u_end_b.to_send.push_back(frame);
    return frame;
  endfunction

  function automatic bit [7:0] random_opcode();
    int pick;
    pick = rng.range(0, 4);
    return pick == 0 ? OPC_SEND : pick == 1 ? OPC_WRITE : pick == 2 ? OPC_READ_REQ : pick == 3 ? OPC_READ_RESP : OPC_ACK;
  endfunction

  function automatic int random_payload(bit [7:0] opcode);
    if (opcode == OPC_ACK) return 0;
    if (opcode == OPC_READ_REQ) return 16;
    return rng.percent(10) ? rng.range(1024, 4096) : rng.range(0, 600);
  endfunction

  task automatic send_random(int count);
    for (int index = 0; index < count; index++) begin
      bit [7:0] opcode;
      int direction;
      direction = rng.range(0, 1);
      opcode = random_opcode();
      void'(make_frame(direction, random_payload(opcode), opcode));
    end
  endtask

  task automatic wait_idle();
    int waited = 0;
    while (u_end_a.to_send.size() != 0 || u_end_b.to_send.size() != 0 || u_end_a.sending != null ||
           u_end_b.sending != null || !u_link.ab.idle() || !u_link.ba.idle()) begin
      @(posedge clk);
      if (++waited > 400000) begin
        fail("traffic did not drain");
        break;
      end
    end
    repeat (20) @(posedge clk);
  endtask

  // ==========================================================================
  // CHECKS
  // ==========================================================================

  // Checks what one end received since the last call. Every frame is a copy
  // of an original, possibly with CE set, or carries a flipped bit that the
  // parse must catch.
  task automatic check_received(int direction, bit expect_exact_order, output int good,
                                output int bad, output int marked_seen, output int out_of_order);
    vtr_frame frames[$];
    int last_psn;
    int seen[int];
    if (direction == 0) begin
      frames = u_end_b.received;
      u_end_b.received.delete();
    end else begin
      frames = u_end_a.received;
      u_end_a.received.delete();
    end
    good = 0;
    bad = 0;
    marked_seen = 0;
    out_of_order = 0;
    last_psn = -1;
    foreach (frames[index]) begin
      vtr_hdr_t header;
      int payload_offset;
      int payload_length;
      vtr_parse_t verdict;
      vtr_frame original;
      int psn;
      verdict = parse_frame(frames[index], header, payload_offset, payload_length);
      if (verdict != PARSE_OK) begin
        if (verdict != PARSE_CRC && verdict != PARSE_UDP_CSUM && verdict != PARSE_OPCODE && verdict != PARSE_LENGTH &&
            verdict != PARSE_IP_HEADER && verdict != PARSE_SHORT)
          fail($sformatf("direction %0d: damaged frame with verdict %s", direction, verdict.name()
               ));
        bad++;
        continue;
      end
      psn = int'(header.psn);
      if (!originals[direction].exists(psn)) begin
        fail($sformatf("direction %0d: frame with unknown PSN %0d", direction, psn));
        continue;
      end
      original = originals[direction][psn];
      if (frames[index].size() != original.size())
        fail($sformatf("direction %0d: PSN %0d changed size", direction, psn));
      for (int offset = 0; offset < original.size(); offset++) begin
        compare_byte(direction, psn, offset, frames[index], original);
      end
      if (frame_ecn(frames[index]) != frame_ecn(original)) marked_seen++;
      if (psn < last_psn) out_of_order++;
      else last_psn = psn;
      seen[psn] = seen.exists(psn) ? seen[psn] + 1 : 1;
      good++;
    end
    if (expect_exact_order && out_of_order != 0)
      fail($sformatf("direction %0d: frames reordered without impairment", direction));
  endtask

  // Bytes may differ only in the ECN bits and the IPv4 header checksum, and
  // only to set CE with a correct checksum.
  function automatic void compare_byte(int direction, int psn, int offset, vtr_frame frame,
                                       vtr_frame original);
    bit ipv6;
    ipv6 = original.get16(12) == ETHERTYPE_IPV6;
    if (frame.get8(offset) == original.get8(offset)) return;
    if (offset == 15 && frame_ecn(frame) == ECN_CE && frame_ecn(original) != ECN_NOT_ECT) return;
    if (!ipv6 && (offset == 24 || offset == 25) && frame.get16(24) == ip4_checksum(frame)) return;
    fail($sformatf(
         "direction %0d: PSN %0d byte %0d is %h, sent %h",
         direction,
         psn,
         offset,
         frame.get8(
             offset
         ),
         original.get8(
             offset
         )
         ));
  endfunction

  task automatic finish(string reason);
    if (reason != "") fail(reason);
    $display("A to B: in %0d out %0d lost %0d duplicated %0d reordered %0d flipped %0d marked %0d",
             u_link.ab.frames_in, u_link.ab.frames_out, u_link.ab.lost, u_link.ab.duplicated,
             u_link.ab.reordered, u_link.ab.flipped, u_link.ab.marked);
    $display("B to A: in %0d out %0d lost %0d duplicated %0d reordered %0d flipped %0d marked %0d",
             u_link.ba.frames_in, u_link.ba.frames_out, u_link.ba.lost, u_link.ba.duplicated,
             u_link.ba.reordered, u_link.ba.flipped, u_link.ba.marked);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  endtask

  // ==========================================================================
  // SEQUENCE
  // ==========================================================================

  initial begin
    int good;
    int bad;
    int marked_seen;
    int out_of_order;
    int in_before[2];
    int lost_before[2];
    int duplicated_before[2];
    int flipped_before[2];
    int marked_before[2];
    vtr_frame frame;

    rng = new(plusarg_seed(), 64'h1F);
    u_link.ab.delay = DELAY;
    u_link.ba.delay = DELAY;
    u_link.ab.capture = 1;
    u_link.ba.capture = 1;
    u_link.ab.tx_ready_percent = 70;
    u_link.ba.tx_ready_percent = 70;
    u_link.ab.rx_valid_percent = 80;
    u_link.ba.rx_valid_percent = 80;
    repeat (4) @(posedge clk);
    rst_a <= 1'b0;
    rst_b <= 1'b0;

    // Clean link: exact copies, in order, no earlier than the delay
    send_random(300);
    wait_idle();
    for (int direction = 0; direction < 2; direction++) begin
      check_received(direction, 1, good, bad, marked_seen, out_of_order);
      if (bad != 0 || marked_seen != 0)
        fail($sformatf("direction %0d: clean link damaged %0d frames", direction, bad));
    end
    if (u_link.ab.captured.size() != u_link.ab.frames_in || u_link.ba.captured.size() != u_link.ba.frames_in)
      fail("capture missed frames");
    foreach (u_link.ab.captured[index])
    if (u_link.ab.captured[index].hex() != originals[0][index].hex())
      fail($sformatf("captured frame %0d differs", index));
    u_link.ab.captured.delete();
    u_link.ba.captured.delete();
    if (u_link.ab.frames_out != u_link.ab.frames_in || u_link.ba.frames_out != u_link.ba.frames_in)
      fail("clean link lost frames");

    // Every impairment at once
    for (int direction = 0; direction < 2; direction++) begin
      in_before[direction] = direction == 0 ? u_link.ab.frames_in : u_link.ba.frames_in;
      lost_before[direction] = direction == 0 ? u_link.ab.lost : u_link.ba.lost;
      duplicated_before[direction] = direction == 0 ? u_link.ab.duplicated : u_link.ba.duplicated;
      flipped_before[direction] = direction == 0 ? u_link.ab.flipped : u_link.ba.flipped;
      marked_before[direction] = direction == 0 ? u_link.ab.marked : u_link.ba.marked;
    end
    u_link.ab.set_impairments(50000, 50000, 100000, 50000, 200000);
    u_link.ba.set_impairments(50000, 50000, 100000, 50000, 200000);
    u_link.ab.jitter = 20;
    send_random(1500);
    wait_idle();
    for (int direction = 0; direction < 2; direction++) begin
      int frames_in;
      int lost;
      int duplicated;
      int flipped;
      int marked;
      check_received(direction, 0, good, bad, marked_seen, out_of_order);
      frames_in = (direction == 0 ? u_link.ab.frames_in : u_link.ba.frames_in) - in_before[direction];
      lost = (direction == 0 ? u_link.ab.lost : u_link.ba.lost) - lost_before[direction];
      duplicated = (direction == 0 ? u_link.ab.duplicated : u_link.ba.duplicated) - duplicated_before[direction];
      flipped = (direction == 0 ? u_link.ab.flipped : u_link.ba.flipped) - flipped_before[direction];
      marked = (direction == 0 ? u_link.ab.marked : u_link.ba.marked) - marked_before[direction];
      $display(
          "direction %0d: in %0d good %0d damaged %0d lost %0d duplicated %0d flipped %0d marked %0d/%0d reordered %0d",
          direction, frames_in, good, bad, lost, duplicated, flipped, marked_seen, marked,
          out_of_order);
      if (good + bad != frames_in - lost + duplicated)
        fail($sformatf("direction %0d: frame count does not add up", direction));
      if (bad != flipped)
        fail($sformatf("direction %0d: %0d flipped frames but %0d caught", direction, flipped, bad
             ));
      if (lost == 0 || duplicated == 0 || flipped == 0 || marked == 0 || out_of_order == 0)
        fail($sformatf("direction %0d: an impairment never happened", direction));
      if (marked_seen > marked + duplicated)
        fail($sformatf("direction %0d: more CE marks than the link made", direction));
    end
    u_link.ab.set_impairments(0, 0, 0, 0, 0);
    u_link.ba.set_impairments(0, 0, 0, 0, 0);
    u_link.ab.jitter = 0;

    // Rules: drop one PSN, hold READ_REQUESTs back behind later frames
    u_link.ab.drop_packet(OPC_WRITE, 24'd1, 24'(next_psn[0] + 2), 1);
    frame = make_frame(0, 100, OPC_WRITE);
    frame = make_frame(0, 100, OPC_WRITE);
    frame = make_frame(0, 100, OPC_WRITE);
    u_link.ab.delay_opcode(OPC_READ_REQ, 2000, 1);
    frame = make_frame(0, 16, OPC_READ_REQ);
    frame = make_frame(0, 100, OPC_WRITE);
    wait_idle();
    check_received(0, 0, good, bad, marked_seen, out_of_order);
    if (good != 4 || out_of_order != 1 || u_link.ab.rule_drops != 1 || u_link.ab.rule_delays != 1)
      fail($sformatf("rules gave %0d frames, %0d out of order", good, out_of_order));

    // Injection with a MAC error flag
    frame = make_frame(1, 40, OPC_SEND);
    void'(u_end_b.to_send.pop_back());
    frame.mac_error = 1;
    u_link.ba.inject(frame);
    wait_idle();
    if (u_end_a.received.size() != 1 || !u_end_a.received[0].mac_error)
      fail("injected frame lost its MAC error flag");
    u_end_a.received.delete();

    // A transmit rule broken on purpose is counted
    u_link.ab.check_tx_format = 0;
    u_end_a.gap_inside = 1;
    frame = make_frame(0, 300, OPC_WRITE);
    wait_idle();
    if (u_link.ab.stream_errors == 0) fail("tvalid gap inside a frame was not caught");
    u_end_a.gap_inside = 0;
    u_link.ab.check_tx_format = 1;
    u_end_b.received.delete();

    // Reset of end A with a frame half sent each way
    u_end_a.start_percent = 100;
    u_end_b.start_percent = 100;
    frame = make_frame(1, 4000, OPC_WRITE);
    while (!(u_link.ba.delivering != null && u_link.ba.delivering_beat > 5)) @(posedge clk);
    frame = make_frame(0, 4000, OPC_WRITE);
    while (!(u_end_a.sending != null && u_end_a.send_beat > 10)) @(posedge clk);
    if (u_link.ba.delivering == null) fail("the frame towards A ended before the reset");
    rst_a <= 1'b1;
    repeat (3) @(posedge clk);
    rst_a <= 1'b0;
    wait_idle();
    if (u_link.ab.cut_frames != 1 || u_link.ba.cut_frames != 1)
      fail($sformatf("reset cut %0d and %0d frames", u_link.ab.cut_frames, u_link.ba.cut_frames));
    u_end_a.received.delete();
    u_end_b.received.delete();

    // Clean traffic again after the reset
    send_random(100);
    wait_idle();
    for (int direction = 0; direction < 2; direction++) begin
      check_received(direction, 1, good, bad, marked_seen, out_of_order);
      if (bad != 0 || good == 0)
        fail($sformatf("direction %0d: traffic after reset damaged", direction));
    end
    finish("");
  end

  initial begin
    #(10 * WATCHDOG_CYCLES);
    finish("watchdog expired");
  end

endmodule
