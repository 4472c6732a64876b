// ============================================================================
// tb_el_fifo_sram.sv : el_fifo_sram unit test
// ============================================================================

module tb_el_fifo_sram;

  localparam int CYCLE_LIMIT = 20000;

  logic clk;
  // Checkers sample the asynchronous reset in disable iff
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  int valid_percent = 100;
  int ready_percent = 100;
  int cycle;
  int pop_total[5];

  always #1 clk = ~clk;

  tb_el_fifo_lane #(
      .WIDTH(8),
      .DEPTH(8),
      .SEED (11),
      .SRAM (1'b1)
  ) u_lane_8 (
      .clk          (clk),
      .rst_n        (rst_n),
      .valid_percent(valid_percent),
      .ready_percent(ready_percent),
      .pop_total    (pop_total[0])
  );

  tb_el_fifo_lane #(
      .WIDTH(64),
      .DEPTH(64),
      .SEED (23),
      .SRAM (1'b1)
  ) u_lane_64 (
      .clk          (clk),
      .rst_n        (rst_n),
      .valid_percent(valid_percent),
      .ready_percent(ready_percent),
      .pop_total    (pop_total[1])
  );

  tb_el_fifo_lane #(
      .WIDTH(40),
      .DEPTH(100),
      .SEED (37),
      .SRAM (1'b1)
  ) u_lane_100 (
      .clk          (clk),
      .rst_n        (rst_n),
      .valid_percent(valid_percent),
      .ready_percent(ready_percent),
      .pop_total    (pop_total[2])
  );

  tb_el_fifo_lane #(
      .WIDTH(7),
      .DEPTH(37),
      .SEED (41),
      .SRAM (1'b1)
  ) u_lane_37 (
      .clk          (clk),
      .rst_n        (rst_n),
      .valid_percent(valid_percent),
      .ready_percent(ready_percent),
      .pop_total    (pop_total[3])
  );

  tb_el_fifo_lane #(
      .WIDTH(130),
      .DEPTH(300),
      .SEED (53),
      .SRAM (1'b1)
  ) u_lane_300 (
      .clk          (clk),
      .rst_n        (rst_n),
      .valid_percent(valid_percent),
      .ready_percent(ready_percent),
      .pop_total    (pop_total[4])
  );

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) $fatal(1, "FAIL fifo_sram: watchdog at cycle %0d", cycle);
  end

  task automatic run_phase(input int valid_setting, input int ready_setting, input int cycles);
    valid_percent = valid_setting;
    ready_percent = ready_setting;
    repeat (cycles) @(posedge clk);
  endtask

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    cycle = 0;
  end

  initial begin
    int start_total[5];

    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // Full rate
    run_phase(100, 100, 20);
    start_total = pop_total;
    run_phase(100, 100, 200);
    foreach (pop_total[lane]) begin
      if (pop_total[lane] - start_total[lane] < 200)
        $fatal(
            1,
            "FAIL fifo_sram: lane %0d moved %0d in 200 cycles",
            lane,
            pop_total[lane] - start_total[lane]
        );
    end

    // Random, fill, drain
    run_phase(50, 50, 2000);
    run_phase(90, 20, 1000);
    run_phase(20, 90, 1000);
    run_phase(70, 70, 1000);

    // Reset under traffic
    #0.5 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;
    run_phase(100, 0, 30);
    run_phase(100, 100, 500);
    run_phase(60, 40, 3000);

    foreach (pop_total[lane]) begin
      if (pop_total[lane] < 3000)
        $fatal(1, "FAIL fifo_sram: lane %0d moved only %0d", lane, pop_total[lane]);
    end
`ifdef EL_ASAP7
    $display("PASS tb_el_fifo_sram (ASAP7 macro build): %0d cycles, pops %p", cycle, pop_total);
`else
    $display("PASS tb_el_fifo_sram (behavioral build): %0d cycles, pops %p", cycle, pop_total);
`endif
    $finish;
  end

endmodule
