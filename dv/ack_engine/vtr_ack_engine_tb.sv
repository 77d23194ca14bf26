// Unit testbench of the ACK engine with the context store and end models.
`include "vtr_defs.vh"

module vtr_ack_engine_tb;

  localparam CONN_COUNT = 64;
  localparam CONN_W = 6;
  localparam NCONN = 4;  // connections in use
  localparam TICK_CYCLES = 16;
  localparam WATCHDOG = 400000;
`ifdef ACK_TB_PEND_DEPTH
  localparam PEND_DEPTH = `ACK_TB_PEND_DEPTH;
`else
  localparam PEND_DEPTH = 32;
`endif

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  int seed;
  string scenario;
  logic [7:0] conn_gen[NCONN];  // generation of the current incarnation
  int old_gen_offset = 0;  // sends packets as an earlier incarnation
  bit inject_write_error = 0;  // the next placed packet carries a host write error
  bit stall_drain = 0;  // receive completions and read activations are not taken
  bit stall_arm = 0;  // timer commands are not taken
  int rfaults_expected = 0;
  int failures = 0;
  int ready_pct = 80;
  int coalesce;

  // DUT PORTS
  logic [6:0] cfg_ack_coalesce = 7'd4;
  logic [19:0] cfg_rnr_delay = 20'd8;
  logic [20:0] tick_now = '0;
  logic init_done;
  logic pend_free;
  logic pend_reserve = 1'b0;

  logic placed_valid, placed_ready;
  logic [CONN_W-1:0] placed_conn;
  logic [7:0] placed_gen, placed_opcode, placed_flags;
  logic [23:0] placed_psn, placed_snap_psn;
  logic [31:0] placed_msg_id, placed_msg_len;
  logic placed_ecn, placed_gap_changed, placed_write_error;
  logic [ 9:0] placed_rslot;
  logic [63:0] placed_snap_map;
  logic dup_valid, dup_ready;
  logic [CONN_W-1:0] dup_conn;
  logic [7:0] dup_gen;

  logic ackin_valid, ackin_ready;
  logic [CONN_W-1:0] ackin_conn;
  logic [7:0] ackin_gen, ackin_syndrome, ackin_flags;
  logic [23:0] ackin_psn, ackin_nak_psn, ackin_sack_base;
  logic [63:0] ackin_sack_map;
  logic expiry_valid, expiry_ready, expiry_exceeded, expiry_probe;
  logic [CONN_W-1:0] expiry_conn;

  logic nak_valid, nak_ready;
  logic [CONN_W-1:0] nak_conn;
  logic [7:0] nak_gen, nak_syndrome;
  logic [23:0] nak_psn;

  logic ackreq_valid, ackreq_ready;
  logic [CONN_W-1:0] ackreq_conn;
  logic [7:0] ackreq_gen, ackreq_syndrome;
  logic [23:0] ackreq_nak_psn;
  logic consume_valid, consume_ready;
  logic [CONN_W-1:0] consume_conn;
  logic [7:0] consume_gen;
  logic [15:0] consume_seq;
  logic [31:0] consume_bytes;
  logic activate_valid, activate_ready;
  logic [CONN_W-1:0] activate_conn;
  logic [7:0] activate_gen;
  logic [9:0] activate_rslot;
  logic rfault_valid, rfault_ready;
  logic [CONN_W-1:0] rfault_conn;
  logic [7:0] rfault_gen, rfault_status;
  logic wake_valid, wake_ready;
  logic [CONN_W-1:0] wake_conn;
  logic [2:0] wake_cause;
  logic ecn_valid, ecn_ready;
  logic [CONN_W-1:0] ecn_conn;
  logic arm_valid, arm_ready, arm_cancel, arm_backoff;
  logic builder_arm = 0;
  logic [CONN_W-1:0] builder_arm_conn = '0;
  logic [CONN_W-1:0] arm_conn;
  logic retire_valid, retire_ready;
  logic rsack_valid, rsack_ready;
  logic [CONN_W-1:0] rsack_conn;
  logic [7:0] rsack_gen;
  logic [15:0] rsack_seq;
  logic [63:0] rsack_map;
  logic [CONN_W-1:0] retire_conn;
  logic [7:0] retire_gen;
  logic [15:0] retire_seq, retire_count, retire_reads;
  logic fault_valid, fault_ready;
  logic [CONN_W-1:0] fault_conn;
  logic [7:0] fault_gen, fault_status;
  logic [15:0] fault_seq;
  logic nak_merged;
  logic error_valid, error_ready;
  logic [CONN_W-1:0] error_conn;
  logic [7:0] error_gen, error_status;
  logic cmd_valid, cmd_ready, cmd_done;
  logic stat_nak_rnr, stat_nak_access, stat_nak_invalid, stat_ecn_echo, stat_timeout;
  logic stat_retry_exceeded;
  logic [6:0] stat_holes_marked;
  logic [CONN_W-1:0] cmd_conn;

  // CONTEXT STORE, CLIENTS 0 (RESPONDER), 1 (REQUESTER), 2 (BENCH), 3 (LOAD)
  logic [3:0] req_valid, req_ready, rsp_valid, rsp_ready, rsp_mismatch;
  logic [7:0] req_op, req_rec;
  logic [4*CONN_W-1:0] req_conn;
  logic [31:0] req_gen;
  logic [2047:0] req_data, rsp_data;
  logic [3:0] write_valid, write_ready;
  logic [7:0] write_op, write_rec;
  logic [4*CONN_W-1:0] write_conn;
  logic [2047:0] write_data;

  logic b_valid = 0, b_rsp_ready = 0;
  logic [1:0] b_op, b_rec;
  logic [CONN_W-1:0] b_conn;
  logic [7:0] b_gen;
  logic [511:0] b_data;

  logic c_valid = 0;
  logic [1:0] c_op, c_rec;
  logic [CONN_W-1:0] c_conn;
  logic [511:0] c_data;

  assign req_valid[3] = c_valid;
  assign req_op[7:6] = c_op;
  assign req_rec[7:6] = c_rec;
  assign req_conn[4*CONN_W-1:3*CONN_W] = c_conn;
  assign req_gen[31:24] = '0;
  assign req_data[2047:1536] = c_data;
  assign rsp_ready[3] = 1'b1;
  assign req_valid[2] = b_valid;
  assign req_op[5:4] = b_op;
  assign req_rec[5:4] = b_rec;
  assign req_conn[3*CONN_W-1:2*CONN_W] = b_conn;
  assign req_gen[23:16] = b_gen;
  assign req_data[1535:1024] = b_data;
  assign rsp_ready[2] = b_rsp_ready;

  // The bench and load clients write back through their request ports.
  assign write_valid[3:2] = '0;
  assign write_op[7:4] = {2{`VTR_CTX_OP_WRITEBACK}};
  assign write_rec[7:4] = {2{`VTR_CTX_REC_RSP}};
  assign write_conn[4*CONN_W-1:2*CONN_W] = '0;
  assign write_data[2047:1024] = '0;

  vtr_ctx_store #(
      .CONN_COUNT  (CONN_COUNT),
      .CLIENT_COUNT(4),
      .LINE_COUNT  (8)
  ) u_store (
      .clk           (clk),
      .rst           (rst),
      .init_done     (init_done),
      .s_req_valid   (req_valid),
      .s_req_ready   (req_ready),
      .s_req_op      (req_op),
      .s_req_rec     (req_rec),
      .s_req_conn    (req_conn),
      .s_req_gen     (req_gen),
      .s_req_data    (req_data),
      .s_write_valid (write_valid),
      .s_write_ready (write_ready),
      .s_write_op    (write_op),
      .s_write_rec   (write_rec),
      .s_write_conn  (write_conn),
      .s_write_data  (write_data),
      .m_rsp_valid   (rsp_valid),
      .m_rsp_ready   (rsp_ready),
      .m_rsp_data    (rsp_data),
      .m_rsp_mismatch(rsp_mismatch)
  );

  vtr_ack_engine #(
      .CONN_COUNT(CONN_COUNT),
      .PEND_DEPTH(PEND_DEPTH)
  ) dut (
      .clk                       (clk),
      .rst                       (rst),
      .init_done                 (init_done),
      .cfg_ack_coalesce          (cfg_ack_coalesce),
      .cfg_rnr_delay             (cfg_rnr_delay),
      .tick_now                  (tick_now),
      .s_cmd_valid               (cmd_valid),
      .s_cmd_ready               (cmd_ready),
      .s_cmd_conn                (cmd_conn),
      .m_cmd_done                (cmd_done),
      .pend_free                 (pend_free),
      .pend_reserve              (pend_reserve),
      .s_placed_valid            (placed_valid),
      .s_placed_ready            (placed_ready),
      .s_placed_conn             (placed_conn),
      .s_placed_gen              (placed_gen),
      .s_placed_psn              (placed_psn),
      .s_placed_opcode           (placed_opcode),
      .s_placed_flags            (placed_flags),
      .s_placed_msg_id           (placed_msg_id),
      .s_placed_msg_len          (placed_msg_len),
      .s_placed_ecn_ce           (placed_ecn),
      .s_placed_rslot            (placed_rslot),
      .s_placed_snapshot_psn     (placed_snap_psn),
      .s_placed_snapshot_map     (placed_snap_map),
      .s_placed_gap_changed      (placed_gap_changed),
      .s_placed_write_error      (placed_write_error),
      .s_dup_valid               (dup_valid),
      .s_dup_ready               (dup_ready),
      .s_dup_conn                (dup_conn),
      .s_dup_gen                 (dup_gen),
      .m_rctx_req_valid          (req_valid[0]),
      .m_rctx_req_ready          (req_ready[0]),
      .m_rctx_req_op             (req_op[1:0]),
      .m_rctx_req_rec            (req_rec[1:0]),
      .m_rctx_req_conn           (req_conn[CONN_W-1:0]),
      .m_rctx_req_gen            (req_gen[7:0]),
      .m_rctx_req_data           (req_data[511:0]),
      .m_rctx_write_valid        (write_valid[0]),
      .m_rctx_write_ready        (write_ready[0]),
      .m_rctx_write_op           (write_op[1:0]),
      .m_rctx_write_rec          (write_rec[1:0]),
      .m_rctx_write_conn         (write_conn[CONN_W-1:0]),
      .m_rctx_write_data         (write_data[511:0]),
      .s_rctx_rsp_valid          (rsp_valid[0]),
      .s_rctx_rsp_ready          (rsp_ready[0]),
      .s_rctx_rsp_data           (rsp_data[511:0]),
      .s_rctx_rsp_mismatch       (rsp_mismatch[0]),
      .m_rdesc_consume_valid     (consume_valid),
      .m_rdesc_consume_ready     (consume_ready),
      .m_rdesc_consume_conn      (consume_conn),
      .m_rdesc_consume_gen       (consume_gen),
      .m_rdesc_consume_seq       (consume_seq),
      .m_rdesc_consume_byte_count(consume_bytes),
      .m_rwork_activate_valid    (activate_valid),
      .m_rwork_activate_ready    (activate_ready),
      .m_rwork_activate_conn     (activate_conn),
      .m_rwork_activate_gen      (activate_gen),
      .m_rwork_activate_rslot    (activate_rslot),
      .m_rfault_valid            (rfault_valid),
      .m_rfault_ready            (rfault_ready),
      .m_rfault_conn             (rfault_conn),
      .m_rfault_gen              (rfault_gen),
      .m_rfault_status           (rfault_status),
      .s_ack_in_valid            (ackin_valid),
      .s_ack_in_ready            (ackin_ready),
      .s_ack_in_conn             (ackin_conn),
      .s_ack_in_gen              (ackin_gen),
      .s_ack_in_psn              (ackin_psn),
      .s_ack_in_syndrome         (ackin_syndrome),
      .s_ack_in_flags            (ackin_flags),
      .s_ack_in_nak_psn          (ackin_nak_psn),
      .s_ack_in_sack_base        (ackin_sack_base),
      .s_ack_in_sack_map         (ackin_sack_map),
      .s_expiry_valid            (expiry_valid),
      .s_expiry_ready            (expiry_ready),
      .s_expiry_conn             (expiry_conn),
      .s_expiry_retry_exceeded   (expiry_exceeded),
      .s_expiry_probe            (expiry_probe),
      .m_qctx_req_valid          (req_valid[1]),
      .m_qctx_req_ready          (req_ready[1]),
      .m_qctx_req_op             (req_op[3:2]),
      .m_qctx_req_rec            (req_rec[3:2]),
      .m_qctx_req_conn           (req_conn[2*CONN_W-1:CONN_W]),
      .m_qctx_req_gen            (req_gen[15:8]),
      .m_qctx_req_data           (req_data[1023:512]),
      .m_qctx_write_valid        (write_valid[1]),
      .m_qctx_write_ready        (write_ready[1]),
      .m_qctx_write_op           (write_op[3:2]),
      .m_qctx_write_rec          (write_rec[3:2]),
      .m_qctx_write_conn         (write_conn[2*CONN_W-1:CONN_W]),
      .m_qctx_write_data         (write_data[1023:512]),
      .s_qctx_rsp_valid          (rsp_valid[1]),
      .s_qctx_rsp_ready          (rsp_ready[1]),
      .s_qctx_rsp_data           (rsp_data[1023:512]),
      .s_qctx_rsp_mismatch       (rsp_mismatch[1]),
      .m_wake_valid              (wake_valid),
      .m_wake_ready              (wake_ready),
      .m_wake_conn               (wake_conn),
      .m_wake_cause              (wake_cause),
      .m_ecn_valid               (ecn_valid),
      .m_ecn_ready               (ecn_ready),
      .m_ecn_conn                (ecn_conn),
      .builder_arm               (builder_arm),
      .builder_arm_conn          (builder_arm_conn),
      .m_arm_valid               (arm_valid),
      .m_arm_ready               (arm_ready),
      .m_arm_conn                (arm_conn),
      .m_arm_cancel              (arm_cancel),
      .m_arm_reset_backoff       (arm_backoff),
      .m_sdesc_retire_valid      (retire_valid),
      .m_sdesc_retire_ready      (retire_ready),
      .m_sdesc_retire_conn       (retire_conn),
      .m_sdesc_retire_gen        (retire_gen),
      .m_sdesc_retire_seq        (retire_seq),
      .m_sdesc_retire_count      (retire_count),
      .m_sdesc_retire_reads      (retire_reads),
      .m_fault_valid             (fault_valid),
      .m_fault_ready             (fault_ready),
      .m_fault_conn              (fault_conn),
      .m_fault_gen               (fault_gen),
      .m_fault_seq               (fault_seq),
      .m_fault_status            (fault_status),
      .m_error_valid             (error_valid),
      .m_error_ready             (error_ready),
      .m_error_conn              (error_conn),
      .m_error_gen               (error_gen),
      .m_error_status            (error_status),
      .m_rsack_valid             (rsack_valid),
      .m_rsack_ready             (rsack_ready),
      .m_rsack_conn              (rsack_conn),
      .m_rsack_gen               (rsack_gen),
      .m_rsack_seq               (rsack_seq),
      .m_rsack_map               (rsack_map),
      .stat_nak_rnr              (stat_nak_rnr),
      .stat_nak_access           (stat_nak_access),
      .stat_nak_invalid          (stat_nak_invalid),
      .stat_ecn_echo             (stat_ecn_echo),
      .stat_timeout              (stat_timeout),
      .stat_retry_exceeded       (stat_retry_exceeded),
      .stat_holes_marked         (stat_holes_marked),
      .s_nak_valid               (nak_valid),
      .s_nak_ready               (nak_ready),
      .s_nak_conn                (nak_conn),
      .s_nak_gen                 (nak_gen),
      .s_nak_psn                 (nak_psn),
      .s_nak_syndrome            (nak_syndrome),
      .m_ackreq_valid            (ackreq_valid),
      .m_ackreq_ready            (ackreq_ready),
      .m_ackreq_conn             (ackreq_conn),
      .m_ackreq_gen              (ackreq_gen),
      .m_ackreq_syndrome         (ackreq_syndrome),
      .m_ackreq_nak_psn          (ackreq_nak_psn),
      .nak_merged                (nak_merged)
  );

  // TICKS AND RANDOM READY
  int cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle % TICK_CYCLES == TICK_CYCLES - 1) tick_now <= tick_now + 1'b1;
  end

  always @(negedge clk) begin
    consume_ready  <= !stall_drain && ($urandom_range(99) < ready_pct);
    activate_ready <= !stall_drain && ($urandom_range(99) < ready_pct);
    rfault_ready   <= ($urandom_range(99) < ready_pct);
    wake_ready     <= ($urandom_range(99) < ready_pct);
    ecn_ready      <= ($urandom_range(99) < ready_pct);
    arm_ready      <= !stall_arm && ($urandom_range(99) < ready_pct);
    retire_ready   <= ($urandom_range(99) < ready_pct);
    fault_ready    <= ($urandom_range(99) < ready_pct);
    error_ready    <= ($urandom_range(99) < ready_pct);
    // no draw of its own, so the committed seeds keep their traffic
    rsack_ready    <= (cycle % 4) != 3;
  end

  function automatic void fail(string msg);
    $display("FAIL %0t: %s", $time, msg);
    failures++;
  endfunction

  // BENCH CONTEXT CLIENT
  // The ACK agent and the builder model share client 2, so each locked
  // read-modify-write holds the port until its writeback.
  bit client_busy = 0;
  task automatic client_take();
    while (client_busy) @(negedge clk);
    client_busy = 1;
  endtask

  task automatic ctx_op(input logic [1:0] op, input logic [1:0] rec, input int conn,
                        input logic [7:0] gen, input logic [511:0] data,
                        output logic [511:0] result, output logic mismatch);
    @(negedge clk);
    b_valid = 1;
    b_op = op;
    b_rec = rec;
    b_conn = conn[CONN_W-1:0];
    b_gen = gen;
    b_data = data;
    do @(posedge clk); while (!req_ready[2]);
    @(negedge clk);
    b_valid  = 0;
    result   = '0;
    mismatch = 0;
    if (op == `VTR_CTX_OP_SNAPSHOT || op == `VTR_CTX_OP_LOCK) begin
      b_rsp_ready = 1;
      do @(posedge clk); while (!rsp_valid[2]);
      result   = rsp_data[1535:1024];
      mismatch = rsp_mismatch[2];
      @(negedge clk);
      b_rsp_ready = 0;
    end
  endtask

  task automatic rec_lock(input logic [1:0] rec, input int conn, output logic [511:0] value);
    logic mm;
    ctx_op(`VTR_CTX_OP_LOCK, rec, conn, conn_gen[conn], '0, value, mm);
    if (mm) fail("bench lock mismatch");
  endtask

  task automatic rec_write(input logic [1:0] rec, input int conn, input logic [511:0] value);
    logic [511:0] dummy;
    logic mm;
    ctx_op(`VTR_CTX_OP_WRITEBACK, rec, conn, conn_gen[conn], value, dummy, mm);
  endtask

  // Connection setup: READY with the connection's generation and the given
  // initial PSNs.
  int tx_init[NCONN];
  int rx_init[NCONN];
  task automatic create(input int conn);
    logic [511:0] value;
    value = '0;
    value[`VTR_CFG_STATE] = `VTR_CS_READY;
    value[`VTR_CFG_GEN] = conn_gen[conn];
    rec_write(`VTR_CTX_REC_CFG, conn, value);
    rec_lock(`VTR_CTX_REC_REQ, conn, value);
    value = '0;
    value[`VTR_REQ_NEXT_PSN] = tx_init[conn];
    value[`VTR_REQ_UNA_PSN] = tx_init[conn];
    value[`VTR_REQ_HIGH_SACK] = tx_init[conn];
    rec_write(`VTR_CTX_REC_REQ, conn, value);
    tx_acked[conn] = 0;
    read_credit[conn] = 0;
    reads_reported[conn] = 0;
    responses_placed[conn] = 0;
    rec_lock(`VTR_CTX_REC_RSP, conn, value);
    value = '0;
    value[`VTR_RSP_PLACED_PSN] = rx_init[conn];
    rec_write(`VTR_CTX_REC_RSP, conn, value);
  endtask

  // Responder record handling of an ACK request, as the builder does it.
  int acks_built[NCONN];
  int naks_built[NCONN];
  int stale_requests = 0;
  task automatic build_ack(input int conn, input logic [7:0] gen, input logic [7:0] syndrome);
    logic [511:0] value;
    if (gen != conn_gen[conn]) begin
      stale_requests++;
      return;
    end
    client_take();
    rec_lock(`VTR_CTX_REC_RSP, conn, value);
    value[`VTR_RSP_ECN_SEEN] = 1'b0;
    if (syndrome == `VTR_SYN_OK) value[`VTR_RSP_ACK_QUEUED] = 1'b0;
    rec_write(`VTR_CTX_REC_RSP, conn, value);
    client_busy = 0;
    if (syndrome == `VTR_SYN_OK) acks_built[conn]++;
    else naks_built[conn]++;
  endtask

  // ======================================================================
  // RECEIVE SIDE MODEL
  // ======================================================================
  typedef struct {
    logic [7:0] opcode;
    bit first;
    bit last;
    bit ack_req;
    int msg_id;
    int msg_len;
    int rslot;
  } rx_pkt_t;

  rx_pkt_t rx_pkts[NCONN][$];  // by PSN offset from rx_init
  bit rx_admitted[NCONN][int];
  int rx_expected[NCONN];  // offset of the first packet not admitted
  int exp_consume_seq[NCONN];
  int exp_consume_len[NCONN][$];
  int exp_rslot[NCONN][$];
  int rx_reads[NCONN];
  int rslot_next = 0;
  int restarts[NCONN];  // timer restarts seen, counted by the timer model
  int responses_placed[NCONN];  // last packets of READ_RESPONSEs placed
  int rto_resets[NCONN];  // arms that return the RTO and retries to their programmed values
  int advances[NCONN];  // ACK frames sent that move una

  task automatic rx_build(input int conn, input int messages);
    int send_seq = 0, read_seq = 0;
    for (int m = 0; m < messages; m++) begin
      int kind = $urandom_range(3);
      int packets = (kind == 2) ? 1 : $urandom_range(1, 3);
      int len = (packets - 1) * 1024 + $urandom_range(1, 1024);
      for (int p = 0; p < packets; p++) begin
        rx_pkt_t pkt;
        pkt.opcode = (kind == 0) ? `VTR_OPC_SEND : (kind == 1) ? `VTR_OPC_WRITE :
            (kind == 2) ? `VTR_OPC_READ_REQ : `VTR_OPC_READ_RESP;
        pkt.first = (p == 0);
        pkt.last = (p == packets - 1);
        pkt.ack_req = pkt.last && ($urandom_range(3) == 0);
        pkt.msg_len = len;
        pkt.msg_id = (kind == 0) ? send_seq : (kind == 3) ? read_seq : m;
        pkt.rslot = (kind == 2) ? rslot_next % 1024 : 0;
        rx_pkts[conn].push_back(pkt);
      end
      if (kind == 0) begin
        exp_consume_len[conn].push_back(len);
        send_seq++;
      end
      if (kind == 2) begin
        exp_rslot[conn].push_back(rslot_next % 1024);
        rslot_next++;
      end
      if (kind == 3) begin
        read_seq++;
      end
    end
    rx_reads[conn] = read_seq;
  endtask

  task automatic send_placed(input int conn, input int offset);
    rx_pkt_t pkt = rx_pkts[conn][offset];
    logic [63:0] map;
    int e;
    rx_admitted[conn][offset] = 1;
    e = rx_expected[conn];
    while (rx_admitted[conn].exists(e)) e++;
    rx_expected[conn] = e;
    map = '0;
    for (int i = 1; i < 64; i++) if (rx_admitted[conn].exists(e + i)) map[i] = 1'b1;
    @(negedge clk);
    placed_valid = 1;
    placed_conn = conn[CONN_W-1:0];
    placed_gen = conn_gen[conn] - 8'(old_gen_offset);
    placed_psn = rx_init[conn] + offset;
    placed_opcode = pkt.opcode;
    placed_flags = '0;
    placed_flags[`VTR_FLAG_ACK_REQ] = pkt.ack_req;
    placed_flags[`VTR_FLAG_LAST] = pkt.last;
    placed_flags[`VTR_FLAG_FIRST] = pkt.first;
    placed_msg_id = pkt.msg_id;
    placed_msg_len = pkt.msg_len;
    placed_ecn = ($urandom_range(7) == 0);
    placed_rslot = pkt.rslot[9:0];
    placed_snap_psn = rx_init[conn] + e;
    placed_snap_map = map;
    placed_gap_changed = 1'b0;
    placed_write_error = inject_write_error;
    do @(posedge clk); while (!placed_ready);
    @(negedge clk);
    placed_valid = 0;
    if (pkt.opcode == `VTR_OPC_READ_RESP && pkt.last && !inject_write_error && old_gen_offset == 0)
      responses_placed[conn]++;
  endtask

  task automatic send_dup(input int conn);
    @(negedge clk);
    dup_valid = 1;
    dup_conn  = conn[CONN_W-1:0];
    dup_gen   = conn_gen[conn];
    do @(posedge clk); while (!dup_ready);
    @(negedge clk);
    dup_valid = 0;
  endtask

  // Admission reserves a pending entry for a message end or read request
  // that lands above the expected PSN, and drops the packet when none is
  // free. The dropped packet is offered again later, as a retransmission.
  int reserve_refused = 0;
  function automatic bit needs_entry(input int conn, input int offset);
    rx_pkt_t pkt = rx_pkts[conn][offset];
    return offset != rx_expected[conn] && (pkt.opcode == `VTR_OPC_READ_REQ ||
        (pkt.last && (pkt.opcode == `VTR_OPC_SEND || pkt.opcode == `VTR_OPC_READ_RESP)));
  endfunction

  task automatic reserve_for(input int conn, input int offset, output bit granted);
    granted = 1;
    if (!needs_entry(conn, offset)) return;
    @(negedge clk);
    if (!pend_free) begin
      reserve_refused++;
      granted = 0;
      return;
    end
    pend_reserve = 1;
    @(negedge clk);
    pend_reserve = 0;
  endtask

  // Admission in random order inside a window of eight packets.
  bit rx_active[NCONN] = '{default: 1'b1};
  task automatic rx_traffic();
    int total = 0, sent = 0;
    for (int c = 0; c < NCONN; c++) if (rx_active[c]) total += rx_pkts[c].size() - rx_admitted[c].size();
    while (sent < total) begin
      int c = $urandom_range(NCONN - 1);
      int lo = rx_expected[c];
      int hi = lo + 8;
      int pick;
      bit granted;
      if (!rx_active[c]) continue;
      if (hi > rx_pkts[c].size()) hi = rx_pkts[c].size();
      if (lo >= hi) continue;
      if ($urandom_range(15) == 0) begin
        send_dup(c);
        continue;
      end
      pick = $urandom_range(lo, hi - 1);
      if (rx_admitted[c].exists(pick)) continue;
      reserve_for(c, pick, granted);
      if (!granted) continue;
      send_placed(c, pick);
      sent++;
    end
  endtask

  // Every packet that needs an entry was reserved, so none may wait for one.
  int table_stalls = 0;
  always @(posedge clk) if (!rst && placed_valid && dut.u_rx.in_stall) table_stalls++;

  // Receive outputs against the model.
  always @(posedge clk) begin
    if (!rst && consume_valid && consume_ready && consume_gen != conn_gen[consume_conn])
      fail($sformatf("conn %0d consume of generation %0d", consume_conn, consume_gen));
    if (!rst && activate_valid && activate_ready && activate_gen != conn_gen[activate_conn])
      fail($sformatf("conn %0d activate of generation %0d", activate_conn, activate_gen));
    if (!rst && consume_valid && consume_ready) begin
      automatic int c = consume_conn;
      if (exp_consume_len[c].size() == 0) fail($sformatf("conn %0d unexpected consume", c));
      else begin
        automatic int len = exp_consume_len[c].pop_front();
        if (consume_seq != exp_consume_seq[c][15:0] || consume_bytes != len)
          fail($sformatf(
               "conn %0d consume seq %0d bytes %0d, expected %0d %0d",
               c,
               consume_seq,
               consume_bytes,
               exp_consume_seq[c],
               len
               ));
        exp_consume_seq[c]++;
      end
    end
    if (!rst && activate_valid && activate_ready) begin
      automatic int c = activate_conn;
      if (exp_rslot[c].size() == 0) fail($sformatf("conn %0d unexpected activate", c));
      else begin
        automatic int slot = exp_rslot[c].pop_front();
        if (activate_rslot != slot)
          fail($sformatf("conn %0d activate slot %0d, expected %0d", c, activate_rslot, slot));
      end
    end
    if (!rst && rfault_valid && rfault_ready) begin
      if (rfaults_expected == 0 || rfault_status != `VTR_ST_HOST_ERROR)
        fail($sformatf("conn %0d unexpected receive fault %0h", rfault_conn, rfault_status));
      else rfaults_expected--;
    end
  end

  // Builder model for ACK requests. The NAK scenario holds it off to make
  // two refusals meet in the queue.
  bit ready_hold = 0;
  logic [CONN_W-1:0] ack_pending[$];
  logic [7:0] ack_pending_syn[$];
  logic [7:0] ack_pending_gen[$];
  always @(negedge clk)
    ackreq_ready <= !rst && !ready_hold && ack_pending.size() < 2 && ($urandom_range(
        99
    ) < ready_pct);
  int merges = 0;
  logic [23:0] last_nak_psn;
  always @(posedge clk) begin
    if (!rst && ackreq_valid && ackreq_ready) begin
      ack_pending.push_back(ackreq_conn);
      ack_pending_syn.push_back(ackreq_syndrome);
      ack_pending_gen.push_back(ackreq_gen);
      if (ackreq_syndrome != `VTR_SYN_OK) last_nak_psn <= ackreq_nak_psn;
    end
    if (!rst && nak_merged) merges++;
  end

  bit stop_agent = 0;
  task automatic ack_agent();
    while (!stop_agent) begin
      if (ack_pending.size() != 0) begin
        int c = ack_pending.pop_front();
        logic [7:0] syn = ack_pending_syn.pop_front();
        logic [7:0] gen = ack_pending_gen.pop_front();
        build_ack(c, gen, syn);
      end else @(negedge clk);
    end
  endtask

  task automatic rx_check_end();
    int resp_packets;
    logic [511:0] value;
    logic mm;
    client_take();
    for (int c = 0; c < NCONN; c++) begin
      if (rx_pkts[c].size() == 0) continue;
      ctx_op(`VTR_CTX_OP_SNAPSHOT, `VTR_CTX_REC_RSP, c, conn_gen[c], '0, value, mm);
      if (value[`VTR_RSP_PLACED_PSN] != 24'(rx_init[c] + rx_pkts[c].size()))
        fail($sformatf("conn %0d placed PSN %0h", c, value[`VTR_RSP_PLACED_PSN]));
      if (value[`VTR_RSP_PLACED_MAP] != 0 || value[`VTR_RSP_MSG_END] != 0 ||
          value[`VTR_RSP_READ_REQ] != 0)
        fail($sformatf("conn %0d bitmaps left", c));
      if (value[`VTR_RSP_ACK_QUEUED]) fail($sformatf("conn %0d ACK still queued", c));
      if (exp_consume_len[c].size() != 0 || exp_rslot[c].size() != 0)
        fail($sformatf(
             "conn %0d completions missing (%0d receives, %0d reads)",
             c,
             exp_consume_len[c].size(),
             exp_rslot[c].size()
             ));
      if (acks_built[c] == 0) fail($sformatf("conn %0d no ACK", c));
      // One plain restart per READ_RESPONSE packet, and one RTO reset per
      // completed read and per advance of una.
      resp_packets = 0;
      for (int k = 0; k < rx_pkts[c].size(); k++)
      if (rx_pkts[c][k].opcode == `VTR_OPC_READ_RESP) resp_packets++;
      if (restarts[c] != resp_packets)
        fail($sformatf("conn %0d %0d timer restarts, expected %0d", c, restarts[c], resp_packets));
      if (rto_resets[c] != rx_reads[c] + advances[c])
        fail($sformatf(
             "conn %0d %0d RTO resets, expected %0d", c, rto_resets[c], rx_reads[c] + advances[c]
             ));
      ctx_op(`VTR_CTX_OP_SNAPSHOT, `VTR_CTX_REC_REQ, c, conn_gen[c], '0, value, mm);
      if (value[`VTR_REQ_READ_DONE] != 16'(rx_reads[c]))
        fail($sformatf(
             "conn %0d reads done %0d, expected %0d", c, value[`VTR_REQ_READ_DONE], rx_reads[c]));
      if (reads_reported[c] != rx_reads[c])
        fail($sformatf(
             "conn %0d %0d completed reads retired, expected %0d", c, reads_reported[c], rx_reads[c]
             ));
    end
    client_busy = 0;
  endtask

  // ======================================================================
  // SEND SIDE MODEL
  // ======================================================================
  typedef struct {
    int first;  // PSN offset of the first packet
    int packets;
    bit is_read;
    int read_seq;
  } tx_msg_t;

  tx_msg_t tx_msgs[NCONN][$];
  int tx_next_msg[NCONN];  // next message to start
  int tx_cur_left[NCONN];  // packets left in the current message
  bit tx_got[NCONN][int];  // offsets received by the peer
  int tx_cum[NCONN];  // peer cumulative offset
  int tx_high_sent_ack[NCONN];  // highest SACKed offset delivered to the DUT
  int tx_max_cum_in[NCONN];  // highest cumulative offset delivered to the DUT
  int tx_retired[NCONN];  // messages retired
  int tx_acked[NCONN];  // end of the acknowledged messages named so far
  int read_credit[NCONN];  // completed READs not yet retired
  int reads_reported[NCONN];  // completed READs named by retire requests
  int tx_read_resp[NCONN];  // read responses placed
  bit tx_exp_allow[NCONN][int];  // offsets an expiry may mark, until each is resent
  int tx_rx_next[NCONN];  // receive-side offset for read responses
  int tx_sent[NCONN];  // offsets sent once
  int rnr_wakes[CONN_COUNT];
  int holes_sent = 0, hole_wakes = 0, ecn_sent = 0, ecn_seen = 0, rtx_packets = 0;
  int loss_pct = 5;

  typedef struct {
    int conn;
    int c;
    logic [63:0] map;
    bit ecn;
    int due;
  } ack_frame_t;
  ack_frame_t ack_flight[$];
  typedef struct {
    int conn;
    int offset;
    int due;
  } pkt_t;
  pkt_t data_flight[$];

  task automatic tx_build(input int conn, input int messages);
    int off = 0, reads = 0;
    for (int m = 0; m < messages; m++) begin
      tx_msg_t msg;
      msg.is_read = ($urandom_range(4) == 0);
      msg.packets = msg.is_read ? 1 : $urandom_range(1, 4);
      msg.first = off;
      msg.read_seq = reads;
      if (msg.is_read) reads++;
      off += msg.packets;
      tx_msgs[conn].push_back(msg);
    end
  endtask

  function automatic int tx_total(input int conn);
    tx_msg_t last = tx_msgs[conn][tx_msgs[conn].size()-1];
    return last.first + last.packets;
  endfunction

  // One builder decision on a locked requester record.
  task automatic builder_step(input int conn);
    logic [511:0] v;
    int n, u, out, hole;
    logic [63:0] holes;
    client_take();
    rec_lock(`VTR_CTX_REC_REQ, conn, v);
    n = 24'(v[`VTR_REQ_NEXT_PSN] - tx_init[conn]);
    u = 24'(v[`VTR_REQ_UNA_PSN] - tx_init[conn]);
    out = n - u;
    hole = -1;
    holes = v[`VTR_REQ_HOLES];
    if (!v[`VTR_REQ_RNR_WAIT]) begin
      for (int i = 0; i < out && i < 64; i++) begin
        if (holes[i] && hole < 0) hole = i;
      end
    end
    if (hole >= 0) begin
      // allowance check against what the DUT was told
      if (!(tx_high_sent_ack[conn] >= u + hole + 3) && !tx_exp_allow[conn].exists(u + hole) &&
          scenario != "nak")
        fail($sformatf(
             "conn %0d hole at %0d marked without SACK %0d", conn, u + hole, tx_high_sent_ack[conn]
             ));
      tx_exp_allow[conn].delete(u + hole);
      v[`VTR_REQ_HOLES] = v[`VTR_REQ_HOLES] & ~(64'd1 << hole);
      v[`VTR_REQ_RETRANSMITTED] = v[`VTR_REQ_RETRANSMITTED] | (64'd1 << hole);
      rtx_packets++;
      transmit(conn, u + hole);
    end else if (!v[`VTR_REQ_RNR_WAIT] && out < 64 &&
                 (tx_cur_left[conn] > 0 || tx_next_msg[conn] < tx_msgs[conn].size())) begin
      if (tx_cur_left[conn] == 0) begin
        tx_msg_t msg = tx_msgs[conn][tx_next_msg[conn]];
        if (msg.first != n) fail("builder model lost its place");
        tx_cur_left[conn] = msg.packets;
        v[`VTR_REQ_MSG_START] = v[`VTR_REQ_MSG_START] | (64'd1 << out);
        v[`VTR_REQ_TX_MSG_SEQ] = v[`VTR_REQ_TX_MSG_SEQ] + 1'b1;
        if (msg.is_read) v[`VTR_REQ_READ_SEQ] = v[`VTR_REQ_READ_SEQ] + 1'b1;
        tx_next_msg[conn]++;
      end
      tx_cur_left[conn]--;
      v[`VTR_REQ_CUR_VALID] = tx_cur_left[conn] != 0;
      v[`VTR_REQ_NEXT_PSN]  = v[`VTR_REQ_NEXT_PSN] + 1'b1;
      tx_sent[conn] = n + 1;
      transmit(conn, n);
    end
    rec_write(`VTR_CTX_REC_REQ, conn, v);
    client_busy = 0;
  endtask

  task automatic transmit(input int conn, input int offset);
    pkt_t p;
    if ($urandom_range(99) < loss_pct) return;
    p.conn = conn;
    p.offset = offset;
    p.due = cycle + $urandom_range(5, 60);
    data_flight.push_back(p);
  endtask

  // Peer: receives data, answers with ACK frames, serves reads in order.
  task automatic peer_step();
    for (int i = 0; i < data_flight.size(); i++) begin
      if (data_flight[i].due <= cycle) begin
        pkt_t p = data_flight[i];
        ack_frame_t a;
        data_flight.delete(i);
        tx_got[p.conn][p.offset] = 1;
        while (tx_got[p.conn].exists(tx_cum[p.conn])) tx_cum[p.conn]++;
        a.conn = p.conn;
        a.c = tx_cum[p.conn];
        a.map = '0;
        for (int k = 1; k < 64; k++) if (tx_got[p.conn].exists(a.c + k)) a.map[k] = 1'b1;
        a.ecn = ($urandom_range(9) == 0);
        a.due = cycle + $urandom_range(5, 80);
        if ($urandom_range(99) >= 10) ack_flight.push_back(a);
        return;
      end
    end
  endtask

  task automatic deliver_ack();
    for (int i = 0; i < ack_flight.size(); i++) begin
      if (ack_flight[i].due <= cycle) begin
        ack_frame_t a = ack_flight[i];
        int top = -1;
        ack_flight.delete(i);
        for (int k = 0; k < 64; k++) if (a.map[k]) top = k;
        send_ack(a.conn, a.c, a.map, a.ecn, `VTR_SYN_OK, 0);
        if (top > 0 && a.c + top > tx_high_sent_ack[a.conn]) tx_high_sent_ack[a.conn] = a.c + top;
        if (a.c > tx_max_cum_in[a.conn]) tx_max_cum_in[a.conn] = a.c;
        return;
      end
    end
  endtask

  task automatic send_ack(input int conn, input int c, input logic [63:0] map, input bit ecn,
                          input logic [7:0] syndrome, input int nak_offset);
    @(negedge clk);
    ackin_valid = 1;
    ackin_conn = conn[CONN_W-1:0];
    ackin_gen = conn_gen[conn];
    ackin_psn = tx_init[conn] + c;
    ackin_sack_base = tx_init[conn] + c;
    ackin_sack_map = map;
    ackin_syndrome = syndrome;
    ackin_nak_psn = tx_init[conn] + nak_offset;
    ackin_flags = {1'b0, ecn, |map, 5'b0};
    do @(posedge clk); while (!ackin_ready);
    @(negedge clk);
    ackin_valid = 0;
    if (ecn) ecn_sent++;
  endtask

  task automatic send_expiry(input int conn, input bit exceeded, input bit probe = 0);
    @(negedge clk);
    expiry_valid = 1;
    expiry_conn = conn[CONN_W-1:0];
    expiry_exceeded = exceeded;
    expiry_probe = probe;
    do @(posedge clk); while (!expiry_ready);
    @(negedge clk);
    expiry_valid = 0;
    expiry_probe = 0;
  endtask

  // A probe may mark the highest PSN sent, and una once a SACK has named a
  // PSN above it
  task automatic probe(input int conn);
    int u = tx_max_cum_in[conn];
    if (tx_sent[conn] > u) begin
      tx_exp_allow[conn][tx_sent[conn]-1] = 1;
      if (tx_high_sent_ack[conn] > u) tx_exp_allow[conn][u] = 1;
    end
    send_expiry(conn, 0, 1);
  endtask

  // An expiry marks una and every outstanding offset above the highest SACK
  task automatic expire(input int conn);
    int u = tx_max_cum_in[conn];
    int h = tx_high_sent_ack[conn];
    for (int p = u; p < tx_sent[conn]; p++) if (p == u || p > h) tx_exp_allow[conn][p] = 1;
    send_expiry(conn, 0);
  endtask

  // Read responses for READs whose request the peer holds, in read order.
  task automatic serve_reads(input int conn);
    int done = tx_read_resp[conn];
    for (int m = 0; m < tx_msgs[conn].size(); m++) begin
      tx_msg_t msg = tx_msgs[conn][m];
      if (msg.is_read && msg.read_seq == done && tx_got[conn].exists(msg.first)) begin
        rx_pkt_t pkt;
        int off = tx_rx_next[conn];
        pkt.opcode = `VTR_OPC_READ_RESP;
        pkt.first = 1;
        pkt.last = 1;
        pkt.ack_req = 0;
        pkt.msg_id = done;
        pkt.msg_len = 64;
        pkt.rslot = 0;
        rx_pkts[conn].push_back(pkt);
        send_placed(conn, off);
        tx_rx_next[conn]++;
        tx_read_resp[conn]++;
        return;
      end
    end
  endtask

  // Retirement checks, and the work-queue fetch's side of retirement: it
  // retires in sequence order up to the acknowledged limit, and a READ only
  // with a completed READ to its credit.
  always @(posedge clk) begin
    if (!rst && retire_valid && retire_ready) begin
      automatic int c = retire_conn;
      if (retire_seq != 16'(tx_acked[c]))
        fail($sformatf("conn %0d acknowledged from %0d, expected %0d", c, retire_seq, tx_acked[c]));
      if (retire_count == 0 && retire_reads == 0)
        fail($sformatf("conn %0d empty retire request", c));
      for (int k = 0; k < retire_count; k++) begin
        automatic int m = tx_acked[c] + k;
        if (m >= tx_msgs[c].size()) fail($sformatf("conn %0d acknowledged unsent message", c));
        else if (tx_msgs[c][m].first + tx_msgs[c][m].packets > tx_max_cum_in[c])
          fail($sformatf("conn %0d message %0d acknowledged before its ACK", c, m));
      end
      tx_acked[c] += retire_count;
      reads_reported[c] += retire_reads;
      read_credit[c] += retire_reads;
      if (reads_reported[c] > responses_placed[c])
        fail($sformatf(
             "conn %0d %0d reads completed with %0d responses placed",
             c,
             reads_reported[c],
             responses_placed[c]
             ));
      while (tx_retired[c] < tx_acked[c] && tx_retired[c] < tx_msgs[c].size()) begin
        automatic tx_msg_t msg = tx_msgs[c][tx_retired[c]];
        if (msg.is_read) begin
          if (read_credit[c] == 0) break;
          if (msg.read_seq >= tx_read_resp[c])
            fail($sformatf("conn %0d read %0d retired before its response", c, tx_retired[c]));
          read_credit[c]--;
        end
        tx_retired[c]++;
      end
    end
    if (!rst && wake_valid && wake_ready && wake_cause == `VTR_WAKE_HOLE) hole_wakes++;
    if (!rst && wake_valid && wake_ready && wake_cause == `VTR_WAKE_RNR) rnr_wakes[wake_conn]++;
    if (!rst && ecn_valid && ecn_ready) ecn_seen++;
  end

  // Messages named as acknowledged wholly by SACK: each must have sent its
  // last packet, and the peer must hold every packet of it. Message m of a
  // connection has transmit sequence m.
  int rsack_named = 0;
  bit rsack_seen[NCONN][int];
  always @(posedge clk) begin
    if (!rst && rsack_valid && rsack_ready && rsack_conn < NCONN) begin
      automatic int c = rsack_conn;
      if (rsack_map[0]) fail($sformatf("conn %0d: the message holding una named by SACK", c));
      if (rsack_gen != conn_gen[c]) fail($sformatf("conn %0d: SACK names of a stale generation", c));
      for (int k = 1; k < 64; k++) begin
        if (rsack_map[k] && (scenario == "tx" || scenario == "tail_drop" || scenario == "probe" ||
                            scenario == "probe_first")) begin
          automatic int m = int'(16'(rsack_seq + k));
          rsack_named++;
          rsack_seen[c][m] = 1;
          if (m >= tx_msgs[c].size()) begin
            fail($sformatf("conn %0d: SACK names message %0d, never built", c, m));
          end else begin
            automatic tx_msg_t msg = tx_msgs[c][m];
            if (msg.first + msg.packets > tx_sent[c])
              fail($sformatf("conn %0d: SACK names message %0d before its last packet", c, m));
            for (int off = msg.first; off < msg.first + msg.packets; off++)
            if (!tx_got[c].exists(off))
              fail($sformatf("conn %0d: SACK names message %0d, offset %0d not received", c, m,
                             off));
          end
        end
      end
    end
  end

  // Every fault of either side is reported once more to the register block.
  int faults_seen = 0;
  logic [CONN_W+15:0] errors_owed[$];
  logic [CONN_W+15:0] errors_early[$];
  always @(posedge clk) begin
    // The report and the fault leave separate queues, so either can come first.
    if (!rst && fault_valid && fault_ready) begin
      errors_owed.push_back({fault_conn, fault_gen, fault_status});
      faults_seen++;
    end
    if (!rst && rfault_valid && rfault_ready)
      errors_owed.push_back({rfault_conn, rfault_gen, rfault_status});
    if (!rst && error_valid && error_ready) errors_early.push_back({error_conn, error_gen, error_status});
    for (int e = errors_early.size() - 1; e >= 0; e--) begin
      automatic int found = -1;
      foreach (errors_owed[k]) if (found < 0 && errors_owed[k] == errors_early[e]) found = k;
      if (found >= 0) begin
        errors_owed.delete(found);
        errors_early.delete(e);
      end
    end
  end

  // Statistics pulses against what the bench sent and saw
  int naks_sent[4], nak_pulses[4], echo_pulses = 0, expiries_sent = 0, timeout_pulses = 0;
  int exceeded_faults = 0, exceeded_pulses = 0, holes_counted = 0;
  always @(posedge clk) begin
    if (!rst) begin
      if (ackin_valid && ackin_ready && ackin_syndrome != 0) naks_sent[ackin_syndrome]++;
      if (expiry_valid && expiry_ready && !expiry_probe) expiries_sent++;
      if (fault_valid && fault_ready && fault_status == `VTR_ST_RETRY_EXCEEDED) exceeded_faults++;
      nak_pulses[1] += stat_nak_rnr;
      nak_pulses[2] += stat_nak_access;
      nak_pulses[3] += stat_nak_invalid;
      echo_pulses += stat_ecn_echo;
      timeout_pulses += stat_timeout;
      exceeded_pulses += stat_retry_exceeded;
      holes_counted += stat_holes_marked;
    end
  end

  task automatic check_stats();
    int echoes_sent = ecn_sent;
    for (int k = 1; k < 4; k++)
    if (nak_pulses[k] != naks_sent[k])
      fail($sformatf("syndrome %0d: %0d NAK pulses for %0d NAKs", k, nak_pulses[k], naks_sent[k]));
    if (echo_pulses != echoes_sent)
      fail($sformatf("%0d ECN echo pulses for %0d echoes", echo_pulses, echoes_sent));
    if (timeout_pulses != expiries_sent)
      fail($sformatf("%0d timeout pulses for %0d expiries", timeout_pulses, expiries_sent));
    if (exceeded_pulses != exceeded_faults)
      fail($sformatf("%0d retry-limit pulses for %0d faults", exceeded_pulses, exceeded_faults));
    if (holes_counted < rtx_packets)
      fail($sformatf("%0d holes counted, %0d resent", holes_counted, rtx_packets));
    $display("stats: NAKs %0d/%0d/%0d, echoes %0d, timeouts %0d, holes marked %0d, resent %0d",
             nak_pulses[1], nak_pulses[2], nak_pulses[3], echo_pulses, timeout_pulses,
             holes_counted, rtx_packets);
  endtask

  // Timer model: armed state per connection from the engine's commands and
  // the builder's arms.
  bit armed[NCONN];
  int arm_seen[NCONN];
  always @(posedge clk) begin
    if (!rst && arm_valid && arm_ready && arm_conn < NCONN) begin
      armed[arm_conn] = !arm_cancel;
      arm_seen[arm_conn]++;
      if (!arm_cancel && !arm_backoff) restarts[arm_conn]++;
      if (arm_backoff) rto_resets[arm_conn]++;
    end
    if (!rst && builder_arm && builder_arm_conn < NCONN) begin
      armed[builder_arm_conn] = 1;
    end
  end

  task automatic tx_traffic();
    int idle_cycles[NCONN];
    bit all_done;
    do begin
      int c = $urandom_range(NCONN - 1);
      int progress_before = tx_retired[c] + tx_max_cum_in[c];
      builder_step(c);
      peer_step();
      deliver_ack();
      peer_step();
      deliver_ack();
      serve_reads(c);
      if (ack_flight.size() == 0 && data_flight.size() == 0) begin
        for (int k = 0; k < NCONN; k++) begin
          idle_cycles[k]++;
          // The builder's own arm on every send is not modelled, so a
          // connection with packets outstanding also gets its expiry.
          if (idle_cycles[k] > 40 && (armed[k] || tx_max_cum_in[k] < tx_sent[k])) begin
            expire(k);
            idle_cycles[k] = 0;
          end else if (idle_cycles[k] == 20 && tx_max_cum_in[k] < tx_sent[k] &&
                       $urandom_range(1) == 0) begin
            probe(k);
          end
        end
      end
      if (tx_retired[c] + tx_max_cum_in[c] != progress_before) idle_cycles[c] = 0;
      all_done = 1;
      for (int k = 0; k < NCONN; k++) if (tx_retired[k] != tx_msgs[k].size()) all_done = 0;
    end while (!all_done);
  endtask

  // ======================================================================
  // SCENARIOS
  // ======================================================================
  // The builder's own arm, as the timer takes it.
  task automatic pulse_builder_arm(input int conn);
    @(negedge clk);
    builder_arm = 1;
    builder_arm_conn = conn[CONN_W-1:0];
    @(negedge clk);
    builder_arm = 0;
  endtask

  // A cancel still queued for the timer when the builder arms the same
  // connection for a new packet must not stop that timer.
  task automatic arm_race_directed();
    int c = 3;
    tx_msgs[c].delete();
    tx_msgs[c].push_back('{first: 0, packets: 1, is_read: 0, read_seq: 0});
    tx_msgs[c].push_back('{first: 1, packets: 1, is_read: 0, read_seq: 0});
    loss_pct = 100;
    builder_step(c);
    pulse_builder_arm(c);
    repeat (20) @(posedge clk);
    if (!armed[c]) fail("timer not armed after the first packet");
    stall_arm = 1;
    repeat (2) @(posedge clk);
    tx_max_cum_in[c] = 1;
    send_ack(c, 1, 64'b0, 0, `VTR_SYN_OK, 0);
    wait (arm_valid);
    builder_step(c);
    pulse_builder_arm(c);
    stall_arm = 0;
    wait (!arm_valid);
    repeat (4) @(posedge clk);
    if (!armed[c]) fail("a stale cancel stopped the timer of an outstanding packet");
    tx_max_cum_in[c] = 2;
    send_ack(c, 2, 64'b0, 0, `VTR_SYN_OK, 0);
    repeat (40) @(posedge clk);
    if (armed[c]) fail("timer still armed with nothing outstanding");
    if (tx_retired[c] != 2) fail($sformatf("retired %0d of 2", tx_retired[c]));
  endtask

  // Two packets of conn 3 that need pending entries wait at the receiver
  // side's intake, behind a full restart queue, while a command clears
  // conn 3. Neither may run after the clear.
  task automatic rx_intake_directed();
    int cycles;
    rx_forget(1);
    rx_forget(3);
    for (int k = 0; k < 8; k++)
    rx_pkts[1].push_back('{opcode: `VTR_OPC_READ_RESP, first: k == 0, last: 0, ack_req: 0,
                           msg_id: 0, msg_len: 64 * 16, rslot: 0});
    for (int k = 0; k < 4; k++)
    rx_pkts[3].push_back('{opcode: `VTR_OPC_SEND, first: 1, last: 1, ack_req: 0, msg_id: k,
                           msg_len: 100, rslot: 0});
    stall_arm = 1;
    for (int k = 0; k < 7; k++) send_placed(1, k);
    repeat (40) @(posedge clk);
    $display("rx_intake: %0d events at the intake after conn 1", dut.u_rx.intake_count_reg);
    fork
      begin
        send_placed(3, 1);
        send_placed(3, 3);
      end
    join_none
    repeat (40) @(posedge clk);
    if (dut.u_rx.intake_count_reg != 2) begin
      fail($sformatf("%0d events wait at the intake, expected 2", dut.u_rx.intake_count_reg));
    end
    send_cmd(3, cycles);
    stall_arm = 0;
    repeat (200) @(posedge clk);
    if (held_state(3) != 0)
      fail($sformatf("conn 3 holds %0d pending entries after its command", held_state(3)));
    if (dut.u_rx.intake_count_reg != 0) fail("events left at the intake");
    if (dut.u_rx.reserved_reg != 0) fail("a table reservation was left after the command");
  endtask

  // The builder's arm for a packet reaches the timer only after the cancel
  // that the packet's ACK sent, so the timer runs with nothing outstanding.
  // Its expiry must stop the timer and undo the backoff it counted.
  task automatic late_arm_directed();
    int c = 3;
    int resets_before;
    tx_msgs[c].delete();
    tx_msgs[c].push_back('{first: 0, packets: 1, is_read: 0, read_seq: 0});
    loss_pct = 100;
    builder_step(c);
    tx_max_cum_in[c] = 1;
    send_ack(c, 1, 64'b0, 0, `VTR_SYN_OK, 0);
    repeat (40) @(posedge clk);
    if (armed[c]) fail("timer armed after the ACK of the only packet");
    pulse_builder_arm(c);
    repeat (4) @(posedge clk);
    resets_before = rto_resets[c];
    send_expiry(c, 0);
    repeat (40) @(posedge clk);
    if (armed[c]) fail("timer still armed after an expiry with nothing outstanding");
    if (rto_resets[c] != resets_before + 1)
      fail("the expiry with nothing outstanding left the RTO doubled");
    if (tx_retired[c] != 1) fail($sformatf("retired %0d of 1", tx_retired[c]));
  endtask

  // An ordinary request waits at the port for the builder when a NAK of
  // another connection arrives. The offered request must stay on the port,
  // and both must be built.
  task automatic ackreq_hold_directed();
    ready_hold = 1;
    send_dup(0);
    wait (ackreq_valid);
    repeat (3) @(posedge clk);
    @(negedge clk);
    nak_valid = 1;
    nak_conn = 1;
    nak_gen = conn_gen[1];
    nak_psn = 24'h20;
    nak_syndrome = `VTR_SYN_RNR;
    do @(posedge clk); while (!nak_ready);
    @(negedge clk);
    nak_valid = 0;
    repeat (10) @(posedge clk);
    if (!ackreq_valid || ackreq_conn != 0 || ackreq_syndrome != `VTR_SYN_OK)
      fail("the offered ACK request left the port before it was taken");
    ready_hold = 0;
    repeat (60) @(posedge clk);
    if (acks_built[0] != 1) fail($sformatf("%0d ACKs built for conn 0, expected 1", acks_built[0]));
    if (naks_built[1] != 1) fail($sformatf("%0d NAKs built for conn 1, expected 1", naks_built[1]));
  endtask

  // An RNR NAK of conn 1 waits at the intake, behind a full timer queue,
  // while a command clears conn 1. It must leave no RNR wait, wake-up or
  // timer command behind.
  task automatic cmd_intake_directed();
    int cycles, arms_before;
    loss_pct = 100;
    tx_msgs[0].delete();
    for (int m = 0; m < 6; m++) tx_msgs[0].push_back('{first: m, packets: 1, is_read: 0, read_seq: 0});
    tx_msgs[1].delete();
    tx_msgs[1].push_back('{first: 0, packets: 2, is_read: 0, read_seq: 0});
    repeat (6) builder_step(0);
    repeat (2) builder_step(1);
    stall_arm = 1;
    for (int k = 1; k <= 4; k++) begin
      tx_max_cum_in[0] = k;
      send_ack(0, k, 64'b0, 0, `VTR_SYN_OK, 0);
    end
    send_ack(1, 0, 64'b0, 0, `VTR_SYN_RNR, 0);
    repeat (10) @(posedge clk);
    if (dut.u_tx.i_valid_reg !== 1'b1) fail("the RNR NAK did not wait at the intake");
    send_cmd(1, cycles);
    arms_before = arm_seen[1];
    stall_arm = 0;
    repeat (cfg_rnr_delay * TICK_CYCLES * 2) @(posedge clk);
    if (held_state(1) != 0) fail("an event that met the command left an RNR wait");
    if (rnr_wakes[1] != 0) fail("an event that met the command ended an RNR wait");
    if (arm_seen[1] != arms_before) fail("an event that met the command sent a timer command");
  endtask

  // A SEND, a READ and a SEND, all acknowledged before the READ's response:
  // the first SEND retires at once, the READ and the SEND behind it only
  // once the response has completed the READ.
  task automatic retire_directed();
    int c = 2;
    tx_msgs[c].delete();
    tx_msgs[c].push_back('{first: 0, packets: 1, is_read: 0, read_seq: 0});
    tx_msgs[c].push_back('{first: 1, packets: 1, is_read: 1, read_seq: 0});
    tx_msgs[c].push_back('{first: 2, packets: 1, is_read: 0, read_seq: 0});
    loss_pct = 100;
    repeat (3) builder_step(c);
    tx_max_cum_in[c] = 3;
    send_ack(c, 3, 64'b0, 0, `VTR_SYN_OK, 0);
    repeat (40) @(posedge clk);
    if (tx_acked[c] != 3) fail($sformatf("%0d of 3 messages acknowledged", tx_acked[c]));
    if (tx_retired[c] != 1)
      fail($sformatf("%0d messages retired while the READ waits, expected 1", tx_retired[c]));
    if (!armed[c]) fail("timer stopped while the READ waits");
    tx_got[c][1] = 1;
    serve_reads(c);
    repeat (60) @(posedge clk);
    if (reads_reported[c] != 1) fail($sformatf("%0d completed reads named", reads_reported[c]));
    if (tx_retired[c] != 3)
      fail($sformatf("%0d messages retired after the response, expected 3", tx_retired[c]));
    if (armed[c]) fail("timer still armed with nothing outstanding");
  endtask

  // The peer's ACK for everything it holds, as deliver_ack records it
  task automatic tail_ack(input int c);
    logic [63:0] map = '0;
    int top = 0;
    while (tx_got[c].exists(tx_cum[c])) tx_cum[c]++;
    for (int k = 1; k < 64; k++)
    if (tx_got[c].exists(tx_cum[c] + k)) begin
      map[k] = 1'b1;
      top = k;
    end
    tx_max_cum_in[c] = tx_cum[c];
    if (top > 0 && tx_cum[c] + top > tx_high_sent_ack[c]) tx_high_sent_ack[c] = tx_cum[c] + top;
    send_ack(c, tx_cum[c], map, 0, `VTR_SYN_OK, 0);
  endtask

  // Twelve packets of which the peer holds only those named in got. The
  // builder resends what the SACKs mark, each packet is answered at once,
  // and the timer expires only when nothing is left to send.
  task automatic tail_case(input int c, input int got[$]);
    int expiries = 0, sent_before;
    tx_msgs[c].delete();
    for (int m = 0; m < 12; m++)
      tx_msgs[c].push_back('{first: m, packets: 1, is_read: 0, read_seq: 0});
    loss_pct = 0;
    repeat (12) builder_step(c);
    data_flight.delete();
    foreach (got[k]) tx_got[c][got[k]] = 1;
    tail_ack(c);
    while (1) begin
      do begin
        repeat (20) @(posedge clk);
        sent_before = rtx_packets;
        builder_step(c);
        while (data_flight.size() != 0) begin
          pkt_t p = data_flight.pop_front();
          tx_got[c][p.offset] = 1;
          tail_ack(c);
        end
      end while (rtx_packets != sent_before);
      if (tx_max_cum_in[c] == 12 || expiries == 12) break;
      expire(c);
      expiries++;
    end
    repeat (40) @(posedge clk);
    $display("tail_drop: conn %0d, %0d of 12 held, %0d expiries", c, got.size(), expiries);
    if (tx_max_cum_in[c] != 12 || tx_retired[c] != 12)
      fail($sformatf("conn %0d: %0d of 12 packets acknowledged, %0d retired", c, tx_max_cum_in[c],
                     tx_retired[c]));
    if (expiries != 1)
      fail($sformatf("conn %0d: %0d expiries to recover the dropped packets, expected 1", c,
                     expiries));
  endtask

  // The READ flood case: with the pending table full, admission drops the
  // READ_REQUESTs above it, and the receiver frees its entries once the hole
  // fills. The sender then holds dropped packets that no SACK marks, and one
  // expiry must bring all of them back.
  task automatic tail_drop_directed();
    int dropped[$];
    bit granted;

    // receiver: table full, drops, entries free again
    rx_active = '{1, 0, 0, 0};
    for (int m = 0; m < PEND_DEPTH + 8; m++) begin
      rx_pkts[0].push_back('{opcode: `VTR_OPC_READ_REQ, first: 1, last: 1, ack_req: 0, msg_id: m,
                             msg_len: 64, rslot: m});
      exp_rslot[0].push_back(m);
    end
    for (int off = 1; off < rx_pkts[0].size(); off++) begin
      reserve_for(0, off, granted);
      if (granted) send_placed(0, off);
      else dropped.push_back(off);
    end
    if (dropped.size() != 7)
      fail($sformatf("%0d READ_REQUESTs dropped with the table full, expected 7", dropped.size()));
    if (pend_free) fail("pending table not full");
    send_placed(0, 0);
    for (int k = 0; k < 200 && !pend_free; k++) @(posedge clk);
    if (!pend_free) fail("pending entries not freed after the hole filled");
    foreach (dropped[k]) begin
      reserve_for(0, dropped[k], granted);
      if (!granted) fail($sformatf("retransmitted offset %0d refused", dropped[k]));
      else send_placed(0, dropped[k]);
    end

    // sender: the last eight dropped with nothing SACKed, then with one
    // packet in the middle of the dropped run SACKed
    tail_case(1, '{0, 1, 2, 3});
    tail_case(3, '{0, 1, 2, 3, 7});
    if (rsack_seen[1].size() != 0) fail("conn 1: a message named by SACK with none acknowledged");
    if (!rsack_seen[3].exists(7)) fail("conn 3: message 7, acknowledged by SACK, not named");
    stop_agent = 1;
    repeat (20) @(posedge clk);
    rx_check_end();
  endtask

  // Tail-loss probes on twelve one-packet messages. The probe must resend
  // exactly the highest PSN when the peer lacks it, una instead when a SACK
  // names the highest PSN, and nothing when both were resent already or
  // when nothing is outstanding. It never arms or cancels the timer.
  task automatic probe_case(input int c, input int got[$], input bit resend_first,
                            input int expected, input int offset = 11);
    int sent_before, arms_before, timeouts_before;
    tx_msgs[c].delete();
    for (int m = 0; m < 12; m++)
      tx_msgs[c].push_back('{first: m, packets: 1, is_read: 0, read_seq: 0});
    loss_pct = 0;
    repeat (12) builder_step(c);
    data_flight.delete();
    foreach (got[k]) tx_got[c][got[k]] = 1;
    tail_ack(c);
    repeat (20) @(posedge clk);
    if (resend_first) begin
      tx_exp_allow[c][11] = 1;
      send_expiry(c, 0);
      repeat (20) @(posedge clk);
      sent_before = rtx_packets;
      builder_step(c);
      data_flight.delete();
      if (rtx_packets != sent_before + 1) fail($sformatf("conn %0d: expiry resent nothing", c));
      tx_exp_allow[c].delete();
    end
    sent_before = rtx_packets;
    arms_before = arm_seen[c];
    timeouts_before = timeout_pulses;
    probe(c);
    repeat (40) @(posedge clk);
    builder_step(c);
    repeat (20) @(posedge clk);
    if (rtx_packets - sent_before != expected)
      fail($sformatf("conn %0d: probe resent %0d packets, expected %0d", c,
                     rtx_packets - sent_before, expected));
    if (arm_seen[c] != arms_before) fail($sformatf("conn %0d: probe sent a timer command", c));
    if (timeout_pulses != timeouts_before) fail($sformatf("conn %0d: probe counted as timeout", c));
    while (data_flight.size() != 0) begin
      pkt_t p = data_flight.pop_front();
      if (p.offset != offset) fail($sformatf("conn %0d: probe resent offset %0d", c, p.offset));
      tx_got[c][p.offset] = 1;
      tail_ack(c);
    end
    repeat (40) @(posedge clk);
    $display("probe: conn %0d, %0d of 12 held, %0d resent", c, got.size(),
             rtx_packets - sent_before);
  endtask

  task automatic probe_directed();
    int resent_before;
    // the last packet lost: one probe recovers it with no expiry
    probe_case(0, '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10}, 0, 1);
    if (tx_max_cum_in[0] != 12 || tx_retired[0] != 12)
      fail($sformatf("conn 0: %0d of 12 acknowledged after the probe", tx_max_cum_in[0]));
    // the last four lost: only the highest is resent
    probe_case(2, '{0, 1, 2, 3, 4, 5, 6, 7}, 0, 1);
    // the highest PSN selectively acknowledged and the two below it
    // missing: una alone is resent
    probe_case(1, '{0, 1, 2, 3, 4, 5, 6, 7, 8, 11}, 0, 1, 9);
    if (!rsack_seen[1].exists(11)) fail("conn 1: the last message, acknowledged by SACK, not named");
    if (rsack_seen[1].exists(9) || rsack_seen[1].exists(10))
      fail("conn 1: a message not yet received named by SACK");
    // the highest PSN already resent since the last timeout
    probe_case(3, '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10}, 1, 0);
    // nothing outstanding
    resent_before = rtx_packets;
    probe(0);
    repeat (40) @(posedge clk);
    builder_step(0);
    if (rtx_packets != resent_before) fail("probe with nothing outstanding resent a packet");
  endtask

  // Requester record with a HIGH_SACK value that no SACK of this window
  // named, as a create leaves it or a pass of the PSN space brings it back
  task automatic stale_high(input int c, input int high);
    logic [511:0] value;
    client_take();
    rec_lock(`VTR_CTX_REC_REQ, c, value);
    value[`VTR_REQ_HIGH_SACK] = 24'(tx_init[c] + high);
    value[`VTR_REQ_HIGH_VALID] = 1'b0;
    rec_write(`VTR_CTX_REC_REQ, c, value);
    client_busy = 0;
  endtask

  // Probe after one lost packet, and the probe and ACK of a window that a
  // stale HIGH_SACK value falls into
  task automatic probe_first_directed();
    int sent_before, timeouts_before;

    // one packet, lost, HIGH_SACK at its PSN
    tx_msgs[0].delete();
    tx_msgs[0].push_back('{first: 0, packets: 1, is_read: 0, read_seq: 0});
    loss_pct = 100;
    stale_high(0, 0);
    builder_step(0);
    sent_before = rtx_packets;
    timeouts_before = timeout_pulses;
    probe(0);
    repeat (40) @(posedge clk);
    loss_pct = 0;
    builder_step(0);
    if (rtx_packets - sent_before != 1)
      fail($sformatf("conn 0: probe of the lone packet resent %0d packets, expected 1",
                     rtx_packets - sent_before));
    while (data_flight.size() != 0) begin
      pkt_t p = data_flight.pop_front();
      tx_got[0][p.offset] = 1;
      tail_ack(0);
    end
    repeat (40) @(posedge clk);
    if (tx_max_cum_in[0] != 1 || tx_retired[0] != 1)
      fail($sformatf("conn 0: lone packet not acknowledged after the probe (%0d retired)",
                     tx_retired[0]));
    if (timeout_pulses != timeouts_before) fail("conn 0: probe counted as timeout");

    // eight packets, the peer holds only the first, HIGH_SACK value at the last
    tx_msgs[1].delete();
    for (int m = 0; m < 8; m++)
      tx_msgs[1].push_back('{first: m, packets: 1, is_read: 0, read_seq: 0});
    stale_high(1, 7);
    repeat (8) builder_step(1);
    data_flight.delete();
    tx_got[1][0] = 1;
    tail_ack(1);
    repeat (20) @(posedge clk);
    sent_before = rtx_packets;
    builder_step(1);
    if (rtx_packets != sent_before) fail("conn 1: an ACK without SACK marked holes");
    probe(1);
    repeat (40) @(posedge clk);
    builder_step(1);
    if (rtx_packets - sent_before != 1)
      fail($sformatf("conn 1: probe resent %0d packets, expected 1", rtx_packets - sent_before));
    while (data_flight.size() != 0) begin
      pkt_t p = data_flight.pop_front();
      if (p.offset != 7) fail($sformatf("conn 1: probe resent offset %0d", p.offset));
    end
    for (int off = 0; off < 8; off++) tx_got[1][off] = 1;
    tail_ack(1);
    repeat (40) @(posedge clk);
    if (tx_retired[1] != 8) fail($sformatf("conn 1: %0d of 8 retired", tx_retired[1]));
  endtask

  // ACK_COALESCE 2: a WRITE, its duplicate, then the next WRITE. The
  // duplicate's ACK restarts the count, so only the third packet applied
  // after it asks again.
  task automatic coalesce_dup_directed();
    int built;
    cfg_ack_coalesce = 7'd2;
    for (int m = 0; m < 3; m++)
      rx_pkts[0].push_back('{opcode: `VTR_OPC_WRITE, first: 1, last: 1, ack_req: 0, msg_id: m,
                             msg_len: 64, rslot: 0});
    send_placed(0, 0);
    repeat (60) @(posedge clk);
    if (acks_built[0] != 0) fail($sformatf("%0d ACKs after one WRITE, expected 0", acks_built[0]));
    send_dup(0);
    repeat (60) @(posedge clk);
    if (acks_built[0] != 1)
      fail($sformatf("%0d ACKs after the duplicate, expected 1", acks_built[0]));
    send_placed(0, 1);
    repeat (60) @(posedge clk);
    built = acks_built[0];
    if (built != 1)
      fail($sformatf("%0d ACKs after one WRITE since the last ACK, expected 1", built));
    send_placed(0, 2);
    repeat (60) @(posedge clk);
    if (acks_built[0] != 2)
      fail($sformatf("%0d ACKs after two WRITEs since the last ACK, expected 2", acks_built[0]));
    $display("coalesce_dup: %0d ACKs built", acks_built[0]);
  endtask

  task automatic reset_bench(input int cycles);
    rst = 1;
    placed_valid = 0;
    dup_valid = 0;
    ackin_valid = 0;
    expiry_valid = 0;
    nak_valid = 0;
    cmd_valid = 0;
    b_valid = 0;
    b_rsp_ready = 0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst = 0;
  endtask

  task automatic nak_directed();
    logic [511:0] v;
    logic [63:0] holes;
    logic mm;
    int start_tick;
    // four packets in two messages, then an RNR NAK for the second packet
    tx_msgs[0].delete();
    tx_msgs[0].push_back('{first: 0, packets: 2, is_read: 0, read_seq: 0});
    tx_msgs[0].push_back('{first: 2, packets: 2, is_read: 0, read_seq: 0});
    loss_pct = 100;
    repeat (4) builder_step(0);
    // The NAK selectively acknowledges PSN 2, and an ACK during the wait
    // acknowledges 3 as well, which also makes 0 a hole (0 + 3 <= 3).
    send_ack(0, 0, 64'b100, 0, `VTR_SYN_RNR, 1);
    start_tick = tick_now;
    send_ack(0, 0, 64'b1100, 0, `VTR_SYN_OK, 0);
    wait (wake_valid && wake_ready && wake_cause == `VTR_WAKE_RNR);
    if (tick_now - start_tick < cfg_rnr_delay)
      fail($sformatf("RNR wait ended after %0d ticks", tick_now - start_tick));
    client_take();
    ctx_op(`VTR_CTX_OP_SNAPSHOT, `VTR_CTX_REC_REQ, 0, conn_gen[0], '0, v, mm);
    client_busy = 0;
    holes = v[`VTR_REQ_HOLES];
    if (v[`VTR_REQ_RNR_WAIT] || holes[3:0] != 4'b0011)
      fail($sformatf("after RNR wait holes %0h", holes[3:0]));
    // cumulative over the first message, then an access NAK inside the second
    tx_max_cum_in[0] = 2;
    send_ack(0, 2, 64'b0, 0, `VTR_SYN_ACCESS, 3);
    wait (fault_valid && fault_ready);
    if (fault_status != `VTR_ST_REMOTE_ACCESS || fault_seq != 16'd1)
      fail($sformatf("access NAK fault status %0h seq %0d", fault_status, fault_seq));
    repeat (20) @(posedge clk);
    if (tx_retired[0] != 1) fail($sformatf("retired %0d after access NAK", tx_retired[0]));
    // conn 0 is now in error: a second access NAK and an expiry act on nothing
    faults_seen = 0;
    send_ack(0, 4, 64'b0, 0, `VTR_SYN_ACCESS, 4);
    send_expiry(0, 1);
    repeat (40) @(posedge clk);
    if (faults_seen != 0) fail($sformatf("%0d faults after the connection's error", faults_seen));
    if (tx_retired[0] != 1) fail($sformatf("retired %0d after the error", tx_retired[0]));
    // an expiry past the retry limit on conn 2, with one message out
    tx_msgs[2].delete();
    tx_msgs[2].push_back('{first: 0, packets: 1, is_read: 0, read_seq: 0});
    builder_step(2);
    send_expiry(2, 1);
    wait (fault_valid && fault_ready);
    if (fault_status != `VTR_ST_RETRY_EXCEEDED || fault_seq != 16'd0 || fault_conn != 2)
      fail($sformatf(
           "expiry fault conn %0d status %0h seq %0d", fault_conn, fault_status, fault_seq));
    // NAK requests from admission: a second one for the connection is merged
    @(negedge clk);
    nak_valid = 1;
    nak_conn = 1;
    nak_gen = 1;
    nak_psn = 24'h10;
    nak_syndrome = `VTR_SYN_RNR;
    ready_hold = 1;
    do @(posedge clk); while (!nak_ready);
    @(negedge clk);
    nak_psn = 24'h11;
    do @(posedge clk); while (!nak_ready);
    @(negedge clk);
    nak_valid  = 0;
    ready_hold = 0;
    repeat (40) @(posedge clk);
    if (naks_built[1] != 1) fail($sformatf("%0d NAKs built, expected 1", naks_built[1]));
    // a host write error is a receive fault, reported to the register block as
    // well, and it waits behind a consume that was drained before it
    rx_pkts[3].push_back('{opcode: `VTR_OPC_SEND, first: 1, last: 1, ack_req: 0, msg_id: 0,
                           msg_len: 100, rslot: 0});
    rx_pkts[3].push_back('{opcode: `VTR_OPC_WRITE, first: 1, last: 1, ack_req: 0, msg_id: 1,
                           msg_len: 64, rslot: 0});
    exp_consume_len[3].push_back(100);
    stall_drain = 1;
    send_placed(3, 0);
    repeat (30) @(posedge clk);
    rfaults_expected = 1;
    inject_write_error = 1;
    send_placed(3, 1);
    inject_write_error = 0;
    repeat (40) @(posedge clk);
    if (rfaults_expected == 0) fail("receive fault taken ahead of a waiting consume");
    stall_drain = 0;
    repeat (40) @(posedge clk);
    if (rfaults_expected != 0) fail("no receive fault for a host write error");
    if (exp_consume_len[3].size() != 0) fail("consume ahead of the receive fault missing");
    if (merges != 1 || last_nak_psn != 24'h10)
      fail($sformatf("%0d NAKs merged, PSN %0h named", merges, last_nak_psn));
  endtask

  // ======================================================================
  // RATES
  // ======================================================================
  // Back-to-back in-order packets of one opcode, offered with valid held
  // high, on the given number of connections in turn. Returns cycles per
  // event and the ACKs the builder model built meanwhile.
  task automatic rx_rate(input int conns, input int events, input logic [7:0] opcode,
                         output real per_event, output int acks);
    int first_cycle, last_cycle, next_offset[NCONN], acks_before;
    acks_before = 0;
    for (int c = 0; c < conns; c++) acks_before += acks_built[c];
    for (int c = 0; c < conns; c++) next_offset[c] = rx_pkts[c].size();
    for (int k = 0; k < events; k++) begin
      int c = k % conns;
      rx_pkt_t pkt;
      pkt.opcode = opcode;
      pkt.first = 1;
      pkt.last = 1;
      pkt.ack_req = 0;
      pkt.msg_id = (opcode == `VTR_OPC_SEND) ? exp_consume_seq[c] + exp_consume_len[c].size() : 0;
      pkt.msg_len = 64;
      pkt.rslot = 0;
      rx_pkts[c].push_back(pkt);
      if (opcode == `VTR_OPC_SEND) exp_consume_len[c].push_back(64);
    end
    @(negedge clk);
    for (int k = 0; k < events; k++) begin
      int c = k % conns;
      int offset = next_offset[c]++;
      rx_pkt_t pkt = rx_pkts[c][offset];
      rx_admitted[c][offset] = 1;
      rx_expected[c] = offset + 1;
      placed_valid = 1;
      placed_conn = c[CONN_W-1:0];
      placed_gen = conn_gen[c];
      placed_psn = rx_init[c] + offset;
      placed_opcode = opcode;
      placed_flags = '0;
      placed_flags[`VTR_FLAG_LAST] = 1'b1;
      placed_flags[`VTR_FLAG_FIRST] = 1'b1;
      placed_msg_id = pkt.msg_id;
      placed_msg_len = 64;
      placed_ecn = 1'b0;
      placed_rslot = '0;
      placed_snap_psn = rx_init[c] + offset + 1;
      placed_snap_map = '0;
      placed_gap_changed = 1'b0;
      placed_write_error = 1'b0;
      do @(posedge clk); while (!placed_ready);
      if (k == 0) first_cycle = cycle;
      last_cycle = cycle;
      @(negedge clk);
    end
    placed_valid = 0;
    per_event = real'(last_cycle - first_cycle) / real'(events - 1);
    acks = -acks_before;
    for (int c = 0; c < conns; c++) acks += acks_built[c];
  endtask

  // Load on client 3 while a rate is measured: a locked read-modify-write
  // of a requester record and a configuration snapshot, over connections
  // the bench does not use, back to back.
  bit load_run = 0;
  int load_requests = 0;
  task automatic load_op(input logic [1:0] op, input logic [1:0] rec, input int conn,
                         input logic [511:0] data, output logic [511:0] result);
    @(negedge clk);
    c_valid = 1;
    c_op = op;
    c_rec = rec;
    c_conn = conn[CONN_W-1:0];
    c_data = data;
    do @(posedge clk); while (!req_ready[3]);
    load_requests++;
    @(negedge clk);
    c_valid = 0;
    result  = '0;
    if (op != `VTR_CTX_OP_WRITEBACK) begin
      do @(posedge clk); while (!rsp_valid[3]);
      result = rsp_data[2047:1536];
    end
  endtask

  task automatic store_load();
    logic [511:0] value, dummy;
    for (int k = 0; load_run; k++) begin
      int conn = CONN_COUNT - 1 - k % 4;
      load_op(`VTR_CTX_OP_LOCK, `VTR_CTX_REC_REQ, conn, '0, value);
      value[`VTR_REQ_NEXT_PSN] = value[`VTR_REQ_NEXT_PSN] + 1'b1;
      load_op(`VTR_CTX_OP_WRITEBACK, `VTR_CTX_REC_REQ, conn, value, dummy);
      load_op(`VTR_CTX_OP_SNAPSHOT, `VTR_CTX_REC_CFG, conn, '0, dummy);
    end
  endtask

  // Cumulative ACK frames, each moving una by one, offered with valid held
  // high on the given connections in turn after the builder model has sent
  // the packets. Returns cycles per frame.
  task automatic tx_rate(input int conns, input int events, output real per_event);
    int first_cycle, last_cycle, per_conn;
    per_conn = (events + conns - 1) / conns;
    loss_pct = 100;
    for (int c = 0; c < conns; c++) begin
      int base = tx_msgs[c].size() == 0 ? 0 : tx_total(c);
      for (int m = 0; m < per_conn; m++)
      tx_msgs[c].push_back('{first: base + m, packets: 1, is_read: 0, read_seq: 0});
      repeat (per_conn) builder_step(c);
    end
    @(negedge clk);
    for (int k = 0; k < events; k++) begin
      int c = k % conns;
      int cum = ++tx_cum[c];
      tx_max_cum_in[c] = cum;
      advances[c]++;
      ackin_valid = 1;
      ackin_conn = c[CONN_W-1:0];
      ackin_gen = conn_gen[c];
      ackin_psn = tx_init[c] + cum;
      ackin_sack_base = tx_init[c] + cum;
      ackin_sack_map = '0;
      ackin_syndrome = `VTR_SYN_OK;
      ackin_nak_psn = '0;
      ackin_flags = '0;
      do @(posedge clk); while (!ackin_ready);
      if (k == 0) first_cycle = cycle;
      last_cycle = cycle;
      @(negedge clk);
    end
    ackin_valid = 0;
    per_event = real'(last_cycle - first_cycle) / real'(events - 1);
  endtask

  // The receive side has half of the six-cycle packet slot on one
  // connection, so the builder and the other clients of the store keep
  // their turns, and must hold the six cycles on one connection and on
  // many while another client loads the store.
  localparam real RX_ONE_TARGET = 3.0;
  localparam real RX_TARGET = 6.0;

  task automatic rx_rate_check(input string what, input real per_event, input int acks,
                               input int events, input real target);
    $display("MEASURE ack_engine_rate: receive, %s: %0.2f cycles per event (target %0.1f), %0d ACKs built in %0d events",
             what, per_event, target, acks, events);
    if (per_event > target)
      fail($sformatf("receive side takes %0.2f cycles per event, %s", per_event, what));
    // The builder's lock must get its turn inside a burst of one connection,
    // at least once per half of the sender's 64-PSN window.
    if (acks * 32 < events)
      fail($sformatf("builder starved: %0d ACKs built in %0d events, %s", acks, events, what));
  endtask

  task automatic rate_directed();
    real across, single, ack_across, ack_single;
    int acks;
    ready_pct = 100;
    rx_rate(NCONN, 400, `VTR_OPC_WRITE, across, acks);
    rx_rate_check($sformatf("WRITEs on %0d connections in turn", NCONN), across, acks, 400, RX_TARGET);
    repeat (100) @(posedge clk);
    rx_rate(1, 200, `VTR_OPC_WRITE, single, acks);
    rx_rate_check("WRITEs on one connection", single, acks, 200, RX_ONE_TARGET);
    repeat (100) @(posedge clk);
    rx_rate(1, 200, `VTR_OPC_SEND, single, acks);
    rx_rate_check("SENDs on one connection", single, acks, 200, RX_ONE_TARGET);
    repeat (100) @(posedge clk);

    // again with client 3 loading the store
    load_run = 1;
    fork
      store_load();
    join_none
    repeat (20) @(posedge clk);
    rx_rate(NCONN, 400, `VTR_OPC_WRITE, across, acks);
    rx_rate_check($sformatf("WRITEs on %0d connections in turn, store loaded", NCONN), across,
                  acks, 400, RX_TARGET);
    repeat (100) @(posedge clk);
    rx_rate(1, 200, `VTR_OPC_WRITE, single, acks);
    rx_rate_check("WRITEs on one connection, store loaded", single, acks, 200, RX_TARGET);
    rx_rate(1, 200, `VTR_OPC_SEND, single, acks);
    rx_rate_check("SENDs on one connection, store loaded", single, acks, 200, RX_TARGET);
    load_run = 0;
    wait (!c_valid);
    repeat (300) @(posedge clk);
    $display("store load: %0d requests on client 3", load_requests);
    tx_rate(NCONN, 200, ack_across);
    repeat (100) @(posedge clk);
    tx_rate(1, 50, ack_single);
    repeat (100) @(posedge clk);
    $display("tx rate: %0.2f cycles per ACK frame across %0d connections, %0.2f on one connection",
             ack_across, NCONN, ack_single);
    if (ack_across > 6.0) fail($sformatf("sender side takes %0.2f cycles per ACK", ack_across));
    if (ack_single > 6.0)
      fail($sformatf("sender side takes %0.2f cycles per ACK on one connection", ack_single));
    for (int c = 0; c < NCONN; c++)
    if (tx_retired[c] != tx_msgs[c].size())
      fail($sformatf("conn %0d retired %0d of %0d", c, tx_retired[c], tx_msgs[c].size()));
    stop_agent = 1;
    repeat (20) @(posedge clk);
    rx_check_end();
  endtask

  // ======================================================================
  // CONNECTION COMMANDS
  // ======================================================================
  int cmd_outstanding = 0;
  always @(posedge clk) begin
    if (!rst && cmd_done) begin
      if (cmd_outstanding == 0) fail("command done with no command");
      else cmd_outstanding--;
    end
    if (!rst && cmd_valid && cmd_ready) cmd_outstanding++;
  end

  // State of the connection left in the engine, read from its tables.
  function automatic int held_state(input int conn);
    int count = 0;
    for (int k = 0; k < PEND_DEPTH; k++)
    if (dut.u_rx.u_pend.valid_reg[k] && dut.u_rx.u_pend.conn_reg[k] == conn) count++;
    for (int k = 0; k < 16; k++)
    if (dut.u_tx.u_rnr.valid_reg[k] && dut.u_tx.u_rnr.conn_reg[k] == conn) count++;
    for (int k = 0; k < 8; k++)
    if (dut.u_queue.nak_valid_reg[k] && !(dut.u_queue.nak_out_valid && k == dut.u_queue.nak_head_reg) &&
        dut.u_queue.nak_data_reg[k][dut.u_queue.NAK_W-1-:CONN_W] == conn)
      count++;
    return count;
  endfunction

  task automatic send_cmd(input int conn, output int cycles);
    int start;
    @(negedge clk);
    cmd_valid = 1;
    cmd_conn  = conn[CONN_W-1:0];
    do @(posedge clk); while (!cmd_ready);
    start = cycle;
    @(negedge clk);
    cmd_valid = 0;
    while (!cmd_done) @(negedge clk);
    cycles = cycle - start;
    if (held_state(conn) != 0)
      fail($sformatf("conn %0d keeps %0d entries at command done", conn, held_state(conn)));
  endtask

  task automatic rx_forget(input int conn);
    rx_pkts[conn].delete();
    rx_admitted[conn].delete();
    rx_expected[conn] = 0;
    exp_consume_seq[conn] = 0;
    exp_consume_len[conn].delete();
    exp_rslot[conn].delete();
    restarts[conn] = 0;
    rto_resets[conn] = 0;
    advances[conn] = 0;
    acks_built[conn] = 0;
  endtask

  task automatic cmd_directed();
    int cycles, held;
    bit granted;
    // conn 0 holds pending entries above a missing first packet
    rx_build(0, 12);
    for (int k = 1; k < rx_pkts[0].size(); k++) begin
      reserve_for(0, k, granted);
      if (granted) send_placed(0, k);
    end
    repeat (50) @(posedge clk);
    held = held_state(0);
    if (held == 0) fail("no pending entry held before the destroy");
    // conn 1 receives all along while conn 0 is destroyed
    rx_build(1, 12);
    rx_active = '{0, 1, 0, 0};
    fork
      rx_traffic();
      begin
        repeat ($urandom_range(20, 200)) @(posedge clk);
        send_cmd(0, cycles);
        $display("cmd: destroy freed %0d entries in %0d cycles", held, cycles);
      end
    join
    // re-create conn 0; the first packet of the old incarnation arrives late
    repeat (50) @(posedge clk);
    // A duplicate of the new incarnation holds the lock when the old packet
    // arrives, which must take a lock of its own and be dropped, never join.
    conn_gen[0] = 8'd2;
    create(0);
    send_dup(0);
    old_gen_offset = 1;
    send_placed(0, 0);
    send_dup(0);
    old_gen_offset = 0;
    repeat (50) @(posedge clk);
    if (held_state(0) != 0) fail("a packet of the old incarnation left a pending entry");
    rx_forget(0);
    rx_build(0, 12);
    rx_active = '{1, 0, 0, 0};
    rx_traffic();
    repeat (300) @(posedge clk);
    stop_agent = 1;
    repeat (20) @(posedge clk);
    rx_check_end();
    stop_agent = 0;
    fork
      ack_agent();
    join_none

    // RNR waits of conns 2 and 3; conn 2 is moved to error during its wait
    loss_pct = 100;
    for (int c = 2; c < 4; c++) begin
      tx_msgs[c].delete();
      tx_msgs[c].push_back('{first: 0, packets: 2, is_read: 0, read_seq: 0});
      tx_msgs[c].push_back('{first: 2, packets: 2, is_read: 0, read_seq: 0});
      repeat (4) builder_step(c);
    end
    send_ack(2, 0, 64'b0, 0, `VTR_SYN_RNR, 1);
    send_ack(3, 0, 64'b0, 0, `VTR_SYN_RNR, 1);
    send_cmd(2, cycles);
    $display("cmd: move to error ended an RNR wait in %0d cycles", cycles);
    repeat (cfg_rnr_delay * TICK_CYCLES * 2) @(posedge clk);
    if (rnr_wakes[2] != 0) fail("an RNR wait outlived its connection's command");
    if (rnr_wakes[3] != 1) fail($sformatf("conn 3 RNR wait ended %0d times", rnr_wakes[3]));

    // A NAK queued for conn 3 behind one for conn 1 is dropped by a destroy.
    // The head of the queue is offered to the builder and stays, because the
    // builder drops it by generation or state.
    @(negedge clk);
    ready_hold = 1;
    nak_valid = 1;
    nak_gen = 1;
    nak_syndrome = `VTR_SYN_ACCESS;
    nak_conn = 1;
    nak_psn = 24'h21;
    do @(posedge clk); while (!nak_ready);
    @(negedge clk);
    nak_conn = 3;
    nak_psn = 24'h20;
    do @(posedge clk); while (!nak_ready);
    @(negedge clk);
    nak_valid = 0;
    repeat (5) @(posedge clk);
    send_cmd(3, cycles);
    ready_hold = 0;
    repeat (100) @(posedge clk);
    if (naks_built[3] != 0) fail("a NAK of a re-created connection was sent");
    if (naks_built[1] != 1 || last_nak_psn != 24'h21)
      fail($sformatf("conn 1 NAKs built %0d, PSN %0h", naks_built[1], last_nak_psn));

    // A command completes while the drain waits for its consumer and the
    // receive intake waits for drain room, as when the work-queue fetch
    // waits for admission.
    stall_drain = 1;
    rx_build(2, 8);
    fork
      for (int k = 0; k < rx_pkts[2].size(); k++) send_placed(2, k);
      begin
        repeat (200) @(posedge clk);
        send_cmd(3, cycles);
        $display("cmd: a create completed in %0d cycles with the drain stalled", cycles);
        if (cycles > 50) fail($sformatf("command took %0d cycles behind a stalled drain", cycles));
        stall_drain = 0;
      end
    join
    repeat (400) @(posedge clk);
    if (exp_consume_len[2].size() != 0 || exp_rslot[2].size() != 0)
      fail($sformatf("conn 2 completions missing after the stall (%0d receives, %0d reads)",
                     exp_consume_len[2].size(), exp_rslot[2].size()));
    if (cmd_outstanding != 0) fail("a command never completed");
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "rx";
    void'($value$plusargs("ready=%d", ready_pct));
    if ($value$plusargs("coalesce=%d", coalesce)) cfg_ack_coalesce = coalesce[6:0];
    void'($urandom(seed));
    placed_valid = 0;
    dup_valid = 0;
    ackin_valid = 0;
    expiry_valid = 0;
    expiry_probe = 0;
    nak_valid = 0;
    cmd_valid = 0;
    for (int c = 0; c < NCONN; c++) begin
      conn_gen[c] = 8'd1;
      tx_init[c] = (c == 1) ? 24'hFFFFF0 : $urandom_range(0, 24'hFFFFFF);
      rx_init[c] = (c == 2) ? 24'hFFFFF8 : $urandom_range(0, 24'hFFFFFF);
    end
    reset_bench(8);
    if (scenario == "reset") begin
      // an input offered from the first cycle after reset, reset again in traffic
      fork
        send_dup(0);
      join_none
      wait (init_done);
      repeat (200) @(posedge clk);
      reset_bench(3);
      disable fork;
      dup_valid = 0;
    end
    wait (init_done);
    for (int c = 0; c < NCONN; c++) create(c);
    fork
      ack_agent();
    join_none
    if (scenario == "rx" || scenario == "reset") begin
      for (int c = 0; c < NCONN; c++) rx_build(c, 40);
      rx_traffic();
      repeat (300) @(posedge clk);
      if (table_stalls != 0)
        fail($sformatf("fence exit waited %0d cycles for the table", table_stalls));
      if (PEND_DEPTH < 8 && reserve_refused == 0) fail("pending table never ran out");
      $display("rx: %0d reservations refused", reserve_refused);
      stop_agent = 1;
      repeat (20) @(posedge clk);
      rx_check_end();
    end else if (scenario == "tx") begin
      for (int c = 0; c < NCONN; c++) tx_build(c, 30);
      tx_traffic();
      repeat (100) @(posedge clk);
      if (hole_wakes == 0) fail("no hole was marked");
      if (rsack_named == 0) fail("no message was named as acknowledged by SACK");
      if (ecn_seen == 0 || ecn_seen > ecn_sent)
        fail($sformatf("ECN echoes %0d of %0d", ecn_seen, ecn_sent));
      $display("tx: %0d retransmissions, %0d hole wake-ups, %0d ECN echoes, %0d messages named by SACK",
               rtx_packets, hole_wakes, ecn_seen, rsack_named);
      stop_agent = 1;
    end else if (scenario == "nak") begin
      nak_directed();
      stop_agent = 1;
    end else if (scenario == "cmd") begin
      cmd_directed();
      stop_agent = 1;
    end else if (scenario == "rate") begin
      rate_directed();
    end else if (scenario == "cmd_intake") begin
      cmd_intake_directed();
      stop_agent = 1;
    end else if (scenario == "retire") begin
      retire_directed();
      stop_agent = 1;
    end else if (scenario == "tail_drop") begin
      tail_drop_directed();
    end else if (scenario == "rx_intake") begin
      rx_intake_directed();
      stop_agent = 1;
    end else if (scenario == "probe") begin
      probe_directed();
      stop_agent = 1;
    end else if (scenario == "probe_first") begin
      probe_first_directed();
      stop_agent = 1;
    end else if (scenario == "coalesce_dup") begin
      coalesce_dup_directed();
      stop_agent = 1;
    end else if (scenario == "late_arm") begin
      late_arm_directed();
      stop_agent = 1;
    end else if (scenario == "ackreq_hold") begin
      ackreq_hold_directed();
      stop_agent = 1;
    end else if (scenario == "arm_race") begin
      arm_race_directed();
      stop_agent = 1;
    end else begin
      fail({"unknown scenario ", scenario});
    end
    repeat (20) @(posedge clk);
    check_stats();
    if (errors_owed.size() != 0) fail($sformatf("%0d faults never reported", errors_owed.size()));
    if (errors_early.size() != 0) fail($sformatf("%0d error reports with no fault", errors_early.size()));
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("FAIL watchdog after %0d cycles", WATCHDOG);
    $display("tx side: intake %0d slots %b expiry state %0d stages %0d%0d lock offered %0d",
             dut.u_tx.i_valid_reg, dut.u_tx.slot_valid_reg, dut.u_tx.x_state_reg,
             dut.u_tx.a_valid_reg, dut.u_tx.b_valid_reg, dut.u_tx.lock_hold_reg);
    $display("rx side: intake %0d slots %b stages %0d%0d lock offered %0d drain %0d",
             dut.u_rx.i_valid, dut.u_rx.slot_valid_reg, dut.u_rx.a_valid_reg,
             dut.u_rx.b_valid_reg, dut.u_rx.lock_hold_reg, dut.u_rx.drain_out_valid);
    for (int c = 0; c < NCONN; c++)
    $display("conn %0d: retired %0d of %0d, cumulative %0d of %0d, reads served %0d, armed %0d",
             c, tx_retired[c], tx_msgs[c].size(), tx_max_cum_in[c],
             tx_msgs[c].size() ? tx_total(c) : 0, tx_read_resp[c], armed[c]);
    $display("TEST FAILED");
    $finish;
  end

endmodule
