`verilator_config

// An output left open with an empty named connection, such as a FIFO count that
// the unit does not need, is written that way on purpose.
lint_off -rule PINCONNECTEMPTY
