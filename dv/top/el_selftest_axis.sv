// ============================================================================
// el_selftest_axis.sv : MAC driver to host monitor loopback
// ============================================================================

module el_selftest_axis;
  import el_tb_pkg::*;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  el_clock_if clock_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  el_axis_if stream_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );

  initial begin
    static el_mac_driver   driver   = new(stream_bus);
    static el_host_monitor monitor  = new(stream_bus);
    static el_watchdog     watchdog = new(clock_bus, 400000, 5000);
    static el_frame_file   file     = new();
    el_frame               expected [$];
    el_frame               frame;
    el_frame               received;
    string                 name;
    int                    count;
    int                    length;

    el_report::test_name = "selftest-axis";
    rst_n                = 1'b0;
    driver.gap_percent   = 40;
    driver.stall_percent = 10;
    driver.measuring     = 1;
    monitor.ready_percent = 60;
    fork
      driver.run();
      monitor.run();
      watchdog.run();
    join_none
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // random frames
    if (!$value$plusargs("frames=%d", count)) count = 400;
    for (int index = 0; index < count; index++) begin
      frame       = new();
      length      = (index % 7 == 0) ? $urandom_range(1600, 1) : $urandom_range(80, 1);
      frame.index = index;
      frame.port  = 4'($urandom());
      frame.error = ($urandom_range(9) == 0);
      repeat (length) frame.data.push_back(8'($urandom()));
      expected.push_back(frame);
      driver.push(frame);
    end

    // frame file
    if ($value$plusargs("frame_file=%s", name)) begin
      if (!file.load(name)) el_report::error({"cannot read ", name});
      el_report::check(file.frames.size() > 0, "frame file holds no frame");
      foreach (file.frames[position]) begin
        expected.push_back(file.frames[position]);
        driver.push(file.frames[position]);
      end
    end

    foreach (expected[position]) begin
      monitor.next(received, 20000);
      watchdog.kick();
      if (received == null) begin
        el_report::error($sformatf("frame %0d never arrived", position));
        break;
      end
      if (!received.same(expected[position]))
        el_report::error($sformatf("frame %0d differs at byte %0d: sent %s seen %s", position,
                                   expected[position].first_difference(received),
                                   expected[position].describe(), received.describe()));
    end
    repeat (50) @(posedge clk);
    el_report::check(monitor.frames.size() == 0, "extra frames at the host");
    el_report::check(driver.stall_cycles > 0, "no stall was exercised");

    // paced run
    driver.gap_percent   = 0;
    driver.stall_percent = 0;
    monitor.ready_percent = 100;
    driver.set_rate(125, 12);
    driver.measuring = 1;
    driver.clear_statistics();
    begin
      longint first_cycle;
      first_cycle = driver.cycle;
      for (int index = 0; index < 120; index++) begin
        frame = new();
        length = (index % 12 < 7) ? 64 : (index % 12 < 11) ? 576 : 1500;
        repeat (length) frame.data.push_back(8'($urandom()));
        driver.push(frame);
      end
      driver.wait_idle();
      watchdog.kick();
      el_report::note($sformatf("paced: %0d bytes in %0d cycles, tready low %0d", driver.bytes_sent,
                                driver.cycle - first_cycle, driver.ready_low_cycles));
      el_report::check(driver.bytes_sent * 12 <= (driver.cycle - first_cycle + 64) * 125,
                       "pacing exceeded the set rate");
      el_report::check(driver.bytes_sent * 12 * 100 >= (driver.cycle - first_cycle) * 125 * 95,
                       "pacing fell below 95% of the set rate");
      el_report::check(driver.stall_cycles == 0, "stall counted with tready high");
    end
    repeat (20) @(posedge clk);
    while (monitor.frames.size() > 0) void'(monitor.frames.pop_front());
    el_report::finish();
  end
endmodule
