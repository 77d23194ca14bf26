// Receive descriptor store and unpark credit of the work-queue fetch, on rounds of posts, idle time and SENDs.
`timescale 1ns / 1ps
`include "vtr_defs.vh"

module vtr_wq_recv_store_tb;

  localparam CONN_COUNT = 64;
  localparam CONN_W = $clog2(CONN_COUNT);
  localparam SEND_SLOTS = 256;
  localparam READ_SLOTS = 32;
  localparam MAP_SETS = 64;
  localparam MAP_WAYS = 8;
  localparam RECV_SETS = 32;
  localparam RECV_WAYS = 4;
  localparam COOKIES = 8;
  localparam int SHARED = RECV_SETS * RECV_WAYS;
  localparam int RING_LOG = 8;
  localparam int CREDIT = 16;
  localparam int ROUNDS = 4;
  localparam int IDLE = 3000;
  localparam int SETTLE = 1000;  // reads of the posts have ended by then
  localparam int SEND_GAP = 6;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1.5 clk = ~clk;

  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int errors = 0;
  int checks = 0;

  function automatic void fail(input string text);
    errors++;
    $display("FAIL %0t %s", $time, text);
  endfunction

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic init_done;
  logic [6:0] cfg_send_credit = 7'd64;
  logic [6:0] cfg_recv_credit = 7'd16;

  logic cmd_valid = 1'b0;
  logic cmd_ready;
  logic [1:0] cmd_op = '0;
  logic [CONN_W-1:0] cmd_conn = '0;
  logic [7:0] cmd_gen = '0;
  logic [63:0] cmd_sq_base = '0;
  logic [3:0] cmd_sq_log = '0;
  logic [63:0] cmd_rq_base = '0;
  logic [3:0] cmd_rq_log = '0;
  logic [9:0] cmd_send_cq = '0;
  logic [9:0] cmd_recv_cq = '0;
  logic cmd_done_valid;
  logic [1:0] cmd_done_status;

  logic db_valid = 1'b0;
  logic db_ready;
  logic db_recv = 1'b0;
  logic [CONN_W-1:0] db_conn = '0;
  logic [15:0] db_index = '0;
  logic db_ignored;

  logic ar_valid;
  logic ar_ready = 1'b0;
  logic [63:0] ar_addr;
  logic [8:0] ar_bytes;
  logic [7:0] ar_cookie;
  logic r_valid = 1'b0;
  logic r_ready;
  logic [7:0] r_cookie = '0;
  logic [511:0] r_data = '0;
  logic r_last = 1'b0;
  logic r_error = 1'b0;

  logic wake_valid;
  logic wake_ready = 1'b0;
  logic [CONN_W-1:0] wake_conn;
  logic [2:0] wake_cause;

  logic sdesc_valid = 1'b0;
  logic sdesc_ready;
  logic [CONN_W-1:0] sdesc_conn = '0;
  logic [7:0] sdesc_gen = '0;
  logic [15:0] sdesc_seq = '0;
  logic sdesc_take = 1'b0;
  logic [23:0] sdesc_first_psn = '0;
  logic [15:0] sdesc_send_seq = '0;
  logic [15:0] sdesc_read_seq = '0;
  logic sdesc_rsp_valid;
  logic sdesc_rsp_ready = 1'b0;
  logic sdesc_hit;
  logic sdesc_read_response;
  logic [7:0] sdesc_opcode;
  logic [31:0] sdesc_length;
  logic [63:0] sdesc_laddr;
  logic [31:0] sdesc_lkey;
  logic [63:0] sdesc_raddr;
  logic [31:0] sdesc_rkey;
  logic [15:0] sdesc_msg_id;
  logic [23:0] sdesc_rsp_first_psn;

  logic rdesc_valid = 1'b0;
  logic rdesc_ready;
  logic [CONN_W-1:0] rdesc_conn = '0;
  logic [7:0] rdesc_gen = '0;
  logic [15:0] rdesc_seq = '0;
  logic rdesc_rsp_valid;
  logic rdesc_rsp_ready = 1'b0;
  logic rdesc_hit;
  logic [63:0] rdesc_addr;
  logic [31:0] rdesc_key;
  logic [31:0] rdesc_length;

  logic rslot_valid = 1'b0;
  logic rslot_ready;
  logic [CONN_W-1:0] rslot_conn = '0;
  logic [7:0] rslot_gen = '0;
  logic rslot_expected = 1'b0;
  logic [31:0] rslot_msg_id = '0;
  logic [31:0] rslot_key = '0;
  logic [63:0] rslot_vaddr = '0;
  logic [31:0] rslot_len = '0;
  logic [31:0] rslot_sink_key = '0;
  logic [63:0] rslot_sink_vaddr = '0;
  logic rslot_rsp_valid;
  logic rslot_rsp_ready = 1'b0;
  logic rslot_granted;
  logic [9:0] rslot_slot;

  logic consume_valid = 1'b0;
  logic consume_ready;
  logic [CONN_W-1:0] consume_conn = '0;
  logic [7:0] consume_gen = '0;
  logic [15:0] consume_seq = '0;
  logic [31:0] consume_bytes = '0;
  logic activate_valid = 1'b0;
  logic activate_ready;
  logic [CONN_W-1:0] activate_conn = '0;
  logic [7:0] activate_gen = '0;
  logic [9:0] activate_rslot = '0;
  logic retire_valid = 1'b0;
  logic retire_ready;
  logic [CONN_W-1:0] retire_conn = '0;
  logic [7:0] retire_gen = '0;
  logic [15:0] retire_seq = '0;
  logic [15:0] retire_count = '0;

  logic fault_valid = 1'b0;
  logic [1:0] fault_port = '0;  // 0 builder, 1 ACK engine, 2 receive side
  logic tx_fault_ready;
  logic ack_fault_ready;
  logic rx_fault_ready;
  logic [CONN_W-1:0] fault_conn = '0;
  logic [7:0] fault_gen = '0;
  logic [15:0] fault_seq = '0;
  logic [7:0] fault_status = '0;
  logic fault_ready;
  assign fault_ready = (fault_port == 2'd0) ? tx_fault_ready :
      (fault_port == 2'd1) ? ack_fault_ready : rx_fault_ready;

  logic cqe_valid;
  logic cqe_ready = 1'b0;
  logic [CONN_W-1:0] cqe_conn;
  logic [7:0] cqe_gen;
  logic [9:0] cqe_cq;
  logic cqe_recv;
  logic [7:0] cqe_opcode;
  logic [7:0] cqe_status;
  logic [63:0] cqe_wr_id;
  logic [31:0] cqe_byte_count;
  logic [15:0] cqe_ring_index;

  logic error_valid;
  logic error_ready = 1'b0;
  logic [CONN_W-1:0] error_conn;
  logic [7:0] error_gen;
  logic [7:0] error_status;

  vtr_wq_fetch #(
      .CONN_COUNT(CONN_COUNT),
      .SEND_SLOTS(SEND_SLOTS),
      .READ_SLOTS(READ_SLOTS),
      .MAP_SETS  (MAP_SETS),
      .MAP_WAYS  (MAP_WAYS),
      .RECV_SETS (RECV_SETS),
      .RECV_WAYS (RECV_WAYS),
      .COOKIES   (COOKIES)
  ) dut (
      .clk                       (clk),
      .rst                       (rst),
      .init_done                 (init_done),
      .cfg_send_credit           (cfg_send_credit),
      .cfg_recv_credit           (cfg_recv_credit),
      .s_cmd_valid               (cmd_valid),
      .s_cmd_ready               (cmd_ready),
      .s_cmd_op                  (cmd_op),
      .s_cmd_conn                (cmd_conn),
      .s_cmd_gen                 (cmd_gen),
      .s_cmd_sq_base             (cmd_sq_base),
      .s_cmd_sq_log              (cmd_sq_log),
      .s_cmd_rq_base             (cmd_rq_base),
      .s_cmd_rq_log              (cmd_rq_log),
      .s_cmd_send_cq             (cmd_send_cq),
      .s_cmd_recv_cq             (cmd_recv_cq),
      .m_cmd_done_valid          (cmd_done_valid),
      .m_cmd_done_status         (cmd_done_status),
      .s_db_valid                (db_valid),
      .s_db_ready                (db_ready),
      .s_db_recv                 (db_recv),
      .s_db_conn                 (db_conn),
      .s_db_index                (db_index),
      .db_ignored                (db_ignored),
      .m_desc_ar_valid           (ar_valid),
      .m_desc_ar_ready           (ar_ready),
      .m_desc_ar_addr            (ar_addr),
      .m_desc_ar_bytes           (ar_bytes),
      .m_desc_ar_cookie          (ar_cookie),
      .s_desc_r_valid            (r_valid),
      .s_desc_r_ready            (r_ready),
      .s_desc_r_cookie           (r_cookie),
      .s_desc_r_data             (r_data),
      .s_desc_r_last             (r_last),
      .s_desc_r_error            (r_error),
      .m_wake_valid              (wake_valid),
      .m_wake_ready              (wake_ready),
      .m_wake_conn               (wake_conn),
      .m_wake_cause              (wake_cause),
      .s_sdesc_valid             (sdesc_valid),
      .s_sdesc_ready             (sdesc_ready),
      .s_sdesc_conn              (sdesc_conn),
      .s_sdesc_gen               (sdesc_gen),
      .s_sdesc_seq               (sdesc_seq),
      .s_sdesc_take              (sdesc_take),
      .s_sdesc_first_psn         (sdesc_first_psn),
      .s_sdesc_send_seq          (sdesc_send_seq),
      .s_sdesc_read_seq          (sdesc_read_seq),
      .m_sdesc_valid             (sdesc_rsp_valid),
      .m_sdesc_ready             (sdesc_rsp_ready),
      .m_sdesc_hit               (sdesc_hit),
      .m_sdesc_read_response     (sdesc_read_response),
      .m_sdesc_opcode            (sdesc_opcode),
      .m_sdesc_length            (sdesc_length),
      .m_sdesc_laddr             (sdesc_laddr),
      .m_sdesc_lkey              (sdesc_lkey),
      .m_sdesc_raddr             (sdesc_raddr),
      .m_sdesc_rkey              (sdesc_rkey),
      .m_sdesc_msg_id            (sdesc_msg_id),
      .m_sdesc_first_psn         (sdesc_rsp_first_psn),
      .s_rdesc_valid             (rdesc_valid),
      .s_rdesc_ready             (rdesc_ready),
      .s_rdesc_conn              (rdesc_conn),
      .s_rdesc_gen               (rdesc_gen),
      .s_rdesc_seq               (rdesc_seq),
      .m_rdesc_valid             (rdesc_rsp_valid),
      .m_rdesc_ready             (rdesc_rsp_ready),
      .m_rdesc_hit               (rdesc_hit),
      .m_rdesc_addr              (rdesc_addr),
      .m_rdesc_key               (rdesc_key),
      .m_rdesc_length            (rdesc_length),
      .s_rslot_valid             (rslot_valid),
      .s_rslot_ready             (rslot_ready),
      .s_rslot_conn              (rslot_conn),
      .s_rslot_gen               (rslot_gen),
      .s_rslot_expected          (rslot_expected),
      .s_rslot_psn               (24'd0),
      .s_rslot_msg_id            (rslot_msg_id),
      .s_rslot_key               (rslot_key),
      .s_rslot_vaddr             (rslot_vaddr),
      .s_rslot_len               (rslot_len),
      .s_rslot_sink_key          (rslot_sink_key),
      .s_rslot_sink_vaddr        (rslot_sink_vaddr),
      .m_rslot_valid             (rslot_rsp_valid),
      .m_rslot_ready             (rslot_rsp_ready),
      .m_rslot_granted           (rslot_granted),
      .m_rslot_slot              (rslot_slot),
      .s_rdesc_consume_valid     (consume_valid),
      .s_rdesc_consume_ready     (consume_ready),
      .s_rdesc_consume_conn      (consume_conn),
      .s_rdesc_consume_gen       (consume_gen),
      .s_rdesc_consume_seq       (consume_seq),
      .s_rdesc_consume_byte_count(consume_bytes),
      .s_rwork_activate_valid    (activate_valid),
      .s_rwork_activate_ready    (activate_ready),
      .s_rwork_activate_conn     (activate_conn),
      .s_rwork_activate_gen      (activate_gen),
      .s_rwork_activate_rslot    (activate_rslot),
      .s_sdesc_retire_valid      (retire_valid),
      .s_sdesc_retire_ready      (retire_ready),
      .s_sdesc_retire_conn       (retire_conn),
      .s_sdesc_retire_gen        (retire_gen),
      .s_sdesc_retire_seq        (retire_seq),
      .s_sdesc_retire_count      (retire_count),
      .s_sdesc_retire_reads      (16'd0),
      .s_tx_fault_valid          (fault_valid && fault_port == 2'd0),
      .s_tx_fault_ready          (tx_fault_ready),
      .s_tx_fault_conn           (fault_conn),
      .s_tx_fault_gen            (fault_gen),
      .s_tx_fault_seq            (fault_seq),
      .s_tx_fault_status         (fault_status),
      .s_ack_fault_valid         (fault_valid && fault_port == 2'd1),
      .s_ack_fault_ready         (ack_fault_ready),
      .s_ack_fault_conn          (fault_conn),
      .s_ack_fault_gen           (fault_gen),
      .s_ack_fault_seq           (fault_seq),
      .s_ack_fault_status        (fault_status),
      .s_rx_fault_valid          (fault_valid && fault_port == 2'd2),
      .s_rx_fault_ready          (rx_fault_ready),
      .s_rx_fault_conn           (fault_conn),
      .s_rx_fault_gen            (fault_gen),
      .s_rx_fault_status         (fault_status),
      .m_cqe_valid               (cqe_valid),
      .m_cqe_ready               (cqe_ready),
      .m_cqe_conn                (cqe_conn),
      .m_cqe_gen                 (cqe_gen),
      .m_cqe_cq                  (cqe_cq),
      .m_cqe_recv                (cqe_recv),
      .m_cqe_opcode              (cqe_opcode),
      .m_cqe_status              (cqe_status),
      .m_cqe_wr_id               (cqe_wr_id),
      .m_cqe_byte_count          (cqe_byte_count),
      .m_cqe_ring_index          (cqe_ring_index),
      .m_error_valid             (error_valid),
      .m_error_ready             (error_ready),
      .m_error_conn              (error_conn),
      .m_error_gen               (error_gen),
      .m_error_status            (error_status),
      .s_query_valid             (1'b0),
      .s_query_ready             (),
      .s_query_conn              ({CONN_W{1'b0}}),
      .m_query_valid             (),
      .m_query_ready             (1'b1),
      .m_query_sq_done           (),
      .m_query_rq_done           ()
  );

  // ==========================================================================
  // HOST MEMORY
  // ==========================================================================

  function automatic longint rq_base(input int conn);
    return 64'h0000_2000_0000_0000 + (longint'(conn) << 16);
  endfunction

  function automatic bit [255:0] rdesc_at(input longint addr);
    bit [255:0] d;
    d = '0;
    d[`VTR_RDESC_WR_ID] = addr;
    d[`VTR_RDESC_ADDR] = addr ^ 64'h55;
    d[`VTR_RDESC_LENGTH] = 32'd64;
    return d;
  endfunction

  typedef struct {
    longint addr;
    int beats;
    int cookie;
    longint due;
  } hread_t;

  hread_t reads[$];
  int latency_min = 20;
  int latency_max = 120;

  // Reads of each ring, and reads that start below the end of an earlier
  // read of the same ring since its create
  int read_end[CONN_COUNT];
  int reads_seen = 0;
  int reads_again = 0;
  longint last_read_cycle = 0;

  always @(posedge clk) begin
    if (rst) begin
      ar_ready <= 1'b0;
      r_valid  <= 1'b0;
      reads.delete();
    end else begin
      ar_ready <= ($urandom % 4) != 0;
      if (ar_valid && ar_ready) begin
        hread_t r;
        int conn;
        int first;
        int count;
        conn  = int'((ar_addr - 64'h0000_2000_0000_0000) >> 16);
        first = int'((ar_addr - rq_base(conn)) / 32);
        count = ar_bytes / 32;
        reads_seen++;
        last_read_cycle = cycle;
        if (first < read_end[conn]) reads_again++;
        if (first + count > read_end[conn]) read_end[conn] = first + count;
        r.addr = ar_addr & ~64'd63;
        r.beats = int'((((ar_addr + ar_bytes - 1) & ~64'd63) - r.addr) / 64) + 1;
        r.cookie = ar_cookie;
        r.due = cycle + latency_min + $urandom % (latency_max - latency_min + 1);
        reads.push_back(r);
      end
      if (r_valid && r_ready) begin
        r_valid <= 1'b0;
      end
      if ((!r_valid || r_ready) && reads.size() != 0 && reads[0].due <= cycle) begin
        longint a;
        a = reads[0].addr;
        r_valid  <= 1'b1;
        r_cookie <= 8'(reads[0].cookie);
        r_error  <= 1'b0;
        r_last   <= (reads[0].beats == 1);
        r_data   <= {rdesc_at(a + 32), rdesc_at(a)};
        reads[0].addr = a + 64;
        reads[0].beats--;
        if (reads[0].beats == 0) void'(reads.pop_front());
      end
    end
  end

  // SINKS
  // Every receive completion frees an entry, because nothing is flushed.
  int frees = 0;
  int cqe_next[CONN_COUNT];

  always @(posedge clk) begin
    wake_ready      <= !rst;
    cqe_ready       <= !rst;
    error_ready     <= !rst;
    sdesc_rsp_ready <= !rst;
    rslot_rsp_ready <= !rst;
    if (!rst && cqe_valid && cqe_ready) begin
      checks++;
      if (!cqe_recv || cqe_status != `VTR_ST_SUCCESS) begin
        fail($sformatf("CQE recv %b status %0d", cqe_recv, cqe_status));
      end else begin
        if (int'(cqe_ring_index) != cqe_next[cqe_conn])
          fail($sformatf("conn %0d completes %0d, expected %0d", cqe_conn, cqe_ring_index,
                         cqe_next[cqe_conn]));
        if (cqe_wr_id != rq_base(cqe_conn) + 32 * longint'(cqe_ring_index))
          fail($sformatf("conn %0d index %0d wr_id %h", cqe_conn, cqe_ring_index, cqe_wr_id));
        cqe_next[cqe_conn] = cqe_next[cqe_conn] + 1;
        frees++;
      end
    end
    if (!rst && error_valid && error_ready) fail($sformatf("error on conn %0d", error_conn));
  end

  // ==========================================================================
  // STEPS
  // ==========================================================================

  task automatic command_create(input int conn);
    @(posedge clk);
    cmd_valid   <= 1'b1;
    cmd_op      <= 2'd0;
    cmd_conn    <= CONN_W'(conn);
    cmd_gen     <= 8'(conn + 1);
    cmd_sq_base <= 64'h0000_1000_0000_0000 + (longint'(conn) << 16);
    cmd_sq_log  <= 4'd4;
    cmd_rq_base <= rq_base(conn);
    cmd_rq_log  <= 4'(RING_LOG);
    cmd_send_cq <= 10'(conn);
    cmd_recv_cq <= 10'(conn + 100);
    do @(posedge clk); while (!(cmd_valid && cmd_ready));
    cmd_valid <= 1'b0;
    while (!cmd_done_valid) @(posedge clk);
  endtask

  // The caller lowers the valid after its last doorbell, so that doorbells
  // offered back to back never meet a lowering in the same time step.
  task automatic doorbell(input int conn, input int index);
    db_valid <= 1'b1;
    db_recv  <= 1'b1;
    db_conn  <= CONN_W'(conn);
    db_index <= 16'(index);
    do @(posedge clk); while (!(db_valid && db_ready));
  endtask

  // One lookup, answered hit or miss
  task automatic lookup(input int conn, input int seq, output bit hit);
    rdesc_valid <= 1'b1;
    rdesc_conn  <= CONN_W'(conn);
    rdesc_gen   <= 8'(conn + 1);
    rdesc_seq   <= 16'(seq);
    do @(posedge clk); while (!(rdesc_valid && rdesc_ready));
    rdesc_valid <= 1'b0;
    rdesc_rsp_ready <= 1'b1;
    while (!(rdesc_rsp_valid && rdesc_rsp_ready)) @(posedge clk);
    checks++;
    hit = rdesc_hit;
    if (hit && rdesc_addr != ((rq_base(conn) + 32 * longint'(seq)) ^ 64'h55))
      fail($sformatf("conn %0d seq %0d lookup address %h", conn, seq, rdesc_addr));
  endtask

  task automatic consume(input int conn, input int seq);
    consume_valid <= 1'b1;
    consume_conn  <= CONN_W'(conn);
    consume_gen   <= 8'(conn + 1);
    consume_seq   <= 16'(seq);
    consume_bytes <= 32'd64;
    do @(posedge clk); while (!(consume_valid && consume_ready));
    consume_valid <= 1'b0;
  endtask

  int conns[$];
  int posted[CONN_COUNT];
  int done[CONN_COUNT];
  int refused_sends = 0;

  // SENDs of the round, one every SEND_GAP cycles, connections in turn. A
  // SEND whose descriptor misses is offered again later, as after an RNR
  // NAK, and counted.
  task automatic sends();
    int left;
    int wait_until[CONN_COUNT];
    foreach (conns[k]) wait_until[conns[k]] = 0;
    left = 0;
    foreach (conns[k]) left += posted[conns[k]] - done[conns[k]];
    while (left > 0) begin
      foreach (conns[k]) begin
        int c;
        bit hit;
        longint start;
        c = conns[k];
        if (done[c] == posted[c] || cycle < wait_until[c]) continue;
        start = cycle;
        lookup(c, done[c], hit);
        if (hit) begin
          consume(c, done[c]);
          done[c]++;
          left--;
        end else begin
          refused_sends++;
          wait_until[c] = cycle + 200;
        end
        while (cycle < start + SEND_GAP) @(posedge clk);
      end
      @(posedge clk);
    end
    while (frees < total_done()) @(posedge clk);
  endtask

  function automatic int total_done();
    int sum;
    sum = 0;
    foreach (conns[k]) sum += done[conns[k]];
    return sum;
  endfunction

  // Posts a round of CREDIT descriptors on every connection, then waits
  // IDLE cycles with nothing freed. Once the posts are read, no read may
  // come, and with the credits within the store every ring is read to its
  // credit and nothing is read again.
  task automatic post_and_idle(input int round, input bit fits);
    int reads_at_settle;
    int again_at_start;
    again_at_start = reads_again;
    foreach (conns[k]) begin
      posted[conns[k]] += CREDIT;
      doorbell(conns[k], posted[conns[k]]);
    end
    db_valid <= 1'b0;
    repeat (SETTLE) @(posedge clk);
    reads_at_settle = reads_seen;
    repeat (IDLE - SETTLE) @(posedge clk);
    checks++;
    if (reads_seen != reads_at_settle)
      fail($sformatf("round %0d: %0d descriptor reads in %0d cycles with nothing freed", round,
                     reads_seen - reads_at_settle, IDLE - SETTLE));
    if (fits) begin
      foreach (conns[k]) begin
        checks++;
        if (read_end[conns[k]] != posted[conns[k]])
          fail($sformatf("round %0d: conn %0d read to %0d of %0d", round, conns[k],
                         read_end[conns[k]], posted[conns[k]]));
      end
      checks++;
      if (reads_again != again_at_start)
        fail($sformatf("round %0d: %0d reads again", round, reads_again - again_at_start));
    end
  endtask

  initial begin
    repeat (800000) @(posedge clk);
    $display("FAIL watchdog expired at cycle %0d", cycle);
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    int unsigned seed;
    string test_name;
    bit fits;
    int frees_at_start;
    int again_at_start;
    int refused_at_start;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "store";
    void'($urandom(seed));
    latency_max = 40 + $urandom % 300;

    // Connections whose first descriptors fall in the same half of the
    // sets. Within the store: CREDIT x 8 = SHARED. Past it: 12 rings, so
    // rings stop for want of entries.
    fits = (test_name == "store");
    for (int k = 0; k < (fits ? SHARED / CREDIT : 12); k++) conns.push_back(2 * k);
    conns.shuffle();
    $display("test %s seed %0d host latency up to %0d, %0d connections of credit %0d", test_name,
             seed, latency_max, conns.size(), CREDIT);

    for (int c = 0; c < CONN_COUNT; c++) begin
      read_end[c] = 0;
      cqe_next[c] = 0;
      posted[c]   = 0;
      done[c]     = 0;
    end
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    while (!init_done) @(posedge clk);
    cfg_recv_credit <= 7'(CREDIT);
    foreach (conns[k]) command_create(conns[k]);

    for (int round = 0; round < ROUNDS; round++) begin
      frees_at_start = frees;
      again_at_start = reads_again;
      refused_at_start = refused_sends;
      post_and_idle(round, fits);
      sends();
      $display("round %0d: %0d reads, %0d again, %0d entries freed, %0d SENDs refused", round,
               reads_seen, reads_again - again_at_start, frees - frees_at_start, refused_sends);
      checks++;
      if (fits && refused_sends != refused_at_start)
        fail($sformatf("round %0d: %0d SENDs refused", round, refused_sends - refused_at_start));
      checks++;
      if (reads_again - again_at_start > frees - frees_at_start)
        fail($sformatf("round %0d: %0d reads again for %0d entries freed", round,
                       reads_again - again_at_start, frees - frees_at_start));
    end

    checks++;
    if (!fits && reads_again == 0) fail("no ring was read again, so no ring stopped");
    $display("checks %0d, reads %0d, again %0d, entries freed %0d, SENDs refused %0d", checks,
             reads_seen, reads_again, frees, refused_sends);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
