`verilator_config

// Each Newton step and the final check keep only the bits of their products
// that carry precision, so the rest of every product is dropped on purpose.
lint_off -rule UNUSEDSIGNAL -file "*/pacer/vtr_pacer_recip.v"

// Every wake-up cause is scheduled the same way. The cause is carried on the
// port for the checker and for later statistics.
lint_off -rule UNUSEDSIGNAL -file "*/pacer/vtr_pacer.v" -match "*s_wake_cause*"

// The release queues are sized by their counts, so their ready outputs and
// the insert queue's ready are not needed.
lint_off -rule UNUSEDSIGNAL -file "*/pacer/vtr_pacer_wheel.v" -match "*queue_in_ready*"
lint_off -rule UNUSEDSIGNAL -file "*/pacer/vtr_pacer.v" -match "*insert_ready_unused*"
