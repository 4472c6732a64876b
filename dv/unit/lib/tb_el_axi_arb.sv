// ============================================================================
// tb_el_axi_arb.sv : el_axi_arb unit test with four clients
// ============================================================================

module tb_el_axi_arb
  import el_lib_tb_pkg::*;
;

  localparam int CLIENTS = 4;
  localparam int CYCLE_LIMIT = 60000;
  localparam int IDLE_LIMIT = 4000;

  logic                              clk;
  // Checkers sample the asynchronous reset in disable iff
  /* verilator lint_off SYNCASYNCNET */
  logic                              rst_n;
  /* verilator lint_on SYNCASYNCNET */
  int                                cycle;
  int                                activity_percent;
  int                                client_ready_percent;
  int                                memory_ready_percent;
  int                                address_ready_percent;

  // Client side
  logic [               CLIENTS-1:0] c_awvalid;
  logic [               CLIENTS-1:0] c_awready;
  logic [             CLIENTS*5-1:0] c_awtag;
  logic [            CLIENTS*40-1:0] c_awaddr;
  logic [             CLIENTS*8-1:0] c_awlen;
  logic [               CLIENTS-1:0] c_wvalid;
  logic [               CLIENTS-1:0] c_wready;
  logic [CLIENTS*AXI_DATA_WIDTH-1:0] c_wdata;
  logic [CLIENTS*AXI_DATA_WIDTH/8-1:0] c_wstrb;
  logic [               CLIENTS-1:0] c_wlast;
  logic [               CLIENTS-1:0] c_bvalid;
  logic [               CLIENTS-1:0] c_bready;
  logic [             CLIENTS*5-1:0] c_btag;
  logic [             CLIENTS*2-1:0] c_bresp;
  logic [               CLIENTS-1:0] c_arvalid;
  logic [               CLIENTS-1:0] c_arready;
  logic [             CLIENTS*5-1:0] c_artag;
  logic [            CLIENTS*40-1:0] c_araddr;
  logic [             CLIENTS*8-1:0] c_arlen;
  logic [               CLIENTS-1:0] c_rvalid;
  logic [               CLIENTS-1:0] c_rready;
  logic [             CLIENTS*5-1:0] c_rtag;
  logic [CLIENTS*AXI_DATA_WIDTH-1:0] c_rdata;
  logic [             CLIENTS*2-1:0] c_rresp;
  logic [               CLIENTS-1:0] c_rlast;
  logic                              err_valid;
  logic [                       2:0] err_client;
  logic                              err_write;

  // Master side
  logic                              m_awvalid;
  logic                              m_awready;
  logic [                       7:0] m_awid;
  logic [                      39:0] m_awaddr;
  logic [                       7:0] m_awlen;
  logic [                       2:0] m_awsize;
  logic [                       1:0] m_awburst;
  logic                              m_wvalid;
  logic                              m_wready;
  logic [        AXI_DATA_WIDTH-1:0] m_wdata;
  logic [      AXI_DATA_WIDTH/8-1:0] m_wstrb;
  logic                              m_wlast;
  logic                              m_bvalid;
  logic                              m_bready;
  logic [                       7:0] m_bid;
  logic [                       1:0] m_bresp;
  logic                              m_arvalid;
  logic                              m_arready;
  logic [                       7:0] m_arid;
  logic [                      39:0] m_araddr;
  logic [                       7:0] m_arlen;
  logic [                       2:0] m_arsize;
  logic [                       1:0] m_arburst;
  logic                              m_rvalid;
  logic                              m_rready;
  logic [                       7:0] m_rid;
  logic [        AXI_DATA_WIDTH-1:0] m_rdata;
  logic [                       1:0] m_rresp;
  logic                              m_rlast;

  int                                write_total           [CLIENTS];
  int                                read_total            [CLIENTS];
  int                                idle_cycles           [CLIENTS];
  int                                interleave_total;

  always #1 clk = ~clk;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  el_axi_arb #(
      .CLIENTS(CLIENTS)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .c_awvalid (c_awvalid),
      .c_awready (c_awready),
      .c_awtag   (c_awtag),
      .c_awaddr  (c_awaddr),
      .c_awlen   (c_awlen),
      .c_wvalid  (c_wvalid),
      .c_wready  (c_wready),
      .c_wdata   (c_wdata),
      .c_wstrb   (c_wstrb),
      .c_wlast   (c_wlast),
      .c_bvalid  (c_bvalid),
      .c_bready  (c_bready),
      .c_btag    (c_btag),
      .c_bresp   (c_bresp),
      .c_arvalid (c_arvalid),
      .c_arready (c_arready),
      .c_artag   (c_artag),
      .c_araddr  (c_araddr),
      .c_arlen   (c_arlen),
      .c_rvalid  (c_rvalid),
      .c_rready  (c_rready),
      .c_rtag    (c_rtag),
      .c_rdata   (c_rdata),
      .c_rresp   (c_rresp),
      .c_rlast   (c_rlast),
      .err_valid (err_valid),
      .err_client(err_client),
      .err_write (err_write),
      .m_awvalid (m_awvalid),
      .m_awready (m_awready),
      .m_awid    (m_awid),
      .m_awaddr  (m_awaddr),
      .m_awlen   (m_awlen),
      .m_awsize  (m_awsize),
      .m_awburst (m_awburst),
      .m_wvalid  (m_wvalid),
      .m_wready  (m_wready),
      .m_wdata   (m_wdata),
      .m_wstrb   (m_wstrb),
      .m_wlast   (m_wlast),
      .m_bvalid  (m_bvalid),
      .m_bready  (m_bready),
      .m_bid     (m_bid),
      .m_bresp   (m_bresp),
      .m_arvalid (m_arvalid),
      .m_arready (m_arready),
      .m_arid    (m_arid),
      .m_araddr  (m_araddr),
      .m_arlen   (m_arlen),
      .m_arsize  (m_arsize),
      .m_arburst (m_arburst),
      .m_rvalid  (m_rvalid),
      .m_rready  (m_rready),
      .m_rid     (m_rid),
      .m_rdata   (m_rdata),
      .m_rresp   (m_rresp),
      .m_rlast   (m_rlast)
  );

  // Strobes are a function of the data, so the master side shows whether
  // each strobe left with its own beat.
  function automatic logic [AXI_DATA_WIDTH/8-1:0] strobe_of(input logic [AXI_DATA_WIDTH-1:0] data);
    logic [AXI_DATA_WIDTH/8-1:0] folded = '0;
    for (int part = 0; part < 8; part++) folded ^= data[part*AXI_DATA_WIDTH/8+:AXI_DATA_WIDTH/8];
    return folded | 1;
  endfunction

  for (genvar client = 0; client < CLIENTS; client++) begin : g_strobe
    assign c_wstrb[client*AXI_DATA_WIDTH/8+:AXI_DATA_WIDTH/8] =
        strobe_of(c_wdata[client*AXI_DATA_WIDTH+:AXI_DATA_WIDTH]);
  end

  assert property (@(posedge clk) disable iff (!rst_n) m_wvalid |-> m_wstrb == strobe_of(m_wdata))
  else $fatal(1, "FAIL axi_arb: write strobe not carried with its beat");

  el_axi_chk #(
      .STROBE_CLIENT(-1)
  ) u_axi_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(m_awvalid),
      .awready(m_awready),
      .awid   (m_awid),
      .awaddr (m_awaddr),
      .awlen  (m_awlen),
      .awsize (m_awsize),
      .awburst(m_awburst),
      .wvalid (m_wvalid),
      .wready (m_wready),
      .wdata  (m_wdata),
      .wstrb  (m_wstrb),
      .wlast  (m_wlast),
      .bvalid (m_bvalid),
      .bready (m_bready),
      .bid    (m_bid),
      .bresp  (m_bresp),
      .arvalid(m_arvalid),
      .arready(m_arready),
      .arid   (m_arid),
      .araddr (m_araddr),
      .arlen  (m_arlen),
      .arsize (m_arsize),
      .arburst(m_arburst),
      .rvalid (m_rvalid),
      .rready (m_rready),
      .rid    (m_rid),
      .rdata  (m_rdata),
      .rresp  (m_rresp),
      .rlast  (m_rlast)
  );

  // ==========================================================================
  // Clients and their response checkers
  // ==========================================================================
  for (genvar client = 0; client < CLIENTS; client++) begin : g_client
    tb_el_axi_client #(
        .CLIENT(client),
        .SEED  (1000 + 17 * client)
    ) u_client (
        .clk             (clk),
        .rst_n           (rst_n),
        .activity_percent(activity_percent),
        .ready_percent   (client_ready_percent),
        .awvalid         (c_awvalid[client]),
        .awready         (c_awready[client]),
        .awtag           (c_awtag[client*5+:5]),
        .awaddr          (c_awaddr[client*40+:40]),
        .awlen           (c_awlen[client*8+:8]),
        .wvalid          (c_wvalid[client]),
        .wready          (c_wready[client]),
        .wdata           (c_wdata[client*AXI_DATA_WIDTH+:AXI_DATA_WIDTH]),
        .wlast           (c_wlast[client]),
        .bvalid          (c_bvalid[client]),
        .bready          (c_bready[client]),
        .btag            (c_btag[client*5+:5]),
        .bresp           (c_bresp[client*2+:2]),
        .arvalid         (c_arvalid[client]),
        .arready         (c_arready[client]),
        .artag           (c_artag[client*5+:5]),
        .araddr          (c_araddr[client*40+:40]),
        .arlen           (c_arlen[client*8+:8]),
        .rvalid          (c_rvalid[client]),
        .rready          (c_rready[client]),
        .rtag            (c_rtag[client*5+:5]),
        .rdata           (c_rdata[client*AXI_DATA_WIDTH+:AXI_DATA_WIDTH]),
        .rresp           (c_rresp[client*2+:2]),
        .rlast           (c_rlast[client]),
        .write_total     (write_total[client]),
        .read_total      (read_total[client]),
        .idle_cycles     (idle_cycles[client])
    );

    el_hs_chk #(
        .WIDTH(7)
    ) u_b_chk (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (c_bvalid[client]),
        .ready  (c_bready[client]),
        .payload({c_btag[client*5+:5], c_bresp[client*2+:2]})
    );

    el_hs_chk #(
        .WIDTH(AXI_DATA_WIDTH + 8)
    ) u_r_chk (
        .clk(clk),
        .rst_n(rst_n),
        .valid(c_rvalid[client]),
        .ready(c_rready[client]),
        .payload({
          c_rtag[client*5+:5],
          c_rdata[client*AXI_DATA_WIDTH+:AXI_DATA_WIDTH],
          c_rresp[client*2+:2],
          c_rlast[client]
        })
    );
  end

  tb_el_axi_memory #(
      .SEED(77)
  ) u_memory (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ready_percent        (memory_ready_percent),
      .address_ready_percent(address_ready_percent),
      .awvalid              (m_awvalid),
      .awready              (m_awready),
      .awid                 (m_awid),
      .awaddr               (m_awaddr),
      .awlen                (m_awlen),
      .wvalid               (m_wvalid),
      .wready               (m_wready),
      .wdata                (m_wdata),
      .wlast                (m_wlast),
      .bvalid               (m_bvalid),
      .bready               (m_bready),
      .bid                  (m_bid),
      .bresp                (m_bresp),
      .arvalid              (m_arvalid),
      .arready              (m_arready),
      .arid                 (m_arid),
      .araddr               (m_araddr),
      .arlen                (m_arlen),
      .rvalid               (m_rvalid),
      .rready               (m_rready),
      .rid                  (m_rid),
      .rdata                (m_rdata),
      .rresp                (m_rresp),
      .rlast                (m_rlast),
      .interleave_total     (interleave_total)
  );

  // ==========================================================================
  // Watchdogs and checks
  // ==========================================================================
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) $fatal(1, "FAIL axi_arb: watchdog at cycle %0d", cycle);
    foreach (idle_cycles[client]) begin
      if (idle_cycles[client] > IDLE_LIMIT)
        $fatal(
            1,
            "FAIL axi_arb: client %0d made no progress for %0d cycles",
            client,
            idle_cycles[client]
        );
    end
    if (rst_n && err_valid)
      $fatal(
          1,
          "FAIL axi_arb: error report for client %0d write %0b without an error response",
          err_client,
          err_write
      );
    if (!rst_n && cycle > 0 && (c_awready != '0 || c_wready != '0 || c_arready != '0 || m_awvalid ||
                   m_wvalid || m_arvalid || m_bready || m_rready || c_bvalid != '0 ||
                   c_rvalid != '0))
      $fatal(1, "FAIL axi_arb: handshake open in reset");
  end

  task automatic run_phase(input int activity, input int client_ready, input int memory_ready,
                           input int cycles, input int address_ready = memory_ready);
    activity_percent      = activity;
    client_ready_percent  = client_ready;
    memory_ready_percent  = memory_ready;
    address_ready_percent = address_ready;
    repeat (cycles) @(posedge clk);
  endtask

  initial begin
    clk                   = 1'b0;
    rst_n                 = 1'b0;
    cycle                 = 0;
    activity_percent      = 0;
    client_ready_percent  = 100;
    memory_ready_percent  = 100;
    address_ready_percent = 100;
  end

  initial begin
    int write_sum;
    int read_sum;

    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;
    run_phase(60, 100, 100, 3000);
    run_phase(60, 40, 90, 3000);
    run_phase(90, 90, 30, 3000);
    run_phase(30, 20, 60, 3000);

    // Write address held back behind its data
    run_phase(5, 100, 100, 3000, 10);

    // Reset under traffic
    #0.5 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;
    run_phase(80, 70, 70, 6000);
    run_phase(0, 100, 100, 600);

    write_sum = 0;
    read_sum  = 0;
    foreach (write_total[client]) begin
      if (write_total[client] < 150 || read_total[client] < 150)
        $fatal(
            1,
            "FAIL axi_arb: client %0d completed %0d writes and %0d reads",
            client,
            write_total[client],
            read_total[client]
        );
      write_sum += write_total[client];
      read_sum += read_total[client];
    end
    if (interleave_total == 0) $fatal(1, "FAIL axi_arb: no interleaved read data seen");
    $display("PASS tb_el_axi_arb: %0d cycles, %0d writes, %0d reads, %0d interleaved beats", cycle,
             write_sum, read_sum, interleave_total);
    $finish;
  end

endmodule
