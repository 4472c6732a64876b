// ============================================================================
// el_cover_hook.svh : test plan cover point sampling hook
// ============================================================================

`ifndef EL_COVER_HOOK_SVH
`define EL_COVER_HOOK_SVH

// The covergroups are compiled in the coverage build only, so the hook is an
// empty statement in every other build. Never place it alone under an if.
`ifdef EL_COVERAGE
`define EL_COVER(call) el_cover::call;
`else
`define EL_COVER(call)
`endif

`endif
