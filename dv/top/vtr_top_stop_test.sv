// Frames of a connection queued in the builder when it is moved to error or destroyed never leave.
module vtr_top_stop_test;
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  localparam int VICTIM = 20;
  localparam int OTHER = 21;
  localparam int MESSAGES = 6;
  localparam int LENGTH = 16 * 1024;
  localparam int PACKET = 1024;  // payload bytes of a packet at the victim's MTU
  localparam int STALL = 6000;  // cycles the stream is held with packets queued
  localparam int IN_FLIGHT = 2;  // frames whose first beats may already sit in the output queue
  localparam int VICTIM_PAIR[2] = '{VICTIM, OTHER};

  // Frames of one destination connection number seen after a cycle
  function automatic int frames_after(int end_index, bit [23:0] number, longint after);
    int count;
    count = 0;
    foreach (env.sent[end_index][index]) begin
      vtr_frame frame;
      vtr_hdr_t header;
      int payload_offset;
      int payload_length;
      frame = env.sent[end_index][index];
      if (frame.cycle <= after) continue;
      if (parse_frame(frame, header, payload_offset, payload_length) != PARSE_OK) continue;
      if (header.opcode != OPC_ACK && header.dconn == number) count++;
    end
    return count;
  endfunction

  // Physical address of a virtual address of the data region
  function automatic longint unsigned data_pa(int end_index, longint unsigned va);
    vtr_region region;
    region = env.model.ends[end_index].region_of(env.data_key[end_index]);
    return region.translate(va);
  endfunction

  initial if (test_chosen("top_stop")) begin
    string cause_name;
    conn_cfg_t cfg;
    vtr_conn victim;
    vtr_conn other;
    vtr_msg msg;
    vtr_msg inbound;
    longint unsigned pa;
    longint release_cycle;
    int queued;
    int leaked;
    int other_sent;
    bit [1:0] state;
    bit [7:0] cause;
    int waited;

    if (!$value$plusargs("stop_cause=%s", cause_name)) cause_name = "error";
    env.model_frames = 0;
    env.model_cqes = 0;
    env.keep_frames = 1;
    env.start();
    env.basic_setup(0, 64'h0080_0000);
    foreach (VICTIM_PAIR[index]) begin
      cfg = env.default_conn(VICTIM_PAIR[index], VICTIM_PAIR[index]);
      cfg.mtu_code = 0;
      env.conn_pair(cfg);
    end
    victim = env.conn_at(0, VICTIM);
    other = env.conn_at(0, OTHER);

    // Long WRITEs from A on both connections. For a payload read error the
    // ninth packet of the first victim message reads a source that answers
    // SLVERR, and for a receive fault a WRITE from B lands in memory of A that
    // answers writes with SLVERR.
    for (int step = 0; step < MESSAGES; step++) begin
      vtr_msg posted;
      // For an access NAK the first victim message names a key that B does
      // not hold, so B refuses its first packet.
      if (cause_name == "nak" && step == 0)
        posted = env.post(0, VICTIM, DESC_WRITE, env.buffer(0, LENGTH, 1), env.data_key[0],
                          env.buffer(1, LENGTH, 0), env.data_key[1] ^ 32'h0000_0100, LENGTH, 1);
      else posted = env.transfer(0, VICTIM, DESC_WRITE, LENGTH, 1);
      if (step == 0) msg = posted;
      void'(env.transfer(0, OTHER, DESC_WRITE, LENGTH, 1));
    end
    // The payload reads run up to a staging buffer ahead of the stream, so a
    // read error is found whenever its packet is staged. The stream is held
    // before the rings, and the error is found with the victim's first eight
    // packets queued ahead of it.
    if (cause_name == "payload") begin
      pa = data_pa(0, msg.lva + 64'(8 * PACKET));
      env.u_a.u_mem.add_error(pa, pa + 64'd64, 2'b10, 1, 0);
      env.u_link.ab.tx_ready_percent = 0;
    end
    env.ring_both(0, VICTIM);
    env.ring_both(0, OTHER);

    // Hold A's stream once packets of the victim are queued behind it. For
    // an access NAK it is held right after the refused packet, so the NAK
    // comes back while the rest are queued.
    waited = 0;
    while (cause_name != "payload" &&
           frames_after(0, victim.remote_number, 0) < (cause_name == "nak" ? 1 : 8) &&
           waited < 200000) begin
      @(posedge env.clk);
      waited++;
    end
    env.u_link.ab.tx_ready_percent = 0;
    repeat (STALL) @(posedge env.clk);
    queued = env.u_a.u_dut.u_tx_builder.u_stage.slots_used_reg;
    env.note($sformatf("%0d packets staged with the stream held", queued));

    case (cause_name)
      "error": env.conn_to_error(0, VICTIM);
      "destroy": env.conn_destroy(0, VICTIM);
      "payload", "nak": ;
      "receive": begin
        inbound = env.transfer(1, VICTIM, DESC_WRITE, 4096, 1);
        pa = data_pa(0, inbound.rva);
        env.u_a.u_mem.add_error(pa, pa + 64'd4096, 2'b10, 0, 1);
        env.ring_both(1, VICTIM);
      end
      default: env.fail({"unknown stop cause ", cause_name});
    endcase

    // The victim must have left READY before the stream moves again
    if (cause_name != "destroy") begin
      waited = 0;
      do begin
        env.query_state(0, VICTIM, state, cause);
        repeat (100) @(posedge env.clk);
        waited += 100;
      end while (state == 2'd1 && waited < 100000);
      if (state != 2'd2) env.fail($sformatf("victim in state %0d after the %s", state, cause_name));
      env.note($sformatf("victim in error with cause %0d", cause));
    end
    queued = env.u_a.u_dut.u_tx_builder.u_stage.slots_used_reg;
    if (queued < IN_FLIGHT + 2)
      env.fail($sformatf("only %0d packets staged at the stop, too few to tell", queued));

    release_cycle = env.cycle;
    env.u_link.ab.tx_ready_percent = 100;
    repeat (40000) @(posedge env.clk);
    leaked = frames_after(0, victim.remote_number, release_cycle);
    other_sent = frames_after(0, other.remote_number, release_cycle);
    env.note($sformatf("after the stream moved again: %0d victim frames, %0d of the other connection",
                       leaked, other_sent));
    if (leaked > IN_FLIGHT)
      env.fail($sformatf("%0d frames of the victim left after its %s", leaked, cause_name));
    if (other_sent == 0) env.fail("the other connection sent nothing after the stop");

    // The model is fed no frames here, so it forgets the connections
    // instead of waiting for their completions.
    for (int end_index = 0; end_index < 2; end_index++)
    foreach (VICTIM_PAIR[index]) env.model.remove_conn(end_index, VICTIM_PAIR[index]);
    env.finish();
  end

endmodule
