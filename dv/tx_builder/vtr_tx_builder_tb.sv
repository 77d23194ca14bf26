// Unit bench for the packet builder, with models of its neighbours.
`timescale 1ns / 1ps
`include "vtr_defs.vh"

module vtr_tx_builder_tb;

  localparam CONN_COUNT = 64;
  localparam CONN_W = $clog2(CONN_COUNT);
  localparam CLIENTS = 4;
  localparam TB_CLIENT = 2;
  localparam PAYLOAD_TAGS = 124;
  localparam [47:0] LOCAL_MAC = 48'h02_11_22_33_44_55;
  localparam [31:0] LOCAL_IP4 = 32'hC0A8_0A01;
  localparam [127:0] LOCAL_IP6 = 128'hFD00_0000_0000_0001_0000_0000_0000_0A01;
  localparam [15:0] UDP_PORT = 16'h12B8;
  localparam [31:0] FAULT_KEY = 32'h0BAD_0000;
  localparam [31:0] WALK_ERROR_KEY = 32'h0BAD_1000;  // its page walk fails on the host
  localparam [63:0] ERROR_BASE = 64'h0000_7E00_0000_0000;

  import "DPI-C" function int unsigned vtr_crc32_update(
    input int unsigned  crc,
    input byte unsigned data
  );

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1.5 clk = ~clk;

  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // SCENARIO
  string test_name;
  bit trace;
  int unsigned seed;
  int errors = 0;
  int checks = 0;

  function automatic void fail(input string text);
    errors++;
    $display("FAIL %0t %s", $time, text);
  endfunction

  // DUT PORTS
  logic init_done;
  logic release_valid = 1'b0;
  logic release_ready;
  logic [CONN_W-1:0] release_conn = '0;
  logic report_valid;
  logic report_ready = 1'b0;
  logic [CONN_W-1:0] report_conn;
  logic [15:0] report_bytes;
  logic report_more;
  logic [15:0] report_late;

  logic [CLIENTS-1:0] ctx_req_valid;
  logic [CLIENTS-1:0] ctx_req_ready;
  logic [CLIENTS*`VTR_CTX_OP_W-1:0] ctx_req_op;
  logic [CLIENTS*`VTR_CTX_REC_W-1:0] ctx_req_rec;
  logic [CLIENTS*CONN_W-1:0] ctx_req_conn;
  logic [CLIENTS*`VTR_GEN_W-1:0] ctx_req_gen;
  logic [CLIENTS*512-1:0] ctx_req_data;
  logic [CLIENTS-1:0] ctx_rsp_valid;
  logic [CLIENTS-1:0] ctx_rsp_ready;
  logic [CLIENTS*512-1:0] ctx_rsp_data;
  logic [CLIENTS-1:0] ctx_rsp_mismatch;
  logic [CLIENTS-1:0] ctx_write_valid;
  logic [CLIENTS-1:0] ctx_write_ready;
  logic [CLIENTS*`VTR_CTX_OP_W-1:0] ctx_write_op;
  logic [CLIENTS*`VTR_CTX_REC_W-1:0] ctx_write_rec;
  logic [CLIENTS*CONN_W-1:0] ctx_write_conn;
  logic [CLIENTS*512-1:0] ctx_write_data;
  logic ctx_init_done;

  logic tb_req_valid = 1'b0;
  logic [1:0] tb_req_op = '0;
  logic [1:0] tb_req_rec = '0;
  logic [CONN_W-1:0] tb_req_conn = '0;
  logic [7:0] tb_req_gen = '0;
  logic [511:0] tb_req_data = '0;

  logic sdesc_valid;
  logic sdesc_ready = 1'b0;
  logic [CONN_W-1:0] sdesc_conn;
  logic [7:0] sdesc_gen;
  logic [15:0] sdesc_seq;
  logic sdesc_take;
  logic [23:0] sdesc_first_psn;
  logic [15:0] sdesc_send_seq;
  logic [15:0] sdesc_read_seq;
  logic sdesc_rsp_valid = 1'b0;
  logic sdesc_rsp_ready;
  logic sdesc_hit = 1'b0;
  logic sdesc_read_response = 1'b0;
  logic [7:0] sdesc_opcode = '0;
  logic [31:0] sdesc_length = '0;
  logic [63:0] sdesc_laddr = '0;
  logic [31:0] sdesc_lkey = '0;
  logic [63:0] sdesc_raddr = '0;
  logic [31:0] sdesc_rkey = '0;
  logic [15:0] sdesc_msg_id = '0;
  logic [23:0] sdesc_rsp_first_psn = '0;

  logic txck_valid;
  logic txck_ready = 1'b0;
  logic [CONN_W-1:0] txck_conn;
  logic [7:0] txck_gen;
  logic [31:0] txck_key;
  logic [63:0] txck_vaddr;
  logic [12:0] txck_len;
  logic txck_remote;
  logic txck_rsp_valid = 1'b0;
  logic txck_rsp_ready;
  logic txck_ok = 1'b0;
  logic txck_error = 1'b0;
  logic [63:0] txck_paddr = '0;
  logic [63:0] txck_paddr_next = '0;
  logic [1:0] txck_page = '0;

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

  logic arm_valid;
  logic arm_ready = 1'b0;
  logic [CONN_W-1:0] arm_conn;

  logic fault_valid;
  logic fault_ready = 1'b0;
  logic [CONN_W-1:0] fault_conn;
  logic [7:0] fault_gen;
  logic [15:0] fault_seq;
  logic [7:0] fault_status;

  logic stop_valid = 1'b0;
  logic stop_ready;
  logic [CONN_W-1:0] stop_conn = '0;
  logic [7:0] stop_gen = '0;
  logic ackreq_valid = 1'b0;
  logic ackreq_ready;
  logic [CONN_W-1:0] ackreq_conn = '0;
  logic [7:0] ackreq_gen = '0;
  logic [7:0] ackreq_syndrome = '0;
  logic [23:0] ackreq_nak_psn = '0;

  logic ideal_valid = 1'b0;
  logic [39:0] ideal_cycle = '0;
  logic [15:0] ideal_late = '0;
  logic stat_port_valid;
  logic [31:0] stat_port_late;
  logic stat_retransmit;
  logic stat_ack;

  logic tx_tvalid;
  logic tx_tready = 1'b0;
  logic [511:0] tx_tdata;
  logic [63:0] tx_tkeep;
  logic tx_tlast;

  // DESIGN UNDER TEST
  vtr_tx_builder #(
      .CONN_COUNT(CONN_COUNT)
  ) dut (
      .clk                  (clk),
      .rst                  (rst),
      .init_done            (init_done),
      .cfg_local_mac        (LOCAL_MAC),
      .cfg_local_ip4        (LOCAL_IP4),
      .cfg_local_ip6        (LOCAL_IP6),
      .cfg_udp_port         (UDP_PORT),
      .s_release_valid      (release_valid),
      .s_release_ready      (release_ready),
      .s_release_conn       (release_conn),
      .s_ideal_valid        (ideal_valid),
      .s_ideal_cycle        (ideal_cycle),
      .s_ideal_late         (ideal_late),
      .time_now             (cycle[39:0]),
      .m_report_valid       (report_valid),
      .m_report_ready       (report_ready),
      .m_report_conn        (report_conn),
      .m_report_bytes       (report_bytes),
      .m_report_more        (report_more),
      .m_report_late        (report_late),
      .m_ctx_req_valid      (ctx_req_valid[0]),
      .m_ctx_req_ready      (ctx_req_ready[0]),
      .m_ctx_req_op         (ctx_req_op[0+:2]),
      .m_ctx_req_rec        (ctx_req_rec[0+:2]),
      .m_ctx_req_conn       (ctx_req_conn[0+:CONN_W]),
      .m_ctx_req_gen        (ctx_req_gen[0+:8]),
      .m_ctx_req_data       (ctx_req_data[0+:512]),
      .m_ctx_write_valid    (ctx_write_valid[0]),
      .m_ctx_write_ready    (ctx_write_ready[0]),
      .m_ctx_write_op       (ctx_write_op[0+:2]),
      .m_ctx_write_rec      (ctx_write_rec[0+:2]),
      .m_ctx_write_conn     (ctx_write_conn[0+:CONN_W]),
      .m_ctx_write_data     (ctx_write_data[0+:512]),
      .s_ctx_rsp_valid      (ctx_rsp_valid[0]),
      .s_ctx_rsp_ready      (ctx_rsp_ready[0]),
      .s_ctx_rsp_data       (ctx_rsp_data[0+:512]),
      .s_ctx_rsp_mismatch   (ctx_rsp_mismatch[0]),
      .m_actx_req_valid     (ctx_req_valid[1]),
      .m_actx_req_ready     (ctx_req_ready[1]),
      .m_actx_req_op        (ctx_req_op[2+:2]),
      .m_actx_req_rec       (ctx_req_rec[2+:2]),
      .m_actx_req_conn      (ctx_req_conn[CONN_W+:CONN_W]),
      .m_actx_req_gen       (ctx_req_gen[8+:8]),
      .m_actx_req_data      (ctx_req_data[512+:512]),
      .s_actx_rsp_valid     (ctx_rsp_valid[1]),
      .s_actx_rsp_ready     (ctx_rsp_ready[1]),
      .s_actx_rsp_data      (ctx_rsp_data[512+:512]),
      .s_actx_rsp_mismatch  (ctx_rsp_mismatch[1]),
      .m_sctx_req_valid     (ctx_req_valid[3]),
      .m_sctx_req_ready     (ctx_req_ready[3]),
      .m_sctx_req_rec       (ctx_req_rec[6+:2]),
      .m_sctx_req_conn      (ctx_req_conn[3*CONN_W+:CONN_W]),
      .s_sctx_rsp_valid     (ctx_rsp_valid[3]),
      .s_sctx_rsp_ready     (ctx_rsp_ready[3]),
      .s_sctx_rsp_data      (ctx_rsp_data[3*512+:512]),
      .m_sdesc_valid        (sdesc_valid),
      .m_sdesc_ready        (sdesc_ready),
      .m_sdesc_conn         (sdesc_conn),
      .m_sdesc_gen          (sdesc_gen),
      .m_sdesc_seq          (sdesc_seq),
      .m_sdesc_take         (sdesc_take),
      .m_sdesc_first_psn    (sdesc_first_psn),
      .m_sdesc_send_seq     (sdesc_send_seq),
      .m_sdesc_read_seq     (sdesc_read_seq),
      .s_sdesc_valid        (sdesc_rsp_valid),
      .s_sdesc_ready        (sdesc_rsp_ready),
      .s_sdesc_hit          (sdesc_hit),
      .s_sdesc_read_response(sdesc_read_response),
      .s_sdesc_opcode       (sdesc_opcode),
      .s_sdesc_length       (sdesc_length),
      .s_sdesc_laddr        (sdesc_laddr),
      .s_sdesc_lkey         (sdesc_lkey),
      .s_sdesc_raddr        (sdesc_raddr),
      .s_sdesc_rkey         (sdesc_rkey),
      .s_sdesc_msg_id       (sdesc_msg_id),
      .s_sdesc_first_psn    (sdesc_rsp_first_psn),
      .m_txck_valid         (txck_valid),
      .m_txck_ready         (txck_ready),
      .m_txck_conn          (txck_conn),
      .m_txck_gen           (txck_gen),
      .m_txck_key           (txck_key),
      .m_txck_vaddr         (txck_vaddr),
      .m_txck_len           (txck_len),
      .m_txck_remote        (txck_remote),
      .s_txck_valid         (txck_rsp_valid),
      .s_txck_ready         (txck_rsp_ready),
      .s_txck_ok            (txck_ok),
      .s_txck_error         (txck_error),
      .s_txck_paddr         (txck_paddr),
      .s_txck_paddr_next    (txck_paddr_next),
      .s_txck_page          (txck_page),
      .m_pay_ar_valid       (ar_valid),
      .m_pay_ar_ready       (ar_ready),
      .m_pay_ar_addr        (ar_addr),
      .m_pay_ar_bytes       (ar_bytes),
      .m_pay_ar_cookie      (ar_cookie),
      .s_pay_r_valid        (r_valid),
      .s_pay_r_ready        (r_ready),
      .s_pay_r_cookie       (r_cookie),
      .s_pay_r_data         (r_data),
      .s_pay_r_last         (r_last),
      .s_pay_r_error        (r_error),
      .m_arm_valid          (arm_valid),
      .m_arm_ready          (arm_ready),
      .m_arm_conn           (arm_conn),
      .m_fault_valid        (fault_valid),
      .m_fault_ready        (fault_ready),
      .m_fault_conn         (fault_conn),
      .m_fault_gen          (fault_gen),
      .m_fault_seq          (fault_seq),
      .m_fault_status       (fault_status),
      .s_stop_valid         (stop_valid),
      .s_stop_ready         (stop_ready),
      .s_stop_conn          (stop_conn),
      .s_stop_gen           (stop_gen),
      .s_rxstop_valid       (1'b0),
      .s_rxstop_ready       (),
      .s_rxstop_conn        ('0),
      .s_rxstop_gen         ('0),
      .state_stop           (1'b0),
      .state_stop_conn      ('0),
      .state_stop_gen       ('0),
      .s_ackreq_valid       (ackreq_valid),
      .s_ackreq_ready       (ackreq_ready),
      .s_ackreq_conn        (ackreq_conn),
      .s_ackreq_gen         (ackreq_gen),
      .s_ackreq_syndrome    (ackreq_syndrome),
      .s_ackreq_nak_psn     (ackreq_nak_psn),
      .m_axis_tx_tvalid     (tx_tvalid),
      .m_axis_tx_tready     (tx_tready),
      .m_axis_tx_tdata      (tx_tdata),
      .m_axis_tx_tkeep      (tx_tkeep),
      .m_axis_tx_tlast      (tx_tlast),
      .stat_port_valid      (stat_port_valid),
      .stat_port_late       (stat_port_late),
      .stat_retransmit      (stat_retransmit),
      .stat_ack             (stat_ack)
  );

  // CONTEXT STORE
  assign ctx_req_valid[TB_CLIENT] = tb_req_valid;
  assign ctx_req_op[TB_CLIENT*2+:2] = tb_req_op;
  assign ctx_req_rec[TB_CLIENT*2+:2] = tb_req_rec;
  assign ctx_req_conn[TB_CLIENT*CONN_W+:CONN_W] = tb_req_conn;
  assign ctx_req_gen[TB_CLIENT*8+:8] = tb_req_gen;
  assign ctx_req_data[TB_CLIENT*512+:512] = tb_req_data;
  assign ctx_rsp_ready[TB_CLIENT] = 1'b1;
  assign ctx_req_op[6+:2] = `VTR_CTX_OP_SNAPSHOT;
  assign ctx_req_gen[24+:8] = '0;
  assign ctx_req_data[3*512+:512] = '0;

  // Only the builder's data client has a writeback port.
  assign ctx_write_valid[CLIENTS-1:1] = '0;
  assign ctx_write_op[CLIENTS*2-1:2] = {(CLIENTS - 1) {`VTR_CTX_OP_WRITEBACK}};
  assign ctx_write_rec[CLIENTS*2-1:2] = {(CLIENTS - 1) {`VTR_CTX_REC_REQ}};
  assign ctx_write_conn[CLIENTS*CONN_W-1:CONN_W] = '0;
  assign ctx_write_data[CLIENTS*512-1:512] = '0;

  vtr_ctx_store #(
      .CONN_COUNT  (CONN_COUNT),
      .CLIENT_COUNT(CLIENTS),
      .LINE_COUNT  (16)
  ) u_ctx (
      .clk           (clk),
      .rst           (rst),
      .init_done     (ctx_init_done),
      .s_req_valid   (ctx_req_valid),
      .s_req_ready   (ctx_req_ready),
      .s_req_op      (ctx_req_op),
      .s_req_rec     (ctx_req_rec),
      .s_req_conn    (ctx_req_conn),
      .s_req_gen     (ctx_req_gen),
      .s_req_data    (ctx_req_data),
      .s_write_valid (ctx_write_valid),
      .s_write_ready (ctx_write_ready),
      .s_write_op    (ctx_write_op),
      .s_write_rec   (ctx_write_rec),
      .s_write_conn  (ctx_write_conn),
      .s_write_data  (ctx_write_data),
      .m_rsp_valid   (ctx_rsp_valid),
      .m_rsp_ready   (ctx_rsp_ready),
      .m_rsp_data    (ctx_rsp_data),
      .m_rsp_mismatch(ctx_rsp_mismatch)
  );

  // Requests of the bench client, one at a time
  // The bench client is driven from the falling edge. Its acceptance and its
  // response are seen by a monitor on the rising edge, as the store sees them.
  logic         tb_req_taken = 1'b0;
  logic         tb_rsp_seen = 1'b0;
  logic [511:0] tb_rsp_data = '0;

  always @(posedge clk) begin
    tb_req_taken <= tb_req_valid && ctx_req_ready[TB_CLIENT];
    tb_rsp_seen  <= ctx_rsp_valid[TB_CLIENT];
    tb_rsp_data  <= ctx_rsp_data[TB_CLIENT*512+:512];
  end

  task automatic ctx_request(input [1:0] op, input [1:0] rec, input int conn, input [7:0] gen,
                             input [511:0] data, output [511:0] response);
    @(negedge clk);
    tb_req_op    = op;
    tb_req_rec   = rec;
    tb_req_conn  = conn[CONN_W-1:0];
    tb_req_gen   = gen;
    tb_req_data  = data;
    tb_req_valid = 1'b1;
    do @(negedge clk); while (!tb_req_taken);
    tb_req_valid = 1'b0;
    response = '0;
    if (op == `VTR_CTX_OP_SNAPSHOT || op == `VTR_CTX_OP_LOCK) begin
      while (!tb_rsp_seen) @(negedge clk);
      response = tb_rsp_data;
    end
  endtask

  // BYTE QUEUES
  class frame_c;
    byte unsigned bytes[$];
    int conn;
    bit ack;
    bit rtx;
    longint unsigned ideal;
    longint unsigned first_cycle;
  endclass

  // MODEL STATE
  longint unsigned current_ideal;  // ideal departure of the release being predicted
  typedef struct {
    bit read_response;
    byte unsigned opcode;
    int unsigned length;
    longint unsigned laddr;
    int unsigned lkey;
    longint unsigned raddr;
    int unsigned rkey;
    shortint unsigned msg_id;
    int unsigned first_psn;
  } work_t;

  bit [`VTR_CFG_W-1:0] cfg_model[CONN_COUNT];
  bit [`VTR_REQ_W-1:0] req_model[CONN_COUNT];
  bit [`VTR_RSP_W-1:0] rsp_model[CONN_COUNT];
  bit [1:0] page_model[CONN_COUNT];
  bit error_conn[CONN_COUNT];
  work_t posted[CONN_COUNT][$];
  work_t bound[longint];
  int psn_seq[longint];
  bit busy[CONN_COUNT];
  bit last_more[CONN_COUNT];  // more of the connection's last report
  // The report goes out before the lock, so a connection stays busy until
  // its writeback or release is taken as well
  bit lock_due[CONN_COUNT];
  bit reported[CONN_COUNT];
  bit ack_busy[CONN_COUNT];
  bit created[CONN_COUNT];

  frame_c expect_data[$];
  frame_c expect_ack[$];
  int expect_report_conn[$];
  int expect_report_bytes[$];
  bit expect_report_more[$];
  int expect_arm[$];
  longint expect_lookup[$];  // connection, sequence and take flag
  longint unsigned expect_xlat_addr[$];
  longint expect_xlat_key[$];  // connection, key, length and remote flag
  int expect_fault_conn[$];
  int expect_fault_status[$];

  longint unsigned data_frames = 0;
  longint unsigned ack_frames = 0;
  longint unsigned payload_bytes_sent = 0;
  longint unsigned retransmissions = 0;
  longint unsigned window_closed = 0;
  longint unsigned holes_waiting = 0;
  longint unsigned faults_seen = 0;
  longint unsigned walk_faults_seen = 0;  // host errors of a transmit check
  longint unsigned first_data_cycle = 0;
  longint unsigned data_starts[$];  // first beat cycle of every data frame
  longint unsigned ack_starts[$];  // first beat cycle of every ACK frame
  int data_beats[$];
  longint unsigned last_data_cycle = 0;

  function automatic byte unsigned mem_byte(input longint unsigned address);
    bit [63:0] a;
    a = address;
    return a[7:0] ^ a[15:8] ^ (a[23:16] * 8'd3) ^ a[31:24] ^ a[47:40] ^ (a[11:4] * 8'd5) ^ 8'h5A;
  endfunction

  function automatic int page_shift(input bit [1:0] code);
    return (code == `VTR_PAGE_64K) ? 16 : (code == `VTR_PAGE_2M) ? 21 : 12;
  endfunction

  function automatic longint unsigned translate(input int conn, input longint unsigned vaddr);
    int shift;
    longint unsigned page;
    shift = page_shift(page_model[conn]);
    page  = vaddr >> shift;
    page  = ((page * 64'd40503) ^ (longint'(conn) << 9) ^ 64'h155) & 64'h000F_FFFF;
    return (error_conn[conn] ? ERROR_BASE : 64'd0) | (page << shift) |
        (vaddr & ((64'd1 << shift) - 1));
  endfunction

  // WIRE FORMAT MODEL
  function automatic bit [15:0] fold(input longint unsigned sum);
    while (sum >> 16) sum = (sum & 64'hFFFF) + (sum >> 16);
    return sum[15:0];
  endfunction

  function automatic frame_c build_frame(input int conn, input byte unsigned th[48],
                                         input byte unsigned tail[$], input bit ecn_ect0);
    frame_c f;
    bit [`VTR_CFG_W-1:0] cfg;
    bit ipv6;
    int udp_length;
    int ip_start;
    int unsigned crc;
    longint unsigned sum;
    bit [127:0] remote_ip;
    f = new();
    f.conn = conn;
    cfg = cfg_model[conn];
    ipv6 = cfg[`VTR_CFG_IPV6];
    remote_ip = cfg[`VTR_CFG_REMOTE_IP];
    udp_length = 8 + 48 + tail.size() + 4;
    for (int i = 5; i >= 0; i--) f.bytes.push_back(cfg[64+i*8+:8]);
    for (int i = 5; i >= 0; i--) f.bytes.push_back(LOCAL_MAC[i*8+:8]);
    if (!ipv6) begin
      f.bytes.push_back(8'h08);
      f.bytes.push_back(8'h00);
      ip_start = f.bytes.size();
      f.bytes.push_back(8'h45);
      f.bytes.push_back(ecn_ect0 ? 8'h02 : 8'h00);
      f.bytes.push_back(8'((udp_length + 20) >> 8));
      f.bytes.push_back(8'(udp_length + 20));
      f.bytes.push_back(0);
      f.bytes.push_back(0);
      f.bytes.push_back(8'h40);
      f.bytes.push_back(8'h00);
      f.bytes.push_back(8'd64);
      f.bytes.push_back(8'd17);
      f.bytes.push_back(0);
      f.bytes.push_back(0);
      for (int i = 3; i >= 0; i--) f.bytes.push_back(LOCAL_IP4[i*8+:8]);
      for (int i = 3; i >= 0; i--) f.bytes.push_back(remote_ip[i*8+:8]);
      sum = 0;
      for (int i = 0; i < 20; i += 2) sum += {f.bytes[ip_start+i], f.bytes[ip_start+i+1]};
      sum = ~fold(sum) & 16'hFFFF;
      f.bytes[ip_start+10] = sum[15:8];
      f.bytes[ip_start+11] = sum[7:0];
    end else begin
      f.bytes.push_back(8'h86);
      f.bytes.push_back(8'hDD);
      f.bytes.push_back(8'h60);
      f.bytes.push_back(ecn_ect0 ? 8'h20 : 8'h00);
      f.bytes.push_back(0);
      f.bytes.push_back(0);
      f.bytes.push_back(8'(udp_length >> 8));
      f.bytes.push_back(8'(udp_length));
      f.bytes.push_back(8'd17);
      f.bytes.push_back(8'd64);
      for (int i = 15; i >= 0; i--) f.bytes.push_back(LOCAL_IP6[i*8+:8]);
      for (int i = 15; i >= 0; i--) f.bytes.push_back(remote_ip[i*8+:8]);
    end
    f.bytes.push_back(cfg[120+:8]);
    f.bytes.push_back(cfg[112+:8]);
    f.bytes.push_back(UDP_PORT[15:8]);
    f.bytes.push_back(UDP_PORT[7:0]);
    f.bytes.push_back(8'(udp_length >> 8));
    f.bytes.push_back(8'(udp_length));
    f.bytes.push_back(0);
    f.bytes.push_back(0);
    crc = 0;
    for (int i = 0; i < 48; i++) begin
      f.bytes.push_back(th[i]);
      crc = vtr_crc32_update(crc, th[i]);
    end
    foreach (tail[i]) begin
      f.bytes.push_back(tail[i]);
      crc = vtr_crc32_update(crc, tail[i]);
    end
    for (int i = 0; i < 4; i++) f.bytes.push_back(crc[i*8+:8]);
    if (ipv6) begin
      sum = udp_length + 17;
      for (int i = 22; i < f.bytes.size(); i += 2) begin
        sum += {f.bytes[i], (i + 1 < f.bytes.size()) ? f.bytes[i+1] : 8'h00};
      end
      sum = ~fold(sum) & 16'hFFFF;
      if (sum == 0) sum = 16'hFFFF;
      f.bytes[60] = sum[15:8];
      f.bytes[61] = sum[7:0];
    end
    return f;
  endfunction

  function automatic void put_field(ref byte unsigned th[48], input int offset, input int size,
                                    input longint unsigned value);
    for (int i = 0; i < size; i++) th[offset+i] = value >> (8 * (size - 1 - i));
  endfunction

  // BUILDER REFERENCE MODEL
  // Runs when a release is taken and predicts the report, the frame, the
  // timer arming and the requester record after the writeback.
  function automatic void predict_release(input int conn);
    bit [`VTR_CFG_W-1:0] cfg;
    bit [`VTR_REQ_W-1:0] req;
    int unsigned next, una, outstanding, mtu, position, hole;
    bit [63:0] holes;
    bit has_hole, window_open, rtx, take, wait_mode;
    work_t w;
    int seq;
    longint key;
    int unsigned psn, offset, payload, remaining;
    bit first, last, read_request, ack_req;
    byte unsigned th[48];
    byte unsigned tail[$];
    frame_c f;
    int unsigned out_after;
    bit more;
    bit refused;
    int unsigned lock_una, advance, starts;

    cfg = cfg_model[conn];
    req = req_model[conn];
    if (!created[conn] || cfg[`VTR_CFG_STATE] != `VTR_CS_READY) begin
      push_report(conn, 0, 0);
      return;
    end
    next = req[`VTR_REQ_NEXT_PSN];
    una = req[`VTR_REQ_UNA_PSN];
    outstanding = (next - una) & 24'hFFFFFF;
    window_open = outstanding < 64;
    holes = req[`VTR_REQ_HOLES];
    if (outstanding < 64) holes &= (64'd1 << outstanding) - 1;
    has_hole = holes != 0;
    hole = 0;
    for (int i = 63; i >= 0; i--) if (holes[i]) hole = i;
    wait_mode = cfg[`VTR_CFG_RTX_MODE];
    if (req[`VTR_REQ_RNR_WAIT] || req[`VTR_REQ_FAULTED]) begin
      push_report(conn, 0, 0);
      return;
    end
    rtx = has_hole && (!wait_mode || !req[`VTR_REQ_CUR_VALID] || !window_open);
    if (!window_open) window_closed++;
    if (has_hole && !rtx) holes_waiting++;
    if (!rtx && !window_open) begin
      push_report(conn, 0, 0);
      return;
    end
    take = !rtx && !req[`VTR_REQ_CUR_VALID];
    if (rtx) begin
      psn = (una + hole) & 24'hFFFFFF;
      key = (longint'(conn) << 24) | psn;
      if (!psn_seq.exists(key)) begin
        fail($sformatf("model: conn %0d hole at PSN %0h never sent", conn, psn));
        push_report(conn, 0, 1);
        return;
      end
      seq = psn_seq[key];
    end else begin
      psn = next;
      seq = req[`VTR_REQ_CUR_VALID] ? 16'(req[`VTR_REQ_TX_MSG_SEQ] - 1) : req[`VTR_REQ_TX_MSG_SEQ];
    end
    key = (longint'(conn) << 16) | seq;
    expect_lookup.push_back((key << 1) | take);
    if (take) begin
      if (posted[conn].size() == 0) begin
        push_report(conn, 0, 0);
        return;
      end
    end
    lock_due[conn] = 1'b1;
    if (take) begin
      w = posted[conn].pop_front();
      w.first_psn = psn;
      if (w.read_response) begin
      end else if (w.opcode == `VTR_SDESC_OP_SEND) begin
        w.msg_id = req[`VTR_REQ_SEND_SEQ];
      end else if (w.opcode == `VTR_SDESC_OP_READ) begin
        w.msg_id = req[`VTR_REQ_READ_SEQ];
      end else begin
        w.msg_id = seq;
      end
      bound[key] = w;
    end else begin
      w = bound[key];
    end

    mtu = 1024 << cfg[`VTR_CFG_MTU];
    read_request = !w.read_response && w.opcode == `VTR_SDESC_OP_READ;
    if (rtx) offset = ((psn - w.first_psn) & 24'hFFFFFF) * mtu;
    else if (take) offset = 0;
    else offset = req[`VTR_REQ_CUR_OFFSET];
    remaining = read_request ? 0 : w.length - offset;
    payload = (remaining > mtu) ? mtu : remaining;
    last = remaining <= mtu;
    first = offset == 0;

    if (payload != 0) begin
      expect_xlat_addr.push_back(w.laddr + offset);
      expect_xlat_key.push_back(
          (longint'(conn) << 48) | (longint'(w.lkey) << 16) | (payload << 1) | w.read_response);
    end

    // A refused check is found after the report and the writeback, so the
    // packet is charged and written back, and raises its fault instead of
    // being sent
    refused = payload != 0 && (w.lkey == FAULT_KEY || w.lkey == WALK_ERROR_KEY);

    // The report is taken from the snapshot. A primary packet reports more
    // even when it closes the window.
    more = rtx ? (((holes & ~(64'd1 << hole)) != 0) || window_open) : 1'b1;

    // An ACK that the bench applies between the snapshot and the lock
    lock_una = una;
    advance = race_advance[conn];
    if (advance != 0) begin
      starts = 0;
      for (int i = 1; i <= advance; i++) if (req[`VTR_REQ_MSG_START][i]) starts++;
      lock_una = (una + advance) & 24'hFFFFFF;
      req[`VTR_REQ_UNA_PSN] = lock_una;
      req[`VTR_REQ_MSG_START] = req[`VTR_REQ_MSG_START] >> advance;
      req[`VTR_REQ_HOLES] = req[`VTR_REQ_HOLES] >> advance;
      req[`VTR_REQ_RETRANSMITTED] = req[`VTR_REQ_RETRANSMITTED] >> advance;
      req[`VTR_REQ_UNA_MSG_SEQ] = req[`VTR_REQ_UNA_MSG_SEQ] + starts;
      race_record[conn] = req;
    end

    // Record update
    position = ((rtx ? psn : next) - lock_una) & 24'hFFFFFF;
    if (rtx) begin
      req[`VTR_REQ_HOLES] = req[`VTR_REQ_HOLES] & ~(64'd1 << position);
      req[`VTR_REQ_RETRANSMITTED] = req[`VTR_REQ_RETRANSMITTED] | (64'd1 << position);
      retransmissions++;
    end else begin
      if (((next - lock_una) & 24'hFFFFFF) == 0 && !refused) expect_arm.push_back(conn);
      req[`VTR_REQ_NEXT_PSN] = next + 1;
      if (first) req[`VTR_REQ_MSG_START] = req[`VTR_REQ_MSG_START] | (64'd1 << position);
      if (take) begin
        req[`VTR_REQ_TX_MSG_SEQ] = req[`VTR_REQ_TX_MSG_SEQ] + 1;
        if (!w.read_response && w.opcode == `VTR_SDESC_OP_SEND)
          req[`VTR_REQ_SEND_SEQ] = req[`VTR_REQ_SEND_SEQ] + 1;
        if (read_request) req[`VTR_REQ_READ_SEQ] = req[`VTR_REQ_READ_SEQ] + 1;
      end
      req[`VTR_REQ_CUR_OFFSET] = last ? 0 : offset + payload;
      req[`VTR_REQ_CUR_VALID] = !last;
      psn_seq[(longint'(conn)<<24)|psn] = seq;
    end
    req[`VTR_REQ_CUR_RTX] = rtx;
    req_model[conn] = req;

    out_after = (req[`VTR_REQ_NEXT_PSN] - lock_una) & 24'hFFFFFF;
    ack_req = last || rtx || (!rtx && out_after == 64);

    // Transport header
    foreach (th[i]) th[i] = 0;
    th[0] = w.read_response ? `VTR_OPC_READ_RESP : (w.opcode == `VTR_SDESC_OP_SEND) ?
        `VTR_OPC_SEND : (w.opcode == `VTR_SDESC_OP_WRITE) ? `VTR_OPC_WRITE : `VTR_OPC_READ_REQ;
    th[1] = {ack_req, 1'b0, 1'b0, last, first, 3'b000};
    put_field(th, 5, 3, cfg[`VTR_CFG_REMOTE_CONN]);
    put_field(th, 9, 3, psn);
    put_field(th, 12, 4, w.msg_id);
    put_field(th, 16, 4, offset);
    put_field(th, 20, 4, w.length);
    if (th[0] != `VTR_OPC_SEND) begin
      put_field(th, 24, 4, w.rkey);
      put_field(th, 28, 8, w.raddr);
    end
    if (read_request) begin
      for (int i = 3; i >= 0; i--) tail.push_back(w.lkey >> (8 * i));
      for (int i = 0; i < 4; i++) tail.push_back(0);
      for (int i = 7; i >= 0; i--) tail.push_back(w.laddr >> (8 * i));
    end
    for (int i = 0; i < payload; i++)
    tail.push_back(mem_byte(translate(conn, w.laddr + offset + i)));
    f = build_frame(conn, th, tail, 1'b1);
    f.ack = 0;
    f.rtx = rtx;
    f.ideal = current_ideal;
    // After a read error, later frames of the connection and generation
    // are dropped, and the pacer keeps the charge for every one of them.
    if (refused) begin
      expect_fault_conn.push_back(conn);
      expect_fault_status.push_back(w.lkey == FAULT_KEY ? `VTR_ST_LOCAL_ACCESS :
                                                          `VTR_ST_HOST_ERROR);
    end else if (is_error_address(translate(conn, w.laddr + offset), payload)) begin
      expect_fault_conn.push_back(conn);
      expect_fault_status.push_back(`VTR_ST_HOST_ERROR);
      if (!is_failed(conn)) begin
        failed_owner.push_back((conn << 8) | cfg[`VTR_CFG_GEN]);
        if (failed_owner.size() > 4) void'(failed_owner.pop_front());
      end
    end else if (is_failed(conn)) begin
      frames_dropped++;
    end else begin
      expect_data.push_back(f);
    end
    push_report(conn, f.bytes.size(), more);
  endfunction

  int failed_owner[$];  // connection and generation, last four read errors
  bit stopped_owner[int];  // connection and generation of every fault taken

  function automatic bit is_stopped(input int conn);
    return stopped_owner.exists((conn << 8) | cfg_model[conn][`VTR_CFG_GEN]);
  endfunction

  // Frames of a faulted connection that had not begun when the fault was
  // taken are dropped by the stop table, so the model forgets them.
  function automatic int live_expect_data();
    int live = 0;
    foreach (expect_data[i]) if (!is_stopped(expect_data[i].conn)) live++;
    return live;
  endfunction
  int frames_dropped = 0;
  int frames_stopped = 0;

  function automatic bit is_failed(input int conn);
    int owner;
    owner = (conn << 8) | cfg_model[conn][`VTR_CFG_GEN];
    foreach (failed_owner[i]) if (failed_owner[i] == owner) return 1;
    return 0;
  endfunction

  function automatic bit is_error_address(input longint unsigned paddr, input int unsigned bytes);
    return (bytes != 0) && (paddr[63:40] == ERROR_BASE[63:40]);
  endfunction

  function automatic void push_report(input int conn, input int bytes, input bit more);
    expect_report_conn.push_back(conn);
    expect_report_bytes.push_back(bytes);
    expect_report_more.push_back(more);
  endfunction

  // ACK frame prediction from the responder record
  function automatic void predict_ack(input int conn, input bit [7:0] syndrome, input int nak_psn);
    byte unsigned th[48];
    byte unsigned tail[$];
    bit [`VTR_RSP_W-1:0] rsp;
    bit [63:0] map;
    frame_c f;
    rsp = rsp_model[conn];
    map = rsp[`VTR_RSP_PLACED_MAP] & ~64'd1;
    foreach (th[i]) th[i] = 0;
    th[0] = `VTR_OPC_ACK;
    th[1] = {1'b0, rsp[`VTR_RSP_ECN_SEEN], map != 0, 5'd0};
    th[2] = syndrome;
    put_field(th, 5, 3, cfg_model[conn][`VTR_CFG_REMOTE_CONN]);
    put_field(th, 9, 3, rsp[`VTR_RSP_PLACED_PSN]);
    if (syndrome != `VTR_SYN_OK) put_field(th, 12, 4, nak_psn);
    put_field(th, 37, 3, rsp[`VTR_RSP_PLACED_PSN]);
    put_field(th, 40, 8, map);
    f = build_frame(conn, th, tail, 1'b0);
    f.ack = 1;
    expect_ack.push_back(f);
    rsp[`VTR_RSP_ECN_SEEN] = 1'b0;
    if (syndrome == `VTR_SYN_OK) rsp[`VTR_RSP_ACK_QUEUED] = 1'b0;
    rsp_model[conn] = rsp;
  endfunction

  // PACER MODEL
  bit back_to_back = 0;  // offer the next queued release in the cycle after a take
  longint unsigned release_offered = 0;  // cycles a release was offered
  longint unsigned releases_taken = 0;
  longint unsigned reports_seen = 0;
  longint unsigned release_cycles[$];  // releases not yet reported
  longint unsigned report_latency_max = 0;
  // Each release's ideal departure is up to five cycles before it and is
  // handed over three to eight cycles after it, in release order.
  int release_queue[$];
  longint unsigned ideal_due_q[$];
  longint unsigned ideal_value_q[$];
  longint unsigned ideal_last_due = 0;
  bit [15:0] late_sent_q[$];  // release lateness handed over, reported back in order

  always @(posedge clk) begin
    if (rst) begin
      ideal_valid <= 1'b0;
      ideal_due_q.delete();
      ideal_value_q.delete();
      late_sent_q.delete();
    end else if (ideal_due_q.size() != 0 && ideal_due_q[0] <= cycle) begin
      bit [15:0] late;
      late = 16'($urandom);
      late_sent_q.push_back(late);
      void'(ideal_due_q.pop_front());
      ideal_valid <= 1'b1;
      ideal_cycle <= ideal_value_q.pop_front();
      ideal_late  <= late;
    end else begin
      ideal_valid <= 1'b0;
    end
  end

  function automatic void push_ideal(input longint unsigned ideal);
    longint unsigned due;
    due = cycle + 3 + $urandom % 6;
    if (due <= ideal_last_due) due = ideal_last_due + 1;
    ideal_last_due = due;
    ideal_due_q.push_back(due);
    ideal_value_q.push_back(ideal);
  endfunction

  // STREAM IDLE MONITOR
  // An idle stream cycle counts against the builder when beats of the next
  // frame are queued, or when the next packet in send order has had all its
  // payload staged and summed for longer than the send pass needs to bring
  // its first beat out (READER_LATENCY cycles).
  localparam READER_LATENCY = 4;
  longint unsigned idle_ready_cycles = 0;
  longint unsigned idle_watch_cycles = 0;
  bit idle_watch = 0;
  int summed_age = 0;
  int summed_ptr = -1;

  always @(posedge clk) begin
    if (rst || !dut.u_stage.send_go || dut.u_send.u_reader.ptr_reg != summed_ptr) begin
      summed_age = 0;
      summed_ptr = dut.u_send.u_reader.ptr_reg;
    end else begin
      summed_age++;
    end
    if (!rst && idle_watch) begin
      idle_watch_cycles++;
      if (!(tx_tvalid && tx_tready) &&
          (dut.u_send.data_eligible || summed_age >= READER_LATENCY))
        idle_ready_cycles++;
    end
  end

  // STATISTICS MONITOR
  longint unsigned expect_port_late[$];
  longint unsigned seen_port_late[$];
  int expect_retransmits = 0;
  int seen_retransmits = 0;
  int seen_acks = 0;
  int expect_acks = 0;
  longint unsigned max_port_late = 0;

  always @(posedge clk) begin
    if (!rst) begin
      if (stat_port_valid) seen_port_late.push_back(stat_port_late);
      if (stat_retransmit) seen_retransmits++;
      if (stat_ack) seen_acks++;
    end
  end

  task automatic check_stats();
    if (seen_port_late.size() != expect_port_late.size())
      fail($sformatf("%0d port lateness pulses for %0d data frames", seen_port_late.size(),
                     expect_port_late.size()));
    foreach (expect_port_late[i]) begin
      if (i < seen_port_late.size() && seen_port_late[i] != expect_port_late[i])
        fail($sformatf("data frame %0d port lateness %0d, expected %0d", i, seen_port_late[i],
                       expect_port_late[i]));
      if (expect_port_late[i] > max_port_late) max_port_late = expect_port_late[i];
    end
    if (seen_retransmits != expect_retransmits)
      fail($sformatf("%0d retransmission pulses for %0d retransmitted frames", seen_retransmits,
                     expect_retransmits));
    if (seen_acks != expect_acks)
      fail($sformatf("%0d ACK pulses for %0d ACK frames", seen_acks, expect_acks));
    $display("summary: largest port lateness %0d cycles, %0d retransmission and %0d ACK pulses",
             max_port_late, seen_retransmits, seen_acks);
  endtask

  always @(posedge clk) begin
    begin
      if (rst) begin
        release_valid <= 1'b0;
      end else if (release_valid && release_ready) begin
        if (trace) $display("%0d release conn %0d", cycle, release_conn);
        current_ideal = cycle - $urandom % 6;
        push_ideal(current_ideal);
        predict_release(release_conn);
        release_offered++;
        releases_taken++;
        release_cycles.push_back(cycle);
        if (back_to_back && release_queue.size() != 0) begin
          release_conn <= release_queue.pop_front();
        end else begin
          release_valid <= 1'b0;
        end
      end else if (release_valid) begin
        release_offered++;
      end else if (!release_valid && release_queue.size() != 0 &&
                   (back_to_back || $urandom % 4 != 0)) begin
        release_conn  <= release_queue.pop_front();
        release_valid <= 1'b1;
      end
    end
  end

  // A release may be taken in the same edge that sets it up, so the check
  // above runs before a new one is offered.
  always @(posedge clk) begin
    begin
      report_ready <= !rst && ($urandom % 4 != 0);
      if (!rst && report_valid && report_ready) begin
        checks++;
        if (expect_report_conn.size() == 0) begin
          fail($sformatf("unexpected report conn %0d", report_conn));
        end else begin
          int conn;
          int bytes;
          bit more;
          if (trace)
            $display(
                "%0d report conn %0d bytes %0d more %0d",
                cycle,
                report_conn,
                report_bytes,
                report_more
            );
          reports_seen++;
          if (late_sent_q.size() == 0) fail("report with no release lateness handed over");
          else if (report_late != late_sent_q[0])
            fail($sformatf("report lateness %0d, its release had %0d", report_late,
                           late_sent_q[0]));
          if (late_sent_q.size() != 0) void'(late_sent_q.pop_front());
          if (release_cycles.size() != 0) begin
            longint unsigned latency;
            latency = cycle - release_cycles.pop_front();
            if (latency > report_latency_max) report_latency_max = latency;
          end
          conn  = expect_report_conn.pop_front();
          bytes = expect_report_bytes.pop_front();
          more  = expect_report_more.pop_front();
          if (report_conn != conn || report_bytes != bytes || report_more != more) begin
            fail($sformatf(
                 "report conn %0d bytes %0d more %0d, expected conn %0d bytes %0d more %0d",
                 report_conn,
                 report_bytes,
                 report_more,
                 conn,
                 bytes,
                 more
                 ));
          end
          last_more[report_conn] = report_more;
          reported[report_conn] = 1'b1;
          if (!lock_due[report_conn]) begin
            busy[report_conn] = 1'b0;
            reported[report_conn] = 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst && ctx_write_valid[0] && ctx_write_ready[0] && lock_due[ctx_write_conn[0+:CONN_W]]) begin
      int conn;
      conn = ctx_write_conn[0+:CONN_W];
      lock_due[conn] = 1'b0;
      if (reported[conn]) begin
        busy[conn] = 1'b0;
        reported[conn] = 1'b0;
      end
    end
  end

  // TIMER AND FAULT SINKS
  always @(posedge clk) begin
    begin
      arm_ready   <= !rst && ($urandom % 3 != 0);
      fault_ready <= !rst && ($urandom % 2 != 0);
      if (!rst && arm_valid && arm_ready) begin
        checks++;
        if (expect_arm.size() == 0 || expect_arm[0] != arm_conn) begin
          fail($sformatf("unexpected timer arm for conn %0d", arm_conn));
        end else begin
          void'(expect_arm.pop_front());
        end
      end
      if (!rst && fault_valid && fault_ready) begin
        int index;
        index = -1;
        checks++;
        foreach (expect_fault_conn[i]) begin
          if (index < 0 && expect_fault_conn[i] == fault_conn &&
              expect_fault_status[i] == fault_status) begin
            index = i;
          end
        end
        if (index < 0) begin
          fail($sformatf("unexpected fault conn %0d status %0d", fault_conn, fault_status));
        end else begin
          faults_seen++;
          stopped_owner[(int'(fault_conn) << 8) | fault_gen] = 1;
          if (fault_status == `VTR_ST_HOST_ERROR && !error_conn[fault_conn]) walk_faults_seen++;
          expect_fault_conn.delete(index);
          expect_fault_status.delete(index);
        end
      end
    end
  end

  // WORK-QUEUE FETCH MODEL
  // The bench answers from the same bound table that the reference model
  // fills, so a take is answered with the item the model popped. Up to four
  // lookups are in flight, answered in order, and each request's fields are
  // taken at its handshake.
  typedef struct {
    longint key;
    bit take;
    logic [CONN_W-1:0] conn;
    logic [15:0] seq;
    logic [23:0] first_psn;
    longint due;
  } sdesc_req_t;
  sdesc_req_t sdesc_queue[$];
  longint     model_cycle = 0;

  always @(posedge clk) model_cycle++;

  int lookup_delay = 0;  // cycles added to every lookup

  always @(posedge clk) begin
    if (rst) begin
      sdesc_ready     <= 1'b0;
      sdesc_rsp_valid <= 1'b0;
      sdesc_queue.delete();
    end else begin
      if (sdesc_valid && sdesc_ready) begin
        sdesc_req_t request;
        checks++;
        if (expect_lookup.size() == 0 ||
            expect_lookup[0] != ((((longint'(sdesc_conn) << 16) | sdesc_seq) << 1) | sdesc_take)) begin
          fail($sformatf(
               "descriptor lookup conn %0d seq %0d take %0d not expected",
               sdesc_conn,
               sdesc_seq,
               sdesc_take
               ));
        end else begin
          void'(expect_lookup.pop_front());
        end
        request.key = (longint'(sdesc_conn) << 16) | sdesc_seq;
        request.take = sdesc_take;
        request.conn = sdesc_conn;
        request.seq = sdesc_seq;
        request.first_psn = sdesc_first_psn;
        request.due = model_cycle + 1 + $urandom % 4 + lookup_delay;
        if (sdesc_queue.size() != 0 && sdesc_queue[$].due > request.due)
          request.due = sdesc_queue[$].due;
        sdesc_queue.push_back(request);
      end
      sdesc_ready <= ($urandom % 2) && sdesc_queue.size() + (sdesc_valid && sdesc_ready) < 4;

      if (sdesc_rsp_valid && sdesc_rsp_ready) begin
        sdesc_rsp_valid <= 1'b0;
      end else if (!sdesc_rsp_valid && sdesc_queue.size() != 0 && sdesc_queue[0].due <= model_cycle) begin
        sdesc_req_t request;
        work_t w;
        request = sdesc_queue.pop_front();
        sdesc_hit <= bound.exists(request.key);
        if (bound.exists(request.key)) begin
          w = bound[request.key];
          if (request.take && w.first_psn != request.first_psn) begin
            fail($sformatf(
                 "take for conn %0d seq %0d with first PSN %0h, expected %0h",
                 request.conn,
                 request.seq,
                 request.first_psn,
                 w.first_psn
                 ));
          end
          sdesc_read_response <= w.read_response;
          sdesc_opcode        <= w.opcode;
          sdesc_length        <= w.length;
          sdesc_laddr         <= w.laddr;
          sdesc_lkey          <= w.lkey;
          sdesc_raddr         <= w.raddr;
          sdesc_rkey          <= w.rkey;
          sdesc_msg_id        <= w.msg_id;
          sdesc_rsp_first_psn <= w.first_psn;
        end
        sdesc_rsp_valid <= 1'b1;
      end
    end
  end

  // PLACEMENT TRANSMIT CHECK MODEL
  // Up to eight checks are in flight, answered in order. One in
  // walk_one_in waits 100 to 400 cycles, as a page walk does, and holds
  // those behind it.
  typedef struct {
    int conn;
    logic [31:0] key;
    logic [63:0] vaddr;
    longint due;
  } txck_req_t;
  txck_req_t txck_queue[$];
  int        walk_one_in = 50;  // 0 for no walks
  int        walk_min = 100;
  int        walk_span = 300;

  always @(posedge clk) begin
    if (rst) begin
      txck_ready     <= 1'b0;
      txck_rsp_valid <= 1'b0;
      txck_queue.delete();
    end else begin
      if (txck_valid && txck_ready) begin
        txck_req_t request;
        checks++;
        if (expect_xlat_addr.size() == 0 || expect_xlat_addr[0] != txck_vaddr ||
            expect_xlat_key[0] != ((longint'(txck_conn) << 48) | (longint'(txck_key) << 16) |
                                   (longint'(txck_len) << 1) | txck_remote)) begin
          fail($sformatf(
               "translation conn %0d key %h vaddr %h len %0d remote %0d not expected",
               txck_conn,
               txck_key,
               txck_vaddr,
               txck_len,
               txck_remote
               ));
        end else begin
          void'(expect_xlat_addr.pop_front());
          void'(expect_xlat_key.pop_front());
        end
        request.conn = txck_conn;
        request.key = txck_key;
        request.vaddr = txck_vaddr;
        request.due = model_cycle + 1 + ((walk_one_in != 0 && $urandom % walk_one_in == 0) ?
            walk_min + $urandom % walk_span : $urandom % 5);
        if (txck_queue.size() != 0 && txck_queue[$].due > request.due)
          request.due = txck_queue[$].due;
        txck_queue.push_back(request);
      end
      txck_ready <= ($urandom % 2) && txck_queue.size() + (txck_valid && txck_ready) < 8;

      if (txck_rsp_valid && txck_rsp_ready) begin
        txck_rsp_valid <= 1'b0;
      end else if (!txck_rsp_valid && txck_queue.size() != 0 && txck_queue[0].due <= model_cycle) begin
        txck_req_t       request;
        int              shift;
        longint unsigned boundary;
        request = txck_queue.pop_front();
        shift = page_shift(page_model[request.conn]);
        boundary = ((request.vaddr >> shift) + 1) << shift;
        txck_ok         <= request.key != FAULT_KEY && request.key != WALK_ERROR_KEY;
        txck_error      <= request.key == WALK_ERROR_KEY;
        txck_paddr      <= translate(request.conn, request.vaddr);
        txck_paddr_next <= translate(request.conn, boundary);
        txck_page       <= page_model[request.conn];
        txck_rsp_valid  <= 1'b1;
      end
    end
  end

  // HOST PORT MODEL
  // Reads return in any order after their latency, and beats of different
  // reads interleave.
  typedef struct {
    bit [7:0] cookie;
    longint unsigned line;
    int beats;
    int sent;
    longint unsigned due;
    bit error;
  } read_t;

  read_t reads[$];
  bit cookie_busy[256];
  int host_latency_min = 20;
  int host_latency_max = 200;
  bit host_full_rate = 0;  // a read beat every cycle once due
  int r_ready_seen = 0;
  int max_reads = 0;

  always @(posedge clk) begin
    begin
      if (rst) begin
        reads.delete();
        foreach (cookie_busy[i]) cookie_busy[i] = 0;
        ar_ready <= 1'b0;
        r_valid  <= 1'b0;
      end else begin
        if (ar_valid && ar_ready) begin
          read_t rd;
          longint unsigned last_byte;
          if (cookie_busy[ar_cookie]) fail($sformatf("cookie %0d reused while busy", ar_cookie));
          if (ar_bytes == 0 || ar_bytes > 256) fail($sformatf("read of %0d bytes", ar_bytes));
          last_byte = ar_addr + ar_bytes - 1;
          if ((ar_addr >> 12) != (last_byte >> 12)) fail("read crosses 4 KiB");
          cookie_busy[ar_cookie] = 1;
          rd.cookie = ar_cookie;
          rd.line = ar_addr >> 6;
          rd.beats = (last_byte >> 6) - (ar_addr >> 6) + 1;
          rd.sent = 0;
          rd.due = cycle + host_latency_min + ($urandom % (host_latency_max - host_latency_min + 1));
          rd.error = is_error_address(ar_addr, ar_bytes);
          reads.push_back(rd);
          if (reads.size() > max_reads) max_reads = reads.size();
        end
        ar_ready <= (reads.size() < PAYLOAD_TAGS) && (host_full_rate || $urandom % 8 != 0);

        if (r_valid && r_ready) begin
          int index;
          index = -1;
          foreach (reads[i]) if (reads[i].cookie == r_cookie && index < 0) index = i;
          if (trace)
            $display(
                "%0d host beat cookie %0d index %0d sent %0d of %0d",
                cycle,
                r_cookie,
                index,
                reads[index].sent,
                reads[index].beats
            );
          reads[index].sent++;
          if (reads[index].sent == reads[index].beats) begin
            cookie_busy[r_cookie] = 0;
            reads.delete(index);
          end
          r_valid <= 1'b0;
        end
        if (!r_valid || r_ready) begin
          int due[$];
          due.delete();
          foreach (reads[i]) if (reads[i].due <= cycle) due.push_back(i);
          if (due.size() != 0 && (host_full_rate || $urandom % 8 != 0)) begin
            int pick;
            read_t rd;
            pick = due[$urandom%due.size()];
            if ($urandom % 2) pick = due[0];
            rd = reads[pick];
            for (int b = 0; b < 64; b++) r_data[b*8+:8] <= mem_byte(((rd.line + rd.sent) << 6) + b);
            r_cookie <= rd.cookie;
            r_last   <= rd.sent + 1 == rd.beats;
            if (trace)
              $display(
                  "%0d host select cookie %0d sent %0d of %0d", cycle, rd.cookie, rd.sent, rd.beats
              );
            r_error <= rd.error;
            r_valid <= 1'b1;
          end else begin
            r_valid <= 1'b0;
          end
        end
      end
    end
  end

  // STAGING TRACE
  always @(posedge clk) begin
    if (trace && !rst) begin
      if (dut.u_stage.issue)
        $display(
            "%0d issue slot %0d cookie %0d bytes %0d beat %0d",
            cycle,
            dut.u_stage.engine_slot_reg,
            dut.u_stage.free_cookie,
            dut.u_stage.chunk_bytes,
            dut.u_stage.engine_beat_reg
        );
      if (dut.u_stage.r_take)
        $display(
            "%0d rbeat cookie %0d slot %0d addr %0d last %0d",
            cycle,
            dut.u_stage.r_index,
            dut.u_stage.cookie_slot_reg[dut.u_stage.r_index],
            dut.u_stage.r_addr,
            r_last
        );
      if (dut.u_stage.accept)
        $display(
            "%0d alloc slot %0d addr %0d payload %0d",
            cycle,
            dut.u_stage.alloc_slot_reg,
            dut.u_stage.alloc_addr_reg,
            dut.u_stage.s_pkt_payload_bytes
        );
    end
  end

  // MAC MODEL
  int tready_percent = 75;
  bit mac_stall = 0;  // hold tready low
  frame_c capture;
  bit in_frame = 0;
  int ack_run = 0;
  bit frame_start_seen = 0;
  int max_ack_run = 0;

  function automatic string show_diff(input frame_c got, input frame_c want);
    string text;
    int count;
    if (got.bytes.size() != want.bytes.size())
      return $sformatf("length %0d, expected %0d", got.bytes.size(), want.bytes.size());
    text  = "";
    count = 0;
    foreach (got.bytes[i]) begin
      if (got.bytes[i] != want.bytes[i]) begin
        if (count < 4)
          text = {text, $sformatf(" byte %0d is %02h not %02h;", i, got.bytes[i], want.bytes[i])};
        count++;
      end
    end
    if (count == 0) return "";
    return $sformatf("%0d bytes differ:%s", count, text);
  endfunction

  task automatic check_frame(input frame_c got);
    int th;
    bit ack;
    frame_c want;
    string diff;
    th  = (got.bytes[12] == 8'h86) ? 62 : 42;
    ack = got.bytes[th] == `VTR_OPC_ACK;
    checks++;
    if (ack) begin
      ack_frames++;
      expect_acks++;
      if (expect_ack.size() == 0) begin
        fail("unexpected ACK frame");
        return;
      end
      want = expect_ack.pop_front();
      ack_busy[want.conn] = 1'b0;
      ack_starts.push_back(got.first_cycle);
    end else begin
      data_frames++;
      if (first_data_cycle == 0) first_data_cycle = cycle;
      last_data_cycle = cycle;
      while (expect_data.size() != 0 && is_stopped(expect_data[0].conn) &&
             show_diff(got, expect_data[0]) != "") begin
        void'(expect_data.pop_front());
        frames_stopped++;
      end
      if (expect_data.size() == 0) begin
        fail("unexpected data frame");
        return;
      end
      want = expect_data.pop_front();
      data_starts.push_back(got.first_cycle);
      data_beats.push_back((got.bytes.size() + 63) / 64);
      expect_port_late.push_back(got.first_cycle - want.ideal);
      if (want.rtx) expect_retransmits++;
      payload_bytes_sent += got.bytes.size() - ((got.bytes[12] == 8'h86) ? 114 : 94);
    end
    diff = show_diff(got, want);
    if (diff != "")
      fail($sformatf("%s frame for conn %0d: %s", ack ? "ACK" : "data", want.conn, diff));
  endtask

  always @(posedge clk) begin
    begin
      if (rst) begin
        tx_tready <= 1'b0;
        in_frame = 0;
      end else begin
        if (tx_tvalid && !in_frame && dut.u_send.select_ack) begin
          if (frame_start_seen == 0) begin
            ack_run = dut.u_send.data_eligible ? ack_run + 1 : 0;
            if (ack_run > max_ack_run) max_ack_run = ack_run;
          end
          frame_start_seen = 1;
        end else if (tx_tvalid && !in_frame) begin
          ack_run = 0;
        end
        if (tx_tvalid && tx_tready) begin
          frame_start_seen = 0;
          if (!in_frame) begin
            capture = new();
            capture.first_cycle = cycle;
          end
          in_frame = 1;
          for (int b = 0; b < 64; b++) if (tx_tkeep[b]) capture.bytes.push_back(tx_tdata[b*8+:8]);
          if (!tx_tlast && tx_tkeep != '1) fail("partial tkeep inside a frame");
          if (tx_tlast) begin
            in_frame = 0;
            if (trace) $display("%0d frame of %0d bytes", cycle, capture.bytes.size());
            check_frame(capture);
          end
        end
        tx_tready <= !mac_stall && (($urandom % 100) < tready_percent);
      end
    end
  end

  // ACK REQUEST DRIVER
  int ackreq_conn_q[$];
  int ackreq_gen_q [$];
  int ackreq_syn_q [$];
  int ackreq_psn_q [$];
  bit ackreq_hold = 1'b0;  // keep requests queued until a whole batch is set up

  always @(posedge clk) begin
    begin
      if (rst) begin
        ackreq_valid <= 1'b0;
      end else if (ackreq_valid && ackreq_ready) begin
        ackreq_valid <= 1'b0;
      end else if (!ackreq_valid && !ackreq_hold && ackreq_conn_q.size() != 0) begin
        ackreq_conn     <= ackreq_conn_q.pop_front();
        ackreq_gen      <= ackreq_gen_q.pop_front();
        ackreq_syndrome <= ackreq_syn_q.pop_front();
        ackreq_nak_psn  <= ackreq_psn_q.pop_front();
        ackreq_valid    <= 1'b1;
      end
    end
  end

  // SETUP
  int conn_total = 8;
  int force_mtu = -1;
  int force_ipv6 = -1;

  function automatic work_t random_work(input int conn);
    work_t w;
    int pick;
    int mtu;
    mtu = 1024 << cfg_model[conn][`VTR_CFG_MTU];
    w.read_response = 0;
    pick = $urandom % 10;
    w.opcode = (pick < 4) ? `VTR_SDESC_OP_SEND : (pick < 8) ? `VTR_SDESC_OP_WRITE :
        `VTR_SDESC_OP_READ;
    if ($urandom % 6 == 0) begin
      w.read_response = 1;
      w.opcode = 0;
    end
    pick = $urandom % 8;
    w.length = (pick == 0) ? 0 : (pick == 1) ? 1 + $urandom % 64 : (pick == 2) ? mtu :
        (pick == 3) ? mtu * (1 + $urandom % 3) : 1 + $urandom % (3 * mtu);
    w.laddr = {24'h0, 8'(conn), 32'($urandom)};
    w.lkey = $urandom & 32'hFFFF_FFF0;
    w.raddr = {$urandom, $urandom};
    w.rkey = $urandom;
    w.msg_id = w.read_response ? 16'($urandom) : 0;
    w.first_psn = 0;
    return w;
  endfunction

  task automatic create_conn(input int conn);
    bit [`VTR_CFG_W-1:0] cfg;
    bit [`VTR_REQ_W-1:0] req;
    bit [`VTR_RSP_W-1:0] rsp;
    bit [511:0] unused;
    bit [7:0] gen;
    gen = cfg_model[conn][`VTR_CFG_GEN] + 1;
    cfg = '0;
    cfg[`VTR_CFG_STATE] = `VTR_CS_READY;
    cfg[`VTR_CFG_GEN] = gen;
    cfg[`VTR_CFG_MTU] = (force_mtu >= 0) ? force_mtu : $urandom % 3;
    cfg[`VTR_CFG_RTX_MODE] = $urandom % 2;
    cfg[`VTR_CFG_IPV6] = (force_ipv6 >= 0) ? force_ipv6 : $urandom % 2;
    cfg[`VTR_CFG_LOCAL_CONN] = $urandom;
    cfg[`VTR_CFG_REMOTE_CONN] = $urandom;
    cfg[`VTR_CFG_REMOTE_MAC] = {$urandom, $urandom};
    cfg[`VTR_CFG_UDP_SPORT] = $urandom;
    cfg[`VTR_CFG_REMOTE_IP] = {$urandom, $urandom, $urandom, $urandom};
    cfg_model[conn] = cfg;
    page_model[conn] = ($urandom % 3 == 0) ? `VTR_PAGE_64K : `VTR_PAGE_4K;
    error_conn[conn] = 0;
    req = '0;
    req[`VTR_REQ_NEXT_PSN] = $urandom;
    if ($urandom % 4 == 0) req[`VTR_REQ_NEXT_PSN] = 24'hFFFFF0 + $urandom % 16;
    req[`VTR_REQ_UNA_PSN] = req[`VTR_REQ_NEXT_PSN];
    req_model[conn] = req;
    rsp = '0;
    rsp_model[conn] = rsp;
    posted[conn].delete();

    // The fetch drops the items bound to the connection before, so a new
    // take of a reused sequence finds nothing
    begin
      longint stale[$];
      foreach (bound[key]) if ((key >> 16) == conn) stale.push_back(key);
      foreach (stale[i]) bound.delete(stale[i]);
    end
    ctx_request(`VTR_CTX_OP_WRITEBACK, `VTR_CTX_REC_CFG, conn, gen, 512'(cfg), unused);
    ctx_request(`VTR_CTX_OP_LOCK, `VTR_CTX_REC_REQ, conn, gen, '0, unused);
    ctx_request(`VTR_CTX_OP_WRITEBACK, `VTR_CTX_REC_REQ, conn, gen, 512'(req), unused);
    ctx_request(`VTR_CTX_OP_LOCK, `VTR_CTX_REC_RSP, conn, gen, '0, unused);
    ctx_request(`VTR_CTX_OP_WRITEBACK, `VTR_CTX_REC_RSP, conn, gen, 512'(rsp), unused);
    created[conn] = 1;
  endtask

  // SENDER-SIDE ACK MODEL
  // Moves una forward and marks holes on an idle connection, as the ACK
  // engine would, in the record and in the model.
  task automatic ack_update(input int conn);
    bit [`VTR_REQ_W-1:0] req;
    bit [511:0] locked;
    int unsigned next, una, outstanding, advance, new_una;
    bit [63:0] holes;
    int seq;
    bit [7:0] gen;
    req = req_model[conn];
    gen = cfg_model[conn][`VTR_CFG_GEN];
    next = req[`VTR_REQ_NEXT_PSN];
    una = req[`VTR_REQ_UNA_PSN];
    outstanding = (next - una) & 24'hFFFFFF;
    if (outstanding == 0) return;
    advance = ($urandom % 3 == 0) ? 0 : $urandom % (outstanding + 1);
    new_una = (una + advance) & 24'hFFFFFF;
    req[`VTR_REQ_UNA_PSN] = new_una;
    req[`VTR_REQ_MSG_START] = req[`VTR_REQ_MSG_START] >> advance;
    req[`VTR_REQ_HOLES] = req[`VTR_REQ_HOLES] >> advance;
    req[`VTR_REQ_RETRANSMITTED] = req[`VTR_REQ_RETRANSMITTED] >> advance;
    if (new_una != next) req[`VTR_REQ_UNA_MSG_SEQ] = psn_seq[(longint'(conn)<<24)|new_una];
    else req[`VTR_REQ_UNA_MSG_SEQ] = req[`VTR_REQ_TX_MSG_SEQ] - (req[`VTR_REQ_CUR_VALID] ? 1 : 0);
    outstanding = (next - new_una) & 24'hFFFFFF;
    holes = 0;
    for (int i = 0; i < outstanding; i++) begin
      if ($urandom % 4 == 0) holes[i] = 1;
    end
    req[`VTR_REQ_HOLES] = req[`VTR_REQ_HOLES] | (holes & ~req[`VTR_REQ_RETRANSMITTED]);
    if ($urandom % 8 == 0) req[`VTR_REQ_RETRANSMITTED] = '0;
    ctx_request(`VTR_CTX_OP_LOCK, `VTR_CTX_REC_REQ, conn, gen, '0, locked);
    if (locked[`VTR_REQ_W-1:0] != req_model[conn]) begin
      fail($sformatf("requester record of conn %0d differs from the model before update", conn));
      $display("  got  %h\n  want %h", locked[`VTR_REQ_W-1:0], req_model[conn]);
    end
    checks++;
    ctx_request(`VTR_CTX_OP_WRITEBACK, `VTR_CTX_REC_REQ, conn, gen, 512'(req), locked);
    req_model[conn] = req;
  endtask

  task automatic set_mode(input int conn, input bit wait_mode, input bit rnr);
    bit [`VTR_REQ_W-1:0] req;
    bit [511:0] locked;
    bit [7:0] gen;
    gen = cfg_model[conn][`VTR_CFG_GEN];
    cfg_model[conn][`VTR_CFG_RTX_MODE] = wait_mode;
    ctx_request(`VTR_CTX_OP_WRITEBACK, `VTR_CTX_REC_CFG, conn, gen, 512'(cfg_model[conn]), locked);
    req = req_model[conn];
    req[`VTR_REQ_RNR_WAIT] = rnr;
    ctx_request(`VTR_CTX_OP_LOCK, `VTR_CTX_REC_REQ, conn, gen, '0, locked);
    ctx_request(`VTR_CTX_OP_WRITEBACK, `VTR_CTX_REC_REQ, conn, gen, 512'(req), locked);
    req_model[conn] = req;
  endtask

  // Marks the requester record faulted, as the ACK engine does when it
  // moves the connection to error
  task automatic set_faulted(input int conn);
    bit [`VTR_REQ_W-1:0] req;
    bit [511:0] locked;
    bit [7:0] gen;
    gen = cfg_model[conn][`VTR_CFG_GEN];
    req = req_model[conn];
    req[`VTR_REQ_FAULTED] = 1'b1;
    ctx_request(`VTR_CTX_OP_LOCK, `VTR_CTX_REC_REQ, conn, gen, '0, locked);
    ctx_request(`VTR_CTX_OP_WRITEBACK, `VTR_CTX_REC_REQ, conn, gen, 512'(req), locked);
    req_model[conn] = req;
  endtask

  // Moves a connection to error as the ACK engine does: FAULTED under the
  // lock, then the stop. Its frames still queued are dropped, except the
  // one whose beats have entered the output queue.
  task automatic stop_connection(input int conn);
    frame_c kept[$];
    set_faulted(conn);
    @(negedge clk);
    stop_valid = 1'b1;
    stop_conn  = CONN_W'(conn);
    stop_gen   = cfg_model[conn][`VTR_CFG_GEN];
    @(posedge clk);
    while (!stop_ready) @(posedge clk);
    @(negedge clk);
    stop_valid = 1'b0;
    foreach (expect_data[i]) begin
      if (i == 0 || expect_data[i].conn != conn) kept.push_back(expect_data[i]);
      else frames_stopped++;
    end
    expect_data = kept;
  endtask

  task automatic request_ack(input int conn, input bit stale);
    bit [`VTR_RSP_W-1:0] rsp;
    bit [511:0] locked;
    bit [7:0] gen;
    bit [7:0] syndrome;
    gen = cfg_model[conn][`VTR_CFG_GEN];
    rsp = rsp_model[conn];
    rsp[`VTR_RSP_PLACED_PSN] = $urandom;
    rsp[`VTR_RSP_PLACED_MAP] = ($urandom % 3 == 0) ? 64'd0 : {$urandom, $urandom};
    rsp[`VTR_RSP_ECN_SEEN] = $urandom % 2;
    rsp[`VTR_RSP_ACK_QUEUED] = 1'b1;
    ctx_request(`VTR_CTX_OP_LOCK, `VTR_CTX_REC_RSP, conn, gen, '0, locked);
    ctx_request(`VTR_CTX_OP_WRITEBACK, `VTR_CTX_REC_RSP, conn, gen, 512'(rsp), locked);
    rsp_model[conn] = rsp;
    syndrome = ($urandom % 4 == 0) ? 8'(1 + $urandom % 3) : `VTR_SYN_OK;
    if (!stale) begin
      ack_busy[conn] = 1'b1;
      predict_ack(conn, syndrome, rsp[`VTR_RSP_PLACED_PSN] + 5);
    end
    ackreq_conn_q.push_back(conn);
    ackreq_gen_q.push_back(stale ? gen + 1 : gen);
    ackreq_syn_q.push_back(syndrome);
    ackreq_psn_q.push_back(rsp[`VTR_RSP_PLACED_PSN] + 5);
  endtask

  function automatic bit has_work(input int conn);
    bit [`VTR_REQ_W-1:0] req;
    int unsigned outstanding;
    req = req_model[conn];
    outstanding = (req[`VTR_REQ_NEXT_PSN] - req[`VTR_REQ_UNA_PSN]) & 24'hFFFFFF;
    return posted[conn].size() != 0 || req[`VTR_REQ_CUR_VALID] ||
        (req[`VTR_REQ_HOLES] != 0 && outstanding != 0);
  endfunction

  task automatic release_conn_now(input int conn);
    busy[conn] = 1'b1;
    release_queue.push_back(conn);
  endtask

  // Every connection's record against the model
  task automatic compare_records();
    bit [511:0] snapshot;
    for (int conn = 0; conn < conn_total; conn++) begin
      if (!created[conn]) continue;
      ctx_request(`VTR_CTX_OP_SNAPSHOT, `VTR_CTX_REC_REQ, conn, cfg_model[conn][`VTR_CFG_GEN], '0,
                  snapshot);
      checks++;
      if (snapshot[`VTR_REQ_W-1:0] != req_model[conn]) begin
        fail($sformatf("requester record of conn %0d differs from the model", conn));
        $display("  got  %h\n  want %h", snapshot[`VTR_REQ_W-1:0], req_model[conn]);
      end
      ctx_request(`VTR_CTX_OP_SNAPSHOT, `VTR_CTX_REC_RSP, conn, cfg_model[conn][`VTR_CFG_GEN], '0,
                  snapshot);
      checks++;
      if (snapshot[`VTR_RSP_W-1:0] != rsp_model[conn]) begin
        fail($sformatf("responder record of conn %0d differs from the model", conn));
      end
    end
  endtask

  task automatic wait_idle(input int limit);
    int waited;
    waited = 0;
    while ((release_queue.size() != 0 || expect_report_conn.size() != 0 || live_expect_data() != 0 ||
            expect_ack.size() != 0 || ackreq_conn_q.size() != 0 || expect_fault_conn.size() != 0 ||
            expect_arm.size() != 0 || release_valid || ackreq_valid) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    repeat (50) @(posedge clk);
    if (live_expect_data() == 0) begin
      frames_stopped += expect_data.size();
      expect_data.delete();
    end
    if (waited >= limit) begin
      $display("  sum pointer %0d, send pointer %0d, engine busy %0d left %0d, reads %0d",
               dut.u_stage.sum_ptr, dut.u_stage.send_ptr, dut.u_stage.engine_busy_reg,
               dut.u_stage.engine_left_reg, reads.size());
      for (int slot = 0; slot < 32; slot++) begin
        $display("  slot %0d valid %0d header %0d issued %0d pending %0d summed %0d", slot,
                 dut.u_stage.slot_valid_reg[slot], dut.u_stage.slot_header_done_reg[slot],
                 dut.u_stage.slot_issued_reg[slot], dut.u_stage.slot_pending_reg[slot],
                 dut.u_stage.slot_summed_reg[slot]);
      end
      fail($sformatf(
           "not idle after %0d cycles: %0d releases, %0d reports, %0d data, %0d ACK frames pending",
           limit,
           release_queue.size(),
           expect_report_conn.size(),
           expect_data.size(),
           expect_ack.size()
           ));
    end
  endtask

  task automatic do_reset(input int cycles);
    rst <= 1'b1;
    repeat (cycles) @(posedge clk);
    release_queue.delete();
    release_cycles.delete();
    ackreq_conn_q.delete();
    ackreq_gen_q.delete();
    ackreq_syn_q.delete();
    ackreq_psn_q.delete();
    expect_data.delete();
    expect_ack.delete();
    expect_port_late.delete();
    seen_port_late.delete();
    failed_owner.delete();
    expect_retransmits = 0;
    seen_retransmits = 0;
    seen_acks = 0;
    expect_acks = 0;
    expect_report_conn.delete();
    expect_report_bytes.delete();
    expect_report_more.delete();
    expect_arm.delete();
    expect_lookup.delete();
    expect_xlat_addr.delete();
    expect_xlat_key.delete();
    expect_fault_conn.delete();
    expect_fault_status.delete();
    bound.delete();
    psn_seq.delete();
    foreach (busy[i]) begin
      busy[i] = 0;
      lock_due[i] = 0;
      reported[i] = 0;
      ack_busy[i] = 0;
      created[i] = 0;
      cfg_model[i] = '0;
    end
    rst <= 1'b0;
  endtask

  // TRAFFIC
  int ack_chance = 4;

  function automatic bit window_full(input int conn);
    return ((req_model[conn][`VTR_REQ_NEXT_PSN] - req_model[conn][`VTR_REQ_UNA_PSN]) & 24'hFFFFFF)
        >= 64;
  endfunction

  task automatic run_traffic(input int steps, input int work_per_conn, input bit acks,
                             input bit retransmit, input int gap);
    for (int conn = 0; conn < conn_total; conn++) begin
      for (int i = 0; i < work_per_conn; i++) posted[conn].push_back(random_work(conn));
    end
    for (int step = 0; step < steps; step++) begin
      int conn;
      conn = $urandom % conn_total;
      if (!busy[conn] && created[conn]) begin
        int pick;
        pick = $urandom % 16;
        if (retransmit && (pick < ack_chance || (window_full(conn) && pick < 8))) begin
          ack_update(conn);
        end else if (retransmit && pick == 4) begin
          set_mode(conn, $urandom % 2, ($urandom % 4 == 0));
        end else if (retransmit && pick == 5 && req_model[conn][`VTR_REQ_RNR_WAIT]) begin
          set_mode(conn, cfg_model[conn][`VTR_CFG_RTX_MODE], 1'b0);
        end else if (acks && pick == 6 && !ack_busy[conn]) begin
          request_ack(conn, ($urandom % 8) == 0);
        end else if (has_work(conn) || pick == 7) begin
          release_conn_now(conn);
        end
      end
      repeat ($urandom % (gap + 1)) @(posedge clk);
    end
  endtask

  // RNR NAK BETWEEN SNAPSHOT AND LOCK
  // The bench sets RNR_WAIT under its own lock as soon as the builder's
  // requester snapshot of the watched connection is taken, while the
  // packet's lookup is held back, so the builder's lock finds the bit set.
  int  snap_watch = -1;
  bit  snap_seen = 0;
  int  rnr_refused = 0;

  always @(posedge clk) begin
    if (!rst && snap_watch >= 0 && ctx_req_valid[3] && ctx_req_ready[3] &&
        ctx_req_rec[6+:2] == `VTR_CTX_REC_REQ && ctx_req_conn[3*CONN_W+:CONN_W] == snap_watch) begin
      snap_seen  = 1'b1;
      snap_watch = -1;
    end
  end

  task automatic rnr_after_snapshot(input int conn);
    bit [`VTR_REQ_W-1:0] req;
    bit [511:0] locked;
    bit [7:0] gen;
    work_t saved[$];
    int data_count, arm_count;
    gen = cfg_model[conn][`VTR_CFG_GEN];
    req = req_model[conn];
    saved = posted[conn];
    data_count = expect_data.size();
    arm_count = expect_arm.size();
    snap_seen = 1'b0;
    snap_watch = conn;
    release_conn_now(conn);
    while (!snap_seen) @(posedge clk);
    req[`VTR_REQ_RNR_WAIT] = 1'b1;
    ctx_request(`VTR_CTX_OP_LOCK, `VTR_CTX_REC_REQ, conn, gen, '0, locked);
    ctx_request(`VTR_CTX_OP_WRITEBACK, `VTR_CTX_REC_REQ, conn, gen, 512'(req), locked);

    // The packet predicted at the release keeps its PSN and is not sent. Its
    // report, lookup and check went out before the lock, so it keeps its
    // charge.
    req_model[conn] = req;
    posted[conn] = saved;
    if (expect_data.size() > data_count) void'(expect_data.pop_back());
    if (expect_arm.size() > arm_count) void'(expect_arm.pop_back());
    wait_idle(20000);
    rnr_refused++;

    // End of the wait, as the ACK engine clears it
    set_mode(conn, cfg_model[conn][`VTR_CFG_RTX_MODE], 1'b0);
  endtask

  // ACK BETWEEN SNAPSHOT AND LOCK
  // The bench advances una under its own lock as soon as the builder's
  // requester snapshot of a packet that closes the window is taken, while
  // the packet's lookup is held back, so the ACK meets the record before the
  // packet's NEXT_PSN is written. Like the ACK engine, it wakes the
  // connection only when its locked record shows the window closed.
  int race_advance[CONN_COUNT];  // una advance applied after the next snapshot
  bit [`VTR_REQ_W-1:0] race_record[CONN_COUNT];  // record the ACK writes back
  int window_races = 0;

  task automatic ack_after_snapshot(input int conn, input int advance, output bit woken);
    bit [511:0] locked;
    bit [7:0] gen;
    int unsigned before_next;
    gen = cfg_model[conn][`VTR_CFG_GEN];
    before_next = req_model[conn][`VTR_REQ_NEXT_PSN];
    race_advance[conn] = advance;
    snap_seen = 1'b0;
    snap_watch = conn;
    release_conn_now(conn);
    while (!snap_seen) @(posedge clk);
    ctx_request(`VTR_CTX_OP_LOCK, `VTR_CTX_REC_REQ, conn, gen, '0, locked);
    if (locked[`VTR_REQ_NEXT_PSN] != before_next)
      fail($sformatf("conn %0d: the packet wrote back before the ACK's lock", conn));
    woken = ((locked[`VTR_REQ_NEXT_PSN] - locked[`VTR_REQ_UNA_PSN]) & 24'hFFFFFF) == 64;
    ctx_request(`VTR_CTX_OP_WRITEBACK, `VTR_CTX_REC_REQ, conn, gen, 512'(race_record[conn]),
                locked);
    race_advance[conn] = 0;
    wait_idle(20000);
    window_races++;
  endtask

  // WATCHDOG
  longint unsigned watchdog_limit = 400000;
  initial begin
    wait (cycle >= watchdog_limit);
    $display("FAIL watchdog expired at cycle %0d", cycle);
    $display("  segment entries %0d, ACK state %0d, slots used %0d, free beats %0d",
             dut.u_segment.entries_used_reg, dut.u_ack.lock_state_reg, dut.u_stage.slots_used_reg,
             dut.u_stage.free_beats_reg);
    $display("  queues: %0d releases, %0d reports, %0d data, %0d ACK frames, %0d reads",
             release_queue.size(), expect_report_conn.size(), expect_data.size(),
             expect_ack.size(), reads.size());
    $display("TEST FAILED");
    $finish;
  end

  // MAIN
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    $display("vtr_tx_builder_tb: test %s seed %0d", test_name, seed);
    repeat (4) @(posedge clk);

    // A release and an ACK request wait from the first cycle after reset
    release_queue.push_back(0);
    ackreq_conn_q.push_back(0);
    ackreq_gen_q.push_back(0);
    ackreq_syn_q.push_back(`VTR_SYN_OK);
    ackreq_psn_q.push_back(0);
    rst <= 1'b0;
    @(negedge clk);
    if (release_ready) fail("release taken before initialization");
    wait (ctx_init_done && init_done);
    // the release offered during initialization finds no connection
    repeat (40) @(posedge clk);
    for (int conn = 0; conn < conn_total; conn++) create_conn(conn);
    if (trace) $display("%0d connections created", cycle);

    case (test_name)
      "basic": begin
        run_traffic(3000, 6, 1'b1, 1'b0, 6);
        wait_idle(60000);
      end
      "retransmit": begin
        run_traffic(6000, 10, 1'b1, 1'b1, 4);
        wait_idle(60000);

        // Long messages and rare ACKs, so windows close and wait mode holds holes
        force_mtu  = `VTR_MTU_1K;
        ack_chance = 0;
        for (int conn = 0; conn < conn_total; conn++) begin
          create_conn(conn);
          for (int i = 0; i < 2; i++) begin
            work_t w;
            w = random_work(conn);
            w.read_response = 0;
            w.opcode = (i == 0) ? `VTR_SDESC_OP_WRITE : `VTR_SDESC_OP_SEND;
            w.length = 60000 + $urandom % 30000;
            w.lkey = 0;
            posted[conn].push_back(w);
          end
        end
        run_traffic(40000, 0, 1'b0, 1'b1, 1);
        wait_idle(60000);
      end
      "mtu": begin
        for (int mtu = 0; mtu < 3; mtu++) begin
          for (int ipv6 = 0; ipv6 < 2; ipv6++) begin
            force_mtu  = mtu;
            force_ipv6 = ipv6;
            for (int conn = 0; conn < conn_total; conn++) create_conn(conn);
            run_traffic(1000, 3, 1'b1, 1'b0, 3);
            wait_idle(60000);
          end
        end
      end
      "faults": begin
        run_traffic(500, 3, 1'b0, 1'b0, 4);
        wait_idle(60000);
        for (int conn = 0; conn < conn_total; conn++) begin
          work_t w;
          w = random_work(conn);
          if (w.length == 0) w.length = 100;
          if (conn % 4 == 0) begin
            w.lkey = FAULT_KEY;
          end else if (conn % 4 == 2) begin
            // A WRITE, so the item is checked whatever the random draw
            w.lkey = WALK_ERROR_KEY;
            w.read_response = 0;
            w.opcode = `VTR_SDESC_OP_WRITE;
          end else begin
            error_conn[conn] = 1;
          end
          posted[conn].push_back(w);
          w = random_work(conn);
          posted[conn].push_back(w);
        end
        run_traffic(1500, 0, 1'b0, 1'b0, 4);
        wait_idle(60000);
        if (faults_seen == 0) fail("no fault was raised");
        if (walk_faults_seen == 0) fail("no transmit check host error was raised");
        // Later packets of a connection whose read failed read without error
        // and are still dropped, with no further fault
        for (int conn = 0; conn < conn_total; conn++) begin
          if (error_conn[conn]) begin
            error_conn[conn] = 0;
            for (int i = 0; i < 2; i++) posted[conn].push_back(random_work(conn));
          end
        end
        run_traffic(1500, 0, 1'b0, 1'b0, 4);
        wait_idle(60000);
        if (frames_dropped < 4) fail("too few frames dropped after a read error");
      end
      "faulted": begin
        // Half the connections fault with a message in progress and more
        // posted. They must send nothing more, new message or retransmission.
        int sent_before[int];
        force_mtu = `VTR_MTU_1K;
        for (int conn = 0; conn < conn_total; conn++) begin
          work_t w;
          w = random_work(conn);
          w.read_response = 0;
          w.opcode = `VTR_SDESC_OP_WRITE;
          w.length = 20000;
          w.lkey = 0;
          posted[conn].push_back(w);
        end
        run_traffic(400, 0, 1'b0, 1'b0, 4);
        wait_idle(60000);
        for (int conn = 0; conn < conn_total; conn += 2) set_faulted(conn);
        run_traffic(3000, 3, 1'b0, 1'b1, 4);
        wait_idle(60000);
      end
      "reset": begin
        run_traffic(800, 6, 1'b1, 1'b1, 3);
        do_reset(3);
        release_queue.push_back(1);
        ackreq_conn_q.push_back(1);
        ackreq_gen_q.push_back(0);
        ackreq_syn_q.push_back(`VTR_SYN_OK);
        ackreq_psn_q.push_back(0);
        @(negedge clk);
        if (release_ready) fail("release taken during the initialization after reset");
        wait (ctx_init_done && init_done);
        repeat (40) @(posedge clk);
        for (int conn = 0; conn < conn_total; conn++) create_conn(conn);
        run_traffic(1500, 5, 1'b1, 1'b1, 4);
        wait_idle(60000);
      end
      "intake": begin
        // Bursts of eight releases of different connections, offered back to
        // back into an idle builder, must be taken one per cycle.
        int stalls;
        conn_total = 16;
        force_mtu = `VTR_MTU_1K;
        tready_percent = 100;
        host_latency_min = 20;
        host_latency_max = 60;
        back_to_back = 1;
        for (int conn = 0; conn < conn_total; conn++) begin
          create_conn(conn);
          for (int i = 0; i < 3; i++) begin
            work_t w;
            w = random_work(conn);
            w.read_response = 0;
            w.opcode = `VTR_SDESC_OP_WRITE;
            w.length = 4096;
            w.lkey = 0;
            posted[conn].push_back(w);
          end
        end
        stalls = 0;
        for (int round = 0; round < 12; round++) begin
          longint unsigned offered_before, taken_before;
          wait_idle(60000);
          repeat (4) @(posedge clk);
          offered_before = release_offered;
          taken_before   = releases_taken;
          for (int k = 0; k < 8; k++) release_conn_now((round * 8 + k) % conn_total);
          while (release_queue.size() != 0 || release_valid) @(posedge clk);
          repeat (2) @(posedge clk);
          $display("intake: round %0d took %0d releases in %0d cycles", round,
                   releases_taken - taken_before, release_offered - offered_before);
          stalls += (release_offered - offered_before) - (releases_taken - taken_before);
        end
        // Two releases of each connection in a row, which the pacer never
        // makes. The second must wait in the queue for the first's writeback.
        for (int round = 0; round < 4; round++) begin
          wait_idle(60000);
          repeat (4) @(posedge clk);
          for (int k = 0; k < 4; k++) begin
            release_conn_now(round * 4 + k);
            release_conn_now(round * 4 + k);
          end
          while (release_queue.size() != 0 || release_valid) @(posedge clk);
        end
        wait_idle(60000);
        back_to_back = 0;
        if (stalls != 0) fail($sformatf("%0d cycles with a release refused in the bursts", stalls));
        else $display("PASS intake: 96 releases in bursts of eight, one per cycle");
      end
      "backlog": begin
        // With the stream held off, packets keep being set up and reported
        // until staging and the packet queue are full.
        longint unsigned reports_before;
        longint unsigned releases_before;
        conn_total = 16;
        force_mtu = `VTR_MTU_1K;
        tready_percent = 100;
        host_latency_min = 20;
        host_latency_max = 60;
        for (int conn = 0; conn < conn_total; conn++) begin
          create_conn(conn);
          for (int i = 0; i < 2; i++) begin
            work_t w;
            w = random_work(conn);
            w.read_response = 0;
            w.opcode = `VTR_SDESC_OP_WRITE;
            w.length = 8192;
            w.lkey = 0;
            posted[conn].push_back(w);
          end
        end
        mac_stall = 1;
        repeat (4) @(posedge clk);
        reports_before  = reports_seen;
        releases_before = releases_taken;
        for (int step = 0; step < 6000; step++) begin
          for (int conn = 0; conn < conn_total; conn++) begin
            if (!busy[conn] && (posted[conn].size() != 0 || req_model[conn][`VTR_REQ_CUR_VALID]))
              release_conn_now(conn);
          end
          @(posedge clk);
        end
        $display("backlog: %0d releases taken and %0d reported with the stream held off",
                 releases_taken - releases_before, reports_seen - reports_before);
        if (data_frames != 0) fail("a frame left while tready was low");
        if (reports_seen - reports_before < 48)
          fail("fewer than 48 packets reported while the stream was held off");
        mac_stall = 0;
        fork
          begin
            bit pending;
            pending = 1;
            while (pending) begin
              pending = 0;
              for (int conn = 0; conn < conn_total; conn++) begin
                if (posted[conn].size() != 0 || req_model[conn][`VTR_REQ_CUR_VALID]) pending = 1;
                if (!busy[conn] && (posted[conn].size() != 0 ||
                                    req_model[conn][`VTR_REQ_CUR_VALID])) begin
                  if (((req_model[conn][`VTR_REQ_NEXT_PSN] - req_model[conn][`VTR_REQ_UNA_PSN]) &
                       24'hFFFFFF) > 48) begin
                    ack_update_all(conn);
                  end
                  release_conn_now(conn);
                end
              end
              @(posedge clk);
            end
          end
        join
        wait_idle(60000);
      end
      "rnr_lock": begin
        force_mtu = `VTR_MTU_1K;
        lookup_delay = 60;
        walk_one_in = 0;
        for (int conn = 0; conn < 4; conn++) begin
          create_conn(conn);
          for (int i = 0; i < 2; i++) begin
            work_t w;
            w = random_work(conn);
            w.read_response = 0;
            w.opcode = `VTR_SDESC_OP_WRITE;
            w.length = 4000 + $urandom % 5000;
            w.lkey = 0;
            posted[conn].push_back(w);
          end
        end
        for (int step = 0; step < 36; step++) begin
          int conn;
          conn = step % 4;
          if (!has_work(conn) || window_full(conn)) continue;
          if ($urandom % 2 == 0) begin
            rnr_after_snapshot(conn);
          end else begin
            release_conn_now(conn);
            wait_idle(20000);
          end
        end
        wait_idle(60000);
        $display("RESULT rnr_lock: %0d releases met an RNR wait set after the snapshot",
                 rnr_refused);
        if (rnr_refused == 0) fail("no RNR wait was set between a snapshot and its lock");
      end
      "window_race": begin
        // Four connections are filled to one packet short of the window, and
        // the ACK that opens it lands after the snapshot of the packet that
        // closes it. The connection must then be released again, as the pacer
        // releases only a connection whose report set more or that was woken.
        force_mtu = `VTR_MTU_1K;
        lookup_delay = 60;
        walk_one_in = 0;
        for (int conn = 0; conn < 4; conn++) begin
          create_conn(conn);
          for (int i = 0; i < 3; i++) begin
            work_t w;
            w = random_work(conn);
            // READ_RESPONSEs on the odd connections, as a responder sends them
            w.read_response = (conn % 2 == 1);
            w.opcode = w.read_response ? 8'd0 : `VTR_SDESC_OP_WRITE;
            w.length = 30000 + $urandom % 4000;
            w.lkey = 0;
            posted[conn].push_back(w);
          end
        end
        for (int round = 0; round < 2; round++) begin
          for (int conn = 0; conn < 4; conn++) begin
            bit woken;
            while (has_work(conn) && ((req_model[conn][`VTR_REQ_NEXT_PSN] -
                                       req_model[conn][`VTR_REQ_UNA_PSN]) & 24'hFFFFFF) < 63) begin
              release_conn_now(conn);
              while (busy[conn]) @(posedge clk);
            end
            wait_idle(20000);
            if (!has_work(conn)) continue;
            ack_after_snapshot(conn, 1 + $urandom % 8, woken);
            if (!woken && !last_more[conn] && has_work(conn) && !window_full(conn))
              fail($sformatf({"conn %0d has work and an open window, but its report cleared ",
                              "more and the ACK that opened the window woke nothing"}, conn));
          end
        end
        for (int conn = 0; conn < 4; conn++) begin
          while (has_work(conn)) begin
            if (window_full(conn)) ack_update_all(conn);
            release_conn_now(conn);
            while (busy[conn]) @(posedge clk);
          end
        end
        wait_idle(60000);
        $display("RESULT window_race: %0d ACKs met a window-closing packet between its snapshot and its lock",
                 window_races);
        if (window_races < 8) fail("too few ACKs between a snapshot and its lock");
      end
      "report_loop": begin
        // One connection released as a pacer would, again after its report
        // and no sooner than a departure interval after its last release,
        // while every transmit check waits for a page walk: 4 KiB frames
        // every 225 cycles (50 Gb/s) with walks of a 1 us host read, then
        // 1 KiB frames every 58 cycles (19.1 bytes a cycle) with walks of a
        // 20-cycle host read. Each report must come within the cycles that
        // leave the pacer its 24 cycles of notice at the second rate.
        int intervals[2];
        int mtus[2];
        int walk_mins[2];
        intervals = '{225, 58};
        mtus = '{`VTR_MTU_4K, `VTR_MTU_1K};
        walk_mins = '{340, 25};
        walk_one_in = 1;
        for (int phase = 0; phase < 2; phase++) begin
          longint unsigned last_release;
          longint unsigned reported_before;
          force_mtu = mtus[phase];
          walk_min = walk_mins[phase];
          walk_span = 40;
          create_conn(0);
          for (int i = 0; i < 12; i++) begin
            work_t w;
            w = random_work(0);
            w.read_response = 0;
            w.opcode = `VTR_SDESC_OP_WRITE;
            w.length = (phase == 0) ? 20000 : 5000;
            w.lkey = 0;
            posted[0].push_back(w);
          end
          report_latency_max = 0;
          last_release = 0;
          while (has_work(0) && !window_full(0)) begin
            reported_before = reports_seen;
            while (cycle < last_release + intervals[phase]) @(posedge clk);
            last_release = cycle;
            release_queue.push_back(0);
            while (reports_seen == reported_before) @(posedge clk);
          end
          wait_idle(60000);
          $display("RESULT report_loop: %0d-cycle interval, walks of %0d to %0d cycles, largest release to report %0d cycles",
                   intervals[phase], walk_min, walk_min + walk_span, report_latency_max);
          if (report_latency_max > intervals[1] - 24)
            fail($sformatf("a report came %0d cycles after its release, limit %0d",
                           report_latency_max, intervals[1] - 24));
        end
      end
      "absorb": begin
        // Every connection released back to back with the stream held off,
        // and again after each report. Staging, the packet queue and the
        // set-up entries fill, and the rest wait as taken releases, one per
        // connection, so none is refused.
        longint unsigned offered_before;
        longint unsigned taken_before;
        int released[CONN_COUNT];
        conn_total = CONN_COUNT;
        force_mtu = `VTR_MTU_1K;
        tready_percent = 100;
        host_latency_min = 20;
        host_latency_max = 60;
        back_to_back = 1;
        for (int conn = 0; conn < conn_total; conn++) begin
          work_t w;
          create_conn(conn);
          w = random_work(conn);
          w.read_response = 0;
          w.opcode = `VTR_SDESC_OP_WRITE;
          w.length = 4096;
          w.lkey = 0;
          posted[conn].push_back(w);
          released[conn] = 0;
        end
        mac_stall = 1;
        repeat (4) @(posedge clk);
        offered_before = release_offered;
        taken_before   = releases_taken;
        for (int step = 0; step < 4000; step++) begin
          for (int conn = 0; conn < conn_total; conn++) begin
            if (!busy[conn] && released[conn] < 4) begin
              release_conn_now(conn);
              released[conn]++;
            end
          end
          @(posedge clk);
        end
        while (release_queue.size() != 0 || release_valid) @(posedge clk);
        $display("absorb: %0d releases taken in %0d offered cycles with the stream held off, %0d frames sent",
                 releases_taken - taken_before, release_offered - offered_before, data_frames);
        if (data_frames != 0) fail("a frame left while tready was low");
        if (releases_taken - taken_before < conn_total + 32)
          fail($sformatf("only %0d releases taken behind the held stream", releases_taken - taken_before));
        if (release_offered - offered_before != releases_taken - taken_before)
          fail($sformatf("%0d cycles with a release refused",
                         (release_offered - offered_before) - (releases_taken - taken_before)));
        repeat (200) @(posedge clk);
        mac_stall = 0;
        back_to_back = 0;
        wait_idle(200000);
        if (expect_data.size() != 0) fail("frames still expected after the stream was released");
        else $display("PASS absorb: every release taken in the cycle offered behind a held stream");
      end
      "stopped": begin
        // Packets written back and queued behind a held stream, then half
        // the connections moved to error. Their queued frames must not leave.
        conn_total = 16;
        force_mtu = `VTR_MTU_1K;
        tready_percent = 100;
        host_latency_min = 20;
        host_latency_max = 60;
        for (int conn = 0; conn < conn_total; conn++) begin
          create_conn(conn);
          for (int i = 0; i < 2; i++) begin
            work_t w;
            w = random_work(conn);
            w.read_response = 0;
            w.opcode = `VTR_SDESC_OP_WRITE;
            w.length = 8192;
            w.lkey = 0;
            posted[conn].push_back(w);
          end
        end
        mac_stall = 1;
        repeat (4) @(posedge clk);
        for (int step = 0; step < 3000; step++) begin
          for (int conn = 0; conn < conn_total; conn++) begin
            if (!busy[conn] && releases_taken + release_queue.size() < 44 &&
                (posted[conn].size() != 0 || req_model[conn][`VTR_REQ_CUR_VALID]))
              release_conn_now(conn);
          end
          @(posedge clk);
        end
        if (expect_report_conn.size() != 0) fail("releases still unreported with the stream held");
        for (int conn = 0; conn < conn_total; conn += 2) stop_connection(conn);
        $display("stopped: %0d queued frames of stopped connections to drop", frames_stopped);
        if (frames_stopped < 8) fail("too few frames queued for the stopped connections");
        repeat (20) @(posedge clk);
        mac_stall = 0;
        wait_idle(60000);
      end
      "stream": begin
        // 1 KiB frames from eight connections with a fast host. Idle stream
        // cycles while the next packet is staged and summed are counted.
        longint unsigned cycles;
        longint unsigned gaps;
        int measured;
        real frame_rate;
        conn_total = 8;
        force_mtu = `VTR_MTU_1K;
        tready_percent = 100;
        host_latency_min = 30;
        host_latency_max = 60;
        host_full_rate = 1;
        for (int conn = 0; conn < conn_total; conn++) begin
          force_ipv6 = 0;
          create_conn(conn);
          for (int i = 0; i < 2; i++) begin
            work_t w;
            w = random_work(conn);
            w.read_response = 0;
            w.opcode = `VTR_SDESC_OP_WRITE;
            w.length = 65536;
            w.lkey = 0;
            posted[conn].push_back(w);
          end
        end
        releases_taken = 0;
        fork
          begin
            bit pending;
            pending = 1;
            while (pending) begin
              pending = 0;
              for (int conn = 0; conn < conn_total; conn++) begin
                if (posted[conn].size() != 0 || req_model[conn][`VTR_REQ_CUR_VALID]) pending = 1;
                if (!busy[conn] && (posted[conn].size() != 0 ||
                                    req_model[conn][`VTR_REQ_CUR_VALID])) begin
                  if (((req_model[conn][`VTR_REQ_NEXT_PSN] - req_model[conn][`VTR_REQ_UNA_PSN]) &
                       24'hFFFFFF) > 48) begin
                    ack_update_all(conn);
                  end
                  release_conn_now(conn);
                end
              end
              if (data_starts.size() == 32) idle_watch = 1;
              if (data_starts.size() == 992) idle_watch = 0;
              @(posedge clk);
            end
          end
        join
        wait_idle(60000);
        idle_watch = 0;
        // Frames 32 to 991, away from the start and the drain
        gaps = 0;
        measured = 0;
        for (int i = 32; i < 991 && i + 1 < data_starts.size(); i++) begin
          gaps += data_starts[i+1] - data_starts[i] - data_beats[i];
          measured++;
        end
        cycles = data_starts[32+measured] - data_starts[32];
        frame_rate = real'(measured) / real'(cycles);
        $display("stream: %0d frames of %0d beats in %0d cycles, %0d idle cycles between them",
                 measured, data_beats[32], cycles, gaps);
        $display("stream: %0.2f cycles per frame, %0.1f Gb/s of frames, %0d releases",
                 1.0 / frame_rate, frame_rate * 1118.0 * 8.0 * 0.333, releases_taken);
        $display("stream: %0d idle cycles of %0d with the next packet summed or queued",
                 idle_ready_cycles, idle_watch_cycles);
        if (idle_ready_cycles != 0)
          fail($sformatf("stream idle for %0d cycles while a summed packet waited",
                         idle_ready_cycles));
        else $display("PASS stream: 1 KiB frames back to back whenever staged in time");
      end
      "ack_rate": begin
        // One ACK or NAK request for each of 32 connections, queued while
        // held and then offered as fast as the driver can. Frames 4 to 31
        // are timed at their first beats against the receive path's budget
        // of one packet every 6 cycles.
        longint unsigned cycles;
        real per_frame;
        conn_total = 32;
        tready_percent = 100;
        for (int conn = 0; conn < conn_total; conn++) create_conn(conn);
        ackreq_hold = 1'b1;
        for (int conn = 0; conn < conn_total; conn++) request_ack(conn, 1'b0);
        ack_starts.delete();
        ackreq_hold = 1'b0;
        wait_idle(20000);
        if (ack_starts.size() != conn_total) begin
          fail($sformatf("ack_rate: %0d ACK frames for %0d requests", ack_starts.size(),
                         conn_total));
        end else begin
          cycles = ack_starts[conn_total-1] - ack_starts[3];
          per_frame = real'(cycles) / real'(conn_total - 4);
          $display("MEASURE tx_builder_ack_rate: %0d ACK frames in %0d cycles, %0.2f cycles per frame (target 6)",
                   conn_total - 4, cycles, per_frame);
          if (per_frame > 6.0)
            fail($sformatf("ack_rate: one ACK frame every %0.2f cycles, where one every 6 is due",
                           per_frame));
          else $display("PASS ack_rate: ACK frames at the receive path's rate");
        end
      end
      "small": begin
        // 64-byte WRITEs, one message per packet, on 32 connections that are
        // released whenever they are free, with a fast host, translations
        // that all hit and the stream always ready. Frames 64 to 447 are
        // timed at their first beats.
        longint unsigned cycles;
        int measured;
        real per_frame;
        conn_total = 32;
        force_mtu = `VTR_MTU_1K;
        tready_percent = 100;
        host_latency_min = 30;
        host_latency_max = 60;
        host_full_rate = 1;
        walk_one_in = 0;
        for (int conn = 0; conn < conn_total; conn++) begin
          force_ipv6 = 0;
          create_conn(conn);
          for (int i = 0; i < 16; i++) begin
            work_t w;
            w = random_work(conn);
            w.read_response = 0;
            w.opcode = `VTR_SDESC_OP_WRITE;
            w.length = 64;
            w.laddr[5:0] = 6'd0;
            w.lkey = 0;
            posted[conn].push_back(w);
          end
        end
        releases_taken = 0;
        fork
          begin
            bit pending;
            pending = 1;
            while (pending) begin
              pending = 0;
              for (int conn = 0; conn < conn_total; conn++) begin
                if (posted[conn].size() != 0) pending = 1;
                if (!busy[conn] && posted[conn].size() != 0) begin
                  if (((req_model[conn][`VTR_REQ_NEXT_PSN] - req_model[conn][`VTR_REQ_UNA_PSN]) &
                       24'hFFFFFF) > 48) begin
                    ack_update_all(conn);
                  end
                  release_conn_now(conn);
                end
              end
              @(posedge clk);
            end
          end
        join
        wait_idle(60000);
        measured = 0;
        if (data_starts.size() > 448) begin
          measured = 384;
          cycles   = data_starts[448] - data_starts[64];
        end
        if (measured == 0) begin
          fail($sformatf("small: only %0d data frames", data_starts.size()));
        end else begin
          per_frame = real'(cycles) / real'(measured);
          $display("MEASURE tx_builder_small: %0d frames of %0d beats in %0d cycles, %0.2f cycles per frame (stream limit %0d), %0d releases",
                   measured, data_beats[64], cycles, per_frame, data_beats[64], releases_taken);
          if (per_frame > 1.05 * real'(data_beats[64]))
            fail($sformatf("small: %0.2f cycles per 64-byte frame, the stream takes one every %0d",
                           per_frame, data_beats[64]));
          else $display("PASS small: 64-byte frames at the stream's rate");
        end
      end
      "throughput": begin
        longint unsigned cycles;
        real rate;
        conn_total = 4;
        force_mtu = `VTR_MTU_4K;
        tready_percent = 90;
        host_latency_min = 333;
        host_latency_max = 400;
        for (int conn = 0; conn < conn_total; conn++) begin
          force_ipv6 = conn % 2;
          create_conn(conn);
          for (int i = 0; i < 4; i++) begin
            work_t w;
            w = random_work(conn);
            w.read_response = 0;
            w.opcode = `VTR_SDESC_OP_WRITE;
            w.length = 65536;
            w.lkey = 0;
            posted[conn].push_back(w);
          end
        end
        first_data_cycle   = 0;
        payload_bytes_sent = 0;
        fork
          begin
            while (posted[0].size() + posted[1].size() + posted[2].size() + posted[3].size() != 0 ||
                   req_model[0][`VTR_REQ_CUR_VALID] || req_model[1][`VTR_REQ_CUR_VALID] ||
                   req_model[2][`VTR_REQ_CUR_VALID] || req_model[3][`VTR_REQ_CUR_VALID]) begin
              for (int conn = 0; conn < conn_total; conn++) begin
                if (!busy[conn]) begin
                  if (((req_model[conn][`VTR_REQ_NEXT_PSN] - req_model[conn][`VTR_REQ_UNA_PSN]) &
                       24'hFFFFFF) > 48) begin
                    ack_update_all(conn);
                  end
                  release_conn_now(conn);
                end
              end
              @(posedge clk);
            end
          end
        join
        wait_idle(60000);
        cycles = last_data_cycle - first_data_cycle;
        rate   = (cycles == 0) ? 0.0 : real'(payload_bytes_sent) / real'(cycles);
        $display("throughput: %0d payload bytes in %0d cycles, %0.2f bytes per cycle, %0.1f Gb/s",
                 payload_bytes_sent, cycles, rate, rate * 8.0 * 0.333);
        $display("throughput: host reads in flight at most %0d", max_reads);
        if (rate * 8.0 * 0.333 < 100.0) fail("payload throughput below 100 Gb/s");
        else $display("PASS throughput at or above 100 Gb/s");
      end
      default: fail({"unknown test ", test_name});
    endcase

    compare_records();
    check_stats();
    if (max_ack_run > 4) fail($sformatf("%0d ACK frames in a row while data waited", max_ack_run));
    $display(
        "summary: %0d data frames, %0d retransmissions, %0d ACK frames, %0d checks, %0d errors",
        data_frames, retransmissions, ack_frames, checks, errors);
    $display("summary: %0d releases with the window closed, %0d with a hole held back by wait mode",
             window_closed, holes_waiting);
    $display("summary: %0d faults, %0d frames dropped after a read error", faults_seen,
             frames_dropped);
    if (errors == 0 && checks > 0 && (data_frames > 0 || ack_frames > 0)) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  // Cumulative ACK of everything sent, used by the throughput run
  task automatic ack_update_all(input int conn);
    bit [`VTR_REQ_W-1:0] req;
    bit [511:0] locked;
    bit [7:0] gen;
    req = req_model[conn];
    gen = cfg_model[conn][`VTR_CFG_GEN];
    req[`VTR_REQ_UNA_PSN] = req[`VTR_REQ_NEXT_PSN];
    req[`VTR_REQ_MSG_START] = '0;
    req[`VTR_REQ_HOLES] = '0;
    req[`VTR_REQ_RETRANSMITTED] = '0;
    req[`VTR_REQ_UNA_MSG_SEQ] = req[`VTR_REQ_TX_MSG_SEQ] - (req[`VTR_REQ_CUR_VALID] ? 1 : 0);
    ctx_request(`VTR_CTX_OP_LOCK, `VTR_CTX_REC_REQ, conn, gen, '0, locked);
    ctx_request(`VTR_CTX_OP_WRITEBACK, `VTR_CTX_REC_REQ, conn, gen, 512'(req), locked);
    req_model[conn] = req;
  endtask

endmodule
