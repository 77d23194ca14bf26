`verilator_config

// The decreased rate keeps the upper 32 bits of the 48-bit product, so the
// low half of the low partial product is dropped on purpose.
lint_off -rule UNUSEDSIGNAL -file "*/cc/vtr_cc.v" -match "*low_product*"
