// Unit bench for the work-queue fetch, with host memory, builder, admission and ACK engine models.
`timescale 1ns / 1ps
`include "vtr_defs.vh"

module vtr_wq_fetch_tb;

  localparam CONN_COUNT = 64;
  localparam CONN_W = $clog2(CONN_COUNT);
  localparam SEND_SLOTS = 256;
  localparam READ_SLOTS = 32;
  localparam MAP_SETS = 64;
  localparam MAP_WAYS = 8;
  localparam RECV_SETS = 32;
  localparam RECV_WAYS = 4;
  localparam COOKIES = 8;
  localparam HELD_WAKE_CYCLES = 64;  // after the hold ends

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1.5 clk = ~clk;

  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // SCENARIO
  string test_name;
  int unsigned seed;
  int errors = 0;
  int checks = 0;
  bit traffic_on = 1'b0;  // random traffic threads run
  bit posting_on = 1'b0;  // new descriptors are posted
  int read_latency_min = 4;
  int read_latency_max = 40;
  int error_beat_pct = 0;  // per mille of R beats with an error
  bit error_late_only = 1'b0;  // never on the first beat of a read
  int fault_rate = 0;  // faults offered per 10,000 cycles
  int malformed_pct = 0;  // percent of malformed send descriptors
  int active_count = 8;  // connections in use at once
  int lookup_gap = 4;  // mean cycles between builder lookups
  bit map_may_fill = 1'b0;  // a take may find the set of its message full
  int errors_after_drop = 0;  // coverage, read from the design's cookie state
  bit wake_stall = 1'b0;  // the pacer takes no wake-up
  bit cqe_stall = 1'b0;  // the completion unit takes no CQE
  int db_wait_limit = 2;  // cycles a doorbell may wait for ready
  int full_set_misses = 0;
  bit directed_errors = 1'b0;  // error beats come from sq_bad, not error_beat_pct

  function automatic void fail(input string text);
    errors++;
    $display("FAIL %0t %s", $time, text);
  endfunction

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic init_done;
  logic [6:0] cfg_send_credit = 7'd8;
  logic [6:0] cfg_recv_credit = 7'd4;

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
  logic [15:0] retire_reads = '0;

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

  logic query_valid = 1'b0;
  logic query_ready;
  logic [CONN_W-1:0] query_conn = '0;
  logic query_rsp_valid;
  logic query_rsp_ready = 1'b0;
  logic [15:0] query_sq_done;
  logic [15:0] query_rq_done;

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
      .s_sdesc_retire_reads      (retire_reads),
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
      .s_query_valid             (query_valid),
      .s_query_ready             (query_ready),
      .s_query_conn              (query_conn),
      .m_query_valid             (query_rsp_valid),
      .m_query_ready             (query_rsp_ready),
      .m_query_sq_done           (query_sq_done),
      .m_query_rq_done           (query_rq_done)
  );

  // ==========================================================================
  // MODEL STATE
  // ==========================================================================

  typedef struct {
    bit read;  // read response work item
    int index;  // send queue index
    int slot;  // read work slot
    int first_psn;
    int msg_id;
  } bound_t;

  typedef struct {
    int conn;
    int msg_id;
    longint key;
    longint vaddr;
    longint len;
    longint sink_key;
    longint sink_vaddr;
  } work_t;

  bit created[CONN_COUNT];
  bit in_error[CONN_COUNT];
  bit busy_conn[CONN_COUNT];  // a destroy or directed step owns it
  byte unsigned gen_of[CONN_COUNT];
  longint unsigned sq_base[CONN_COUNT];
  longint unsigned rq_base[CONN_COUNT];
  int sq_log[CONN_COUNT];
  int rq_log[CONN_COUNT];
  int sq_prod[CONN_COUNT];
  int rq_prod[CONN_COUNT];
  int sq_take[CONN_COUNT];  // next send index to bind
  int sq_fixed[CONN_COUNT];  // send indices below have a known final status
  int tx_seq[CONN_COUNT];
  int send_seq[CONN_COUNT];
  int read_seq[CONN_COUNT];
  int retire_next[CONN_COUNT];
  int acked_next[CONN_COUNT];  // end of the newest retire request
  int read_credit[CONN_COUNT];  // READs answered and not yet retired
  int read_held_at[CONN_COUNT];  // sequence of a READ held for credit, or -1
  int read_credit_gap = 2;  // one retire request in this many brings READ credit
  int slot_gap = 6;  // one cycle in this many may start a slot request
  int reads_held = 0;
  int reads_released = 0;
  int retired_beside_held = 0;
  int reads_swept = 0;  // read work freed behind a held READ
  int held_at_destroy = 0;
  int credit_at_destroy = 0;
  int credit_conn = -1;  // gets credit for every READ it has bound, then -1
  int rq_next[CONN_COUNT];  // next receive sequence to consume
  int rq_look[CONN_COUNT];  // sequence after the newest receive lookup that hit
  int sq_cqe_next[CONN_COUNT];
  int rq_cqe_next[CONN_COUNT];
  int sq_seen[CONN_COUNT];  // send indices known completed by the host
  int rq_seen[CONN_COUNT];
  int query_last_sq[CONN_COUNT];  // last done indices a query returned
  int query_last_rq[CONN_COUNT];
  bit consume_wait[CONN_COUNT];
  bit last_read[CONN_COUNT];  // the last item bound was read work
  int read_wakes_expected[CONN_COUNT];
  int read_wakes_seen[CONN_COUNT];
  bit doorbell_wake_owed[CONN_COUNT];
  bit read_wake_owed[CONN_COUNT];
  bit held_wake_owed[CONN_COUNT];  // a take missed over a hold with read work queued
  longint held_wake_due[CONN_COUNT];
  int sq_fetched[CONN_COUNT];  // end of the furthest send descriptor read
  int errors_expected[CONN_COUNT];
  int errors_seen[CONN_COUNT];
  int stat_sq_status[longint];  // (conn, index) to expected status, once known
  int stat_rq_status[longint];
  int stat_rq_bytes[longint];
  bit [511:0] sdesc_copy[longint];  // (conn, index) to the posted descriptor
  bit [255:0] rdesc_copy[longint];
  bound_t bound[longint];  // (conn, seq)
  int act_queue[CONN_COUNT][$];  // activated read work slots
  bit lookup_open[CONN_COUNT];  // a lookup taken, its answer not yet applied
  bit error_after_lookup[CONN_COUNT];  // a host read error taken after it
  int error_after_lookup_index[CONN_COUNT];  // send index of that error beat, or -1
  int sq_fail_run[longint];  // failed reads at the end of a send descriptor's history
  int sq_rereads[longint];  // reads of it since its first failed read
  int rq_rereads[longint];
  int rq_last_read[longint];  // the newest receive read that covers it
  int recv_read_serial = 0;
  int sq_covers[longint];  // reads that covered it
  int sq_bad[longint];  // directed error: 1 always, 2 first read, 3 every beat of its reads
  int rq_bad[longint];  // directed error on every read that covers it (1) or the first (2)
  bit rq_covered[longint];
  bit rq_fail_last[longint];  // the last read that covered it failed
  int recv_reads[CONN_COUNT];
  int conn_reads[CONN_COUNT];  // send reads issued
  longint error_settle[CONN_COUNT];  // no activation starts before this cycle
  int alloc_queue[CONN_COUNT][$];  // granted, not yet activated: generation and slot
  work_t work[READ_SLOTS];
  bit slot_used[READ_SLOTS];
  int slots_free = READ_SLOTS;  // slots the DUT has surely freed
  int slots_freeing = 0;  // frees handed over and maybe not yet done
  int ignored_expected = 0;
  int ignored_seen = 0;
  int cqe_count = 0;
  int take_hits = 0;
  int lookups_done = 0;
  int reads_issued = 0;
  int rdesc_hits = 0;
  int rslot_refusals = 0;
  int held_misses = 0;  // takes that missed over the span of a fault or command
  int send_rereads = 0;  // send reads that start below an earlier read's end
  int parked = 0;  // connections whose malformed descriptor is still open

  bit [511:0] host_mem[longint];  // 64-byte lines

  typedef struct {
    int conn;
    int gen;
    int cq;
    bit recv;
    int opcode;
    int status;
    longint wr_id;
    longint bytes;
    int index;
  } cqe_t;

  cqe_t deferred[$];  // completions of a connection whose outcome is still open

  function automatic longint skey(input int conn, input int index);
    return (longint'(conn) << 20) | longint'(index & 16'hFFFF);
  endfunction

  function automatic longint bkey(input int conn, input int seq);
    return (longint'(conn) << 20) | longint'(seq & 16'hFFFF);
  endfunction

  function automatic int dist16(input int a, input int b);
    return (a - b) & 16'hFFFF;
  endfunction

  function automatic int urand(input int lo, input int hi);
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  // DESCRIPTOR CONTENT
  function automatic bit [511:0] make_sdesc(input int conn, input int index);
    bit [511:0] d;
    d = '0;
    d[`VTR_SDESC_OPCODE] = 8'(urand(1, 3));
    d[`VTR_SDESC_FLAGS] = 8'($urandom % 2);
    d[`VTR_SDESC_LENGTH] = 32'($urandom % 20000);
    d[`VTR_SDESC_WR_ID] = {8'hA5, 8'(gen_of[conn]), 16'(conn), 16'(index), 16'($urandom)};
    d[`VTR_SDESC_LADDR] = {$urandom, $urandom};
    d[`VTR_SDESC_LKEY] = $urandom;
    d[`VTR_SDESC_RKEY] = $urandom;
    d[`VTR_SDESC_RADDR] = {$urandom, $urandom};
    d[511:320] = {6{$urandom}};
    if (urand(1, 100) <= malformed_pct) begin
      case ($urandom % 3)
        0: d[`VTR_SDESC_OPCODE] = 8'h07;
        1: d[`VTR_SDESC_FLAGS] = 8'h04;
        default: d[`VTR_SDESC_LENGTH] = 32'h8000_0000;
      endcase
    end
    return d;
  endfunction

  function automatic bit is_malformed(input bit [511:0] d);
    return !(d[`VTR_SDESC_OPCODE] inside {8'h01, 8'h02, 8'h03}) ||
        (d[`VTR_SDESC_FLAGS] & 8'hFE) != 0 || d[`VTR_SDESC_LENGTH] >= 32'h8000_0000;
  endfunction

  function automatic bit [255:0] make_rdesc(input int conn, input int index);
    bit [255:0] d;
    d = '0;
    d[`VTR_RDESC_WR_ID] = {8'h5A, 8'(gen_of[conn]), 16'(conn), 16'(index), 16'($urandom)};
    d[`VTR_RDESC_ADDR] = {$urandom, $urandom};
    d[`VTR_RDESC_KEY] = $urandom;
    d[`VTR_RDESC_LENGTH] = $urandom % 70000;
    d[255:192] = {$urandom, $urandom};
    return d;
  endfunction

  // ==========================================================================
  // ERROR MODEL
  // ==========================================================================

  // Every send descriptor from the oldest unretired one completes with
  // FLUSHED, except the one the fault names, or the one being read for a
  // host read error. Receive descriptors likewise.
  task automatic enter_error(input int conn, input bit named, input int seq, input int status,
                             input int read_index = -1);
    int named_index;
    named_index = read_index;
    if (named && bound.exists(bkey(conn, seq)) && !bound[bkey(conn, seq)].read) begin
      named_index = bound[bkey(conn, seq)].index;
    end
    in_error[conn] = 1'b1;
    for (
        int i = sq_fixed[conn];
        dist16(i, sq_fixed[conn]) < dist16(sq_prod[conn], sq_fixed[conn]);
        i++
    ) begin
      stat_sq_status[skey(conn, i)] = (i == named_index) ? status : `VTR_ST_FLUSHED;
    end
    sq_fixed[conn] = sq_prod[conn];
    for (
        int i = rq_next[conn]; dist16(i, rq_next[conn]) < dist16(rq_prod[conn], rq_next[conn]); i++
    ) begin
      stat_rq_status[skey(conn, i)] = `VTR_ST_FLUSHED;
      stat_rq_bytes[skey(conn, i)]  = 0;
    end
    rq_next[conn] = rq_prod[conn];
    // Activated and unbound read work is dropped with the connection.
    for (int k = 0; k < act_queue[conn].size(); k++) free_slot(act_queue[conn][k]);
    act_queue[conn].delete();
    for (
        int s = retire_next[conn];
        dist16(s, retire_next[conn]) < dist16(tx_seq[conn], retire_next[conn]);
        s++
    ) begin
      if (bound.exists(bkey(conn, s))) begin
        if (bound[bkey(conn, s)].read) free_slot(bound[bkey(conn, s)].slot);
        bound.delete(bkey(conn, s));
      end
    end
    retire_next[conn] = tx_seq[conn];
    acked_next[conn] = tx_seq[conn];
    read_held_at[conn] = -1;
  endtask

  // A parked connection may already have freed its read work in the DUT, so
  // a slot granted again is taken off it.
  function automatic bit forget_parked_slot(input int slot);
    for (int c = 0; c < CONN_COUNT; c++) begin
      if (!busy_conn[c]) continue;
      for (int k = 0; k < act_queue[c].size(); k++) begin
        if (act_queue[c][k] == slot) begin
          act_queue[c].delete(k);
          return 1'b1;
        end
      end
      foreach (bound[key]) begin
        if ((key >> 20) == c && bound[key].read && bound[key].slot == slot) begin
          bound[key].slot  = -1;
          bound[key].read  = 1'b0;
          bound[key].index = -1;
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic void free_slot(input int slot);
    slot_used[slot] = 1'b0;
    slots_freeing++;
  endfunction

  // ==========================================================================
  // COMMANDS AND DOORBELLS
  // ==========================================================================

  int cmd_expect = 0;

  task automatic command(input int op, input int conn);
    @(posedge clk);
    cmd_valid <= 1'b1;
    cmd_op    <= 2'(op);
    cmd_conn  <= CONN_W'(conn);
    cmd_gen   <= gen_of[conn];
    cmd_sq_base <= sq_base[conn];
    cmd_sq_log  <= 4'(sq_log[conn]);
    cmd_rq_base <= rq_base[conn];
    cmd_rq_log  <= 4'(rq_log[conn]);
    cmd_send_cq <= 10'(conn + 100);
    cmd_recv_cq <= 10'(conn + 200);
    do @(posedge clk); while (!(cmd_valid && cmd_ready));
    if (op == 2 && created[conn] && !in_error[conn]) enter_error(conn, 1'b0, 0, `VTR_ST_FLUSHED);
    cmd_valid <= 1'b0;
    while (!cmd_done_valid) @(posedge clk);
    checks++;
    if (cmd_done_status != 2'(cmd_expect))
      fail($sformatf("command %0d conn %0d status %0d", op, conn, cmd_done_status));
  endtask

  task automatic create(input int conn);
    gen_of[conn]++;
    sq_log[conn] = urand(2, 4);
    rq_log[conn] = urand(1, 4);
    // A fresh base per incarnation, aligned to the ring size.
    sq_base[conn] = 64'h0000_1000_0000_0000 + (longint'(conn) << 24) + (longint'(gen_of[conn]) << 16);
    rq_base[conn] = 64'h0000_2000_0000_0000 + (longint'(conn) << 24) + (longint'(gen_of[conn]) << 16);
    sq_prod[conn] = 0;
    rq_prod[conn] = 0;
    sq_take[conn] = 0;
    sq_fixed[conn] = 0;
    tx_seq[conn] = 0;
    send_seq[conn] = 0;
    read_seq[conn] = 0;
    retire_next[conn] = 0;
    acked_next[conn] = 0;
    read_credit[conn] = 0;
    read_held_at[conn] = -1;
    rq_next[conn] = 0;
    rq_look[conn] = 0;
    sq_cqe_next[conn] = 0;
    rq_cqe_next[conn] = 0;
    sq_seen[conn] = 0;
    rq_seen[conn] = 0;
    query_last_sq[conn] = 0;
    query_last_rq[conn] = 0;
    in_error[conn] = 1'b0;
    consume_wait[conn] = 1'b0;
    last_read[conn] = 1'b0;
    doorbell_wake_owed[conn] = 1'b0;
    read_wake_owed[conn] = 1'b0;
    held_wake_owed[conn] = 1'b0;
    sq_fetched[conn] = 0;
    act_queue[conn].delete();
    begin
      longint stale[$];
      foreach (stat_sq_status[k]) if ((k >> 20) == conn) stale.push_back(k);
      foreach (stale[k]) stat_sq_status.delete(stale[k]);
      stale.delete();
      foreach (stat_rq_status[k]) if ((k >> 20) == conn) stale.push_back(k);
      foreach (stale[k]) stat_rq_status.delete(stale[k]);
      stale.delete();
      foreach (sq_covers[k]) if ((k >> 20) == conn) stale.push_back(k);
      foreach (sq_bad[k]) if ((k >> 20) == conn) stale.push_back(k);
      foreach (rq_covered[k]) if ((k >> 20) == conn) stale.push_back(k);
      foreach (rq_bad[k]) if ((k >> 20) == conn) stale.push_back(k);
      foreach (stale[k]) begin
        sq_covers.delete(stale[k]);
        sq_fail_run.delete(stale[k]);
        sq_rereads.delete(stale[k]);
        rq_rereads.delete(stale[k]);
        rq_last_read.delete(stale[k]);
        sq_bad.delete(stale[k]);
        rq_bad.delete(stale[k]);
        rq_covered.delete(stale[k]);
        rq_fail_last.delete(stale[k]);
      end
    end
    command(0, conn);
    created[conn] = 1'b1;
  endtask

  // Two threads may ring at once, so the channel is taken in turn.
  bit db_busy = 1'b0;

  task automatic ring(input int conn, input bit recv, input int index);
    while (db_busy) @(posedge clk);
    db_busy = 1'b1;
    @(posedge clk);
    db_valid <= 1'b1;
    db_recv  <= recv;
    db_conn  <= CONN_W'(conn);
    db_index <= 16'(index);
    begin
      int waited;
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
      end while (!(db_valid && db_ready));
      checks++;
      if (waited > db_wait_limit) begin
        fail($sformatf("doorbell for conn %0d waited %0d cycles for ready", conn, waited));
      end
    end
    db_valid <= 1'b0;
    db_busy = 1'b0;
  endtask

  // Post up to count descriptors, as far as the ring has room.
  task automatic post(input int conn, input bit recv, input int count);
    int size;
    int room;
    size = recv ? (1 << rq_log[conn]) : (1 << sq_log[conn]);
    room = size -
        (recv ? dist16(rq_prod[conn], rq_seen[conn]) : dist16(sq_prod[conn], sq_seen[conn]));
    if (count > room) count = room;
    if (count <= 0 || !created[conn]) return;
    for (int k = 0; k < count; k++) begin
      if (recv) begin
        int i;
        longint addr;
        bit [255:0] d;
        i = rq_prod[conn];
        d = make_rdesc(conn, i);
        rdesc_copy[skey(conn, i)] = d;
        addr = rq_base[conn] + longint'((i % size) * 32);
        if (!host_mem.exists(addr & ~64'd63)) host_mem[addr&~64'd63] = '0;
        if (addr[5]) host_mem[addr&~64'd63][511:256] = d;
        else host_mem[addr&~64'd63][255:0] = d;
        if (in_error[conn]) begin
          stat_rq_status[skey(conn, i)] = `VTR_ST_FLUSHED;
          stat_rq_bytes[skey(conn, i)] = 0;
          rq_next[conn] = (i + 1) & 16'hFFFF;
        end
        rq_prod[conn] = (i + 1) & 16'hFFFF;
      end else begin
        int i;
        bit [511:0] d;
        i = sq_prod[conn];
        d = make_sdesc(conn, i);
        sdesc_copy[skey(conn, i)] = d;
        host_mem[sq_base[conn]+longint'((i%size)*64)] = d;
        if (in_error[conn]) begin
          stat_sq_status[skey(conn, i)] = `VTR_ST_FLUSHED;
          sq_fixed[conn] = (i + 1) & 16'hFFFF;
        end
        sq_prod[conn] = (i + 1) & 16'hFFFF;
      end
    end
    if (!recv && !in_error[conn]) doorbell_wake_owed[conn] = 1'b1;
    ring(conn, recv, recv ? rq_prod[conn] : sq_prod[conn]);
  endtask

  // ==========================================================================
  // HOST MEMORY
  // ==========================================================================

  typedef struct {
    longint addr;
    int beats;
    int sent;
    int cookie;
    longint due;
    int conn;
    byte unsigned gen;
    bit error;
    int index;  // first send descriptor, or -1
    int rindex;  // first receive descriptor, or -1
    int rcount;
    bit rhalf;  // the first receive descriptor is in the upper half of its beat
    bit [3:0] fail_beats;  // directed error beats
    int serial;  // issue order of receive reads
  } hread_t;

  hread_t reads[$];

  function automatic int find_ring(input longint addr, output bit recv);
    recv = 1'b0;
    for (int c = 0; c < CONN_COUNT; c++) begin
      if (created[c]) begin
        if (addr >= sq_base[c] && addr < sq_base[c] + (64 << sq_log[c])) begin
          recv = 1'b0;
          return c;
        end
        if (addr >= rq_base[c] && addr < rq_base[c] + (32 << rq_log[c])) begin
          recv = 1'b1;
          return c;
        end
      end
    end
    return -1;
  endfunction

  // AR checks: only posted descriptors, within the credit, in one ring lap,
  // at most 256 bytes and inside one 4 KiB page.
  always @(posedge clk) begin
    if (rst) begin
      ar_ready <= 1'b0;
    end else begin
      if (ar_valid && ar_ready) begin
        int conn;
        bit recv;
        int entry;
        int size;
        int slot;
        int index;
        int count;
        hread_t r;
        r.conn = -1;
        r.gen  = 0;
        r.index = -1;
        r.rindex = -1;
        r.fail_beats = '0;
        checks++;
        reads_issued++;
        conn  = find_ring(ar_addr, recv);
        entry = recv ? 32 : 64;
        if (conn < 0) begin
          fail($sformatf("descriptor read at %h outside every ring", ar_addr));
        end else begin
          size = recv ? (1 << rq_log[conn]) : (1 << sq_log[conn]);
          slot = int'((ar_addr - (recv ? rq_base[conn] : sq_base[conn])) / entry);
          count = ar_bytes / entry;
          index = ((recv ? rq_prod[conn] : sq_prod[conn]) - size +
                   ((slot - (recv ? rq_prod[conn] : sq_prod[conn])) & (size - 1))) & 16'hFFFF;
          if (ar_bytes == 0 || ar_bytes > 256 || ar_bytes % entry != 0 ||
              ar_addr % entry != 0) begin
            fail($sformatf("descriptor read %h bytes %0d malformed", ar_addr, ar_bytes));
          end
          if ((ar_addr >> 12) != ((ar_addr + ar_bytes - 1) >> 12)) begin
            fail($sformatf("descriptor read %h bytes %0d crosses 4 KiB", ar_addr, ar_bytes));
          end
          if (slot + count > size) begin
            fail($sformatf("descriptor read %h bytes %0d passes the ring end", ar_addr, ar_bytes));
          end
          if (dist16(
                  index + count, recv ? rq_seen[conn] : sq_seen[conn]
              ) > dist16(
                  recv ? rq_prod[conn] : sq_prod[conn], recv ? rq_seen[conn] : sq_seen[conn]
              )) begin
            fail($sformatf(
                 "conn %0d reads %s index %0d count %0d beyond producer %0d",
                 conn,
                 recv ? "receive" : "send",
                 index,
                 count,
                 recv ? rq_prod[conn] : sq_prod[conn]
                 ));
          end
          if (!recv && !in_error[conn] && !busy_conn[conn] && dist16(
                  index + count, retire_next_index(conn)
              ) > cfg_send_credit) begin
            fail($sformatf(
                 "conn %0d send read index %0d count %0d passes the credit of %0d",
                 conn,
                 index,
                 count,
                 cfg_send_credit
                 ));
          end
          if (recv && !in_error[conn] && !busy_conn[conn] && dist16(
                  index + count, recv_credit_base(conn, index)
              ) > cfg_recv_credit) begin
            fail($sformatf(
                 "conn %0d receive read index %0d count %0d passes the credit of %0d",
                 conn,
                 index,
                 count,
                 cfg_recv_credit
                 ));
          end
          if (!recv && dist16(index, sq_seen[conn]) < dist16(sq_fetched[conn], sq_seen[conn])) begin
            send_rereads++;
          end
          if (!recv && dist16(
                  index + count, sq_seen[conn]
              ) > dist16(
                  sq_fetched[conn], sq_seen[conn]
              )) begin
            sq_fetched[conn] = (index + count) & 16'hFFFF;
          end
          r.conn = conn;
          r.gen  = gen_of[conn];
          if (recv) begin
            bit cover_bad;
            r.rindex = index;
            r.rcount = count;
            r.rhalf = ar_addr[5];
            r.serial = ++recv_read_serial;
            recv_reads[conn]++;
            cover_bad = 1'b0;
            for (int j = 0; j < count; j++) begin
              longint key;
              key = skey(conn, index + j);
              if (rq_bad.exists(key) && (rq_bad[key] == 1 || !rq_covered.exists(key)))
                cover_bad = 1'b1;
              // A receive descriptor whose read failed is read again at most once.
              if (rq_rereads.exists(key)) begin
                rq_rereads[key]++;
                if (rq_rereads[key] > 1) begin
                  fail($sformatf(
                       "conn %0d receive index %0d read %0d times after a failed read",
                       conn,
                       (index + j) & 16'hFFFF,
                       rq_rereads[key]
                       ));
                end
              end
              rq_covered[key] = 1'b1;
              rq_last_read[key] = r.serial;
            end
            if (cover_bad) r.fail_beats = '1;
          end else begin
            bit cover_bad;
            r.index = index;
            conn_reads[conn]++;
            cover_bad = 1'b0;
            for (int j = 0; j < count && j < 4; j++) begin
              longint key;
              key = skey(conn, index + j);
              // A descriptor whose read failed is read again at most once.
              if (sq_rereads.exists(key)) begin
                sq_rereads[key]++;
                if (sq_rereads[key] > 1) begin
                  fail($sformatf(
                       "conn %0d send index %0d read %0d times after a failed read",
                       conn,
                       (index + j) & 16'hFFFF,
                       sq_rereads[key]
                       ));
                end
              end
              if (sq_bad.exists(key)) begin
                if (sq_bad[key] == 1 || (sq_bad[key] == 2 && !sq_covers.exists(key)))
                  r.fail_beats[j] = 1'b1;
                if (sq_bad[key] == 3) cover_bad = 1'b1;
              end
              sq_covers[key] = sq_covers.exists(key) ? sq_covers[key] + 1 : 1;
            end
            if (cover_bad) r.fail_beats = '1;
          end
        end
        r.addr = ar_addr & ~64'd63;
        r.beats = int'((((ar_addr + ar_bytes - 1) & ~64'd63) - (ar_addr & ~64'd63)) / 64) + 1;
        r.sent = 0;
        r.cookie = ar_cookie;
        r.due = cycle + urand(read_latency_min, read_latency_max);
        r.error = 1'b0;
        foreach (reads[k]) begin
          if (reads[k].cookie == ar_cookie)
            fail($sformatf("cookie %0d reused in flight", ar_cookie));
        end
        reads.push_back(r);
      end
      ar_ready <= ($urandom % 3) != 0;
    end
  end

  // The send index below which descriptors are surely released by retire.
  function automatic int retire_next_index(input int conn);
    int oldest;
    oldest = sq_take[conn];
    for (
        int s = retire_next[conn];
        dist16(s, retire_next[conn]) < dist16(tx_seq[conn], retire_next[conn]);
        s++
    ) begin
      if (bound.exists(bkey(conn, s)) && !bound[bkey(conn, s)].read) begin
        return bound[bkey(conn, s)].index;
      end
    end
    return oldest;
  endfunction

  // R beats, interleaved across reads that are due.
  int r_pick;
  always @(posedge clk) begin
    if (rst) begin
      r_valid <= 1'b0;
      reads.delete();
    end else begin
      if (r_valid && r_ready) begin
        int beat_index;
        bit beat_live;
        beat_live = reads[r_pick].conn >= 0 && created[reads[r_pick].conn] &&
            gen_of[reads[r_pick].conn] == reads[r_pick].gen;
        beat_index = -1;
        if (reads[r_pick].index >= 0) begin
          beat_index = (reads[r_pick].index + reads[r_pick].sent) & 16'hFFFF;
          if (beat_live) begin
            longint key;
            key = skey(reads[r_pick].conn, beat_index);
            if (r_error) begin
              sq_fail_run[key] = sq_fail_run.exists(key) ? sq_fail_run[key] + 1 : 1;
              if (!sq_rereads.exists(key)) sq_rereads[key] = 0;
            end else begin
              sq_fail_run[key] = 0;
            end
          end
        end
        if (reads[r_pick].rindex >= 0 && beat_live) begin
          for (int j = 0; j < reads[r_pick].rcount; j++) begin
            if (((int'(reads[r_pick].rhalf) + j) >> 1) == reads[r_pick].sent) begin
              longint key;
              key = skey(reads[r_pick].conn, reads[r_pick].rindex + j);
              if (r_error && !rq_rereads.exists(key)) rq_rereads[key] = 0;
              // Beats of a dropped read can come after those of the read that
              // replaced it, and only the newer read is inserted.
              if (rq_last_read[key] == reads[r_pick].serial) rq_fail_last[key] = r_error;
            end
          end
        end
        reads[r_pick].sent++;
        if (r_error && beat_live && !in_error[reads[r_pick].conn] &&
            !error_after_lookup[reads[r_pick].conn] && !reads[r_pick].error) begin
          // A lookup taken before the beat waits for its answer and is
          // served first, so the error is applied after it.
          if (lookup_open[reads[r_pick].conn]) begin
            error_after_lookup[reads[r_pick].conn] = 1'b1;
            error_after_lookup_index[reads[r_pick].conn] = beat_index;
          end else begin
            enter_error(reads[r_pick].conn, 1'b0, 0, `VTR_ST_HOST_ERROR, beat_index);
          end
          errors_expected[reads[r_pick].conn]++;
          error_settle[reads[r_pick].conn] = cycle + 16;
        end
        if (r_error) reads[r_pick].error = 1'b1;
        if (reads[r_pick].sent == reads[r_pick].beats) reads.delete(r_pick);
        r_valid <= 1'b0;
      end
      if (!(r_valid && !r_ready)) begin
        int due[$];
        due.delete();
        foreach (reads[k]) if (reads[k].due <= cycle) due.push_back(k);
        if (due.size() != 0 && ($urandom % 4) != 0) begin
          int k;
          longint line;
          k = due[$urandom%due.size()];
          line = reads[k].addr + longint'(reads[k].sent * 64);
          r_pick <= k;
          r_valid <= 1'b1;
          r_cookie <= 8'(reads[k].cookie);
          r_data <= host_mem.exists(line) ? host_mem[line] : {16{32'hDEAD_BEEF}};
          r_last <= reads[k].sent + 1 == reads[k].beats;
          if (directed_errors) begin
            r_error <= reads[k].sent < 4 && reads[k].fail_beats[reads[k].sent];
          end else begin
            r_error <= (urand(
                1, 1000
            ) <= error_beat_pct) && (!error_late_only || reads[k].sent > 0) &&
                reads[k].conn >= 0 && !busy_conn[reads[k].conn] && !held(
                reads[k].conn
            );
          end
        end
      end
    end
  end

  // Coverage only: an error beat taken on a read that has already dropped a
  // descriptor for want of a place.
  always @(posedge clk) begin
    if (!rst && dut.state_reg == 6'd7 && dut.beat_error_reg && dut.ck_drop_work && dut.live &&
        !dut.ck_fail_work && dut.ck_count_work != 4'd0)
      errors_after_drop++;
  end

  // ==========================================================================
  // BUILDER MODEL
  // ==========================================================================

  int lk_state = 0;
  int lk_conn;
  int lk_seq;
  bit lk_take;
  int lk_first_psn;
  int lk_act_size;  // state when the lookup was taken
  bit lk_error;
  bit lk_held;  // taken while the engine served a fault or command of its connection
  bit lk_bound_now;
  bound_t lk_bound;

  // A connection with a lookup in flight is left alone by every source of
  // errors, retirement and activation, so the model can apply each lookup
  // when its answer arrives.
  int rd_state = 0;
  int rd_conn;
  function automatic bit held(input int conn);
    return (lk_state != 0 && lk_conn == conn) || (rd_state != 0 && rd_conn == conn);
  endfunction

  // A request offered and not yet taken holds its connection as well.
  function automatic bit offered(input int conn);
    return (retire_valid && retire_conn == CONN_W'(conn)) ||
        (activate_valid && activate_conn == CONN_W'(conn)) ||
        (consume_valid && consume_conn == CONN_W'(conn)) ||
        (fault_valid && fault_conn == CONN_W'(conn));
  endfunction

  function automatic int pick_conn(input bit allow_error);
    int list[$];
    for (int c = 0; c < CONN_COUNT; c++) begin
      if (created[c] && !busy_conn[c] && (allow_error || !in_error[c])) list.push_back(c);
    end
    if (list.size() == 0) return -1;
    return list[$urandom%list.size()];
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      sdesc_valid     <= 1'b0;
      sdesc_rsp_ready <= 1'b0;
      lk_state = 0;
    end else begin
      sdesc_rsp_ready <= ($urandom % 3) != 0;
      if (lk_state == 1 && sdesc_valid && sdesc_ready) begin
        sdesc_valid <= 1'b0;
        lk_act_size = act_queue[lk_conn].size();
        lk_error = in_error[lk_conn];
        lk_held = (dut.hold_accept && dut.hold_accept_conn == CONN_W'(lk_conn)) ||
            (dut.hold_engine && dut.conn_reg == CONN_W'(lk_conn));
        // The take pipeline wakes the pacer after such a miss, because the
        // hold may change nothing and no other wake-up would follow.
        if (lk_held && lk_take && lk_act_size != 0 && !lk_error) begin
          held_wake_owed[lk_conn] = 1'b1;
          held_wake_due[lk_conn]  = cycle + HELD_WAKE_CYCLES;
        end
        lk_bound_now = bound.exists(bkey(lk_conn, lk_seq));
        if (lk_bound_now) lk_bound = bound[bkey(lk_conn, lk_seq)];
        lookup_open[lk_conn] = 1'b1;
        lk_state = 2;
      end else if (lk_state == 2 && sdesc_rsp_valid && sdesc_rsp_ready) begin
        check_lookup();
        lk_state = 0;
        lookup_open[lk_conn] = 1'b0;
        if (error_after_lookup[lk_conn]) begin
          error_after_lookup[lk_conn] = 1'b0;
          enter_error(lk_conn, 1'b0, 0, `VTR_ST_HOST_ERROR, error_after_lookup_index[lk_conn]);
        end
      end else if (lk_state == 0 && traffic_on && ($urandom % lookup_gap) == 0) begin
        int conn;
        conn = pick_conn(1'b1);
        if (conn >= 0 && !offered(conn)) begin
          int kind;
          kind = $urandom % 8;
          lk_conn = conn;
          lk_take = 1'b0;
          if (kind < 5) begin
            lk_seq  = tx_seq[conn];
            lk_take = 1'b1;
          end else if (kind < 7 && dist16(tx_seq[conn], retire_next[conn]) != 0) begin
            lk_seq = (retire_next[conn] + ($urandom % dist16(tx_seq[conn], retire_next[conn]))) &
                16'hFFFF;
          end else begin
            lk_seq = (tx_seq[conn] + urand(1, 5)) & 16'hFFFF;
          end
          lk_first_psn = $urandom & 24'hFFFFFF;
          sdesc_valid     <= 1'b1;
          sdesc_conn      <= CONN_W'(conn);
          sdesc_gen       <= gen_of[conn] ^ 8'(($urandom % 20) == 0);
          sdesc_seq       <= 16'(lk_seq);
          sdesc_take      <= lk_take;
          sdesc_first_psn <= 24'(lk_first_psn);
          sdesc_send_seq  <= 16'(send_seq[conn]);
          sdesc_read_seq  <= 16'(read_seq[conn]);
          lk_state = 1;
        end
      end
    end
  end

  task automatic check_lookup();
    int conn;
    bit stale;
    bit bound_now;
    conn  = lk_conn;
    stale = sdesc_gen != gen_of[conn];
    checks++;
    lookups_done++;
    bound_now = lk_bound_now;
    if (stale || lk_error) begin
      if (sdesc_hit)
        fail($sformatf(
             "lookup conn %0d seq %0d hit while %s", conn, lk_seq, stale ? "stale" : "in error"));
      return;
    end
    if (bound_now) begin
      bound_t b;
      b = lk_bound;
      // Every lookup over the span of a fault or command of its connection
      // misses, a bound one as well.
      if (lk_held && !sdesc_hit) begin
        held_misses++;
        return;
      end
      if (!sdesc_hit) begin
        fail($sformatf("lookup conn %0d seq %0d missed a bound message", conn, lk_seq));
      end else begin
        compare_item(conn, b);
      end
      return;
    end
    if (!lk_take) begin
      if (sdesc_hit)
        fail($sformatf("lookup conn %0d seq %0d hit with nothing bound", conn, lk_seq));
      return;
    end

    // A take over the span of a fault or command of its connection misses,
    // also when the fault names an older generation.
    if (lk_held && !sdesc_hit) begin
      held_misses++;
      return;
    end

    // Take: read work and send descriptors take turns when both wait, and
    // read work goes first after a send descriptor. A miss with work queued
    // can only be a malformed descriptor bound and refused.
    if (sdesc_hit && sdesc_read_response) begin
      bound_t b;
      if (lk_act_size == 0) begin
        fail($sformatf("take conn %0d seq %0d gave read work with none queued", conn, lk_seq));
        return;
      end
      last_read[conn] = 1'b1;
      b.read = 1'b1;
      b.slot = act_queue[conn].pop_front();
      b.index = -1;
      b.first_psn = lk_first_psn;
      b.msg_id = work[b.slot].msg_id & 16'hFFFF;
      bound[bkey(conn, lk_seq)] = b;
      tx_seq[conn] = (tx_seq[conn] + 1) & 16'hFFFF;
      take_hits++;
      compare_item(conn, b);
    end else if (sdesc_hit) begin
      bound_t b;
      bit [511:0] d;
      if (sq_take[conn] == sq_prod[conn]) begin
        fail($sformatf("take conn %0d seq %0d hit with nothing posted", conn, lk_seq));
        return;
      end
      if (lk_act_size != 0 && !last_read[conn]) begin
        fail($sformatf(
             "take conn %0d seq %0d gave a send descriptor ahead of read work", conn, lk_seq));
      end
      d = sdesc_copy[skey(conn, sq_take[conn])];
      last_read[conn] = 1'b0;
      b.read = 1'b0;
      b.slot = -1;
      b.index = sq_take[conn];
      b.first_psn = lk_first_psn;
      b.msg_id = (d[`VTR_SDESC_OPCODE] == `VTR_SDESC_OP_SEND) ? send_seq[conn] :
          (d[`VTR_SDESC_OPCODE] == `VTR_SDESC_OP_READ) ? read_seq[conn] : lk_seq;
      if (d[`VTR_SDESC_OPCODE] == `VTR_SDESC_OP_SEND)
        send_seq[conn] = (send_seq[conn] + 1) & 16'hFFFF;
      if (d[`VTR_SDESC_OPCODE] == `VTR_SDESC_OP_READ)
        read_seq[conn] = (read_seq[conn] + 1) & 16'hFFFF;
      bound[bkey(conn, lk_seq)] = b;
      sq_take[conn] = (sq_take[conn] + 1) & 16'hFFFF;
      tx_seq[conn] = (tx_seq[conn] + 1) & 16'hFFFF;
      take_hits++;
      compare_item(conn, b);
    end else if (lk_act_size != 0 && !last_read[conn] && !map_may_fill) begin
      fail($sformatf("take conn %0d seq %0d gave nothing with read work queued", conn, lk_seq));
    end else if (sq_take[conn] != sq_prod[conn] && is_malformed(
            sdesc_copy[skey(conn, sq_take[conn])]
        )) begin
      // Either not fetched yet, or bound and refused as malformed. The error
      // output tells them apart, and the connection is parked until then.
      busy_conn[conn] = 1'b1;
      parked++;
      fork
        settle_malformed(conn, lk_seq, sq_take[conn]);
      join_none
    end else if (lk_act_size != 0 && !map_may_fill) begin
      fail($sformatf("take conn %0d seq %0d gave nothing with read work queued", conn, lk_seq));
    end else if (lk_act_size != 0) begin
      // The set of the new message was full, and the pacer is woken to ask
      // again.
      full_set_misses++;
    end
  endtask

  // Wait for the malformed descriptor's error, or take it again.
  task automatic settle_malformed(input int conn, input int seq, input int index);
    repeat (200) @(posedge clk);
    if (errors_seen[conn] > errors_expected[conn]) begin
      bound_t b;
      b.read = 1'b0;
      b.slot = -1;
      b.index = index;
      b.first_psn = 0;
      b.msg_id = 0;
      bound[bkey(conn, seq)] = b;
      sq_take[conn] = (sq_take[conn] + 1) & 16'hFFFF;
      tx_seq[conn] = (tx_seq[conn] + 1) & 16'hFFFF;
      enter_error(conn, 1'b1, seq, `VTR_ST_LENGTH);
      errors_expected[conn]++;
    end
    flush_deferred(conn);
    busy_conn[conn] = 1'b0;
    parked--;
  endtask

  task automatic compare_item(input int conn, input bound_t b);
    if (b.read) begin
      work_t w;
      w = work[b.slot];
      if (!sdesc_read_response || sdesc_length != 32'(w.len) || sdesc_laddr != 64'(w.vaddr) ||
          sdesc_lkey != 32'(w.key) || sdesc_raddr != 64'(w.sink_vaddr) ||
          sdesc_rkey != 32'(w.sink_key) || sdesc_msg_id != 16'(b.msg_id) ||
          sdesc_rsp_first_psn != 24'(b.first_psn)) begin
        fail($sformatf(
             "conn %0d seq %0d read work item differs (len %0d/%0d msg %0d/%0d psn %h/%h)",
             conn,
             lk_seq,
             sdesc_length,
             w.len,
             sdesc_msg_id,
             b.msg_id,
             sdesc_rsp_first_psn,
             b.first_psn
             ));
      end
    end else begin
      bit [511:0] d;
      d = sdesc_copy[skey(conn, b.index)];
      if (sdesc_read_response || sdesc_opcode != d[`VTR_SDESC_OPCODE] ||
          sdesc_length != d[`VTR_SDESC_LENGTH] || sdesc_laddr != d[`VTR_SDESC_LADDR] ||
          sdesc_lkey != d[`VTR_SDESC_LKEY] || sdesc_raddr != d[`VTR_SDESC_RADDR] ||
          sdesc_rkey != d[`VTR_SDESC_RKEY] || sdesc_msg_id != 16'(b.msg_id) ||
          sdesc_rsp_first_psn != 24'(b.first_psn)) begin
        fail($sformatf(
             "conn %0d seq %0d send descriptor %0d differs (op %0d/%0d msg %0d/%0d)",
             conn,
             lk_seq,
             b.index,
             sdesc_opcode,
             d[`VTR_SDESC_OPCODE],
             sdesc_msg_id,
             b.msg_id
             ));
      end
    end
  endtask

  // ==========================================================================
  // ADMISSION MODEL
  // ==========================================================================

  int rd_seq;
  int rd_next;
  bit rd_error;
  int rs_state = 0;
  work_t rs_work;
  bit rs_expected;

  // Receive credit counts the descriptors read past the newest lookup that
  // hit. A lookup still in flight may already have moved it in the design,
  // but never past the start of the read being checked.
  function automatic int recv_credit_base(input int conn, input int index);
    int base;
    base = rq_next[conn];
    if (dist16(rq_look[conn], base) < 16'h8000) base = rq_look[conn];
    if (rd_state != 0 && rd_conn == conn && dist16(rd_seq + 1, base) < 16'h8000) begin
      base = (rd_seq + 1) & 16'hFFFF;
    end
    if (dist16(base, rq_next[conn]) > dist16(index, rq_next[conn])) base = index;
    return base;
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      rdesc_valid     <= 1'b0;
      rdesc_rsp_ready <= 1'b0;
      rd_state = 0;
    end else begin
      rdesc_rsp_ready <= ($urandom % 3) != 0;
      if (rd_state == 1 && rdesc_valid && rdesc_ready) begin
        rdesc_valid <= 1'b0;
        rd_next  = rq_next[rd_conn];
        rd_error = in_error[rd_conn];
        rd_state = 2;
      end else if (rd_state == 2 && rdesc_rsp_valid && rdesc_rsp_ready) begin
        checks++;
        if (rdesc_hit) begin
          bit [255:0] d;
          rdesc_hits++;
          // A lookup races the flush of a connection that enters error
          // after it was taken, so the state at acceptance decides.
          if (rd_error || dist16(rd_seq, rd_next) >= dist16(rq_prod[rd_conn], rd_next)) begin
            fail($sformatf(
                 "receive lookup conn %0d seq %0d hit, posted %0d to %0d",
                 rd_conn,
                 rd_seq,
                 rq_next[rd_conn],
                 rq_prod[rd_conn]
                 ));
          end else begin
            d = rdesc_copy[skey(rd_conn, rd_seq)];
            if (rdesc_addr != d[`VTR_RDESC_ADDR] || rdesc_key != d[`VTR_RDESC_KEY] ||
                rdesc_length != d[`VTR_RDESC_LENGTH]) begin
              fail($sformatf(
                   "receive lookup conn %0d seq %0d returned other fields", rd_conn, rd_seq));
            end
            if (rd_seq == rq_next[rd_conn] && !in_error[rd_conn]) consume_wait[rd_conn] = 1'b1;
            if (dist16(rd_seq + 1, rq_look[rd_conn]) < 16'h8000) begin
              rq_look[rd_conn] = (rd_seq + 1) & 16'hFFFF;
            end
          end
        end
        rd_state = 0;
      end else if (rd_state == 0 && traffic_on && ($urandom % 3) == 0) begin
        int conn;
        conn = pick_conn(1'b0);
        if (conn >= 0 && !offered(conn) && !consume_wait[conn]) begin
          rd_conn = conn;
          rd_seq  = (rq_next[conn] + (($urandom % 4) == 0 ? urand(1, 3) : 0)) & 16'hFFFF;
          rdesc_valid <= 1'b1;
          rdesc_conn  <= CONN_W'(conn);
          rdesc_gen   <= gen_of[conn];
          rdesc_seq   <= 16'(rd_seq);
          rd_state = 1;
        end
      end
    end
  end

  // Responder slots: a grant needs two free slots, or one at the expected PSN.
  always @(posedge clk) begin
    if (rst) begin
      rslot_valid     <= 1'b0;
      rslot_rsp_ready <= 1'b0;
      rs_state = 0;
    end else begin
      rslot_rsp_ready <= ($urandom % 3) != 0;
      if (rs_state == 1 && rslot_valid && rslot_ready) begin
        rslot_valid <= 1'b0;
        rs_state = 2;
      end else if (rs_state == 2 && rslot_rsp_valid && rslot_rsp_ready) begin
        int lo;
        int hi;
        checks++;
        lo = slots_free;
        hi = slots_free + slots_freeing;
        if (rslot_granted) begin
          if (parked != 0 && slot_used[rslot_slot] && forget_parked_slot(rslot_slot)) begin
            // Freed by the error walk of a parked connection.
          end else if (parked == 0 && (hi == 0 || (hi == 1 && !rs_expected))) begin
            fail($sformatf("slot granted with at most %0d free, expected %0d", hi, rs_expected));
          end else if (slot_used[rslot_slot]) begin
            fail($sformatf("slot %0d granted twice", rslot_slot));
          end else if (slots_free != 0) begin
            slots_free--;
          end else if (slots_freeing != 0) begin
            slots_freeing--;
          end
          slot_used[rslot_slot] = 1'b1;
          work[rslot_slot] = rs_work;
          alloc_queue[rs_work.conn].push_back(
              (int'(gen_of[rs_work.conn]) << 16) | int'(rslot_slot));
        end else begin
          rslot_refusals++;
          if (parked == 0 && (lo > 1 || (lo == 1 && rs_expected))) begin
            fail($sformatf("slot refused with %0d free, expected %0d", lo, rs_expected));
          end
        end
        rs_state = 0;
      end else if (rs_state == 0 && traffic_on && parked == 0 && ($urandom % slot_gap) == 0) begin
        int conn;
        conn = pick_conn(1'b0);
        if (conn >= 0) begin
          rs_work.conn = conn;
          rs_work.msg_id = $urandom;
          rs_work.key = $urandom;
          rs_work.vaddr = {$urandom, $urandom};
          rs_work.len = $urandom % 100000;
          rs_work.sink_key = $urandom;
          rs_work.sink_vaddr = {$urandom, $urandom};
          rs_expected = ($urandom % 4) == 0;
          rslot_valid      <= 1'b1;
          rslot_conn       <= CONN_W'(conn);
          rslot_gen        <= gen_of[conn];
          rslot_expected   <= rs_expected;
          rslot_msg_id     <= 32'(rs_work.msg_id);
          rslot_key        <= 32'(rs_work.key);
          rslot_vaddr      <= 64'(rs_work.vaddr);
          rslot_len        <= 32'(rs_work.len);
          rslot_sink_key   <= 32'(rs_work.sink_key);
          rslot_sink_vaddr <= 64'(rs_work.sink_vaddr);
          rs_state = 1;
        end
      end
    end
  end

  // ==========================================================================
  // ACK ENGINE MODEL
  // ==========================================================================

  function automatic bit is_read_msg(input int conn, input int seq);
    bound_t b;
    bit [511:0] d;
    if (!bound.exists(bkey(conn, seq))) return 1'b0;
    b = bound[bkey(conn, seq)];
    if (b.read || b.index < 0) return 1'b0;
    d = sdesc_copy[skey(conn, b.index)];
    return d[`VTR_SDESC_OPCODE] == `VTR_SDESC_OP_READ;
  endfunction

  // READs bound and not yet retired that have no credit yet
  function automatic int reads_uncredited(input int conn);
    int count;
    count = 0;
    for (
        int s = retire_next[conn];
        dist16(s, retire_next[conn]) < dist16(tx_seq[conn], retire_next[conn]);
        s++
    ) begin
      if (is_read_msg(conn, s & 16'hFFFF)) count++;
    end
    return count - read_credit[conn];
  endfunction

  // A READ bound beyond the acknowledged limit
  function automatic bit read_past_limit(input int conn);
    for (
        int s = acked_next[conn];
        dist16(s, acked_next[conn]) < dist16(tx_seq[conn], acked_next[conn]);
        s++
    ) begin
      if (is_read_msg(conn, s & 16'hFFFF)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit other_held(input int conn);
    for (int c = 0; c < CONN_COUNT; c++) begin
      if (c != conn && created[c] && read_held_at[c] >= 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Retire bound messages in order, consume admitted receive descriptors and
  // activate granted read work, one channel each.
  always @(posedge clk) begin
    if (rst) begin
      retire_valid   <= 1'b0;
      consume_valid  <= 1'b0;
      activate_valid <= 1'b0;
    end else begin
      // Retire
      // Messages retire in order up to the newest limit, and a READ only
      // with credit from an answered READ. Read work inside the limit is
      // freed even behind a held READ.
      if (retire_valid && retire_ready) begin
        int conn;
        int limit;
        conn = retire_conn;
        retire_valid <= 1'b0;
        if (!in_error[conn] && retire_gen == gen_of[conn]) begin
          read_credit[conn] += retire_reads;
          limit = (retire_seq + retire_count) & 16'hFFFF;
          if (dist16(limit, retire_next[conn]) <= dist16(tx_seq[conn], retire_next[conn]) &&
              dist16(limit, retire_next[conn]) >= dist16(acked_next[conn], retire_next[conn]))
            acked_next[conn] = limit;
          while (retire_next[conn] != acked_next[conn]) begin
            int s;
            s = retire_next[conn];
            if (bound.exists(bkey(conn, s))) begin
              bound_t b;
              b = bound[bkey(conn, s)];
              if (is_read_msg(conn, s)) begin
                if (read_credit[conn] == 0) begin
                  if (read_held_at[conn] != s) reads_held++;
                  read_held_at[conn] = s;
                  break;
                end
                read_credit[conn]--;
                if (read_held_at[conn] == s) reads_released++;
                read_held_at[conn] = -1;
              end
              if (b.read) begin
                free_slot(b.slot);
              end else if (b.index >= 0) begin
                stat_sq_status[skey(conn, b.index)] = `VTR_ST_SUCCESS;
                sq_fixed[conn] = (b.index + 1) & 16'hFFFF;
              end
              bound.delete(bkey(conn, s));
              if (other_held(conn)) retired_beside_held++;
            end
            retire_next[conn] = (s + 1) & 16'hFFFF;
          end
          for (
              int s = retire_next[conn] + 1;
              dist16(s, retire_next[conn]) < dist16(acked_next[conn], retire_next[conn]);
              s++
          ) begin
            if (bound.exists(bkey(conn, s)) && bound[bkey(conn, s)].read) begin
              free_slot(bound[bkey(conn, s)].slot);
              bound.delete(bkey(conn, s));
              reads_swept++;
            end
          end
        end
      end else if (!retire_valid && credit_conn >= 0) begin
        retire_valid <= 1'b1;
        retire_conn  <= CONN_W'(credit_conn);
        retire_gen   <= gen_of[credit_conn];
        retire_seq   <= 16'(acked_next[credit_conn]);
        retire_count <= 16'd0;
        retire_reads <= 16'(reads_uncredited(credit_conn));
        credit_conn = -1;
      end else if (!retire_valid && traffic_on && ($urandom % 5) == 0) begin
        int conn;
        conn = pick_conn(1'b0);
        if (conn >= 0 && !held(conn)) begin
          int span;
          int owed;
          span = dist16(tx_seq[conn], acked_next[conn]);
          owed = reads_uncredited(conn);
          if (span != 0 || owed != 0) begin
            retire_valid <= 1'b1;
            retire_conn  <= CONN_W'(conn);
            retire_gen   <= gen_of[conn] ^ 8'(($urandom % 16) == 0);
            retire_seq   <= 16'(acked_next[conn]);
            retire_count <= (span != 0 && ($urandom % 8) != 0) ? 16'(urand(1, span)) : 16'd0;
            retire_reads <= (owed != 0 && ($urandom % read_credit_gap) == 0) ? 16'(urand(1, owed)) :
                16'd0;
          end
        end
      end

      // Consume
      if (consume_valid && consume_ready) begin
        int conn;
        conn = consume_conn;
        consume_valid <= 1'b0;
        if (consume_gen != gen_of[conn]) begin
          // A stale consume is dropped, and the descriptor waits.
        end else begin
          if (!in_error[conn]) begin
            stat_rq_status[skey(conn, consume_seq)] = `VTR_ST_SUCCESS;
            stat_rq_bytes[skey(conn, consume_seq)] = consume_bytes;
            rq_next[conn] = (consume_seq + 1) & 16'hFFFF;
          end
          consume_wait[conn] = 1'b0;
        end
      end else if (!consume_valid && traffic_on && ($urandom % 3) == 0) begin
        int conn;
        conn = pick_conn(1'b0);
        if (conn >= 0 && !held(conn) && consume_wait[conn]) begin
          consume_valid <= 1'b1;
          consume_conn  <= CONN_W'(conn);
          consume_gen   <= gen_of[conn] ^ 8'(($urandom % 16) == 0);
          consume_seq   <= 16'(rq_next[conn]);
          consume_bytes <= $urandom % 5000;
        end
      end

      // Activate
      if (activate_valid && activate_ready) begin
        int conn;
        conn = activate_conn;
        activate_valid <= 1'b0;
        if (!in_error[conn] && activate_gen == gen_of[conn]) begin
          act_queue[conn].push_back(int'(activate_rslot));
          read_wakes_expected[conn]++;
          read_wake_owed[conn] = 1'b1;
        end else begin
          free_slot(activate_rslot);
        end
      end else if (!activate_valid && traffic_on && ($urandom % 4) == 0) begin
        int conn;
        conn = pick_conn(1'b1);
        // An activation taken before the engine's walk reaches the take
        // pipeline is appended and wakes the pacer, and only then freed, so
        // activations keep away from a connection for a while after its
        // fault or error beat.
        if (conn >= 0 && !held(conn) && alloc_queue[conn].size() != 0 &&
            cycle >= error_settle[conn]) begin
          int entry;
          entry = alloc_queue[conn].pop_front();
          activate_valid <= 1'b1;
          activate_conn  <= CONN_W'(conn);
          activate_gen   <= 8'(entry >> 16);
          activate_rslot <= 10'(entry & 16'hFFFF);
        end
      end
    end
  end

  // Faults, in the error test only.
  always @(posedge clk) begin
    if (rst) begin
      fault_valid <= 1'b0;
    end else if (fault_valid && fault_ready) begin
      int conn;
      conn = fault_conn;
      fault_valid <= 1'b0;
      error_settle[conn] = cycle + 16;
      if (!in_error[conn] && fault_gen == gen_of[conn]) begin
        enter_error(conn, fault_port != 2'd2, fault_seq, fault_status);
      end
    end else if (!fault_valid && traffic_on && urand(1, 10000) <= fault_rate) begin
      int conn;
      conn = pick_conn(1'b0);
      if (conn >= 0 && !held(conn)) begin
        fault_valid <= 1'b1;
        fault_port <= 2'($urandom % 3);
        fault_conn <= CONN_W'(conn);
        fault_gen <= gen_of[conn] ^ 8'(($urandom % 4) == 0);
        fault_seq <= 16'((retire_next[conn] + ($urandom % (dist16(
            tx_seq[conn], retire_next[conn]
        ) + 1))) & 16'hFFFF);
        fault_status <= 8'(urand(1, 4));
      end
    end
  end

  // ==========================================================================
  // OUTPUT SINKS
  // ==========================================================================

  always @(posedge clk) begin
    if (rst) begin
      cqe_ready   <= 1'b0;
      wake_ready  <= 1'b0;
      error_ready <= 1'b0;
    end else begin
      cqe_ready   <= !cqe_stall && ($urandom % 4) != 0;
      wake_ready  <= !wake_stall && ($urandom % 3) != 0;
      error_ready <= ($urandom % 2) != 0;
      if (cqe_valid && cqe_ready) begin
        cqe_t e;
        e.conn = cqe_conn;
        e.gen = cqe_gen;
        e.cq = cqe_cq;
        e.recv = cqe_recv;
        e.opcode = cqe_opcode;
        e.status = cqe_status;
        e.wr_id = cqe_wr_id;
        e.bytes = cqe_byte_count;
        e.index = cqe_ring_index;
        if (busy_conn[e.conn]) deferred.push_back(e);
        else check_cqe(e);
      end
      if (wake_valid && wake_ready) begin
        checks++;
        if (!created[wake_conn]) fail($sformatf("wake-up for free conn %0d", wake_conn));
        // Wake-ups of one connection merge while they wait, so any cause
        // settles what the connection is owed.
        if (wake_cause == `VTR_WAKE_READ_REQ) read_wakes_seen[wake_conn]++;
        else if (wake_cause != `VTR_WAKE_DOORBELL)
          fail($sformatf("wake-up cause %0d", wake_cause));
        doorbell_wake_owed[wake_conn] = 1'b0;
        read_wake_owed[wake_conn] = 1'b0;
        held_wake_owed[wake_conn] = 1'b0;
      end
      for (int c = 0; c < CONN_COUNT; c++) begin
        if (!held_wake_owed[c]) continue;
        if (in_error[c] || !created[c]) begin
          held_wake_owed[c] = 1'b0;
        end else if (wake_stall || (dut.hold_accept && dut.hold_accept_conn == CONN_W'(c)) ||
                     (dut.hold_engine && dut.conn_reg == CONN_W'(c))) begin
          held_wake_due[c] = cycle + HELD_WAKE_CYCLES;
        end else if (cycle > held_wake_due[c]) begin
          fail($sformatf("conn %0d got no wake-up after a held take missed with read work queued",
                         c));
          held_wake_owed[c] = 1'b0;
        end
      end
      if (error_valid && error_ready) begin
        checks++;
        errors_seen[error_conn]++;
        if (error_gen != gen_of[error_conn])
          fail($sformatf("error for stale conn %0d", error_conn));
        if (error_status != `VTR_ST_HOST_ERROR && error_status != `VTR_ST_LENGTH) begin
          fail($sformatf("error status %0d", error_status));
        end
      end
      if (db_ignored) ignored_seen++;
    end
  end

  task automatic flush_deferred(input int conn);
    cqe_t keep[$];
    foreach (deferred[k]) begin
      if (deferred[k].conn == conn) check_cqe(deferred[k]);
      else keep.push_back(deferred[k]);
    end
    deferred = keep;
  endtask

  int unread_cqes = 0;  // send completions of a descriptor never read
  int unread_host_cqes = 0;
  int reread_host_cqes = 0;  // HOST_ERROR with the fields of the read again
  int recv_unread_cqes = 0;

  task automatic check_cqe(input cqe_t e);
    int conn;
    longint k;
    conn = e.conn;
    checks++;
    cqe_count++;
    k = skey(conn, e.index);
    if (e.gen != gen_of[conn]) begin
      fail($sformatf("completion for conn %0d generation %0d, now %0d", conn, e.gen, gen_of[conn]));
      return;
    end
    if (e.recv) begin
      bit [255:0] d;
      if (e.index != rq_cqe_next[conn]) begin
        fail($sformatf(
             "receive completion conn %0d index %0d, expected %0d", conn, e.index, rq_cqe_next[conn]
             ));
      end
      if (!stat_rq_status.exists(k)) begin
        fail($sformatf("receive completion conn %0d index %0d not due", conn, e.index));
        return;
      end
      d = rdesc_copy[k];
      // A receive descriptor whose last read failed completes with a zero
      // work id, as a send descriptor does.
      if (rq_fail_last.exists(k) && rq_fail_last[k]) begin
        d[`VTR_RDESC_WR_ID] = '0;
        recv_unread_cqes++;
      end
      if (e.status != stat_rq_status[k] || e.bytes != stat_rq_bytes[k] ||
          e.wr_id != d[`VTR_RDESC_WR_ID] || e.opcode != `VTR_CQE_OP_RECV ||
          e.cq != conn + 200) begin
        fail($sformatf(
             "receive completion conn %0d index %0d status %0d/%0d bytes %0d/%0d",
             conn,
             e.index,
             e.status,
             stat_rq_status[k],
             e.bytes,
             stat_rq_bytes[k]
             ));
      end
      rq_cqe_next[conn] = (e.index + 1) & 16'hFFFF;
      rq_seen[conn] = rq_cqe_next[conn];
    end else begin
      bit [511:0] d;
      // Unsignaled successes are skipped.
      while (sq_cqe_next[conn] != e.index) begin
        longint s;
        s = skey(conn, sq_cqe_next[conn]);
        if (!stat_sq_status.exists(
                s
            ) || stat_sq_status[s] != `VTR_ST_SUCCESS ||
                sdesc_copy[s][8+`VTR_SDESC_FLAG_SIGNALED]) begin
          fail(
              $sformatf(
              "send completion conn %0d index %0d skips index %0d", conn, e.index, sq_cqe_next[conn]
              ));
          break;
        end
        sq_cqe_next[conn] = (sq_cqe_next[conn] + 1) & 16'hFFFF;
      end
      if (!stat_sq_status.exists(k)) begin
        fail($sformatf("send completion conn %0d index %0d not due", conn, e.index));
        return;
      end
      d = sdesc_copy[k];
      // A descriptor whose read failed twice completes with its ring index
      // alone, and one whose last read failed must have been read again.
      if (sq_fail_run.exists(k) && sq_fail_run[k] >= 2) begin
        d = '0;
        unread_cqes++;
        if (e.status == `VTR_ST_HOST_ERROR) unread_host_cqes++;
      end else if (sq_fail_run.exists(k) && sq_fail_run[k] == 1) begin
        fail($sformatf(
             "send completion conn %0d index %0d after one failed read", conn, e.index));
      end else if (sq_rereads.exists(k) && e.status == `VTR_ST_HOST_ERROR) begin
        reread_host_cqes++;
      end
      if (e.status != stat_sq_status[k] || e.wr_id != d[`VTR_SDESC_WR_ID] ||
          e.bytes != d[`VTR_SDESC_LENGTH] || e.opcode != d[`VTR_SDESC_OPCODE] ||
          e.cq != conn + 100) begin
        fail($sformatf(
             "send completion conn %0d index %0d status %0d/%0d",
             conn,
             e.index,
             e.status,
             stat_sq_status[k]
             ));
      end
      if (e.status == `VTR_ST_SUCCESS && !d[8+`VTR_SDESC_FLAG_SIGNALED]) begin
        fail($sformatf("unsignaled send conn %0d index %0d completed", conn, e.index));
      end
      sq_cqe_next[conn] = (e.index + 1) & 16'hFFFF;
      sq_seen[conn] = sq_cqe_next[conn];
    end
  endtask

  // ==========================================================================
  // REGISTER BLOCK MODEL: DONE-INDEX QUERIES
  // ==========================================================================

  // A query is a snapshot. Every completion seen on m_cqe before the query
  // was taken must be counted, and nothing the model has not yet decided
  // may be. A directed query at rest must match the model exactly.
  int qy_state = 0;
  int qy_conn;
  int qy_gen;
  bit qy_exact;
  int qy_expect_sq;
  int qy_expect_rq;
  int qy_low_sq;
  int qy_low_rq;
  bit qy_skip;
  longint qy_start;
  int queries_checked = 0;
  int queries_skipped = 0;
  int queries_exact = 0;
  longint query_latency_max = 0;

  task automatic query_check();
    int hi_sq;
    int hi_rq;
    checks++;
    if (qy_exact) begin
      queries_exact++;
      if (query_sq_done != 16'(qy_expect_sq) || query_rq_done != 16'(qy_expect_rq)) begin
        fail($sformatf(
             "query conn %0d at rest: send done %0d, expected %0d, receive done %0d, expected %0d",
             qy_conn,
             query_sq_done,
             qy_expect_sq,
             query_rq_done,
             qy_expect_rq
             ));
      end
      return;
    end
    // The model's view of a connection that a lookup, a destroy or a
    // malformed descriptor holds, or that was created again, is not settled.
    if (qy_skip || !created[qy_conn] || busy_conn[qy_conn] || held(qy_conn) ||
        gen_of[qy_conn] != 8'(qy_gen)) begin
      queries_skipped++;
      return;
    end
    queries_checked++;
    hi_sq = sq_fixed[qy_conn];
    hi_rq = rq_next[qy_conn];
    if (dist16(query_sq_done, qy_low_sq) > dist16(hi_sq, qy_low_sq)) begin
      fail($sformatf(
           "query conn %0d: send done %0d outside %0d (completions seen) to %0d (decided)",
           qy_conn,
           query_sq_done,
           qy_low_sq,
           hi_sq
           ));
    end
    if (dist16(query_rq_done, qy_low_rq) > dist16(hi_rq, qy_low_rq)) begin
      fail($sformatf(
           "query conn %0d: receive done %0d outside %0d (completions seen) to %0d (decided)",
           qy_conn,
           query_rq_done,
           qy_low_rq,
           hi_rq
           ));
    end
    if (dist16(query_sq_done, query_last_sq[qy_conn]) > dist16(hi_sq, query_last_sq[qy_conn]) ||
        dist16(query_rq_done, query_last_rq[qy_conn]) > dist16(hi_rq, query_last_rq[qy_conn])) begin
      fail($sformatf(
           "query conn %0d went back: send done %0d after %0d, receive done %0d after %0d",
           qy_conn,
           query_sq_done,
           query_last_sq[qy_conn],
           query_rq_done,
           query_last_rq[qy_conn]
           ));
    end
    query_last_sq[qy_conn] = query_sq_done;
    query_last_rq[qy_conn] = query_rq_done;
  endtask

  always @(posedge clk) begin
    if (rst) begin
      query_valid     <= 1'b0;
      query_rsp_ready <= 1'b0;
      qy_state = 0;
    end else begin
      query_rsp_ready <= ($urandom % 3) != 0;
      if (qy_state == 1 && query_valid && query_ready) begin
        query_valid <= 1'b0;
        qy_low_sq = sq_cqe_next[qy_conn];
        qy_low_rq = rq_cqe_next[qy_conn];
        qy_skip   = busy_conn[qy_conn] || held(qy_conn);
        qy_start  = cycle;
        qy_state  = 2;
      end else if (qy_state == 2 && query_rsp_valid && query_rsp_ready) begin
        if (cycle - qy_start > query_latency_max) query_latency_max = cycle - qy_start;
        query_check();
        qy_state = 0;
      end else if (qy_state == 0 && traffic_on && ($urandom % 8) == 0) begin
        int conn;
        conn = pick_conn(1'b1);
        if (conn >= 0) begin
          qy_conn  = conn;
          qy_gen   = gen_of[conn];
          qy_exact = 1'b0;
          query_valid <= 1'b1;
          query_conn  <= CONN_W'(conn);
          qy_state = 1;
        end
      end
    end
  end

  // Directed query, checked against expected done indices.
  task automatic query_exact(input int conn, input int expect_sq, input int expect_rq);
    wait (qy_state == 0);
    @(posedge clk);
    qy_conn      = conn;
    qy_gen       = gen_of[conn];
    qy_exact     = 1'b1;
    qy_expect_sq = expect_sq;
    qy_expect_rq = expect_rq;
    query_valid <= 1'b1;
    query_conn  <= CONN_W'(conn);
    qy_state = 1;
    wait (qy_state == 0);
  endtask

  // Nothing is accepted during the sweep.
  always @(posedge clk) begin
    if (!rst && !init_done && (cmd_ready || db_ready || sdesc_ready || rdesc_ready ||
                               rslot_ready || consume_ready || activate_ready || retire_ready ||
                               r_ready || tx_fault_ready || query_ready)) begin
      fail("a port accepted a transfer before init_done");
    end
  end

  // ==========================================================================
  // SCENARIOS
  // ==========================================================================

  int conns[$];

  task automatic reset_dut(input int cycles);
    rst <= 1'b1;
    repeat (cycles) @(posedge clk);
    traffic_on = 1'b0;
    posting_on = 1'b0;
    // The model forgets everything but host memory and generations.
    for (int c = 0; c < CONN_COUNT; c++) begin
      created[c]   = 1'b0;
      in_error[c]  = 1'b0;
      busy_conn[c] = 1'b0;
      lookup_open[c] = 1'b0;
      error_after_lookup[c] = 1'b0;
      error_after_lookup_index[c] = -1;
      act_queue[c].delete();
      alloc_queue[c].delete();
      read_wakes_expected[c] = 0;
      read_wakes_seen[c] = 0;
      errors_expected[c] = 0;
      errors_seen[c] = 0;
      doorbell_wake_owed[c] = 1'b0;
      read_wake_owed[c] = 1'b0;
      held_wake_owed[c] = 1'b0;
    end
    bound.delete();
    for (int s = 0; s < READ_SLOTS; s++) slot_used[s] = 1'b0;
    slots_free = READ_SLOTS;
    slots_freeing = 0;
    ignored_expected = 0;
    ignored_seen = 0;
    cmd_valid <= 1'b0;
    db_valid <= 1'b0;
    rst <= 1'b0;
  endtask

  task automatic start_connections(input int count);
    conns.delete();
    while (conns.size() < count) begin
      int c;
      c = $urandom % CONN_COUNT;
      if (!(c inside {conns})) conns.push_back(c);
    end
    foreach (conns[k]) create(conns[k]);
  endtask

  task automatic wait_ignored();
    longint limit;
    limit = cycle + 50000;
    while (ignored_seen != ignored_expected && cycle < limit) @(posedge clk);
    if (ignored_seen != ignored_expected) begin
      fail($sformatf("ignored doorbells %0d, expected %0d", ignored_seen, ignored_expected));
      ignored_seen = ignored_expected;
    end
  endtask

  // Post random batches to random connections while traffic runs.
  task automatic run_traffic(input int cycles);
    longint stop;
    stop = cycle + cycles;
    traffic_on = 1'b1;
    while (cycle < stop) begin
      int conn;
      repeat (urand(2, 30)) @(posedge clk);
      conn = pick_conn(1'b1);
      if (conn >= 0 && posting_on) begin
        post(conn, 1'($urandom % 2), urand(1, 6));
        if (($urandom % 10) == 0) post(conn, 1'b0, urand(1, 3));
      end
      // A doorbell that moves the producer back is ignored. A later doorbell
      // replaces one not yet acted on, so it is rung only once the last one
      // was acted on (the ring was read up to it), and the next waits until
      // it has been counted.
      if (($urandom % 40) == 0 && conn >= 0 && !busy_conn[conn] && !cqe_stall) begin
        if (dist16(sq_prod[conn], sq_seen[conn]) != 0 && sq_fetched[conn] == sq_prod[conn]) begin
          ignored_expected++;
          ring(conn, 1'b0, (sq_prod[conn] - 1) & 16'hFFFF);
          wait_ignored();
        end
      end
      if (($urandom % 60) == 0 && !cqe_stall) begin
        int c;
        c = $urandom % CONN_COUNT;
        if (!created[c] && !busy_conn[c]) begin
          ignored_expected++;
          ring(c, 1'($urandom % 2), 1);
          wait_ignored();
        end
      end
    end
  endtask

  // Stop posting, let every posted descriptor be taken, retired or consumed.
  task automatic drain(input int cycles);
    posting_on = 1'b0;
    traffic_on = 1'b1;
    repeat (cycles) @(posedge clk);
    traffic_on = 1'b0;
    repeat (300) @(posedge clk);
  endtask

  task automatic final_checks();
    for (int c = 0; c < CONN_COUNT; c++) begin
      if (!created[c]) continue;
      if (read_wakes_seen[c] > read_wakes_expected[c]) begin
        fail($sformatf(
             "conn %0d READ_REQ wake-ups %0d, more than its %0d activations",
             c,
             read_wakes_seen[c],
             read_wakes_expected[c]
             ));
      end
      if (read_wake_owed[c]) begin
        fail($sformatf("conn %0d got no wake-up after its last activation", c));
      end
      if (doorbell_wake_owed[c] && !in_error[c] && sq_take[c] != sq_prod[c]) begin
        fail($sformatf(
             "conn %0d got no DOORBELL wake-up after its last doorbell (take %0d, posted %0d)",
             c,
             sq_take[c],
             sq_prod[c]
             ));
      end
      if (errors_seen[c] != errors_expected[c]) begin
        fail($sformatf(
             "conn %0d errors reported %0d, expected %0d", c, errors_seen[c], errors_expected[c]));
      end
      // Every descriptor with a known outcome has its completion.
      for (
          int i = sq_cqe_next[c];
          dist16(i, sq_cqe_next[c]) < dist16(sq_fixed[c], sq_cqe_next[c]);
          i++
      ) begin
        longint s;
        s = skey(c, i);
        if (stat_sq_status[s] != `VTR_ST_SUCCESS || sdesc_copy[s][8+`VTR_SDESC_FLAG_SIGNALED]) begin
          fail($sformatf("conn %0d send index %0d never completed", c, i));
          break;
        end
      end
      if (rq_cqe_next[c] != rq_next[c]) begin
        fail($sformatf(
             "conn %0d receive completions stop at %0d, expected %0d", c, rq_cqe_next[c], rq_next[c]
             ));
      end
      if (in_error[c] && (sq_fixed[c] != sq_prod[c])) begin
        fail($sformatf("conn %0d in error with send descriptors not flushed", c));
      end
    end
    if (ignored_seen != ignored_expected) begin
      fail($sformatf("ignored doorbells %0d, expected %0d", ignored_seen, ignored_expected));
    end
    // At rest every decided descriptor is complete, unsignaled ones too.
    for (int c = 0; c < CONN_COUNT; c++) begin
      if (created[c] && !busy_conn[c]) query_exact(c, sq_fixed[c], rq_next[c]);
    end
  endtask

  // Fill the responder slots down to the reserved one and check both grants.
  task automatic slot_request(input int conn, input bit exp);
    wait (rs_state == 0);
    @(posedge clk);
    rs_work.conn = conn;
    rs_work.msg_id = $urandom;
    rs_work.key = $urandom;
    rs_work.vaddr = $urandom;
    rs_work.len = $urandom;
    rs_work.sink_key = $urandom;
    rs_work.sink_vaddr = $urandom;
    rs_expected = exp;
    rslot_valid      <= 1'b1;
    rslot_conn       <= CONN_W'(conn);
    rslot_gen        <= gen_of[conn];
    rslot_expected   <= exp;
    rslot_msg_id     <= 32'(rs_work.msg_id);
    rslot_key        <= 32'(rs_work.key);
    rslot_vaddr      <= 64'(rs_work.vaddr);
    rslot_len        <= 32'(rs_work.len);
    rslot_sink_key   <= 32'(rs_work.sink_key);
    rslot_sink_vaddr <= 64'(rs_work.sink_vaddr);
    rs_state = 1;
    wait (rs_state == 0);
  endtask

  task automatic reserved_slot_check(input int conn);
    int refused;
    traffic_on = 1'b0;
    repeat (100) @(posedge clk);
    slots_free = slots_free + slots_freeing;
    slots_freeing = 0;
    refused = rslot_refusals;
    while (rslot_refusals == refused) slot_request(conn, 1'b0);
    checks++;
    if (slots_free != 1) fail($sformatf("first refusal with %0d slots free", slots_free));
    slot_request(conn, 1'b1);
    slot_request(conn, 1'b1);
    if (slots_free != 0) fail($sformatf("%0d responder slots left after filling", slots_free));
    $display("reserved slot: held back until a request at the expected PSN");
  endtask

  // Destroy one connection with descriptor reads outstanding, then create it
  // again; the old reads must not reach the new incarnation.
  task automatic destroy_check(input int conn);
    longint issued;
    int outstanding;
    busy_conn[conn] = 1'b1;
    repeat (60) @(posedge clk);
    if (read_held_at[conn] >= 0) held_at_destroy++;
    if (read_credit[conn] != 0) credit_at_destroy++;
    if (!in_error[conn]) begin
      post(conn, 1'b0, 3);
      post(conn, 1'b1, 3);
    end
    repeat (8) @(posedge clk);
    outstanding = 0;
    foreach (reads[k]) if (reads[k].conn == conn) outstanding++;
    @(posedge clk);
    cmd_valid <= 1'b1;
    cmd_op    <= 2'd1;
    cmd_conn  <= CONN_W'(conn);
    do @(posedge clk); while (!(cmd_valid && cmd_ready));
    cmd_valid <= 1'b0;
    issued = cycle;
    // The walk frees the activated and bound read work at once. Granted
    // slots not yet activated stay taken until their activation arrives
    // with the old generation.
    for (int k = 0; k < act_queue[conn].size(); k++) free_slot(act_queue[conn][k]);
    act_queue[conn].delete();
    for (
        int s = retire_next[conn];
        dist16(s, retire_next[conn]) < dist16(tx_seq[conn], retire_next[conn]);
        s++
    ) begin
      if (bound.exists(bkey(conn, s))) begin
        if (bound[bkey(conn, s)].read) free_slot(bound[bkey(conn, s)].slot);
        bound.delete(bkey(conn, s));
      end
    end
    while (!cmd_done_valid) @(posedge clk);
    checks++;
    foreach (reads[k]) begin
      if (reads[k].conn == conn && reads[k].gen == gen_of[conn]) begin
        fail($sformatf("destroy of conn %0d completed with a read outstanding", conn));
      end
    end
    $display("destroy conn %0d: %0d reads outstanding, done after %0d cycles", conn, outstanding,
             cycle - issued);
    flush_deferred(conn);
    created[conn] = 1'b0;
    // Doorbells for the free connection just before its create are ignored,
    // whether the engine meets them before the create or the create drops
    // them.
    if (($urandom % 2) == 0) begin
      ignored_expected += 2;
      ring(conn, 1'b0, 1);
      ring(conn, 1'b1, 1);
    end
    read_wakes_expected[conn] = 0;
    read_wakes_seen[conn] = 0;
    errors_expected[conn] = 0;
    errors_seen[conn] = 0;
    create(conn);
    busy_conn[conn] = 1'b0;
  endtask

  // One connection posts 1 to 4 send descriptors behind one doorbell, and
  // the host fails reads of some of them: every beat of those descriptors
  // (mode 1), only the first read that covers each (mode 2), or every beat
  // of every read that covers one of them (mode 3). Each descriptor must
  // complete once, and then the ring must go quiet.
  bit cmd_busy = 1'b0;
  int read_error_reads = 0;
  int read_error_posted = 0;

  task automatic read_error_round(input int conn);
    int count;
    int mode;
    int first;
    int size;
    int reads_before;
    longint limit;
    size = 1 << sq_log[conn];
    if (($urandom % 2) == 0) begin
      post(conn, 1'b0, urand(1, 3));
      repeat (urand(0, 200)) @(posedge clk);
    end
    count = urand(1, 4);
    if (count > size - dist16(sq_prod[conn], sq_seen[conn])) begin
      count = size - dist16(sq_prod[conn], sq_seen[conn]);
    end
    if (count == 0) return;
    mode  = urand(1, 3);
    first = sq_prod[conn];
    if (mode == 3) begin
      sq_bad[skey(conn, first + urand(0, count - 1))] = 3;
    end else begin
      bit all;
      all = ($urandom % 2) == 0;
      for (int j = 0; j < count; j++) begin
        if (all || ($urandom % 2) == 0 || j == count - 1) sq_bad[skey(conn, first + j)] = mode;
      end
    end
    reads_before = conn_reads[conn];
    post(conn, 1'b0, count);
    read_error_posted += count;

    limit = cycle + 20000;
    while (sq_cqe_next[conn] != sq_prod[conn] && cycle < limit) @(posedge clk);
    checks++;
    if (sq_cqe_next[conn] != sq_prod[conn]) begin
      fail($sformatf("conn %0d mode %0d: send completions stop at %0d of %0d after %0d reads",
                     conn, mode, sq_cqe_next[conn], sq_prod[conn],
                     conn_reads[conn] - reads_before));
    end
    if (!in_error[conn]) fail($sformatf("conn %0d mode %0d never entered error", conn, mode));

    // Nothing is left to read, so the ring must stay quiet.
    begin
      int reads_done;
      reads_done = conn_reads[conn];
      repeat (2000) @(posedge clk);
      checks++;
      if (conn_reads[conn] != reads_done) begin
        fail($sformatf("conn %0d mode %0d: %0d more send reads in the next 2,000 cycles",
                       conn, mode, conn_reads[conn] - reads_done));
      end
      read_error_reads += conn_reads[conn] - reads_before;
    end
    if (errors_seen[conn] != errors_expected[conn]) begin
      fail($sformatf("conn %0d errors reported %0d, expected %0d", conn, errors_seen[conn],
                     errors_expected[conn]));
    end

    while (cmd_busy) @(posedge clk);
    cmd_busy = 1'b1;
    destroy_check(conn);
    cmd_busy = 1'b0;
  endtask

  // The same for a receive ring: the host fails every read that covers the
  // new descriptors (mode 1) or only the first (mode 2).
  int recv_error_rounds[3];

  task automatic recv_read_error_round(input int conn);
    int count;
    int mode;
    int size;
    int reads_before;
    longint limit;
    size  = 1 << rq_log[conn];
    count = urand(1, 4);
    if (count > size - dist16(rq_prod[conn], rq_seen[conn])) begin
      count = size - dist16(rq_prod[conn], rq_seen[conn]);
    end
    if (count == 0) return;
    mode = urand(1, 2);
    for (int j = 0; j < count; j++) rq_bad[skey(conn, rq_prod[conn] + j)] = mode;
    reads_before = recv_reads[conn];
    post(conn, 1'b1, count);
    recv_error_rounds[mode]++;

    limit = cycle + 20000;
    while (rq_cqe_next[conn] != rq_prod[conn] && cycle < limit) @(posedge clk);
    checks++;
    if (rq_cqe_next[conn] != rq_prod[conn]) begin
      fail($sformatf("conn %0d mode %0d: receive completions stop at %0d of %0d after %0d reads",
                     conn, mode, rq_cqe_next[conn], rq_prod[conn],
                     recv_reads[conn] - reads_before));
    end
    if (!in_error[conn]) fail($sformatf("conn %0d mode %0d never entered error", conn, mode));

    begin
      int reads_done;
      reads_done = recv_reads[conn];
      repeat (2000) @(posedge clk);
      checks++;
      if (recv_reads[conn] != reads_done) begin
        fail($sformatf("conn %0d mode %0d: %0d more receive reads in the next 2,000 cycles",
                       conn, mode, recv_reads[conn] - reads_done));
      end
    end
    if (errors_seen[conn] != errors_expected[conn]) begin
      fail($sformatf("conn %0d errors reported %0d, expected %0d", conn, errors_seen[conn],
                     errors_expected[conn]));
    end

    while (cmd_busy) @(posedge clk);
    cmd_busy = 1'b1;
    destroy_check(conn);
    cmd_busy = 1'b0;
  endtask

  // Destroy one connection while its traffic is quiet.
  task automatic quiet_destroy(input int conn);
    busy_conn[conn] = 1'b1;
    repeat (400) @(posedge clk);
    destroy_check(conn);
  endtask

  // ==========================================================================
  // MAIN
  // ==========================================================================

  longint unsigned watchdog_limit = 400000;
  initial begin
    wait (cycle >= watchdog_limit);
    $display("FAIL watchdog expired at cycle %0d", cycle);
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int c = 0; c < CONN_COUNT; c++) gen_of[c] = 8'($urandom);
    cfg_send_credit = 7'(urand(1, 8));
    cfg_recv_credit = 7'(urand(1, 4));
    $display("test %s seed %0d send credit %0d receive credit %0d", test_name, seed,
             cfg_send_credit, cfg_recv_credit);

    // A command offered in the first cycle after reset waits for the sweep.
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    start_connections(active_count);

    case (test_name)
      "basic": begin
        reserved_slot_check(conns[0]);
        posting_on = 1'b1;
        run_traffic(30000);
        drain(4000);
      end
      "errors": begin
        malformed_pct = 3;
        error_beat_pct = 4;
        fault_rate = 2;
        posting_on = 1'b1;
        // Connections in error are destroyed and created again, so traffic
        // goes on.
        for (int round = 0; round < 6; round++) begin
          run_traffic(4000);
          for (int k = 0; k < conns.size(); k++) begin
            if (in_error[conns[k]] && !busy_conn[conns[k]]) destroy_check(conns[k]);
          end
          if (round == 2) begin
            int c;
            c = pick_conn(1'b0);
            if (c >= 0) begin
              busy_conn[c] = 1'b1;
              repeat (100) @(posedge clk);
              command(2, c);
              flush_deferred(c);
              busy_conn[c] = 1'b0;
            end
          end
        end
        fault_rate = 0;
        error_beat_pct = 0;
        drain(4000);
        // Commands on a free index fail, and moving a connection in error
        // to error again changes nothing.
        begin
          int free_conn;
          free_conn = 0;
          while (created[free_conn]) free_conn++;
          cmd_expect = 1;
          command(1, free_conn);
          command(2, free_conn);
          command(3, free_conn);
          cmd_expect = 0;
          command(2, conns[0]);
          command(2, conns[0]);
          // The rest of the ring is read and flushed after the command.
          repeat (2000) @(posedge clk);
        end
      end
      "read_errors": begin
        // Error beats land often and in mid-read, so the clean beats that
        // follow one in the same read must be dropped.
        error_beat_pct = 150;
        posting_on = 1'b1;
        for (int round = 0; round < 8; round++) begin
          run_traffic(2500);
          for (int k = 0; k < conns.size(); k++) begin
            if (in_error[conns[k]] && !busy_conn[conns[k]]) destroy_check(conns[k]);
          end
        end
        error_beat_pct = 0;
        drain(4000);
      end
      "desc_read_error": begin
        directed_errors = 1'b1;
        traffic_on = 1'b1;
        for (int round = 0; round < 8; round++) begin
          fork
            read_error_round(conns[0]);
            read_error_round(conns[1]);
            read_error_round(conns[2]);
            read_error_round(conns[3]);
          join
        end
        directed_errors = 1'b0;
        drain(2000);
        $display("read error rounds: %0d descriptors posted, %0d send reads", read_error_posted,
                 read_error_reads);
        $display("HOST_ERROR with the fields read again %0d, with the ring index alone %0d",
                 reread_host_cqes, unread_host_cqes);
        $display("completions of descriptors never read %0d", unread_cqes);
        if (reread_host_cqes == 0 || unread_host_cqes == 0 || unread_cqes == unread_host_cqes)
          fail("the read error cases were not all reached");
      end
      "recv_read_error": begin
        directed_errors = 1'b1;
        traffic_on = 1'b1;
        for (int round = 0; round < 6; round++) begin
          fork
            recv_read_error_round(conns[0]);
            recv_read_error_round(conns[1]);
            recv_read_error_round(conns[2]);
            recv_read_error_round(conns[3]);
          join
        end
        directed_errors = 1'b0;
        drain(2000);
        $display("receive read error rounds: %0d with every read failing, %0d with the first",
                 recv_error_rounds[1], recv_error_rounds[2]);
        $display("receive completions after a failed last read %0d", recv_unread_cqes);
        if (recv_error_rounds[1] == 0 || recv_error_rounds[2] == 0)
          fail("the receive read error cases were not all reached");
      end
      "retire_reads": begin
        // READ credit comes rarely, so READs are held with later messages
        // acknowledged, and connections are destroyed with credit or a
        // held READ and created again.
        read_credit_gap = 6;
        posting_on = 1'b1;
        for (int round = 0; round < 12; round++) begin
          int victim;
          bit with_credit;
          run_traffic(2500);
          with_credit = round % 2 == 0;
          victim = -1;
          // Traffic goes on in short steps until some connection is in the
          // state the round needs, so the case does not hang on timing.
          for (int step = 0; step < 8 && victim < 0; step++) begin
            if (step > 0) run_traffic(500);
            foreach (conns[k]) begin
              if (!busy_conn[conns[k]] && !in_error[conns[k]] &&
                  (with_credit ? read_past_limit(conns[k]) : read_held_at[conns[k]] >= 0))
                victim = conns[k];
            end
          end
          if (victim < 0) victim = conns[urand(0, conns.size() - 1)];
          // In every other round the victim gets credit for every READ it
          // holds, so it is destroyed with credit left. In the others it
          // is destroyed with a READ held and the limit past it. Its next
          // incarnation must use neither.
          busy_conn[victim] = 1'b1;
          while (offered(victim) || held(victim)) @(posedge clk);
          if (with_credit && !in_error[victim] && reads_uncredited(victim) > 0) begin
            credit_conn = victim;
            while (credit_conn >= 0 || retire_valid) @(posedge clk);
          end
          destroy_check(victim);
        end
        read_credit_gap = 1;
        drain(5000);
        $display("READs held %0d, released by later credit %0d, retired beside a held READ %0d",
                 reads_held, reads_released, retired_beside_held);
        $display("read work freed behind a held READ %0d", reads_swept);
        $display("destroys with a held READ %0d, with credit left %0d", held_at_destroy,
                 credit_at_destroy);
        if (reads_held == 0 || reads_released == 0 || retired_beside_held == 0 ||
            held_at_destroy == 0 || credit_at_destroy == 0)
          fail("the READ retirement cases were not all reached");
      end
      "read_hold": begin
        // No READ credit comes at first, so READs stay held while the read
        // work bound behind them is acknowledged. Filling the slots then
        // shows that every such slot came free. Slot requests stop for the
        // last 3,000 cycles, because the check needs slots free when it
        // starts and can prove nothing when traffic has taken them all.
        read_credit_gap = 1 << 30;
        slot_gap = 40;
        posting_on = 1'b1;
        run_traffic(12000);
        posting_on = 1'b0;
        slot_gap = 1 << 30;
        run_traffic(3000);
        $display("READs held %0d, read work freed behind a held READ %0d", reads_held,
                 reads_swept);
        if (reads_held == 0 || reads_swept == 0)
          fail("no read work was acknowledged behind a held READ");
        reserved_slot_check(conns[0]);
        read_credit_gap = 1;
        slot_gap = 6;
        drain(8000);
      end
      "crowd": begin
        // Every connection at once with the largest credits overfills the
        // send store and the map sets, so descriptors are wound back and
        // read again.
        reset_dut(3);
        cfg_send_credit = 7'd16;
        cfg_recv_credit = 7'd8;
        active_count = CONN_COUNT;
        start_connections(active_count);
        lookup_gap   = 1;
        map_may_fill = 1'b1;
        posting_on   = 1'b1;
        run_traffic(30000);
        drain(60000);
      end
      "crowd_errors": begin
        // As crowd, with error beats, so an error beat often follows a
        // descriptor of the same read that found no place. It must still
        // move the connection to error. Takes come slower than in crowd, so
        // fetched descriptors fill the send store.
        reset_dut(3);
        cfg_send_credit = 7'd16;
        cfg_recv_credit = 7'd8;
        active_count = CONN_COUNT;
        start_connections(active_count);
        lookup_gap     = 16;
        map_may_fill   = 1'b1;
        error_beat_pct  = 30;
        error_late_only = 1'b1;
        posting_on      = 1'b1;
        for (int round = 0; round < 6; round++) begin
          run_traffic(5000);
          for (int k = 0; k < conns.size(); k++) begin
            if (in_error[conns[k]] && !busy_conn[conns[k]]) destroy_check(conns[k]);
          end
        end
        error_beat_pct  = 0;
        error_late_only = 1'b0;
        drain(60000);
        $display("error beats after a dropped descriptor %0d", errors_after_drop);
        if (errors_after_drop == 0) fail("no error beat followed a dropped descriptor");
      end
      "hang": begin
        // The pacer and then the completion unit stop taking anything.
        // Doorbells must still be taken at once, so the register port
        // never waits for them.
        posting_on = 1'b1;
        wake_stall = 1'b1;
        run_traffic(8000);
        cqe_stall = 1'b1;
        run_traffic(8000);
        wake_stall = 1'b0;
        cqe_stall = 1'b0;
        run_traffic(4000);
        drain(8000);
      end
      "destroy": begin
        read_latency_min = 150;
        read_latency_max = 400;
        posting_on = 1'b1;
        fork
          run_traffic(10000);
          begin
            repeat (1500) @(posedge clk);
            destroy_check(conns[1]);
            repeat (1500) @(posedge clk);
            destroy_check(conns[2]);
            repeat (800) @(posedge clk);
            quiet_destroy(conns[3]);
          end
        join
        drain(5000);
      end
      "reset": begin
        posting_on = 1'b1;
        run_traffic(3000);
        reset_dut(urand(1, 4));
        // A query offered in the first cycle after reset waits for the sweep,
        // which clears every done index.
        query_exact(conns[0], 0, 0);
        // Traffic restarts at once, and the first command waits for the sweep.
        start_connections(active_count);
        posting_on = 1'b1;
        run_traffic(5000);
        drain(4000);
      end
      default: begin
        fail($sformatf("unknown test %s", test_name));
      end
    endcase

    final_checks();
    $display("full-set misses %0d, ignored doorbells %0d, send reads again %0d of %0d reads",
             full_set_misses, ignored_seen, send_rereads, reads_issued);
    $display("checks %0d, completions %0d, takes %0d, lookups %0d, reads %0d, receive hits %0d",
             checks, cqe_count, take_hits, lookups_done, reads_issued, rdesc_hits);
    $display("queries %0d checked in traffic, %0d skipped, %0d at rest, at most %0d cycles",
             queries_checked, queries_skipped, queries_exact, query_latency_max);
    if (errors == 0 && checks > 0 && take_hits > 0 && cqe_count > 0 && queries_checked > 0 &&
        queries_exact > 0)
      $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
