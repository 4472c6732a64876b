// ============================================================================
// el_selftest_apb.sv : APB driver against a scripted slave
// ============================================================================

module el_selftest_apb;
  import el_tb_pkg::*;

  logic        clk;
  logic        rst_n;
  logic [31:0] registers[16];
  int          wait_left;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  el_clock_if clock_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  el_apb_if apb_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // slave with random wait states; addresses at 0x800 and above answer SLVERR
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_bus.pready  <= 1'b0;
      apb_bus.prdata  <= '0;
      apb_bus.pslverr <= 1'b0;
      wait_left <= 0;
    end else begin
      apb_bus.pready  <= 1'b0;
      apb_bus.pslverr <= 1'b0;
      if (apb_bus.psel && !apb_bus.penable) wait_left <= $urandom_range(3);
      if (apb_bus.psel && apb_bus.penable && !apb_bus.pready) begin
        if (wait_left > 0) wait_left <= wait_left - 1;
        else begin
          apb_bus.pready  <= 1'b1;
          apb_bus.pslverr <= apb_bus.paddr[11];
          if (apb_bus.pwrite && !apb_bus.paddr[11]) begin
            for (int lane = 0; lane < 4; lane++)
              if (apb_bus.pstrb[lane])
                registers[apb_bus.paddr[5:2]][lane*8+:8] <= apb_bus.pwdata[lane*8+:8];
          end
          apb_bus.prdata <= registers[apb_bus.paddr[5:2]];
        end
      end
    end
  end

  initial begin
    static el_apb_driver driver   = new(apb_bus);
    static el_watchdog   watchdog = new(clock_bus, 100000, 0);
    static el_watchdog   probe    = new(clock_bus, 0, 50);
    bit          [31:0] expected [16];
    bit                 written  [16];
    bit          [31:0] value;
    bit                 slverr;
    int                 index;

    el_report::test_name = "selftest-apb";
    rst_n                = 1'b0;
    driver.reset_outputs();
    fork
      watchdog.run();
    join_none
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    // writes then reads
    foreach (written[position]) written[position] = 1'b0;
    for (int round = 0; round < 200; round++) begin
      index = $urandom_range(15);
      value = $urandom();
      if ($urandom_range(1) == 1) begin
        driver.write(12'(index * 4), value, slverr);
        expected[index] = value;
        written[index]  = 1'b1;
        el_report::check(!slverr, "unexpected slverr on write");
      end else begin
        driver.read(12'(index * 4), value, slverr);
        el_report::check(!slverr, "unexpected slverr on read");
        if (written[index] && value != expected[index])
          el_report::error($sformatf("register %0d read %h expected %h", index, value,
                                     expected[index]));
      end
    end
    foreach (expected[position]) begin
      if (!written[position]) continue;
      driver.read(12'(position * 4), value, slverr);
      el_report::check(value == expected[position], $sformatf("register %0d final read", position));
    end

    // error responses
    driver.write(12'h804, 32'h1234, slverr);
    el_report::check(slverr, "slverr missing on write");
    driver.read(12'h900, value, slverr);
    el_report::check(slverr, "slverr missing on read");

    // watchdog expiry
    probe.fatal = 0;
    fork
      probe.run();
    join_none
    repeat (60) @(posedge clk);
    el_report::check(probe.expired, "watchdog did not expire");
    el_report::note({"probe watchdog: ", probe.reason});
    el_report::finish();
  end
endmodule
