// Receive stream intake: buffer writes, header fields, header checks, CRC and checksum verdicts.
`include "vtr_defs.vh"

module vtr_rx_ingress #(
    parameter INGRESS_BEATS = `VTR_INGRESS_BYTES / `VTR_BEAT_BYTES,
    parameter MAX_BEATS     = 66,                                    // ingress frame limit
    parameter ADDR_W        = $clog2(INGRESS_BEATS)                  // derived
) (
    input wire clk,
    input wire rst,

    input wire [`VTR_AXIS_DATA_W-1:0] s_axis_rx_tdata,
    input wire [`VTR_AXIS_KEEP_W-1:0] s_axis_rx_tkeep,
    input wire                        s_axis_rx_tlast,
    input wire                        s_axis_rx_tuser,
    input wire                        s_axis_rx_tvalid,
    input wire                        s_axis_rx_tready,

    input wire [ 47:0] cfg_local_mac,
    input wire [ 31:0] cfg_local_ip4,
    input wire [127:0] cfg_local_ip6,
    input wire [ 15:0] cfg_udp_port,

    // Intake state for the ready decision
    output wire in_frame,
    output wire discarding,
    output wire beat_stored,
    output wire frame_started,

    // Ingress buffer write
    output wire                        buf_we,
    output wire [          ADDR_W-1:0] buf_waddr,
    output wire [`VTR_AXIS_DATA_W-1:0] buf_wdata,

    // Header fields, one cycle after the header is complete
    output wire                       hdr_valid,
    output wire                       hdr_lookup,
    output wire [         ADDR_W-1:0] hdr_start,
    output wire                       hdr_ipv6,
    output wire                       hdr_ecn_ce,
    output wire [`VTR_CONN_NUM_W-1:0] hdr_number,
    output wire [     `VTR_OPC_W-1:0] hdr_opcode,
    output wire [                7:0] hdr_flags,
    output wire [     `VTR_PSN_W-1:0] hdr_psn,
    output wire [  `VTR_MSG_ID_W-1:0] hdr_msg_id,
    output wire [     `VTR_LEN_W-1:0] hdr_offset,
    output wire [     `VTR_LEN_W-1:0] hdr_msg_len,
    output wire [     `VTR_KEY_W-1:0] hdr_key,
    output wire [    `VTR_ADDR_W-1:0] hdr_vaddr,
    output wire [               95:0] hdr_aux,      // READ_REQUEST payload or ACK SACK block
    output wire [              127:0] hdr_src_ip,
    output wire [               15:0] hdr_udp_len,

    // Header verdict, three cycles after the header is complete
    output wire                   hchk_valid,
    output wire                   hchk_drop,
    output wire [`VTR_DROP_W-1:0] hchk_cause,

    // Frame end verdict, seven cycles after the last beat is taken
    output wire                   end_valid,
    output wire                   end_drop,
    output wire [`VTR_DROP_W-1:0] end_cause,
    output wire                   end_overflow,
    output wire [           12:0] end_payload_len,
    output wire [            6:0] end_beats,

    // Statistics, one pulse per frame
    output wire        stat_frame_valid,
    output wire [16:0] stat_frame_bytes
);

  // SIZES
  localparam DATA_W = `VTR_AXIS_DATA_W;
  localparam KEEP_W = `VTR_AXIS_KEEP_W;
  localparam INDEX_W = 11;  // beat index in a frame, saturating
  localparam [INDEX_W-1:0] INDEX_MAX = {INDEX_W{1'b1}};
  localparam [INDEX_W-1:0] STORE_LIMIT = MAX_BEATS[INDEX_W-1:0];
  localparam [5:0] CRC_START4 = `VTR_TH_OFS4;
  localparam [5:0] CRC_START6 = `VTR_TH_OFS6;
  localparam [16:0] OVERHEAD4 = `VTR_OVERHEAD4;
  localparam [16:0] OVERHEAD6 = `VTR_OVERHEAD6;
  localparam [16:0] IP4_ETH_BYTES = `VTR_ETH_HDR_BYTES;
  localparam [16:0] IP6_FIXED_BYTES = `VTR_ETH_HDR_BYTES + `VTR_IP6_HDR_BYTES;
  localparam [15:0] IP4_HDR_LEN = `VTR_IP4_HDR_BYTES;
  localparam [31:0] CRC_RESIDUE = 32'h2144DF1C;

  // Transport header offsets, frame byte of each field on IPv4 and on IPv6
  localparam ETH_TYPE_OFS = `VTR_ETH_TYPE_OFS;
  localparam UDP4_LEN_OFS = `VTR_UDP4_OFS + `VTR_UDP_LEN_OFS;
  localparam UDP6_LEN_OFS = `VTR_UDP6_OFS + `VTR_UDP_LEN_OFS;
  localparam TH4 = `VTR_TH_OFS4;
  localparam TH6 = `VTR_TH_OFS6;

  // FIELD ACCESS
  // Frame bytes 0 to 127 sit in one vector with byte k at bits 8k+7:8k, and
  // fields are big-endian.
  function [7:0] be8(input [2*DATA_W-1:0] frame, input integer offset);
    be8 = frame[offset*8+:8];
  endfunction

  function [15:0] be16(input [2*DATA_W-1:0] frame, input integer offset);
    be16 = {be8(frame, offset), be8(frame, offset + 1)};
  endfunction

  function [23:0] be24(input [2*DATA_W-1:0] frame, input integer offset);
    be24 = {be16(frame, offset), be8(frame, offset + 2)};
  endfunction

  function [31:0] be32(input [2*DATA_W-1:0] frame, input integer offset);
    be32 = {be16(frame, offset), be16(frame, offset + 2)};
  endfunction

  function [63:0] be64(input [2*DATA_W-1:0] frame, input integer offset);
    be64 = {be32(frame, offset), be32(frame, offset + 4)};
  endfunction

  // INTAKE
  wire               take;
  reg                in_frame_reg;
  reg  [INDEX_W-1:0] index_reg;
  reg  [ ADDR_W-1:0] wr_ptr_reg;
  wire [INDEX_W-1:0] take_index;
  wire               take_store;

  assign take          = s_axis_rx_tvalid && s_axis_rx_tready;
  assign take_index    = in_frame_reg ? index_reg : {INDEX_W{1'b0}};
  assign take_store    = (take_index < STORE_LIMIT);
  assign in_frame      = in_frame_reg;
  assign discarding    = in_frame_reg && (index_reg >= STORE_LIMIT);
  assign beat_stored   = take && take_store;
  assign frame_started = take && !in_frame_reg;

  always @(posedge clk) begin
    if (rst) begin
      in_frame_reg <= 1'b0;
      index_reg    <= {INDEX_W{1'b0}};
      wr_ptr_reg   <= {ADDR_W{1'b0}};
    end else if (take) begin
      in_frame_reg <= !s_axis_rx_tlast;
      index_reg    <= (take_index == INDEX_MAX) ? INDEX_MAX : take_index + 1'b1;
      if (take_store) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
    end
  end

  // BEAT REGISTER
  reg               s1_valid_reg;
  reg [ DATA_W-1:0] s1_data_reg;
  reg [ KEEP_W-1:0] s1_keep_reg;
  reg               s1_last_reg;
  reg               s1_user_reg;
  reg [INDEX_W-1:0] s1_index_reg;
  reg               s1_store_reg;
  reg [ ADDR_W-1:0] s1_addr_reg;
  reg [ ADDR_W-1:0] start_ptr_reg;

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= take;
    end
    s1_data_reg  <= s_axis_rx_tdata;
    s1_keep_reg  <= s_axis_rx_tkeep;
    s1_last_reg  <= s_axis_rx_tlast;
    s1_user_reg  <= s_axis_rx_tuser;
    s1_index_reg <= take_index;
    s1_store_reg <= take_store;
    s1_addr_reg  <= wr_ptr_reg;
    if (take && !in_frame_reg) begin
      start_ptr_reg <= wr_ptr_reg;
    end
  end

  assign buf_we    = s1_valid_reg && s1_store_reg;
  assign buf_waddr = s1_addr_reg;
  assign buf_wdata = s1_data_reg;

  // BEAT CHECKS
  // Bytes whose tkeep bit is clear read as zero in every header field and
  // in the UDP checksum.
  reg     [DATA_W-1:0] masked;
  reg     [       5:0] last_byte;
  reg                  keep_ok;
  integer              b;

  always @* begin
    for (b = 0; b < KEEP_W; b = b + 1) begin
      masked[b*8+:8] = s1_data_reg[b*8+:8] & {8{s1_keep_reg[b]}};
    end
    last_byte = 6'd0;
    for (b = 0; b < KEEP_W - 1; b = b + 1) begin
      if (s1_keep_reg[b] && !s1_keep_reg[b+1]) begin
        last_byte = last_byte | b[5:0];
      end
    end
    if (s1_keep_reg[KEEP_W-1]) begin
      last_byte = 6'd63;
    end
    if (s1_last_reg) begin
      keep_ok = s1_keep_reg[0] && ((s1_keep_reg[KEEP_W-1:1] & ~s1_keep_reg[KEEP_W-2:0]) == 0);
    end else begin
      keep_ok = &s1_keep_reg;
    end
  end

  reg  [  DATA_W-1:0] hdr0_reg;
  reg                 ipv6_frame_reg;
  reg                 keep_bad_reg;
  wire                s1_first;
  wire                beat_ipv6;
  wire                hdr_event;
  wire [2*DATA_W-1:0] frame_head;
  wire [2*DATA_W-1:0] beat_head;

  assign beat_head = {{DATA_W{1'b0}}, masked};
  assign s1_first = (s1_index_reg == {INDEX_W{1'b0}});
  assign beat_ipv6 = s1_first ? (be16(
      beat_head, ETH_TYPE_OFS
  ) == `VTR_ETHERTYPE_IPV6) : ipv6_frame_reg;
  assign hdr_event = s1_valid_reg && (s1_first ? s1_last_reg : (s1_index_reg == 1));
  assign frame_head = s1_first ? beat_head : {masked, hdr0_reg};

  always @(posedge clk) begin
    if (s1_valid_reg && s1_first) begin
      hdr0_reg       <= masked;
      ipv6_frame_reg <= beat_ipv6;
    end
    if (rst) begin
      keep_bad_reg <= 1'b0;
    end else if (s1_valid_reg) begin
      keep_bad_reg <= !s1_last_reg && ((!s1_first && keep_bad_reg) || !keep_ok);
    end
  end

  // CRC AND CHECKSUM
  wire        crc_valid;
  wire [31:0] crc_value;
  wire [ 5:0] crc_end;
  wire        csum_valid;
  wire        csum_ok;
  wire [15:0] beat_udp_len;

  assign beat_udp_len = beat_ipv6 ? be16(beat_head, UDP6_LEN_OFS) : be16(beat_head, UDP4_LEN_OFS);

  // A one-beat frame is shorter than its headers and trailer, so it is
  // dropped and its CRC is never used. Its range runs to the end of the beat
  // to avoid offering an end below the start.
  assign crc_end = (s1_first && s1_last_reg) ? 6'd63 : last_byte;

  vtr_crc32_512 u_crc (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s1_valid_reg),
      .s_first(s1_first),
      .s_last (s1_last_reg),
      .s_data (s1_data_reg),
      .s_start(beat_ipv6 ? CRC_START6 : CRC_START4),
      .s_end  (crc_end),
      .m_valid(crc_valid),
      .m_crc  (crc_value)
  );

  vtr_rx_csum u_csum (
      .clk      (clk),
      .rst      (rst),
      .s_valid  (s1_valid_reg),
      .s_first  (s1_first),
      .s_last   (s1_last_reg),
      .s_data   (masked),
      .s_ipv6   (beat_ipv6),
      .s_udp_len(beat_udp_len),
      .m_valid  (csum_valid),
      .m_ok     (csum_ok)
  );

  // HEADER FIELDS
  reg               h1_valid_reg;
  reg               h1_lookup_reg;
  reg  [ADDR_W-1:0] h1_start_reg;
  reg               h1_ipv6_reg;
  reg  [      15:0] h1_ethertype_reg;
  reg  [      47:0] h1_dst_mac_reg;
  reg  [       7:0] h1_ver_reg;
  reg  [      15:0] h1_frag_reg;
  reg  [       7:0] h1_proto_reg;
  reg  [     159:0] h1_ip4_hdr_reg;
  reg  [     127:0] h1_dst_ip_reg;
  reg  [     127:0] h1_src_ip_reg;
  reg  [      15:0] h1_dport_reg;
  reg  [      15:0] h1_udp_len_reg;
  reg  [      15:0] h1_udp_csum_reg;
  reg  [      15:0] h1_ip_len_reg;
  reg               h1_ecn_ce_reg;
  reg  [       7:0] h1_opcode_reg;
  reg  [       7:0] h1_flags_reg;
  reg  [      23:0] h1_number_reg;
  reg  [      23:0] h1_psn_reg;
  reg  [      31:0] h1_msg_id_reg;
  reg  [      31:0] h1_offset_reg;
  reg  [      31:0] h1_msg_len_reg;
  reg  [      31:0] h1_key_reg;
  reg  [      63:0] h1_vaddr_reg;
  reg  [      95:0] h1_aux_reg;

  wire              head_ipv6;

  assign head_ipv6 = beat_ipv6;

  always @(posedge clk) begin
    if (rst) begin
      h1_valid_reg <= 1'b0;
    end else begin
      h1_valid_reg <= hdr_event;
    end
    if (hdr_event) begin
      h1_lookup_reg <= !s1_first;
      h1_start_reg <= s1_first ? s1_addr_reg : start_ptr_reg;
      h1_ipv6_reg <= head_ipv6;
      h1_ethertype_reg <= be16(frame_head, ETH_TYPE_OFS);
      h1_dst_mac_reg <= {
        be16(frame_head, `VTR_ETH_DST_OFS), be32(frame_head, `VTR_ETH_DST_OFS + 2)
      };
      h1_ver_reg <= be8(frame_head, `VTR_IP4_OFS);
      h1_frag_reg <= be16(frame_head, `VTR_IP4_FRAG_OFS);
      h1_ip4_hdr_reg <= frame_head[`VTR_IP4_OFS*8+:`VTR_IP4_HDR_BYTES*8];
      if (head_ipv6) begin
        h1_proto_reg <= be8(frame_head, `VTR_IP6_NEXT_OFS);
        h1_dst_ip_reg <= {
          be64(frame_head, `VTR_IP6_DST_OFS), be64(frame_head, `VTR_IP6_DST_OFS + 8)
        };
        h1_src_ip_reg <= {
          be64(frame_head, `VTR_IP6_SRC_OFS), be64(frame_head, `VTR_IP6_SRC_OFS + 8)
        };
        h1_dport_reg <= be16(frame_head, `VTR_UDP6_OFS + `VTR_UDP_DPORT_OFS);
        h1_udp_len_reg <= be16(frame_head, `VTR_UDP6_OFS + `VTR_UDP_LEN_OFS);
        h1_udp_csum_reg <= be16(frame_head, `VTR_UDP6_OFS + `VTR_UDP_CSUM_OFS);
        h1_ip_len_reg <= be16(frame_head, `VTR_IP6_PAYLEN_OFS);
        h1_ecn_ce_reg <= (frame_head[(`VTR_IP6_OFS+1)*8+4+:2] == `VTR_ECN_CE);
        h1_opcode_reg <= be8(frame_head, TH6 + `VTR_TH_OPCODE_OFS);
        h1_flags_reg <= be8(frame_head, TH6 + `VTR_TH_FLAGS_OFS);
        h1_number_reg <= be24(frame_head, TH6 + `VTR_TH_DCONN_OFS);
        h1_psn_reg <= be24(frame_head, TH6 + `VTR_TH_PSN_OFS);
        h1_msg_id_reg <= be32(frame_head, TH6 + `VTR_TH_MSG_ID_OFS);
        h1_offset_reg <= be32(frame_head, TH6 + `VTR_TH_OFFSET_OFS);
        h1_msg_len_reg <= be32(frame_head, TH6 + `VTR_TH_MSG_LEN_OFS);
        h1_key_reg <= be32(frame_head, TH6 + `VTR_TH_KEY_OFS);
        h1_vaddr_reg <= be64(frame_head, TH6 + `VTR_TH_VADDR_OFS);
        h1_aux_reg <= aux_fields(frame_head, TH6, `VTR_PAYLOAD_OFS6);
      end else begin
        h1_proto_reg    <= be8(frame_head, `VTR_IP4_PROTO_OFS);
        h1_dst_ip_reg   <= {96'd0, be32(frame_head, `VTR_IP4_DST_OFS)};
        h1_src_ip_reg   <= {96'd0, be32(frame_head, `VTR_IP4_SRC_OFS)};
        h1_dport_reg    <= be16(frame_head, `VTR_UDP4_OFS + `VTR_UDP_DPORT_OFS);
        h1_udp_len_reg  <= be16(frame_head, `VTR_UDP4_OFS + `VTR_UDP_LEN_OFS);
        h1_udp_csum_reg <= be16(frame_head, `VTR_UDP4_OFS + `VTR_UDP_CSUM_OFS);
        h1_ip_len_reg   <= be16(frame_head, `VTR_IP4_TOTLEN_OFS);
        h1_ecn_ce_reg   <= (frame_head[`VTR_IP4_TOS_OFS*8+:2] == `VTR_ECN_CE);
        h1_opcode_reg   <= be8(frame_head, TH4 + `VTR_TH_OPCODE_OFS);
        h1_flags_reg    <= be8(frame_head, TH4 + `VTR_TH_FLAGS_OFS);
        h1_number_reg   <= be24(frame_head, TH4 + `VTR_TH_DCONN_OFS);
        h1_psn_reg      <= be24(frame_head, TH4 + `VTR_TH_PSN_OFS);
        h1_msg_id_reg   <= be32(frame_head, TH4 + `VTR_TH_MSG_ID_OFS);
        h1_offset_reg   <= be32(frame_head, TH4 + `VTR_TH_OFFSET_OFS);
        h1_msg_len_reg  <= be32(frame_head, TH4 + `VTR_TH_MSG_LEN_OFS);
        h1_key_reg      <= be32(frame_head, TH4 + `VTR_TH_KEY_OFS);
        h1_vaddr_reg    <= be64(frame_head, TH4 + `VTR_TH_VADDR_OFS);
        h1_aux_reg      <= aux_fields(frame_head, TH4, `VTR_PAYLOAD_OFS4);
      end
    end
  end

  // READ_REQUEST sink key and address, or ACK syndrome, SACK base and bitmap.
  // The opcode picks which one the consumer reads.
  function [95:0] aux_fields(input [2*DATA_W-1:0] frame, input integer th, input integer payload);
    begin
      if (be8(frame, th + `VTR_TH_OPCODE_OFS) == `VTR_OPC_ACK) begin
        aux_fields = {
          be8(frame, th + `VTR_TH_SYNDROME_OFS),
          be24(frame, th + `VTR_TH_SACK_BASE_OFS),
          be64(frame, th + `VTR_TH_SACK_MAP_OFS)
        };
      end else begin
        aux_fields = {be32(frame, payload), be64(frame, payload + 8)};
      end
    end
  endfunction

  assign hdr_valid   = h1_valid_reg;
  assign hdr_lookup  = h1_lookup_reg;
  assign hdr_start   = h1_start_reg;
  assign hdr_ipv6    = h1_ipv6_reg;
  assign hdr_ecn_ce  = h1_ecn_ce_reg;
  assign hdr_number  = h1_number_reg;
  assign hdr_opcode  = h1_opcode_reg;
  assign hdr_flags   = h1_flags_reg;
  assign hdr_psn     = h1_psn_reg;
  assign hdr_msg_id  = h1_msg_id_reg;
  assign hdr_offset  = h1_offset_reg;
  assign hdr_msg_len = h1_msg_len_reg;
  assign hdr_key     = h1_key_reg;
  assign hdr_vaddr   = h1_vaddr_reg;
  assign hdr_aux     = h1_aux_reg;
  assign hdr_src_ip  = h1_src_ip_reg;
  assign hdr_udp_len = h1_udp_len_reg;

  // HEADER CHECKS
  reg     [19:0] ip4_sum;
  integer        w;

  always @* begin
    ip4_sum = 20'd0;
    for (w = 0; w < `VTR_IP4_HDR_BYTES / 2; w = w + 1) begin
      ip4_sum = ip4_sum + {4'd0, h1_ip4_hdr_reg[w*16+:8], h1_ip4_hdr_reg[w*16+8+:8]};
    end
  end

  reg        h2_valid_reg;
  reg        h2_ipv6_reg;
  reg        h2_bad_type_reg;
  reg        h2_bad_mac_reg;
  reg        h2_bad_ip_reg;
  reg        h2_bad_dst_reg;
  reg        h2_bad_port_reg;
  reg        h2_bad_opcode_reg;
  reg [19:0] h2_ip4_sum_reg;

  always @(posedge clk) begin
    if (rst) begin
      h2_valid_reg <= 1'b0;
    end else begin
      h2_valid_reg <= h1_valid_reg;
    end
    h2_ipv6_reg <= h1_ipv6_reg;
    h2_bad_type_reg <= (h1_ethertype_reg != `VTR_ETHERTYPE_IPV4) &&
        (h1_ethertype_reg != `VTR_ETHERTYPE_IPV6);
    h2_bad_mac_reg <= (h1_dst_mac_reg != cfg_local_mac);
    if (h1_ipv6_reg) begin
      h2_bad_ip_reg  <= (h1_ver_reg[7:4] != 4'd6) || (h1_proto_reg != `VTR_IP_PROTO_UDP);
      h2_bad_dst_reg <= (h1_dst_ip_reg != cfg_local_ip6);
    end else begin
      h2_bad_ip_reg <= (h1_ver_reg != `VTR_IP4_VER_IHL) || ((h1_frag_reg & 16'h3FFF) != 16'd0) ||
          (h1_proto_reg != `VTR_IP_PROTO_UDP);
      h2_bad_dst_reg <= (h1_dst_ip_reg[31:0] != cfg_local_ip4);
    end
    h2_bad_port_reg   <= (h1_dport_reg != cfg_udp_port);
    h2_bad_opcode_reg <= (h1_opcode_reg < `VTR_OPC_SEND) || (h1_opcode_reg > `VTR_OPC_ACK);
    h2_ip4_sum_reg    <= ip4_sum;
  end

  // The sum of ten words is below 0xA0000, so it folds to all ones only
  // when its first fold is exactly 0x0FFFF.
  wire [16:0] ip4_fold;
  wire        bad_ip_csum;

  assign ip4_fold    = {1'b0, h2_ip4_sum_reg[15:0]} + {13'd0, h2_ip4_sum_reg[19:16]};
  assign bad_ip_csum = !h2_ipv6_reg && (ip4_fold != 17'h0FFFF);

  reg                   h3_valid_reg;
  reg                   h3_drop_reg;
  reg [`VTR_DROP_W-1:0] h3_cause_reg;

  always @(posedge clk) begin
    if (rst) begin
      h3_valid_reg <= 1'b0;
    end else begin
      h3_valid_reg <= h2_valid_reg;
    end
    h3_drop_reg <= h2_bad_type_reg || h2_bad_mac_reg || h2_bad_ip_reg || bad_ip_csum ||
        h2_bad_dst_reg || h2_bad_port_reg || h2_bad_opcode_reg;
    if (h2_bad_type_reg) begin
      h3_cause_reg <= `VTR_DROP_ETHERTYPE;
    end else if (h2_bad_mac_reg) begin
      h3_cause_reg <= `VTR_DROP_DST_MAC;
    end else if (h2_bad_ip_reg) begin
      h3_cause_reg <= `VTR_DROP_IP_HEADER;
    end else if (bad_ip_csum) begin
      h3_cause_reg <= `VTR_DROP_IP_CSUM;
    end else if (h2_bad_dst_reg) begin
      h3_cause_reg <= `VTR_DROP_DST_IP;
    end else if (h2_bad_port_reg) begin
      h3_cause_reg <= `VTR_DROP_UDP_PORT;
    end else begin
      h3_cause_reg <= `VTR_DROP_OPCODE;
    end
  end

  assign hchk_valid = h3_valid_reg;
  assign hchk_drop  = h3_drop_reg;
  assign hchk_cause = h3_cause_reg;

  // FRAME END
  // The header fields of a frame stay in the h1 registers through the cycle
  // after its last beat, because the next header event is at least one beat
  // later, so e1 can read them.
  reg                e1_valid_reg;
  reg  [       16:0] e1_bytes_reg;
  reg                e1_mac_error_reg;
  reg                e1_keep_bad_reg;
  reg                e1_overflow_reg;
  reg  [        6:0] e1_beats_reg;
  wire [INDEX_W-1:0] s1_count;

  assign s1_count = (s1_index_reg == INDEX_MAX) ? INDEX_MAX : s1_index_reg + 1'b1;

  always @(posedge clk) begin
    if (rst) begin
      e1_valid_reg <= 1'b0;
    end else begin
      e1_valid_reg <= s1_valid_reg && s1_last_reg;
    end
    e1_bytes_reg     <= {s1_index_reg, 6'd0} + {11'd0, last_byte} + 17'd1;
    e1_mac_error_reg <= s1_user_reg;
    e1_keep_bad_reg  <= (!s1_first && keep_bad_reg) || !keep_ok;
    e1_overflow_reg  <= (s1_count > STORE_LIMIT);
    e1_beats_reg     <= (s1_count > STORE_LIMIT) ? STORE_LIMIT[6:0] : s1_count[6:0];
  end

  assign stat_frame_valid = !rst && e1_valid_reg;
  assign stat_frame_bytes = e1_bytes_reg;

  // Length rules
  wire [16:0] overhead;
  wire [16:0] ip_frame_bytes;
  wire [15:0] ip_payload;
  wire        bad_length;
  wire        udp_zero;
  wire [12:0] payload_bytes;

  assign overhead = h1_ipv6_reg ? OVERHEAD6 : OVERHEAD4;
  assign ip_frame_bytes = h1_ipv6_reg ? ({1'b0, h1_ip_len_reg} + IP6_FIXED_BYTES) :
      ({1'b0, h1_ip_len_reg} + IP4_ETH_BYTES);
  assign ip_payload = h1_ipv6_reg ? h1_ip_len_reg : (h1_ip_len_reg - IP4_HDR_LEN);
  assign payload_bytes = e1_bytes_reg[12:0] - overhead[12:0];
  assign udp_zero = (h1_udp_csum_reg == 16'd0);
  assign bad_length = e1_keep_bad_reg || (e1_bytes_reg < overhead) ||
      (e1_bytes_reg != ip_frame_bytes) || (h1_udp_len_reg != ip_payload) ||
      ((h1_opcode_reg == `VTR_OPC_READ_REQ) &&
       (e1_bytes_reg != overhead + `VTR_READ_REQ_PAYLOAD)) ||
      ((h1_opcode_reg == `VTR_OPC_ACK) && (e1_bytes_reg != overhead));

  reg        e2_valid_reg;
  reg        e2_mac_error_reg;
  reg        e2_bad_length_reg;
  reg        e2_overflow_reg;
  reg [ 6:0] e2_beats_reg;
  reg [12:0] e2_payload_reg;
  reg        e2_ipv6_reg;
  reg        e2_udp_zero_reg;

  always @(posedge clk) begin
    if (rst) begin
      e2_valid_reg <= 1'b0;
    end else begin
      e2_valid_reg <= e1_valid_reg;
    end
    e2_mac_error_reg  <= e1_mac_error_reg;
    e2_bad_length_reg <= bad_length;
    e2_overflow_reg   <= e1_overflow_reg;
    e2_beats_reg      <= e1_beats_reg;
    e2_payload_reg    <= payload_bytes;
    e2_ipv6_reg       <= h1_ipv6_reg;
    e2_udp_zero_reg   <= udp_zero;
  end

  // CRC verdict arrives with e2, the checksum verdict with e5
  reg        e3_valid_reg;
  reg        e3_mac_error_reg;
  reg        e3_bad_length_reg;
  reg        e3_overflow_reg;
  reg [ 6:0] e3_beats_reg;
  reg [12:0] e3_payload_reg;
  reg        e3_ipv6_reg;
  reg        e3_udp_zero_reg;
  reg        e3_bad_crc_reg;
  reg        e4_valid_reg;
  reg        e4_mac_error_reg;
  reg        e4_bad_length_reg;
  reg        e4_overflow_reg;
  reg [ 6:0] e4_beats_reg;
  reg [12:0] e4_payload_reg;
  reg        e4_ipv6_reg;
  reg        e4_udp_zero_reg;
  reg        e4_bad_crc_reg;
  reg        e5_valid_reg;
  reg        e5_mac_error_reg;
  reg        e5_bad_length_reg;
  reg        e5_overflow_reg;
  reg [ 6:0] e5_beats_reg;
  reg [12:0] e5_payload_reg;
  reg        e5_ipv6_reg;
  reg        e5_udp_zero_reg;
  reg        e5_bad_crc_reg;

  always @(posedge clk) begin
    if (rst) begin
      e3_valid_reg <= 1'b0;
      e4_valid_reg <= 1'b0;
      e5_valid_reg <= 1'b0;
    end else begin
      e3_valid_reg <= e2_valid_reg;
      e4_valid_reg <= e3_valid_reg;
      e5_valid_reg <= e4_valid_reg;
    end
    e3_mac_error_reg  <= e2_mac_error_reg;
    e3_bad_length_reg <= e2_bad_length_reg;
    e3_overflow_reg   <= e2_overflow_reg;
    e3_beats_reg      <= e2_beats_reg;
    e3_payload_reg    <= e2_payload_reg;
    e3_ipv6_reg       <= e2_ipv6_reg;
    e3_udp_zero_reg   <= e2_udp_zero_reg;
    e3_bad_crc_reg    <= (crc_value != CRC_RESIDUE);
    e4_mac_error_reg  <= e3_mac_error_reg;
    e4_bad_length_reg <= e3_bad_length_reg;
    e4_overflow_reg   <= e3_overflow_reg;
    e4_beats_reg      <= e3_beats_reg;
    e4_payload_reg    <= e3_payload_reg;
    e4_ipv6_reg       <= e3_ipv6_reg;
    e4_udp_zero_reg   <= e3_udp_zero_reg;
    e4_bad_crc_reg    <= e3_bad_crc_reg;
    e5_mac_error_reg  <= e4_mac_error_reg;
    e5_bad_length_reg <= e4_bad_length_reg;
    e5_overflow_reg   <= e4_overflow_reg;
    e5_beats_reg      <= e4_beats_reg;
    e5_payload_reg    <= e4_payload_reg;
    e5_ipv6_reg       <= e4_ipv6_reg;
    e5_udp_zero_reg   <= e4_udp_zero_reg;
    e5_bad_crc_reg    <= e4_bad_crc_reg;
  end

  // A zero UDP checksum is accepted on IPv4 only
  wire bad_udp_csum;

  assign bad_udp_csum = e5_ipv6_reg ? (e5_udp_zero_reg || !csum_ok) :
      (!e5_udp_zero_reg && !csum_ok);

  reg                   end_valid_reg;
  reg                   end_drop_reg;
  reg [`VTR_DROP_W-1:0] end_cause_reg;
  reg                   end_overflow_reg;
  reg [           12:0] end_payload_reg;
  reg [            6:0] end_beats_reg;

  always @(posedge clk) begin
    if (rst) begin
      end_valid_reg <= 1'b0;
    end else begin
      end_valid_reg <= e5_valid_reg;
    end
    end_drop_reg <= e5_mac_error_reg || bad_udp_csum || e5_bad_length_reg || e5_bad_crc_reg;
    if (e5_mac_error_reg) begin
      end_cause_reg <= `VTR_DROP_MAC_ERROR;
    end else if (bad_udp_csum) begin
      end_cause_reg <= `VTR_DROP_UDP_CSUM;
    end else if (e5_bad_length_reg) begin
      end_cause_reg <= `VTR_DROP_LENGTH;
    end else begin
      end_cause_reg <= `VTR_DROP_CRC;
    end
    end_overflow_reg <= e5_overflow_reg;
    end_payload_reg  <= e5_payload_reg;
    end_beats_reg    <= e5_beats_reg;
  end

  assign end_valid       = end_valid_reg;
  assign end_drop        = end_drop_reg;
  assign end_cause       = end_cause_reg;
  assign end_overflow    = end_overflow_reg;
  assign end_payload_len = end_payload_reg;
  assign end_beats       = end_beats_reg;

endmodule
