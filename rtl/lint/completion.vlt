`verilator_config

// CQEs are written whatever the generation, because the producers drop work
// of an old generation before it reaches the completion unit.
lint_off -rule UNUSEDSIGNAL -file "*/completion/vtr_completion.v" -match "*cqe_gen*"
// Command arguments arrive as whole mailbox words, and only some fields of
// word 0 belong to this unit.
lint_off -rule UNUSEDSIGNAL -file "*/completion/vtr_completion.v" -match "*arg0*"
// Vector addresses are 4-byte aligned.
lint_off -rule UNUSEDSIGNAL -file "*/completion/vtr_cpl_writer.v" -match "*vector_address*"
// A vector set uses only the low bits of the command index.
lint_off -rule UNUSEDSIGNAL -file "*/completion/vtr_completion.v" -match "*s2_cmd_index_reg*"
// The CQ event queue's ready is read only by the bound checker, because the
// issue stops while the queue is nearly full.
lint_off -rule UNUSEDSIGNAL -file "*/completion/vtr_completion.v" -match "*event_ready*"
