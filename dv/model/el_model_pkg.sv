// ============================================================================
// el_model_pkg.sv : reference model and scoreboard
// ============================================================================

package el_model_pkg;
  import el_tb_pkg::*;

  // Tests read the model's fields and codes selectively.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNDRIVEN */
  `include "el_cover_hook.svh"
`ifdef EL_COVERAGE
  typedef class el_cover;
`endif
  `include "el_dfa.svh"
  `include "el_rule_set.svh"
  `include "el_packet.svh"
  `include "el_flow_hash.svh"
  `include "el_event.svh"
  `include "el_scan_result.svh"
  `include "el_held.svh"
  `include "el_direction.svh"
  `include "el_flow.svh"
  `include "el_flow_queue.svh"
  `include "el_ref_model.svh"
  `include "el_scoreboard.svh"
  `include "el_gen_model.svh"
`ifdef EL_COVERAGE
  // the generated covergroup code hides its own sample arguments
  /* verilator lint_off VARHIDDEN */
  `include "el_cover.svh"
  /* verilator lint_on VARHIDDEN */
`endif
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDPARAM */
  /* verilator lint_on UNUSEDSIGNAL */
endpackage
