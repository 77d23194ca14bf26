`verilator_config

// Only the RTL is counted, so the bench carries no coverage points
coverage_off -file "dv/*"
