`verilator_config

// The free-list head valid flags are read only by the bound checker, which
// asserts that a pop never finds an empty head.
lint_off -rule UNUSEDSIGNAL -file "*/gap_tracker/vtr_gap_tracker.v" -match "*fifo_head_valid*"
