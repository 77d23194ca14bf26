// Correct traffic that the bound checkers of the units must accept.
module vtr_top_checker_cases_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  localparam int FIRST_CONN = 40;
  localparam int PAIRS = 4;

  // A WRITE frame to instance A, cut to its first bytes and ended there
  function automatic vtr_frame cut_frame(bit ipv6, int length);
    vtr_hdr_t header;
    vtr_frame whole;
    vtr_frame frame;
    byte unsigned payload[$];
    for (int offset = 0; offset < 64; offset++) payload.push_back(env.rng.byte_value());
    header = '0;
    header.ipv6 = ipv6;
    header.dst_mac = env.end_mac(0);
    header.src_mac = env.end_mac(1);
    header.src_ip = ipv6 ? env.end_ip6(1) : {96'h0, env.end_ip4(1)};
    header.dst_ip = ipv6 ? env.end_ip6(0) : {96'h0, env.end_ip4(0)};
    header.sport = 16'hC000 + 16'(FIRST_CONN);
    header.dport = 16'h12B8;
    header.opcode = OPC_WRITE;
    header.flags = 8'b0001_1000;
    header.dconn = 24'h003000;
    header.msg_len = 32'd64;
    whole = build_frame(header, payload);
    frame = new();
    for (int offset = 0; offset < length; offset++) frame.data.push_back(whole.data[offset]);
    return frame;
  endfunction

  // One-beat frames shorter than the headers, each dropped and counted once
  task automatic short_frames();
    longint unsigned frames_before;
    longint unsigned frames_after;
    longint unsigned counts_before[DROP_CAUSES];
    longint unsigned value;
    longint unsigned dropped;
    int sent;
    env.u_link.ab.cut = 1;
    env.start();
    env.counter(0, STAT_RX_FRAMES, frames_before);
    for (int cause = 0; cause < DROP_CAUSES; cause++) env.drop_counter(0, cause, counts_before[cause]);
    sent = 0;
    for (int length = 14; length <= 41; length++) begin
      env.u_link.ba.inject(cut_frame(0, length));
      sent++;
      repeat (20) @(posedge env.clk);
    end
    for (int length = 14; length <= 61; length++) begin
      env.u_link.ba.inject(cut_frame(1, length));
      sent++;
      repeat (20) @(posedge env.clk);
    end
    repeat (2000) @(posedge env.clk);

    env.counter(0, STAT_RX_FRAMES, frames_after);
    dropped = 0;
    for (int cause = 0; cause < DROP_CAUSES; cause++) begin
      env.drop_counter(0, cause, value);
      dropped += value - counts_before[cause];
      if (value != counts_before[cause]) env.note($sformatf("%0d short frames dropped with cause %0d", value - counts_before[cause], cause));
    end
    $display("MEASURE top_checker_short_frame: %0d one-beat frames of 14 to 61 bytes, %0d taken, %0d dropped (make test)",
             sent, frames_after - frames_before, dropped);
    if (frames_after - frames_before != longint'(sent) || dropped != longint'(sent))
      env.fail($sformatf("%0d short frames sent, RX_FRAMES counted %0d and the drop counters %0d", sent,
                         frames_after - frames_before, dropped));
    env.check_rx_balance(0);
  endtask

  // Rates and RTO respecified over and over from the first packets of new
  // connections until their WRITEs complete. The last change of each
  // connection puts back the RTO that the end checks expect.
  task automatic modify_in_flight();
    conn_cfg_t cfg;
    cmd_args_t args;
    cmd_results_t results;
    int changes;
    env.start();
    env.basic_setup(1, 64'h0100_0000);
    for (int pair = 0; pair < PAIRS; pair++) begin
      cfg = env.default_conn(FIRST_CONN + pair, FIRST_CONN + pair);
      env.conn_pair(cfg);
      void'(env.transfer(0, FIRST_CONN + pair, DESC_WRITE, 256 * 1024, 1));
      void'(env.transfer(1, FIRST_CONN + pair, DESC_WRITE, 64 * 1024, 1));
    end
    for (int pair = 0; pair < PAIRS; pair++) begin
      env.ring_sq(0, FIRST_CONN + pair);
      env.ring_sq(1, FIRST_CONN + pair);
    end
    changes = 0;
    while (!(env.u_link.ab.idle() && env.u_link.ba.idle() && env.model.quiet()) && changes < 4000) begin
      int pair;
      int end_index;
      pair = changes % PAIRS;
      end_index = (changes / PAIRS) % 2;
      args = '{default: 0};
      args[0] = 32'(FIRST_CONN + pair);
      args[21] = 32'h5;
      args[17] = changes % 3 == 2 ? 32'd200 : 32'(150 + changes % 100);
      args[18] = changes % 2 == 0 ? 32'h2580_0000 : 32'h12C0_0000;
      args[19] = args[18];
      args[20] = 32'd65536;
      env.command_expect(end_index, CMD_CONN_MODIFY, args, 22, ERR_OK, results);
      changes++;
    end
    for (int end_index = 0; end_index < 2; end_index++)
    for (int pair = 0; pair < PAIRS; pair++) begin
      args = '{default: 0};
      args[0] = 32'(FIRST_CONN + pair);
      args[21] = 32'h5;
      args[17] = 32'd200;
      args[18] = 32'h2580_0000;
      args[19] = 32'h2580_0000;
      args[20] = 32'd65536;
      env.command_expect(end_index, CMD_CONN_MODIFY, args, 22, ERR_OK, results);
    end
    $display("MEASURE top_checker_modify: %0d rate and RTO changes while the WRITEs ran (make test)", changes);
    env.wait_quiet(2000000);

    // A new RTO applies from the next arming, so one more WRITE each way
    // arms every timer with the RTO put back
    for (int pair = 0; pair < PAIRS; pair++) begin
      void'(env.transfer(0, FIRST_CONN + pair, DESC_WRITE, 1024, 1));
      void'(env.transfer(1, FIRST_CONN + pair, DESC_WRITE, 1024, 1));
      env.ring_sq(0, FIRST_CONN + pair);
      env.ring_sq(1, FIRST_CONN + pair);
    end
    env.wait_quiet(2000000);
    env.end_checks();
  endtask

  initial if (test_chosen("top_checker_cases")) begin
    string checker_case;
    if (!$value$plusargs("checker_case=%s", checker_case)) checker_case = "short_frame";
    if (checker_case == "short_frame") short_frames();
    else if (checker_case == "modify") modify_in_flight();
    else env.fail($sformatf("no checker case %s", checker_case));
    env.finish();
  end

endmodule
