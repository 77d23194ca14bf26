`verilator_config

// The descriptor read cookie is eight bits wide on the host port, and the
// unit uses only as many low bits as it has cookies.
lint_off -rule UNUSEDSIGNAL -file "*/wq_fetch/vtr_wq_fetch.v" -match "*s_desc_r_cookie*"

// The responder slot request carries the whole READ_REQUEST. The slot
// decision needs only the expected-PSN bit, and the read sequence is 16 bits.
lint_off -rule UNUSEDSIGNAL -file "*/wq_fetch/vtr_wq_fetch.v" -match "*s_rslot_conn*"
lint_off -rule UNUSEDSIGNAL -file "*/wq_fetch/vtr_wq_fetch.v" -match "*s_rslot_gen*"
lint_off -rule UNUSEDSIGNAL -file "*/wq_fetch/vtr_wq_fetch.v" -match "*s_rslot_psn*"
lint_off -rule UNUSEDSIGNAL -file "*/wq_fetch/vtr_wq_rwork.v" -match "*s_rslot_msg_id*"

// The fetch queue holds every connection at most once, so it never fills.
// The bound checker asserts its ready instead.
lint_off -rule UNUSEDSIGNAL -file "*/wq_fetch/vtr_wq_fetch.v" -match "*fetch_ready*"

// A send descriptor takes 40 bytes of its 64-byte beat, and bytes 2 and 3
// are reserved.
lint_off -rule UNUSEDSIGNAL -file "*/wq_fetch/vtr_wq_fetch.v" -match "*beat_reg*"

// Receive descriptors are 32 bytes, and bytes 24 to 31 are reserved.
lint_off -rule UNUSEDSIGNAL -file "*/wq_fetch/vtr_wq_rfetch.v" -match "*s_r_data*"

// The retry, park and read order queues hold each connection or cookie at
// most once, and inserts wait while the wind queue has less room than the
// refusals that can still come back, so none of them refuses. The bound
// checker asserts their readies.
lint_off -rule UNUSEDSIGNAL -file "*/wq_fetch/vtr_wq_rfetch.v" -match "*wind_ready*"
lint_off -rule UNUSEDSIGNAL -file "*/wq_fetch/vtr_wq_rfetch.v" -match "*retry_ready*"
lint_off -rule UNUSEDSIGNAL -file "*/wq_fetch/vtr_wq_rfetch.v" -match "*park_ready*"
lint_off -rule UNUSEDSIGNAL -file "*/wq_fetch/vtr_wq_rfetch.v" -match "*order_ready*"

// The own-entry unpark queue holds each connection at most once and never
// refuses. The bound checker asserts its ready.
lint_off -rule UNUSEDSIGNAL -file "*/wq_fetch/vtr_wq_rfetch.v" -match "*own_ready*"

// The wake-up queue holds each connection at most once, so it never refuses.
// The bound checker asserts its ready instead.
lint_off -rule UNUSEDSIGNAL -file "*/wq_fetch/vtr_wq_fetch.v" -match "*wake_space*"

// The park queue holds each connection at most once, so it never refuses.
// The bound checker asserts its ready instead.
lint_off -rule UNUSEDSIGNAL -file "*/wq_fetch/vtr_wq_fetch.v" -match "*park_ready*"

// The responder free list state is brought out for the bound checker only.
lint_off -rule UNUSEDSIGNAL -file "*/wq_fetch/vtr_wq_fetch.v" -match "*read_free_*"

// The receive side writes a completion only when its queue has room, and its
// recheck queue holds each connection at most once. The bound checker
// asserts both readies instead.
lint_off -rule UNUSEDSIGNAL -file "*/wq_fetch/vtr_wq_recv.v" -match "*cqe_space*"
lint_off -rule UNUSEDSIGNAL -file "*/wq_fetch/vtr_wq_recv.v" -match "*recheck_space*"

// The doorbell and wake-up queues push a connection only while its queued
// flag is clear, so they never fill. The bound checkers assert their readies.
lint_off -rule UNUSEDSIGNAL -file "*/wq_fetch/vtr_wq_doorbell.v" -match "*queue_space*"
lint_off -rule UNUSEDSIGNAL -file "*/wq_fetch/vtr_wq_wake.v" -match "*queue_space*"

// The take pipeline stores only the fields of a send descriptor that the
// builder is given, and the signaled flag is not among them.
lint_off -rule UNUSEDSIGNAL -file "*/wq_fetch/vtr_wq_take.v" -match "*s_eng_desc*"
lint_off -rule UNUSEDSIGNAL -file "*/wq_fetch/vtr_wq_take.v" -match "*a_flags*"

// The take pipeline takes a lookup or an activation only while its answer,
// malformed descriptor and free queues have room for every operation in
// flight, so none of them refuses. The bound checker asserts their readies.
lint_off -rule UNUSEDSIGNAL -file "*/wq_fetch/vtr_wq_take.v" -match "*answer_ready*"
lint_off -rule UNUSEDSIGNAL -file "*/wq_fetch/vtr_wq_take.v" -match "*fault_ready*"
lint_off -rule UNUSEDSIGNAL -file "*/wq_fetch/vtr_wq_take.v" -match "*report_ready*"
lint_off -rule UNUSEDSIGNAL -file "*/wq_fetch/vtr_wq_take.v" -match "*free_ready*"
