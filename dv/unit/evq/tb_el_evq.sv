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
  // one write response in ERROR_RATE is SLVERR with +errors
  localparam int ERROR_RATE  = 12;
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
  logic [1:0]   cnt_inc;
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
  // A taken record is pending until its write response. An OKAY response
  // makes it readable by software. An error response loses it together with
  // every record taken up to that cycle, whose responses are then ignored,
  // and frees their ring positions.
  logic [255:0] pending[$];
  logic [255:0] confirmed[$];
  logic [255:0] ring_mem[RING];
  bit           error_mode;
  int           lost;
  int           errors;
  int           sent;
  int           kept;
  int           expected_lost;
  int           full_lost;
  int           error_lost;
  int           discard_left;
  int           bresp_errors;
  int           cycle;
  logic [39:0]  aw_queue[$];
  logic [255:0] w_queue[$];
  logic [1:0]   b_queue[$];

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
      $display("FAIL tb_el_evq: watchdog sent=%0d checked=%0d lost=%0d head=%0d tail=%0d idle=%0d",
               sent, checked, lost, ring_head, ring_tail, idle);
      $fatal(1);
    end
  end

  // ==========================================================================
  // Sources and write responses, in one process so that a record taken in
  // the cycle of an error response is lost with it
  // ==========================================================================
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
            full_lost++;
          end else begin
            pending.push_back(expected);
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
      if (axi_bvalid && axi_bready) begin
        if (discard_left > 0) begin
          discard_left--;
        end else if (axi_bresp != 2'b00) begin
          if (pending.size() == 0) fail("write response without a record");
          expected_lost += pending.size();
          error_lost += pending.size();
          discard_left = pending.size() - 1;
          kept -= pending.size();
          pending.delete();
        end else if (pending.size() == 0) begin
          fail("write response without a record");
        end else begin
          confirmed.push_back(pending.pop_front());
        end
      end
    end
  end

  always @(posedge clk) if (rst_n) lost <= lost + int'(cnt_inc);

  // ==========================================================================
  // DRAM write model
  // ==========================================================================
  // A write answered with an error leaves the record position unchanged.
  always @(posedge clk) begin
    if (!rst_n) begin
      axi_awready <= 1'b0;
      axi_wready  <= 1'b0;
      axi_bvalid  <= 1'b0;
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
      if (aw_queue.size() > 0 && w_queue.size() > 0) begin
        logic [39:0] address;
        logic [255:0] data;
        logic [1:0] response;
        int index;
        address  = aw_queue.pop_front();
        data     = w_queue.pop_front();
        response = (error_mode && $urandom_range(1, ERROR_RATE) == 1) ? 2'b10 : 2'b00;
        index    = int'((address - BASE) >> 5);
        if (index < 0 || index >= RING) fail("record outside the ring");
        else if (response == 2'b00) ring_mem[index] = data;
        b_queue.push_back(response);
      end
      if (axi_bvalid && axi_bready) begin
        axi_bvalid <= 1'b0;
      end else if (!axi_bvalid && b_queue.size() > 0 && $urandom_range(0, 4) == 0) begin
        axi_bvalid <= 1'b1;
        axi_bresp  <= b_queue.pop_front();
        if (axi_bresp != 2'b00) bresp_errors++;
      end
    end
  end

  assign axi_btag = '0;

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
      if (confirmed.size() == 0) begin
        fail("record in the ring that was not written");
      end else begin
        expected = confirmed.pop_front();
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
    automatic int pending_count = int'(20'((ring_head - ring_tail) & 20'(RING - 1)));
    if (rst_n && pending_count >= int'(irq_threshold) && irq_threshold != 0 && !irq_set) begin
      over_cycles <= over_cycles + 1;
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    error_mode    = $test$plusargs("errors");
    src_valid     = '0;
    cycle         = 0;
    now           = 0;
    tick          = 0;
    axi_bresp     = 2'b00;
    irq_threshold = 20'd6;
    irq_holdoff   = 16'd3;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    wait (sent >= EVENTS);
    repeat (2000) @(posedge clk);
    wait (idle && ring_head == ring_tail);
    repeat (5) @(posedge clk);
    if (confirmed.size() != 0 || pending.size() != 0)
      fail($sformatf("%0d written records never read", confirmed.size() + pending.size()));
    if (full_lost == 0) fail("ring never filled, full handling not exercised");
    if (error_mode && error_lost == 0) fail("no record lost by an error response");
    if (!error_mode && bresp_errors != 0) fail("error response without +errors");
    if (over_cycles > 1) fail($sformatf("threshold met for %0d cycles without irq_set", over_cycles));
    if (lost != expected_lost) fail($sformatf("lost %0d, expected %0d", lost, expected_lost));
    if (checked + lost != EVENTS) fail($sformatf("checked %0d + lost %0d != %0d", checked, lost, EVENTS));
    if (errors == 0)
      $display("PASS tb_el_evq: %0d records checked, %0d lost on a full ring, %0d by %0d error responses",
               checked, full_lost, error_lost, bresp_errors);
    else $fatal(1);
    $finish;
  end

endmodule
