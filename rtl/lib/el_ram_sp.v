// ============================================================================
// el_ram_sp.v : one-port RAM wrapper
// ============================================================================

`include "el_defs.vh"

module el_ram_sp #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 256
) (
    input  wire                                         clk,
    input  wire                                         en,
    input  wire                                         we,
    input  wire [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] addr,
    input  wire [                            WIDTH-1:0] wdata,
    output wire [                            WIDTH-1:0] rdata
);

  localparam integer ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
`ifdef EL_ASAP7
  localparam integer USE_MACRO = (WIDTH * DEPTH > EL_RAM_FLOP_MAX_BITS) ? 1 : 0;
`else
  localparam integer USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO == 0) begin : g_flop

      // ======================================================================
      // Behavioral array
      // ======================================================================
      reg [WIDTH-1:0] ram_memory[0:DEPTH-1];
      reg [WIDTH-1:0] ram_rdata;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            ram_memory[addr] <= wdata;
          end else begin
            ram_rdata <= ram_memory[addr];
          end
        end
      end

      assign rdata = ram_rdata;

    end else begin : g_macro

      // ======================================================================
      // Macro selection
      // ======================================================================
      localparam integer MACRO_WIDTH = (WIDTH > 64) ? 256 : (DEPTH > 256) ? 39 :
          (DEPTH > 128) ? 32 : 64;
      localparam integer MACRO_DEPTH = (WIDTH > 64) ? ((DEPTH <= 64) ? 64 : 256) :
          (DEPTH > 256) ? 2048 : (DEPTH > 128) ? 256 : 128;
      localparam integer MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
      localparam integer DEPTH_TILES = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam integer WIDTH_TILES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam integer PADDED_WIDTH = WIDTH_TILES * MACRO_WIDTH;
      localparam integer BANK_WIDTH = (DEPTH_TILES > 1) ? $clog2(DEPTH_TILES) : 1;
      localparam integer WIDE_ADDR_WIDTH = MACRO_ADDR_WIDTH + BANK_WIDTH;

      // ======================================================================
      // Address and data split
      // ======================================================================
      wire [WIDE_ADDR_WIDTH-1:0] ram_wide_addr;
      wire [MACRO_ADDR_WIDTH-1:0] ram_macro_addr = ram_wide_addr[MACRO_ADDR_WIDTH-1:0];
      wire [BANK_WIDTH-1:0] ram_bank = ram_wide_addr[WIDE_ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
      wire [PADDED_WIDTH-1:0] ram_padded_wdata;
      wire [DEPTH_TILES*PADDED_WIDTH-1:0] ram_tile_rdata;
      reg [BANK_WIDTH-1:0] ram_bank_s1;

      if (WIDE_ADDR_WIDTH > ADDR_WIDTH) begin : g_addr_pad
        assign ram_wide_addr = {{(WIDE_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, addr};
      end else begin : g_addr_full
        assign ram_wide_addr = addr;
      end

      if (PADDED_WIDTH > WIDTH) begin : g_data_pad
        assign ram_padded_wdata = {{(PADDED_WIDTH - WIDTH) {1'b0}}, wdata};
      end else begin : g_data_full
        assign ram_padded_wdata = wdata;
      end

      // ======================================================================
      // Macro tiles
      // ======================================================================
      genvar depth_index;
      genvar width_index;
      for (depth_index = 0; depth_index < DEPTH_TILES; depth_index = depth_index + 1) begin : g_row
        wire ram_tile_ce = en && (ram_bank == depth_index);
        for (
            width_index = 0; width_index < WIDTH_TILES; width_index = width_index + 1
        ) begin : g_col
          el_ram_sp_macro #(
              .MACRO_DEPTH(MACRO_DEPTH),
              .MACRO_WIDTH(MACRO_WIDTH)
          ) u_macro (
              .clk  (clk),
              .ce   (ram_tile_ce),
              .we   (we),
              .addr (ram_macro_addr),
              .wdata(ram_padded_wdata[width_index*MACRO_WIDTH+:MACRO_WIDTH]),
              .rdata(ram_tile_rdata[depth_index*PADDED_WIDTH+width_index*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end

      // ======================================================================
      // Read bank select
      // ======================================================================
      always @(posedge clk) begin
        if (en && !we) begin
          ram_bank_s1 <= ram_bank;
        end
      end

      assign rdata = ram_tile_rdata[ram_bank_s1*PADDED_WIDTH+:WIDTH];

    end
  endgenerate

endmodule
