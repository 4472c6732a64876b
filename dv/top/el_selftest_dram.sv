// ============================================================================
// el_selftest_dram.sv : DRAM model driven by a scripted master
// ============================================================================

module el_selftest_dram;
  import el_tb_pkg::*;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  el_clock_if clock_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );
  el_axi_if memory_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // ==========================================================================
  // Scripted master
  // ==========================================================================

  logic   [255:0] shadow         [bit [39:0]];
  logic   [255:0] read_data      [256][$];
  logic   [  1:0] read_response  [256][$];
  int             read_bursts    [256];
  logic   [  1:0] write_response [256][$];
  int             write_done     [256];
  int             read_order     [$];
  longint         cycle;
  longint         late_beats;
  bit             sink_ready;

  always @(posedge clk) cycle <= cycle + 1;

  // response sinks
  always @(posedge clk) begin
    if (memory_bus.rvalid === 1'b1 && memory_bus.rready) begin
      if (!rst_n) late_beats <= late_beats + 1;
      read_data[memory_bus.rid].push_back(memory_bus.rdata);
      read_response[memory_bus.rid].push_back(memory_bus.rresp);
      if (memory_bus.rlast) begin
        read_bursts[memory_bus.rid] <= read_bursts[memory_bus.rid] + 1;
        read_order.push_back(int'(memory_bus.rid));
      end
    end
    if (memory_bus.bvalid === 1'b1 && memory_bus.bready) begin
      if (!rst_n) late_beats <= late_beats + 1;
      write_response[memory_bus.bid].push_back(memory_bus.bresp);
      write_done[memory_bus.bid] <= write_done[memory_bus.bid] + 1;
    end
    memory_bus.rready <= sink_ready && ($urandom_range(99) < 70);
    memory_bus.bready <= sink_ready && ($urandom_range(99) < 70);
  end

  // request queues, one assignment per signal and cycle
  bit     [ 7:0] ar_id      [$];
  bit     [39:0] ar_address [$];
  int            ar_beats   [$];
  bit     [ 7:0] aw_id      [$];
  bit     [39:0] aw_address [$];
  int            aw_beats   [$];
  logic [255:0]  w_data     [$];
  bit   [ 31:0]  w_strobe   [$];
  bit            w_last     [$];
  int            aw_sent;
  int            w_sent;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_id.delete();
      ar_address.delete();
      ar_beats.delete();
      aw_id.delete();
      aw_address.delete();
      aw_beats.delete();
      w_data.delete();
      w_strobe.delete();
      w_last.delete();
    end else begin
      if (memory_bus.arvalid && memory_bus.arready) begin
        void'(ar_id.pop_front());
        void'(ar_address.pop_front());
        void'(ar_beats.pop_front());
      end
      if (memory_bus.awvalid && memory_bus.awready) begin
        void'(aw_id.pop_front());
        void'(aw_address.pop_front());
        void'(aw_beats.pop_front());
        aw_sent <= aw_sent + 1;
      end
      if (memory_bus.wvalid && memory_bus.wready) begin
        void'(w_data.pop_front());
        void'(w_strobe.pop_front());
        void'(w_last.pop_front());
        w_sent <= w_sent + 1;
      end
    end
    memory_bus.arvalid <= rst_n && ar_id.size() > 0;
    memory_bus.arid    <= ar_id.size() > 0 ? ar_id[0] : 8'h0;
    memory_bus.araddr  <= ar_address.size() > 0 ? ar_address[0] : 40'h0;
    memory_bus.arlen   <= ar_beats.size() > 0 ? 8'(ar_beats[0] - 1) : 8'h0;
    memory_bus.arsize  <= 3'd5;
    memory_bus.arburst <= 2'b01;
    memory_bus.awvalid <= rst_n && aw_id.size() > 0;
    memory_bus.awid    <= aw_id.size() > 0 ? aw_id[0] : 8'h0;
    memory_bus.awaddr  <= aw_address.size() > 0 ? aw_address[0] : 40'h0;
    memory_bus.awlen   <= aw_beats.size() > 0 ? 8'(aw_beats[0] - 1) : 8'h0;
    memory_bus.awsize  <= 3'd5;
    memory_bus.awburst <= 2'b01;
    memory_bus.wvalid  <= rst_n && w_data.size() > 0;
    memory_bus.wdata   <= w_data.size() > 0 ? w_data[0] : '0;
    memory_bus.wlast   <= w_last.size() > 0 ? w_last[0] : 1'b0;
    memory_bus.wstrb   <= w_strobe.size() > 0 ? w_strobe[0] : '1;
  end

  task automatic quiet();
    aw_sent = 0;
    w_sent  = 0;
  endtask

  function automatic void write_burst(bit [7:0] id, bit [39:0] address, int beats,
                                      bit update_shadow);
    logic [255:0] value;
    aw_id.push_back(id);
    aw_address.push_back(address);
    aw_beats.push_back(beats);
    for (int beat = 0; beat < beats; beat++) begin
      value = {8{$urandom()}};
      if (update_shadow) shadow[address+40'(beat*32)] = value;
      w_data.push_back(value);
      w_strobe.push_back('1);
      w_last.push_back(beat == beats - 1);
    end
  endfunction

  function automatic void write_lanes(bit [7:0] id, bit [39:0] address, logic [255:0] value,
                                      bit [31:0] strobe);
    aw_id.push_back(id);
    aw_address.push_back(address);
    aw_beats.push_back(1);
    w_data.push_back(value);
    w_strobe.push_back(strobe);
    w_last.push_back(1'b1);
  endfunction

  function automatic void read_request(bit [7:0] id, bit [39:0] address, int beats);
    ar_id.push_back(id);
    ar_address.push_back(address);
    ar_beats.push_back(beats);
  endfunction

  task automatic wait_sent();
    int waited = 0;
    while ((ar_id.size() > 0 || aw_id.size() > 0 || w_data.size() > 0) && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
  endtask

  // waits for count more responses than were seen at mark time
  int write_mark[256];
  int read_mark [256];

  function automatic void mark();
    foreach (write_mark[index]) begin
      write_mark[index] = write_done[index];
      read_mark[index]  = read_bursts[index];
    end
  endfunction

  task automatic wait_writes(bit [7:0] id, int count);
    int waited = 0;
    while (write_done[id] < write_mark[id] + count && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    el_report::check(write_done[id] >= write_mark[id] + count, $sformatf("write response missing on id %h", id));
  endtask

  task automatic wait_reads(bit [7:0] id, int count);
    int waited = 0;
    while (read_bursts[id] < read_mark[id] + count && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    el_report::check(read_bursts[id] >= read_mark[id] + count, $sformatf("read data missing on id %h", id));
  endtask

  function automatic bit [39:0] random_address(int beats);
    bit [39:0] page = 40'($urandom_range(63)) << 12;
    return page | 40'($urandom_range((4096 - beats * 32) / 32) * 32);
  endfunction

  // ==========================================================================
  // Script
  // ==========================================================================

  initial begin
    static el_dram_model dram     = new(memory_bus);
    static el_watchdog   watchdog = new(clock_bus, 300000, 0);
    bit           [ 7:0] id;
    bit           [39:0] address    [$];
    bit           [ 7:0] ids        [$];
    int                  lengths    [$];
    int                  beats;
    logic         [255:0] value;
    int                  handle;
    int                  dropped_reads;
    int                  dropped_writes;
    el_dram_error        filter;
    logic         [255:0] written;
    logic         [255:0] later;
    logic         [255:0] stored;
    bit           [  1:0] responses [$];

    el_report::test_name = "selftest-dram";
    foreach (read_bursts[index]) begin
      read_bursts[index]     = 0;
      write_done[index]      = 0;
    end
    late_beats = 0;
    cycle      = 0;
    sink_ready = 1'b1;
    rst_n      = 1'b0;
    quiet();
    dram.jitter = 16;
    fork
      dram.run();
      watchdog.run();
    join_none
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // writes of every client, then read back with many ids in flight
    for (int index = 0; index < 40; index++) begin
      beats = $urandom_range(8, 1);
      id    = {3'($urandom_range(3)), 5'($urandom_range(31))};
      address.push_back(random_address(beats));
      lengths.push_back(beats);
      mark();
      write_burst(id, address[index], beats, 1);
      wait_writes(id, 1);
    end
    foreach (write_response[index])
      foreach (write_response[index][position])
        el_report::check(write_response[index][position] == 2'b00, "write answered with an error");
    mark();
    foreach (address[index]) begin
      id = 8'(index % 12);
      ids.push_back(id);
      read_request(id, address[index], lengths[index]);
    end
    foreach (ids[index]) wait_reads(ids[index], (index + 12) / 12);
    repeat (200) @(posedge clk);
    foreach (ids[index]) begin
      for (int beat = 0; beat < lengths[index]; beat++) begin
        value = read_data[ids[index]].pop_front();
        void'(read_response[ids[index]].pop_front());
        if (value !== shadow[address[index] + 40'(beat * 32)])
          el_report::error($sformatf("read %0d beat %0d of %h: %h expected %h", index, beat,
                                     address[index], value, shadow[address[index] + 40'(beat * 32)]));
      end
    end
    el_report::check(dram.reordered > 0, "no read returned out of order");
    el_report::note($sformatf("reads %0d reordered %0d peak outstanding %0d", dram.reads,
                              dram.reordered, dram.outstanding_peak));
    el_report::check(dram.hazards == 0, "hazard counted without one");

    // injected errors
    mark();
    dram.inject_error(40'h10_0000, 40'h10_0FFF, 1, 1);
    dram.inject_error(40'h10_0000, 40'h10_0FFF, 0, 1);
    value = dram.peek(40'h10_0040);
    write_burst(8'h21, 40'h10_0040, 2, 0);
    wait_writes(8'h21, 1);
    el_report::check(write_response[8'h21].pop_back() == 2'b10, "write slverr missing");
    el_report::check(dram.peek(40'h10_0040) === value, "failed write changed memory");
    read_request(8'h22, 40'h10_0000, 4);
    wait_reads(8'h22, 1);
    el_report::check(read_response[8'h22][0] == 2'b10, "read slverr missing");
    read_data[8'h22].delete();
    read_response[8'h22].delete();

    // Strobe filter on bytes 8 to 15 of one word: full-strobe and other-lane
    // writes pass, the lane write without bit 121 fails, the first with it
    // passes, and the next with it fails.
    filter = dram.inject_strobe_error(40'h10_2000, 40'h10_201F, 32'h0000_FF00, 121, 1, 8);
    written      = {8{$urandom()}};
    written[121] = 1'b0;
    write_response[8'hA3].delete();
    mark();
    write_burst(8'hA3, 40'h10_2000, 1, 1);
    write_lanes(8'hA3, 40'h10_2000, written, 32'h0000_00FF);
    write_lanes(8'hA3, 40'h10_2000, written, 32'h0000_FF00);
    written[121] = 1'b1;
    later        = ~written;
    later[121]   = 1'b1;
    write_lanes(8'hA3, 40'h10_2000, written, 32'h0000_FF00);
    write_lanes(8'hA3, 40'h10_2000, later, 32'h0000_FF00);
    wait_writes(8'hA3, 5);
    repeat (4) @(posedge clk);
    responses = write_response[8'hA3];
    el_report::check(responses.size() == 5 && responses[0] == 2'b00 && responses[1] == 2'b00 &&
                     responses[2] == 2'b10 && responses[3] == 2'b00 && responses[4] == 2'b10,
                     $sformatf("strobe filter responses %p, expected OKAY OKAY SLVERR OKAY SLVERR",
                               responses));
    el_report::check(filter.passed == 1 && filter.count == 6,
                     $sformatf("strobe filter passed %0d and has %0d errors left, expected 1 and 6",
                               filter.passed, filter.count));
    stored = dram.peek(40'h10_2000);
    el_report::check(stored[127:64] === written[127:64],
                     "strobe filter: the passed lane write is not in memory");
    el_report::check(stored[63:0] === written[63:0],
                     "strobe filter: the lane write of bytes 0 to 7 is not in memory");
    el_report::check(stored[255:128] === shadow[40'h10_2000][255:128],
                     "strobe filter: bytes outside the strobes changed");
    filter.count = 0;

    // hazard: a read of the same client's unacknowledged write
    mark();
    sink_ready = 1'b0;
    write_burst(8'h03, 40'h20_0000, 1, 1);
    wait_sent();
    repeat (2) @(posedge clk);
    read_request(8'h04, 40'h20_0000, 1);
    sink_ready = 1'b1;
    wait_writes(8'h03, 1);
    wait_reads(8'h04, 1);
    el_report::check(dram.hazards == 1, $sformatf("hazards counted %0d, expected 1", dram.hazards));
    read_data[8'h04].delete();
    read_response[8'h04].delete();

    // reset drops outstanding work
    dropped_reads  = 0;
    for (int index = 0; index < 6; index++) dropped_reads += read_bursts[64+index];
    dropped_writes = write_done[8'h50];
    sink_ready     = 1'b0;
    for (int index = 0; index < 6; index++) read_request(8'(64 + index), 40'h20_0000, 2);
    write_burst(8'h50, 40'h30_0000, 4, 0);
    wait_sent();
    repeat (5) @(posedge clk);
    rst_n = 1'b0;
    sink_ready = 1'b1;
    repeat (100) @(posedge clk);
    el_report::check(dram.dropped >= 7, $sformatf("reset dropped %0d bursts", dram.dropped));
    el_report::check(late_beats == 0, "response during reset");
    mark();
    rst_n = 1'b1;
    read_request(8'h60, address[0], lengths[0]);
    wait_reads(8'h60, 1);
    repeat (200) @(posedge clk);
    for (int index = 0; index < 6; index++) dropped_reads -= read_bursts[64+index];
    el_report::check(dropped_reads == 0, "dropped read answered after reset");
    el_report::check(write_done[8'h50] == dropped_writes, "dropped write answered after reset");
    for (int beat = 0; beat < lengths[0]; beat++)
      el_report::check(read_data[8'h60][beat] === shadow[address[0] + 40'(beat * 32)],
                       "read after reset differs");

    // image load
    handle = $fopen("build/tb/selftest_image.hex", "w");
    if (handle == 0) el_report::error("cannot write image");
    else begin
      $fwrite(handle, "// image\n@2\n");
      for (int index = 0; index < 5; index++) $fwrite(handle, "%064h\n", 256'(index + 100));
      $fclose(handle);
      void'(dram.load_image("build/tb/selftest_image.hex", 40'h40_0000));
      mark();
      read_request(8'h61, 40'h40_0040, 5);
      wait_reads(8'h61, 1);
      for (int index = 0; index < 5; index++)
        el_report::check(read_data[8'h61][index] === 256'(index + 100), "image word differs");
      el_report::check(dram.peek(40'h40_0020) === '0, "image wrote below its address");
    end
    el_report::check(dram.protocol_errors == 0, "protocol error in a clean script");
    el_report::finish();
  end
endmodule
