`verilator_config

// Only the banked build has state to reset.
lint_off -rule UNUSEDSIGNAL -file "*/lib/vtr_ram_1r1w.v" -match "*'rst'*"
