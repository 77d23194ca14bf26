// Transaction-level reference model of two connected instances.
package vtr_model_pkg;
  import vtr_dv_pkg::*;

  // ==========================================================================
  // CONSTANTS OF THE SPECIFICATION
  // ==========================================================================

  localparam int PSN_MOD = 1 << 24;
  localparam int WINDOW = 64;

  localparam bit [7:0] DESC_SEND = 8'h01;
  localparam bit [7:0] DESC_WRITE = 8'h02;
  localparam bit [7:0] DESC_READ = 8'h03;
  localparam bit [7:0] CQE_RECV = 8'h81;

  localparam bit [7:0] ST_SUCCESS = 8'h00;
  localparam bit [7:0] ST_LOCAL_ACCESS = 8'h01;
  localparam bit [7:0] ST_REMOTE_ACCESS = 8'h02;
  localparam bit [7:0] ST_REMOTE_INVALID = 8'h03;
  localparam bit [7:0] ST_RETRY_EXCEEDED = 8'h04;
  localparam bit [7:0] ST_FLUSHED = 8'h05;
  localparam bit [7:0] ST_HOST_ERROR = 8'h06;
  localparam bit [7:0] ST_LENGTH = 8'h07;

  localparam int RIGHT_LOCAL_READ = 0;
  localparam int RIGHT_LOCAL_WRITE = 1;
  localparam int RIGHT_REMOTE_READ = 2;
  localparam int RIGHT_REMOTE_WRITE = 3;

  localparam int SDESC_BYTES = 64;
  localparam int RDESC_BYTES = 32;
  localparam int CQE_BYTES = 32;

  function automatic int mtu_bytes(int code);
    return 1024 << code;
  endfunction

  function automatic int page_shift(int code);
    return code == 0 ? 12 : code == 1 ? 16 : 21;
  endfunction

  function automatic int psn_diff(bit [23:0] later, bit [23:0] earlier);
    bit [23:0] difference;
    difference = later - earlier;
    return int'(difference);
  endfunction

  // A message of length L takes max(1, ceil(L / MTU)) packets
  function automatic int packet_count(int length, int mtu);
    if (length <= 0) return 1;
    return (length + mtu - 1) / mtu;
  endfunction

  // Settings of one connection between instance A and instance B
  typedef struct {
    int index_a;
    int index_b;
    bit ipv6;
    int mtu_code;
    bit wait_mode;
    int sq_log;
    int rq_log;
    int cq_a;
    int cq_b;
    bit [15:0] pd_a;
    bit [15:0] pd_b;
    bit [23:0] psn_a;  // A's initial send PSN
    bit [23:0] psn_b;
    int rto;
    bit [31:0] peak;
    bit [31:0] average;
    bit [31:0] burst;
  } conn_cfg_t;

  // ==========================================================================
  // CHECK SPANS
  // ==========================================================================

  // Bytes that must be in one instance's host memory, landed before a cycle.
  // The model returns these and the bench compares them with its memory.
  class vtr_span;
    int end_index;
    longint unsigned pa;
    byte unsigned bytes[$];
    longint deadline;  // the beat must have landed before this cycle, or -1
    string what;
  endclass

  // ==========================================================================
  // REGIONS
  // ==========================================================================

  class vtr_region;
    int index;
    bit [31:0] key;
    bit [15:0] pd;
    bit [3:0] rights;
    int page_code;
    longint unsigned base;
    longint unsigned length;
    longint unsigned table_pa;
    longint unsigned pages[$];  // physical address of each page, in order
    bit valid;

    function int shift();
      return page_shift(page_code);
    endfunction

    function longint unsigned translate(longint unsigned va);
      longint unsigned page;
      longint unsigned mask;
      page = (va >> shift()) - (base >> shift());
      mask = (64'h1 << shift()) - 1;
      if (page >= pages.size()) return 64'hFFFF_FFFF_FFFF_FFFF;
      return pages[page] | (va & mask);
    endfunction

    // Access check of the interface rules, by right number
    function bit allows(bit [31:0] access_key, bit [15:0] access_pd, longint unsigned va,
                        longint unsigned count, int right);
      if (count == 0) return 1;
      if (!valid || access_key != key || access_pd != pd || !rights[right]) return 0;
      if (va < base || va + count > base + length || va + count < va) return 0;
      return 1;
    endfunction
  endclass

  // ==========================================================================
  // COMPLETION QUEUES
  // ==========================================================================

  class vtr_cqe;
    bit [63:0] wr_id;
    int byte_count;
    int conn;
    int ring_index;
    bit [7:0] opcode;
    bit [7:0] status;
    bit phase;

    function string image();
      return $sformatf(
          "wr_id %h bytes %0d conn %0d index %0d opcode %h status %0d",
          wr_id,
          byte_count,
          conn,
          ring_index,
          opcode,
          status
      );
    endfunction
  endclass

  function automatic vtr_cqe decode_cqe(bit [255:0] raw);
    vtr_cqe cqe = new();
    cqe.wr_id = raw[63:0];
    cqe.byte_count = int'(raw[95:64]);
    cqe.conn = int'(raw[127:96]);
    cqe.ring_index = int'(raw[159:128]);
    cqe.opcode = raw[167:160];
    cqe.status = raw[175:168];
    cqe.phase = raw[191];
    return cqe;
  endfunction

  class vtr_cq;
    int number;
    int log_size;
    longint unsigned base;
    int vector;
    int moderation_count;
    int moderation_time;
    int produced;  // CQEs seen, the producer count
    int consumed;  // consumer index given by the last doorbell
    bit armed;
    int since_arm;
    bit in_error;
    int overflows;

    function int size();
      return 1 << log_size;
    endfunction
  endclass

  // ==========================================================================
  // WORK
  // ==========================================================================

  class vtr_recv;
    int ring_index;
    bit [63:0] wr_id;
    longint unsigned va;
    bit [31:0] key;
    int length;
    bit flushed;  // completes with FLUSHED whatever arrives
  endclass

  // One send queue descriptor and what it must do at both ends
  class vtr_msg;
    int end_index;
    int conn;
    int ring_index;
    bit [7:0] opcode;
    int length;
    bit [63:0] wr_id;
    bit signaled;
    longint unsigned lva;
    bit [31:0] lkey;
    bit [31:0] rkey;
    longint unsigned rva;
    int seq_number;  // receive sequence of a SEND, read sequence of a READ
    byte unsigned data[$];  // bytes the message carries, taken when it is posted
    bit [7:0] status;  // the completion status it must get
    bit expect_cqe;
    bit done;
    bit transfers;  // its bytes reach the destination
    vtr_recv landing;  // the receive descriptor a SEND consumes

    function bit needs_cqe();
      return signaled || status != ST_SUCCESS;
    endfunction
  endclass

  // What the wire showed for one PSN of one direction
  class vtr_packet;
    bit [7:0] opcode;
    bit [7:0] flags;
    bit [31:0] msg_id;
    bit [31:0] offset;
    bit [31:0] msg_len;
    int payload_length;
    vtr_msg msg;  // the message it belongs to, when known
    int sent;  // transmissions seen
  endclass

  // One end of a connection
  class vtr_conn;
    int end_index;
    int index;
    bit [7:0] generation;
    bit ipv6;
    int mtu_code;
    bit wait_mode;
    bit [23:0] local_number;
    bit [23:0] remote_number;
    bit [47:0] remote_mac;
    bit [127:0] remote_ip;
    bit [15:0] sport;
    bit [15:0] pd;
    int send_cq;
    int recv_cq;
    int sq_log;
    int rq_log;
    longint unsigned sq_base;
    longint unsigned rq_base;
    bit [23:0] send_psn;  // initial send PSN
    bit [23:0] recv_psn;  // initial receive PSN
    vtr_conn peer;

    // Posting
    int sq_producer;
    int rq_producer;
    int send_sequence;
    int read_sequence;
    vtr_msg posted[$];  // send queue in posting order, until completed
    vtr_recv receives[$];  // receive queue in posting order, until completed
    vtr_msg sends_in[$];  // the peer's SENDs in receive sequence order, until completed
    vtr_msg reads_out[$];  // READs by read sequence
    bit in_error;
    bit [7:0] error_cause;
    int rto;  // programmed RTO in ticks
    bit failing;  // will enter error with error_cause at a point the bench cannot tell
    bit failed;

    // Wire, for the direction this end sends
    vtr_packet packets[int];  // by PSN
    int next_primary;  // index into the send queue of the next message to start on the wire
    vtr_msg current;  // message whose packets are on the wire
    bit [23:0] highest_psn;
    bit any_sent;
    bit [23:0] acked;  // last cumulative PSN seen from the peer
    bit any_ack;
    int acks_seen;
    int naks_seen[4];
    int data_frames;
    int retransmissions;

    function int mtu();
      return mtu_bytes(mtu_code);
    endfunction
  endclass

  // ==========================================================================
  // ONE INSTANCE
  // ==========================================================================

  class vtr_end;
    int index;
    bit [47:0] mac;
    bit [31:0] ip4;
    bit [127:0] ip6;
    bit [15:0] udp_port;
    vtr_region regions[int];
    vtr_cq cqs[int];
    vtr_conn conns[int];  // by connection index
    bit retired[bit [23:0]];  // remote numbers of destroyed connections
    int retired_frames;
    bit [63:0] vector_addr[64];
    bit [31:0] vector_data[64];
    bit vector_masked[64];
    int interrupts_due[64];
    int interrupts_seen[64];
    // Expected bytes of host memory, by 64-byte beat of physical address
    bit [511:0] image_data[longint unsigned];
    bit [63:0] image_mask[longint unsigned];

    function void image_set(longint unsigned pa, bit [7:0] value);
      bit [511:0] data;
      bit [ 63:0] mask;
      data = image_data.exists(pa >> 6) ? image_data[pa>>6] : '0;
      mask = image_mask.exists(pa >> 6) ? image_mask[pa>>6] : '0;
      data[8*pa[5:0]+:8] = value;
      mask[pa[5:0]] = 1'b1;
      image_data[pa>>6] = data;
      image_mask[pa>>6] = mask;
    endfunction

    function bit image_has(longint unsigned pa);
      bit [63:0] mask;
      if (!image_mask.exists(pa >> 6)) return 0;
      mask = image_mask[pa>>6];
      return mask[pa[5:0]];
    endfunction

    function bit [7:0] image_get(longint unsigned pa);
      bit [511:0] data;
      if (!image_has(pa)) return 8'h00;
      data = image_data[pa>>6];
      return data[8*pa[5:0]+:8];
    endfunction

    function void image_forget(longint unsigned pa);
      bit [63:0] mask;
      if (!image_mask.exists(pa >> 6)) return;
      mask = image_mask[pa>>6];
      mask[pa[5:0]] = 1'b0;
      image_mask[pa>>6] = mask;
    endfunction

    function new(int end_index);
      index = end_index;
      udp_port = 16'h12B8;
      for (int vector = 0; vector < 64; vector++) vector_masked[vector] = 1;
    endfunction

    function vtr_conn conn_by_local(bit [23:0] number);
      foreach (conns[index]) if (conns[index].local_number == number) return conns[index];
      return null;
    endfunction

    function vtr_conn conn_by_remote(bit [23:0] number);
      foreach (conns[index]) if (conns[index].remote_number == number) return conns[index];
      return null;
    endfunction

    function vtr_region region_of(bit [31:0] key);
      if (!regions.exists(int'(key[9:0]))) return null;
      return regions[int'(key[9:0])];
    endfunction

    function bit check(bit [31:0] key, bit [15:0] pd, longint unsigned va, longint unsigned count,
                       int right);
      vtr_region region;
      if (count == 0) return 1;
      region = region_of(key);
      if (region == null) return 0;
      return region.allows(key, pd, va, count, right);
    endfunction

    // Expected bytes at a virtual range, split at page boundaries
    function void expect_bytes(bit [31:0] key, longint unsigned va, byte unsigned bytes[$]);
      vtr_region region;
      region = region_of(key);
      if (region == null) return;
      foreach (bytes[offset]) image_set(region.translate(va + 64'(offset)), bytes[offset]);
    endfunction

    function void read_image(bit [31:0] key, longint unsigned va, int count,
                             output byte unsigned bytes[$]);
      vtr_region region;
      longint unsigned pa;
      bytes.delete();
      region = region_of(key);
      for (int offset = 0; offset < count; offset++) begin
        pa = region == null ? 64'h0 : region.translate(va + 64'(offset));
        bytes.push_back(image_get(pa));
      end
    endfunction

    // A span list covering a virtual range, each piece within one page
    function void spans(bit [31:0] key, longint unsigned va, byte unsigned bytes[$],
                        longint deadline, string what, ref vtr_span list[$]);
      vtr_region region;
      vtr_span span;
      longint unsigned last_page;
      region = region_of(key);
      if (region == null) return;
      span = null;
      foreach (bytes[offset]) begin
        longint unsigned pa;
        pa = region.translate(va + 64'(offset));
        if (span == null || pa != span.pa + 64'(span.bytes.size())) begin
          span = new();
          span.end_index = index;
          span.pa = pa;
          span.deadline = deadline;
          span.what = what;
          list.push_back(span);
        end
        span.bytes.push_back(bytes[offset]);
      end
    endfunction

    // Physical 4 KiB frames that placement may write: regions with a write right
    bit write_frames[longint unsigned];

    function bit writable(longint unsigned pa);
      return write_frames.exists(pa >> 12);
    endfunction
  endclass

  // ==========================================================================
  // THE MODEL
  // ==========================================================================

  class vtr_model;
    vtr_end ends[2];
    string errors[$];
    int cqes_checked;
    int frames_checked;
    int acks_checked;
    bit strict_interrupts = 1;

    function new();
      ends[0] = new(0);
      ends[1] = new(1);
    endfunction

    bit faults_expected;  // a self-test is provoking faults on purpose
    bit verbose;  // print every CQE and message start, for triage

    function void fail(string message);
      errors.push_back(message);
      if (faults_expected) $display("model caught: %s", message);
      else $display("FAIL model: %s", message);
    endfunction

    // ------------------------------------------------------------------------
    // SETUP
    // ------------------------------------------------------------------------

    function void add_region(int end_index, vtr_region region);
      region.valid = 1;
      ends[end_index].regions[region.index] = region;
      if (region.rights[RIGHT_LOCAL_WRITE] || region.rights[RIGHT_REMOTE_WRITE])
        foreach (region.pages[page])
        for (longint unsigned frame = 0; frame < (64'h1 << (region.shift() - 12)); frame++)
        ends[end_index].write_frames[(region.pages[page]>>12)+frame] = 1;
    endfunction

    function void remove_region(int end_index, int index);
      vtr_region region;
      if (!ends[end_index].regions.exists(index)) return;
      region = ends[end_index].regions[index];
      region.valid = 0;
      foreach (region.pages[page])
      for (longint unsigned frame = 0; frame < (64'h1 << (region.shift() - 12)); frame++)
      ends[end_index].write_frames.delete((region.pages[page] >> 12) + frame);
    endfunction

    function void add_cq(int end_index, vtr_cq cq);
      ends[end_index].cqs[cq.number] = cq;
    endfunction

    function void add_conn(vtr_conn here, vtr_conn there);
      here.peer = there;
      there.peer = here;
      ends[here.end_index].conns[here.index] = here;
      ends[there.end_index].conns[there.index] = there;
    endfunction

    // A destroyed connection may still finish the frame it had on the stream
    function void remove_conn(int end_index, int index);
      if (ends[end_index].conns.exists(index))
        ends[end_index].retired[ends[end_index].conns[index].remote_number] = 1;
      ends[end_index].conns.delete(index);
    endfunction

    // A reset clears every object of the instance. Its peers' connections
    // will time out, at a point the bench cannot tell.
    function void reset_end(int end_index);
      vtr_end fresh;
      foreach (ends[end_index].conns[index]) begin
        vtr_conn conn;
        conn = ends[end_index].conns[index];
        if (conn.peer != null) expect_failure(conn.peer, ST_RETRY_EXCEEDED);

        // Its own messages stop wherever they were
        foreach (conn.posted[position]) begin
          vtr_msg msg;
          msg = conn.posted[position];
          if (msg.opcode == DESC_WRITE)
            forget_bytes(conn.peer.end_index, msg.rkey, msg.rva, msg.length);
          if (msg.opcode == DESC_READ) forget_bytes(end_index, msg.lkey, msg.lva, msg.length);
          if (msg.opcode == DESC_SEND && msg.landing != null)
            forget_bytes(conn.peer.end_index, msg.rkey, msg.rva, msg.length);
        end
      end
      fresh = new(end_index);
      fresh.image_data = ends[end_index].image_data;
      fresh.image_mask = ends[end_index].image_mask;
      ends[end_index] = fresh;
    endfunction

    // Every message of the connection from now on may complete with success
    // until one completes with the cause; those after it are flushed. Their
    // destination bytes are forgotten, because the point is not known.
    function void expect_failure(vtr_conn conn, bit [7:0] cause);
      conn.failing = 1;
      conn.error_cause = cause;
      foreach (conn.posted[position]) begin
        vtr_msg msg;
        msg = conn.posted[position];
        msg.signaled = 1;
        if (msg.opcode == DESC_WRITE)
          forget_bytes(conn.peer.end_index, msg.rkey, msg.rva, msg.length);
        if (msg.opcode == DESC_READ) forget_bytes(conn.end_index, msg.lkey, msg.lva, msg.length);
        if (msg.opcode == DESC_SEND && msg.landing != null)
          forget_bytes(conn.peer.end_index, msg.rkey, msg.rva, msg.length);
      end
    endfunction

    // Messages raised while a vector was masked are sent once when it is unmasked
    function void set_vector(int end_index, int vector, bit [63:0] addr, bit [31:0] data,
                             bit masked);
      if (!masked && ends[end_index].vector_masked[vector] && ends[end_index].interrupts_due[vector] > 1)
        ends[end_index].interrupts_due[vector] = 1;
      ends[end_index].vector_addr[vector]   = addr;
      ends[end_index].vector_data[vector]   = data;
      ends[end_index].vector_masked[vector] = masked;
    endfunction

    // ------------------------------------------------------------------------
    // POSTING
    // ------------------------------------------------------------------------

    function vtr_cqe make_cqe(vtr_conn conn, bit [63:0] wr_id, int byte_count, int ring_index,
                              bit [7:0] opcode, bit [7:0] status);
      vtr_cqe cqe = new();
      cqe.wr_id = wr_id;
      cqe.byte_count = byte_count;
      cqe.conn = conn.index;
      cqe.ring_index = ring_index & 16'hFFFF;
      cqe.opcode = opcode;
      cqe.status = status;
      return cqe;
    endfunction

    // Records a posted send descriptor and predicts its effect. The source
    // bytes are taken from the model's image now, so the bench must leave
    // them alone until the message completes.
    function vtr_msg post_send(vtr_conn conn, bit [7:0] opcode, int length, bit [63:0] wr_id,
                               bit signaled, longint unsigned lva, bit [31:0] lkey,
                               longint unsigned rva, bit [31:0] rkey);
      vtr_msg msg = new();
      vtr_end here;
      vtr_end there;
      here = ends[conn.end_index];
      there = ends[conn.peer.end_index];
      msg.end_index = conn.end_index;
      msg.conn = conn.index;
      msg.ring_index = conn.sq_producer;
      msg.opcode = opcode;
      msg.length = length;
      msg.wr_id = wr_id;
      msg.signaled = signaled;
      msg.lva = lva;
      msg.lkey = lkey;
      msg.rva = rva;
      msg.rkey = rkey;
      msg.status = ST_SUCCESS;
      msg.transfers = 1;
      conn.sq_producer = (conn.sq_producer + 1) & 16'hFFFF;
      if (opcode == DESC_READ) begin
        msg.seq_number = conn.read_sequence;
        conn.read_sequence = (conn.read_sequence + 1) & 16'hFFFF;
        there.read_image(rkey, rva, length, msg.data);
        conn.reads_out.push_back(msg);
      end else begin
        here.read_image(lkey, lva, length, msg.data);
        if (opcode == DESC_SEND) begin
          msg.seq_number = conn.send_sequence;
          conn.send_sequence = (conn.send_sequence + 1) & 16'hFFFF;
          conn.peer.sends_in.push_back(msg);
        end
      end
      conn.posted.push_back(msg);
      if (conn.in_error) begin
        msg.status = ST_FLUSHED;
        msg.transfers = 0;
      end
      return msg;
    endfunction

    function vtr_recv post_recv(vtr_conn conn, bit [63:0] wr_id, longint unsigned va,
                                bit [31:0] key, int length);
      vtr_recv recv = new();
      recv.ring_index = conn.rq_producer;
      recv.wr_id = wr_id;
      recv.va = va;
      recv.key = key;
      recv.length = length;
      conn.rq_producer = (conn.rq_producer + 1) & 16'hFFFF;
      conn.receives.push_back(recv);
      return recv;
    endfunction

    // The bench calls this once it has rung every doorbell of a batch. It
    // turns the posted work into expected bytes. Completions are matched as
    // they come, against the posted work in ring order.
    function void settle(vtr_conn conn);
      vtr_end here;
      here = ends[conn.end_index];
      foreach (conn.posted[position]) begin
        vtr_msg msg;
        msg = conn.posted[position];
        if (msg.expect_cqe || msg.done) continue;
        msg.expect_cqe = 1;
        if (msg.status == ST_SUCCESS && msg.transfers && !conn.failing) begin
          if (msg.opcode == DESC_WRITE)
            ends[conn.peer.end_index].expect_bytes(msg.rkey, msg.rva, msg.data);
          if (msg.opcode == DESC_READ) here.expect_bytes(msg.lkey, msg.lva, msg.data);
        end
      end

      // SENDs of the peer meet receive descriptors in sequence order
      foreach (conn.sends_in[position]) begin
        vtr_msg msg;
        msg = conn.sends_in[position];
        if (msg.landing != null || msg.status != ST_SUCCESS || !msg.transfers) continue;
        foreach (conn.receives[slot]) begin
          if (conn.receives[slot].ring_index != msg.seq_number || conn.receives[slot].flushed)
            continue;
          msg.landing = conn.receives[slot];
          msg.rva = msg.landing.va;
          msg.rkey = msg.landing.key;
          if (msg.status == ST_SUCCESS && msg.transfers) begin
            if (msg.length > msg.landing.length)
              fail($sformatf(
                   "bench posted a SEND of %0d bytes to a %0d-byte buffer without an error expectation",
                   msg.length,
                   msg.landing.length
                   ));
            else here.expect_bytes(msg.rkey, msg.rva, msg.data);
          end
          break;
        end
      end
    endfunction

    // Bytes whose final value the model cannot tell, such as the part of a
    // faulted message placed before its fault
    function void forget_bytes(int end_index, bit [31:0] key, longint unsigned va, int count);
      vtr_region region;
      region = ends[end_index].region_of(key);
      if (region == null) return;
      for (int offset = 0; offset < count; offset++)
      ends[end_index].image_forget(region.translate(va + 64'(offset)));
    endfunction

    // The connection enters error at the send descriptor holding ring index
    // first: it completes with cause, every other open or later descriptor
    // of the end, send and receive, with FLUSHED.
    function void expect_error(vtr_conn conn, int first, bit [7:0] cause);
      bit found;
      found = 0;
      conn.in_error = 1;
      conn.error_cause = cause;
      foreach (conn.posted[position]) begin
        vtr_msg msg;
        msg = conn.posted[position];
        if (msg.ring_index == first) begin
          msg.status = cause;
          found = 1;
        end else if (found || first < 0) begin
          msg.status = ST_FLUSHED;
        end
        if (msg.status != ST_SUCCESS) msg.transfers = 0;
      end
      foreach (conn.receives[slot]) begin
        vtr_msg landed;
        landed = null;
        foreach (conn.sends_in[position])
        if (conn.sends_in[position].landing == conn.receives[slot])
          landed = conn.sends_in[position];
        if (landed == null || landed.status != ST_SUCCESS) conn.receives[slot].flushed = 1;
      end
    endfunction

    // ------------------------------------------------------------------------
    // COMPLETIONS
    // ------------------------------------------------------------------------

    // A CQE write seen at one end. Returns the spans that must already be
    // in host memory when the CQE was issued.
    function void observe_cqe(int end_index, longint unsigned pa, bit [255:0] raw, longint issued,
                              ref vtr_span checks[$]);
      vtr_end here;
      vtr_cq cq;
      vtr_cqe seen;
      vtr_cqe expected;
      vtr_conn conn;
      int slot;
      bit found;
      here  = ends[end_index];
      found = 0;
      foreach (here.cqs[number]) begin
        if (pa >= here.cqs[number].base && pa < here.cqs[number].base + 64'(here.cqs[number].size() * CQE_BYTES)) begin
          cq = here.cqs[number];
          found = 1;
        end
      end
      if (!found) begin
        fail($sformatf("end %0d: CQE write at %h outside every CQ", end_index, pa));
        return;
      end
      seen = decode_cqe(raw);
      cqes_checked++;
      if (verbose) $display("model: end %0d CQ %0d CQE %s", end_index, cq.number, seen.image());

      // Slot and phase follow the producer count
      slot = int'((pa - cq.base) / CQE_BYTES);
      if (slot != (cq.produced & (cq.size() - 1)))
        fail($sformatf(
             "end %0d CQ %0d: CQE in slot %0d, expected %0d",
             end_index,
             cq.number,
             slot,
             cq.produced & (cq.size() - 1)
             ));
      if (seen.phase != !((cq.produced >> cq.log_size) & 1))
        fail($sformatf(
             "end %0d CQ %0d: phase %0d at producer count %0d",
             end_index,
             cq.number,
             seen.phase,
             cq.produced
             ));
      if (raw[191:184] & 8'h7F || raw[183:176] != 0 || raw[255:192] != 0 || raw[159:144] != 0 || raw[127:108] != 0)
        fail($sformatf("end %0d CQ %0d: reserved CQE bits set", end_index, cq.number));
      if (cq.produced - cq.consumed >= cq.size())
        fail($sformatf("end %0d CQ %0d: CQE written over an unconsumed entry", end_index, cq.number
             ));
      cq.produced++;
      if (cq.armed) begin
        cq.since_arm++;
        if (cq.since_arm >= cq.moderation_count) begin
          cq.armed = 0;
          here.interrupts_due[cq.vector]++;
        end
      end

      // Match against the connection's posted work, in ring order
      if (!here.conns.exists(seen.conn)) begin
        fail($sformatf(
             "end %0d: CQE for unknown connection %0d: %s", end_index, seen.conn, seen.image()));
        return;
      end
      conn = here.conns[seen.conn];
      if (seen.opcode == CQE_RECV) begin
        vtr_recv recv;
        vtr_msg  msg;
        if (conn.recv_cq != cq.number)
          fail($sformatf("end %0d: receive CQE on CQ %0d", end_index, cq.number));
        if (conn.receives.size() == 0) begin
          fail($sformatf(
               "end %0d conn %0d: receive CQE with nothing posted: %s",
               end_index,
               conn.index,
               seen.image()
               ));
          return;
        end
        recv = conn.receives.pop_front();
        msg  = null;
        foreach (conn.sends_in[position])
        if (conn.sends_in[position].landing == recv) msg = conn.sends_in[position];
        if (conn.failing && seen.status == ST_FLUSHED) recv.flushed = 1;
        if (msg == null && !recv.flushed && !conn.in_error) begin
          fail($sformatf(
               "end %0d conn %0d: receive CQE deadline its SEND was posted: %s",
               end_index,
               conn.index,
               seen.image()
               ));
          return;
        end

        // A flushed receive has no message length, so its count is not checked
        if (msg == null || msg.status != ST_SUCCESS || recv.flushed) begin
          expected =
              make_cqe(conn, recv.wr_id, seen.byte_count, recv.ring_index, CQE_RECV, ST_FLUSHED);
        end else begin
          expected = make_cqe(conn, recv.wr_id, msg.length, recv.ring_index, CQE_RECV, ST_SUCCESS);
          if (seen.status == ST_SUCCESS)
            here.spans(msg.rkey, msg.rva, msg.data, issued, $sformatf(
                       "receive of wr_id %h", seen.wr_id), checks);
        end
        if (msg != null)
          foreach (conn.sends_in[position])
          if (conn.sends_in[position] == msg) begin
            conn.sends_in.delete(position);
            break;
          end
      end else begin
        vtr_msg msg;
        int position;
        if (conn.send_cq != cq.number)
          fail($sformatf("end %0d: send CQE on CQ %0d", end_index, cq.number));
        msg = null;
        position = 0;
        while (position < conn.posted.size()) begin
          if (conn.posted[position].needs_cqe()) begin
            msg = conn.posted[position];
            break;
          end
          position++;
        end
        if (msg == null) begin
          fail($sformatf(
               "end %0d conn %0d: unexpected send CQE %s", end_index, conn.index, seen.image()));
          return;
        end

        // Unsignaled messages before it completed without a CQE
        for (int skipped = 0; skipped <= position; skipped++) conn.posted[skipped].done = 1;
        for (int skipped = 0; skipped <= position; skipped++) void'(conn.posted.pop_front());
        if (conn.failing) begin
          if (!conn.failed && seen.status == conn.error_cause) begin
            conn.failed = 1;
            msg.status  = conn.error_cause;
          end else if (conn.failed) begin
            msg.status = ST_FLUSHED;
          end
        end
        expected = make_cqe(conn, msg.wr_id, msg.length, msg.ring_index, msg.opcode, msg.status);
        if (msg.status == ST_SUCCESS && seen.status == ST_SUCCESS) begin
          if (msg.opcode == DESC_READ)
            here.spans(msg.lkey, msg.lva, msg.data, issued, "READ sink", checks);
          else if (msg.opcode == DESC_WRITE)
            ends[conn.peer.end_index].spans(msg.rkey, msg.rva, msg.data, issued,
                                            "WRITE target at the peer", checks);
          else if (msg.landing != null)
            ends[conn.peer.end_index].spans(msg.rkey, msg.rva, msg.data, issued, "SEND at the peer",
                                            checks);
        end
      end
      if (seen.image() != expected.image())
        fail($sformatf(
             "end %0d conn %0d: CQE %s, expected %s",
             end_index,
             conn.index,
             seen.image(),
             expected.image()
             ));
    endfunction

    // Completions still owed: send descriptors that need a CQE, and receive
    // descriptors that a posted SEND or an error will complete
    function int owed(vtr_conn conn);
      int count = 0;
      foreach (conn.posted[position])
      if (conn.posted[position].expect_cqe && conn.posted[position].needs_cqe()) count++;
      foreach (conn.receives[slot]) begin
        bit bound;
        bound = conn.receives[slot].flushed || conn.in_error || conn.failing;
        foreach (conn.sends_in[position])
        if (conn.sends_in[position].landing == conn.receives[slot]) bound = 1;
        if (bound) count++;
      end
      return count;
    endfunction

    function int outstanding();
      int count = 0;
      foreach (ends[end_index])
      foreach (ends[end_index].conns[index]) count += owed(ends[end_index].conns[index]);
      return count;
    endfunction

    function bit quiet();
      return outstanding() == 0;
    endfunction

    function void report_outstanding();
      foreach (ends[end_index])
      foreach (ends[end_index].conns[index]) begin
        vtr_conn conn;
        conn = ends[end_index].conns[index];
        if (owed(conn) != 0)
          fail($sformatf(
               "end %0d conn %0d: %0d completions never came", end_index, conn.index, owed(conn)));
      end
    endfunction

    // ------------------------------------------------------------------------
    // INTERRUPTS
    // ------------------------------------------------------------------------

    function void arm_cq(int end_index, int number, int consumer);
      vtr_cq cq;
      if (!ends[end_index].cqs.exists(number)) return;
      cq = ends[end_index].cqs[number];
      cq.consumed = consumer;
      cq.armed = 1;
      cq.since_arm = 0;

      // CQEs already beyond the consumer index raise the message at once
      if (cq.produced - consumer > 0) begin
        cq.armed = 0;
        ends[end_index].interrupts_due[cq.vector]++;
      end
    endfunction

    function void consume_cq(int end_index, int number, int consumer);
      if (ends[end_index].cqs.exists(number)) ends[end_index].cqs[number].consumed = consumer;
    endfunction

    function void observe_interrupt(int end_index, longint unsigned addr, bit [511:0] data,
                                    bit [63:0] strobes);
      vtr_end here;
      bit matched;
      here = ends[end_index];
      matched = 0;
      for (int vector = 0; vector < 64; vector++) begin
        longint unsigned target;
        bit [63:0] lanes;
        target = here.vector_addr[vector];
        if ((target & ~64'h3F) != addr) continue;
        lanes = 64'hF << (target & 64'h3C);
        if (strobes != lanes || data[8*(target&64'h3F)+:32] != here.vector_data[vector]) continue;
        matched = 1;
        here.interrupts_seen[vector]++;
        if (here.vector_masked[vector])
          fail($sformatf("end %0d: interrupt on masked vector %0d", end_index, vector));
        if (strict_interrupts) begin
          if (here.interrupts_due[vector] == 0)
            fail($sformatf("end %0d: interrupt on vector %0d with none due", end_index, vector));
          else here.interrupts_due[vector]--;
        end
        break;
      end
      if (!matched)
        fail($sformatf("end %0d: interrupt write at %h matches no vector", end_index, addr));
    endfunction

    // ------------------------------------------------------------------------
    // WIRE
    // ------------------------------------------------------------------------

    // Checks one frame sent by end_index and returns the spans that an ACK
    // in it claims are placed at the sender of the ACK.
    function void observe_frame(int end_index, vtr_frame frame, ref vtr_span checks[$]);
      vtr_end here;
      vtr_conn conn;
      vtr_hdr_t header;
      vtr_parse_t verdict;
      int payload_offset;
      int payload_length;
      here = ends[end_index];
      frames_checked++;
      verdict = parse_frame(frame, header, payload_offset, payload_length);
      if (verdict != PARSE_OK) begin
        fail($sformatf(
             "end %0d sent a frame that fails its own checks: %s", end_index, verdict.name()));
        return;
      end

      // Addresses and ports
      if (header.src_mac != here.mac)
        fail($sformatf("end %0d: source MAC %h", end_index, header.src_mac));
      if (header.dport != here.udp_port)
        fail($sformatf("end %0d: UDP port %h", end_index, header.dport));
      conn = here.conn_by_remote(header.dconn);
      if (conn == null && here.retired.exists(header.dconn)) begin
        here.retired_frames++;
        return;
      end
      if (conn == null) begin
        fail($sformatf(
             "end %0d: frame for connection number %h, which no connection names",
             end_index,
             header.dconn
             ));
        return;
      end
      if (header.dst_mac != conn.remote_mac)
        fail($sformatf("end %0d conn %0d: destination MAC", end_index, conn.index));
      if (header.ipv6 != conn.ipv6)
        fail($sformatf("end %0d conn %0d: IP version", end_index, conn.index));
      if (header.sport != conn.sport)
        fail($sformatf("end %0d conn %0d: UDP source port", end_index, conn.index));
      if (header.ipv6 && (header.src_ip != here.ip6 || header.dst_ip != conn.remote_ip))
        fail($sformatf("end %0d conn %0d: IPv6 addresses", end_index, conn.index));
      if (!header.ipv6 && (header.src_ip[31:0] != here.ip4 || header.dst_ip[31:0] != conn.remote_ip[31:0]))
        fail($sformatf("end %0d conn %0d: IPv4 addresses", end_index, conn.index));

      if (header.opcode == OPC_ACK) observe_ack(conn, header, frame, checks);
      else observe_data(conn, header, frame, payload_offset, payload_length);
    endfunction

    function void observe_ack(vtr_conn conn, vtr_hdr_t header, vtr_frame frame,
                              ref vtr_span checks[$]);
      vtr_conn sender;
      int advance;
      acks_checked++;
      sender = conn.peer;  // the end whose PSNs this ACK covers
      if (header.ecn != ECN_NOT_ECT)
        fail($sformatf("end %0d: ACK frame not sent Not-ECT", conn.end_index));
      if (header.sack_base != header.psn)
        fail(
            $sformatf(
            "end %0d: SACK base %h with cumulative %h", conn.end_index, header.sack_base, header.psn
            ));
      if (header.sack_map[0]) fail($sformatf("end %0d: SACK bit 0 set", conn.end_index));
      if (header.flags[FLAG_SACK_VALID] != (header.sack_map != 0))
        fail($sformatf("end %0d: SACK_VALID does not match the bitmap", conn.end_index));
      if (header.syndrome > 3)
        fail($sformatf("end %0d: syndrome %0d", conn.end_index, header.syndrome));
      conn.naks_seen[header.syndrome[1:0]]++;

      // The cumulative PSN only moves forward and never passes what was sent
      if (conn.any_ack) begin
        advance = psn_diff(header.psn, conn.acked);
        if (advance >= PSN_MOD / 2)
          fail($sformatf(
               "end %0d conn %0d: cumulative PSN went back from %h to %h",
               conn.end_index,
               conn.index,
               conn.acked,
               header.psn
               ));
      end
      begin
        bit [23:0] next;
        bit [23:0] first;
        next = sender.any_sent ? sender.highest_psn + 24'd1 : sender.send_psn;
        advance = psn_diff(next, header.psn);
        if (advance >= PSN_MOD / 2) begin
          fail($sformatf(
               "end %0d conn %0d: ACK for %h beyond the next PSN to send, %h",
               conn.end_index,
               conn.index,
               header.psn,
               next
               ));
          return;
        end

        // Every PSN it covers must have its bytes in host memory
        first = conn.any_ack ? conn.acked : sender.send_psn;
        if (psn_diff(header.psn, first) <= 4 * WINDOW)
          for (bit [23:0] psn = first; psn != header.psn; psn++)
          placed(sender, psn, frame.cycle, checks);
        for (int bit_index = 1; bit_index < 64; bit_index++)
        if (header.sack_map[bit_index])
          placed(sender, header.psn + 24'(bit_index), frame.cycle, checks);
      end
      conn.acked   = header.psn;
      conn.any_ack = 1;
      conn.acks_seen++;
    endfunction

    // The destination bytes of one data packet, which an ACK says are placed
    function void placed(vtr_conn sender, bit [23:0] psn, longint deadline, ref vtr_span checks[$]);
      vtr_packet packet;
      vtr_msg msg;
      byte unsigned bytes[$];
      vtr_end receiver;
      int start;
      if (!sender.packets.exists(int'(psn))) begin
        fail($sformatf(
             "end %0d conn %0d: PSN %h acknowledged but never sent",
             sender.peer.end_index,
             sender.peer.index,
             psn
             ));
        return;
      end
      packet = sender.packets[int'(psn)];
      msg = packet.msg;
      if (msg == null || packet.payload_length == 0 || packet.opcode == OPC_READ_REQ) return;
      receiver = ends[sender.peer.end_index];
      start = int'(packet.offset);
      for (int index = 0; index < packet.payload_length; index++)
      bytes.push_back(msg.data[start+index]);
      if (packet.opcode == OPC_WRITE)
        receiver.spans(msg.rkey, msg.rva + 64'(packet.offset), bytes, deadline, $sformatf(
                       "WRITE PSN %h", psn), checks);
      else if (packet.opcode == OPC_READ_RESP)
        receiver.spans(msg.lkey, msg.lva + 64'(packet.offset), bytes, deadline, $sformatf(
                       "READ_RESPONSE PSN %h", psn), checks);
      else if (packet.opcode == OPC_SEND && msg.rkey != 0)
        receiver.spans(msg.rkey, msg.rva + 64'(packet.offset), bytes, deadline, $sformatf(
                       "SEND PSN %h", psn), checks);
    endfunction

    function void observe_data(vtr_conn conn, vtr_hdr_t header, vtr_frame frame, int payload_offset,
                               int payload_length);
      vtr_packet packet;
      vtr_packet first;
      vtr_msg msg;
      int mtu;
      int start;
      mtu = conn.mtu();
      conn.data_frames++;
      if (header.ecn != ECN_ECT0)
        fail($sformatf("end %0d conn %0d: data frame not ECT(0)", conn.end_index, conn.index));
      packet = new();
      packet.opcode = header.opcode;
      packet.flags = header.flags;
      packet.msg_id = header.msg_id;
      packet.offset = header.offset;
      packet.msg_len = header.msg_len;
      packet.payload_length = payload_length;

      // Segmentation
      if (header.flags[FLAG_FIRST] != (header.offset == 0))
        fail($sformatf(
             "end %0d conn %0d PSN %h: FIRST with offset %0d",
             conn.end_index,
             conn.index,
             header.psn,
             header.offset
             ));
      if (header.opcode != OPC_READ_REQ) begin
        if (payload_length > mtu || header.offset % mtu != 0)
          fail($sformatf(
               "end %0d conn %0d PSN %h: payload %0d at offset %0d with MTU %0d",
               conn.end_index,
               conn.index,
               header.psn,
               payload_length,
               header.offset,
               mtu
               ));
        if (header.flags[FLAG_LAST] != (header.offset + payload_length == header.msg_len))
          fail($sformatf(
               "end %0d conn %0d PSN %h: LAST disagrees with the length",
               conn.end_index,
               conn.index,
               header.psn
               ));
        if (!header.flags[FLAG_LAST] && payload_length != mtu)
          fail($sformatf(
               "end %0d conn %0d PSN %h: short packet inside a message",
               conn.end_index,
               conn.index,
               header.psn
               ));
      end
      if (header.flags[FLAG_LAST] && !header.flags[FLAG_ACK_REQ])
        fail($sformatf(
             "end %0d conn %0d PSN %h: last packet without ACK_REQ",
             conn.end_index,
             conn.index,
             header.psn
             ));

      // A retransmission repeats the first transmission of its PSN
      if (conn.packets.exists(int'(header.psn))) begin
        first = conn.packets[int'(header.psn)];
        first.sent++;
        conn.retransmissions++;
        if (!header.flags[FLAG_ACK_REQ])
          fail($sformatf(
               "end %0d conn %0d PSN %h: retransmission without ACK_REQ",
               conn.end_index,
               conn.index,
               header.psn
               ));
        if (first.opcode != packet.opcode || first.msg_id != packet.msg_id || first.offset != packet.offset ||
            first.msg_len != packet.msg_len || first.payload_length != packet.payload_length)
          fail($sformatf(
               "end %0d conn %0d PSN %h: retransmission differs from the first transmission",
               conn.end_index,
               conn.index,
               header.psn
               ));
        msg = first.msg;
      end else begin
        // A new PSN follows the highest one sent
        if (conn.any_sent && header.psn != 24'(conn.highest_psn + 24'd1))
          fail($sformatf(
               "end %0d conn %0d: new PSN %h after %h",
               conn.end_index,
               conn.index,
               header.psn,
               conn.highest_psn
               ));
        if (!conn.any_sent && header.psn != conn.send_psn)
          fail($sformatf(
               "end %0d conn %0d: first PSN %h, programmed %h",
               conn.end_index,
               conn.index,
               header.psn,
               conn.send_psn
               ));
        conn.highest_psn = header.psn;
        conn.any_sent = 1;
        packet.sent = 1;
        msg = bind_message(conn, header);
        packet.msg = msg;
        conn.packets[int'(header.psn)] = packet;
      end
      if (msg == null) return;

      // Fields and payload against the message
      check_message_fields(conn, header, msg);
      if (header.opcode == OPC_READ_REQ && (frame.get32(
              payload_offset
          ) != msg.lkey || frame.get64(
              payload_offset + 8
          ) != msg.lva))
        fail($sformatf(
             "end %0d conn %0d PSN %h: READ_REQUEST sink key or address",
             conn.end_index,
             conn.index,
             header.psn
             ));
      start = int'(header.offset);
      if (header.opcode != OPC_READ_REQ)
        for (int index = 0; index < payload_length; index++) begin
          if (start + index >= msg.data.size() || frame.get8(
                  payload_offset + index
              ) != msg.data[start+index]) begin
            fail($sformatf(
                 "end %0d conn %0d PSN %h: payload byte %0d differs from host memory",
                 conn.end_index,
                 conn.index,
                 header.psn,
                 int'(header.offset) + index
                 ));
            break;
          end
        end
    endfunction

    // Finds the message a new packet belongs to. Primary messages go out in
    // posting order, whole; a READ_RESPONSE names its read sequence.
    function vtr_msg bind_message(vtr_conn conn, vtr_hdr_t header);
      vtr_msg msg;
      if (header.opcode == OPC_READ_RESP) begin
        foreach (conn.peer.reads_out[index])
        if (conn.peer.reads_out[index].seq_number == int'(header.msg_id[15:0]))
          return conn.peer.reads_out[index];
        fail($sformatf(
             "end %0d conn %0d: READ_RESPONSE for read seq_number %0d, which was never posted",
             conn.end_index,
             conn.index,
             header.msg_id
             ));
        return null;
      end
      if (header.offset != 0) begin
        if (conn.current == null)
          fail($sformatf(
               "end %0d conn %0d: packet at offset %0d with no message started",
               conn.end_index,
               conn.index,
               header.offset
               ));
        return conn.current;
      end
      msg = null;
      foreach (conn.posted[index]) begin
        if (conn.posted[index].ring_index == conn.next_primary) begin
          msg = conn.posted[index];
          break;
        end
      end
      if (msg == null) begin
        fail($sformatf(
             "end %0d conn %0d: message starts with no descriptor posted at ring index %0d",
             conn.end_index,
             conn.index,
             conn.next_primary
             ));
        return null;
      end
      if (verbose)
        $display(
            "model: end %0d conn %0d PSN %h starts ring index %0d",
            conn.end_index,
            conn.index,
            header.psn,
            conn.next_primary
        );
      conn.next_primary = (conn.next_primary + 1) & 16'hFFFF;
      conn.current = msg;
      return msg;
    endfunction

    function void check_message_fields(vtr_conn conn, vtr_hdr_t header, vtr_msg msg);
      bit [7:0] opcode;
      string where;
      where = $sformatf("end %0d conn %0d PSN %h", conn.end_index, conn.index, header.psn);
      opcode = msg.opcode == DESC_SEND ? OPC_SEND : msg.opcode == DESC_WRITE ? OPC_WRITE : OPC_READ_REQ;
      if (header.opcode == OPC_READ_RESP) begin
        if (header.key != msg.lkey || header.vaddr != msg.lva)
          fail({where, ": READ_RESPONSE sink key or address"});
        if (header.msg_len != msg.length) fail({where, ": READ_RESPONSE length"});
        return;
      end
      if (header.opcode != opcode)
        fail($sformatf(
             "%s: opcode %0d for a descriptor of opcode %0d", where, header.opcode, msg.opcode));
      if (header.msg_len != msg.length)
        fail($sformatf("%s: message length %0d, posted %0d", where, header.msg_len, msg.length));
      case (header.opcode)
        OPC_SEND: begin
          if (header.msg_id != msg.seq_number)
            fail($sformatf(
                 "%s: SEND for receive seq_number %0d, expected %0d",
                 where,
                 header.msg_id,
                 msg.seq_number
                 ));
          if (header.key != 0 || header.vaddr != 0) fail({where, ": key or address on a SEND"});
        end
        OPC_WRITE: begin
          if (header.key != msg.rkey || header.vaddr != msg.rva)
            fail({where, ": WRITE key or address"});
        end
        OPC_READ_REQ: begin
          if (header.key != msg.rkey || header.vaddr != msg.rva)
            fail({where, ": READ_REQUEST key or address"});
          if (header.msg_id != msg.seq_number) fail({where, ": READ_REQUEST read seq_number"});
        end
        default: ;
      endcase
    endfunction

    // ------------------------------------------------------------------------
    // END OF TEST
    // ------------------------------------------------------------------------

    function void final_checks();
      report_outstanding();
      foreach (ends[end_index])
      for (int vector = 0; vector < 64; vector++)
      if (strict_interrupts && ends[end_index].interrupts_due[vector] != 0)
        fail($sformatf(
             "end %0d: %0d interrupts on vector %0d never came",
             end_index,
             ends[end_index].interrupts_due[vector],
             vector
             ));
      if (errors.size() != 0) $display("model: %0d faults", errors.size());
    endfunction
  endclass

endpackage
