`verilator_config

// The parser reads only the state, IP version and remote address of a
// configuration snapshot.
lint_off -rule UNUSEDSIGNAL -file "*/rx_parser/vtr_rx_parser.v" -match "*s_ctx_rsp_data*"

// The record FIFOs cannot overflow because the frame slot limit gates every
// push, and placement's free count repeats the parser's own. Both are read
// only by the bound checker, as are the hash result strobe and the CRC and
// checksum strobes, which the fixed pipeline timing makes redundant.
lint_off -rule UNUSEDSIGNAL -file "*/rx_parser/vtr_rx_parser.v" -match "*s_ready*"
lint_off -rule UNUSEDSIGNAL -file "*/rx_parser/vtr_rx_parser.v" -match "*s_ingress_free_beats*"
lint_off -rule UNUSEDSIGNAL -file "*/rx_parser/vtr_rx_parser.v" -match "*result_valid*"
lint_off -rule UNUSEDSIGNAL -file "*/rx_parser/vtr_rx_ingress.v" -match "*crc_valid*"
lint_off -rule UNUSEDSIGNAL -file "*/rx_parser/vtr_rx_ingress.v" -match "*csum_valid*"
