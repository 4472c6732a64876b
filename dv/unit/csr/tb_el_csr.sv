// ============================================================================
// tb_el_csr.sv : register block, counters, init and rule DMA unit test
// ============================================================================

// Model variables update immediately inside clocked processes.
/* verilator lint_off BLKSEQ */
/* verilator lint_off SYNCASYNCNET */
// The testbench checks only the fields each step is about.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
// Configuration outputs this test does not look at stay open.
/* verilator lint_off PINCONNECTEMPTY */
module tb_el_csr;

  // ==========================================================================
  // Parameters
  // ==========================================================================
  localparam int  CNT_N     = 32;
  localparam int  WATCHDOG  = 200000;
  localparam logic [39:0] IMAGE_ADDR = 40'h00_0020_0fe0;

  // ==========================================================================
  // Signals
  // ==========================================================================
  logic         clk;
  logic         rst_n;
  logic         psel;
  logic         penable;
  logic         pwrite;
  logic [11:0]  paddr;
  logic [31:0]  pwdata;
  logic [3:0]   pstrb;
  logic         pready;
  logic [31:0]  prdata;
  logic         pslverr;
  logic         irq;
  logic         evq_irq_set;
  logic         evq_valid;
  logic         evq_ready;
  logic [255:0] evq_event;
  logic         arvalid;
  logic         arready;
  logic [4:0]   artag;
  logic [39:0]  araddr;
  logic [7:0]   arlen;
  logic         rvalid;
  logic         rready;
  logic [255:0] rdata;
  logic         rlast;
  logic         axi_err_valid;
  logic         err_manual;
  logic [2:0]   err_manual_client;
  logic         err_manual_write;
  logic         err_read;
  logic [1:0]   rresp;
  logic         rld_valid;
  logic         rld_ready;
  logic         rld_target;
  logic         rld_gen;
  logic [1:0]   rld_dfa;
  logic [13:0]  rld_addr;
  logic [255:0] rld_data;
  logic         ald_valid;
  logic         ald_ready;
  logic         ald_gen;
  logic [5:0]   ald_addr;
  logic [255:0] ald_data;
  logic         ingress_open;
  logic         tick;
  logic [31:0]  now;
  logic         init_start;
  logic         ftbl_done;
  logic         rsm_done;
  logic         cur_gen;
  logic [1:0]   gen_valid;
  logic [5:0]   gen_ndfa;
  logic [1:0]   gen_drain;
  logic [1:0]   tcp_queued;
  logic [CNT_N*2-1:0] cnt_add;
  logic [11:0]  rx_bytes;
  logic [9:0]   unit_idle;
  logic [63:0]  seed;
  logic [39:0]  sig_base;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  el_csr dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .apb_psel           (psel),
      .apb_penable        (penable),
      .apb_pwrite         (pwrite),
      .apb_paddr          (paddr),
      .apb_pwdata         (pwdata),
      .apb_pstrb          (pstrb),
      .apb_pprot          (3'd0),
      .apb_pready         (pready),
      .apb_prdata         (prdata),
      .apb_pslverr        (pslverr),
      .irq                (irq),
      .evq_irq_set        (evq_irq_set),
      .evq_ring_head      (20'h00012),
      .evq_valid          (evq_valid),
      .evq_ready          (evq_ready),
      .evq_event          (evq_event),
      .axi_arvalid        (arvalid),
      .axi_arready        (arready),
      .axi_artag          (artag),
      .axi_araddr         (araddr),
      .axi_arlen          (arlen),
      .axi_rvalid         (rvalid),
      .axi_rready         (rready),
      .axi_rtag           (5'd0),
      .axi_rdata          (rdata),
      .axi_rresp          (rresp),
      .axi_rlast          (rlast),
      .axi_err_valid      (axi_err_valid),
      .axi_err_client     (err_read ? 3'd3 : err_manual_client),
      .axi_err_write      (err_read ? 1'b0 : err_manual_write),
      .dfa_rld_valid      (rld_valid),
      .dfa_rld_ready      (rld_ready),
      .dfa_rld_target     (rld_target),
      .dfa_rld_gen        (rld_gen),
      .dfa_rld_dfa        (rld_dfa),
      .dfa_rld_addr       (rld_addr),
      .dfa_rld_data       (rld_data),
      .act_ald_valid      (ald_valid),
      .act_ald_ready      (ald_ready),
      .act_ald_gen        (ald_gen),
      .act_ald_addr       (ald_addr),
      .act_ald_data       (ald_data),
      .cfg_ingress_open   (ingress_open),
      .cfg_parse_err_fwd  (),
      .cfg_table_full_drop(),
      .cfg_untracked      (),
      .cfg_hold_drop      (),
      .cfg_evasion_fwd    (),
      .cfg_hash_seed      (seed),
      .cfg_hold_window    (),
      .cfg_hold_timeout   (),
      .cfg_idle_timeout   (),
      .cfg_sweep_rate     (),
      .cfg_sig_base       (sig_base),
      .cfg_slot_base      (),
      .cfg_list_base      (),
      .cfg_block_base     (),
      .cfg_stack_base     (),
      .cfg_blocks         (),
      .cfg_ring_base      (),
      .cfg_ring_size_log2 (),
      .cfg_ring_tail      (),
      .cfg_irq_threshold  (),
      .cfg_irq_holdoff    (),
      .tick               (tick),
      .now                (now),
      .init_start         (init_start),
      .ftbl_init_done     (ftbl_done),
      .rsm_init_done      (rsm_done),
      .cur_gen            (cur_gen),
      .gen_ndfa           (gen_ndfa),
      .gen_drain          (gen_drain),
      .gen_live           (),
      .gen_busy           (2'b00),
      .tcp_gen_inc_valid  (1'b0),
      .tcp_gen_inc_gen    (1'b0),
      .tcp_gen_dec_valid  (1'b0),
      .tcp_gen_dec_gen    (1'b0),
      .tcp_gen_queued     (tcp_queued),
      .ftbl_gen_dec_valid (1'b0),
      .ftbl_gen_dec_gen   (1'b0),
      .cnt_add            (cnt_add),
      .cnt_rx_bytes       (rx_bytes),
      .cnt_tx_bytes       (12'd0),
      .cnt_scan_bytes     (5'd0),
      .unit_idle          (unit_idle)
  );

  // ==========================================================================
  // Helpers
  // ==========================================================================
  int errors;
  int cycle;

  task automatic fail(input string what);
    if (errors < 12) $display("FAIL tb_el_csr: %s (cycle %0d)", what, cycle);
    errors++;
  endtask

  // APB transfers: setup on a falling edge, access until pready
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strobe, output logic [31:0] read, output bit error);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = strobe;
    @(negedge clk);
    penable = 1'b1;
    do @(negedge clk); while (!ready_seen);
    read = read_seen;
    error = error_seen;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  logic        ready_seen;
  logic [31:0] read_seen;
  logic        error_seen;

  always @(posedge clk) begin
    ready_seen <= psel && penable && pready;
    read_seen  <= prdata;
    error_seen <= pslverr;
  end

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] unused_read;
    bit error;
    apb(1'b1, addr, data, 4'hF, unused_read, error);
    if (error) fail($sformatf("write to %03h answered with an error", addr));
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data);
    bit error;
    apb(1'b0, addr, 32'd0, 4'h0, data, error);
    if (error) fail($sformatf("read of %03h answered with an error", addr));
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] value);
    logic [31:0] data;
    read_reg(addr, data);
    if (data !== value) fail($sformatf("register %03h reads %08h, expected %08h", addr, data, value));
  endtask

  // ==========================================================================
  // DRAM read model holding the generation image
  // ==========================================================================
  logic [255:0] image[0:4095];
  int           image_words;
  string        image_file;
  // image word answered with SLVERR once, -1 for none
  int           error_word;
  logic [39:0]  burst_addr[$];
  int           burst_len[$];
  int           beat;

  always @(posedge clk) begin
    arready <= ($urandom_range(0, 2) != 0);
    if (!rst_n) begin
      rvalid <= 1'b0;
      beat = 0;
    end else begin
      if (arvalid && arready) begin
        if (araddr[11:5] + arlen >= 128) fail("burst crosses 4 KiB");
        burst_addr.push_back(araddr);
        burst_len.push_back(int'(arlen) + 1);
      end
      if (rvalid && rready) begin
        beat++;
        if (beat == burst_len[0]) begin
          void'(burst_addr.pop_front());
          void'(burst_len.pop_front());
          beat = 0;
        end
      end
      if (burst_addr.size() > 0 && $urandom_range(0, 1) == 0) begin
        int word;
        word   = int'((burst_addr[0] - IMAGE_ADDR) >> 5) + beat;
        rvalid <= 1'b1;
        rdata  <= (word >= 0 && word < image_words) ? image[word] : '0;
        rlast  <= (beat == burst_len[0] - 1);
        rresp  <= (word == error_word) ? 2'b10 : 2'b00;
      end else if (!(rvalid && !rready)) begin
        rvalid <= 1'b0;
      end
    end
  end

  // rule and action writes collected for comparison
  logic [255:0] rule_seen[int];
  logic [255:0] header_seen[int];
  logic [255:0] action_seen[int];
  int           rule_writes;
  int           action_writes;

  // The arbiter of the block reports a read error one cycle after its beat.
  always @(posedge clk) begin
    err_read <= rst_n && rvalid && rready && rresp[1];
    if (rst_n && rvalid && rready && rresp[1]) begin
      error_word <= -1;
      read_errors++;
    end
  end

  assign axi_err_valid = err_read || err_manual;

  // Records written to the ring
  logic [7:0] event_type[$];
  logic [2:0] event_client[$];
  int         read_errors;

  always @(posedge clk) begin
    if (rst_n && evq_valid && evq_ready) begin
      event_type.push_back(evq_event[7:0]);
      event_client.push_back(evq_event[130:128]);
    end
  end

  always @(posedge clk) begin
    rld_ready <= ($urandom_range(0, 3) != 0);
    ald_ready <= ($urandom_range(0, 3) != 0);
    evq_ready <= ($urandom_range(0, 1) != 0);
    if (rst_n && rld_valid && rld_ready) begin
      rule_writes++;
      if (rld_target) header_seen[{rld_gen, rld_dfa}] = rld_data;
      else rule_seen[rld_addr] = rld_data;
    end
    if (rst_n && ald_valid && ald_ready) begin
      action_writes++;
      action_seen[{ald_gen, ald_addr}] = ald_data;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL tb_el_csr: watchdog");
      $fatal(1);
    end
  end

  // ==========================================================================
  // Steps
  // ==========================================================================
  task automatic check_reset_values();
    expect_reg(12'h000, 32'h454C5354);
    expect_reg(12'h004, 32'h01000000);
    expect_reg(12'h008, 32'h0);
    expect_reg(12'h00C, 32'h0);
    expect_reg(12'h014, 32'h9E3779B9);
    expect_reg(12'h018, 32'h7F4A7C15);
    expect_reg(12'h020, 32'h00100000);
    expect_reg(12'h02C, 32'h00000258);
    expect_reg(12'h068, 32'h00008000);
    expect_reg(12'h078, 32'h0000000A);
    expect_reg(12'h07C, 32'h00000012);
    expect_reg(12'h084, 32'h00000001);
    expect_reg(12'h088, 32'h00000010);
  endtask

  task automatic check_access_rules();
    logic [31:0] data;
    bit error;
    // byte strobes
    write_reg(12'h020, 32'h11223344);
    apb(1'b1, 12'h020, 32'hAABBCCDD, 4'b0101, data, error);
    expect_reg(12'h020, 32'h11BB33DD);
    // alignment masks
    write_reg(12'h040, 32'hFFFF_FFFF);
    expect_reg(12'h040, 32'hFFFF_F000);
    write_reg(12'h044, 32'hFFFF_FFFF);
    expect_reg(12'h044, 32'h0000_00FF);
    if (sig_base !== 40'hFF_FFFF_F000) fail("signature base output");
    // read-only registers ignore writes
    write_reg(12'h000, 32'h0);
    expect_reg(12'h000, 32'h454C5354);
    // unused offsets read zero with an error
    apb(1'b0, 12'h3F0, 32'd0, 4'h0, data, error);
    if (!error || data != 0) fail("unused offset");
    apb(1'b1, 12'h3F0, 32'h5, 4'hF, data, error);
    if (!error) fail("unused offset write");
    // seed output
    write_reg(12'h014, 32'h01234567);
    write_reg(12'h018, 32'h89ABCDEF);
    if (seed !== 64'h89ABCDEF_01234567) fail("hash seed output");
  endtask

  task automatic check_init();
    if (ingress_open) fail("ingress open before enable");
    write_reg(12'h008, 32'h1);
    wait (init_start);
    expect_reg(12'h00C, 32'h4);
    repeat (20) @(posedge clk);
    ftbl_done <= 1'b1;
    @(posedge clk);
    ftbl_done <= 1'b0;
    repeat (5) @(posedge clk);
    if (ingress_open) fail("ingress open before both units finished");
    rsm_done <= 1'b1;
    @(posedge clk);
    rsm_done <= 1'b0;
    repeat (3) @(posedge clk);
    if (!ingress_open) fail("ingress not open after init");
    expect_reg(12'h00C, 32'h1);
    write_reg(12'h008, 32'h3);
    repeat (3) @(posedge clk);
    if (ingress_open) fail("ingress open while quiesced");
    unit_idle = 10'h3FF;
    expect_reg(12'h00C, 32'h3);
    write_reg(12'h008, 32'h1);
  endtask

  task automatic check_counters();
    logic [31:0] low;
    logic [31:0] high;
    // 700 frames of 1,500 bytes and two drop reasons at once
    for (int i = 0; i < 700; i++) begin
      @(negedge clk);
      cnt_add = '0;
      cnt_add[0*2+:2] = 2'd1;
      cnt_add[26*2+:2] = 2'd2;
      rx_bytes = 12'd1500;
    end
    @(negedge clk);
    cnt_add = '0;
    repeat (3) @(posedge clk);
    expect_reg(12'h100, 32'd700);
    expect_reg(12'h108, 32'd1050000);
    expect_reg(12'h1D0, 32'd1400);
    // carry into the high word, seen through the snapshot
    for (int i = 0; i < 4; i++) begin
      @(negedge clk);
      cnt_add = '0;
      cnt_add[1*2+:2] = 2'd0;
    end
    read_reg(12'h10C, high);
    if (high != 0) fail("counter high word before carry");
  endtask

  task automatic check_irq();
    write_reg(12'h090, 32'h3);
    @(negedge clk);
    evq_irq_set = 1'b1;
    @(negedge clk);
    evq_irq_set = 1'b0;
    repeat (2) @(posedge clk);
    if (!irq) fail("interrupt not raised");
    expect_reg(12'h08C, 32'h1);
    write_reg(12'h08C, 32'h1);
    repeat (2) @(posedge clk);
    if (irq) fail("interrupt not cleared");
    error_pulse(3'd1, 1'b1);
    repeat (2) @(posedge clk);
    if (!irq) fail("error interrupt not raised");
    expect_reg(12'h0C0, 32'h2);
    expect_reg(12'h0C4, 32'h1);
    write_reg(12'h0C0, 32'h3);
    write_reg(12'h08C, 32'h3);
    expect_reg(12'h0C0, 32'h0);
    repeat (2) @(posedge clk);
    if (irq) fail("error interrupt not cleared");
  endtask

  task automatic error_pulse(input logic [2:0] client, input bit write);
    @(negedge clk);
    err_manual        = 1'b1;
    err_manual_client = client;
    err_manual_write  = write;
    @(negedge clk);
    err_manual = 1'b0;
  endtask

  // Records of one type written since index first
  function automatic int events_of(int first, logic [7:0] kind);
    int count;
    count = 0;
    for (int index = first; index < event_type.size(); index++)
      if (event_type[index] == kind) count++;
    return count;
  endfunction

  task automatic load_and_wait(output logic [31:0] status);
    write_reg(12'h0AC, 32'h6);
    write_reg(12'h0A8, 32'h1);
    do read_reg(12'h0AC, status); while (status[0]);
    repeat (20) @(posedge clk);
  endtask

  // ==========================================================================
  // AXI error responses: registers, records and rule loads
  // ==========================================================================
  task automatic check_axi_errors();
    logic [31:0] status;
    int first;
    int dfas;
    int actions;
    int base;
    int words;
    int second_base;

    // first error only is named, until ERR_STATUS is cleared
    first = event_type.size();
    error_pulse(3'd3, 1'b0);
    error_pulse(3'd1, 1'b1);
    repeat (20) @(posedge clk);
    expect_reg(12'h0C0, 32'h3);
    expect_reg(12'h0C4, 32'h3);
    if (events_of(first, EL_EVT_AXI_ERROR) < 1) fail("no AXI_ERROR record");
    if (event_client[first] != 3'd3) fail("AXI_ERROR record names another client");

    // an error of the ring's own writes writes no record
    write_reg(12'h0C0, 32'h3);
    expect_reg(12'h0C0, 32'h0);
    first = event_type.size();
    error_pulse(3'(EL_AXI_CLIENT_EVQ), 1'b1);
    repeat (20) @(posedge clk);
    expect_reg(12'h0C0, 32'h2);
    expect_reg(12'h0C4, 32'(EL_AXI_CLIENT_EVQ));
    if (events_of(first, EL_EVT_AXI_ERROR) != 0) fail("record written for an error of the ring");
    write_reg(12'h0C0, 32'h3);
    error_pulse(3'd1, 1'b1);
    expect_reg(12'h0C4, 32'h1);
    write_reg(12'h0C0, 32'h3);

    // first load: a read error in the rule words ends it with ERROR
    $readmemh(image_file, image);
    dfas    = int'(image[0][42:40]);
    base    = int'(image[0][77:64]);
    words   = int'(image[0][94:80]);
    actions = int'(image[0][102:96]);
    image_words = 1 + dfas + actions + words;
    write_reg(12'h0A0, IMAGE_ADDR[31:0]);
    write_reg(12'h0A4, 32'(IMAGE_ADDR[39:32]));
    first = event_type.size();
    error_word = 1 + dfas + actions + words / 2;
    load_and_wait(status);
    if (status[2] !== 1'b1 || status[1] !== 1'b0) fail($sformatf("load with a read error: status %08h", status));
    if (dut.gen_valid !== 2'b00 || gen_ndfa != 6'd0) fail("generation used after a read error");
    if (events_of(first, EL_EVT_RULE_LOADED) != 0) fail("RULE_LOADED after a read error");
    if (events_of(first, EL_EVT_AXI_ERROR) != 1) fail("no AXI_ERROR record for the read error");
    expect_reg(12'h0C0, 32'h1);
    expect_reg(12'h0C4, 32'h3);
    write_reg(12'h0C0, 32'h3);

    // the same load without an error
    first = event_type.size();
    load_and_wait(status);
    if (status[1] !== 1'b1 || status[2] !== 1'b0) fail($sformatf("repeated load: status %08h", status));
    if (dut.gen_valid !== 2'b01 || cur_gen !== 1'b0) fail("generation slot after the repeated load");
    if (events_of(first, EL_EVT_RULE_LOADED) != 1) fail("no RULE_LOADED after the repeated load");
    for (int w = 0; w < words; w++) begin
      if (rule_seen[base + w] !== image[1 + dfas + actions + w]) fail($sformatf("rule word %0d", w));
    end

    // a read error in the header of the next load
    error_word = 0;
    load_and_wait(status);
    if (status[2] !== 1'b1) fail("load with a header read error not ended with ERROR");
    if (dut.gen_valid !== 2'b01 || cur_gen !== 1'b0) fail("slots changed by a header read error");

    // a second generation beside the first, with a read error in a DFA header
    second_base = ((base + words + 63) / 64) * 64;
    image[0][77:64] = 14'(second_base);
    first = event_type.size();
    error_word = 1;
    load_and_wait(status);
    if (status[2] !== 1'b1) fail("second load with a read error not ended with ERROR");
    if (dut.gen_valid !== 2'b01 || cur_gen !== 1'b0 || gen_ndfa[5:3] != 3'd0)
      fail("half-loaded second generation in use");
    if (events_of(first, EL_EVT_RULE_LOADED) != 0) fail("RULE_LOADED after a read error");
    first = event_type.size();
    load_and_wait(status);
    if (status[1] !== 1'b1 || status[2] !== 1'b0) fail($sformatf("second load: status %08h", status));
    if (dut.gen_valid !== 2'b11 || cur_gen !== 1'b1 || gen_ndfa[5:3] != 3'(dfas))
      fail("second generation not current after its load");
    if (events_of(first, EL_EVT_RULE_LOADED) != 1) fail("no RULE_LOADED after the second load");
    for (int w = 0; w < words; w++) begin
      if (rule_seen[second_base + w] !== image[1 + dfas + actions + w])
        fail($sformatf("second generation rule word %0d", w));
    end
    if (read_errors != 3) fail($sformatf("%0d read errors injected, 3 expected", read_errors));
  endtask

  task automatic check_rule_load();
    logic [31:0] status;
    int dfas;
    int actions;
    int base;
    int words;
    $readmemh(image_file, image);
    dfas    = int'(image[0][42:40]);
    base    = int'(image[0][77:64]);
    words   = int'(image[0][94:80]);
    actions = int'(image[0][102:96]);
    image_words = 1 + dfas + actions + words;
    if (dfas < 1 || dfas > 4 || words < 1) fail("image header");
    write_reg(12'h0A0, IMAGE_ADDR[31:0]);
    write_reg(12'h0A4, 32'(IMAGE_ADDR[39:32]));
    write_reg(12'h0A8, 32'h1);
    do read_reg(12'h0AC, status); while (status[0]);
    if (status[1] !== 1'b1 || status[2] !== 1'b0) fail($sformatf("load status %08h", status));
    gen_valid = dut.gen_valid;
    if (gen_valid !== 2'b01 || cur_gen !== 1'b0) fail("generation slot after the first load");
    if (gen_ndfa[2:0] != 3'(dfas)) fail("DFA count of the loaded generation");
    for (int d = 0; d < dfas; d++) begin
      if (header_seen[{1'b0, 2'(d)}] !== image[1 + d]) fail($sformatf("DFA header %0d", d));
    end
    for (int a = 0; a < actions; a++) begin
      if (action_seen[{1'b0, 6'(a)}] !== image[1 + dfas + a]) fail($sformatf("action word %0d", a));
    end
    for (int w = 0; w < words; w++) begin
      if (rule_seen[base + w] !== image[1 + dfas + actions + w]) fail($sformatf("rule word %0d", w));
    end
    // a second load goes to the other slot; the first is still current
    write_reg(12'h0A8, 32'h1);
    do read_reg(12'h0AC, status); while (status[0]);
    if (status[2]) begin
      // same rule-memory range as the generation in use: refused
      if (dut.gen_valid !== 2'b01) fail("refused load changed the slots");
    end else begin
      fail("overlapping load accepted");
    end
    // a bad magic number is refused
    image[0][31:0] = 32'h0;
    write_reg(12'h0AC, 32'h6);
    write_reg(12'h0A8, 32'h1);
    do read_reg(12'h0AC, status); while (status[0]);
    if (!status[2]) fail("bad magic accepted");
  endtask

  // ==========================================================================
  // Generation header fields
  // ==========================================================================
  // A load whose header breaks the image format ends with ERROR before any
  // word reaches el_dfa or el_act.
  task automatic refused_load(input logic [255:0] header, input string what);
    logic [31:0] status;
    logic [1:0]  slots;
    logic        current;
    int          first;
    int          rules_before;
    int          actions_before;
    image[0]       = header;
    slots          = dut.gen_valid;
    current        = cur_gen;
    first          = event_type.size();
    rules_before   = rule_writes;
    actions_before = action_writes;
    load_and_wait(status);
    if (status[2] !== 1'b1 || status[1] !== 1'b0) fail($sformatf("%s: status %08h, expected ERROR", what, status));
    if (rule_writes != rules_before || action_writes != actions_before)
      fail($sformatf("%s: %0d rule and %0d action writes", what, rule_writes - rules_before,
                     action_writes - actions_before));
    if (dut.gen_valid !== slots || cur_gen !== current) fail($sformatf("%s: slots changed", what));
    if (events_of(first, EL_EVT_RULE_LOADED) != 0) fail($sformatf("%s: RULE_LOADED written", what));
  endtask

  task automatic accepted_load(input logic [255:0] header, input string what);
    logic [31:0] status;
    int          first;
    int          dfas;
    int          actions;
    int          base;
    int          words;
    image[0] = header;
    dfas     = int'(header[42:40]);
    base     = int'(header[77:64]);
    words    = int'(header[94:80]);
    actions  = int'(header[102:96]);
    first    = event_type.size();
    load_and_wait(status);
    if (status[1] !== 1'b1 || status[2] !== 1'b0) fail($sformatf("%s: status %08h, expected DONE", what, status));
    if (events_of(first, EL_EVT_RULE_LOADED) != 1) fail($sformatf("%s: no RULE_LOADED", what));
    for (int a = 0; a < actions; a++) begin
      if (action_seen[{cur_gen, 6'(a)}] !== image[1 + dfas + a]) fail($sformatf("%s: action word %0d", what, a));
    end
    for (int w = 0; w < words; w++) begin
      if (rule_seen[base + w] !== image[1 + dfas + actions + w]) fail($sformatf("%s: rule word %0d", what, w));
    end
  endtask

  task automatic check_header_fields();
    logic [255:0] good;
    logic [255:0] bad;
    int           rules;
    int           actions;
    int           base;
    $readmemh(image_file, image);
    good    = image[0];
    rules   = int'(good[60:48]);
    actions = int'(good[102:96]);
    base    = int'(good[77:64]);
    image_words = 1 + int'(good[42:40]) + actions + int'(good[94:80]);
    if (rules < 1 || actions != (rules + 63) / 64) fail("compiler image header");
    write_reg(12'h0A0, IMAGE_ADDR[31:0]);
    write_reg(12'h0A4, 32'(IMAGE_ADDR[39:32]));

    // action count one above and one below ceil(rules / 64), no slot in use
    bad = good;
    bad[102:96] = 7'(actions + 1);
    refused_load(bad, "action count raised by one");
    bad[102:96] = 7'(actions - 1);
    refused_load(bad, "action count lowered by one");

    // rule count that needs another action word, and out of range
    bad = good;
    bad[60:48] = 13'(actions * 64 + 1);
    refused_load(bad, "rule count beyond the action words");
    bad[60:48] = 13'd0;
    bad[102:96] = 7'd0;
    refused_load(bad, "no rules");
    bad[60:48] = 13'd4097;
    bad[102:96] = 7'd65;
    refused_load(bad, "4,097 rules");

    // the image as compiled, and with the largest rule count of its words
    accepted_load(good, "compiler image");
    bad = good;
    bad[77:64] = 14'(base + 4096);
    bad[60:48] = 13'(actions * 64);
    accepted_load(bad, "largest rule count for the action words");

    // with both slots in use, a wrong count into the older slot is refused
    bad = good;
    bad[102:96] = 7'(actions + 1);
    refused_load(bad, "action count raised by one, both slots in use");
    bad = good;
    bad[60:48] = 13'(actions * 64 + 1);
    bad[102:96] = 7'(actions + 2);
    refused_load(bad, "action count raised by one with a larger rule count");
  endtask

  // ==========================================================================
  // Normal load behind a queued range
  // ==========================================================================
  // Two loads fill both slots, and a third one goes to the older slot while
  // el_tcp still reports a range of it queued. No flow is counted in either
  // slot, so only the queued range keeps the load waiting.
  task automatic check_queued_load();
    logic [31:0]  status;
    logic [255:0] header;
    int           base;
    $readmemh(image_file, image);
    header = image[0];
    base   = int'(image[0][77:64]);
    image_words = 1 + int'(image[0][42:40]) + int'(image[0][102:96]) + int'(image[0][94:80]);
    write_reg(12'h0A0, IMAGE_ADDR[31:0]);
    write_reg(12'h0A4, 32'(IMAGE_ADDR[39:32]));
    load_and_wait(status);
    if (status[1] !== 1'b1 || status[2] !== 1'b0) fail($sformatf("first load status %08h", status));
    image[0][77:64] = 14'(base + 4096);
    load_and_wait(status);
    if (status[1] !== 1'b1 || status[2] !== 1'b0) fail($sformatf("second load status %08h", status));
    if (dut.gen_valid !== 2'b11 || cur_gen !== 1'b1) fail("slots after the second load");

    image[0]   = header;
    tcp_queued = 2'b01;
    write_reg(12'h0AC, 32'h6);
    write_reg(12'h0A8, 32'h1);
    repeat (30000) @(posedge clk);
    read_reg(12'h0AC, status);
    if (status[0] !== 1'b1 || status[1] !== 1'b0)
      fail($sformatf("load with a queued range of its slot: status %08h, expected BUSY", status));
    if (cur_gen !== 1'b1) fail("current slot changed while a range of the old slot was queued");

    tcp_queued = 2'b00;
    do read_reg(12'h0AC, status); while (status[0]);
    if (status[1] !== 1'b1 || status[2] !== 1'b0) fail($sformatf("third load status %08h", status));
    if (cur_gen !== 1'b0) fail("third load did not go into the freed slot");
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    rst_n         = 1'b0;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;
    pstrb         = '0;
    evq_irq_set   = 1'b0;
    err_manual    = 1'b0;
    err_manual_client = 3'd0;
    err_manual_write  = 1'b0;
    error_word    = -1;
    if (!$value$plusargs("image=%s", image_file)) image_file = "build/csr/rules/image.hex";
    rresp         = 2'b00;
    ftbl_done     = 1'b0;
    rsm_done      = 1'b0;
    cnt_add       = '0;
    rx_bytes      = '0;
    unit_idle     = '0;
    tcp_queued    = 2'b00;
    rule_writes   = 0;
    action_writes = 0;
    cycle         = 0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    check_reset_values();
    check_access_rules();
    check_init();
    check_counters();
    check_irq();
    if ($test$plusargs("axi_errors")) begin
      check_axi_errors();
      if (errors == 0) $display("PASS tb_el_csr: AXI error responses and rule loads with read errors");
      else $fatal(1);
      $finish;
    end
    if ($test$plusargs("header_checks")) begin
      check_header_fields();
      if (errors == 0) $display("PASS tb_el_csr: rule loads with wrong header fields refused");
      else $fatal(1);
      $finish;
    end
    if ($test$plusargs("queued")) begin
      check_queued_load();
      if (errors == 0) $display("PASS tb_el_csr: normal load waits for a queued range of its slot");
      else $fatal(1);
      $finish;
    end
    check_rule_load();
    if (errors == 0) $display("PASS tb_el_csr: registers, init, counters, interrupt and rule load");
    else $fatal(1);
    $finish;
  end

endmodule
