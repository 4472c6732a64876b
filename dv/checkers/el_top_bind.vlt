// ============================================================================
// el_top_bind.vlt : lint waivers for bound checkers in top-level builds
// ============================================================================

`verilator_config

// Bound checkers sample the synchronized reset in disable iff, which is a
// synchronous use of a net that the units use as an asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*rtl/lib/el_rst_sync.v" -match "*rst_sync_out*"
