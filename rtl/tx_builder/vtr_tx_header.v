// Header bytes of one frame, Ethernet through the transport header.
`include "vtr_defs.vh"

module vtr_tx_header (
    input  wire                 ipv6,
    input  wire [         47:0] local_mac,
    input  wire [         47:0] remote_mac,
    input  wire [         31:0] local_ip4,
    input  wire [        127:0] local_ip6,
    input  wire [        127:0] remote_ip,      // IPv4 in bits 31:0
    input  wire [         15:0] udp_sport,
    input  wire [         15:0] udp_dport,
    input  wire [          1:0] ecn,
    input  wire [`VTR_TH_W-1:0] th,             // header byte 0 in the top byte
    input  wire                 extra_valid,    // READ_REQUEST payload follows the header
    input  wire [        127:0] extra,          // its byte 0 in the top byte
    input  wire [         12:0] payload_bytes,  // bytes read from the host
    output wire [       1023:0] beats,          // frame byte 0 in bits 7:0
    output wire [          6:0] header_bytes,   // bytes before the host payload
    output wire [         15:0] udp_length
);

  // LENGTHS
  wire [ 6:0] extra_bytes;
  wire [15:0] ip4_length;
  assign extra_bytes  = extra_valid ? 7'd16 : 7'd0;
  assign header_bytes = (ipv6 ? 7'd110 : 7'd90) + extra_bytes;
  assign udp_length   = 16'd60 + {9'd0, extra_bytes} + {3'd0, payload_bytes};
  assign ip4_length   = udp_length + 16'd20;

  // IPV4 HEADER CHECKSUM
  wire [ 7:0] tos;
  wire [19:0] ip4_sum;
  wire [16:0] ip4_fold1;
  wire [15:0] ip4_fold2;
  wire [15:0] ip4_checksum;
  assign tos = {6'd0, ecn};
  assign ip4_sum = {4'd0, 8'h45, tos} + {4'd0, ip4_length} + {4'd0, `VTR_IP4_FLAGS_DF} +
      {4'd0, `VTR_IP_TTL, `VTR_IP_PROTO_UDP} + {4'd0, local_ip4[31:16]} +
      {4'd0, local_ip4[15:0]} + {4'd0, remote_ip[31:16]} + {4'd0, remote_ip[15:0]};
  assign ip4_fold1 = {1'b0, ip4_sum[15:0]} + {13'd0, ip4_sum[19:16]};
  assign ip4_fold2 = ip4_fold1[15:0] + {15'd0, ip4_fold1[16]};
  assign ip4_checksum = ~ip4_fold2;

  // FRAME BYTES IN WIRE ORDER
  wire [ 111:0] ethernet;
  wire [ 159:0] ip4_header;
  wire [ 319:0] ip6_header;
  wire [  63:0] udp_header;
  wire [1023:0] wire4;
  wire [1023:0] wire6;
  wire [1023:0] wire_order;

  wire [  15:0] ethertype;
  assign ethertype = ipv6 ? `VTR_ETHERTYPE_IPV6 : `VTR_ETHERTYPE_IPV4;
  assign ethernet = {remote_mac, local_mac, ethertype};
  assign ip4_header = {
    8'h45,
    tos,
    ip4_length,
    16'h0000,
    `VTR_IP4_FLAGS_DF,
    `VTR_IP_TTL,
    `VTR_IP_PROTO_UDP,
    ip4_checksum,
    local_ip4,
    remote_ip[31:0]
  };
  assign ip6_header = {
    4'h6, tos, 20'd0, udp_length, `VTR_IP_PROTO_UDP, `VTR_IP_TTL, local_ip6, remote_ip
  };
  assign udp_header = {udp_sport, udp_dport, udp_length, 16'h0000};
  assign wire4 = {ethernet, ip4_header, udp_header, th, extra_valid ? extra : 128'd0, 176'd0};
  assign wire6 = {ethernet, ip6_header, udp_header, th, extra_valid ? extra : 128'd0, 16'd0};
  assign wire_order = ipv6 ? wire6 : wire4;

  // BEAT ORDER
  genvar position;
  generate
    for (position = 0; position < 128; position = position + 1) begin : g_byte
      assign beats[position*8+:8] = wire_order[1023-position*8-:8];
    end
  endgenerate

endmodule
