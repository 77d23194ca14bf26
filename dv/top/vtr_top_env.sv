// Two instances back to back through the link model, with the reference model.
module vtr_top_env #(
    parameter int CONN_COUNT = 4096,
    parameter int GAP_RANGES = 8,
    parameter int READ_TAGS  = 128,
    parameter int READ_SLOTS = 1024
);
  import vtr_dv_pkg::*;
  import vtr_model_pkg::*;

  localparam int INIT_CYCLES = 16384;  // the sweep ends within this, by the specification
  localparam longint unsigned RING_BASE = 64'h0000_0001_0000_0000;
  localparam longint unsigned PAGE_BASE = 64'h0000_0040_0000_0000;
  localparam bit [31:0] RATE_100G = 32'h2580_0000;

  // ==========================================================================
  // CLOCK, RESETS AND INSTANCES
  // ==========================================================================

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

  vtr_top_node #(
      .CONN_COUNT(CONN_COUNT),
      .GAP_RANGES(GAP_RANGES),
      .READ_TAGS (READ_TAGS),
      .READ_SLOTS(READ_SLOTS),
      .SALT      (1)
  ) u_a (
      .clk             (clk),
      .rst             (rst_a),
      .m_axis_tx_tdata (a_tx_tdata),
      .m_axis_tx_tkeep (a_tx_tkeep),
      .m_axis_tx_tlast (a_tx_tlast),
      .m_axis_tx_tvalid(a_tx_tvalid),
      .m_axis_tx_tready(a_tx_tready),
      .s_axis_rx_tdata (a_rx_tdata),
      .s_axis_rx_tkeep (a_rx_tkeep),
      .s_axis_rx_tlast (a_rx_tlast),
      .s_axis_rx_tuser (a_rx_tuser),
      .s_axis_rx_tvalid(a_rx_tvalid),
      .s_axis_rx_tready(a_rx_tready)
  );

  vtr_top_node #(
      .CONN_COUNT(CONN_COUNT),
      .GAP_RANGES(GAP_RANGES),
      .READ_TAGS (READ_TAGS),
      .READ_SLOTS(READ_SLOTS),
      .SALT      (2)
  ) u_b (
      .clk             (clk),
      .rst             (rst_b),
      .m_axis_tx_tdata (b_tx_tdata),
      .m_axis_tx_tkeep (b_tx_tkeep),
      .m_axis_tx_tlast (b_tx_tlast),
      .m_axis_tx_tvalid(b_tx_tvalid),
      .m_axis_tx_tready(b_tx_tready),
      .s_axis_rx_tdata (b_rx_tdata),
      .s_axis_rx_tkeep (b_rx_tkeep),
      .s_axis_rx_tlast (b_rx_tlast),
      .s_axis_rx_tuser (b_rx_tuser),
      .s_axis_rx_tvalid(b_rx_tvalid),
      .s_axis_rx_tready(b_rx_tready)
  );

  vtr_link #(
      .SALT(3)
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
  // BENCH STATE
  // ==========================================================================

  vtr_model model;
  vtr_rng rng;
  longint cycle;
  int errors;
  longint max_cycles;
  longint unsigned next_alloc[2];
  longint unsigned next_page[2];
  int incarnation[2][int];
  bit check_acks = 1;  // check the bytes every ACK covers
  bit auto_consume = 1;  // move CQ consumer indices forward as CQEs arrive
  bit model_frames = 1;  // feed transmitted frames to the model
  bit model_cqes = 1;  // feed CQE and interrupt writes to the model
  bit keep_frames = 0;  // keep a copy of every transmitted frame in sent
  bit start_enabled[2] = '{1'b1, 1'b1};  // program_globals sets CONTROL.ENABLE
  vtr_frame sent[2][$];
  longint first_data[2];  // cycle of the first and last data frame sent by each end
  longint last_data[2];
  int data_frames[2];
  int ack_frames[2];
  longint payload_bytes[2];
  string capture_prefix;

  initial begin
    model = new();
    rng = new(plusarg_seed(), 64'h70B);
    next_alloc[0] = RING_BASE;
    next_alloc[1] = RING_BASE;
    next_page[0] = PAGE_BASE;
    next_page[1] = PAGE_BASE;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 3000000;
    u_link.ab.capture = 1;
    u_link.ba.capture = 1;
    if ($value$plusargs("capture=%s", capture_prefix)) begin
      u_link.ab.capture_file = $fopen({capture_prefix, "_a.txt"}, "w");
      u_link.ba.capture_file = $fopen({capture_prefix, "_b.txt"}, "w");
    end
    model.verbose = $test$plusargs("model_verbose");
    u_a.u_mem.log_writes = 1;
    u_b.u_mem.log_writes = 1;
  end

  always @(posedge clk) cycle++;

  function automatic void fail(string message);
    errors++;
    $display("FAIL cycle %0d: %s", cycle, message);
  endfunction

  function automatic void note(string message);
    $display("cycle %0d: %s", cycle, message);
  endfunction

  // ==========================================================================
  // REGISTER ACCESS BY INSTANCE
  // ==========================================================================

  // Every task below is kept as a call in Verilator (no_inline_task). Copied
  // into each call of each test, they made the bench too large to compile.

  task automatic reg_write(int end_index, bit [15:0] addr, bit [31:0] data);
    /*verilator no_inline_task*/
    if (end_index == 0) u_a.u_lite.write_reg(addr, data);
    else u_b.u_lite.write_reg(addr, data);
  endtask

  task automatic reg_write_expect(int end_index, bit [15:0] addr, bit [31:0] data, bit [1:0] resp);
    /*verilator no_inline_task*/
    if (end_index == 0) u_a.u_lite.write_expect(addr, data, resp);
    else u_b.u_lite.write_expect(addr, data, resp);
  endtask

  task automatic reg_write_strobe(int end_index, bit [15:0] addr, bit [31:0] data, bit [3:0] strobe,
                                  output bit [1:0] resp);
    /*verilator no_inline_task*/
    if (end_index == 0) u_a.u_lite.write(addr, data, strobe, resp);
    else u_b.u_lite.write(addr, data, strobe, resp);
  endtask

  task automatic reg_read(int end_index, bit [15:0] addr, output bit [31:0] data);
    /*verilator no_inline_task*/
    if (end_index == 0) u_a.u_lite.read_reg(addr, data);
    else u_b.u_lite.read_reg(addr, data);
  endtask

  task automatic reg_expect(int end_index, bit [15:0] addr, bit [31:0] expected, bit [31:0] mask);
    /*verilator no_inline_task*/
    if (end_index == 0) u_a.u_lite.read_expect(addr, expected, mask);
    else u_b.u_lite.read_expect(addr, expected, mask);
  endtask

  task automatic counter(int end_index, bit [15:0] addr, output longint unsigned value);
    /*verilator no_inline_task*/
    if (end_index == 0) u_a.u_lite.read_counter(addr, value);
    else u_b.u_lite.read_counter(addr, value);
  endtask

  task automatic drop_counter(int end_index, int cause, output longint unsigned value);
    /*verilator no_inline_task*/
    counter(end_index, REG_DROP_BASE + 16'(8 * cause), value);
  endtask

  task automatic command(int end_index, bit [7:0] opcode, cmd_args_t args, int count,
                         output bit [7:0] status, output cmd_results_t results);
    /*verilator no_inline_task*/
    if (end_index == 0) u_a.u_lite.command(opcode, args, count, status, results);
    else u_b.u_lite.command(opcode, args, count, status, results);
  endtask

  task automatic command_expect(int end_index, bit [7:0] opcode, cmd_args_t args, int count,
                                bit [7:0] expected, output cmd_results_t results);
    /*verilator no_inline_task*/
    bit [7:0] status;
    command(end_index, opcode, args, count, status, results);
    if (status != expected)
      fail($sformatf(
           "end %0d: command %h returned %0d, expected %0d", end_index, opcode, status, expected));
  endtask

  // ==========================================================================
  // HOST MEMORY BY INSTANCE
  // ==========================================================================

  function automatic void host_write8(int end_index, longint unsigned pa, bit [7:0] value);
    if (end_index == 0) u_a.u_mem.write_byte(pa, value);
    else u_b.u_mem.write_byte(pa, value);
    model.ends[end_index].image_set(pa, value);
  endfunction

  function automatic bit [7:0] host_read8(int end_index, longint unsigned pa);
    return end_index == 0 ? u_a.u_mem.read_byte(pa) : u_b.u_mem.read_byte(pa);
  endfunction

  function automatic longint host_landed(int end_index, longint unsigned pa);
    return end_index == 0 ? u_a.u_mem.landed(pa) : u_b.u_mem.landed(pa);
  endfunction

  function automatic void host_write(int end_index, longint unsigned pa, bit [511:0] value,
                                     int count);
    for (int index = 0; index < count; index++)
    host_write8(end_index, pa + 64'(index), value[8*index+:8]);
  endfunction

  function automatic void host_zero(int end_index, longint unsigned pa, int count);
    for (int index = 0; index < count; index++) host_write8(end_index, pa + 64'(index), 8'h00);
  endfunction

  function automatic longint unsigned alloc(int end_index, longint unsigned bytes,
                                            longint unsigned align);
    longint unsigned base;
    base = (next_alloc[end_index] + align - 1) & ~(align - 1);
    next_alloc[end_index] = base + bytes;
    return base;
  endfunction

  // Random or patterned bytes at a virtual range of a region
  function automatic void fill(int end_index, bit [31:0] key, longint unsigned va, int count,
                               bit random, bit [7:0] pattern);
    vtr_region region;
    region = model.ends[end_index].region_of(key);
    if (region == null) begin
      fail($sformatf("end %0d: fill through unknown key %h", end_index, key));
      return;
    end
    for (int offset = 0; offset < count; offset++)
    host_write8(end_index, region.translate(va + 64'(offset)), random ? rng.byte_value() : pattern);
  endfunction

  // ==========================================================================
  // CHECKS
  // ==========================================================================

  // Bytes the model says must be in host memory, landed before a cycle
  function automatic void check_spans(vtr_span spans[$]);
    foreach (spans[index]) begin
      vtr_span span;
      span = spans[index];
      foreach (span.bytes[offset]) begin
        longint unsigned pa;
        longint landed;
        pa = span.pa + 64'(offset);
        if (host_read8(span.end_index, pa) != span.bytes[offset]) begin
          fail($sformatf(
               "end %0d: %s: byte at %h is %h, expected %h",
               span.end_index,
               span.what,
               pa,
               host_read8(
                   span.end_index, pa
               ),
               span.bytes[offset]
               ));
          break;
        end
        landed = host_landed(span.end_index, pa);
        if (span.deadline >= 0 && landed > span.deadline) begin
          fail($sformatf(
               "end %0d: %s: byte at %h landed in cycle %0d, after cycle %0d",
               span.end_index,
               span.what,
               pa,
               landed,
               span.deadline
               ));
          break;
        end
      end
    end
  endfunction

  // The whole expected image of both instances against their memories
  task automatic check_memory();
    /*verilator no_inline_task*/
    int compared = 0;
    for (int end_index = 0; end_index < 2; end_index++) begin
      vtr_end here;
      int faults = 0;
      here = model.ends[end_index];
      foreach (here.image_mask[beat]) begin
        for (int lane = 0; lane < 64; lane++) begin
          longint unsigned pa;
          pa = (beat << 6) + 64'(lane);
          if (!here.image_has(pa)) continue;
          compared++;
          if (host_read8(end_index, pa) != here.image_get(pa)) begin
            if (faults++ < 8)
              fail($sformatf(
                   "end %0d: host byte at %h is %h, the model expects %h",
                   end_index,
                   pa,
                   host_read8(
                       end_index, pa
                   ),
                   here.image_get(
                       pa
                   )
                   ));
          end
        end
      end
      if (faults > 8)
        fail($sformatf("end %0d: %0d host bytes differ from the model", end_index, faults));
    end
    note($sformatf("compared %0d host bytes with the model", compared));
  endtask

  // Every frame taken is admitted, an ACK, or dropped under one cause
  task automatic check_rx_balance(int end_index);
    /*verilator no_inline_task*/
    longint unsigned frames;
    longint unsigned admitted;
    longint unsigned acks;
    longint unsigned drops;
    longint unsigned value;
    counter(end_index, STAT_RX_FRAMES, frames);
    counter(end_index, STAT_RX_ADMITTED, admitted);
    counter(end_index, STAT_RX_ACKS, acks);
    drops = 0;
    for (int cause = 0; cause < DROP_CAUSES; cause++) begin
      drop_counter(end_index, cause, value);
      drops += value;
    end
    if (frames != admitted + acks + drops)
      fail($sformatf(
           "end %0d: RX_FRAMES %0d is not admitted %0d + ACKs %0d + drops %0d",
           end_index,
           frames,
           admitted,
           acks,
           drops
           ));
  endtask

  int tx_base[2];  // frames the link took before the last reset of each instance

  // Prints every drop counter that is not zero, for triage
  task automatic report_drops(int end_index);
    /*verilator no_inline_task*/
    longint unsigned value;
    for (int cause = 0; cause < DROP_CAUSES; cause++) begin
      drop_counter(end_index, cause, value);
      if (value != 0)
        note($sformatf("end %0d: %0d frames dropped with cause %0d", end_index, value, cause));
    end
  endtask

  task automatic check_tx_count(int end_index);
    /*verilator no_inline_task*/
    longint unsigned frames;
    int taken;
    counter(end_index, STAT_TX_FRAMES, frames);
    taken = (end_index == 0 ? u_link.ab.frames_in : u_link.ba.frames_in) - tx_base[end_index];
    if (frames != longint'(taken))
      fail($sformatf("end %0d: TX_FRAMES %0d, the link took %0d", end_index, frames, taken));
  endtask

  // ==========================================================================
  // MONITORS
  // ==========================================================================

  function automatic void take_write(int end_index, vtr_axi_txn txn);
    vtr_span spans[$];
    foreach (txn.data[beat]) begin
      longint unsigned beat_addr;
      beat_addr = txn.addr + 64'(64 * beat);
      case (txn.id)
        0: begin
          for (int lane = 0; lane < 64; lane++)
          if (txn.strb[beat][lane] && !model.ends[end_index].writable(beat_addr + 64'(lane))) begin
            fail($sformatf(
                 "end %0d: placement write at %h outside every writable region",
                 end_index,
                 beat_addr + 64'(lane)
                 ));
            break;
          end
        end
        1: begin
          if (!model_cqes) continue;
          for (int half = 0; half < 2; half++) begin
            bit [31:0] lanes;
            lanes = txn.strb[beat][32*half+:32];
            if (lanes == 0) continue;
            if (lanes != '1)
              fail($sformatf("end %0d: CQE write at %h with strobes %h", end_index, beat_addr, lanes
                   ));
            model.observe_cqe(end_index, beat_addr + 64'(32 * half), txn.data[beat][256*half+:256],
                              txn.accepted, spans);
          end
        end
        2:
        if (model_cqes)
          model.observe_interrupt(end_index, beat_addr, txn.data[beat], txn.strb[beat]);
        default: fail($sformatf("end %0d: write with ID %0d", end_index, txn.id));
      endcase
    end
    if (txn.resp == RESP_OKAY) check_spans(spans);
  endfunction

  function automatic void take_frame(int end_index, vtr_frame frame);
    vtr_span spans[$];
    vtr_hdr_t header;
    int payload_offset;
    int payload_length;
    if (parse_frame(frame, header, payload_offset, payload_length) == PARSE_OK) begin
      if (header.opcode == OPC_ACK) ack_frames[end_index]++;
      else begin
        if (data_frames[end_index] == 0) first_data[end_index] = frame.cycle;
        last_data[end_index] = frame.cycle;
        data_frames[end_index]++;
        payload_bytes[end_index] += payload_length;
      end
    end else if (!model_frames) fail($sformatf("end %0d sent a frame that fails its own checks", end_index));
    if (keep_frames) sent[end_index].push_back(frame);
    if (!model_frames) return;
    model.observe_frame(end_index, frame, spans);
    if (check_acks) check_spans(spans);
  endfunction

  always @(posedge clk) begin
    while (u_a.u_mem.write_log.size() != 0) take_write(0, u_a.u_mem.write_log.pop_front());
    while (u_b.u_mem.write_log.size() != 0) take_write(1, u_b.u_mem.write_log.pop_front());
    while (u_link.ab.captured.size() != 0) take_frame(0, u_link.ab.captured.pop_front());
    while (u_link.ba.captured.size() != 0) take_frame(1, u_link.ba.captured.pop_front());
  end

  // Keeps every CQ at most half full, as software consuming its entries would
  initial begin
    forever begin
      repeat (64) @(posedge clk);
      if (!auto_consume) continue;
      for (int end_index = 0; end_index < 2; end_index++) begin
        if (end_index == 0 ? rst_a : rst_b) continue;
        foreach (model.ends[end_index].cqs[number]) begin
          vtr_cq cq;
          cq = model.ends[end_index].cqs[number];
          if (cq.produced - cq.consumed >= cq.size() / 2 && !cq.armed)
            cq_doorbell(end_index, number, 0);
        end
      end
    end
  end

  // Watchdog
  initial begin
    wait (cycle > 0);
    while (cycle < max_cycles) @(posedge clk);
    fail($sformatf("watchdog: %0d cycles", max_cycles));
    finish();
  end

  // ==========================================================================
  // SETUP
  // ==========================================================================

  function automatic bit [47:0] end_mac(int end_index);
    return end_index == 0 ? 48'h02_56_54_52_00_0A : 48'h02_56_54_52_00_0B;
  endfunction

  function automatic bit [31:0] end_ip4(int end_index);
    return end_index == 0 ? 32'h0A00_000A : 32'h0A00_000B;
  endfunction

  function automatic bit [127:0] end_ip6(int end_index);
    return {16'hFD00, 80'h0, end_index == 0 ? 32'hA : 32'hB};
  endfunction

  task automatic set_reset(int end_index, bit value);
    /*verilator no_inline_task*/
    if (end_index == 0) rst_a <= value;
    else rst_b <= value;
  endtask

  task automatic wait_init(int end_index);
    /*verilator no_inline_task*/
    bit [31:0] status;
    longint deadline;
    int driver_errors;
    deadline = cycle + 2 * INIT_CYCLES;
    driver_errors = end_index == 0 ? u_a.u_lite.errors : u_b.u_lite.errors;
    do begin
      reg_read(end_index, REG_STATUS, status);
      if (cycle > deadline || driver_errors != (end_index == 0 ? u_a.u_lite.errors : u_b.u_lite.errors)) begin
        fail($sformatf(
             "end %0d: INIT_DONE not set %0d cycles after reset", end_index, 2 * INIT_CYCLES));
        return;
      end
    end while (!status[0]);
  endtask

  task automatic program_globals(int end_index);
    /*verilator no_inline_task*/
    vtr_end here;
    here = model.ends[end_index];
    here.mac = end_mac(end_index);
    here.ip4 = end_ip4(end_index);
    here.ip6 = end_ip6(end_index);
    reg_write(end_index, REG_MAC_LO, here.mac[31:0]);
    reg_write(end_index, REG_MAC_HI, {16'h0, here.mac[47:32]});
    reg_write(end_index, REG_IP4, here.ip4);
    for (int word = 0; word < 4; word++)
      reg_write(end_index, REG_IP6_0 + 16'(4 * word), here.ip6[32*word+:32]);
    if (start_enabled[end_index]) reg_write(end_index, REG_CONTROL, 32'h1);
  endtask

  // Both instances out of reset, initialized and enabled
  task automatic start();
    /*verilator no_inline_task*/
    repeat (8) @(posedge clk);
    rst_a <= 1'b0;
    rst_b <= 1'b0;
    @(posedge clk);
    fork
      wait_init(0);
      wait_init(1);
    join
    program_globals(0);
    program_globals(1);
  endtask

  task automatic region(int end_index, int index, bit [3:0] rights, int page_code, bit [15:0] pd,
                        longint unsigned va, longint unsigned length, output bit [31:0] key);
    /*verilator no_inline_task*/
    region_keyed(end_index, index, {22'(rng.next32()), 10'(index)}, rights, page_code, pd, va,
                 length);
    key = model.ends[end_index].regions[index].key;
  endtask

  task automatic region_keyed(int end_index, int index, bit [31:0] key, bit [3:0] rights,
                              int page_code, bit [15:0] pd, longint unsigned va,
                              longint unsigned length);
    /*verilator no_inline_task*/
    vtr_region entry = new();
    cmd_args_t args;
    cmd_results_t results;
    longint unsigned first_page;
    longint unsigned last_page;
    longint unsigned page_bytes;
    int count;
    int order[$];
    longint unsigned base;

    entry.index = index;
    entry.key = key;
    entry.pd = pd;
    entry.rights = rights;
    entry.page_code = page_code;
    entry.base = va;
    entry.length = length;
    page_bytes = 64'h1 << page_shift(page_code);
    first_page = va >> page_shift(page_code);
    last_page = (va + length - 1) >> page_shift(page_code);
    count = int'(last_page - first_page + 1);

    // Physical pages in shuffled order with gaps, so contiguous virtual
    // pages are never contiguous in host memory
    base = (next_page[end_index] + page_bytes - 1) & ~(page_bytes - 1);
    for (int page = 0; page < 2 * count; page++) order.push_back(page);
    for (int page = 2 * count - 1; page > 0; page--) begin
      int other;
      int value;
      other = int'(rng.below(unsigned'(page + 1)));
      value = order[page];
      order[page] = order[other];
      order[other] = value;
    end
    for (int page = 0; page < count; page++)
      entry.pages.push_back(base + 64'(order[page]) * page_bytes);
    next_page[end_index] = base + 64'(2 * count) * page_bytes;
    entry.table_pa = alloc(end_index, 64'(8 * count), 64);
    for (int page = 0; page < count; page++)
      host_write(end_index, entry.table_pa + 64'(8 * page), {448'h0, entry.pages[page] | 64'h1}, 8);

    args = '{default: 0};
    args[0] = 32'(index) | 32'(rights) << 16 | 32'(page_code) << 24;
    args[1] = key;
    args[2] = {16'h0, pd};
    args[3] = va[31:0];
    args[4] = va[63:32];
    args[5] = length[31:0];
    args[6] = length[63:32];
    args[7] = entry.table_pa[31:0];
    args[8] = entry.table_pa[63:32];
    command_expect(end_index, CMD_REGION_REGISTER, args, 9, ERR_OK, results);
    model.add_region(end_index, entry);
  endtask

  task automatic deregister(int end_index, int index);
    /*verilator no_inline_task*/
    cmd_args_t args;
    cmd_results_t results;
    args = '{default: 0};
    args[0] = 32'(index);
    command_expect(end_index, CMD_REGION_DEREGISTER, args, 1, ERR_OK, results);
    model.remove_region(end_index, index);
  endtask

  task automatic cq_create(int end_index, int number, int log_size, int vector, int count,
                           int ticks);
    /*verilator no_inline_task*/
    vtr_cq cq = new();
    cmd_args_t args;
    cmd_results_t results;
    longint unsigned bytes;
    bytes = 64'(CQE_BYTES) << log_size;
    cq.number = number;
    cq.log_size = log_size;
    cq.vector = vector;
    cq.moderation_count = count;
    cq.moderation_time = ticks;
    cq.base = alloc(end_index, bytes, bytes < 4096 ? bytes : 4096);
    // The ring belongs to the block, so it is zeroed outside the model's image
    for (longint unsigned offset = 0; offset < bytes; offset++)
      if (end_index == 0) u_a.u_mem.write_byte(cq.base + offset, 8'h00);
      else u_b.u_mem.write_byte(cq.base + offset, 8'h00);
    args = '{default: 0};
    args[0] = 32'(number) | 32'(log_size) << 16 | 32'(vector) << 24;
    args[1] = cq.base[31:0];
    args[2] = cq.base[63:32];
    args[3] = 32'(count) | 32'(ticks) << 16;
    command_expect(end_index, CMD_CQ_CREATE, args, 4, ERR_OK, results);
    model.add_cq(end_index, cq);
  endtask

  task automatic vector_set(int end_index, int vector, bit masked);
    /*verilator no_inline_task*/
    cmd_args_t args;
    cmd_results_t results;
    longint unsigned addr;
    bit [31:0] data;
    addr = alloc(end_index, 64, 64) + 64'(4 * rng.range(0, 15));
    data = rng.next32();
    args = '{default: 0};
    args[0] = 32'(vector) | 32'(masked) << 8;
    args[1] = addr[31:0];
    args[2] = addr[63:32];
    args[3] = data;
    command_expect(end_index, CMD_VECTOR_SET, args, 4, ERR_OK, results);
    model.set_vector(end_index, vector, addr, data, masked);
  endtask

  function automatic conn_cfg_t default_conn(int index_a, int index_b);
    conn_cfg_t cfg;
    cfg.index_a = index_a;
    cfg.index_b = index_b;
    cfg.ipv6 = 0;
    cfg.mtu_code = 2;
    cfg.wait_mode = 0;
    cfg.sq_log = 6;
    cfg.rq_log = 6;
    cfg.cq_a = 0;
    cfg.cq_b = 0;
    cfg.pd_a = 16'h1;
    cfg.pd_b = 16'h1;
    cfg.psn_a = 24'(rng.next32());
    cfg.psn_b = 24'(rng.next32());
    cfg.rto = 200;
    cfg.peak = RATE_100G;
    cfg.average = RATE_100G;
    cfg.burst = 32'd65536;
    return cfg;
  endfunction

  function automatic bit [23:0] next_number(int end_index, int index);
    if (!incarnation[end_index].exists(index)) incarnation[end_index][index] = 0;
    incarnation[end_index][index]++;
    return {12'(incarnation[end_index][index]), 12'(index)};
  endfunction

  // Creates one end, returning its model object and the command status
  task automatic conn_create(vtr_conn conn, conn_cfg_t cfg, bit [7:0] expected);
    /*verilator no_inline_task*/
    cmd_args_t args;
    cmd_results_t results;
    bit [7:0] status;
    longint unsigned sq_bytes;
    longint unsigned rq_bytes;
    sq_bytes = 64'(SDESC_BYTES) << conn.sq_log;
    rq_bytes = 64'(RDESC_BYTES) << conn.rq_log;
    conn.sq_base = alloc(conn.end_index, sq_bytes, sq_bytes < 4096 ? sq_bytes : 4096);
    conn.rq_base = alloc(conn.end_index, rq_bytes, rq_bytes < 4096 ? rq_bytes : 4096);
    args = '{default: 0};
    args[0] = 32'(conn.index) | 32'(conn.mtu_code) << 12 | 32'(conn.wait_mode) << 14 | 32'(conn.ipv6) << 15 |
        32'(conn.sq_log) << 16 | 32'(conn.rq_log) << 20;
    args[1] = {8'h0, conn.local_number};
    args[2] = {8'h0, conn.remote_number};
    args[3] = conn.remote_mac[31:0];
    args[4] = {conn.sport, conn.remote_mac[47:32]};
    args[5] = conn.remote_ip[31:0];
    args[6] = conn.remote_ip[63:32];
    args[7] = conn.remote_ip[95:64];
    args[8] = conn.remote_ip[127:96];
    args[9] = {16'h0, conn.pd};
    args[10] = 32'(conn.send_cq) | 32'(conn.recv_cq) << 16;
    args[11] = conn.sq_base[31:0];
    args[12] = conn.sq_base[63:32];
    args[13] = conn.rq_base[31:0];
    args[14] = conn.rq_base[63:32];
    args[15] = {8'h0, conn.send_psn};
    args[16] = {8'h0, conn.recv_psn};
    args[17] = 32'(cfg.rto);
    args[18] = cfg.peak;
    args[19] = cfg.average;
    args[20] = cfg.burst;
    command(conn.end_index, CMD_CONN_CREATE, args, 21, status, results);
    if (status != expected)
      fail($sformatf(
           "end %0d: create of connection %0d returned %0d, expected %0d",
           conn.end_index,
           conn.index,
           status,
           expected
           ));
    conn.generation = results[0][7:0];
  endtask

  function automatic vtr_conn conn_object(int end_index, int index, conn_cfg_t cfg);
    vtr_conn conn = new();
    int other;
    other = 1 - end_index;
    conn.end_index = end_index;
    conn.index = index;
    conn.ipv6 = cfg.ipv6;
    conn.mtu_code = cfg.mtu_code;
    conn.wait_mode = cfg.wait_mode;
    conn.remote_mac = end_mac(other);
    conn.remote_ip = cfg.ipv6 ? end_ip6(other) : {96'h0, end_ip4(other)};
    conn.sport = 16'hC000 + 16'(index);
    conn.pd = end_index == 0 ? cfg.pd_a : cfg.pd_b;
    conn.send_cq = end_index == 0 ? cfg.cq_a : cfg.cq_b;
    conn.recv_cq = conn.send_cq;
    conn.sq_log = cfg.sq_log;
    conn.rq_log = cfg.rq_log;
    conn.send_psn = end_index == 0 ? cfg.psn_a : cfg.psn_b;
    conn.rto = cfg.rto;
    conn.recv_psn = end_index == 0 ? cfg.psn_b : cfg.psn_a;
    return conn;
  endfunction

  // A connection between index_a at A and index_b at B
  task automatic conn_pair(conn_cfg_t cfg);
    /*verilator no_inline_task*/
    vtr_conn here;
    vtr_conn there;
    here = conn_object(0, cfg.index_a, cfg);
    there = conn_object(1, cfg.index_b, cfg);
    here.local_number = next_number(0, cfg.index_a);
    there.local_number = next_number(1, cfg.index_b);
    here.remote_number = there.local_number;
    there.remote_number = here.local_number;
    conn_create(here, cfg, ERR_OK);
    conn_create(there, cfg, ERR_OK);
    model.add_conn(here, there);
  endtask

  task automatic conn_destroy(int end_index, int index);
    /*verilator no_inline_task*/
    cmd_args_t args;
    cmd_results_t results;
    args = '{default: 0};
    args[0] = 32'(index);
    command_expect(end_index, CMD_CONN_DESTROY, args, 1, ERR_OK, results);
    model.remove_conn(end_index, index);
  endtask

  task automatic conn_query(int end_index, int index, output cmd_results_t results);
    /*verilator no_inline_task*/
    cmd_args_t args;
    args = '{default: 0};
    args[0] = 32'(index);
    command_expect(end_index, CMD_CONN_QUERY, args, 1, ERR_OK, results);
  endtask

  task automatic conn_to_error(int end_index, int index);
    /*verilator no_inline_task*/
    cmd_args_t args;
    cmd_results_t results;
    args = '{default: 0};
    args[0] = 32'(index);
    args[21] = 32'h8;
    command_expect(end_index, CMD_CONN_MODIFY, args, 22, ERR_OK, results);
  endtask

  // ==========================================================================
  // WORK
  // ==========================================================================

  function automatic vtr_conn conn_at(int end_index, int index);
    if (!model.ends[end_index].conns.exists(index)) begin
      fail($sformatf("end %0d: no connection %0d in the model", end_index, index));
      return null;
    end
    return model.ends[end_index].conns[index];
  endfunction

  // Writes a send descriptor into the ring; the doorbell comes separately
  function automatic vtr_msg post(int end_index, int index, bit [7:0] opcode, longint unsigned lva,
                                  bit [31:0] lkey, longint unsigned rva, bit [31:0] rkey,
                                  int length, bit signaled);
    vtr_conn conn;
    vtr_msg msg;
    bit [511:0] descriptor;
    longint unsigned slot;
    bit [63:0] wr_id;
    conn = conn_at(end_index, index);
    if (conn == null) return null;
    wr_id = rng.next64();
    slot = conn.sq_base + 64'(SDESC_BYTES * (conn.sq_producer & ((1 << conn.sq_log) - 1)));
    descriptor = '0;
    descriptor[7:0] = opcode;
    descriptor[15:8] = {7'h0, signaled};
    descriptor[63:32] = 32'(length);
    descriptor[127:64] = wr_id;
    descriptor[191:128] = lva;
    descriptor[223:192] = lkey;
    descriptor[255:224] = rkey;
    descriptor[319:256] = rva;
    host_write(end_index, slot, descriptor, SDESC_BYTES);
    msg = model.post_send(conn, opcode, length, wr_id, signaled, lva, lkey, rva, rkey);
    return msg;
  endfunction

  function automatic vtr_recv post_recv(int end_index, int index, longint unsigned va,
                                        bit [31:0] key, int length);
    vtr_conn conn;
    bit [511:0] descriptor;
    longint unsigned slot;
    bit [63:0] wr_id;
    conn = conn_at(end_index, index);
    if (conn == null) return null;
    wr_id = rng.next64();
    slot = conn.rq_base + 64'(RDESC_BYTES * (conn.rq_producer & ((1 << conn.rq_log) - 1)));
    descriptor = '0;
    descriptor[63:0] = wr_id;
    descriptor[127:64] = va;
    descriptor[159:128] = key;
    descriptor[191:160] = 32'(length);
    host_write(end_index, slot, descriptor, RDESC_BYTES);
    return model.post_recv(conn, wr_id, va, key, length);
  endfunction

  task automatic ring_sq(int end_index, int index);
    /*verilator no_inline_task*/
    vtr_conn conn;
    conn = conn_at(end_index, index);
    if (conn == null) return;
    model.settle(conn);
    model.settle(conn.peer);
    if (end_index == 0) u_a.u_lite.sq_doorbell(index, conn.sq_producer);
    else u_b.u_lite.sq_doorbell(index, conn.sq_producer);
  endtask

  task automatic ring_rq(int end_index, int index);
    /*verilator no_inline_task*/
    vtr_conn conn;
    conn = conn_at(end_index, index);
    if (conn == null) return;
    model.settle(conn);
    if (end_index == 0) u_a.u_lite.rq_doorbell(index, conn.rq_producer);
    else u_b.u_lite.rq_doorbell(index, conn.rq_producer);
  endtask

  // Arms a CQ with a consumer index that leaves CQEs pending
  task automatic cq_arm_at(int end_index, int number, int consumer);
    /*verilator no_inline_task*/
    model.arm_cq(end_index, number, consumer);
    if (end_index == 0) u_a.u_lite.cq_doorbell(number, 1, consumer & 16'hFFFF);
    else u_b.u_lite.cq_doorbell(number, 1, consumer & 16'hFFFF);
  endtask

  // Moves a CQ's consumer index up to every CQE seen, arming it if asked
  task automatic cq_doorbell(int end_index, int number, bit arm);
    /*verilator no_inline_task*/
    vtr_cq cq;
    cq = model.ends[end_index].cqs[number];
    if (arm) model.arm_cq(end_index, number, cq.produced);
    else model.consume_cq(end_index, number, cq.produced);
    if (end_index == 0) u_a.u_lite.cq_doorbell(number, arm, cq.produced & 16'hFFFF);
    else u_b.u_lite.cq_doorbell(number, arm, cq.produced & 16'hFFFF);
  endtask

  // Waits until every completion the model expects has arrived and the link
  // is empty; a time-out is a failure
  task automatic wait_quiet(longint limit);
    /*verilator no_inline_task*/
    longint deadline;
    deadline = cycle + limit;
    // The model walks every posted descriptor when asked, so it is asked
    // only once the link and memories are idle, and then every 64 cycles.
    while (!(u_link.ab.idle() && u_link.ba.idle() && u_a.u_mem.idle() && u_b.u_mem.idle() &&
             (cycle % 64 == 0) && model.quiet())) begin
      @(posedge clk);
      if (cycle > deadline) begin
        fail($sformatf("%0d completions outstanding after %0d cycles", model.outstanding(), limit));
        model.report_outstanding();
        return;
      end
    end
  endtask

  // ==========================================================================
  // BUFFERS
  // ==========================================================================

  bit [31:0] data_key[2];
  longint unsigned data_va[2];
  longint unsigned data_next[2];
  longint unsigned data_end[2];

  // One CQ (number 0), one vector and one region (index 1, every right) at
  // each instance, for the tests that need nothing special
  task automatic basic_setup(int page_code, longint unsigned length);
    /*verilator no_inline_task*/
    for (int end_index = 0; end_index < 2; end_index++)
      basic_setup_end(end_index, page_code, length);
  endtask

  task automatic basic_setup_end(int end_index, int page_code, longint unsigned length);
    /*verilator no_inline_task*/
    vector_set(end_index, 0, 0);
    cq_create(end_index, 0, 12, 0, 1, 0);
    data_va[end_index] = 64'h0000_1000_0000_0000 + 64'(end_index) * 64'h0000_0100_0000_0000 +
        64'(rng.range(0, 15)) * (64'h1 << page_shift(page_code));
    region(end_index, 1, 4'hF, page_code, 16'h1, data_va[end_index], length, data_key[end_index]);
    data_next[end_index] = data_va[end_index];
    data_end[end_index]  = data_va[end_index] + length;
  endtask

  // A buffer at an unaligned address of the basic region, with guard bytes
  // around it that must stay as they are. Sources get random bytes, sinks a
  // pattern.
  function automatic longint unsigned buffer(int end_index, int length, bit source);
    longint unsigned va;
    va = data_next[end_index] + 64'(rng.range(16, 79));
    if (va + 64'(length) + 64 > data_end[end_index]) begin
      va = data_va[end_index] + 64'(rng.range(16, 79));  // reuse from the start
      if (va + 64'(length) + 64 > data_end[end_index]) fail("basic region too small for a buffer");
    end
    fill(end_index, data_key[end_index], va - 16, 16, 0, 8'hA5);
    fill(end_index, data_key[end_index], va, length, source, 8'h5A);
    fill(end_index, data_key[end_index], va + 64'(length), 16, 0, 8'hA5);
    data_next[end_index] = va + 64'(length) + 16;
    return va;
  endfunction

  // One message from end_index on its connection index to the peer, with
  // fresh buffers on both sides; a SEND also posts its receive
  function automatic vtr_msg transfer(int end_index, int index, bit [7:0] opcode, int length,
                                      bit signaled);
    vtr_conn conn;
    longint unsigned local_va;
    longint unsigned remote_va;
    int other;
    conn = conn_at(end_index, index);
    if (conn == null) return null;
    other = conn.peer.end_index;
    if (opcode == DESC_READ) begin
      remote_va = buffer(other, length, 1);
      local_va  = buffer(end_index, length, 0);
    end else begin
      local_va  = buffer(end_index, length, 1);
      remote_va = opcode == DESC_WRITE ? buffer(other, length, 0) : 64'h0;
    end
    if (opcode == DESC_SEND)
      void'(post_recv(
          other, conn.peer.index, buffer(other, length + 32, 0), data_key[other], length + 32
      ));
    return post(
        end_index,
        index,
        opcode,
        local_va,
        data_key[end_index],
        remote_va,
        opcode == DESC_SEND ? 32'h0 : data_key[other],
        length,
        signaled
    );
  endfunction

  task automatic ring_both(int end_index, int index);
    /*verilator no_inline_task*/
    vtr_conn conn;
    conn = conn_at(end_index, index);
    if (conn == null) return;
    ring_rq(conn.peer.end_index, conn.peer.index);
    ring_sq(end_index, index);
  endtask

  // The checks every data test ends with
  bit check_events = 1;  // no asynchronous event may be left unread at the end

  task automatic end_checks();
    /*verilator no_inline_task*/
    repeat (5000) @(posedge clk);
    for (int end_index = 0; end_index < 2; end_index++) settle_acks(end_index);
    check_memory();
    for (int end_index = 0; end_index < 2; end_index++) begin
      check_rx_balance(end_index);
      check_tx_count(end_index);
      check_ack_state(end_index);
      if (check_events) reg_expect(end_index, REG_EVENT_DATA, 32'h0, 32'h8000_0000);
    end
  endtask

  // A lost last packet or last ACK is recovered only when the RTO expires, so
  // each healthy connection gets up to SETTLE_LIMIT cycles in all for its
  // oldest unacknowledged PSN to reach its next PSN before the state is checked
  localparam int SETTLE_LIMIT = 600000;
  localparam int SETTLE_POLL = 2000;
  int settle_spent = 0;

  task automatic settle_acks(int end_index);
    /*verilator no_inline_task*/
    foreach (model.ends[end_index].conns[index]) begin
      vtr_conn conn;
      cmd_results_t results;
      bit [23:0] next;
      conn = model.ends[end_index].conns[index];
      if (conn.failing || conn.in_error || conn.peer == null || conn.peer.failing || conn.peer.in_error)
        continue;
      next = conn.any_sent ? conn.highest_psn + 24'd1 : conn.send_psn;
      conn_query(end_index, conn.index, results);
      while (results[2][23:0] != next && settle_spent < SETTLE_LIMIT) begin
        repeat (SETTLE_POLL) @(posedge clk);
        settle_spent += SETTLE_POLL;
        conn_query(end_index, conn.index, results);
      end
    end
  endtask

  // Once traffic has stopped, every healthy connection has acknowledged
  // everything both ways and completed everything it was given
  task automatic check_ack_state(int end_index);
    /*verilator no_inline_task*/
    foreach (model.ends[end_index].conns[index]) begin
      vtr_conn conn;
      cmd_results_t results;
      bit [23:0] next;
      bit [23:0] peer_next;
      conn = model.ends[end_index].conns[index];
      if (conn.failing || conn.in_error || conn.peer == null || conn.peer.failing || conn.peer.in_error)
        continue;
      if (!model.ends[conn.peer.end_index].conns.exists(conn.peer.index)) continue;
      if (model.ends[conn.peer.end_index].conns[conn.peer.index] != conn.peer) continue;
      next = conn.any_sent ? conn.highest_psn + 24'd1 : conn.send_psn;
      peer_next = conn.peer.any_sent ? conn.peer.highest_psn + 24'd1 : conn.peer.send_psn;
      conn_query(end_index, conn.index, results);
      if (results[0][1:0] != 2'd1 || results[0][15:8] != conn.generation)
        fail($sformatf("end %0d conn %0d: query state word %h", end_index, conn.index, results[0]));
      if (results[1][23:0] != next || results[2][23:0] != next)
        fail($sformatf(
             "end %0d conn %0d: next PSN %h and oldest unacknowledged %h, the wire shows %h sent",
             end_index,
             conn.index,
             results[1][23:0],
             results[2][23:0],
             next
             ));
      if (results[3][23:0] != peer_next || results[4][23:0] != peer_next)
        fail($sformatf(
             "end %0d conn %0d: expected PSN %h and placed PSN %h, the peer sent up to %h",
             end_index,
             conn.index,
             results[3][23:0],
             results[4][23:0],
             peer_next
             ));
      if (results[5][3:0] != 0 || (conn.rto != 0 && results[6][19:0] != 20'(conn.rto)))
        fail($sformatf(
             "end %0d conn %0d: retries %0d and RTO %0d at rest",
             end_index,
             conn.index,
             results[5][3:0],
             results[6][19:0]
             ));
      if (results[7][15:0] != 16'(conn.sq_producer))
        fail($sformatf(
             "end %0d conn %0d: send queue consumer %0d, %0d posted",
             end_index,
             conn.index,
             results[7][15:0],
             conn.sq_producer
             ));
      if (results[7][31:16] != 16'(conn.rq_producer - conn.receives.size()))
        fail($sformatf(
             "end %0d conn %0d: receive queue consumer %0d, expected %0d",
             end_index,
             conn.index,
             results[7][31:16],
             conn.rq_producer - conn.receives.size()
             ));
    end
  endtask

  // ==========================================================================
  // CONDITIONS
  // ==========================================================================

  // Backpressure on every port around both instances, in percent of cycles
  // that a ready or valid is offered
  task automatic backpressure(int percent);
    /*verilator no_inline_task*/
    u_a.u_mem.set_backpressure(percent, percent, percent, percent, percent);
    u_b.u_mem.set_backpressure(percent, percent, percent, percent, percent);
    u_link.ab.tx_ready_percent = percent;
    u_link.ba.tx_ready_percent = percent;
    u_link.ab.rx_valid_percent = percent;
    u_link.ba.rx_valid_percent = percent;
  endtask

  task automatic host_latency(int cycles, int extra);
    /*verilator no_inline_task*/
    u_a.u_mem.set_latency(cycles, extra);
    u_b.u_mem.set_latency(cycles, extra);
  endtask

  // Points the basic buffers of one instance at another region
  task automatic use_region(int end_index, int index);
    /*verilator no_inline_task*/
    vtr_region entry;
    entry = model.ends[end_index].regions[index];
    data_key[end_index] = entry.key;
    data_va[end_index] = entry.base;
    data_next[end_index] = entry.base;
    data_end[end_index] = entry.base + entry.length;
  endtask

  // Oldest asynchronous event, or zero
  task automatic event_data(int end_index, output bit [31:0] value);
    /*verilator no_inline_task*/
    reg_read(end_index, REG_EVENT_DATA, value);
  endtask

  task automatic expect_event(int end_index, int kind, bit [7:0] cause, int index);
    /*verilator no_inline_task*/
    bit [31:0] value;
    event_data(end_index, value);
    if (!value[31] || value[30:28] != 3'(kind) || value[27:20] != cause || value[11:0] != 12'(index))
      fail($sformatf(
           "end %0d: event %h, expected type %0d cause %0d index %0d",
           end_index,
           value,
           kind,
           cause,
           index
           ));
  endtask

  task automatic query_state(int end_index, int index, output bit [1:0] state,
                             output bit [7:0] cause);
    /*verilator no_inline_task*/
    cmd_results_t results;
    conn_query(end_index, index, results);
    state = results[0][1:0];
    cause = results[0][23:16];
  endtask

  // A reset of one instance alone, with an access in the first cycle after
  // it; the model forgets everything the instance held
  task automatic reset_end(int end_index, int cycles);
    /*verilator no_inline_task*/
    bit [31:0] value;
    bit [ 1:0] resp;
    set_reset(end_index, 1'b1);
    repeat (cycles) @(posedge clk);
    tx_base[end_index] = end_index == 0 ? u_link.ab.frames_in : u_link.ba.frames_in;
    set_reset(end_index, 1'b0);
    if (end_index == 0) u_a.u_lite.read(REG_ID, value, resp);
    else u_b.u_lite.read(REG_ID, value, resp);
    if (resp != RESP_OKAY || value != 32'h5654_524E)
      fail($sformatf(
           "end %0d: ID read in the first cycle after reset gave %h, response %0d",
           end_index,
           value,
           resp
           ));
    model.reset_end(end_index);
    wait_init(end_index);
    program_globals(end_index);
  endtask

  // ==========================================================================
  // VERDICT
  // ==========================================================================

  task automatic finish();
    /*verilator no_inline_task*/
    int total;
    model.final_checks();
    total = errors + model.errors.size() + u_a.u_lite.errors + u_b.u_lite.errors + u_a.u_mem.protocol_errors +
        u_b.u_mem.protocol_errors + u_link.ab.stream_errors + u_link.ba.stream_errors;
    note($sformatf(
         "frames A %0d data %0d ACK, B %0d data %0d ACK; CQEs %0d; ACKs checked %0d",
         data_frames[0],
         ack_frames[0],
         data_frames[1],
         ack_frames[1],
         model.cqes_checked,
         model.acks_checked
         ));
    note($sformatf(
         "host memory A %0d reads %0d writes, B %0d reads %0d writes",
         u_a.u_mem.reads_done,
         u_a.u_mem.writes_done,
         u_b.u_mem.reads_done,
         u_b.u_mem.writes_done
         ));
    if (u_link.ab.capture_file != 0) $fclose(u_link.ab.capture_file);
    if (u_link.ba.capture_file != 0) $fclose(u_link.ba.capture_file);
    if (total == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  endtask

endmodule
