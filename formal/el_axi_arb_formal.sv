// ============================================================================
// el_axi_arb_formal.sv : proof harness for el_axi_arb
// ============================================================================

module el_axi_arb_formal #(
    parameter int CLIENTS      = 3,
    parameter int ADDR_WIDTH   = 2,
    parameter int DATA_WIDTH   = 8,
    parameter int TAG_WIDTH    = 1,
    parameter int CLIENT_WIDTH = 2,
    parameter int LEN_WIDTH    = 1,
    parameter int ORDER_DEPTH  = 3
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [               CLIENTS-1:0] c_awvalid,
    input logic [     CLIENTS*TAG_WIDTH-1:0] c_awtag,
    input logic [    CLIENTS*ADDR_WIDTH-1:0] c_awaddr,
    input logic [     CLIENTS*LEN_WIDTH-1:0] c_awlen,
    input logic [               CLIENTS-1:0] c_wvalid,
    input logic [    CLIENTS*DATA_WIDTH-1:0] c_wdata,
    input logic [               CLIENTS-1:0] c_wlast,
    input logic [               CLIENTS-1:0] c_bready,
    input logic [               CLIENTS-1:0] c_arvalid,
    input logic [     CLIENTS*TAG_WIDTH-1:0] c_artag,
    input logic [    CLIENTS*ADDR_WIDTH-1:0] c_araddr,
    input logic [     CLIENTS*LEN_WIDTH-1:0] c_arlen,
    input logic [               CLIENTS-1:0] c_rready,
    input logic                              m_awready,
    input logic                              m_wready,
    input logic                              m_bvalid,
    input logic [CLIENT_WIDTH+TAG_WIDTH-1:0] m_bid,
    input logic [                       1:0] m_bresp,
    input logic                              m_arready,
    input logic                              m_rvalid,
    input logic [CLIENT_WIDTH+TAG_WIDTH-1:0] m_rid,
    input logic [            DATA_WIDTH-1:0] m_rdata,
    input logic [                       1:0] m_rresp,
    input logic                              m_rlast
);

  localparam int ID_WIDTH = CLIENT_WIDTH + TAG_WIDTH;

  logic [           CLIENTS-1:0] c_awready;
  logic [           CLIENTS-1:0] c_wready;
  logic [           CLIENTS-1:0] c_bvalid;
  logic [ CLIENTS*TAG_WIDTH-1:0] c_btag;
  logic [         CLIENTS*2-1:0] c_bresp;
  logic [           CLIENTS-1:0] c_arready;
  logic [           CLIENTS-1:0] c_rvalid;
  logic [ CLIENTS*TAG_WIDTH-1:0] c_rtag;
  logic [CLIENTS*DATA_WIDTH-1:0] c_rdata;
  logic [         CLIENTS*2-1:0] c_rresp;
  logic [           CLIENTS-1:0] c_rlast;
  logic                          err_valid;
  logic [      CLIENT_WIDTH-1:0] err_client;
  logic                          err_write;
  logic                          m_awvalid;
  logic [          ID_WIDTH-1:0] m_awid;
  logic [        ADDR_WIDTH-1:0] m_awaddr;
  logic [         LEN_WIDTH-1:0] m_awlen;
  logic [                   2:0] m_awsize;
  logic [                   1:0] m_awburst;
  logic                          m_wvalid;
  logic [        DATA_WIDTH-1:0] m_wdata;
  logic [      DATA_WIDTH/8-1:0] m_wstrb;
  logic                          m_wlast;
  logic                          m_bready;
  logic                          m_arvalid;
  logic [          ID_WIDTH-1:0] m_arid;
  logic [        ADDR_WIDTH-1:0] m_araddr;
  logic [         LEN_WIDTH-1:0] m_arlen;
  logic [                   2:0] m_arsize;
  logic [                   1:0] m_arburst;
  logic                          m_rready;

  // Reset in the first cycle
  logic                          formal_started = 1'b0;
  always_ff @(posedge clk) formal_started <= 1'b1;
  always_comb if (!formal_started) assume (!rst_n);

  // Each strobe is the parity of its beat, so the master side shows whether
  // it left with its own beat.
  logic [CLIENTS*DATA_WIDTH/8-1:0] c_wstrb;

  for (genvar client = 0; client < CLIENTS; client++) begin : g_strobe
    assign c_wstrb[client*DATA_WIDTH/8+:DATA_WIDTH/8] = {
      (DATA_WIDTH / 8) {^c_wdata[client*DATA_WIDTH+:DATA_WIDTH]}
    };
  end

  always_comb if (rst_n && m_wvalid) assert (m_wstrb == {(DATA_WIDTH / 8) {^m_wdata}});

  // Responses carry the ID of a client port
  always_comb assume (int'(m_bid[ID_WIDTH-1:TAG_WIDTH]) < CLIENTS);
  always_comb assume (int'(m_rid[ID_WIDTH-1:TAG_WIDTH]) < CLIENTS);

  el_axi_arb #(
      .CLIENTS     (CLIENTS),
      .ADDR_WIDTH  (ADDR_WIDTH),
      .DATA_WIDTH  (DATA_WIDTH),
      .TAG_WIDTH   (TAG_WIDTH),
      .CLIENT_WIDTH(CLIENT_WIDTH),
      .LEN_WIDTH   (LEN_WIDTH),
      .ORDER_DEPTH (ORDER_DEPTH)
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

  el_axi_order_chk #(
      .CLIENTS     (CLIENTS),
      .ADDR_WIDTH  (ADDR_WIDTH),
      .DATA_WIDTH  (DATA_WIDTH),
      .TAG_WIDTH   (TAG_WIDTH),
      .CLIENT_WIDTH(CLIENT_WIDTH),
      .LEN_WIDTH   (LEN_WIDTH),
      .ORDER_DEPTH (ORDER_DEPTH)
  ) u_chk (
      .clk      (clk),
      .rst_n    (rst_n),
      .c_awvalid(c_awvalid),
      .c_awready(c_awready),
      .c_awtag  (c_awtag),
      .c_awaddr (c_awaddr),
      .c_awlen  (c_awlen),
      .c_wvalid (c_wvalid),
      .c_wready (c_wready),
      .c_wdata  (c_wdata),
      .c_wlast  (c_wlast),
      .c_bvalid (c_bvalid),
      .c_bready (c_bready),
      .c_btag   (c_btag),
      .c_bresp  (c_bresp),
      .c_rvalid (c_rvalid),
      .c_rready (c_rready),
      .c_rtag   (c_rtag),
      .c_rdata  (c_rdata),
      .c_rresp  (c_rresp),
      .c_rlast  (c_rlast),
      .m_awvalid(m_awvalid),
      .m_awready(m_awready),
      .m_awid   (m_awid),
      .m_awaddr (m_awaddr),
      .m_awlen  (m_awlen),
      .m_wvalid (m_wvalid),
      .m_wready (m_wready),
      .m_wdata  (m_wdata),
      .m_wlast  (m_wlast),
      .m_bvalid (m_bvalid),
      .m_bready (m_bready),
      .m_bid    (m_bid),
      .m_bresp  (m_bresp),
      .m_rvalid (m_rvalid),
      .m_rready (m_rready),
      .m_rid    (m_rid),
      .m_rdata  (m_rdata),
      .m_rresp  (m_rresp),
      .m_rlast  (m_rlast)
  );

endmodule
