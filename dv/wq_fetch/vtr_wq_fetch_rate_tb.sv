// Rate measurements of the work-queue fetch on directed back-to-back traffic.
`timescale 1ns / 1ps
`include "vtr_defs.vh"

module vtr_wq_fetch_rate_tb;

  localparam CONN_COUNT = 64;
  localparam CONN_W = $clog2(CONN_COUNT);
  localparam SEND_SLOTS = 256;
  localparam READ_SLOTS = 32;
  localparam MAP_SETS = 128;
  localparam MAP_WAYS = 8;
  localparam RECV_SETS = 64;
  localparam RECV_WAYS = 4;
  localparam COOKIES = 8;

  localparam int CONNS = 16;  // connections in use
  localparam int SENDS = 8;  // send descriptors per connection
  localparam int RECVS = 8;  // receive descriptors per connection
  localparam int RING_LOG = 6;

  // Targets of the specification, in cycles per operation
  localparam real TARGET_DOORBELL = 1.0;
  localparam real TARGET_TAKE = 1.0;
  localparam real TARGET_RETIRE = 1.0;
  localparam real TARGET_CONSUME = 6.0;
  localparam real TARGET_RECV_FETCH = 6.0;  // one SEND every six cycles on one connection

  // Receive fetch of one connection at 1 us of host latency
  localparam int FETCH_CONN = CONNS;
  localparam int FETCH_LOG = 10;
  localparam int FETCH_DESCS = 600;
  localparam int LOOKUPS = 200;  // receive lookups offered back to back
  localparam int HOST_LATENCY = 333;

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
  logic [6:0] cfg_recv_credit = 7'd64;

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

  // Descriptors are made from their address, so a read again returns the
  // same content.
  function automatic longint sq_base(input int conn);
    return 64'h0000_1000_0000_0000 + (longint'(conn) << 16);
  endfunction

  function automatic longint rq_base(input int conn);
    return 64'h0000_2000_0000_0000 + (longint'(conn) << 16);
  endfunction

  function automatic bit [511:0] sdesc_at(input longint addr);
    bit [511:0] d;
    d = '0;
    d[`VTR_SDESC_OPCODE] = `VTR_SDESC_OP_WRITE;
    d[8+`VTR_SDESC_FLAG_SIGNALED] = 1'b1;
    d[`VTR_SDESC_LENGTH] = 32'd64;
    d[`VTR_SDESC_WR_ID] = addr;
    return d;
  endfunction

  function automatic bit [255:0] rdesc_at(input longint addr);
    bit [255:0] d;
    d = '0;
    d[`VTR_RDESC_WR_ID] = addr;
    d[`VTR_RDESC_LENGTH] = 32'd4096;
    return d;
  endfunction

  typedef struct {
    longint addr;
    int beats;
    int cookie;
    longint due;
  } hread_t;

  hread_t reads[$];
  int host_latency = 0;
  int recv_reads_open = 0;
  int recv_reads_most = 0;

  always @(posedge clk) begin
    if (rst) begin
      ar_ready <= 1'b0;
      r_valid  <= 1'b0;
      reads.delete();
    end else begin
      ar_ready <= 1'b1;
      if (ar_valid && ar_ready) begin
        hread_t r;
        r.addr = ar_addr & ~64'd63;
        r.beats = int'((((ar_addr + ar_bytes - 1) & ~64'd63) - r.addr) / 64) + 1;
        r.cookie = ar_cookie;
        r.due = cycle + host_latency;
        reads.push_back(r);
        if (ar_cookie[7]) begin
          recv_reads_open++;
          if (recv_reads_open > recv_reads_most) recv_reads_most = recv_reads_open;
        end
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
        if (a >= 64'h0000_2000_0000_0000) r_data <= {rdesc_at(a + 32), rdesc_at(a)};
        else r_data <= sdesc_at(a);
        reads[0].addr = a + 64;
        reads[0].beats--;
        if (reads[0].beats == 0) begin
          if (reads[0].cookie >= 128) recv_reads_open--;
          void'(reads.pop_front());
        end
      end
    end
  end

  // SINKS
  int send_cqes = 0;
  int recv_cqes = 0;

  always @(posedge clk) begin
    wake_ready      <= !rst;
    cqe_ready       <= !rst;
    error_ready     <= !rst;
    sdesc_rsp_ready <= !rst;
    rdesc_rsp_ready <= !rst;
    rslot_rsp_ready <= !rst;
    if (!rst && cqe_valid && cqe_ready) begin
      checks++;
      if (cqe_status != `VTR_ST_SUCCESS) fail($sformatf("CQE status %0d", cqe_status));
      if (cqe_recv) recv_cqes++;
      else send_cqes++;
    end
    if (!rst && error_valid && error_ready) fail($sformatf("error on conn %0d", error_conn));
  end

  // ==========================================================================
  // MEASUREMENTS
  // ==========================================================================

  task automatic command_create(input int conn, input int rq_log = RING_LOG);
    @(posedge clk);
    cmd_valid   <= 1'b1;
    cmd_op      <= 2'd0;
    cmd_conn    <= CONN_W'(conn);
    cmd_gen     <= 8'(conn + 1);
    cmd_sq_base <= sq_base(conn);
    cmd_sq_log  <= 4'(RING_LOG);
    cmd_rq_base <= rq_base(conn);
    cmd_rq_log  <= 4'(rq_log);
    cmd_send_cq <= 10'(conn);
    cmd_recv_cq <= 10'(conn + 100);
    do @(posedge clk); while (!(cmd_valid && cmd_ready));
    cmd_valid <= 1'b0;
    while (!cmd_done_valid) @(posedge clk);
  endtask

  real figure[string];

  function automatic void report(input string name, input int operations, input longint cycles,
                                 input real target);
    real per;
    per = real'(cycles) / real'(operations);
    figure[name] = per;
    $display("MEASURE wq_fetch_rate: %s %0.2f cycles each over %0d (target %0.1f)", name, per,
             operations, target);
    if (per > target) fail($sformatf("%s takes %0.2f cycles, target %0.1f", name, per, target));
  endfunction

  // Every doorbell of every connection, offered back to back.
  task automatic measure_doorbells();
    longint start;
    int taken;
    taken = 0;
    @(posedge clk);
    start = cycle;
    for (int k = 0; k < 2 * CONNS; k++) begin
      db_valid <= 1'b1;
      db_recv  <= 1'(k % 2);
      db_conn  <= CONN_W'(k / 2);
      db_index <= 16'((k % 2) ? RECVS : SENDS);
      do @(posedge clk); while (!(db_valid && db_ready));
      taken++;
    end
    db_valid <= 1'b0;
    report("doorbell", taken, cycle - start, TARGET_DOORBELL);
  endtask

  // Takes of different connections in turn, offered back to back while the
  // answers are counted as they come. The rate is timed from the first offer
  // to the last acceptance, and the answers must all come and hit.
  task automatic measure_takes();
    longint start;
    longint last_taken;
    longint last_answer;
    int hits;
    int answers;
    hits = 0;
    answers = 0;
    @(posedge clk);
    start = cycle;
    fork
      begin
        for (int seq = 0; seq < SENDS; seq++) begin
          for (int conn = 0; conn < CONNS; conn++) begin
            sdesc_valid     <= 1'b1;
            sdesc_conn      <= CONN_W'(conn);
            sdesc_gen       <= 8'(conn + 1);
            sdesc_seq       <= 16'(seq);
            sdesc_take      <= 1'b1;
            sdesc_first_psn <= 24'(seq * 16);
            sdesc_send_seq  <= 16'(seq);
            sdesc_read_seq  <= 16'(seq);
            do @(posedge clk); while (!(sdesc_valid && sdesc_ready));
            last_taken = cycle;
          end
        end
        sdesc_valid <= 1'b0;
      end
      begin
        while (answers < CONNS * SENDS && cycle - start < 100000) begin
          @(posedge clk);
          if (sdesc_rsp_valid && sdesc_rsp_ready) begin
            answers++;
            checks++;
            last_answer = cycle;
            if (!sdesc_hit || sdesc_length != 32'd64) fail($sformatf("take %0d missed", answers));
            else hits++;
          end
        end
      end
    join
    if (hits != CONNS * SENDS) fail($sformatf("%0d takes hit, expected %0d", hits, CONNS * SENDS));
    $display("take answer latency after the last acceptance: %0d cycles", last_answer - last_taken);
    report("take", CONNS * SENDS, last_taken - start, TARGET_TAKE);
  endtask

  // One retire per connection naming all its messages, back to back, timed
  // to the last completion.
  task automatic measure_retires();
    longint start;
    int at_start;
    at_start = send_cqes;
    @(posedge clk);
    start = cycle;
    for (int conn = 0; conn < CONNS; conn++) begin
      retire_valid <= 1'b1;
      retire_conn  <= CONN_W'(conn);
      retire_gen   <= 8'(conn + 1);
      retire_seq   <= 16'd0;
      retire_count <= 16'(SENDS);
      do @(posedge clk); while (!(retire_valid && retire_ready));
    end
    retire_valid <= 1'b0;
    while (send_cqes - at_start < CONNS * SENDS && cycle - start < 100000) @(posedge clk);
    checks++;
    if (send_cqes - at_start != CONNS * SENDS) begin
      fail($sformatf("%0d send completions, expected %0d", send_cqes - at_start, CONNS * SENDS));
    end
    report("retired message", CONNS * SENDS, cycle - start, TARGET_RETIRE);
  endtask

  // Consumes of cached receive descriptors of sequences [first, last),
  // connections in turn, timed to the last completion.
  task automatic measure_consumes(input int first, input int last, input string name);
    longint start;
    int at_start;
    int count;
    at_start = recv_cqes;
    count = CONNS * (last - first);
    @(posedge clk);
    start = cycle;
    for (int seq = first; seq < last; seq++) begin
      for (int conn = 0; conn < CONNS; conn++) begin
        consume_valid <= 1'b1;
        consume_conn  <= CONN_W'(conn);
        consume_gen   <= 8'(conn + 1);
        consume_seq   <= 16'(seq);
        consume_bytes <= 32'd64;
        do @(posedge clk); while (!(consume_valid && consume_ready));
      end
    end
    consume_valid <= 1'b0;
    while (recv_cqes - at_start < count && cycle - start < 100000) @(posedge clk);
    checks++;
    if (recv_cqes - at_start != count) begin
      fail($sformatf("%0d receive completions, expected %0d", recv_cqes - at_start, count));
    end
    report(name, count, cycle - start, TARGET_CONSUME);
  endtask

  // Lookups without take of sequences that are not bound, back to back, so
  // the engine always has a send-side request waiting.
  bit engine_load_on = 1'b0;
  int engine_loads = 0;

  task automatic load_engine();
    int conn;
    conn = 0;
    while (engine_load_on) begin
      sdesc_valid <= 1'b1;
      sdesc_conn  <= CONN_W'(conn);
      sdesc_gen   <= 8'(conn + 1);
      sdesc_seq   <= 16'(SENDS + 100);
      sdesc_take  <= 1'b0;
      do @(posedge clk); while (!(sdesc_valid && sdesc_ready));
      sdesc_valid <= 1'b0;
      while (!(sdesc_rsp_valid && sdesc_rsp_ready)) @(posedge clk);
      checks++;
      if (sdesc_hit) fail($sformatf("lookup of unbound conn %0d hit", conn));
      engine_loads++;
      conn = (conn + 1) % CONNS;
    end
  endtask

  // Half the receive descriptors are consumed while the engine is kept busy,
  // the other half with the engine idle.
  task automatic measure_all_consumes();
    engine_load_on = 1'b1;
    fork
      load_engine();
      begin
        measure_consumes(0, RECVS / 2, "receive consume, send lookups waiting");
        engine_load_on = 1'b0;
      end
    join
    // A lookup is always offered or in service, so a few complete in the
    // window whatever the consume rate.
    $display("lookups served during the consumes: %0d", engine_loads);
    checks++;
    if (engine_loads < 4) fail($sformatf("only %0d lookups during the consumes", engine_loads));
    measure_consumes(RECVS / 2, RECVS, "receive consume, connections in turn");
  endtask

  // One connection whose SENDs use every receive descriptor as soon as it is
  // cached, at 1 us of host latency. The ring is first read up to the
  // credit with nothing else offered, and the inserts of that phase are
  // counted at the receive side, to show that a read's descriptors go in one
  // a cycle. Then lookups repeat until they hit and each hit is consumed
  // beside them, so the figure is set by the fetch.
  int fills_offered = 0;
  int fills_taken = 0;

  always @(posedge clk) begin
    if (!rst && dut.u_rfetch.m_fill_valid) begin
      fills_offered++;
      if (dut.u_rfetch.m_fill_ready) fills_taken++;
    end
  end

  task automatic measure_receive_fetch();
    longint start;
    int found[$];
    int consumed;
    int misses;
    int offered_at_start;
    int taken_at_start;
    real per_trip;
    consumed = 0;
    misses = 0;
    host_latency = HOST_LATENCY;
    command_create(FETCH_CONN, FETCH_LOG);
    offered_at_start = fills_offered;
    taken_at_start   = fills_taken;
    @(posedge clk);
    db_valid <= 1'b1;
    db_recv  <= 1'b1;
    db_conn  <= CONN_W'(FETCH_CONN);
    db_index <= 16'(FETCH_DESCS);
    do @(posedge clk); while (!(db_valid && db_ready));
    db_valid <= 1'b0;
    repeat (3 * HOST_LATENCY) @(posedge clk);
    report("receive descriptor inserted, cycles offered", fills_taken - taken_at_start,
           fills_offered - offered_at_start, 1.0);
    start = cycle;
    fork
      begin
        for (int seq = 0; seq < FETCH_DESCS; seq++) begin
          bit hit;
          hit = 1'b0;
          while (!hit && cycle - start < 200000) begin
            rdesc_valid <= 1'b1;
            rdesc_conn  <= CONN_W'(FETCH_CONN);
            rdesc_gen   <= 8'(FETCH_CONN + 1);
            rdesc_seq   <= 16'(seq);
            do @(posedge clk); while (!(rdesc_valid && rdesc_ready));
            rdesc_valid <= 1'b0;
            while (!(rdesc_rsp_valid && rdesc_rsp_ready)) @(posedge clk);
            hit = rdesc_hit;
            if (!hit) misses++;
          end
          found.push_back(seq);
        end
      end
      begin
        while (consumed < FETCH_DESCS && cycle - start < 200000) begin
          if (found.size() != 0) begin
            consume_valid <= 1'b1;
            consume_conn  <= CONN_W'(FETCH_CONN);
            consume_gen   <= 8'(FETCH_CONN + 1);
            consume_seq   <= 16'(found.pop_front());
            consume_bytes <= 32'd64;
            do @(posedge clk); while (!(consume_valid && consume_ready));
            consume_valid <= 1'b0;
            consumed++;
          end else begin
            @(posedge clk);
          end
        end
      end
    join
    checks++;
    if (consumed != FETCH_DESCS) fail($sformatf("%0d receive descriptors found", consumed));
    per_trip = real'(FETCH_DESCS) * real'(HOST_LATENCY) / real'(cycle - start);
    $display(
        "MEASURE wq_fetch_rate: receive descriptors per host round trip of %0d cycles %0.1f, at most %0d reads in flight, %0d lookups missed (credit %0d)",
        HOST_LATENCY, per_trip, recv_reads_most, misses, cfg_recv_credit);
    report("receive descriptor, one connection at 1 us", FETCH_DESCS, cycle - start,
           TARGET_RECV_FETCH);
    host_latency = 0;
  endtask

  // Receive lookups offered back to back with every answer taken at once,
  // as admission sends them for a run of SENDs.
  task automatic measure_lookups();
    longint start;
    int taken;
    int answered;
    taken = 0;
    answered = 0;
    @(posedge clk);
    start = cycle;
    fork
      begin
        while (taken < LOOKUPS) begin
          rdesc_valid <= 1'b1;
          rdesc_conn  <= CONN_W'(FETCH_CONN);
          rdesc_gen   <= 8'(FETCH_CONN + 1);
          rdesc_seq   <= 16'(taken);
          @(posedge clk);
          if (rdesc_ready) taken++;
        end
        rdesc_valid <= 1'b0;
      end
      begin
        while (answered < LOOKUPS && cycle - start < 20000) begin
          @(posedge clk);
          if (rdesc_rsp_valid && rdesc_rsp_ready) answered++;
        end
      end
    join
    checks++;
    if (answered != LOOKUPS) fail($sformatf("%0d of %0d receive lookups answered", answered, LOOKUPS));
    report("receive lookup, back to back", LOOKUPS, cycle - start, 6.0);
  endtask

  initial begin
    repeat (400000) @(posedge clk);
    $display("FAIL watchdog expired at cycle %0d", cycle);
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    while (!init_done) @(posedge clk);
    for (int conn = 0; conn < CONNS; conn++) command_create(conn);

    measure_doorbells();
    // Every posted descriptor is fetched at_start the takes start.
    repeat (4000) @(posedge clk);
    measure_takes();
    measure_retires();
    measure_all_consumes();
    measure_receive_fetch();
    measure_lookups();

    $display("checks %0d, send completions %0d, receive completions %0d", checks, send_cqes,
             recv_cqes);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
