// Memory model against a random AXI4 master with its own shadow memory.
module vtr_axi_mem_tb;
  import vtr_dv_pkg::*;

  localparam int ID_W = 8;
  localparam int SLOTS = 32;
  localparam int ERROR_SLOT = SLOTS - 1;
  localparam longint unsigned SLOT_BASE = 64'h0000_0012_3400_0000;
  localparam int LATENCY = 24;
  localparam int JITTER = 40;
  localparam int WATCHDOG_CYCLES = 400000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #5 clk = ~clk;

  logic [ID_W-1:0] awid;
  logic [63:0] awaddr;
  logic [7:0] awlen;
  logic awvalid;
  logic awready;
  logic [511:0] wdata;
  logic [63:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [ID_W-1:0] arid;
  logic [63:0] araddr;
  logic [7:0] arlen;
  logic arvalid;
  logic arready;
  logic [ID_W-1:0] rid;
  logic [511:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  vtr_axi_mem #(
      .ID_W(ID_W),
      .SALT(7),
      .MAX_READ_BEATS(16),
      .MAX_WRITE_BEATS(64)
  ) u_mem (
      .clk          (clk),
      .rst          (rst),
      .s_axi_awid   (awid),
      .s_axi_awaddr (awaddr),
      .s_axi_awlen  (awlen),
      .s_axi_awsize (3'b110),
      .s_axi_awburst(2'b01),
      .s_axi_awvalid(awvalid),
      .s_axi_awready(awready),
      .s_axi_wdata  (wdata),
      .s_axi_wstrb  (wstrb),
      .s_axi_wlast  (wlast),
      .s_axi_wvalid (wvalid),
      .s_axi_wready (wready),
      .s_axi_bid    (bid),
      .s_axi_bresp  (bresp),
      .s_axi_bvalid (bvalid),
      .s_axi_bready (bready),
      .s_axi_arid   (arid),
      .s_axi_araddr (araddr),
      .s_axi_arlen  (arlen),
      .s_axi_arsize (3'b110),
      .s_axi_arburst(2'b01),
      .s_axi_arvalid(arvalid),
      .s_axi_arready(arready),
      .s_axi_rid    (rid),
      .s_axi_rdata  (rdata),
      .s_axi_rresp  (rresp),
      .s_axi_rlast  (rlast),
      .s_axi_rvalid (rvalid),
      .s_axi_rready (rready)
  );

  // ==========================================================================
  // MASTER STATE
  // ==========================================================================

  vtr_rng rng;
  longint cycle;
  int errors;

  // Requests queued for the channels
  vtr_axi_txn aw_queue[$];
  vtr_axi_txn w_queue[$];
  vtr_axi_txn ar_queue[$];
  int w_beat;
  vtr_axi_txn accepted;

  // Outstanding, per ID in issue order
  vtr_axi_txn writes_out[256][$];
  vtr_axi_txn reads_out[256][$];
  int slot_busy[SLOTS];  // 1 written, 2 or more read
  bit slot_written[SLOTS];
  bit read_id_busy[32];
  int r_beat[256];

  bit [7:0] shadow[longint unsigned];

  // Knobs set by the phases
  bit generate_on;
  int new_percent;
  int writes_issued;
  int reads_issued;
  int writes_checked;
  int reads_checked;
  int error_writes;
  int error_reads;
  int slow_responses;

  function automatic void fail(string message);
    errors++;
    $display("FAIL cycle %0d: %s", cycle, message);
  endfunction

  function automatic longint unsigned slot_addr(int slot);
    return SLOT_BASE + 64'(slot) * 64'h1_0000;
  endfunction

  function automatic int free_slot(bit for_write);
    int start;

    // Reads of the error slot are kept rare so that writes can reach it
    if (!for_write && slot_busy[ERROR_SLOT] == 0 && rng.percent(15)) return ERROR_SLOT;
    start = int'(rng.below(SLOTS));
    for (int step = 0; step < SLOTS; step++) begin
      int slot;
      slot = (start + step) % SLOTS;
      if (for_write && slot_busy[slot] == 0) return slot;
      if (!for_write && slot_busy[slot] != 1 && slot_written[slot] && slot != ERROR_SLOT)
        return slot;
    end
    return -1;
  endfunction

  function automatic void new_write();
    vtr_axi_txn txn = new();
    int slot;
    int first;
    slot = free_slot(1);
    if (slot < 0) return;
    first = rng.range(0, 63);
    txn.id = rng.below(16);
    txn.len = rng.range(0, rng.percent(20) || 63 - first < 7 ? 63 - first : 7);
    txn.addr = slot_addr(slot) + 64'(first * 64);
    txn.serial = slot;
    for (int beat = 0; beat <= txn.len; beat++) begin
      bit [511:0] data;
      bit [ 63:0] strb;
      for (int word = 0; word < 16; word++) data[32*word+:32] = rng.next32();
      strb = rng.percent(50) ? '1 : rng.next64();
      txn.data.push_back(data);
      txn.strb.push_back(strb);
    end
    slot_busy[slot] = 1;
    aw_queue.push_back(txn);
    w_queue.push_back(txn);
    writes_out[txn.id].push_back(txn);
    writes_issued++;
  endfunction

  function automatic void new_read();
    vtr_axi_txn txn = new();
    int slot;
    int first;
    int id;
    slot = free_slot(0);
    if (slot < 0) return;
    id = -1;
    for (int index = 0; index < 32; index++) if (!read_id_busy[index]) id = index;
    if (id < 0) return;
    first = rng.range(0, 63);
    txn.id = id;
    txn.len = rng.range(0, (63 - first) < 15 ? 63 - first : 15);
    txn.addr = slot_addr(slot) + 64'(first * 64);
    txn.serial = slot;
    slot_busy[slot] += 2;
    read_id_busy[id] = 1;
    ar_queue.push_back(txn);
    reads_out[txn.id].push_back(txn);
    reads_issued++;
  endfunction

  function automatic bit [1:0] expected_resp(vtr_axi_txn txn, bit is_read);
    if (txn.serial == ERROR_SLOT) return is_read ? 2'b11 : 2'b10;
    return 2'b00;
  endfunction

  // ==========================================================================
  // RESPONSE CHECKS
  // ==========================================================================

  function automatic void take_b();
    vtr_axi_txn txn;
    if (writes_out[bid].size() == 0) begin
      fail($sformatf("B for ID %0d with no write outstanding", bid));
      return;
    end
    txn = writes_out[bid].pop_front();
    if (cycle - txn.cycle < 64'(LATENCY))
      fail($sformatf("B after %0d cycles, below the latency", cycle - txn.cycle));
    if (bresp != expected_resp(txn, 0)) fail($sformatf("BRESP %0d for %h", bresp, txn.addr));
    if (bresp == 2'b00) begin
      foreach (txn.data[beat])
      for (int lane = 0; lane < 64; lane++)
      if (txn.strb[beat][lane]) shadow[txn.addr+64'(beat*64+lane)] = txn.data[beat][8*lane+:8];
      slot_written[txn.serial] = 1;
    end else begin
      error_writes++;
    end
    slot_busy[txn.serial] = 0;
    writes_checked++;
  endfunction

  function automatic void take_r();
    vtr_axi_txn txn;
    longint unsigned beat_addr;
    if (reads_out[rid].size() == 0) begin
      fail($sformatf("R for ID %0d with no read outstanding", rid));
      return;
    end
    txn = reads_out[rid][0];
    if (r_beat[rid] == 0 && cycle - txn.cycle < 64'(LATENCY)) fail("R before the latency");
    if (rresp != expected_resp(txn, 1)) fail($sformatf("RRESP %0d for %h", rresp, txn.addr));
    if (rlast != (r_beat[rid] == txn.len))
      fail($sformatf("RLAST %0d on beat %0d of %0d", rlast, r_beat[rid], txn.len + 1));
    beat_addr = txn.addr + 64'(r_beat[rid] * 64);
    if (rresp == 2'b00)
      for (int lane = 0; lane < 64; lane++) begin
        bit [7:0] expected;
        expected = shadow.exists(beat_addr + 64'(lane)) ? shadow[beat_addr+64'(lane)] : 8'h00;
        if (rdata[8*lane+:8] != expected) begin
          fail($sformatf(
               "read data at %h is %h, expected %h",
               beat_addr + 64'(lane),
               rdata[8*lane+:8],
               expected
               ));
          break;
        end
      end
    r_beat[rid]++;
    if (rlast) begin
      void'(reads_out[rid].pop_front());
      r_beat[rid] = 0;
      read_id_busy[rid[4:0]] = 0;
      slot_busy[txn.serial] -= 2;
      if (rresp != 2'b00) error_reads++;
      reads_checked++;
    end
  endfunction

  function automatic void abandon_all();
    aw_queue.delete();
    w_queue.delete();
    ar_queue.delete();
    w_beat = 0;
    for (int index = 0; index < 256; index++) begin
      writes_out[index].delete();
      reads_out[index].delete();
      r_beat[index] = 0;
    end
    for (int slot = 0; slot < SLOTS; slot++) slot_busy[slot] = 0;
    for (int index = 0; index < 32; index++) read_id_busy[index] = 0;
  endfunction

  function automatic bit master_idle();
    for (int index = 0; index < 256; index++)
    if (writes_out[index].size() != 0 || reads_out[index].size() != 0) return 0;
    return aw_queue.size() == 0 && ar_queue.size() == 0;
  endfunction

  // ==========================================================================
  // MASTER CLOCKED PROCESS
  // ==========================================================================

  always @(posedge clk) begin
    cycle++;
    if (rst) begin
      abandon_all();
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
      arvalid <= 1'b0;
      bready  <= 1'b0;
      rready  <= 1'b0;
    end else begin
      if (awvalid && awready) begin
        accepted = aw_queue.pop_front();
        accepted.cycle = cycle;
      end
      if (wvalid && wready) begin
        w_beat++;
        if (wlast) begin
          void'(w_queue.pop_front());
          w_beat = 0;
        end
      end
      if (arvalid && arready) begin
        accepted = ar_queue.pop_front();
        accepted.cycle = cycle;
      end
      if (bvalid && bready) take_b();
      if (rvalid && rready) take_r();

      if (generate_on && rng.percent(unsigned'(new_percent))) begin
        if (rng.percent(50)) new_write();
        else new_read();
      end

      // W may run ahead of its AW
      if (!awvalid || awready) begin
        if (aw_queue.size() > 0 && rng.percent(60)) begin
          awvalid <= 1'b1;
          awid <= ID_W'(aw_queue[0].id);
          awaddr <= aw_queue[0].addr;
          awlen <= 8'(aw_queue[0].len);
        end else begin
          awvalid <= 1'b0;
        end
      end
      if (!wvalid || wready) begin
        if (w_queue.size() > 0 && rng.percent(70)) begin
          wvalid <= 1'b1;
          wdata  <= w_queue[0].data[w_beat];
          wstrb  <= w_queue[0].strb[w_beat];
          wlast  <= w_beat == w_queue[0].data.size() - 1;
        end else begin
          wvalid <= 1'b0;
        end
      end
      if (!arvalid || arready) begin
        if (ar_queue.size() > 0 && rng.percent(60)) begin
          arvalid <= 1'b1;
          arid <= ID_W'(ar_queue[0].id);
          araddr <= ar_queue[0].addr;
          arlen <= 8'(ar_queue[0].len);
        end else begin
          arvalid <= 1'b0;
        end
      end
      bready <= rng.percent(70);
      rready <= rng.percent(70);
    end
  end

  // ==========================================================================
  // PHASES
  // ==========================================================================

  task automatic run_until(int count);
    int deadline;
    deadline = writes_checked + reads_checked + count;
    generate_on = 1;
    while (writes_checked + reads_checked < deadline) @(posedge clk);
    generate_on = 0;
  endtask

  task automatic drain();
    int wait_cycles = 0;
    while (!master_idle() || !u_mem.idle()) begin
      @(posedge clk);
      if (++wait_cycles > 20000) begin
        fail("traffic did not drain");
        break;
      end
    end
  endtask

  task automatic check_contents();
    int compared = 0;
    foreach (shadow[addr]) begin
      if (u_mem.read_byte(addr) != shadow[addr]) begin
        fail($sformatf("memory at %h is %h, shadow %h", addr, u_mem.read_byte(addr), shadow[addr]));
        break;
      end
      compared++;
    end
    $display("compared %0d bytes of memory against the shadow", compared);
  endtask

  // Faulty bursts, each counted by the model with its checks made non-fatal
  task automatic send_faults();
    int faults_before;
    vtr_axi_txn txn;
    faults_before = u_mem.protocol_errors;
    u_mem.strict = 0;

    // 4 KiB crossing
    txn = new();
    txn.id = 1;
    txn.addr = slot_addr(5) + 64'hFC0;
    txn.len = 1;
    repeat (2) begin
      txn.data.push_back('0);
      txn.strb.push_back('0);
    end
    aw_queue.push_back(txn);
    w_queue.push_back(txn);

    // WLAST before AWLEN+1 beats
    txn = new();
    txn.id = 2;
    txn.addr = slot_addr(6);
    txn.len = 3;
    repeat (2) begin
      txn.data.push_back('0);
      txn.strb.push_back('0);
    end
    aw_queue.push_back(txn);
    w_queue.push_back(txn);

    // WLAST after AWLEN+1 beats
    txn = new();
    txn.id = 3;
    txn.addr = slot_addr(7);
    txn.len = 0;
    repeat (2) begin
      txn.data.push_back('0);
      txn.strb.push_back('0);
    end
    aw_queue.push_back(txn);
    w_queue.push_back(txn);

    while (aw_queue.size() != 0 || w_queue.size() != 0) @(posedge clk);
    repeat (5) @(posedge clk);
    // The overrun of the third burst is seen early only when its AW leads
    if (u_mem.protocol_errors - faults_before < 3)
      fail($sformatf(
           "the model counted %0d protocol faults, expected at least 3",
           u_mem.protocol_errors - faults_before
           ));
    u_mem.strict = 1;

    // Their responses are not checked, so the master forgets them
    rst <= 1'b1;
    repeat (2) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
  endtask

  task automatic finish(string reason);
    if (reason != "") fail(reason);
    $display("writes %0d reads %0d reorders %0d error responses %0d protocol errors %0d",
             writes_checked, reads_checked, u_mem.reorders, u_mem.error_responses,
             u_mem.protocol_errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  endtask

  initial begin
    rng = new(plusarg_seed(), 64'h31);
    new_percent = 30;
    u_mem.set_latency(LATENCY, JITTER);
    u_mem.set_backpressure(70, 70, 70, 70, 70);
    u_mem.add_error(slot_addr(ERROR_SLOT), slot_addr(ERROR_SLOT) + 64'h1000, 2'b10, 0, 1);
    u_mem.add_error(slot_addr(ERROR_SLOT), slot_addr(ERROR_SLOT) + 64'h1000, 2'b11, 1, 0);

    // Preloaded bytes are visible on the bus
    for (int index = 0; index < 256; index++) begin
      u_mem.write_byte(slot_addr(3) + 64'(index), 8'(index * 7 + 1));
      shadow[slot_addr(3)+64'(index)] = 8'(index * 7 + 1);
    end
    slot_written[3] = 1;
    slot_written[ERROR_SLOT] = 1;
    u_mem.write32(slot_addr(4), 32'hCAFEF00D);
    if (u_mem.read32(slot_addr(4)) != 32'hCAFEF00D || u_mem.read_byte(slot_addr(4)) != 8'h0D)
      fail("32-bit preload does not read back little-endian");
    u_mem.write32(slot_addr(4), 32'h0);
    for (int index = 0; index < 4; index++) shadow[slot_addr(4)+64'(index)] = 8'h00;

    repeat (5) @(posedge clk);
    rst <= 1'b0;

    // Random traffic with backpressure, interleaved and reordered responses
    run_until(1500);
    drain();
    check_contents();
    if (u_mem.reorders == 0) fail("no response was reordered across IDs");
    if (error_writes == 0 || error_reads == 0)
      fail($sformatf("error responses: %0d writes, %0d reads", error_writes, error_reads));

    // Bursts kept whole, no backpressure
    u_mem.interleave = 0;
    u_mem.set_backpressure(100, 100, 100, 100, 100);
    run_until(500);
    drain();

    // Reset with transfers in flight, then traffic again
    u_mem.interleave = 1;
    u_mem.set_backpressure(50, 50, 50, 60, 60);
    generate_on = 1;
    repeat (600) @(posedge clk);
    generate_on = 0;
    if (u_mem.pending_writes == 0 && u_mem.pending_reads == 0)
      fail("nothing was in flight at the reset");
    rst <= 1'b1;
    repeat (3) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
    if (!u_mem.idle()) fail("memory kept transfers over the reset");
    run_until(500);
    drain();
    check_contents();
    send_faults();
    run_until(200);
    drain();
    check_contents();
    finish("");
  end

  initial begin
    #(10 * WATCHDOG_CYCLES);
    finish("watchdog expired");
  end

endmodule
