// ============================================================================
// tb_el_ram.sv : el_ram_sp and el_ram_1r1w unit test
// ============================================================================

module tb_el_ram;

  localparam int CYCLE_LIMIT = 20000;
  localparam int RUN_CYCLES = 12000;
  localparam int SP_LANES = 7;
  localparam int DUAL_LANES = 5;

  logic clk;
  logic rst_n;
  int   cycle;
  int   sp_read_total  [  SP_LANES];
  int   dual_read_total[DUAL_LANES];

  always #1 clk = ~clk;

  // One-port lanes
  tb_el_ram_sp_lane #(
      .WIDTH      (8),
      .DEPTH      (16),
      .MACRO_TILES(0),
      .SEED       (101)
  ) u_sp_flop (
      .clk       (clk),
      .rst_n     (rst_n),
      .read_total(sp_read_total[0])
  );

  tb_el_ram_sp_lane #(
      .WIDTH      (40),
      .DEPTH      (100),
      .MACRO_TILES(1),
      .SEED       (102)
  ) u_sp_128x64 (
      .clk       (clk),
      .rst_n     (rst_n),
      .read_total(sp_read_total[1])
  );

  tb_el_ram_sp_lane #(
      .WIDTH      (70),
      .DEPTH      (300),
      .MACRO_TILES(2),
      .SEED       (103)
  ) u_sp_256x256 (
      .clk       (clk),
      .rst_n     (rst_n),
      .read_total(sp_read_total[2])
  );

  tb_el_ram_sp_lane #(
      .WIDTH      (256),
      .DEPTH      (64),
      .MACRO_TILES(1),
      .SEED       (104)
  ) u_sp_64x256 (
      .clk       (clk),
      .rst_n     (rst_n),
      .read_total(sp_read_total[3])
  );

  tb_el_ram_sp_lane #(
      .WIDTH      (16),
      .DEPTH      (600),
      .MACRO_TILES(1),
      .SEED       (105)
  ) u_sp_2048x39 (
      .clk       (clk),
      .rst_n     (rst_n),
      .read_total(sp_read_total[4])
  );

  tb_el_ram_sp_lane #(
      .WIDTH      (33),
      .DEPTH      (200),
      .MACRO_TILES(2),
      .SEED       (106)
  ) u_sp_256x32 (
      .clk       (clk),
      .rst_n     (rst_n),
      .read_total(sp_read_total[5])
  );

  tb_el_ram_sp_lane #(
      .WIDTH      (300),
      .DEPTH      (520),
      .MACRO_TILES(6),
      .SEED       (107)
  ) u_sp_tiled (
      .clk       (clk),
      .rst_n     (rst_n),
      .read_total(sp_read_total[6])
  );

  // One-read one-write lanes
  tb_el_ram_1r1w_lane #(
      .WIDTH      (8),
      .DEPTH      (16),
      .MACRO_TILES(0),
      .SEED       (201)
  ) u_dual_flop (
      .clk       (clk),
      .rst_n     (rst_n),
      .read_total(dual_read_total[0])
  );

  tb_el_ram_1r1w_lane #(
      .WIDTH      (32),
      .DEPTH      (64),
      .MACRO_TILES(0),
      .SEED       (202)
  ) u_dual_flop_limit (
      .clk       (clk),
      .rst_n     (rst_n),
      .read_total(dual_read_total[1])
  );

  tb_el_ram_1r1w_lane #(
      .WIDTH      (40),
      .DEPTH      (60),
      .MACRO_TILES(1),
      .SEED       (203)
  ) u_dual_64x64 (
      .clk       (clk),
      .rst_n     (rst_n),
      .read_total(dual_read_total[2])
  );

  tb_el_ram_1r1w_lane #(
      .WIDTH      (70),
      .DEPTH      (100),
      .MACRO_TILES(2),
      .SEED       (204)
  ) u_dual_128x64 (
      .clk       (clk),
      .rst_n     (rst_n),
      .read_total(dual_read_total[3])
  );

  tb_el_ram_1r1w_lane #(
      .WIDTH      (130),
      .DEPTH      (300),
      .MACRO_TILES(9),
      .SEED       (205)
  ) u_dual_tiled (
      .clk       (clk),
      .rst_n     (rst_n),
      .read_total(dual_read_total[4])
  );

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) $fatal(1, "FAIL ram: watchdog at cycle %0d", cycle);
  end

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    cycle = 0;
  end

  initial begin
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;
    repeat (RUN_CYCLES) @(posedge clk);
    foreach (sp_read_total[lane]) begin
      if (sp_read_total[lane] < RUN_CYCLES / 4)
        $fatal(1, "FAIL ram: one-port lane %0d read only %0d", lane, sp_read_total[lane]);
    end
    foreach (dual_read_total[lane]) begin
      if (dual_read_total[lane] < RUN_CYCLES / 4)
        $fatal(1, "FAIL ram: 1r1w lane %0d read only %0d", lane, dual_read_total[lane]);
    end
`ifdef EL_ASAP7
    $display("PASS tb_el_ram (ASAP7 macro build): %0d cycles", cycle);
`else
    $display("PASS tb_el_ram (behavioral build): %0d cycles", cycle);
`endif
    $finish;
  end

endmodule
