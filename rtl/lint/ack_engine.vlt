`verilator_config

// Context store responses carry a record in the low bits of a 512-bit bus,
// and the bits above the record are zero.
lint_off -rule UNUSEDSIGNAL -file "*/ack_engine/vtr_ack_rx.v" -match "*s_ctx_rsp_data*"
lint_off -rule UNUSEDSIGNAL -file "*/ack_engine/vtr_ack_tx.v" -match "*s_ctx_rsp_data*"

// Both sides take the whole header flag byte and use only the flags that
// concern them (LAST and ACK_REQ, ECN_ECHO).
lint_off -rule UNUSEDSIGNAL -file "*/ack_engine/vtr_ack_rx.v" -match "*s_placed_flags*"
lint_off -rule UNUSEDSIGNAL -file "*/ack_engine/vtr_ack_tx.v" -match "*s_ack_in_flags*"

// The RNR delay is widened to 32 bits and cut to the tick width.
lint_off -rule UNUSEDSIGNAL -file "*/ack_engine/vtr_ack_tx.v" -match "*rnr_delay_wide*"

// The receive side's table-full and drain-room flags are read only by the
// bound checker, which asserts that no insert or push meets a full store.
lint_off -rule UNUSEDSIGNAL -file "*/ack_engine/vtr_ack_rx.v" -match "*'pend_full'*"
lint_off -rule UNUSEDSIGNAL -file "*/ack_engine/vtr_ack_rx.v" -match "*'drain_space'*"
