// ============================================================================
// tb_el_ram_1r1w_lane.sv : one el_ram_1r1w instance with driver and model
// ============================================================================

module tb_el_ram_1r1w_lane
  import el_lib_tb_pkg::*;
#(
    parameter int WIDTH       = 8,
    parameter int DEPTH       = 16,
    parameter int MACRO_TILES = 0,
    parameter int SEED        = 1
) (
    input  logic clk,
    input  logic rst_n,
    output int   read_total
);

  localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic                  re;
  logic [ADDR_WIDTH-1:0] raddr;
  logic [     WIDTH-1:0] rdata;
  logic                  we;
  logic [ADDR_WIDTH-1:0] waddr;
  logic [     WIDTH-1:0] wdata;

  el_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk  (clk),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata)
  );

  // Macro mapping
  generate
    if (MACRO_TILES > 0) begin : g_tiles
`ifdef EL_ASAP7
      initial begin
        if (u_dut.g_macro.DEPTH_TILES * u_dut.g_macro.WIDTH_TILES != MACRO_TILES)
          $fatal(
              1,
              "FAIL ram_1r1w %0dx%0d: %0d tiles expected %0d",
              DEPTH,
              WIDTH,
              u_dut.g_macro.DEPTH_TILES * u_dut.g_macro.WIDTH_TILES,
              MACRO_TILES
          );
      end
`endif
    end
  endgenerate

  // Read through a ref argument, which lint does not count as a use
  /* verilator lint_off UNUSEDSIGNAL */
  int unsigned             state;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [WIDTH-1:0] model           [DEPTH];
  bit                      written         [DEPTH];
  logic        [WIDTH-1:0] expected;
  bit                      expected_known;
  bit                      read_seen;
  int                      collision_total;

  function automatic logic [WIDTH-1:0] random_data();
    logic [WIDTH-1:0] value;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      value = (value << 32) | WIDTH'(next_random(state));
    end
    return value;
  endfunction

  // Addresses bunch at the low end so reads often meet writes
  function automatic logic [ADDR_WIDTH-1:0] random_addr();
    if (chance(state, 30)) return ADDR_WIDTH'(next_random(state) % 4);
    return ADDR_WIDTH'(next_random(state) % DEPTH);
  endfunction

  initial begin
    state           = SEED;
    read_total      = 0;
    collision_total = 0;
    re              = 1'b0;
    we              = 1'b0;
    raddr           = '0;
    waddr           = '0;
    wdata           = '0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (written[index]) written[index] <= 1'b0;
      read_seen      <= 1'b0;
      expected_known <= 1'b0;
      re             <= 1'b0;
      we             <= 1'b0;
    end else begin
      // Read data and hold
      if (read_seen && expected_known && (rdata != expected))
        $fatal(1, "FAIL ram_1r1w %0dx%0d: rdata %h expected %h", DEPTH, WIDTH, rdata, expected);

      // Old data on a read of the address being written
      if (re) begin
        read_seen      <= 1'b1;
        expected       <= model[raddr];
        expected_known <= written[raddr];
        read_total     <= read_total + 1;
        if (we && (raddr == waddr) && written[raddr]) collision_total <= collision_total + 1;
      end
      if (we) begin
        model[waddr]   <= wdata;
        written[waddr] <= 1'b1;
      end

      // Drive
      re    <= chance(state, 60);
      we    <= chance(state, 60);
      raddr <= random_addr();
      waddr <= random_addr();
      wdata <= random_data();
    end
  end

  final begin
    if (collision_total == 0) $fatal(1, "FAIL ram_1r1w %0dx%0d: no read met a write", DEPTH, WIDTH);
  end

endmodule
