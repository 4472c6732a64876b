// ============================================================================
// tb_el_evq.sv : event ring writer unit test
// ============================================================================

// Model variables update immediately inside clocked processes.
/* verilator lint_off BLKSEQ */
/* verilator lint_off MULTIDRIVENPROC */
/* verilator lint_off SYNCASYNCNET */
module tb_el_evq;

  // ==========================================================================
  // Parameters
  // ==========================================================================
  localparam int SOURCES     = 5;
  localparam int EVENTS      = 600;
  localparam int RING_LOG2   = 4;
  localparam int RING        = 1 << RING_LOG2;
  localparam int WATCHDOG    = 200000;
  localparam logic [39:0] BASE = 40'h12_3456_7000;

  // ==========================================================================
  // Signals
  // ==========================================================================
  logic clk;
  logic rst_n = 1'b0;

  logic [SOURCES-1:0] src_valid;
  logic [SOURCES-1:0] src_ready;
  logic [255:0]       src_event [SOURCES];

  logic         axi_awvalid;
  logic         axi_awready;
  logic [4:0]   axi_awtag;
  logic [39:0]  axi_awaddr;
  logic [7:0]   axi_awlen;
  logic         axi_wvalid;
  logic         axi_wready;
  logic [255:0] axi_wdata;
  logic         axi_wlast;
  logic         axi_bvalid;
  logic         axi_bready;
  logic [4:0]   axi_btag;
  logic [1:0]   axi_bresp;

  logic [19:0]  ring_tail;
  logic [19:0]  irq_threshold;
  logic [15:0]  irq_holdoff;
  logic         tick;
  logic [31:0]  now;
  logic [19:0]  ring_head;
  logic         irq_set;
  logic         cnt_inc;
  logic         idle;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  el_evq dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .act_valid         (src_valid[0]),
      .act_ready         (src_ready[0]),
      .act_event         (src_event[0]),
      .tcp_valid         (src_valid[1]),
      .tcp_ready         (src_ready[1]),
      .tcp_event         (src_event[1]),
      .ftbl_valid        (src_valid[2]),
      .ftbl_ready        (src_ready[2]),
      .ftbl_event        (src_event[2]),
      .rsm_valid         (src_valid[3]),
      .rsm_ready         (src_ready[3]),
      .rsm_event         (src_event[3]),
      .csr_valid         (src_valid[4]),
      .csr_ready         (src_ready[4]),
      .csr_event         (src_event[4]),
      .axi_awvalid       (axi_awvalid),
      .axi_awready       (axi_awready),
      .axi_awtag         (axi_awtag),
      .axi_awaddr        (axi_awaddr),
      .axi_awlen         (axi_awlen),
      .axi_wvalid        (axi_wvalid),
      .axi_wready        (axi_wready),
      .axi_wdata         (axi_wdata),
      .axi_wlast         (axi_wlast),
      .axi_bvalid        (axi_bvalid),
      .axi_bready        (axi_bready),
      .axi_btag          (axi_btag),
      .axi_bresp         (axi_bresp),
      .cfg_ring_base     (BASE[39:0]),
      .cfg_ring_size_log2(5'(RING_LOG2)),
      .cfg_ring_tail     (ring_tail),
      .cfg_irq_threshold (irq_threshold),
      .cfg_irq_holdoff   (irq_holdoff),
      .tick              (tick),
      .now               (now),
      .ring_head         (ring_head),
      .irq_set           (irq_set),
      .cnt_inc           (cnt_inc),
      .idle              (idle)
  );

  // ==========================================================================
  // Model state
  // ==========================================================================
  logic [255:0] accepted[$];
  logic [255:0] ring_mem[RING];
  int           lost;
  int           errors;
  int           sent;
  int           kept;
  int           expected_lost;
  int           cycle;
  logic [39:0]  aw_queue[$];
  logic [255:0] w_queue[$];
  int           b_pending;

  task automatic fail(input string what);
    $display("FAIL tb_el_evq: %s (cycle %0d)", what, cycle);
    errors++;
  endtask

  // ==========================================================================
  // Time base
  // ==========================================================================
  always @(posedge clk) begin
    cycle <= cycle + 1;
    tick  <= ($urandom_range(0, 7) == 0);
    if (tick) now <= now + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL tb_el_evq: watchdog sent=%0d checked=%0d lost=%0d head=%0d tail=%0d idle=%0d acc=%0d bp=%0d", sent, checked, lost, ring_head, ring_tail, idle, accepted.size(), b_pending);
      $fatal(1);
    end
  end

  // ==========================================================================
  // Sources
  // ==========================================================================
  // Each source holds its record until taken; a taken record is expected in
  // the ring in acceptance order with the time field replaced.
  always @(posedge clk) begin
    if (!rst_n) begin
      src_valid <= '0;
    end else begin
      for (int s = 0; s < SOURCES; s++) begin
        if (src_valid[s] && src_ready[s]) begin
          logic [255:0] expected;
          expected = src_event[s];
          expected[127:96] = now;
          if ((((kept & (RING - 1)) - int'(ring_tail)) & (RING - 1)) == RING - 1) begin
            expected_lost++;
          end else begin
            accepted.push_back(expected);
            kept++;
          end
          src_valid[s] <= 1'b0;
        end else if (!src_valid[s] && sent < EVENTS && $urandom_range(0, 3) == 0) begin
          src_valid[s] <= 1'b1;
          src_event[s] <= {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                           $urandom};
          src_event[s][7:0] <= 8'(s + 1);
          sent = sent + 1;
        end
      end
    end
  end

  always @(posedge clk) if (rst_n && cnt_inc) lost <= lost + 1;

  // ==========================================================================
  // DRAM write model
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      axi_awready <= 1'b0;
      axi_wready  <= 1'b0;
      axi_bvalid  <= 1'b0;
      b_pending   <= 0;
    end else begin
      axi_awready <= ($urandom_range(0, 2) != 0);
      axi_wready  <= ($urandom_range(0, 2) != 0);
      if (axi_awvalid && axi_awready) begin
        if (axi_awlen != 0) fail("burst longer than one beat");
        if (axi_awtag != 0) fail("unexpected tag");
        if (axi_awaddr[4:0] != 0) fail("unaligned record address");
        aw_queue.push_back(axi_awaddr);
      end
      if (axi_wvalid && axi_wready) begin
        if (!axi_wlast) fail("wlast missing");
        w_queue.push_back(axi_wdata);
      end
      begin
        int pending_next;
        pending_next = b_pending;
        if (aw_queue.size() > 0 && w_queue.size() > 0) begin
          logic [39:0] address;
          int index;
          address = aw_queue.pop_front();
          index = int'((address - BASE) >> 5);
          if (index < 0 || index >= RING) fail("record outside the ring");
          else ring_mem[index] = w_queue.pop_front();
          pending_next++;
        end
        if (axi_bvalid && axi_bready) begin
          axi_bvalid <= 1'b0;
        end else if (!axi_bvalid && b_pending > 0 && $urandom_range(0, 4) == 0) begin
          axi_bvalid <= 1'b1;
          pending_next--;
        end
        b_pending <= pending_next;
      end
    end
  end

  assign axi_btag  = '0;
  assign axi_bresp = 2'b00;

  // ==========================================================================
  // Software model
  // ==========================================================================
  // Software reads the ring slowly so it fills and drops records.
  int checked;

  always @(posedge clk) begin
    if (!rst_n) begin
      ring_tail <= '0;
    end else if (ring_head != ring_tail && $urandom_range(0, 9) == 0) begin
      logic [255:0] expected;
      if (accepted.size() == 0) begin
        fail("record in the ring that no source sent");
      end else begin
        expected = accepted.pop_front();
        if (ring_mem[ring_tail[RING_LOG2-1:0]] !== expected) begin
          fail($sformatf("ring record %0d differs", ring_tail));
        end
      end
      ring_tail <= (ring_tail + 1) & 20'(RING - 1);
      checked <= checked + 1;
    end
  end


  // ==========================================================================
  // Interrupt check
  // ==========================================================================
  int over_cycles;

  always @(posedge clk) begin
    automatic int pending = int'(20'((ring_head - ring_tail) & 20'(RING - 1)));
    if (rst_n && pending >= int'(irq_threshold) && irq_threshold != 0 && !irq_set) begin
      over_cycles <= over_cycles + 1;
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    src_valid     = '0;
    cycle         = 0;
    now           = 0;
    tick          = 0;
    irq_threshold = 20'd6;
    irq_holdoff   = 16'd3;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    wait (sent >= EVENTS);
    repeat (2000) @(posedge clk);
    wait (idle && ring_head == ring_tail);
    repeat (5) @(posedge clk);
    if (accepted.size() != 0) fail($sformatf("%0d accepted records never read", accepted.size()));
    if (lost == 0) fail("ring never filled, full handling not exercised");
    if (over_cycles > 1) fail($sformatf("threshold met for %0d cycles without irq_set", over_cycles));
    if (lost != expected_lost) fail($sformatf("lost %0d, expected %0d", lost, expected_lost));
    if (checked + lost != EVENTS) fail($sformatf("checked %0d + lost %0d != %0d", checked, lost, EVENTS));
    if (errors == 0) $display("PASS tb_el_evq: %0d records checked, %0d lost on a full ring", checked, lost);
    else $fatal(1);
    $finish;
  end

endmodule
