`verilator_config

// The generic command index is 12 bits wide. Completion queues and vectors
// need only the low 10, and below 4,096 connections the connection index
// needs fewer still.
lint_off -rule UNUSEDSIGNAL -file "*rtl/vtr_top.v" -match "*cmd_index'*"

// Incoming connection indices are 12 bits wide at the receive parser and are
// cut to the configured index width.
lint_off -rule UNUSEDSIGNAL -file "*rtl/vtr_top.v" -match "*conn_index'*"

// The completion unit reports an 8-bit status, but the register block reads
// only the low 4 bits and ignores them for this unit.
lint_off -rule UNUSEDSIGNAL -file "*rtl/vtr_top.v" -match "*completion_cmd_done_status'*"

// A parameter set on the command line is a 32-bit integer, so these units'
// comparisons and constants sized from CONN_COUNT or the staging size show a
// width difference only in the reduced builds. Every value fits its field.
lint_off -rule WIDTHTRUNC -file "*rtl/rto_timer/vtr_rto_timer.v" -match "*SWEEP_LAST*"
lint_off -rule WIDTHEXPAND -file "*rtl/rto_timer/vtr_rto_timer.v" -match "*sweep_reg*"
lint_off -rule WIDTHTRUNC -file "*rtl/tx_builder/vtr_tx_stage.v" -match "*FULL_SPACE*"
lint_off -rule WIDTHEXPAND -file "*rtl/pacer/vtr_pacer.v" -match "*sweep_reg*"
lint_off -rule WIDTHEXPAND -file "*rtl/csr/vtr_csr_seq.v" -match "*REPLICATE generates 13 bits*"
lint_off -rule WIDTHEXPAND -file "*rtl/csr/vtr_csr.v" -match "*REPLICATE generates 13 bits*"
