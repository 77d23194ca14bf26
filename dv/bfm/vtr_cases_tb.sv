// The bench's frame parser and builder against the frames that scapy wrote.
module vtr_cases_tb;
  import vtr_dv_pkg::*;

  `include "setup.svh"

  localparam string CASE_DIR = "dv/tests/cases";

  int errors;
  int checked;

  function automatic void fail(string message);
    errors++;
    $display("FAIL %s", message);
  endfunction

  // The parse verdict each expected outcome must give, or PARSE_OK when the
  // fault is one that only the connection setup can tell
  function automatic vtr_parse_t format_verdict(string outcome);
    case (outcome)
      "ETHERTYPE": return PARSE_ETHERTYPE;
      "IP_HEADER": return PARSE_IP_HEADER;
      "IP_CSUM": return PARSE_IP_CSUM;
      "UDP_CSUM": return PARSE_UDP_CSUM;
      "LENGTH": return PARSE_LENGTH;
      "CRC": return PARSE_CRC;
      "OPCODE": return PARSE_OPCODE;
      default: return PARSE_OK;
    endcase
  endfunction

  function automatic void check_case(frame_case_t row);
    vtr_frame frame;
    vtr_frame rebuilt;
    vtr_hdr_t header;
    vtr_parse_t verdict;
    int payload_offset;
    int payload_length;
    byte unsigned payload[$];
    bit [127:0] local_ip;
    bit [23:0] local_conn;

    frame = load_frame({CASE_DIR, "/", row.name, ".hex"});
    if (frame == null) begin
      fail($sformatf("%s: frame file missing", row.name));
      return;
    end
    if (frame.size() != row.length)
      fail($sformatf("%s: %0d bytes, listed as %0d", row.name, frame.size(), row.length));
    verdict = parse_frame(frame, header, payload_offset, payload_length);
    if (verdict != format_verdict(row.outcome)) begin
      fail($sformatf("%s: parse gives %s for an expected %s", row.name, verdict.name(), row.outcome
           ));
      return;
    end
    checked++;
    if (verdict != PARSE_OK) return;

    // Faults that need the setup
    local_ip   = row.version == 6 ? CASE_LOCAL_IP6 : {96'h0, CASE_LOCAL_IP4};
    local_conn = row.version == 6 ? CASE_CONN6_LOCAL : CASE_CONN4_LOCAL;
    if ((header.dst_mac != CASE_LOCAL_MAC) != (row.outcome == "DST_MAC"))
      fail({row.name, ": destination MAC"});
    if ((header.dst_ip != local_ip) != (row.outcome == "DST_IP"))
      fail({row.name, ": destination IP"});
    if ((header.dport != CASE_UDP_PORT) != (row.outcome == "UDP_PORT"))
      fail({row.name, ": UDP port"});
    if ((header.dconn != local_conn) != (row.outcome == "UNKNOWN_CONN"))
      fail({row.name, ": connection"});

    // The builder gives scapy's bytes back for every frame it can express
    if (row.name == "ipv4_udp_checksum") return;
    for (int index = 0; index < payload_length; index++)
    payload.push_back(frame.get8(payload_offset + index));
    rebuilt = build_frame(header, payload);
    if (row.outcome != "CRC" && rebuilt.hex() != frame.hex())
      fail({row.name, ": the bench builds different bytes"});
    if (row.outcome == "CRC" && rebuilt.size() != frame.size())
      fail({row.name, ": rebuilt size differs"});
  endfunction

  initial begin
    frame_case_t cases[$];
    load_cases(CASE_DIR, cases);
    if (cases.size() < 40) fail($sformatf("only %0d cases listed", cases.size()));
    foreach (cases[index]) check_case(cases[index]);
    $display("%0d of %0d cases checked", checked, cases.size());
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
