// After an RNR wait every PSN sent from the refused one on is sent again.
module vtr_top_rnr_resend_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  localparam int FIRST_CONN = 80;
  localparam int MTU_BYTES = 1024;
  localparam int FRAME_BYTES = MTU_BYTES + OVERHEAD4;
  localparam int RNR_TICKS = 8;
  localparam longint LINK_DELAY = 100;
  localparam int POST_AFTER = 800;  // cycles from the NAK on B's port to the receive descriptor
  localparam int SPACINGS[8] = '{40, 60, 80, 100, 120, 150, 180, 220};

  int packets;  // packets of each SEND, 4 unless +rnr_packets gives 4 to 8

  // The packets sent again after the wait are paced like the first ones. A
  // PSN left out is recovered only by the probe, a quarter of the 200-tick
  // RTO later, long after this.
  localparam longint RESEND_SLACK = 2000;

  typedef struct {
    bit [23:0] psn;
    longint cycle;
  } sent_t;

  // SEND frames of A toward one connection number, in the order they left
  function automatic void sends_of(bit [23:0] number, output sent_t sends[$]);
    sends.delete();
    foreach (env.sent[0][index]) begin
      vtr_hdr_t header;
      int payload_offset;
      int payload_length;
      sent_t entry;
      if (parse_frame(env.sent[0][index], header, payload_offset, payload_length) != PARSE_OK)
        continue;
      if (header.opcode != OPC_SEND || header.dconn != number) continue;
      entry.psn = header.psn;
      entry.cycle = env.sent[0][index].cycle;
      sends.push_back(entry);
    end
  endfunction

  // First NAK of B toward one connection number, or null
  function automatic vtr_frame first_nak(bit [23:0] number, output vtr_hdr_t nak);
    foreach (env.sent[1][index]) begin
      int payload_offset;
      int payload_length;
      if (parse_frame(env.sent[1][index], nak, payload_offset, payload_length) != PARSE_OK)
        continue;
      if (nak.opcode == OPC_ACK && nak.dconn == number && nak.syndrome != 0)
        return env.sent[1][index];
    end
    return null;
  endfunction

  task automatic trial(int number, int spacing);
    conn_cfg_t cfg;
    vtr_conn conn;
    vtr_frame nak_frame;
    vtr_hdr_t nak;
    sent_t sends[$];
    bit [63:0] sacked;
    longint resent_at;
    longint nak_at;
    int end_offset;
    int in_wait;
    int waited;
    string name;

    cfg = env.default_conn(FIRST_CONN + number, FIRST_CONN + number);
    cfg.mtu_code = 0;
    cfg.peak = 32'($rtoi(real'(FRAME_BYTES) / real'(spacing) * 16777216.0));
    cfg.average = cfg.peak;
    cfg.burst = FRAME_BYTES;
    env.conn_pair(cfg);
    conn = env.conn_at(0, FIRST_CONN + number);
    name = $sformatf("connection %0d (%0d packets, one every %0d cycles)", conn.index, packets, spacing);

    // A SEND with no receive descriptor at B, which refuses it with RNR
    void'(env.post(0, conn.index, DESC_SEND, env.buffer(0, packets * MTU_BYTES, 1), env.data_key[0],
                   64'h0, 32'h0, packets * MTU_BYTES, 1));
    env.ring_sq(0, conn.index);
    waited = 0;
    nak_frame = null;
    while (nak_frame == null && waited < 100000) begin
      repeat (10) @(posedge env.clk);
      waited += 10;
      nak_frame = first_nak(conn.local_number, nak);
    end
    if (nak_frame == null) begin
      env.fail($sformatf("%s: B sent no NAK", name));
      return;
    end
    nak_at = nak_frame.cycle;
    if (nak.syndrome != 8'd1 || nak.msg_id[23:0] != conn.send_psn)
      env.fail($sformatf("%s: first NAK has syndrome %0d for PSN %h, expected RNR for %h", name,
                         nak.syndrome, nak.msg_id[23:0], conn.send_psn));

    // The descriptor arrives during the wait, so the PSNs sent again are taken
    repeat (POST_AFTER) @(posedge env.clk);
    void'(env.post_recv(1, conn.peer.index, env.buffer(1, packets * MTU_BYTES + 32, 0),
                        env.data_key[1], packets * MTU_BYTES + 32));
    env.ring_rq(1, conn.peer.index);
    env.wait_quiet(400000);

    // The wait ends when the refused PSN goes again
    sends_of(conn.remote_number, sends);
    resent_at = -1;
    foreach (sends[index])
    if (sends[index].psn == conn.send_psn && index > 0 && resent_at < 0) resent_at = sends[index].cycle;
    if (resent_at < 0) begin
      env.fail($sformatf("%s: the refused PSN was never sent again", name));
      return;
    end

    // PSNs sent before that, and those a SACK named by then
    end_offset = 0;
    in_wait = 0;
    foreach (sends[index])
    if (sends[index].cycle < resent_at) begin
      if (psn_diff(sends[index].psn, conn.send_psn) + 1 > end_offset)
        end_offset = psn_diff(sends[index].psn, conn.send_psn) + 1;
      if (sends[index].cycle > nak_at + LINK_DELAY) in_wait++;
    end
    sacked = 0;
    foreach (env.sent[1][index]) begin
      vtr_hdr_t header;
      int payload_offset;
      int payload_length;
      if (env.sent[1][index].cycle >= resent_at) break;
      if (parse_frame(env.sent[1][index], header, payload_offset, payload_length) != PARSE_OK)
        continue;
      if (header.opcode != OPC_ACK || header.dconn != conn.local_number) continue;
      for (int bit_index = 1; bit_index < 64; bit_index++)
      if (header.sack_map[bit_index])
        sacked[psn_diff(header.sack_base + 24'(bit_index), conn.send_psn)%64] = 1'b1;
    end
    env.note($sformatf(
             "%s: RNR NAK on B's port at %0d, %0d PSNs sent before the wait ended at %0d, %0d of them after the NAK reached A",
             name,
             nak_at,
             end_offset,
             resent_at,
             in_wait
             ));

    begin
      string order;
      order = "";
      foreach (sends[index])
      order = {order, $sformatf(" +%0d@%0d", psn_diff(sends[index].psn, conn.send_psn), sends[index].cycle)};
      env.note($sformatf("%s: SENDs by PSN offset and cycle:%s", name, order));
    end

    // Each of [p, N) that no SACK named goes again right after the wait
    for (int offset = 0; offset < end_offset; offset++) begin
      bit again;
      if (sacked[offset]) continue;
      again = 0;
      foreach (sends[index])
      if (sends[index].psn == conn.send_psn + 24'(offset) && sends[index].cycle >= resent_at &&
          sends[index].cycle <= resent_at + RESEND_SLACK + longint'(packets * spacing))
        again = 1;
      if (!again)
        env.fail($sformatf("%s: PSN %h, sent before the wait ended, was not sent again within %0d cycles of it",
                           name, conn.send_psn + 24'(offset), RESEND_SLACK + packets * spacing));
    end
  endtask

  initial if (test_chosen("top_rnr_resend")) begin
    if (!$value$plusargs("rnr_packets=%d", packets)) packets = 4;
    env.keep_frames = 1;
    env.start();
    for (int end_index = 0; end_index < 2; end_index++)
    env.reg_write(end_index, REG_RNR_DELAY, 32'(RNR_TICKS));
    env.basic_setup(0, 64'h0040_0000);
    foreach (SPACINGS[number]) trial(number, SPACINGS[number]);
    env.end_checks();
    env.finish();
  end

endmodule
