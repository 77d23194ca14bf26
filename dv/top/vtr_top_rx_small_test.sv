// Receive rate of 64-byte payload packets offered one every six cycles.
module vtr_top_rx_small_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  localparam int PACKETS = 2000;
  localparam int SPACING = 6;
  localparam longint unsigned REGION_VA = 64'h0000_3000_0000_0000;

  initial if (test_chosen("top_rx_small")) begin
    conn_cfg_t cfg;
    vtr_conn conn;
    vtr_conn peer;
    vtr_region region;
    bit [31:0] key;
    vtr_frame frames[$];
    longint unsigned value;
    longint cycles;
    real spacing;

    // Instance A alone; the frames stand for a peer that sends nothing else
    env.model_frames = 0;
    env.model_cqes = 0;
    env.u_link.ab.cut = 1;
    env.start();
    env.cq_create(0, 0, 8, 0, 1, 0);
    env.region(0, 1, 4'hF, 0, 16'h1, REGION_VA, 64'h0004_0000, key);
    cfg = env.default_conn(1, 1);
    cfg.mtu_code = 0;
    conn = env.conn_object(0, 1, cfg);
    conn.local_number = 24'h000001;
    conn.remote_number = 24'h000777;
    env.conn_create(conn, cfg, ERR_OK);
    peer = env.conn_object(1, 1, cfg);
    env.model.add_conn(conn, peer);

    // WRITEs of 64 bytes to consecutive addresses at consecutive PSNs
    for (int index = 0; index < PACKETS; index++) begin
      vtr_hdr_t header;
      byte unsigned payload[$];
      payload.delete();
      header = '0;
      header.dst_mac = env.end_mac(0);
      header.src_mac = env.end_mac(1);
      header.src_ip = {96'h0, env.end_ip4(1)};
      header.dst_ip = {96'h0, env.end_ip4(0)};
      header.ecn = ECN_ECT0;
      header.sport = conn.sport;
      header.dport = 16'h12B8;
      header.opcode = OPC_WRITE;
      header.flags = 8'b0001_1000 | (index % 32 == 31 ? 8'h80 : 8'h00);
      header.dconn = conn.local_number;
      header.psn = conn.recv_psn + 24'(index);
      header.msg_id = 32'(index);
      header.msg_len = 32'd64;
      header.key = key;
      header.vaddr = REGION_VA + 64'(64 * index);
      for (int offset = 0; offset < 64; offset++) payload.push_back(env.rng.byte_value());
      frames.push_back(build_frame(header, payload));
    end

    // Offered one every six cycles
    foreach (frames[index]) begin
      env.u_link.ba.inject(frames[index]);
      repeat (SPACING) @(posedge env.clk);
    end
    while (!env.u_link.ba.idle()) @(posedge env.clk);
    repeat (5000) @(posedge env.clk);

    cycles  = env.u_link.ba.last_out - env.u_link.ba.first_out + 1;
    spacing = real'(cycles) / real'(PACKETS);
    $display(
        "MEASURE top_rx_small: %0d packets of 64-byte payload taken in %0d cycles, one every %0.2f cycles (target 6, make test)",
        PACKETS, cycles, spacing);
    if (cycles > longint'(SPACING * PACKETS + 64))
      env.fail($sformatf("receive path took one packet every %0.2f cycles", spacing));
    env.report_drops(0);
    env.counter(0, STAT_RX_ADMITTED, value);
    if (value != PACKETS) env.fail($sformatf("%0d of %0d packets admitted", value, PACKETS));

    // Every payload in host memory
    region = env.model.ends[0].regions[1];
    foreach (frames[index])
    for (int offset = 0; offset < 64; offset++)
    if (env.host_read8(
            0, region.translate(REGION_VA + 64'(64 * index + offset))
        ) != frames[index].get8(
            90 + offset
        )) begin
      env.fail($sformatf("packet %0d byte %0d not in host memory", index, offset));
      break;
    end
    env.check_rx_balance(0);
    env.finish();
  end

endmodule
