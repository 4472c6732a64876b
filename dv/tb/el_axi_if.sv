// ============================================================================
// el_axi_if.sv : 256-bit AXI4 bundle toward DRAM
// ============================================================================

// Testbench classes drive and read these through virtual interfaces.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
interface el_axi_if (
    input logic clk,
    input logic rst_n
);
  // write address
  logic         awvalid;
  logic         awready;
  logic [  7:0] awid;
  logic [ 39:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;

  // write data
  logic         wvalid;
  logic         wready;
  logic [255:0] wdata;
  logic [ 31:0] wstrb;
  logic         wlast;

  // write response
  logic         bvalid;
  logic         bready;
  logic [  7:0] bid;
  logic [  1:0] bresp;

  // read address
  logic         arvalid;
  logic         arready;
  logic [  7:0] arid;
  logic [ 39:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;

  // read data
  logic         rvalid;
  logic         rready;
  logic [  7:0] rid;
  logic [255:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;
endinterface
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
