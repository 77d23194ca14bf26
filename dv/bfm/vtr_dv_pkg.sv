// Shared testbench types: random source, frames, wire-format build and parse.
package vtr_dv_pkg;

  // ==========================================================================
  // RANDOM SOURCE
  // ==========================================================================

  // Every model draws from its own xorshift generator, so a seed gives the same
  // stimulus in both simulators.
  class vtr_rng;
    bit [63:0] state;

    function new(longint unsigned seed, longint unsigned salt);
      state = seed * 64'h9E3779B97F4A7C15 ^ salt * 64'hBF58476D1CE4E5B9;
      if (state == 0) state = 64'h1;
      repeat (4) void'(next64());
    endfunction

    function bit [63:0] next64();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545F4914F6CDD1D;
    endfunction

    function int unsigned next32();
      bit [63:0] value;
      value = next64();
      return value[63:32];
    endfunction

    // uniform in [0, count)
    function int unsigned below(int unsigned count);
      if (count == 0) return 0;
      return next32() % count;
    endfunction

    function int range(int low, int high);
      if (high <= low) return low;
      return low + int'(below(unsigned'(high - low + 1)));
    endfunction

    function bit percent(int unsigned chance);
      return below(100) < chance;
    endfunction

    function bit ppm(int unsigned chance);
      return below(1000000) < chance;
    endfunction

    function byte unsigned byte_value();
      bit [31:0] value;
      value = next32();
      return value[31:24];
    endfunction
  endclass

  function automatic longint unsigned plusarg_seed();
    longint unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    return seed;
  endfunction

  // True when +test= names exactly this test
  function automatic bit test_chosen(string name);
    string chosen;
    if (!$value$plusargs("test=%s", chosen)) return 0;
    return chosen == name;
  endfunction

  // ==========================================================================
  // HOST BUS
  // ==========================================================================

  localparam int BEAT_BYTES = 64;

  // One AXI4 burst inside the memory model
  class vtr_axi_txn;
    int unsigned             id;
    longint unsigned         addr;
    int                      len;  // beats minus one
    bit              [  1:0] resp;
    longint                  due;  // first cycle its response may start
    longint                  accepted;  // cycle its AW or AR was taken
    longint                  cycle;  // cycle its response completed
    int                      serial;  // acceptance order across IDs
    int                      beat;  // next R beat to send
    bit              [511:0] data                                       [$];
    bit              [ 63:0] strb                                       [$];
  endclass

  // ==========================================================================
  // REGISTER MAP
  // ==========================================================================

  localparam bit [15:0] REG_ID = 16'h0000;
  localparam bit [15:0] REG_VERSION = 16'h0004;
  localparam bit [15:0] REG_PARAMS = 16'h0008;
  localparam bit [15:0] REG_CONTROL = 16'h0010;
  localparam bit [15:0] REG_STATUS = 16'h0014;
  localparam bit [15:0] REG_MAC_LO = 16'h0020;
  localparam bit [15:0] REG_MAC_HI = 16'h0024;
  localparam bit [15:0] REG_IP4 = 16'h0028;
  localparam bit [15:0] REG_IP6_0 = 16'h0030;
  localparam bit [15:0] REG_UDP_PORT = 16'h0040;
  localparam bit [15:0] REG_DESC_CREDIT = 16'h0044;
  localparam bit [15:0] REG_ACK_COALESCE = 16'h0048;
  localparam bit [15:0] REG_CC_DECREASE = 16'h004C;
  localparam bit [15:0] REG_CC_INTERVAL = 16'h0050;
  localparam bit [15:0] REG_CC_INCREASE = 16'h0054;
  localparam bit [15:0] REG_CC_SWEEP = 16'h0058;
  localparam bit [15:0] REG_RNR_DELAY = 16'h005C;
  localparam bit [15:0] REG_RETRY_LIMIT = 16'h0060;
  localparam bit [15:0] REG_EVENT_VECTOR = 16'h0064;
  localparam bit [15:0] REG_EVENT_STATUS = 16'h0068;
  localparam bit [15:0] REG_EVENT_DATA = 16'h006C;
  localparam bit [15:0] REG_STATS_CONTROL = 16'h0070;
  localparam bit [15:0] REG_CMD_ARG0 = 16'h0100;
  localparam bit [15:0] REG_CMD_RES0 = 16'h0180;
  localparam bit [15:0] REG_CMD_OPCODE = 16'h01C0;
  localparam bit [15:0] REG_CMD_STATUS = 16'h01C4;
  localparam bit [15:0] REG_SQ_DOORBELL = 16'h1000;
  localparam bit [15:0] REG_RQ_DOORBELL = 16'h1004;
  localparam bit [15:0] REG_CQ_DOORBELL = 16'h1008;
  localparam bit [15:0] REG_DROP_BASE = 16'h2000;

  localparam bit [15:0] STAT_TX_FRAMES = 16'h2100;
  localparam bit [15:0] STAT_TX_BYTES = 16'h2108;
  localparam bit [15:0] STAT_TX_ACKS = 16'h2110;
  localparam bit [15:0] STAT_TX_RETRANSMITS = 16'h2118;
  localparam bit [15:0] STAT_RX_FRAMES = 16'h2120;
  localparam bit [15:0] STAT_RX_BYTES = 16'h2128;
  localparam bit [15:0] STAT_RX_ADMITTED = 16'h2130;
  localparam bit [15:0] STAT_RX_ACKS = 16'h2138;
  localparam bit [15:0] STAT_TIMEOUTS = 16'h2140;
  localparam bit [15:0] STAT_RETRY_EXCEEDED = 16'h2148;
  localparam bit [15:0] STAT_NAK_TX_RNR = 16'h2150;
  localparam bit [15:0] STAT_NAK_TX_ACCESS = 16'h2158;
  localparam bit [15:0] STAT_NAK_TX_INVALID = 16'h2160;
  localparam bit [15:0] STAT_NAK_RX_RNR = 16'h2168;
  localparam bit [15:0] STAT_NAK_RX_ACCESS = 16'h2170;
  localparam bit [15:0] STAT_NAK_RX_INVALID = 16'h2178;
  localparam bit [15:0] STAT_ECN_CE_RX = 16'h2180;
  localparam bit [15:0] STAT_ECN_ECHO_RX = 16'h2188;
  localparam bit [15:0] STAT_CC_DECREASES = 16'h2190;
  localparam bit [15:0] STAT_HOST_ERRORS = 16'h2198;
  localparam bit [15:0] STAT_CQ_OVERFLOWS = 16'h21A0;
  localparam bit [15:0] STAT_DOORBELL_ERRORS = 16'h21A8;
  localparam bit [15:0] STAT_CONN_ERRORS = 16'h21B0;
  localparam bit [15:0] STAT_RELEASE_LATE_BIN0 = 16'h2200;
  localparam bit [15:0] STAT_PORT_LATE_BIN0 = 16'h2240;
  localparam bit [15:0] STAT_RELEASE_LATE_MAX = 16'h2280;
  localparam bit [15:0] STAT_PORT_LATE_MAX = 16'h2288;

  // Receive drop causes
  localparam int DROP_MAC_ERROR = 0;
  localparam int DROP_ETHERTYPE = 1;
  localparam int DROP_DST_MAC = 2;
  localparam int DROP_IP_HEADER = 3;
  localparam int DROP_IP_CSUM = 4;
  localparam int DROP_DST_IP = 5;
  localparam int DROP_UDP_PORT = 6;
  localparam int DROP_UDP_CSUM = 7;
  localparam int DROP_LENGTH = 8;
  localparam int DROP_CRC = 9;
  localparam int DROP_OPCODE = 10;
  localparam int DROP_UNKNOWN_CONN = 11;
  localparam int DROP_SRC_MISMATCH = 12;
  localparam int DROP_NOT_READY = 13;
  localparam int DROP_WINDOW = 14;
  localparam int DROP_DUPLICATE = 15;
  localparam int DROP_NO_RANGE = 16;
  localparam int DROP_RNR = 17;
  localparam int DROP_ACCESS = 18;
  localparam int DROP_INVALID = 19;
  localparam int DROP_OVERFLOW = 20;
  localparam int DROP_CAUSES = 21;

  // Commands and their errors
  localparam bit [7:0] CMD_CONN_CREATE = 8'h01;
  localparam bit [7:0] CMD_CONN_MODIFY = 8'h02;
  localparam bit [7:0] CMD_CONN_DESTROY = 8'h03;
  localparam bit [7:0] CMD_CONN_QUERY = 8'h04;
  localparam bit [7:0] CMD_REGION_REGISTER = 8'h10;
  localparam bit [7:0] CMD_REGION_DEREGISTER = 8'h11;
  localparam bit [7:0] CMD_CQ_CREATE = 8'h20;
  localparam bit [7:0] CMD_CQ_DESTROY = 8'h21;
  localparam bit [7:0] CMD_VECTOR_SET = 8'h30;

  localparam bit [7:0] ERR_OK = 8'd0;
  localparam bit [7:0] ERR_BAD_ARGUMENT = 8'd1;
  localparam bit [7:0] ERR_IN_USE = 8'd2;
  localparam bit [7:0] ERR_NOT_FOUND = 8'd3;
  localparam bit [7:0] ERR_HASH_FULL = 8'd4;
  localparam bit [7:0] ERR_INITIALIZING = 8'd5;
  localparam bit [7:0] ERR_REGION_BUSY = 8'd6;

  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_SLVERR = 2'b10;
  localparam bit [1:0] RESP_DECERR = 2'b11;

  typedef bit [31:0] cmd_args_t[24];
  typedef bit [31:0] cmd_results_t[8];

  // ==========================================================================
  // CRC-32
  // ==========================================================================

  // zlib's crc32 over DPI-C, one byte at a time, with zlib's own start value 0
  import "DPI-C" function int unsigned vtr_crc32_update(
    input int unsigned  crc,
    input byte unsigned data
  );

  localparam int unsigned CRC_RESIDUE = 32'h2144DF1C;

  // ==========================================================================
  // WIRE FORMAT
  // ==========================================================================

  localparam int ETH_BYTES = 14;
  localparam int IP4_BYTES = 20;
  localparam int IP6_BYTES = 40;
  localparam int UDP_BYTES = 8;
  localparam int TH_BYTES = 48;
  localparam int CRC_BYTES = 4;
  localparam int TH_OFS4 = 42;
  localparam int TH_OFS6 = 62;
  localparam int OVERHEAD4 = 94;
  localparam int OVERHEAD6 = 114;
  localparam int MAX_FRAME = 4210;

  localparam bit [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam bit [15:0] ETHERTYPE_IPV6 = 16'h86DD;

  localparam bit [7:0] OPC_SEND = 8'h01;
  localparam bit [7:0] OPC_WRITE = 8'h02;
  localparam bit [7:0] OPC_READ_REQ = 8'h03;
  localparam bit [7:0] OPC_READ_RESP = 8'h04;
  localparam bit [7:0] OPC_ACK = 8'h05;

  localparam int FLAG_ACK_REQ = 7;
  localparam int FLAG_ECN_ECHO = 6;
  localparam int FLAG_SACK_VALID = 5;
  localparam int FLAG_LAST = 4;
  localparam int FLAG_FIRST = 3;

  localparam bit [1:0] ECN_NOT_ECT = 2'b00;
  localparam bit [1:0] ECN_ECT0 = 2'b10;
  localparam bit [1:0] ECN_CE = 2'b11;

  // Fields of one frame, from the Ethernet header through the transport header
  typedef struct packed {
    bit         ipv6;
    bit [47:0]  dst_mac;
    bit [47:0]  src_mac;
    bit [127:0] src_ip;
    bit [127:0] dst_ip;
    bit [1:0]   ecn;
    bit [15:0]  sport;
    bit [15:0]  dport;
    bit [7:0]   opcode;
    bit [7:0]   flags;
    bit [7:0]   syndrome;
    bit [23:0]  dconn;
    bit [23:0]  psn;
    bit [31:0]  msg_id;
    bit [31:0]  offset;
    bit [31:0]  msg_len;
    bit [31:0]  key;
    bit [63:0]  vaddr;
    bit [23:0]  sack_base;
    bit [63:0]  sack_map;
  } vtr_hdr_t;

  class vtr_frame;
    byte unsigned data[$];
    bit mac_error;
    longint cycle;  // cycle of the last beat on the stream it was seen on
    int serial;  // order of capture, for the link model

    function vtr_frame copy();
      vtr_frame other = new();
      other.data = data;
      other.mac_error = mac_error;
      other.cycle = cycle;
      other.serial = serial;
      return other;
    endfunction

    function int size();
      return data.size();
    endfunction

    function bit [7:0] get8(int offset);
      if (offset < 0 || offset >= data.size()) return 8'h00;
      return data[offset];
    endfunction

    function bit [15:0] get16(int offset);
      return {get8(offset), get8(offset + 1)};
    endfunction

    function bit [23:0] get24(int offset);
      return {get8(offset), get8(offset + 1), get8(offset + 2)};
    endfunction

    function bit [31:0] get32(int offset);
      return {get16(offset), get16(offset + 2)};
    endfunction

    function bit [63:0] get64(int offset);
      return {get32(offset), get32(offset + 4)};
    endfunction

    function void put8(int offset, bit [7:0] value);
      while (data.size() <= offset) data.push_back(8'h00);
      data[offset] = value;
    endfunction

    function void put16(int offset, bit [15:0] value);
      put8(offset, value[15:8]);
      put8(offset + 1, value[7:0]);
    endfunction

    function void put24(int offset, bit [23:0] value);
      put8(offset, value[23:16]);
      put16(offset + 1, value[15:0]);
    endfunction

    function void put32(int offset, bit [31:0] value);
      put16(offset, value[31:16]);
      put16(offset + 2, value[15:0]);
    endfunction

    function void put64(int offset, bit [63:0] value);
      put32(offset, value[63:32]);
      put32(offset + 4, value[31:0]);
    endfunction

    function string hex();
      string text = "";
      foreach (data[index]) text = {text, $sformatf("%02x", data[index])};
      return text;
    endfunction
  endclass

  // Verdict of an independent parse, in the order of the receive checks
  typedef enum int {
    PARSE_OK,
    PARSE_SHORT,
    PARSE_ETHERTYPE,
    PARSE_IP_HEADER,
    PARSE_IP_CSUM,
    PARSE_UDP_CSUM,
    PARSE_LENGTH,
    PARSE_CRC,
    PARSE_OPCODE
  } vtr_parse_t;

  function automatic int transport_offset(bit ipv6);
    return ipv6 ? TH_OFS6 : TH_OFS4;
  endfunction

  // ==========================================================================
  // CHECKSUMS
  // ==========================================================================

  function automatic int unsigned crc32_range(vtr_frame frame, int first, int count);
    int unsigned crc = 0;
    for (int index = first; index < first + count; index++)
    crc = vtr_crc32_update(crc, frame.get8(index));
    return crc;
  endfunction

  // Sum of big-endian 16-bit words, the word at offset skip counted as zero
  function automatic bit [31:0] sum16(vtr_frame frame, int first, int count, int skip);
    bit [31:0] sum = 0;
    for (int index = 0; index < count; index += 2) begin
      bit [15:0] word;
      word = {frame.get8(first + index), index + 1 < count ? frame.get8(first + index + 1) : 8'h00};
      if (first + index != skip) sum += 32'(word);
    end
    return sum;
  endfunction

  function automatic bit [15:0] fold16(bit [31:0] sum);
    while (sum[31:16] != 0) sum = 32'(sum[31:16]) + 32'(sum[15:0]);
    return sum[15:0];
  endfunction

  function automatic bit [15:0] ip4_checksum(vtr_frame frame);
    return ~fold16(sum16(frame, ETH_BYTES, IP4_BYTES, ETH_BYTES + 10));
  endfunction

  // UDP checksum over the pseudo-header and the datagram of the UDP length
  // field, with the checksum field itself counted as zero. Bytes missing from
  // a short frame count as absent, so such a frame fails the check.
  function automatic bit [15:0] udp_checksum(vtr_frame frame);
    bit [31:0] sum = 0;
    bit        ipv6;
    int        udp;
    int        udp_length;
    int        present;
    bit [15:0] result;
    ipv6 = frame.get16(12) == ETHERTYPE_IPV6;
    udp = ETH_BYTES + (ipv6 ? IP6_BYTES : IP4_BYTES);
    udp_length = int'(frame.get16(udp + 4));
    present = frame.size() - udp;
    if (present > udp_length) present = udp_length;
    if (ipv6) sum += sum16(frame, ETH_BYTES + 8, 32, -1);
    else sum += sum16(frame, ETH_BYTES + 12, 8, -1);
    sum += 32'(udp_length[15:0]);
    sum += 32'd17;
    sum += sum16(frame, udp, present, udp + 6);
    result = ~fold16(sum);
    return result == 16'h0000 ? 16'hFFFF : result;
  endfunction

  function automatic bit [15:0] udp6_checksum(vtr_frame frame);
    return udp_checksum(frame);
  endfunction

  function automatic void fix_ip4_checksum(vtr_frame frame);
    frame.put16(ETH_BYTES + 10, ip4_checksum(frame));
  endfunction

  // ==========================================================================
  // BUILD AND PARSE
  // ==========================================================================

  function automatic vtr_frame build_frame(vtr_hdr_t header, byte unsigned payload[$]);
    vtr_frame    frame = new();
    int          th;
    int          udp;
    int          udp_length;
    int unsigned crc;
    th = transport_offset(header.ipv6);
    udp = th - UDP_BYTES;
    udp_length = UDP_BYTES + TH_BYTES + payload.size() + CRC_BYTES;

    // Ethernet
    frame.put64(0, {header.dst_mac, header.src_mac[47:32]});
    frame.put32(8, header.src_mac[31:0]);
    frame.put16(12, header.ipv6 ? ETHERTYPE_IPV6 : ETHERTYPE_IPV4);

    // IP
    if (header.ipv6) begin
      frame.put32(14, {4'h6, 6'h00, header.ecn, 20'h00000});
      frame.put16(18, udp_length[15:0]);
      frame.put8(20, 8'd17);
      frame.put8(21, 8'd64);
      for (int index = 0; index < 16; index++) begin
        frame.put8(22 + index, header.src_ip[127-8*index-:8]);
        frame.put8(38 + index, header.dst_ip[127-8*index-:8]);
      end
    end else begin
      frame.put8(14, 8'h45);
      frame.put8(15, {6'h00, header.ecn});
      frame.put16(16, 16'(IP4_BYTES + udp_length));
      frame.put16(18, 16'h0000);
      frame.put16(20, 16'h4000);
      frame.put8(22, 8'd64);
      frame.put8(23, 8'd17);
      frame.put16(24, 16'h0000);
      frame.put32(26, header.src_ip[31:0]);
      frame.put32(30, header.dst_ip[31:0]);
      fix_ip4_checksum(frame);
    end

    // UDP
    frame.put16(udp, header.sport);
    frame.put16(udp + 2, header.dport);
    frame.put16(udp + 4, udp_length[15:0]);
    frame.put16(udp + 6, 16'h0000);

    // Transport header and payload
    frame.put8(th + 0, header.opcode);
    frame.put8(th + 1, header.flags);
    frame.put8(th + 2, header.syndrome);
    frame.put24(th + 5, header.dconn);
    frame.put24(th + 9, header.psn);
    frame.put32(th + 12, header.msg_id);
    frame.put32(th + 16, header.offset);
    frame.put32(th + 20, header.msg_len);
    frame.put32(th + 24, header.key);
    frame.put64(th + 28, header.vaddr);
    frame.put24(th + 37, header.sack_base);
    frame.put64(th + 40, header.sack_map);
    foreach (payload[index]) frame.put8(th + TH_BYTES + index, payload[index]);

    // CRC trailer, least significant byte first
    crc = crc32_range(frame, th, TH_BYTES + payload.size());
    for (int index = 0; index < 4; index++)
    frame.put8(th + TH_BYTES + payload.size() + index, crc[8*index+:8]);

    if (header.ipv6) frame.put16(udp + 6, udp6_checksum(frame));
    return frame;
  endfunction

  function automatic bit [1:0] frame_ecn(vtr_frame frame);
    bit [7:0] value;
    if (frame.get16(12) == ETHERTYPE_IPV6) begin
      value = frame.get8(15);
      return value[5:4];
    end
    value = frame.get8(15);
    return value[1:0];
  endfunction

  // Sets CE on an ECN-capable frame and repairs the IPv4 header checksum. The
  // IPv6 UDP checksum does not cover the traffic class.
  function automatic bit mark_ce(vtr_frame frame);
    bit [7:0] value;
    if (frame.size() < ETH_BYTES + IP4_BYTES) return 0;
    if (frame_ecn(frame) == ECN_NOT_ECT || frame_ecn(frame) == ECN_CE) return 0;
    value = frame.get8(15);
    if (frame.get16(12) == ETHERTYPE_IPV6) begin
      value[5:4] = ECN_CE;
      frame.put8(15, value);
      return 1;
    end
    if (frame.get16(12) != ETHERTYPE_IPV4) return 0;
    value[1:0] = ECN_CE;
    frame.put8(15, value);
    fix_ip4_checksum(frame);
    return 1;
  endfunction

  // Parses and checks a frame independently of the design. The payload is
  // returned as its offset and length in the frame.
  function automatic vtr_parse_t parse_frame(vtr_frame frame, output vtr_hdr_t header,
                                             output int payload_offset, output int payload_length);
    bit [15:0] ethertype;
    int        th;
    int        udp;
    int        udp_length;
    bit [ 7:0] value;
    header = '0;
    payload_offset = 0;
    payload_length = 0;
    if (frame.size() < ETH_BYTES) return PARSE_SHORT;
    header.dst_mac = {frame.get32(0), frame.get16(4)};
    header.src_mac = {frame.get16(6), frame.get32(8)};
    ethertype = frame.get16(12);
    if (ethertype == ETHERTYPE_IPV6) header.ipv6 = 1;
    else if (ethertype != ETHERTYPE_IPV4) return PARSE_ETHERTYPE;
    th  = transport_offset(header.ipv6);
    udp = th - UDP_BYTES;
    if (frame.size() < th) return PARSE_SHORT;

    // IP
    header.ecn = frame_ecn(frame);
    if (header.ipv6) begin
      value = frame.get8(14);
      if (value[7:4] != 4'h6 || frame.get8(20) != 8'd17) return PARSE_IP_HEADER;
      for (int index = 0; index < 16; index++) begin
        header.src_ip[127-8*index-:8] = frame.get8(22 + index);
        header.dst_ip[127-8*index-:8] = frame.get8(38 + index);
      end
    end else begin
      value = frame.get8(20);
      if (frame.get8(
              14
          ) != 8'h45 || frame.get8(
              23
          ) != 8'd17 || value[5] || (frame.get16(
              20
          ) & 16'h1FFF) != 0)
        return PARSE_IP_HEADER;
      if (frame.get16(24) != ip4_checksum(frame)) return PARSE_IP_CSUM;
      header.src_ip = {96'h0, frame.get32(26)};
      header.dst_ip = {96'h0, frame.get32(30)};
    end

    // UDP
    header.sport = frame.get16(udp);
    header.dport = frame.get16(udp + 2);
    udp_length   = int'(frame.get16(udp + 4));
    if (header.ipv6) begin
      if (frame.get16(udp + 6) == 16'h0000 || frame.get16(udp + 6) != udp6_checksum(frame))
        return PARSE_UDP_CSUM;
    end else if (frame.get16(
            udp + 6
        ) != 16'h0000 && frame.get16(
            udp + 6
        ) != udp_checksum(
            frame
        )) begin
      return PARSE_UDP_CSUM;
    end

    // Lengths
    if (header.ipv6 && int'(frame.get16(18)) != frame.size() - ETH_BYTES - IP6_BYTES)
      return PARSE_LENGTH;
    if (!header.ipv6 && int'(frame.get16(16)) != frame.size() - ETH_BYTES) return PARSE_LENGTH;
    if (udp_length != frame.size() - udp) return PARSE_LENGTH;
    if (frame.size() < th + TH_BYTES + CRC_BYTES) return PARSE_LENGTH;

    // Transport header
    header.opcode = frame.get8(th + 0);
    header.flags = frame.get8(th + 1);
    header.syndrome = frame.get8(th + 2);
    header.dconn = frame.get24(th + 5);
    header.psn = frame.get24(th + 9);
    header.msg_id = frame.get32(th + 12);
    header.offset = frame.get32(th + 16);
    header.msg_len = frame.get32(th + 20);
    header.key = frame.get32(th + 24);
    header.vaddr = frame.get64(th + 28);
    header.sack_base = frame.get24(th + 37);
    header.sack_map = frame.get64(th + 40);
    payload_offset = th + TH_BYTES;
    payload_length = frame.size() - th - TH_BYTES - CRC_BYTES;
    if (header.opcode == OPC_READ_REQ && payload_length != 16) return PARSE_LENGTH;
    if (header.opcode == OPC_ACK && payload_length != 0) return PARSE_LENGTH;
    if (crc32_range(frame, th, frame.size() - th) != CRC_RESIDUE) return PARSE_CRC;
    if (header.opcode < OPC_SEND || header.opcode > OPC_ACK) return PARSE_OPCODE;
    return PARSE_OK;
  endfunction

  function automatic bit [31:0] frame_crc(vtr_frame frame);
    return frame.get32(frame.size() - 4);
  endfunction

  // Reads a frame written as hex bytes separated by white space
  function automatic vtr_frame load_frame(string path);
    vtr_frame frame;
    int handle;
    int value;
    handle = $fopen(path, "r");
    if (handle == 0) return null;
    frame = new();
    while ($fscanf(handle, "%h", value) == 1) frame.data.push_back(8'(value));
    $fclose(handle);
    return frame;
  endfunction

  // One row of the frame case list
  typedef struct {
    string name;
    int    version;
    int    conn;
    string outcome;
    int    length;
  } frame_case_t;

  function automatic void load_cases(string folder, output frame_case_t cases[$]);
    int handle;
    string line;
    cases.delete();
    handle = $fopen({folder, "/cases.tsv"}, "r");
    if (handle == 0) return;
    while ($fgets(
        line, handle
    ) > 0) begin
      frame_case_t row;
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(
              line, "%s %d %d %s %d", row.name, row.version, row.conn, row.outcome, row.length
          ) == 5)
        cases.push_back(row);
    end
    $fclose(handle);
  endfunction

endpackage
