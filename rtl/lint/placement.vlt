`verilator_config

// Page helpers take whole addresses and keys and use the bits their page size
// or set index needs.
lint_off -rule UNUSEDSIGNAL -file "*/placement/vtr_plc_*.v" -match "*function variable*"

// Region entries are carried whole between stages; each stage reads the
// fields it checks.
lint_off -rule UNUSEDSIGNAL -file "*/placement/vtr_plc_*.v" -match "*entry_reg*"

// Host addresses are 64-byte aligned, so the low bits of the physical
// addresses, the page-table base and the walk entry address are dropped.
lint_off -rule UNUSEDSIGNAL -file "*/placement/vtr_plc_admit.v" -match "*phys_*"
lint_off -rule UNUSEDSIGNAL -file "*/placement/vtr_plc_region.v" -match "*s_cmd_table*"
lint_off -rule UNUSEDSIGNAL -file "*/placement/vtr_plc_walk.v" -match "*w2_addr_reg*"

// Page-table entries keep flags in bits 11:1 that placement does not use.
lint_off -rule UNUSEDSIGNAL -file "*/placement/vtr_plc_walk.v" -match "*r_*entry*"

// Walk cookies carry only the miss-table index.
lint_off -rule UNUSEDSIGNAL -file "*/placement/vtr_plc_walk.v" -match "*s_walk_r_cookie*"

// The beat count is bits 12:6 of the span; the sign of the distance to the
// expected PSN is its top bit.
lint_off -rule UNUSEDSIGNAL -file "*/placement/vtr_plc_admit.v" -match "*span*"
lint_off -rule UNUSEDSIGNAL -file "*/placement/vtr_plc_decide.v" -match "*expected_distance*"

// The transmit check needs the protection domain only, not the MTU.
lint_off -rule UNUSEDSIGNAL -file "*/placement/vtr_plc_txck.v" -match "*conn_data*"

// The realigned beat is the low half of the shifted pair.
lint_off -rule UNUSEDSIGNAL -file "*/placement/vtr_plc_write.v" -match "*pair*"

// The burst count of a fence entry is consumed at the head, not in the event.
lint_off -rule UNUSEDSIGNAL -file "*/placement/vtr_plc_fence.v" -match "*out_data_reg*"
