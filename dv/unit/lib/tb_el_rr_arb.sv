// ============================================================================
// tb_el_rr_arb.sv : el_rr_arb unit test
// ============================================================================

module tb_el_rr_arb;

  localparam int CYCLE_LIMIT = 20000;

  logic clk;
  // Checkers sample the asynchronous reset in disable iff
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  int request_percent;
  int accept_percent;
  int cycle;
  int grant_total[4];

  always #1 clk = ~clk;

  tb_el_rr_arb_lane #(
      .N   (1),
      .SEED(3)
  ) u_lane_1 (
      .clk            (clk),
      .rst_n          (rst_n),
      .request_percent(request_percent),
      .accept_percent (accept_percent),
      .grant_total    (grant_total[0])
  );

  tb_el_rr_arb_lane #(
      .N   (3),
      .SEED(5)
  ) u_lane_3 (
      .clk            (clk),
      .rst_n          (rst_n),
      .request_percent(request_percent),
      .accept_percent (accept_percent),
      .grant_total    (grant_total[1])
  );

  tb_el_rr_arb_lane #(
      .N   (4),
      .SEED(7)
  ) u_lane_4 (
      .clk            (clk),
      .rst_n          (rst_n),
      .request_percent(request_percent),
      .accept_percent (accept_percent),
      .grant_total    (grant_total[2])
  );

  tb_el_rr_arb_lane #(
      .N   (9),
      .SEED(13)
  ) u_lane_9 (
      .clk            (clk),
      .rst_n          (rst_n),
      .request_percent(request_percent),
      .accept_percent (accept_percent),
      .grant_total    (grant_total[3])
  );

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) $fatal(1, "FAIL rr_arb: watchdog at cycle %0d", cycle);
  end

  task automatic run_phase(input int request_setting, input int accept_setting, input int cycles);
    request_percent = request_setting;
    accept_percent  = accept_setting;
    repeat (cycles) @(posedge clk);
  endtask

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    cycle = 0;
  end

  initial begin
    run_phase(100, 100, 4);
    #0.5 rst_n = 1'b1;
    run_phase(100, 100, 500);
    run_phase(50, 100, 2000);
    run_phase(70, 40, 2000);
    run_phase(10, 80, 2000);

    // Reset under traffic
    #0.5 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;
    run_phase(90, 60, 3000);

    foreach (grant_total[lane]) begin
      if (grant_total[lane] < 3000)
        $fatal(1, "FAIL rr_arb: lane %0d granted only %0d", lane, grant_total[lane]);
    end
    $display("PASS tb_el_rr_arb: %0d cycles, grants %p", cycle, grant_total);
    $finish;
  end

endmodule
