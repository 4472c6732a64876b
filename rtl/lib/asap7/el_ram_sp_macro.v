// ============================================================================
// el_ram_sp_macro.v : ASAP7 one-port macro selection by size
// ============================================================================

module el_ram_sp_macro #(
    parameter integer MACRO_DEPTH = 256,
    parameter integer MACRO_WIDTH = 256
) (
    input  wire                           clk,
    input  wire                           ce,
    input  wire                           we,
    input  wire [$clog2(MACRO_DEPTH)-1:0] addr,
    input  wire [        MACRO_WIDTH-1:0] wdata,
    output wire [        MACRO_WIDTH-1:0] rdata
);

  generate
    if (MACRO_DEPTH == 256 && MACRO_WIDTH == 256) begin : g_256x256
      fakeram7_256x256 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (MACRO_DEPTH == 64 && MACRO_WIDTH == 256) begin : g_64x256
      fakeram7_64x256 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (MACRO_DEPTH == 2048 && MACRO_WIDTH == 39) begin : g_2048x39
      fakeram7_2048x39 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 32) begin : g_256x32
      fakeram7_256x32 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (MACRO_DEPTH == 128 && MACRO_WIDTH == 64) begin : g_128x64
      fakeram7_128x64 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else begin : g_unsupported
      // An unknown size instantiates a missing module to stop elaboration
      el_ram_sp_macro_size_unsupported u_error ();
    end
  endgenerate

endmodule
