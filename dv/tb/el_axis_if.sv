// ============================================================================
// el_axis_if.sv : 128-bit AXI4-Stream bundle with port tuser
// ============================================================================

// Testbench classes drive and read these through virtual interfaces.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
interface el_axis_if (
    input logic clk,
    input logic rst_n
);
  logic         tvalid;
  logic         tready;
  logic [127:0] tdata;
  logic [ 15:0] tkeep;
  logic         tlast;
  logic [  4:0] tuser;
endinterface
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
