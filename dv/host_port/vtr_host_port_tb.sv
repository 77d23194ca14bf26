// Unit testbench of the host port with random read and write clients.
`include "vtr_defs.vh"

module vtr_host_port_tb;
  import vtr_dv_pkg::*;

`ifdef HOST_PORT_TB_TAGS
  localparam int READ_TAGS = `HOST_PORT_TB_TAGS;
`else
  localparam int READ_TAGS = 128;
`endif
  localparam int ID_W = 8;
  localparam int READERS = 3;
  localparam int WRITERS = 3;
  localparam longint READ_BASE = 64'h0010_0000;
  localparam int READ_SPAN = 65536;
  localparam longint READ_ERROR_LOW = READ_BASE + 64'hF000;
  localparam longint WRITE_BASE = 64'h0020_0000;
  localparam int WRITE_SPAN = 65536;
  localparam int WRITE_HALF = 32768;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst;
  always #1.5 clk = ~clk;

  // DUT PORTS
  logic                 init_done;
  logic [READ_TAGS-1:0] tag_busy;
  logic [  READERS-1:0] ar_valid;
  logic [  READERS-1:0] ar_ready;
  logic [         63:0] ar_addr   [READERS];
  logic [          8:0] ar_bytes  [READERS];
  logic [          7:0] ar_cookie [READERS];
  logic [  READERS-1:0] r_valid;
  logic [  READERS-1:0] r_ready;
  logic [          7:0] r_cookie  [READERS];
  logic [        511:0] r_data    [READERS];
  logic [  READERS-1:0] r_last;
  logic [  READERS-1:0] r_error;
  logic [  WRITERS-1:0] aw_valid;
  logic [  WRITERS-1:0] aw_ready;
  logic [         63:0] aw_addr   [WRITERS];
  logic [          7:0] aw_len    [WRITERS];
  logic [  WRITERS-1:0] w_valid;
  logic [  WRITERS-1:0] w_ready;
  logic [        511:0] w_data    [WRITERS];
  logic [         63:0] w_strb    [WRITERS];
  logic [  WRITERS-1:0] w_last;
  logic [  WRITERS-1:0] b_valid;
  logic [  WRITERS-1:0] b_ready;
  logic [  WRITERS-1:0] b_error;

  logic [ID_W-1:0] awid, bid, arid, rid;
  logic [63:0] awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic awlock, arlock;
  logic [3:0] awcache, arcache, awqos, arqos;
  logic [2:0] awprot, arprot;
  logic awvalid, awready, wvalid, wready, wlast, bvalid, bready;
  logic arvalid, arready, rvalid, rready, rlast;
  logic [511:0] wdata, rdata;
  logic [63:0] wstrb;

  vtr_host_port #(
      .READ_TAGS(READ_TAGS)
  ) dut (
      .clk             (clk),
      .rst             (rst),
      .init_done       (init_done),
      .tag_busy        (tag_busy),
      .s_desc_ar_valid (ar_valid[0]),
      .s_desc_ar_ready (ar_ready[0]),
      .s_desc_ar_addr  (ar_addr[0]),
      .s_desc_ar_bytes (ar_bytes[0]),
      .s_desc_ar_cookie(ar_cookie[0]),
      .m_desc_r_valid  (r_valid[0]),
      .m_desc_r_ready  (r_ready[0]),
      .m_desc_r_cookie (r_cookie[0]),
      .m_desc_r_data   (r_data[0]),
      .m_desc_r_last   (r_last[0]),
      .m_desc_r_error  (r_error[0]),
      .s_pay_ar_valid  (ar_valid[1]),
      .s_pay_ar_ready  (ar_ready[1]),
      .s_pay_ar_addr   (ar_addr[1]),
      .s_pay_ar_bytes  (ar_bytes[1]),
      .s_pay_ar_cookie (ar_cookie[1]),
      .m_pay_r_valid   (r_valid[1]),
      .m_pay_r_ready   (r_ready[1]),
      .m_pay_r_cookie  (r_cookie[1]),
      .m_pay_r_data    (r_data[1]),
      .m_pay_r_last    (r_last[1]),
      .m_pay_r_error   (r_error[1]),
      .s_walk_ar_valid (ar_valid[2]),
      .s_walk_ar_ready (ar_ready[2]),
      .s_walk_ar_addr  (ar_addr[2]),
      .s_walk_ar_bytes (ar_bytes[2]),
      .s_walk_ar_cookie(ar_cookie[2]),
      .m_walk_r_valid  (r_valid[2]),
      .m_walk_r_ready  (r_ready[2]),
      .m_walk_r_cookie (r_cookie[2]),
      .m_walk_r_data   (r_data[2]),
      .m_walk_r_last   (r_last[2]),
      .m_walk_r_error  (r_error[2]),
      .s_place_aw_valid(aw_valid[0]),
      .s_place_aw_ready(aw_ready[0]),
      .s_place_aw_addr (aw_addr[0]),
      .s_place_aw_len  (aw_len[0]),
      .s_place_w_valid (w_valid[0]),
      .s_place_w_ready (w_ready[0]),
      .s_place_w_data  (w_data[0]),
      .s_place_w_strb  (w_strb[0]),
      .s_place_w_last  (w_last[0]),
      .m_place_b_valid (b_valid[0]),
      .m_place_b_ready (b_ready[0]),
      .m_place_b_error (b_error[0]),
      .s_cqe_aw_valid  (aw_valid[1]),
      .s_cqe_aw_ready  (aw_ready[1]),
      .s_cqe_aw_addr   (aw_addr[1]),
      .s_cqe_aw_len    (aw_len[1]),
      .s_cqe_w_valid   (w_valid[1]),
      .s_cqe_w_ready   (w_ready[1]),
      .s_cqe_w_data    (w_data[1]),
      .s_cqe_w_strb    (w_strb[1]),
      .s_cqe_w_last    (w_last[1]),
      .m_cqe_b_valid   (b_valid[1]),
      .m_cqe_b_ready   (b_ready[1]),
      .m_cqe_b_error   (b_error[1]),
      .s_msix_aw_valid (aw_valid[2]),
      .s_msix_aw_ready (aw_ready[2]),
      .s_msix_aw_addr  (aw_addr[2]),
      .s_msix_aw_len   (aw_len[2]),
      .s_msix_w_valid  (w_valid[2]),
      .s_msix_w_ready  (w_ready[2]),
      .s_msix_w_data   (w_data[2]),
      .s_msix_w_strb   (w_strb[2]),
      .s_msix_w_last   (w_last[2]),
      .m_msix_b_valid  (b_valid[2]),
      .m_msix_b_ready  (b_ready[2]),
      .m_msix_b_error  (b_error[2]),
      .m_axi_awid      (awid),
      .m_axi_awaddr    (awaddr),
      .m_axi_awlen     (awlen),
      .m_axi_awsize    (awsize),
      .m_axi_awburst   (awburst),
      .m_axi_awlock    (awlock),
      .m_axi_awcache   (awcache),
      .m_axi_awprot    (awprot),
      .m_axi_awqos     (awqos),
      .m_axi_awvalid   (awvalid),
      .m_axi_awready   (awready),
      .m_axi_wdata     (wdata),
      .m_axi_wstrb     (wstrb),
      .m_axi_wlast     (wlast),
      .m_axi_wvalid    (wvalid),
      .m_axi_wready    (wready),
      .m_axi_bid       (bid),
      .m_axi_bresp     (bresp),
      .m_axi_bvalid    (bvalid),
      .m_axi_bready    (bready),
      .m_axi_arid      (arid),
      .m_axi_araddr    (araddr),
      .m_axi_arlen     (arlen),
      .m_axi_arsize    (arsize),
      .m_axi_arburst   (arburst),
      .m_axi_arlock    (arlock),
      .m_axi_arcache   (arcache),
      .m_axi_arprot    (arprot),
      .m_axi_arqos     (arqos),
      .m_axi_arvalid   (arvalid),
      .m_axi_arready   (arready),
      .m_axi_rid       (rid),
      .m_axi_rdata     (rdata),
      .m_axi_rresp     (rresp),
      .m_axi_rlast     (rlast),
      .m_axi_rvalid    (rvalid),
      .m_axi_rready    (rready)
  );

  vtr_axi_mem #(
      .ID_W(ID_W),
      .SALT(7)
  ) mem (
      .clk          (clk),
      .rst          (rst),
      .s_axi_awid   (awid),
      .s_axi_awaddr (awaddr),
      .s_axi_awlen  (awlen),
      .s_axi_awsize (awsize),
      .s_axi_awburst(awburst),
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
      .s_axi_arsize (arsize),
      .s_axi_arburst(arburst),
      .s_axi_arvalid(arvalid),
      .s_axi_arready(arready),
      .s_axi_rid    (rid),
      .s_axi_rdata  (rdata),
      .s_axi_rresp  (rresp),
      .s_axi_rlast  (rlast),
      .s_axi_rvalid (rvalid),
      .s_axi_rready (rready)
  );

  // SETTINGS
  string  scenario;
  int     errors = 0;
  longint cycle = 0;
  vtr_rng rng;
  int     target;  // requests per client
  int     read_target                    [READERS];
  int     ready_percent;
  int     read_max_bytes                 [READERS];
  int     read_outstanding_max           [READERS];
  int     write_max_beats                [WRITERS];
  bit     traffic_on;
  int     epoch;
  bit     trace;

  // READ SCOREBOARD
  typedef struct {
    longint addr;
    int beats;
    int beat;
    bit error;
  } read_t;
  read_t  reads_open  [READERS] [int];
  int     read_issued [READERS];
  int     read_done   [READERS];
  int     read_cookie [READERS];
  int     reserve_hits[READERS];
  longint r_beats;
  longint w_beats;

  // WRITE SCOREBOARD
  typedef struct {
    longint addr;
    int len;
    bit [511:0] data[$];
    bit [63:0] strb[$];
    bit error;
  } write_t;
  write_t       aw_queue    [WRITERS] [$];
  write_t       w_queue     [WRITERS] [$];
  write_t       b_queue     [WRITERS] [$];
  int           write_issued[WRITERS];
  int           write_done  [WRITERS];
  int           w_beat      [WRITERS];
  bit     [7:0] expect_bytes[longint];

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("FAIL cycle %0d: %s", cycle, message);
  endfunction

  function automatic bit [511:0] pattern(longint beat_addr);
    bit [511:0] value;
    for (int lane = 0; lane < 8; lane++)
    value[64*lane+:64] = (beat_addr * 64'h9E3779B97F4A7C15) ^ (64'(lane) << 56) ^ 64'h5A5A;
    return value;
  endfunction

  function automatic bit read_is_error(longint addr, int beats);
    return (addr + 64'(beats * 64) > READ_ERROR_LOW) && (addr < READ_BASE + 64'(READ_SPAN));
  endfunction

  function automatic bit write_is_error(int client, longint addr);
    return client == 0 && addr >= WRITE_BASE && addr < WRITE_BASE + 64'h10000 &&
        addr[14:12] == 3'd7;
  endfunction

  // READ CLIENTS
  function automatic void new_read(int client);
    longint addr;
    int bytes;
    int beats;
    int max_bytes;
    read_t entry;
    max_bytes = read_max_bytes[client];
    bytes = 1 + int'(rng.below(unsigned'(max_bytes)));
    if (scenario == "stream") begin
      bytes = 256;
      addr  = READ_BASE + 64'(rng.below(unsigned'(READ_SPAN / 256 - 16))) * 256;
    end else begin
      do begin
        addr = READ_BASE + 64'(rng.below(unsigned'(READ_SPAN - 256)));
      end while ((addr & 64'hFFF) + 64'(bytes) > 64'h1000 || (addr & 63) + 64'(bytes) > 256);
    end
    beats = int'((((addr & 63) + 64'(bytes) - 1) >> 6) + 1);
    entry.addr = addr & ~64'd63;
    entry.beats = beats;
    entry.beat = 0;
    entry.error = read_is_error(entry.addr, beats);
    while (reads_open[client].exists(
        read_cookie[client]
    ))
    read_cookie[client] = (read_cookie[client] + 1) % 256;
    reads_open[client][read_cookie[client]] = entry;
    ar_valid[client]  <= 1'b1;
    ar_addr[client]   <= 64'(addr);
    ar_bytes[client]  <= 9'(bytes);
    ar_cookie[client] <= 8'(read_cookie[client]);
    read_cookie[client] = (read_cookie[client] + 1) % 256;
    read_issued[client]++;
  endfunction

  function automatic void check_r(int client);
    read_t entry;
    int cookie;
    cookie = int'(r_cookie[client]);
    if (!reads_open[client].exists(cookie)) begin
      fail($sformatf("client %0d: R beat for unknown cookie %0d", client, cookie));
      return;
    end
    entry = reads_open[client][cookie];
    if (r_error[client] != entry.error)
      fail($sformatf(
           "client %0d cookie %0d: error %0d, expected %0d",
           client,
           cookie,
           r_error[client],
           entry.error
           ));
    if (!entry.error && r_data[client] !== pattern((entry.addr >> 6) + 64'(entry.beat)))
      fail($sformatf("client %0d cookie %0d beat %0d: wrong data", client, cookie, entry.beat));
    if (r_last[client] != (entry.beat == entry.beats - 1))
      fail($sformatf(
           "client %0d cookie %0d: last %0d on beat %0d of %0d",
           client,
           cookie,
           r_last[client],
           entry.beat,
           entry.beats
           ));
    entry.beat++;
    if (r_last[client] || entry.beat >= entry.beats) begin
      reads_open[client].delete(cookie);
      read_done[client]++;
    end else begin
      reads_open[client][cookie] = entry;
    end
  endfunction

  // WRITE CLIENTS
  function automatic void new_write(int client);
    write_t entry;
    longint addr;
    int beats;
    longint base;
    base  = WRITE_BASE + 64'(client) * 64'(WRITE_SPAN) + 64'(epoch % 2) * 64'(WRITE_HALF);
    beats = 1 + int'(rng.below(unsigned'(write_max_beats[client])));
    if (scenario == "stream") begin
      beats = 64;
      addr  = base + 64'(rng.below(unsigned'(WRITE_HALF / 4096))) * 4096;
    end else begin
      do begin
        addr = base + 64'(rng.below(unsigned'(WRITE_HALF / 64))) * 64;
      end while ((addr & 64'hFFF) + 64'(beats * 64) > 64'h1000);
    end
    entry.addr = addr;
    entry.len  = beats - 1;
    for (int beat = 0; beat < beats; beat++) begin
      bit [511:0] data;
      bit [ 63:0] strb;
      for (int word = 0; word < 16; word++) data[32*word+:32] = rng.next32();
      strb = rng.percent(50) ? '1 : {rng.next32(), rng.next32()};
      entry.data.push_back(data);
      entry.strb.push_back(strb);
    end
    entry.error = write_is_error(client, addr);
    aw_queue[client].push_back(entry);
    w_queue[client].push_back(entry);
    b_queue[client].push_back(entry);
    write_issued[client]++;
  endfunction

  function automatic void check_b(int client);
    write_t entry;
    if (b_queue[client].size() == aw_queue[client].size()) begin
      fail($sformatf("client %0d: B response with no write accepted", client));
      return;
    end
    entry = b_queue[client].pop_front();
    write_done[client]++;
    if (b_error[client] != entry.error)
      fail($sformatf(
           "client %0d: B error %0d for write at %h, expected %0d",
           client,
           b_error[client],
           entry.addr,
           entry.error
           ));
    if (!entry.error) begin
      foreach (entry.data[beat]) begin
        for (int lane = 0; lane < 64; lane++) begin
          if (entry.strb[beat][lane])
            expect_bytes[entry.addr+64'(beat*64+lane)] = entry.data[beat][8*lane+:8];
        end
      end
    end
  endfunction

  function automatic void present_aw(int client);
    if (aw_queue[client].size() > 0) begin
      aw_valid[client] <= 1'b1;
      aw_addr[client]  <= 64'(aw_queue[client][0].addr);
      aw_len[client]   <= 8'(aw_queue[client][0].len);
    end else begin
      aw_valid[client] <= 1'b0;
    end
  endfunction

  function automatic void present_w(int client);
    if (w_queue[client].size() > 0) begin
      w_valid[client] <= 1'b1;
      w_data[client]  <= w_queue[client][0].data[w_beat[client]];
      w_strb[client]  <= w_queue[client][0].strb[w_beat[client]];
      w_last[client]  <= (w_beat[client] == w_queue[client][0].len);
    end else begin
      w_valid[client] <= 1'b0;
    end
  endfunction

  // CLIENT DRIVERS
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst) begin
      ar_valid <= '0;
      aw_valid <= '0;
      w_valid  <= '0;
      r_ready  <= '0;
      b_ready  <= '0;
    end else begin
      for (int client = 0; client < READERS; client++) begin
        if (r_valid[client] && r_ready[client]) begin
          if (trace)
            $display(
                "%0d R c%0d cookie %0d tag %0d last %0d",
                cycle,
                client,
                r_cookie[client],
                dut.r_tag,
                r_last[client]
            );
          check_r(client);
          r_beats++;
        end
        r_ready[client] <= rng.percent(unsigned'(ready_percent));

        if (ar_valid[client] && ar_ready[client]) begin
          if (trace)
            $display(
                "%0d AR c%0d cookie %0d tag %0d", cycle, client, ar_cookie[client], dut.ar_tag
            );
          if (client != 1 && !dut.shared_tag_valid) reserve_hits[client]++;
          ar_valid[client] <= 1'b0;
        end
        if ((!ar_valid[client] || ar_ready[client]) && traffic_on &&
            read_issued[client] < read_target[client] &&
            read_issued[client] - read_done[client] < read_outstanding_max[client] &&
            rng.percent(
                scenario == "random" || scenario == "reset" ? 40 : 100
            ))
          new_read(client);
      end

      for (int client = 0; client < WRITERS; client++) begin
        if (b_valid[client] && b_ready[client]) check_b(client);
        b_ready[client] <= rng.percent(unsigned'(ready_percent));

        if (aw_valid[client] && aw_ready[client]) void'(aw_queue[client].pop_front());
        if (w_valid[client] && w_ready[client]) begin
          w_beats++;
          if (w_last[client]) begin
            void'(w_queue[client].pop_front());
            w_beat[client] = 0;
          end else begin
            w_beat[client]++;
          end
        end
        if (traffic_on && write_issued[client] < target && aw_queue[client].size() < 3 &&
            rng.percent(
                scenario == "stream" ? 100 : 30
            ))
          new_write(client);
        present_aw(client);
        present_w(client);
      end
    end
  end

  // Responses for unknown cookies are flagged in check_r. Descriptor and walk
  // beats wait in their own buffers, so several clients may see R at once,
  // but a B response goes to one client at a time.
  always @(posedge clk) begin
    if (!rst && $countones(b_valid) > 1) fail("B valid on more than one client");
  end

  // SEQUENCES
  task automatic clear_clients();
    for (int client = 0; client < READERS; client++) begin
      reads_open[client].delete();
      read_issued[client] = 0;
      read_done[client]   = 0;
    end
    for (int client = 0; client < WRITERS; client++) begin
      aw_queue[client].delete();
      w_queue[client].delete();
      b_queue[client].delete();
      write_issued[client] = 0;
      write_done[client]   = 0;
      w_beat[client]       = 0;
    end
    expect_bytes.delete();
  endtask

  task automatic reset_pulse(int cycles);
    rst <= 1'b1;
    repeat (cycles) @(posedge clk);
    clear_clients();
    epoch++;
    rst <= 1'b0;
  endtask

  function automatic bit all_done();
    for (int client = 0; client < READERS; client++)
    if (read_done[client] < read_target[client]) return 0;
    for (int client = 0; client < WRITERS; client++) if (write_done[client] < target) return 0;
    return 1;
  endfunction

  task automatic drain(int limit);
    int waited = 0;
    while (!all_done() && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!all_done()) begin
      for (int client = 0; client < READERS; client++)
      $display("reader %0d: issued %0d done %0d", client, read_issued[client], read_done[client]);
      for (int client = 0; client < WRITERS; client++)
      $display("writer %0d: issued %0d done %0d", client, write_issued[client], write_done[client]);
      $display(
          "axi aw %0d/%0d w %0d/%0d b %0d/%0d ar %0d/%0d r %0d/%0d, w order %0d, mem aw %0d w %0d pending %0d",
          awvalid, awready, wvalid, wready, bvalid, bready, arvalid, arready, rvalid, rready,
          dut.w_order.count, mem.aw_waiting.size(), mem.w_done.size(), mem.pending_writes);
      $display("client aw %0d/%0d w %0d/%0d queues %0d %0d %0d", aw_valid[0], aw_ready[0],
               w_valid[0], w_ready[0], aw_queue[0].size(), w_queue[0].size(), b_queue[0].size());
      fail("traffic did not drain");
    end
  endtask

  task automatic check_memory();
    int checked = 0;
    foreach (expect_bytes[addr]) begin
      if (mem.read_byte(64'(addr)) !== expect_bytes[addr]) begin
        fail($sformatf(
             "memory byte %h is %h, expected %h", addr, mem.read_byte(64'(addr)), expect_bytes[addr]
             ));
        break;
      end
      checked++;
    end
    $display("memory bytes checked: %0d", checked);
  endtask

  task automatic count_free_tags();
    int free_tags;
    wait (init_done);
    repeat (2) @(posedge clk);
    free_tags = int'(dut.desc_tags.count) + int'(dut.walk_tags.count) + int'(dut.shared_tags.count);
    if (free_tags != READ_TAGS)
      fail($sformatf("%0d tags free after the sweep, expected %0d", free_tags, READ_TAGS));
  endtask

  initial begin
    longint seed;
    int stream_start;
    longint r_start, w_start;
    seed  = plusarg_seed();
    trace = $test$plusargs("trace");
    rng   = new(seed, 64'h4057);
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 80;
    target = 300;
    epoch = 0;
    traffic_on = 1'b0;
    r_beats = 0;
    w_beats = 0;
    foreach (read_max_bytes[client]) begin
      read_max_bytes[client] = 256;
      read_outstanding_max[client] = 200;
      reserve_hits[client] = 0;
    end
    read_max_bytes[2]  = 64;
    write_max_beats[0] = 8;
    write_max_beats[1] = 1;
    write_max_beats[2] = 1;
    foreach (ar_addr[client]) begin
      ar_addr[client]   = '0;
      ar_bytes[client]  = '0;
      ar_cookie[client] = '0;
    end
    foreach (aw_addr[client]) begin
      aw_addr[client] = '0;
      aw_len[client]  = '0;
      w_data[client]  = '0;
      w_strb[client]  = '0;
    end
    w_last = '0;
    clear_clients();

    // Read region pattern and error ranges
    for (longint beat = READ_BASE >> 6; beat < (READ_BASE + READ_SPAN) >> 6; beat++) begin
      bit [511:0] value;
      value = pattern(beat);
      for (int lane = 0; lane < 64; lane++) mem.write_byte(beat * 64 + 64'(lane), value[8*lane+:8]);
    end
    mem.add_error(READ_ERROR_LOW, READ_BASE + READ_SPAN, RESP_SLVERR, 1, 0);
    mem.add_error(WRITE_BASE + 64'hF000, WRITE_BASE + 64'h10000, RESP_DECERR, 0, 1);
    mem.add_error(WRITE_BASE + 64'h7000, WRITE_BASE + 64'h8000, RESP_DECERR, 0, 1);

    case (scenario)
      "stream": begin
        mem.set_latency(40, 0);
        mem.set_backpressure(100, 100, 100, 100, 100);
        ready_percent = 100;
        target = 120;
        read_outstanding_max[0] = 0;
        read_outstanding_max[2] = 0;
        read_outstanding_max[1] = READ_TAGS;
        write_max_beats[1] = 0;
      end
      "reserve": begin
        mem.set_latency(300, 0);
        mem.set_backpressure(100, 100, 100, 100, 100);
        target = 200;
        read_outstanding_max[0] = 2;
        read_outstanding_max[2] = 2;
      end
      default: begin
        mem.set_latency(20, 60);
        mem.set_backpressure(70, 70, 70, 70, 70);
      end
    endcase

    foreach (read_target[client]) read_target[client] = target;
    if (scenario == "stream") read_target[1] = 4 * target;
    if (scenario == "reserve") read_target[1] = 3 * target;

    rst = 1'b1;
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    count_free_tags();
    traffic_on = 1'b1;

    case (scenario)
      "stream": begin
        // Writers only from the placement client, readers only payload
        for (int client = 1; client < WRITERS; client++) write_issued[client] = target;
        for (int client = 1; client < WRITERS; client++) write_done[client] = target;
        read_target[0] = 0;
        read_target[2] = 0;
        repeat (300) @(posedge clk);
        r_start = r_beats;
        w_start = w_beats;
        repeat (600) @(posedge clk);
        $display("R beats per cycle %0.3f, W beats per cycle %0.3f",
                 real'(r_beats - r_start) / 600.0, real'(w_beats - w_start) / 600.0);
        if (r_beats - r_start < 570) fail("R path below 0.95 beats per cycle");
        if (w_beats - w_start < 570) fail("W path below 0.95 beats per cycle");
        drain(20000);
        check_memory();
      end
      "reset": begin
        repeat (1500) @(posedge clk);
        traffic_on = 1'b0;
        reset_pulse(3);
        count_free_tags();
        traffic_on = 1'b1;
        repeat (700) @(posedge clk);
        // Requests are already waiting in the first cycle after reset
        reset_pulse(1);
        repeat (400) @(posedge clk);
        drain(100000);
        repeat (50) @(posedge clk);
        check_memory();
      end
      "reserve": begin
        drain(200000);
        $display("reserve hits: desc %0d walk %0d", reserve_hits[0], reserve_hits[2]);
        if (reserve_hits[0] == 0 || reserve_hits[2] == 0)
          fail("descriptor or walk reads never went out while the shared pool was empty");
        repeat (50) @(posedge clk);
        check_memory();
      end
      default: begin
        drain(100000);
        repeat (50) @(posedge clk);
        check_memory();
      end
    endcase

    if (tag_busy != '0) fail("tags still busy after the traffic drained");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  // WATCHDOG
  initial begin
    longint limit;
    if (!$value$plusargs("watchdog=%d", limit)) limit = 64'd400000;
    wait (cycle >= limit);
    $display("FAIL watchdog expired at cycle %0d", cycle);
    $display("TEST FAILED");
    $finish;
  end

endmodule
