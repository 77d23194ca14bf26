// The first and only packet of a new connection is lost: the tail-loss probe resends it.
module vtr_top_probe_first_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  localparam int FIRST_CONN = 30;
  localparam int RTO_TICKS = 40;
  localparam int TICK = 333;
  localparam int LENGTHS[4] = '{0, 1, 700, 1024};

  // The probe fires in the tick of its deadline (arming tick plus 11) or
  // the one after, up to 13 ticks after the arming, and the resent frame
  // needs one more payload read. A tick of slack each way covers the time
  // from the arming to the first frame's last beat.
  localparam longint EARLIEST = 9 * TICK;
  localparam longint LATEST = 14 * TICK;

  initial if (test_chosen("top_probe_first")) begin
    conn_cfg_t cfg;
    vtr_conn conn;
    longint unsigned timeouts;
    longint unsigned retransmits;
    longint sent_at[$];

    env.keep_frames = 1;
    env.start();
    env.basic_setup(0, 64'h0010_0000);

    foreach (LENGTHS[trial]) begin
      cfg = env.default_conn(FIRST_CONN + trial, FIRST_CONN + trial);
      cfg.mtu_code = 0;
      cfg.rto = RTO_TICKS;
      env.conn_pair(cfg);
      conn = env.conn_at(0, FIRST_CONN + trial);
      env.u_link.ab.drop_packet(OPC_WRITE, conn.remote_number, conn.send_psn, 1);
      void'(env.transfer(0, conn.index, DESC_WRITE, LENGTHS[trial], 1));
      env.ring_both(0, conn.index);
      env.wait_quiet(200000);

      sent_at.delete();
      foreach (env.sent[0][index]) begin
        vtr_hdr_t header;
        int payload_offset;
        int payload_length;
        if (parse_frame(env.sent[0][index], header, payload_offset, payload_length) != PARSE_OK)
          continue;
        if (header.opcode == OPC_WRITE && header.dconn == conn.remote_number && header.psn == conn.send_psn)
          sent_at.push_back(env.sent[0][index].cycle);
      end
      if (sent_at.size() != 2) begin
        env.fail($sformatf("connection %0d: its one PSN was sent %0d times", conn.index,
                           sent_at.size()));
        continue;
      end
      env.note($sformatf("connection %0d: %0d-byte WRITE lost, sent again %0d cycles (%0.2f ticks) later",
                         conn.index, LENGTHS[trial], sent_at[1] - sent_at[0],
                         real'(sent_at[1] - sent_at[0]) / real'(TICK)));
      if (sent_at[1] - sent_at[0] < EARLIEST || sent_at[1] - sent_at[0] > LATEST)
        env.fail($sformatf(
                 "connection %0d: lost packet sent again after %0d cycles, the probe is due after %0d to %0d",
                 conn.index,
                 sent_at[1] - sent_at[0],
                 EARLIEST,
                 LATEST
                 ));
    end

    env.counter(0, STAT_TIMEOUTS, timeouts);
    env.counter(0, STAT_TX_RETRANSMITS, retransmits);
    if (timeouts != 0) env.fail($sformatf("TIMEOUTS is %0d, the probes alone should recover", timeouts));
    if (retransmits != longint'($size(LENGTHS)))
      env.fail($sformatf("TX_RETRANSMITS is %0d for %0d lost packets", retransmits, $size(LENGTHS)));
    env.end_checks();
    env.finish();
  end

endmodule
