// Sparse AXI4 host memory that reorders responses across IDs.
module vtr_axi_mem #(
    parameter int ID_W            = 8,
    parameter int ADDR_W          = 64,
    parameter int SALT            = 1,
    parameter int MAX_READ_BEATS  = 4,
    parameter int MAX_WRITE_BEATS = 64,
    parameter bit UNIQUE_READ_IDS = 1
) (
    input logic clk,
    input logic rst,

    input  logic [  ID_W-1:0] s_axi_awid,
    input  logic [ADDR_W-1:0] s_axi_awaddr,
    input  logic [       7:0] s_axi_awlen,
    input  logic [       2:0] s_axi_awsize,
    input  logic [       1:0] s_axi_awburst,
    input  logic              s_axi_awvalid,
    output logic              s_axi_awready,

    input  logic [511:0] s_axi_wdata,
    input  logic [ 63:0] s_axi_wstrb,
    input  logic         s_axi_wlast,
    input  logic         s_axi_wvalid,
    output logic         s_axi_wready,

    output logic [ID_W-1:0] s_axi_bid,
    output logic [     1:0] s_axi_bresp,
    output logic            s_axi_bvalid,
    input  logic            s_axi_bready,

    input  logic [  ID_W-1:0] s_axi_arid,
    input  logic [ADDR_W-1:0] s_axi_araddr,
    input  logic [       7:0] s_axi_arlen,
    input  logic [       2:0] s_axi_arsize,
    input  logic [       1:0] s_axi_arburst,
    input  logic              s_axi_arvalid,
    output logic              s_axi_arready,

    output logic [ID_W-1:0] s_axi_rid,
    output logic [   511:0] s_axi_rdata,
    output logic [     1:0] s_axi_rresp,
    output logic            s_axi_rlast,
    output logic            s_axi_rvalid,
    input  logic            s_axi_rready
);
  import vtr_dv_pkg::*;

  localparam int IDS = 1 << ID_W;
  localparam bit [2:0] SIZE_64 = 3'b110;
  localparam bit [1:0] BURST_INCR = 2'b01;

  // ==========================================================================
  // SETTINGS, changed by the bench through the tasks below
  // ==========================================================================

  int latency = 333;  // cycles from acceptance to the first response
  int jitter = 0;  // extra random cycles, 0 to jitter
  int aw_ready_percent = 100;
  int w_ready_percent = 100;
  int ar_ready_percent = 100;
  int b_valid_percent = 100;
  int r_valid_percent = 100;
  bit interleave = 1;  // R beats of different IDs may interleave
  bit log_writes = 0;
  bit strict = 1;  // a protocol fault is an error, or only counted when clear

  typedef struct {
    longint unsigned low;
    longint unsigned high;  // exclusive
    bit [1:0] resp;
    bit on_read;
    bit on_write;
  } error_range_t;
  error_range_t error_ranges[$];

  // ==========================================================================
  // STATE
  // ==========================================================================

  bit [511:0] store[longint unsigned];  // by beat address, unwritten bytes read as zero
  longint landed_cycle[longint unsigned];  // by beat, cycle of the latest write
  bit [63:0] landed_mask[longint unsigned];  // by beat, bytes of the latest write
  vtr_axi_txn aw_waiting[$];
  vtr_axi_txn w_done[$];
  vtr_axi_txn w_open;
  vtr_axi_txn b_queue[IDS][$];
  vtr_axi_txn r_queue[IDS][$];
  vtr_axi_txn b_current;
  vtr_axi_txn r_current;
  vtr_axi_txn write_log[$];  // completed writes, when log_writes is set
  bit reads_in_flight[IDS];
  int pending_writes;
  int pending_reads;
  int peak_reads;  // most reads in flight at once

  vtr_rng rng;
  longint cycle;
  int serial;
  int last_serial;

  // Statistics
  int writes_done;
  int reads_done;
  int error_responses;
  int reorders;
  int protocol_errors;
  int resets_seen;

  initial begin
    rng   = new(plusarg_seed(), 64'(SALT) + 64'hA11);
    cycle = 0;
  end

  // ==========================================================================
  // TASKS FOR THE BENCH
  // ==========================================================================

  function automatic void set_latency(int cycles, int extra);
    latency = cycles;
    jitter  = extra;
  endfunction

  function automatic void set_backpressure(int aw, int w, int ar, int b, int r);
    aw_ready_percent = aw;
    w_ready_percent  = w;
    ar_ready_percent = ar;
    b_valid_percent  = b;
    r_valid_percent  = r;
  endfunction

  function automatic void add_error(longint unsigned low, longint unsigned high, bit [1:0] resp,
                                    bit on_read, bit on_write);
    error_range_t range;
    range.low = low;
    range.high = high;
    range.resp = resp;
    range.on_read = on_read;
    range.on_write = on_write;
    error_ranges.push_back(range);
  endfunction

  function automatic void clear_errors();
    error_ranges.delete();
  endfunction

  function automatic void write_byte(longint unsigned addr, bit [7:0] value);
    bit [511:0] beat;
    beat = store.exists(addr >> 6) ? store[addr>>6] : '0;
    beat[8*addr[5:0]+:8] = value;
    store[addr>>6] = beat;
  endfunction

  function automatic bit [7:0] read_byte(longint unsigned addr);
    bit [511:0] beat;
    if (!store.exists(addr >> 6)) return 8'h00;
    beat = store[addr>>6];
    return beat[8*addr[5:0]+:8];
  endfunction

  function automatic void write32(longint unsigned addr, bit [31:0] value);
    for (int index = 0; index < 4; index++) write_byte(addr + 64'(index), value[8*index+:8]);
  endfunction

  function automatic bit [31:0] read32(longint unsigned addr);
    bit [31:0] value;
    for (int index = 0; index < 4; index++) value[8*index+:8] = read_byte(addr + 64'(index));
    return value;
  endfunction

  function automatic void write64(longint unsigned addr, bit [63:0] value);
    write32(addr, value[31:0]);
    write32(addr + 4, value[63:32]);
  endfunction

  function automatic bit [63:0] read64(longint unsigned addr);
    return {read32(addr + 4), read32(addr)};
  endfunction

  function automatic void write_bytes(longint unsigned addr, byte unsigned values[$]);
    foreach (values[index]) write_byte(addr + 64'(index), values[index]);
  endfunction

  function automatic void read_bytes(longint unsigned addr, int count,
                                     output byte unsigned values[$]);
    values.delete();
    for (int index = 0; index < count; index++) values.push_back(read_byte(addr + 64'(index)));
  endfunction

  function automatic void fill(longint unsigned addr, int count, bit [7:0] value);
    for (int index = 0; index < count; index++) write_byte(addr + 64'(index), value);
  endfunction

  // Cycle the byte landed, when the latest write of its beat covered it,
  // else -1. Only a write through the bus counts.
  function automatic longint landed(longint unsigned addr);
    bit [63:0] mask;
    if (!landed_cycle.exists(addr >> 6)) return -1;
    mask = landed_mask[addr>>6];
    return mask[addr[5:0]] ? landed_cycle[addr>>6] : -1;
  endfunction

  function automatic bit idle();
    return pending_writes == 0 && pending_reads == 0 && aw_waiting.size() == 0 && w_done.size() == 0 &&
        w_open == null;
  endfunction

  // ==========================================================================
  // HELPERS
  // ==========================================================================

  function automatic bit [1:0] range_resp(longint unsigned addr, int beats, bit is_read);
    longint unsigned last;
    last = addr + 64'(beats * BEAT_BYTES);
    foreach (error_ranges[index]) begin
      if ((is_read ? error_ranges[index].on_read : error_ranges[index].on_write) && addr < error_ranges[index].high &&
          last > error_ranges[index].low)
        return error_ranges[index].resp;
    end
    return RESP_OKAY;
  endfunction

  function automatic longint due_cycle();
    return cycle + 64'(latency) + 64'(rng.below(unsigned'(jitter + 1)));
  endfunction

  function automatic void protocol_error(string message);
    protocol_errors++;
    if (strict) $error("%m: AXI protocol: %s", message);
    else $display("%m: AXI protocol fault counted: %s", message);
  endfunction

  function automatic void check_address(string channel, longint unsigned addr, bit [7:0] len,
                                        bit [2:0] size, bit [1:0] burst, int max_beats);
    assert (burst == BURST_INCR)
    else protocol_error($sformatf("%s burst %0d is not INCR", channel, burst));
    assert (size == SIZE_64)
    else protocol_error($sformatf("%s size %0d is not 64 bytes", channel, size));
    assert (addr[5:0] == 0)
    else protocol_error($sformatf("%s address %h is not 64-byte aligned", channel, addr));
    assert (int'(addr[11:0]) + (int'(len) + 1) * BEAT_BYTES <= 4096)
    else
      protocol_error($sformatf(
                     "%s address %h length %0d crosses 4 KiB", channel, addr, int'(len) + 1));
    assert (int'(len) < max_beats)
    else
      protocol_error($sformatf("%s length %0d beats is over %0d", channel, int'(len) + 1, max_beats
                     ));
  endfunction

  function automatic void note_order(int txn_serial);
    if (txn_serial < last_serial) reorders++;
    else last_serial = txn_serial;
  endfunction

  // ==========================================================================
  // WRITE CHANNELS
  // ==========================================================================

  function automatic void accept_aw();
    vtr_axi_txn txn = new();
    txn.id = 32'(s_axi_awid);
    txn.addr = 64'(s_axi_awaddr);
    txn.len = int'(s_axi_awlen);
    txn.accepted = cycle;
    check_address("AW", txn.addr, s_axi_awlen, s_axi_awsize, s_axi_awburst, MAX_WRITE_BEATS);
    aw_waiting.push_back(txn);
  endfunction

  function automatic void accept_w();
    if (w_open == null) w_open = new();
    w_open.data.push_back(s_axi_wdata);
    w_open.strb.push_back(s_axi_wstrb);

    // The burst open on W belongs to the AW after those already matched.
    if (aw_waiting.size() > w_done.size()) begin
      vtr_axi_txn owner;
      owner = aw_waiting[w_done.size()];
      if (!s_axi_wlast) begin
        assert (w_open.data.size() <= owner.len)
        else
          protocol_error(
              $sformatf(
              "W burst for AW %h runs past AWLEN+1 = %0d without WLAST", owner.addr, owner.len + 1
              ));
      end
    end
    if (s_axi_wlast) begin
      w_done.push_back(w_open);
      w_open = null;
    end
  endfunction

  function automatic void match_writes();
    while (aw_waiting.size() > 0 && w_done.size() > 0) begin
      vtr_axi_txn txn;
      vtr_axi_txn beats;
      txn   = aw_waiting.pop_front();
      beats = w_done.pop_front();
      assert (beats.data.size() == txn.len + 1)
      else
        protocol_error($sformatf(
                       "AW %h has AWLEN+1 = %0d but WLAST came on beat %0d",
                       txn.addr,
                       txn.len + 1,
                       beats.data.size()
                       ));
      txn.data = beats.data;
      txn.strb = beats.strb;
      txn.resp = range_resp(txn.addr, txn.len + 1, 0);
      txn.due = due_cycle();
      txn.serial = serial++;
      b_queue[txn.id].push_back(txn);
      pending_writes++;
    end
  endfunction

  // The write lands when its B response is taken, so data is visible exactly
  // when the master may rely on it and a reset drops unanswered writes.
  function automatic void complete_b();
    vtr_axi_txn txn;
    txn = b_current;
    b_current = null;
    if (txn.resp == RESP_OKAY) begin
      foreach (txn.data[index]) begin
        bit [511:0] beat;
        longint unsigned beat_addr;
        beat_addr = (txn.addr >> 6) + 64'(index);
        beat = store.exists(beat_addr) ? store[beat_addr] : '0;
        for (int lane = 0; lane < BEAT_BYTES; lane++)
        if (txn.strb[index][lane]) beat[8*lane+:8] = txn.data[index][8*lane+:8];
        store[beat_addr] = beat;
        landed_cycle[beat_addr] = cycle;
        landed_mask[beat_addr] = txn.strb[index];
      end
    end else begin
      error_responses++;
    end
    txn.cycle = cycle;
    writes_done++;
    pending_writes--;
    if (log_writes) write_log.push_back(txn);
  endfunction

  function automatic void drive_b();
    int unsigned candidates[$];
    int unsigned id;
    if (!rng.percent(unsigned'(b_valid_percent))) begin
      s_axi_bvalid <= 1'b0;
      return;
    end
    for (int unsigned index = 0; index < IDS; index++)
    if (b_queue[index].size() > 0 && b_queue[index][0].due <= cycle) candidates.push_back(index);
    if (candidates.size() == 0) begin
      s_axi_bvalid <= 1'b0;
      return;
    end
    id = candidates[rng.below(candidates.size())];
    b_current = b_queue[id].pop_front();
    note_order(b_current.serial);
    s_axi_bvalid <= 1'b1;
    s_axi_bid <= ID_W'(id);
    s_axi_bresp <= b_current.resp;
  endfunction

  // ==========================================================================
  // READ CHANNELS
  // ==========================================================================

  function automatic void accept_ar();
    vtr_axi_txn txn = new();
    txn.id = 32'(s_axi_arid);
    txn.addr = 64'(s_axi_araddr);
    txn.len = int'(s_axi_arlen);
    txn.accepted = cycle;
    check_address("AR", txn.addr, s_axi_arlen, s_axi_arsize, s_axi_arburst, MAX_READ_BEATS);
    if (UNIQUE_READ_IDS) begin
      assert (!reads_in_flight[txn.id])
      else protocol_error($sformatf("ARID %0d reused while its read is in flight", txn.id));
    end
    reads_in_flight[txn.id] = 1'b1;
    txn.resp = range_resp(txn.addr, txn.len + 1, 1);
    txn.due = due_cycle();
    txn.serial = serial++;
    txn.beat = 0;
    r_queue[txn.id].push_back(txn);
    pending_reads++;
    if (pending_reads > peak_reads) peak_reads = pending_reads;
  endfunction

  function automatic void complete_r();
    r_current.beat++;
    if (r_current.beat > r_current.len) begin
      void'(r_queue[r_current.id].pop_front());
      if (r_queue[r_current.id].size() == 0) reads_in_flight[r_current.id] = 1'b0;
      if (r_current.resp != RESP_OKAY) error_responses++;
      reads_done++;
      pending_reads--;
      r_current = null;
    end
  endfunction

  function automatic void drive_r();
    vtr_axi_txn txn;
    longint unsigned beat_addr;
    if (!rng.percent(unsigned'(r_valid_percent))) begin
      s_axi_rvalid <= 1'b0;
      return;
    end

    // Keep a burst together unless interleaving is on
    if (r_current != null && !interleave) begin
      txn = r_current;
    end else begin
      int unsigned candidates[$];
      for (int unsigned index = 0; index < IDS; index++)
      if (r_queue[index].size() > 0 && r_queue[index][0].due <= cycle) candidates.push_back(index);
      if (candidates.size() == 0) begin
        s_axi_rvalid <= 1'b0;
        return;
      end
      txn = r_queue[candidates[rng.below(candidates.size())]][0];
    end
    if (txn.beat == 0) note_order(txn.serial);
    r_current = txn;
    beat_addr = (txn.addr >> 6) + 64'(txn.beat);
    s_axi_rvalid <= 1'b1;
    s_axi_rid <= ID_W'(txn.id);
    s_axi_rdata <= store.exists(beat_addr) ? store[beat_addr] : '0;
    s_axi_rresp <= txn.resp;
    s_axi_rlast <= txn.beat == txn.len;
  endfunction

  // ==========================================================================
  // CLOCKED PROCESS
  // ==========================================================================

  // Settings written mid-traffic by the bench take effect here, and a reset
  // abandons every transfer in flight while the contents stay.
  always @(posedge clk) begin
    cycle++;
    if (rst) begin
      if (pending_writes != 0 || pending_reads != 0 || aw_waiting.size() != 0 || w_open != null)
        resets_seen++;
      aw_waiting.delete();
      w_done.delete();
      w_open = null;
      for (int index = 0; index < IDS; index++) begin
        b_queue[index].delete();
        r_queue[index].delete();
        reads_in_flight[index] = 1'b0;
      end
      b_current = null;
      r_current = null;
      pending_writes = 0;
      pending_reads = 0;
      s_axi_awready <= 1'b0;
      s_axi_wready  <= 1'b0;
      s_axi_arready <= 1'b0;
      s_axi_bvalid  <= 1'b0;
      s_axi_rvalid  <= 1'b0;
      s_axi_rlast   <= 1'b0;
    end else begin
      if (s_axi_awvalid && s_axi_awready) accept_aw();
      if (s_axi_wvalid && s_axi_wready) accept_w();
      if (s_axi_arvalid && s_axi_arready) accept_ar();
      if (s_axi_bvalid && s_axi_bready) complete_b();
      if (s_axi_rvalid && s_axi_rready) complete_r();
      match_writes();
      if (!s_axi_bvalid || s_axi_bready) drive_b();
      if (!s_axi_rvalid || s_axi_rready) drive_r();
      s_axi_awready <= rng.percent(unsigned'(aw_ready_percent));
      s_axi_wready  <= rng.percent(unsigned'(w_ready_percent));
      s_axi_arready <= rng.percent(unsigned'(ar_ready_percent));
    end
  end

  // ==========================================================================
  // ASSERTIONS ON THE MASTER
  // ==========================================================================

  property p_stable_aw;
    @(posedge clk) disable iff (rst) !rst && s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid && $stable(
        s_axi_awid
    ) && $stable(
        s_axi_awaddr
    ) && $stable(
        s_axi_awlen
    );
  endproperty
  property p_stable_w;
    @(posedge clk) disable iff (rst) !rst && s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid && $stable(
        s_axi_wdata
    ) && $stable(
        s_axi_wstrb
    ) && $stable(
        s_axi_wlast
    );
  endproperty
  property p_stable_ar;
    @(posedge clk) disable iff (rst) !rst && s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid && $stable(
        s_axi_arid
    ) && $stable(
        s_axi_araddr
    ) && $stable(
        s_axi_arlen
    );
  endproperty
  property p_known_valid;
    @(posedge clk) disable iff (rst) !$isunknown(
        {s_axi_awvalid, s_axi_wvalid, s_axi_arvalid, s_axi_bready, s_axi_rready}
    );
  endproperty

  a_stable_aw :
  assert property (p_stable_aw)
  else $error("%m: AWVALID dropped or AW changed before AWREADY");
  a_stable_w :
  assert property (p_stable_w)
  else $error("%m: WVALID dropped or W changed before WREADY");
  a_stable_ar :
  assert property (p_stable_ar)
  else $error("%m: ARVALID dropped or AR changed before ARREADY");
  a_known_valid :
  assert property (p_known_valid)
  else $error("%m: a valid or ready from the master is unknown");

endmodule
