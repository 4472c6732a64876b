// ============================================================================
// el_apb_if.sv : APB4 register port bundle
// ============================================================================

// Testbench classes drive and read these through virtual interfaces.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
interface el_apb_if (
    input logic clk,
    input logic rst_n
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;
endinterface
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
