// Unit testbench for the receive parser, with its own frame builder and receive model.
`timescale 1ns / 1ps
`include "vtr_defs.vh"

module vtr_rx_parser_tb;

  // SIZES
  localparam int CONN_COUNT = 64;
  localparam int FRAME_SLOTS = 256;
  localparam int INGRESS_BEATS = 512;
  localparam int MAX_BEATS = 66;
  localparam int ADDR_W = 9;
  localparam int BUCKETS = CONN_COUNT / 4;
  localparam int WATCHDOG_CYCLES = 400000;

  localparam bit [47:0] LOCAL_MAC = 48'h02_11_22_33_44_55;
  localparam bit [31:0] LOCAL_IP4 = 32'h0A00_0001;
  localparam bit [127:0] LOCAL_IP6 = 128'hFD00_0000_0000_0000_0000_0000_0000_0001;

  // Drop causes
  localparam int D_MAC_ERROR = 0, D_ETHERTYPE = 1, D_DST_MAC = 2, D_IP_HEADER = 3;
  localparam int D_IP_CSUM = 4, D_DST_IP = 5, D_UDP_PORT = 6, D_UDP_CSUM = 7, D_LENGTH = 8;
  localparam int D_CRC = 9, D_OPCODE = 10, D_UNKNOWN = 11, D_SRC = 12, D_NOT_READY = 13;
  localparam int D_WINDOW = 14, D_DUPLICATE = 15, D_OVERFLOW = 20;

  // CLOCK, RESET, SEED
  logic clk = 1'b0;
  logic rst = 1'b1;
  int unsigned seed;
  string test_name;
  int errors = 0;
  longint unsigned cycle = 0;

  always #1.5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    void'($urandom(seed));
  end

  // DUT PORTS
  logic [511:0] rx_tdata;
  logic [ 63:0] rx_tkeep;
  logic rx_tlast, rx_tuser, rx_tvalid, rx_tready;
  logic init_done;
  logic cfg_enable;
  logic [15:0] cfg_udp_port;
  logic [47:0] local_mac;
  logic [31:0] local_ip4;
  logic [127:0] local_ip6;
  logic cmd_valid, cmd_ready, cmd_done_valid;
  logic [1:0] cmd_op, cmd_status;
  logic [11:0] cmd_index;
  logic [ 7:0] cmd_gen;
  logic [23:0] cmd_data;
  logic ctx_req_valid, ctx_req_ready;
  logic [1:0] ctx_req_op, ctx_req_rec;
  logic [11:0] ctx_req_conn;
  logic [ 7:0] ctx_req_gen;
  logic ctx_rsp_valid, ctx_rsp_ready, ctx_rsp_mismatch;
  logic [511:0] ctx_rsp_data;
  logic hint_valid, hint_ready;
  logic [11:0] hint_conn;
  logic [ 7:0] hint_gen;
  logic [31:0] hint_key;
  logic [63:0] hint_vaddr;
  logic [12:0] hint_len;
  logic pkt_valid, pkt_ready;
  logic [11:0] pkt_conn;
  logic [7:0] pkt_gen, pkt_opcode, pkt_flags;
  logic [23:0] pkt_psn;
  logic [31:0] pkt_msg_id, pkt_offset, pkt_msg_len, pkt_key, pkt_sink_key;
  logic [63:0] pkt_vaddr, pkt_sink_vaddr;
  logic pkt_read_unmatched;
  logic pkt_ecn_ce;
  logic [12:0] pkt_payload_len;
  logic [ADDR_W-1:0] pkt_payload_beat;
  logic [5:0] pkt_payload_byte;
  logic [6:0] pkt_frame_beats;
  logic ack_valid, ack_ready;
  logic [11:0] ack_conn;
  logic [7:0] ack_gen, ack_syndrome, ack_flags;
  logic [23:0] ack_psn, ack_nak_psn, ack_sack_base;
  logic [63:0] ack_sack_map;
  logic rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [511:0] rd_data;
  logic free_valid, free_ready;
  logic [6:0] free_beats;
  logic drop_valid;
  logic [4:0] drop_cause;
  logic frame_valid;
  logic [16:0] frame_bytes;

  vtr_rx_parser #(
      .CONN_COUNT (CONN_COUNT),
      .FRAME_SLOTS(FRAME_SLOTS)
  ) dut (
      .clk                 (clk),
      .rst                 (rst),
      .init_done           (init_done),
      .s_axis_rx_tdata     (rx_tdata),
      .s_axis_rx_tkeep     (rx_tkeep),
      .s_axis_rx_tlast     (rx_tlast),
      .s_axis_rx_tuser     (rx_tuser),
      .s_axis_rx_tvalid    (rx_tvalid),
      .s_axis_rx_tready    (rx_tready),
      .cfg_enable          (cfg_enable),
      .cfg_local_mac       (local_mac),
      .cfg_local_ip4       (local_ip4),
      .cfg_local_ip6       (local_ip6),
      .cfg_udp_port        (cfg_udp_port),
      .s_cmd_valid         (cmd_valid),
      .s_cmd_ready         (cmd_ready),
      .s_cmd_op            (cmd_op),
      .s_cmd_index         (cmd_index),
      .s_cmd_gen           (cmd_gen),
      .s_cmd_data          (cmd_data),
      .m_cmd_done_valid    (cmd_done_valid),
      .m_cmd_status        (cmd_status),
      .m_ctx_req_valid     (ctx_req_valid),
      .m_ctx_req_ready     (ctx_req_ready),
      .m_ctx_req_op        (ctx_req_op),
      .m_ctx_req_rec       (ctx_req_rec),
      .m_ctx_req_conn      (ctx_req_conn),
      .m_ctx_req_gen       (ctx_req_gen),
      .s_ctx_rsp_valid     (ctx_rsp_valid),
      .s_ctx_rsp_ready     (ctx_rsp_ready),
      .s_ctx_rsp_data      (ctx_rsp_data),
      .s_ctx_rsp_mismatch  (ctx_rsp_mismatch),
      .m_xlat_hint_valid   (hint_valid),
      .m_xlat_hint_ready   (hint_ready),
      .m_xlat_hint_conn    (hint_conn),
      .m_xlat_hint_gen     (hint_gen),
      .m_xlat_hint_key     (hint_key),
      .m_xlat_hint_vaddr   (hint_vaddr),
      .m_xlat_hint_len     (hint_len),
      .m_pkt_valid         (pkt_valid),
      .m_pkt_ready         (pkt_ready),
      .m_pkt_conn          (pkt_conn),
      .m_pkt_gen           (pkt_gen),
      .m_pkt_opcode        (pkt_opcode),
      .m_pkt_flags         (pkt_flags),
      .m_pkt_psn           (pkt_psn),
      .m_pkt_msg_id        (pkt_msg_id),
      .m_pkt_offset        (pkt_offset),
      .m_pkt_msg_len       (pkt_msg_len),
      .m_pkt_key           (pkt_key),
      .m_pkt_vaddr         (pkt_vaddr),
      .m_pkt_ecn_ce        (pkt_ecn_ce),
      .m_pkt_payload_len   (pkt_payload_len),
      .m_pkt_payload_beat  (pkt_payload_beat),
      .m_pkt_payload_byte  (pkt_payload_byte),
      .m_pkt_frame_beats   (pkt_frame_beats),
      .m_pkt_sink_key      (pkt_sink_key),
      .m_pkt_sink_vaddr    (pkt_sink_vaddr),
      .m_pkt_read_unmatched(pkt_read_unmatched),
      .m_ack_in_valid      (ack_valid),
      .m_ack_in_ready      (ack_ready),
      .m_ack_in_conn       (ack_conn),
      .m_ack_in_gen        (ack_gen),
      .m_ack_in_psn        (ack_psn),
      .m_ack_in_syndrome   (ack_syndrome),
      .m_ack_in_flags      (ack_flags),
      .m_ack_in_nak_psn    (ack_nak_psn),
      .m_ack_in_sack_base  (ack_sack_base),
      .m_ack_in_sack_map   (ack_sack_map),
      .ingress_rd_en       (rd_en),
      .ingress_rd_addr     (rd_addr),
      .ingress_rd_data     (rd_data),
      .s_ingress_free_valid(free_valid),
      .s_ingress_free_ready(free_ready),
      .s_ingress_free_beats(free_beats),
      .m_drop_valid        (drop_valid),
      .m_drop_cause        (drop_cause),
      .m_rx_frame_valid    (frame_valid),
      .m_rx_frame_bytes    (frame_bytes)
  );

  // BACKPRESSURE KNOBS, percent of cycles ready
  int pkt_ready_pct = 100;
  int ack_ready_pct = 100;
  int hint_ready_pct = 100;
  int ctx_ready_pct = 100;
  int ctx_latency_max = 3;
  int free_delay_max = 0;
  int gap_max = 0;
  bit hold_frees = 0;

  function automatic bit chance(int pct);
    /*verilator no_inline_task*/
    return ($urandom_range(99) < pct);
  endfunction

  // CONTEXT MODEL
  typedef struct {
    bit [1:0] state;
    bit [7:0] gen;
    bit ipv6;
    bit [127:0] remote_ip;
    bit [15:0] read_next;  // requester record: next read sequence
    bit [15:0] read_done;  // and reads completed
    bit [23:0] una;  // oldest unacknowledged PSN
    bit [23:0] next_psn;
  } cfg_t;

  cfg_t cfg_table[CONN_COUNT];

  // Hash model: number -> {index, gen}
  bit [19:0] hash_model[bit [23:0]];

  int bucket_count[BUCKETS];

  function automatic int bucket_fill(bit [23:0] number);
    return bucket_count[number%BUCKETS];
  endfunction

  // CRC-32 AND CHECKSUMS
  function automatic bit [31:0] crc32(const ref byte unsigned bytes[$], input int first,
                                      input int last);
    /*verilator no_inline_task*/
    bit [31:0] crc = 32'hFFFFFFFF;
    for (int i = first; i < last; i++) begin
      crc ^= bytes[i];
      for (int k = 0; k < 8; k++) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB88320) : (crc >> 1);
    end
    return ~crc;
  endfunction

  function automatic bit [15:0] fold16(input longint unsigned sum);
    /*verilator no_inline_task*/
    while (sum >> 16) sum = (sum & 64'hFFFF) + (sum >> 16);
    return sum[15:0];
  endfunction

  // FRAME
  class Frame;
    byte unsigned bytes[$];  // frame bytes as sent
    bit [63:0] keeps[$];  // tkeep per beat
    bit tuser;
    int beats;
  endclass

  // Specification of a frame to build
  typedef struct {
    bit ipv6;
    bit [1:0] ecn;
    bit [7:0] opcode, flags, syndrome;
    bit [23:0] number, psn, sack_base;
    bit [31:0] msg_id, offset, msg_len, key;
    bit [63:0] vaddr, sack_map;
    int payload_len;
    bit [127:0] src_ip;
    bit v4_zero_csum;
  } spec_t;

  function automatic void put_be(ref byte unsigned bytes[$], input int at,
                                 input longint unsigned value, input int count);
    /*verilator no_inline_task*/
    for (int k = 0; k < count; k++) bytes[at+k] = (value >> (8 * (count - 1 - k))) & 8'hFF;
  endfunction

  function automatic Frame build(spec_t s);
    /*verilator no_inline_task*/
    Frame f = new();
    int ip_hdr = s.ipv6 ? 40 : 20;
    int th = 14 + ip_hdr + 8;
    int total = th + 48 + s.payload_len + 4;
    int udp = 14 + ip_hdr;
    int udp_len = total - udp;
    bit [31:0] crc;
    longint unsigned sum;
    for (int i = 0; i < total; i++) f.bytes.push_back(8'h00);
    put_be(f.bytes, 0, LOCAL_MAC, 6);
    put_be(f.bytes, 6, 48'h02_AA_BB_CC_DD_EE, 6);
    if (s.ipv6) begin
      put_be(f.bytes, 12, 16'h86DD, 2);
      f.bytes[14] = 8'h60;
      f.bytes[15] = {2'b00, s.ecn, 4'h0};
      put_be(f.bytes, 18, udp_len, 2);
      f.bytes[20] = 17;
      f.bytes[21] = 64;
      put_be(f.bytes, 22, s.src_ip[127:64], 8);
      put_be(f.bytes, 30, s.src_ip[63:0], 8);
      put_be(f.bytes, 38, LOCAL_IP6[127:64], 8);
      put_be(f.bytes, 46, LOCAL_IP6[63:0], 8);
    end else begin
      put_be(f.bytes, 12, 16'h0800, 2);
      f.bytes[14] = 8'h45;
      f.bytes[15] = {6'd0, s.ecn};
      put_be(f.bytes, 16, total - 14, 2);
      put_be(f.bytes, 20, 16'h4000, 2);
      f.bytes[22] = 64;
      f.bytes[23] = 17;
      put_be(f.bytes, 26, s.src_ip[31:0], 4);
      put_be(f.bytes, 30, LOCAL_IP4, 4);
      sum = 0;
      for (int i = 14; i < 34; i += 2) sum += {f.bytes[i], f.bytes[i+1]};
      put_be(f.bytes, 24, ~fold16(sum), 2);
    end
    put_be(f.bytes, udp, 16'hC000 + s.number[7:0], 2);
    put_be(f.bytes, udp + 2, cfg_udp_port, 2);
    put_be(f.bytes, udp + 4, udp_len, 2);
    f.bytes[th]   = s.opcode;
    f.bytes[th+1] = s.flags;
    f.bytes[th+2] = s.syndrome;
    put_be(f.bytes, th + 5, s.number, 3);
    put_be(f.bytes, th + 9, s.psn, 3);
    put_be(f.bytes, th + 12, s.msg_id, 4);
    put_be(f.bytes, th + 16, s.offset, 4);
    put_be(f.bytes, th + 20, s.msg_len, 4);
    put_be(f.bytes, th + 24, s.key, 4);
    put_be(f.bytes, th + 28, s.vaddr, 8);
    put_be(f.bytes, th + 37, s.sack_base, 3);
    put_be(f.bytes, th + 40, s.sack_map, 8);
    for (int i = 0; i < s.payload_len; i++) f.bytes[th+48+i] = $urandom_range(255);
    crc = crc32(f.bytes, th, total - 4);
    for (int k = 0; k < 4; k++) f.bytes[total-4+k] = (crc >> (8 * k)) & 8'hFF;
    if (s.ipv6 || !s.v4_zero_csum) begin
      sum = 17 + udp_len;
      for (int i = (s.ipv6 ? 22 : 26); i < total; i += 2)
      sum += {f.bytes[i], (i + 1 < total) ? f.bytes[i+1] : 8'h00};
      put_be(f.bytes, udp + 6, ~fold16(sum), 2);
      if ({f.bytes[udp+6], f.bytes[udp+7]} == 16'h0000) put_be(f.bytes, udp + 6, 16'hFFFF, 2);
    end
    f.tuser = 1'b0;
    set_keeps(f);
    return f;
  endfunction

  function automatic void set_keeps(Frame f);
    /*verilator no_inline_task*/
    int n = f.bytes.size();
    f.beats = (n + 63) / 64;
    f.keeps.delete();
    for (int b = 0; b < f.beats; b++) begin
      int rem = n - 64 * b;
      f.keeps.push_back(rem >= 64 ? {64{1'b1}} : ((64'd1 << rem) - 1));
    end
  endfunction

  // RECEIVE MODEL
  // Written from the receive checks of the specification. Bytes whose tkeep
  // bit is clear, and bytes past the last beat, read as zero.
  typedef struct {
    int kind;  // 0 drop, 1 packet, 2 ACK
    int cause;
    bit [11:0] conn;
    bit [7:0] gen, opcode, flags, syndrome;
    bit [23:0] psn, nak_psn, sack_base;
    bit [31:0] msg_id, offset, msg_len, key, sink_key;
    bit [63:0] vaddr, sink_vaddr, sack_map;
    bit ecn_ce;
    bit read_unmatched;
    int payload_len, payload_beat, payload_byte, frame_beats;
    byte unsigned payload[$];
  } expect_t;

  int model_wr_ptr = 0;

  // Receive configuration that the model checks against
  typedef struct {
    bit [47:0] mac;
    bit [31:0] ip4;
    bit [127:0] ip6;
    bit [15:0] udp_port;
    bit enable;
  } station_t;

  typedef struct {
    bit [11:0] conn;
    bit [7:0] gen;
    bit [31:0] key;
    bit [63:0] vaddr;
    int len;
  } hint_t;

  function automatic int mbyte(Frame f, int i);
    /*verilator no_inline_task*/
    int b = i / 64;
    if (b >= f.beats) return 0;
    return f.keeps[b][i%64] ? f.bytes[i] : 0;
  endfunction

  function automatic longint unsigned mbe(Frame f, int at, int count);
    /*verilator no_inline_task*/
    longint unsigned v = 0;
    for (int k = 0; k < count; k++) v = (v << 8) | mbyte(f, at + k);
    return v;
  endfunction

  // The model's state comes in as arguments, so the simulator compiles one
  // copy of it rather than one per call site.
  function automatic expect_t predict(Frame f, station_t st,
                                      const ref bit [19:0] hashes[bit [23:0]],
                                      const ref cfg_t cfgs[CONN_COUNT], ref int wr_ptr);
    /*verilator no_inline_task*/
    expect_t e;
    int cause = -1;
    bit keep_bad = 0;
    int n, last_count;
    bit [15:0] etype;
    bit v6, v4;
    int th, overhead, udp;
    bit [127:0] src, dst;
    longint unsigned sum;
    bit [15:0] udp_len, ip_len, ucsum;
    bit [31:0] crc;
    byte unsigned raw[$];
    int stored;

    // Stream format and length
    for (int b = 0; b < f.beats - 1; b++) if (f.keeps[b] != {64{1'b1}}) keep_bad = 1;
    last_count = 0;
    for (int k = 0; k < 64; k++) if (f.keeps[f.beats-1][k]) last_count = k + 1;
    for (int k = 0; k < last_count; k++) if (!f.keeps[f.beats-1][k]) keep_bad = 1;
    if (last_count == 0) keep_bad = 1;
    n = 64 * (f.beats - 1) + last_count;
    stored = (f.beats > MAX_BEATS) ? MAX_BEATS : f.beats;
    e.frame_beats = stored;
    e.payload_beat = (wr_ptr + 1) % INGRESS_BEATS;

    etype = mbe(f, 12, 2);
    v4 = (etype == 16'h0800);
    v6 = (etype == 16'h86DD);
    th = v6 ? 62 : 42;
    overhead = v6 ? 114 : 94;
    udp = v6 ? 54 : 34;
    udp_len = mbe(f, udp + 4, 2);
    ucsum = mbe(f, udp + 6, 2);
    ip_len = v6 ? mbe(f, 18, 2) : mbe(f, 16, 2);
    if (v6) begin
      src = {mbe(f, 22, 8), mbe(f, 30, 8)};
      dst = {mbe(f, 38, 8), mbe(f, 46, 8)};
    end else begin
      src = mbe(f, 26, 4);
      dst = mbe(f, 30, 4);
    end

    if (f.tuser) cause = D_MAC_ERROR;
    else if (!v4 && !v6) cause = D_ETHERTYPE;
    else if (mbe(f, 0, 6) != st.mac) cause = D_DST_MAC;
    else if (v6 ? ((mbyte(
            f, 14
        ) >> 4) != 6 || mbyte(
            f, 20
        ) != 17) : (mbyte(
            f, 14
        ) != 8'h45 || (mbe(
            f, 20, 2
        ) & 16'h3FFF) != 0 || mbyte(
            f, 23
        ) != 17))
      cause = D_IP_HEADER;
    else if (!v6 && ip4_csum_bad(f)) cause = D_IP_CSUM;
    else if (v6 ? (dst != st.ip6) : (dst[31:0] != st.ip4)) cause = D_DST_IP;
    else if (mbe(f, udp + 2, 2) != st.udp_port) cause = D_UDP_PORT;
    else if ((v6 && ucsum == 0) || ((v6 || ucsum != 0) && udp_sum_bad(f, v6, udp_len)))
      cause = D_UDP_CSUM;
    else if (keep_bad || n < overhead || n != (v6 ? ip_len + 54 : ip_len + 14) ||
             udp_len != (v6 ? ip_len : ip_len - 16'd20) ||
             (mbyte(
            f, th
        ) == 3 && n != overhead + 16) || (mbyte(
            f, th
        ) == 5 && n != overhead))
      cause = D_LENGTH;
    else begin
      for (int i = 0; i < f.bytes.size(); i++) raw.push_back(f.bytes[i]);
      crc = crc32(raw, th, n);
      if (crc != 32'h2144DF1C) cause = D_CRC;
      else if (mbyte(f, th) < 1 || mbyte(f, th) > 5) cause = D_OPCODE;
    end

    if (cause < 0) begin
      bit [23:0] number = mbe(f, th + 5, 3);
      if (!hashes.exists(number)) cause = D_UNKNOWN;
      else begin
        bit [11:0] index = hashes[number][19:8];
        bit [ 7:0] gen = hashes[number][7:0];
        e.conn = index;
        e.gen  = gen;
        if (cfgs[index].gen != gen) cause = D_NOT_READY;
        else if (cfgs[index].ipv6 != v6 ||
                 (v6 ? cfgs[index].remote_ip != src :
                       cfgs[index].remote_ip[31:0] != src[31:0]))
          cause = D_SRC;
        else if (cfgs[index].state != `VTR_CS_READY || !st.enable) cause = D_NOT_READY;
        else if (mbyte(f, th) == 5 && 24'(mbe(f, th + 9, 3) - cfgs[index].una) >
                 24'(cfgs[index].next_psn - cfgs[index].una))
          cause = (24'(mbe(f, th + 9, 3) - cfgs[index].una) >= 24'h800000) ? D_DUPLICATE : D_WINDOW;
        else if (f.beats > MAX_BEATS) cause = D_OVERFLOW;
      end
    end

    wr_ptr = (wr_ptr + stored) % INGRESS_BEATS;
    if (cause >= 0) begin
      e.kind  = 0;
      e.cause = cause;
      return e;
    end
    e.opcode = mbyte(f, th);
    e.flags = mbyte(f, th + 1);
    e.syndrome = mbyte(f, th + 2);
    e.psn = mbe(f, th + 9, 3);
    e.msg_id = mbe(f, th + 12, 4);
    e.nak_psn = e.msg_id[23:0];
    e.offset = mbe(f, th + 16, 4);
    e.msg_len = mbe(f, th + 20, 4);
    e.key = mbe(f, th + 24, 4);
    e.vaddr = mbe(f, th + 28, 8);
    e.sack_base = mbe(f, th + 37, 3);
    e.sack_map = mbe(f, th + 40, 8);
    e.sink_key = mbe(f, th + 48, 4);
    e.sink_vaddr = mbe(f, th + 56, 8);
    e.ecn_ce = v6 ? ((mbyte(f, 15) >> 4) & 3) == 3 : (mbyte(f, 15) & 3) == 3;
    e.payload_len = n - overhead;
    e.payload_byte = (th + 48) % 64;
    for (int i = 0; i < e.payload_len; i++) e.payload.push_back(f.bytes[th+48+i]);
    e.read_unmatched = (e.opcode == 4) && ((e.msg_id[31:16] != 0) ||
        (16'(e.msg_id[15:0] - cfgs[e.conn].read_done) >=
         16'(cfgs[e.conn].read_next - cfgs[e.conn].read_done)));
    e.kind = (e.opcode == 5) ? 2 : 1;
    return e;
  endfunction

  function automatic bit ip4_csum_bad(Frame f);
    /*verilator no_inline_task*/
    longint unsigned sum = 0;
    for (int i = 14; i < 34; i += 2) sum += mbe(f, i, 2);
    return fold16(sum) != 16'hFFFF;
  endfunction

  function automatic bit udp_sum_bad(Frame f, bit v6, bit [15:0] udp_len);
    /*verilator no_inline_task*/
    longint unsigned sum = 17 + udp_len;
    for (int i = (v6 ? 22 : 26); i < 64 * f.beats; i += 2)
    sum += (mbyte(f, i) << 8) | mbyte(f, i + 1);
    return fold16(sum) != 16'hFFFF;
  endfunction

  // EXPECTATION QUEUES
  expect_t expect_pkts[$];
  expect_t expect_acks[$];
  int expect_drops[$];
  hint_t expect_hints[$];
  int frames_sent = 0;
  int outcomes = 0;
  int pkts_seen = 0;
  int acks_seen = 0;
  int drops_seen = 0;
  int hints_seen = 0;
  int frames_counted = 0;
  longint unsigned bytes_sent = 0;
  longint unsigned bytes_counted = 0;
  int drop_histogram[32];
  int drop_histogram_last = -1;

  task automatic fail(string message);
    errors++;
    $display("FAIL cycle %0d: %s", cycle, message);
  endtask

  // STREAM DRIVER
  Frame tx_queue[$];

  function automatic void enqueue(Frame f);
    station_t st = '{local_mac, local_ip4, local_ip6, cfg_udp_port, cfg_enable};
    add_frame(f, st, hash_model, cfg_table, model_wr_ptr, expect_drops, expect_pkts, expect_acks,
              expect_hints, tx_queue);
    frames_sent++;
    bytes_sent += sent_bytes(f);
  endfunction

  // Bytes that the parser counts: whole middle beats, and the kept bytes of the last
  function automatic int sent_bytes(Frame f);
    /*verilator no_inline_task*/
    int count = 64 * (f.beats - 1);
    for (int k = 0; k < 64; k++) if (f.keeps[f.beats-1][k]) count++;
    return count;
  endfunction

  // Predicts a frame's outcome and hint, and queues the frame to be sent
  function automatic void add_frame(Frame f, station_t st, const ref bit [19:0] hashes[bit [23:0]],
                                    const ref cfg_t cfgs[CONN_COUNT], ref int wr_ptr,
                                    ref int drops[$], ref expect_t pkts[$], ref expect_t acks[$],
                                    ref hint_t hints[$], ref Frame frames[$]);
    /*verilator no_inline_task*/
    expect_t e = predict(f, st, hashes, cfgs, wr_ptr);
    hint_t   h;
    if (hint_of(f, e, hashes, h)) hints.push_back(h);
    case (e.kind)
      0: drops.push_back(e.cause);
      1: pkts.push_back(e);
      default: acks.push_back(e);
    endcase
    frames.push_back(f);
  endfunction

  // A hint is expected for a WRITE or READ_RESPONSE that passes its header
  // checks and hits in the table, whatever its CRC.
  function automatic bit hint_of(Frame f, expect_t e, const ref bit [19:0] hashes[bit [23:0]],
                                 output hint_t h);
    /*verilator no_inline_task*/
    bit v6 = (mbe(f, 12, 2) == 16'h86DD);
    int th = v6 ? 62 : 42;
    int udp = v6 ? 54 : 34;
    int len = int'(mbe(f, udp + 4, 2)) - 60;
    bit [23:0] number = mbe(f, th + 5, 3);
    if (f.beats < 2 || !(mbyte(f, th) == 2 || mbyte(f, th) == 4)) return 0;
    if (len <= 0 || len > 4096 || !hashes.exists(number)) return 0;
    if (e.kind == 0 && e.cause <= D_UDP_PORT && e.cause != D_MAC_ERROR) return 0;
    if (e.kind == 0 && e.cause == D_OPCODE) return 0;
    h.conn  = hashes[number][19:8];
    h.gen   = hashes[number][7:0];
    h.key   = mbe(f, th + 24, 4);
    h.vaddr = mbe(f, th + 28, 8) + mbe(f, th + 16, 4);
    h.len   = len;
    return 1;
  endfunction

  initial begin
    rx_tvalid = 0;
    rx_tdata  = '0;
    rx_tkeep  = '0;
    rx_tlast  = 0;
    rx_tuser  = 0;
  end

  bit driver_abort = 0;
  int frame_period = 0;  // cycles from one first beat to the next, 0 for none
  Frame drive_frame;
  int drive_beat;
  longint unsigned last_start;

  function automatic bit [511:0] beat_data(Frame f, int b);
    /*verilator no_inline_task*/
    bit [511:0] line = '0;
    for (int k = 0; k < 64; k++) if (64 * b + k < f.bytes.size()) line[k*8+:8] = f.bytes[64*b+k];
    return line;
  endfunction

  // One beat offered at a time, held while ready is low
  always @(posedge clk) begin
    if (rst || driver_abort) begin
      rx_tvalid <= 0;
      drive_frame = null;
    end else begin
      automatic bit advance = !rx_tvalid || rx_tready;
      if (rx_tvalid && rx_tready) begin
        drive_beat++;
        if (drive_beat == drive_frame.beats) drive_frame = null;
      end
      if (advance) begin
        if (drive_frame == null && tx_queue.size() > 0 &&
            (frame_period == 0 || cycle >= last_start + frame_period)) begin
          drive_frame = tx_queue.pop_front();
          drive_beat  = 0;
          last_start  = cycle;
        end
        if (drive_frame != null && (gap_max == 0 || $urandom_range(gap_max + 2) > gap_max)) begin
          rx_tdata  <= beat_data(drive_frame, drive_beat);
          rx_tkeep  <= drive_frame.keeps[drive_beat];
          rx_tlast  <= (drive_beat == drive_frame.beats - 1);
          rx_tuser  <= (drive_beat == drive_frame.beats - 1) && drive_frame.tuser;
          rx_tvalid <= 1;
        end else begin
          rx_tvalid <= 0;
        end
      end
    end
  end

  task automatic drive_frames();
    while ((tx_queue.size() > 0 || drive_frame != null) && !driver_abort) @(posedge clk);
  endtask

  // CONTEXT STORE RESPONDER
  typedef struct {
    longint unsigned due;
    bit [11:0] conn;
    bit [7:0] gen;
    bit [1:0] rec;
  } ctx_req_t;
  ctx_req_t ctx_pending[$];

  always @(posedge clk) begin
    if (rst) begin
      ctx_pending.delete();
      ctx_req_ready <= 0;
      ctx_rsp_valid <= 0;
      ctx_rsp_mismatch <= 0;
    end else begin
      ctx_req_t r;
      bit busy;
      if (ctx_req_valid && ctx_req_ready) begin
        if (ctx_req_op != `VTR_CTX_OP_SNAPSHOT ||
            (ctx_req_rec != `VTR_CTX_REC_CFG && ctx_req_rec != `VTR_CTX_REC_REQ))
          fail("context request is not a configuration or requester snapshot");
        r.due  = cycle + 2 + $urandom_range(ctx_latency_max);
        r.conn = ctx_req_conn;
        r.gen  = ctx_req_gen;
        r.rec  = ctx_req_rec;
        ctx_pending.push_back(r);
      end
      ctx_req_ready <= chance(ctx_ready_pct) && (ctx_pending.size() < 4);
      if (ctx_rsp_valid && ctx_rsp_ready) void'(ctx_pending.pop_front());
      busy = ctx_rsp_valid && !ctx_rsp_ready;
      if (!busy) begin
        if (ctx_pending.size() > 0 && ctx_pending[0].due <= cycle) begin
          automatic cfg_t c = cfg_table[ctx_pending[0].conn];
          automatic bit [511:0] record = '0;
          if (ctx_pending[0].rec == `VTR_CTX_REC_REQ) begin
            record = {$urandom, $urandom, $urandom, $urandom};
            record[`VTR_REQ_READ_SEQ] = c.read_next;
            record[`VTR_REQ_READ_DONE] = c.read_done;
            record[`VTR_REQ_UNA_PSN] = c.una;
            record[`VTR_REQ_NEXT_PSN] = c.next_psn;
          end else begin
            record[`VTR_CFG_STATE] = c.state;
            record[`VTR_CFG_GEN] = c.gen;
            record[`VTR_CFG_IPV6] = c.ipv6;
            record[`VTR_CFG_REMOTE_IP] = c.remote_ip;
          end
          ctx_rsp_valid <= 1;
          ctx_rsp_data <= record;
          ctx_rsp_mismatch <= (c.gen != ctx_pending[0].gen);
        end else begin
          ctx_rsp_valid <= 0;
        end
      end
    end
  end

  // PLACEMENT MODEL
  // Takes packets, reads their payload back from the ingress buffer, and
  // frees them in order after a random delay.
  expect_t placed[$];
  longint unsigned free_due[$];

  always @(posedge clk) begin
    if (rst) pkt_ready <= 0;
    else pkt_ready <= chance(pkt_ready_pct);
    if (rst) ack_ready <= 0;
    else ack_ready <= chance(ack_ready_pct);
    if (rst) hint_ready <= 0;
    else hint_ready <= chance(hint_ready_pct);
  end

  always @(posedge clk) begin
    if (!rst && pkt_valid && pkt_ready) begin
      expect_t e;
      pkts_seen++;
      if (expect_pkts.size() == 0) fail("unexpected packet");
      else begin
        e = expect_pkts.pop_front();
        check_pkt(e);
        placed.push_back(e);
      end
    end
    if (!rst && ack_valid && ack_ready) begin
      acks_seen++;
      if (expect_acks.size() == 0) fail("unexpected ACK");
      else check_ack(expect_acks.pop_front());
    end
    if (!rst && drop_valid) begin
      drops_seen++;
      drop_histogram[drop_cause]++;
      drop_histogram_last = drop_cause;
      if (expect_drops.size() == 0) fail($sformatf("unexpected drop, cause %0d", drop_cause));
      else begin
        automatic int c = expect_drops.pop_front();
        if (c != drop_cause) fail($sformatf("drop cause %0d, expected %0d", drop_cause, c));
      end
    end
    if (!rst && hint_valid && hint_ready) begin
      automatic bit found = 0;
      hints_seen++;
      while (expect_hints.size() > 0 && !found) begin
        automatic hint_t h = expect_hints.pop_front();
        if (h.conn == hint_conn && h.gen == hint_gen && h.key == hint_key &&
            h.vaddr == hint_vaddr && h.len == hint_len)
          found = 1;
      end
      if (!found)
        fail($sformatf(
             "hint conn %0d vaddr %h len %0d not expected", hint_conn, hint_vaddr, hint_len));
    end
    if (!rst && frame_valid) begin
      frames_counted++;
      bytes_counted += frame_bytes;
    end
  end

  task automatic check_pkt(expect_t e);
    string m = "";
    if (pkt_conn != e.conn) m = {m, " conn"};
    if (pkt_gen != e.gen) m = {m, " gen"};
    if (pkt_opcode != e.opcode) m = {m, " opcode"};
    if (pkt_flags != e.flags) m = {m, " flags"};
    if (pkt_psn != e.psn) m = {m, " psn"};
    if (pkt_msg_id != e.msg_id) m = {m, " msg_id"};
    if (pkt_offset != e.offset) m = {m, " offset"};
    if (pkt_msg_len != e.msg_len) m = {m, " msg_len"};
    if (pkt_key != e.key) m = {m, " key"};
    if (pkt_vaddr != e.vaddr) m = {m, " vaddr"};
    if (pkt_ecn_ce != e.ecn_ce) m = {m, " ecn"};
    if (pkt_payload_len != e.payload_len) m = {m, " payload_len"};
    if (pkt_payload_beat != e.payload_beat) m = {m, " payload_beat"};
    if (pkt_payload_byte != e.payload_byte) m = {m, " payload_byte"};
    if (pkt_frame_beats != e.frame_beats) m = {m, " frame_beats"};
    if (e.opcode == 3 && (pkt_sink_key != e.sink_key || pkt_sink_vaddr != e.sink_vaddr))
      m = {m, " sink"};
    if (pkt_read_unmatched != e.read_unmatched) m = {m, " read_unmatched"};
    if (m != "") fail({"packet fields differ:", m});
  endtask

  task automatic check_ack(expect_t e);
    string m = "";
    if (ack_conn != e.conn) m = {m, " conn"};
    if (ack_gen != e.gen) m = {m, " gen"};
    if (ack_psn != e.psn) m = {m, " psn"};
    if (ack_syndrome != e.syndrome) m = {m, " syndrome"};
    if (ack_flags != e.flags) m = {m, " flags"};
    if (ack_nak_psn != e.nak_psn) m = {m, " nak_psn"};
    if (ack_sack_base != e.sack_base) m = {m, " sack_base"};
    if (ack_sack_map != e.sack_map) m = {m, " sack_map"};
    if (m != "") fail({"ACK fields differ:", m});
  endtask

  // Payload reader, one beat read a cycle, packets in order. Frees follow
  // after a random delay, one a cycle, in the same order.
  int reset_epoch = 0;
  longint unsigned free_queue[$];  // due cycle
  int free_beat_queue[$];

  initial begin
    rd_en   = 0;
    rd_addr = '0;
    forever begin
      @(posedge clk);
      if (rst || placed.size() == 0) continue;
      begin
        automatic expect_t e = placed[0];
        automatic int epoch = reset_epoch;
        automatic int beats = (e.payload_byte + e.payload_len + 63) / 64;
        bit [511:0] line;
        for (int b = 0; b <= beats; b++) begin
          rd_en   <= (b < beats);
          rd_addr <= (e.payload_beat + b) % INGRESS_BEATS;
          if (b > 0) begin
            #0.1 line = rd_data;
            for (int k = 0; k < 64; k++) begin
              automatic int i = 64 * (b - 1) + k - e.payload_byte;
              if (epoch == reset_epoch && i >= 0 && i < e.payload_len &&
                  line[k*8+:8] !== e.payload[i])
                fail($sformatf("payload byte %0d of packet psn %0d differs", i, e.psn));
            end
          end
          if (b < beats) @(posedge clk);
        end
        rd_en <= 0;
        if (epoch == reset_epoch && placed.size() > 0) begin
          void'(placed.pop_front());
          free_queue.push_back(cycle + ((free_delay_max > 0) ? $urandom_range(free_delay_max) : 0));
          free_beat_queue.push_back(e.frame_beats);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      free_valid <= 0;
      free_queue.delete();
      free_beat_queue.delete();
    end else if (free_queue.size() > 0 && free_queue[0] <= cycle && !hold_frees) begin
      free_valid <= 1;
      free_beats <= 7'(free_beat_queue[0]);
      void'(free_queue.pop_front());
      void'(free_beat_queue.pop_front());
    end else begin
      free_valid <= 0;
    end
  end

  // COMMANDS
  task automatic hash_command(input bit [1:0] op, input bit [11:0] index, input bit [7:0] gen,
                              input bit [23:0] number, output bit [1:0] status);
    cmd_valid <= 1;
    cmd_op <= op;
    cmd_index <= index;
    cmd_gen <= gen;
    cmd_data <= number;
    @(posedge clk);
    while (!cmd_ready) @(posedge clk);
    cmd_valid <= 0;
    while (!cmd_done_valid) @(posedge clk);
    status = cmd_status;
  endtask

  // Insert with the model's prediction of the answer
  task automatic insert_checked(bit [23:0] number, bit [11:0] index, bit [7:0] gen);
    bit [1:0] status, expected;
    expected = {bucket_fill(number) >= 4, hash_model.exists(number) != 0};
    hash_command(2'd1, index, gen, number, status);
    if (status != expected)
      fail($sformatf("insert %h status %b, expected %b", number, status, expected));
    if (expected == 2'b00) begin
      hash_model[number] = {index, gen};
      bucket_count[number%BUCKETS]++;
    end
  endtask

  task automatic remove_checked(bit [23:0] number);
    bit [1:0] status, expected;
    expected = {bucket_fill(number) >= 4, hash_model.exists(number) != 0};
    hash_command(2'd2, 0, 0, number, status);
    if (status != expected)
      fail($sformatf("remove %h status %b, expected %b", number, status, expected));
    if (hash_model.exists(number)) begin
      hash_model.delete(number);
      bucket_count[number%BUCKETS]--;
    end
  endtask

  task automatic query_checked(bit [23:0] number);
    bit [1:0] status, expected;
    expected = {bucket_fill(number) >= 4, hash_model.exists(number) != 0};
    hash_command(2'd0, 0, 0, number, status);
    if (status != expected)
      fail($sformatf("query %h status %b, expected %b", number, status, expected));
  endtask

  initial begin
    cmd_valid = 0;
    cmd_op = 0;
    cmd_index = 0;
    cmd_gen = 0;
    cmd_data = 0;
    cfg_enable = 1;
    cfg_udp_port = `VTR_UDP_PORT_DEFAULT;
    local_mac = LOCAL_MAC;
    local_ip4 = LOCAL_IP4;
    local_ip6 = LOCAL_IP6;
  end

  // CONNECTIONS
  // Connection c has number 0x37cc0c (c in both low bytes), so connections
  // below the bucket count fall in distinct buckets. It is IPv6 when c is odd, and
  // its peer address is derived from c.
  function automatic bit [23:0] number_of(int c);
    /*verilator no_inline_task*/
    return 24'h370000 | (24'(c) << 8) | 24'(c);
  endfunction

  function automatic bit [127:0] peer_ip(int c);
    /*verilator no_inline_task*/
    return (c % 2) ? {96'hFD00_0000_0000_0000_0000_0002, 32'(c)} : {96'd0, 32'h0A000100 + c};
  endfunction

  task automatic create_connections(int count);
    for (int c = 0; c < count; c++) begin
      cfg_table[c].state = `VTR_CS_READY;
      cfg_table[c].gen = 8'(c + 1);
      cfg_table[c].ipv6 = c % 2;
      cfg_table[c].remote_ip = peer_ip(c);
      cfg_table[c].read_done = 16'($urandom);
      cfg_table[c].read_next = cfg_table[c].read_done + 16'($urandom_range(4));
      cfg_table[c].una = 24'($urandom);
      cfg_table[c].next_psn = cfg_table[c].una + 24'($urandom_range(64));
      insert_checked(number_of(c), c, 8'(c + 1));
    end
  endtask

  function automatic spec_t random_spec(int conns, const ref cfg_t cfgs[CONN_COUNT]);
    /*verilator no_inline_task*/
    spec_t s;
    int c = $urandom_range(conns - 1);
    int r = $urandom_range(99);
    s.ipv6 = cfgs[c].ipv6;
    s.src_ip = cfgs[c].remote_ip;
    s.number = number_of(c);
    s.ecn = $urandom_range(3);
    s.opcode = (r < 30) ? 2 : (r < 50) ? 1 : (r < 65) ? 4 : (r < 80) ? 5 : 3;
    s.flags = $urandom_range(255);
    s.syndrome = (s.opcode == 5) ? $urandom_range(3) : 0;
    s.psn = $urandom;
    // An ACK lands around [una, next PSN], often just outside it
    if (s.opcode == 5 && $urandom_range(3) != 0)
      s.psn = 24'(cfgs[c].una + 24'($urandom_range(cfgs[c].next_psn - cfgs[c].una + 6)) - 24'd3);
    s.msg_id = $urandom;
    if (s.opcode == 4 && $urandom_range(3) != 0)
      s.msg_id = 32'(16'(cfgs[c].read_done + 16'($urandom_range(6)) - 16'd1));
    s.offset = $urandom_range(1 << 20);
    s.msg_len = $urandom;
    s.key = $urandom;
    s.vaddr = {$urandom, $urandom};
    s.sack_base = $urandom;
    s.sack_map = {$urandom, $urandom};
    s.payload_len = (s.opcode == 5) ? 0 : (s.opcode == 3) ?
        16 : ($urandom_range(3) == 0 ? $urandom_range(4096) : $urandom_range(200));
    s.v4_zero_csum = $urandom_range(1);
    return s;
  endfunction

  // Corruptions, one per frame, chosen by code
  function automatic Frame corrupt(spec_t s, int code);
    /*verilator no_inline_task*/
    Frame f;
    int   th = s.ipv6 ? 62 : 42;
    case (code)
      1: s.number = 24'hFFFF00 + $urandom_range(255);  // unknown connection
      2: s.src_ip[3:0] = s.src_ip[3:0] ^ 4'h5;  // source mismatch
      3: s.opcode = 8'h09;  // unknown opcode
      default: ;
    endcase
    f = build(s);
    case (code)
      4: f.tuser = 1;
      5: f.bytes[12] = 8'h81;  // EtherType
      6: f.bytes[0] ^= 8'h01;  // destination MAC
      7: f.bytes[14] = s.ipv6 ? 8'h40 : 8'h46;  // version or header length
      8:
      if (!s.ipv6) f.bytes[24] ^= 8'h10;  // IPv4 checksum
      else f.bytes[20] = 6;  // next header
      9: f.bytes[s.ipv6?53 : 33] ^= 8'h01;  // destination IP
      10: f.bytes[(s.ipv6?54 : 34)+3] ^= 8'h01;  // UDP port
      11: begin  // UDP checksum
        f.bytes[(s.ipv6?54 : 34)+7] ^= 8'h01;
      end
      12: begin  // trailer
        f.bytes[f.bytes.size()-2] ^= 8'h40;
        fix_udp(f, s.ipv6);
      end
      13: begin  // frame shorter than the IP length
        void'(f.bytes.pop_back());
        set_keeps(f);
      end
      14: if (f.beats > 1) f.keeps[0][7] = 1'b0;  // hole in a middle beat
      15: begin  // fragment
        if (!s.ipv6) begin
          f.bytes[20] = 8'h20;
          fix_ip4(f);
        end
      end
      16: begin  // IPv6 zero checksum
        if (s.ipv6) f.bytes[60] = 0;
        if (s.ipv6) f.bytes[61] = 0;
      end
      17: f.bytes[th+1] ^= 8'h00;  // no change, good frame
      default: ;
    endcase
    return f;
  endfunction

  // A good frame cut to its first bytes, within one beat
  function automatic Frame truncated(spec_t s, int length);
    /*verilator no_inline_task*/
    Frame f;
    f = build(s);
    while (f.bytes.size() > length) void'(f.bytes.pop_back());
    set_keeps(f);
    return f;
  endfunction

  function automatic void fix_ip4(Frame f);
    /*verilator no_inline_task*/
    longint unsigned sum = 0;
    f.bytes[24] = 0;
    f.bytes[25] = 0;
    for (int i = 14; i < 34; i += 2) sum += {f.bytes[i], f.bytes[i+1]};
    put_be(f.bytes, 24, ~fold16(sum), 2);
  endfunction

  // Recomputes the UDP checksum after a payload change, leaving a zero IPv4
  // checksum alone.
  function automatic void fix_udp(Frame f, bit v6);
    /*verilator no_inline_task*/
    int udp = v6 ? 54 : 34;
    int total = f.bytes.size();
    longint unsigned sum;
    if (!v6 && f.bytes[udp+6] == 0 && f.bytes[udp+7] == 0) return;
    f.bytes[udp+6] = 0;
    f.bytes[udp+7] = 0;
    sum = 17 + {f.bytes[udp+4], f.bytes[udp+5]};
    for (int i = (v6 ? 22 : 26); i < total; i += 2)
    sum += {f.bytes[i], (i + 1 < total) ? f.bytes[i+1] : 8'h00};
    put_be(f.bytes, udp + 6, ~fold16(sum), 2);
    if (f.bytes[udp+6] == 0 && f.bytes[udp+7] == 0) put_be(f.bytes, udp + 6, 16'hFFFF, 2);
  endfunction

  // An oversized frame: an IPv4 frame of 4,300 payload bytes, 69 beats
  function automatic Frame oversized(int c);
    spec_t s = random_spec(1, cfg_table);
    s.ipv6 = cfg_table[c].ipv6;
    s.src_ip = cfg_table[c].remote_ip;
    s.number = number_of(c);
    s.opcode = 2;
    s.payload_len = 4300;
    return build(s);
  endfunction

  // COMPLETION WAIT
  task automatic wait_drained(int limit);
    int waited = 0;
    while ((pkts_seen + acks_seen + drops_seen < frames_sent || placed.size() > 0 ||
            tx_queue.size() > 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    repeat (20) @(posedge clk);
  endtask

  // RESET
  task automatic do_reset(int cycles);
    rst <= 1;
    driver_abort = 1;
    repeat (cycles) @(posedge clk);
    tx_queue.delete();
    expect_pkts.delete();
    expect_acks.delete();
    expect_drops.delete();
    expect_hints.delete();
    placed.delete();
    model_wr_ptr = 0;
    hash_model.delete();
    foreach (bucket_count[b]) bucket_count[b] = 0;
    frames_sent = 0;
    pkts_seen = 0;
    acks_seen = 0;
    drops_seen = 0;
    frames_counted = 0;
    bytes_sent = 0;
    bytes_counted = 0;
    rx_tvalid <= 0;
    cmd_valid <= 0;
    reset_epoch++;
    rst <= 0;
  endtask

  // Offers a beat and a command in the first cycle after reset, and checks
  // that neither is taken before the sweep ends.
  task automatic first_cycle_access();
    Frame f;
    spec_t s = random_spec(1, cfg_table);
    bit [1:0] status;
    int taken_early = 0;
    enqueue(build(s));
    @(posedge clk);
    fork
      drive_frames();
      begin
        while (!init_done) begin
          if (rx_tready || cmd_ready) taken_early++;
          @(posedge clk);
        end
      end
      begin
        hash_command(2'd0, 0, 0, 24'h123456, status);
        if (status != 2'b00) fail("query after reset found an entry");
      end
    join
    if (taken_early != 0) fail("a port was ready during the initialization sweep");
    wait_drained(2000);
  endtask

  // Beats offered and not taken while the sweep is over
  int stall_count = 0;

  always @(posedge clk) if (!rst && init_done && rx_tvalid && !rx_tready) stall_count++;

  // SCENARIOS
  localparam int SHORT_LENGTHS[7] = '{14, 30, 38, 40, 41, 42, 61};

  task automatic run_directed();
    bit [1:0] status;
    create_connections(8);
    // Each cause on IPv4 and IPv6, then good frames of every opcode
    for (int v = 0; v < 2; v++) begin
      for (int code = 0; code <= 17; code++) begin
        spec_t s = random_spec(8, cfg_table);
        int c = v;
        s.ipv6   = cfg_table[c].ipv6;
        s.src_ip = cfg_table[c].remote_ip;
        s.number = number_of(c);
        enqueue(corrupt(s, code));
      end
      // One-beat frames end below the CRC start of the transport header
      foreach (SHORT_LENGTHS[i]) begin
        spec_t s = random_spec(8, cfg_table);
        s.ipv6 = cfg_table[v].ipv6;
        s.src_ip = cfg_table[v].remote_ip;
        s.number = number_of(v);
        s.v4_zero_csum = 1;
        enqueue(truncated(s, SHORT_LENGTHS[i]));
      end
      for (int op = 1; op <= 5; op++) begin
        spec_t s = random_spec(8, cfg_table);
        s.ipv6 = cfg_table[v].ipv6;
        s.src_ip = cfg_table[v].remote_ip;
        s.number = number_of(v);
        s.opcode = op;
        s.payload_len = (op == 5) ? 0 : (op == 3) ? 16 : 64 * op;
        enqueue(build(s));
      end
    end
    // Not ready, stale generation, disabled, overflow
    cfg_table[2].state = `VTR_CS_ERROR;
    begin
      spec_t s = random_spec(8, cfg_table);
      s.ipv6   = cfg_table[2].ipv6;
      s.src_ip = cfg_table[2].remote_ip;
      s.number = number_of(2);
      enqueue(build(s));
    end
    cfg_table[3].gen = cfg_table[3].gen + 1;
    begin
      spec_t s = random_spec(8, cfg_table);
      s.ipv6   = cfg_table[3].ipv6;
      s.src_ip = cfg_table[3].remote_ip;
      s.number = number_of(3);
      enqueue(build(s));
    end
    enqueue(oversized(4));
    enqueue(oversized(5));
    drive_frames();
    wait_drained(20000);
    cfg_table[2].state = `VTR_CS_READY;
    cfg_table[3].gen = cfg_table[3].gen - 1;
    cfg_enable = 0;
    begin
      spec_t s = random_spec(8, cfg_table);
      enqueue(build(s));
    end
    drive_frames();
    wait_drained(2000);
    cfg_enable = 1;
  endtask

  task automatic run_random(int count);
    create_connections(16);
    pkt_ready_pct = 60;
    ack_ready_pct = 50;
    hint_ready_pct = 40;
    ctx_ready_pct = 60;
    ctx_latency_max = 6;
    free_delay_max = 40;
    gap_max = 2;
    for (int i = 0; i < count; i++) begin
      spec_t s = random_spec(16, cfg_table);
      int code = ($urandom_range(3) == 0) ? $urandom_range(16) : 0;
      if ($urandom_range(60) == 0) enqueue(oversized($urandom_range(15)));
      else enqueue(corrupt(s, code));
    end
    drive_frames();
    wait_drained(200000);
  endtask

  // Minimum data packets back to back: a 64-byte payload IPv4 WRITE is three
  // beats, sent one frame every six cycles.
  task automatic run_rate(int count);
    longint unsigned first_cycle, last_cycle;
    int stalls;
    stall_count = 0;
    create_connections(8);
    for (int i = 0; i < count; i++) begin
      spec_t s = random_spec(8, cfg_table);
      int c = 2 * $urandom_range(3);
      s.ipv6 = 0;
      s.src_ip = cfg_table[c].remote_ip;
      s.number = number_of(c);
      s.opcode = 2;
      s.payload_len = 64;
      enqueue(build(s));
    end
    frame_period = 6;
    fork
      drive_frames();
      begin
        while (pkts_seen == 0) @(posedge clk);
        first_cycle = cycle;
        while (pkts_seen < count) @(posedge clk);
        last_cycle = cycle;
      end
    join
    frame_period = 0;
    stalls = stall_count;
    begin
      real per_packet = real'(last_cycle - first_cycle) / real'(count - 1);
      $display("rate: %0d packets, %.2f cycles per packet at the output, %0d stalled beats", count,
               per_packet, stalls);
      if (stalls != 0) fail("stream stalled at one frame every six cycles");
      if (per_packet > 6.05) fail("output slower than one packet every six cycles");
    end
    // Large frames back to back at the full stream rate
    stalls = 0;
    for (int i = 0; i < 12; i++) begin
      spec_t s = random_spec(8, cfg_table);
      int c = $urandom_range(7);
      s.ipv6 = cfg_table[c].ipv6;
      s.src_ip = cfg_table[c].remote_ip;
      s.number = number_of(c);
      s.opcode = 2;
      s.payload_len = 4096;
      enqueue(build(s));
    end
    gap_max = 0;
    begin
      longint unsigned start = cycle;
      int beats = 0;
      foreach (tx_queue[i]) beats += tx_queue[i].beats;
      drive_frames();
      $display("rate: %0d beats of 4 KiB frames taken in %0d cycles", beats, cycle - start);
      if (cycle - start > beats + 2) fail("large frames were not taken at one beat a cycle");
    end
    wait_drained(20000);
  endtask

  // Placement holds every free, so the buffer fills. Ready must fall only
  // when the model's count of held beats or frames reaches the limit.
  task automatic run_full();
    int held_beats = 0;
    int held_frames = 0;
    int early_stalls = 0;
    int full_stalls = 0;
    bit mid_frame = 0;
    create_connections(8);
    hold_frees = 1;
    for (int i = 0; i < 40; i++) begin
      spec_t s = random_spec(8, cfg_table);
      s.opcode = 2;
      s.payload_len = 1024 + $urandom_range(3000);
      enqueue(build(s));
    end
    fork
      drive_frames();
      begin
        while (tx_queue.size() > 0 || rx_tvalid) begin
          @(posedge clk);
          if (rx_tvalid && rx_tready) begin
            held_beats++;
            if (!mid_frame) held_frames++;
            mid_frame = !rx_tlast;
          end
          if (rx_tvalid && !rx_tready && init_done) begin
            if (held_beats < INGRESS_BEATS) early_stalls++;
            else full_stalls++;
          end
          if (full_stalls > 200) break;
        end
      end
    join_any
    $display("full: %0d beats held when ready fell, %0d stalled cycles", held_beats, full_stalls);
    if (full_stalls == 0) fail("the buffer never filled");
    if (early_stalls != 0) fail("ready fell while the buffer had room");
    hold_frees = 0;
    wait fork;
    wait_drained(100000);
    // Frames of the smallest legal size, two beats, behind one held packet:
    // ready must still fall only when the buffer is full.
    hold_frees  = 1;
    held_beats  = 0;
    held_frames = 0;
    full_stalls = 0;
    mid_frame   = 0;
    begin
      spec_t s = random_spec(8, cfg_table);
      s.opcode = 2;
      s.payload_len = 8;
      enqueue(build(s));
    end
    for (int i = 0; i < FRAME_SLOTS + 8; i++) begin
      spec_t s = random_spec(8, cfg_table);
      s.opcode = 5;
      s.payload_len = 0;
      enqueue(build(s));
    end
    fork
      drive_frames();
      begin
        while (tx_queue.size() > 0 || rx_tvalid) begin
          @(posedge clk);
          if (rx_tvalid && rx_tready) begin
            held_beats++;
            if (!mid_frame) held_frames++;
            mid_frame = !rx_tlast;
          end
          if (rx_tvalid && !rx_tready && init_done) begin
            if (held_beats < INGRESS_BEATS) early_stalls++;
            else full_stalls++;
          end
          if (full_stalls > 200) break;
        end
      end
    join_any
    $display("full: %0d frames of two beats held when ready fell, %0d stalled cycles", held_frames,
             full_stalls);
    if (full_stalls == 0) fail("the buffer never filled with small frames");
    if (early_stalls != 0) fail("ready fell before the buffer was full of small frames");
    hold_frees = 0;
    wait fork;
    wait_drained(100000);
  endtask

  task automatic run_hash();
    bit [1:0] status;
    create_connections(4);
    // Fill one bucket: numbers equal modulo the bucket count
    for (int k = 0; k < 5; k++) insert_checked(24'h400000 + BUCKETS * k + 5, 12'(20 + k), 8'(k));
    query_checked(24'h400000 + BUCKETS * 9 + 5);
    insert_checked(number_of(0), 12'd30, 8'd9);  // present already
    for (int c = 20; c < 24; c++) begin
      cfg_table[c].state = `VTR_CS_READY;
      cfg_table[c].gen = 8'(c - 20);
      cfg_table[c].ipv6 = 0;
      cfg_table[c].remote_ip = 128'h0A00_0999;
    end
    for (int k = 0; k < 4; k++) begin
      spec_t s = random_spec(1, cfg_table);
      s.ipv6   = 0;
      s.src_ip = 128'h0A00_0999;
      s.number = 24'h400000 + BUCKETS * k + 5;
      enqueue(build(s));
    end
    drive_frames();
    wait_drained(5000);
    remove_checked(24'h400000 + BUCKETS * 1 + 5);
    remove_checked(24'h400000 + BUCKETS * 1 + 5);
    insert_checked(24'h400000 + BUCKETS * 4 + 5, 12'd24, 8'd4);
    query_checked(24'h400000 + BUCKETS * 4 + 5);
    cfg_table[24].state = `VTR_CS_READY;
    cfg_table[24].gen = 8'd4;
    cfg_table[24].ipv6 = 0;
    cfg_table[24].remote_ip = 128'h0A00_0999;
    for (int k = 0; k < 5; k++) begin
      spec_t s = random_spec(1, cfg_table);
      s.ipv6   = 0;
      s.src_ip = 128'h0A00_0999;
      s.number = 24'h400000 + BUCKETS * k + 5;
      enqueue(build(s));
    end
    // Commands while traffic runs: removes and inserts of other buckets
    fork
      drive_frames();
      begin
        for (int k = 0; k < 6; k++) query_checked(24'h500000 + k);
      end
    join
    wait_drained(5000);
  endtask

  task automatic run_reset();
    create_connections(8);
    pkt_ready_pct  = 70;
    free_delay_max = 10;
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < 30; i++)
      enqueue(corrupt(random_spec(8, cfg_table), $urandom_range(3) == 0 ? $urandom_range(16) : 0));
      fork
        drive_frames();
      join_none
      // Reset lands in the middle of a frame
      repeat (60 + $urandom_range(200)) @(posedge clk);
      for (int w = 0; w < 500 && !(rx_tvalid && !rx_tlast); w++) @(posedge clk);
      do_reset(3 + $urandom_range(4));
      wait fork;
      driver_abort = 0;
      first_cycle_access();
      create_connections(8);
    end
    for (int i = 0; i < 40; i++) enqueue(corrupt(random_spec(8, cfg_table), 0));
    drive_frames();
    wait_drained(50000);
  endtask

  // FRAME CASES
  // Frames from the project's frame generator. Each names the outcome it must
  // have at the end of the receive path, and a cause that placement or the
  // ACK engine decides means that the parser must pass the frame on.
  `include "setup.svh"

  localparam int CASE_GEN4 = 8'h41;
  localparam int CASE_GEN6 = 8'h61;

  // Parser outcome of a case: kind 0 drop, 1 packet, 2 ACK
  function automatic void case_outcome(string outcome, int opcode, output int kind,
                                       output int cause);
    /*verilator no_inline_task*/
    kind  = 0;
    cause = -1;
    case (outcome)
      "MAC_ERROR": cause = D_MAC_ERROR;
      "ETHERTYPE": cause = D_ETHERTYPE;
      "DST_MAC": cause = D_DST_MAC;
      "IP_HEADER": cause = D_IP_HEADER;
      "IP_CSUM": cause = D_IP_CSUM;
      "DST_IP": cause = D_DST_IP;
      "UDP_PORT": cause = D_UDP_PORT;
      "UDP_CSUM": cause = D_UDP_CSUM;
      "LENGTH": cause = D_LENGTH;
      "CRC": cause = D_CRC;
      "OPCODE": cause = D_OPCODE;
      "UNKNOWN_CONN": cause = D_UNKNOWN;
      "SRC_MISMATCH": cause = D_SRC;
      "NOT_READY": cause = D_NOT_READY;
      "OVERFLOW": cause = D_OVERFLOW;
      "ADMIT": kind = 1;
      "ACK": kind = 2;
      "WINDOW": if (opcode == 5) cause = D_WINDOW; else kind = 1;
      "DUPLICATE": if (opcode == 5) cause = D_DUPLICATE; else kind = 1;
      "NO_RANGE", "RNR", "ACCESS", "INVALID": kind = (opcode == 5) ? 2 : 1;
      default: kind = -1;
    endcase
  endfunction

  function automatic Frame read_case(string path);
    /*verilator no_inline_task*/
    Frame f = new();
    int fd = $fopen(path, "r");
    int unsigned value;
    if (fd == 0) return null;
    while ($fscanf(fd, "%h", value) == 1) f.bytes.push_back(8'(value));
    $fclose(fd);
    f.tuser = 1'b0;
    set_keeps(f);
    return f;
  endfunction

  task automatic run_cases();
    string dir = "dv/tests/cases";
    string line, name, outcome;
    int fd, version, conn, length, kind, cause, count;
    Frame frames[$];
    void'($value$plusargs("cases=%s", dir));
    local_mac = CASE_LOCAL_MAC;
    local_ip4 = CASE_LOCAL_IP4;
    local_ip6 = CASE_LOCAL_IP6;
    cfg_udp_port = CASE_UDP_PORT;
    cfg_table[CASE_CONN4_INDEX] = '{
        `VTR_CS_READY,
        CASE_GEN4,
        1'b0,
        128'(CASE_PEER_IP4),
        16'd0,
        16'd0,
        24'(CASE_CONN4_SEND_PSN),
        24'(CASE_CONN4_SEND_PSN)
    };
    cfg_table[CASE_CONN6_INDEX] = '{
        `VTR_CS_READY,
        CASE_GEN6,
        1'b1,
        CASE_PEER_IP6,
        16'd0,
        16'd0,
        24'(CASE_CONN6_SEND_PSN),
        24'(CASE_CONN6_SEND_PSN)
    };
    insert_checked(CASE_CONN4_LOCAL, 12'(CASE_CONN4_INDEX), 8'(CASE_GEN4));
    insert_checked(CASE_CONN6_LOCAL, 12'(CASE_CONN6_INDEX), 8'(CASE_GEN6));
    fd = $fopen({dir, "/cases.tsv"}, "r");
    if (fd == 0) begin
      fail({"cannot open ", dir, "/cases.tsv"});
      return;
    end

    // One case at a time, so each outcome is checked on its own
    forever begin
      Frame f;
      expect_t e;
      int errors_before = errors;
      int seen_before[3], seen_after[3];
      if ($fgets(line, fd) == 0) break;
      if (line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(line, "%s %d %d %s %d", name, version, conn, outcome, length) != 5) begin
        fail({"unreadable case line: ", line});
        continue;
      end
      f = read_case({dir, "/", name, ".hex"});
      if (f == null || f.bytes.size() != length) begin
        fail($sformatf("case %s: frame file missing or not %0d bytes", name, length));
        continue;
      end
      case_outcome(outcome, mbyte(f, version == 6 ? 62 : 42), kind, cause);
      if (kind < 0) begin
        fail($sformatf("case %s: unknown outcome %s", name, outcome));
        continue;
      end

      // The model must agree with the generator before the parser is judged
      begin
        station_t st = '{local_mac, local_ip4, local_ip6, cfg_udp_port, cfg_enable};
        int saved_ptr = model_wr_ptr;
        e = predict(f, st, hash_model, cfg_table, saved_ptr);
      end
      if (e.kind != kind || (kind == 0 && e.cause != cause) || (kind != 0 && e.conn != conn))
        fail($sformatf(
             "case %s: model gives kind %0d cause %0d, the case %s", name, e.kind, e.cause, outcome
             ));
      seen_before = '{drops_seen, pkts_seen, acks_seen};
      enqueue(f);
      drive_frames();
      wait_drained(3000);
      seen_after = '{drops_seen, pkts_seen, acks_seen};
      foreach (seen_after[k])
      if (seen_after[k] - seen_before[k] != (k == kind))
        fail($sformatf(
             "case %s: %0d outcomes of kind %0d, expected %s",
             name,
             seen_after[k] - seen_before[k],
             k,
             outcome
             ));
      if (kind == 0 && drops_seen == seen_before[0] + 1 && drop_histogram_last != cause)
        fail($sformatf("case %s: dropped as %0d, expected %s", name, drop_histogram_last, outcome));
      if (errors == errors_before) $display("PASS case %s: %s", name, outcome);
      frames.push_back(f);
      count++;
    end
    $fclose(fd);
    if (count < 50) fail($sformatf("only %0d cases read", count));

    // All of them again, back to back and with backpressure
    pkt_ready_pct  = 50;
    ack_ready_pct  = 50;
    hint_ready_pct = 50;
    ctx_ready_pct  = 60;
    free_delay_max = 20;
    foreach (frames[i]) enqueue(frames[i]);
    drive_frames();
    wait_drained(50000);
  endtask

  task automatic default_knobs();
    pkt_ready_pct = 100;
    ack_ready_pct = 100;
    hint_ready_pct = 100;
    ctx_ready_pct = 100;
    ctx_latency_max = 3;
    free_delay_max = 0;
    gap_max = 0;
    hold_frees = 0;
    frame_period = 0;
    cfg_enable = 1;
    cfg_udp_port = `VTR_UDP_PORT_DEFAULT;
    local_mac = LOCAL_MAC;
    local_ip4 = LOCAL_IP4;
    local_ip6 = LOCAL_IP6;
  endtask

  // MAIN
  // The scenarios run from one place, so the simulator compiles each once.
  // With +test=all they run in turn, each after its own reset.
  initial begin
    string names[$];
    if (test_name == "all")
      names = '{"directed", "hash", "rate", "full", "random", "reset", "cases"};
    else names = '{test_name};
    $display("%s: seed %0d", test_name, seed);
    repeat (4) @(posedge clk);
    rst <= 0;
    first_cycle_access();
    $display("%s: initialization done at cycle %0d", test_name, cycle);
    foreach (names[i]) begin
      if (i > 0) begin
        wait_drained(1000);
        check_empty(names[i-1]);
        default_knobs();
        do_reset(4);
        driver_abort = 0;
        first_cycle_access();
      end
      $display("%s: %s at cycle %0d", test_name, names[i], cycle);
      case (names[i])
        "directed": run_directed();
        "hash": run_hash();
        "rate": run_rate(200);
        "full": run_full();
        "random": run_random(test_name == "all" ? 300 : 400);
        "reset": run_reset();
        "cases": run_cases();
        default: fail({"unknown test ", names[i]});
      endcase
    end
    wait_drained(1000);
    final_checks();
  end

  task automatic check_empty(string name);
    if (expect_pkts.size() != 0)
      fail($sformatf("%s: %0d packets never came", name, expect_pkts.size()));
    if (expect_acks.size() != 0)
      fail($sformatf("%s: %0d ACKs never came", name, expect_acks.size()));
    if (expect_drops.size() != 0)
      fail($sformatf("%s: %0d drops never came", name, expect_drops.size()));
    if (frames_counted != frames_sent)
      fail($sformatf("%s: %0d frames counted, %0d sent", name, frames_counted, frames_sent));
    if (bytes_counted != bytes_sent)
      fail($sformatf("%s: %0d bytes counted, %0d sent", name, bytes_counted, bytes_sent));
  endtask

  task automatic final_checks();
    if (expect_pkts.size() != 0) fail($sformatf("%0d packets never came", expect_pkts.size()));
    if (expect_acks.size() != 0) fail($sformatf("%0d ACKs never came", expect_acks.size()));
    if (expect_drops.size() != 0) fail($sformatf("%0d drops never came", expect_drops.size()));
    if (frames_counted != frames_sent)
      fail($sformatf("%0d frames counted, %0d sent", frames_counted, frames_sent));
    if (bytes_counted != bytes_sent)
      fail($sformatf("%0d bytes counted, %0d sent", bytes_counted, bytes_sent));
    $display("%s: %0d frames, %0d packets, %0d ACKs, %0d drops, %0d hints", test_name, frames_sent,
             pkts_seen, acks_seen, drops_seen, hints_seen);
    for (int c = 0; c < 32; c++)
      if (drop_histogram[c] != 0) $display("  drop cause %0d: %0d", c, drop_histogram[c]);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  endtask

  // WATCHDOG
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL watchdog expired at cycle %0d", cycle);
    $display("TEST FAILED");
    $finish;
  end

endmodule
