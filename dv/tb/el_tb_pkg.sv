// ============================================================================
// el_tb_pkg.sv : testbench protocol components
// ============================================================================

package el_tb_pkg;
  // Each test uses a subset of the component members.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */
  `include "el_report.svh"
  `include "el_frame.svh"
  `include "el_hex_file.svh"
  `include "el_frame_file.svh"
  `include "el_mac_driver.svh"
  `include "el_host_monitor.svh"
  `include "el_dram_burst.svh"
  `include "el_dram_error.svh"
  `include "el_dram_model.svh"
  `include "el_apb_driver.svh"
  `include "el_watchdog.svh"
  `include "el_reg_word.svh"
  `include "el_reg_table.svh"
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */
endpackage
