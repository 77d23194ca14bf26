// The ACK of a duplicate starts the ACK_COALESCE count again.
module vtr_top_coalesce_duplicate_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  localparam int INDEX = 120;
  localparam int COALESCE = 2;
  localparam longint LINK_DELAY = 100;
  localparam longint DUPLICATE_AFTER = 1500;  // cycles from the arrival of E to its duplicate
  localparam longint SECOND_EXTRA = 3000;  // E+1 held back on the link
  localparam longint LAST_EXTRA = 8000;  // E+2, the packet with ACK_REQ, held back longer

  // Frame of A with one PSN, or null
  function automatic vtr_frame frame_of(bit [23:0] number, bit [23:0] psn);
    foreach (env.sent[0][index]) begin
      vtr_hdr_t header;
      int payload_offset;
      int payload_length;
      if (parse_frame(env.sent[0][index], header, payload_offset, payload_length) != PARSE_OK)
        continue;
      if (header.opcode == OPC_WRITE && header.dconn == number && header.psn == psn)
        return env.sent[0][index];
    end
    return null;
  endfunction

  // ACK frames of B toward one connection number that end within a span
  function automatic int acks_between(bit [23:0] number, longint first, longint last);
    int count;
    count = 0;
    foreach (env.sent[1][index]) begin
      vtr_hdr_t header;
      int payload_offset;
      int payload_length;
      if (env.sent[1][index].cycle < first || env.sent[1][index].cycle > last) continue;
      if (parse_frame(env.sent[1][index], header, payload_offset, payload_length) != PARSE_OK)
        continue;
      if (header.opcode == OPC_ACK && header.dconn == number) count++;
    end
    return count;
  endfunction

  initial if (test_chosen("top_coalesce_duplicate")) begin
    conn_cfg_t cfg;
    vtr_conn conn;
    vtr_frame first;
    vtr_frame second;
    vtr_frame last;
    longint first_in;
    longint duplicate_in;
    longint second_in;
    longint last_in;
    int count;
    int waited;

    env.keep_frames = 1;
    env.start();
    env.reg_write(1, REG_ACK_COALESCE, 32'(COALESCE));
    env.basic_setup(0, 64'h0010_0000);
    cfg = env.default_conn(INDEX, INDEX);
    cfg.mtu_code = 0;
    env.conn_pair(cfg);
    conn = env.conn_at(0, INDEX);

    // A three-packet WRITE: only E+2 carries ACK_REQ. E goes straight
    // through, E+1 and E+2 are held back on the link.
    env.u_link.ab.delay_packet(OPC_WRITE, conn.remote_number, conn.send_psn + 24'd1, int'(SECOND_EXTRA), 1);
    env.u_link.ab.delay_packet(OPC_WRITE, conn.remote_number, conn.send_psn + 24'd2, int'(LAST_EXTRA), 1);
    void'(env.transfer(0, INDEX, DESC_WRITE, 3000, 1));
    env.ring_both(0, INDEX);

    // The duplicate of E once E is applied, answered by an ACK
    waited = 0;
    first = null;
    while (first == null && waited < 100000) begin
      @(posedge env.clk);
      waited++;
      first = frame_of(conn.remote_number, conn.send_psn);
    end
    if (first == null) begin
      env.fail("E was never sent");
      env.finish();
    end
    first_in = first.cycle + LINK_DELAY;
    while (env.cycle < first_in + DUPLICATE_AFTER) @(posedge env.clk);
    env.u_link.ab.inject(first);
    duplicate_in = env.cycle;
    env.wait_quiet(300000);

    second = frame_of(conn.remote_number, conn.send_psn + 24'd1);
    last = frame_of(conn.remote_number, conn.send_psn + 24'd2);
    if (second == null || last == null) begin
      env.fail("E+1 or E+2 was never sent");
      env.finish();
    end
    second_in = second.cycle + LINK_DELAY + SECOND_EXTRA;
    last_in = last.cycle + LINK_DELAY + LAST_EXTRA;
    env.note($sformatf("E in at %0d, its duplicate at %0d, E+1 at %0d, E+2 at %0d", first_in,
                       duplicate_in, second_in, last_in));
    if (!(first_in < duplicate_in && duplicate_in + 1000 < second_in && second_in + 1000 < last_in))
      env.fail("the packets did not arrive in the planned order");

    // E alone is one packet applied, so no ACK before the duplicate
    count = acks_between(conn.local_number, 0, duplicate_in - 1);
    if (count != 0) env.fail($sformatf("%0d ACKs before the duplicate", count));
    count = acks_between(conn.local_number, duplicate_in, second_in - 1);
    if (count != 1) env.fail($sformatf("%0d ACKs for the duplicate, expected 1", count));

    // E+1 is the first packet applied since that ACK
    count = acks_between(conn.local_number, second_in, last_in - 1);
    if (count != 0)
      env.fail($sformatf("%0d ACKs after E+1 with ACK_COALESCE %0d, one packet applied since the last ACK",
                         count, COALESCE));
    env.end_checks();
    env.finish();
  end

endmodule
