`verilator_config

// Read tags fit in the low bits of the 8-bit AXI ID, so the upper bits of a
// returned ID are not looked at. Write IDs name the client in bits 1:0.
lint_off -rule UNUSEDSIGNAL -file "*/host_port/vtr_host_port.v" -match "*m_axi_rid*"
lint_off -rule UNUSEDSIGNAL -file "*/host_port/vtr_host_port.v" -match "*b_in_data*"
// Only the beat of the last byte sets the burst length.
lint_off -rule UNUSEDSIGNAL -file "*/host_port/vtr_host_port.v" -match "*_end_offset*"
