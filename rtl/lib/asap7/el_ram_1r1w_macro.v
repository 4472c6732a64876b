// ============================================================================
// el_ram_1r1w_macro.v : ASAP7 register-file macro selection by size
// ============================================================================

module el_ram_1r1w_macro #(
    parameter integer MACRO_DEPTH = 128,
    parameter integer MACRO_WIDTH = 64
) (
    input  wire                           clk,
    input  wire                           re,
    input  wire [$clog2(MACRO_DEPTH)-1:0] raddr,
    output wire [        MACRO_WIDTH-1:0] rdata,
    input  wire                           we,
    input  wire [$clog2(MACRO_DEPTH)-1:0] waddr,
    input  wire [        MACRO_WIDTH-1:0] wdata
);

  generate
    if (MACRO_DEPTH == 128 && MACRO_WIDTH == 64) begin : g_128x64
      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .ren_in   (re),
          .raddr_in (raddr),
          .rdata_out(rdata),
          .wclk     (clk),
          .wen_in   (we),
          .waddr_in (waddr),
          .wdata_in (wdata),
          .wmask_in ({MACRO_WIDTH{1'b1}})
      );
    end else if (MACRO_DEPTH == 64 && MACRO_WIDTH == 64) begin : g_64x64
      fakeregfile_64x64 u_macro (
          .rclk     (clk),
          .ren_in   (re),
          .raddr_in (raddr),
          .rdata_out(rdata),
          .wclk     (clk),
          .wen_in   (we),
          .waddr_in (waddr),
          .wdata_in (wdata),
          .wmask_in ({MACRO_WIDTH{1'b1}})
      );
    end else begin : g_unsupported
      // An unknown size instantiates a missing module to stop elaboration
      el_ram_1r1w_macro_size_unsupported u_error ();
    end
  endgenerate

endmodule
