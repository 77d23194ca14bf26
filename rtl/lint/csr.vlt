`verilator_config

// Address bits 1:0 and the protection bits of the register port carry no
// meaning for 32-bit registers.
lint_off -rule UNUSEDSIGNAL -file "*/csr/vtr_csr.v" -match "*s_axil_a*"

// Doorbell, connection error and retry limit counts are fed inside the
// block, so their increment bits on the statistics port are left open.
lint_off -rule UNUSEDSIGNAL -file "*/csr/vtr_csr.v" -match "*stat_inc*"

// Bit 31 of a queued event is the valid bit, which is set on read.
lint_off -rule UNUSEDSIGNAL -file "*/csr/vtr_csr.v" -match "*seq_event_data*"

// Frame and byte counters take their increments from the frame ports, and
// the statistics read port works on whole words.
lint_off -rule UNUSEDSIGNAL -file "*/csr/vtr_csr_stats.v" -match "*inc_reg*"
lint_off -rule UNUSEDSIGNAL -file "*/csr/vtr_csr_stats.v" -match "*rd_addr*"

// Only placement can refuse an operation. The other done statuses are on the
// port for the checker and for units that may refuse later.
lint_off -rule UNUSEDSIGNAL -file "*/csr/vtr_csr_seq.v" -match "*_cmd_done_status*"

// A query returns a few fields of the requester record.
lint_off -rule UNUSEDSIGNAL -file "*/csr/vtr_csr_conn_seq.v" -match "*req_reg*"

// The opcode, error code and step list is included whole in the dispatch, in
// both sequencers and in the payload module, and each uses only part of it.
// Without a match pattern the waiver holds only where the file is first
// included.
lint_off -rule UNUSEDPARAM -file "*/csr/vtr_csr_steps.vh" -match "*"

// A parameter set on the command line is a 32-bit integer, so the index
// range check against CONN_COUNT shows a width difference only in the
// reduced builds. The index fits its field.
lint_off -rule WIDTHEXPAND -file "*rtl/csr/vtr_csr_payload.v" -match "*REPLICATE generates 13 bits*"
