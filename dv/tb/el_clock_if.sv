// ============================================================================
// el_clock_if.sv : testbench clock and reset bundle
// ============================================================================

// Testbench classes drive and read these through virtual interfaces.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
interface el_clock_if (
    input logic clk,
    input logic rst_n
);
endinterface
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
