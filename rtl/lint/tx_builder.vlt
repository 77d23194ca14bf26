`verilator_config

// Context store responses carry a record in the low bits of a 512-bit bus,
// and the bits above the record are zero.
lint_off -rule UNUSEDSIGNAL -file "*/tx_builder/vtr_tx_segment.v" -match "*s_ctx_data*"
lint_off -rule UNUSEDSIGNAL -file "*/tx_builder/vtr_tx_segment.v" -match "*s_snap_data*"
lint_off -rule UNUSEDSIGNAL -file "*/tx_builder/vtr_tx_update.v" -match "*s_ctx_data*"
lint_off -rule UNUSEDSIGNAL -file "*/tx_builder/vtr_tx_ack.v" -match "*s_ctx_data*"

// The cookie field is eight bits wide on the host port, and the builder
// uses only as many low bits as it has cookies.
lint_off -rule UNUSEDSIGNAL -file "*/tx_builder/vtr_tx_stage.v" -match "*s_r_cookie*"

// Byte counts are turned into beat counts by dropping their low six bits.
lint_off -rule UNUSEDSIGNAL -file "*/tx_builder/vtr_tx_stage.v" -match "*pkt_span*"
lint_off -rule UNUSEDSIGNAL -file "*/tx_builder/vtr_tx_stage.v" -match "*chunk_end*"
lint_off -rule UNUSEDSIGNAL -file "*/tx_builder/vtr_tx_reader.v" -match "*_span*"

// The record update's output queue always has room for an entry that leaves
// the write stage, so its ready is read only by the bound checker.
lint_off -rule UNUSEDSIGNAL -file "*/tx_builder/vtr_tx_update.v" -match "*'out_room'*"
