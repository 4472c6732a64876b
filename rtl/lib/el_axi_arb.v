// ============================================================================
// el_axi_arb.v : AXI4 client merge onto one master port
// ============================================================================

`include "el_defs.vh"

module el_axi_arb #(
    parameter integer CLIENTS      = 4,
    parameter integer ADDR_WIDTH   = 40,
    parameter integer DATA_WIDTH   = 256,
    parameter integer TAG_WIDTH    = 5,
    parameter integer CLIENT_WIDTH = 3,
    parameter integer LEN_WIDTH    = 8,
    parameter integer ORDER_DEPTH  = 8
) (
    input  wire                              clk,
    input  wire                              rst_n,
    // Client write address
    input  wire [               CLIENTS-1:0] c_awvalid,
    output wire [               CLIENTS-1:0] c_awready,
    input  wire [     CLIENTS*TAG_WIDTH-1:0] c_awtag,
    input  wire [    CLIENTS*ADDR_WIDTH-1:0] c_awaddr,
    input  wire [     CLIENTS*LEN_WIDTH-1:0] c_awlen,
    // Client write data
    input  wire [               CLIENTS-1:0] c_wvalid,
    output wire [               CLIENTS-1:0] c_wready,
    input  wire [    CLIENTS*DATA_WIDTH-1:0] c_wdata,
    input  wire [  CLIENTS*DATA_WIDTH/8-1:0] c_wstrb,
    input  wire [               CLIENTS-1:0] c_wlast,
    // Client write response
    output wire [               CLIENTS-1:0] c_bvalid,
    input  wire [               CLIENTS-1:0] c_bready,
    output wire [     CLIENTS*TAG_WIDTH-1:0] c_btag,
    output wire [             CLIENTS*2-1:0] c_bresp,
    // Client read address
    input  wire [               CLIENTS-1:0] c_arvalid,
    output wire [               CLIENTS-1:0] c_arready,
    input  wire [     CLIENTS*TAG_WIDTH-1:0] c_artag,
    input  wire [    CLIENTS*ADDR_WIDTH-1:0] c_araddr,
    input  wire [     CLIENTS*LEN_WIDTH-1:0] c_arlen,
    // Client read data
    output wire [               CLIENTS-1:0] c_rvalid,
    input  wire [               CLIENTS-1:0] c_rready,
    output wire [     CLIENTS*TAG_WIDTH-1:0] c_rtag,
    output wire [    CLIENTS*DATA_WIDTH-1:0] c_rdata,
    output wire [             CLIENTS*2-1:0] c_rresp,
    output wire [               CLIENTS-1:0] c_rlast,
    // Error report
    output wire                              err_valid,
    output wire [          CLIENT_WIDTH-1:0] err_client,
    output wire                              err_write,
    // Master write address
    output wire                              m_awvalid,
    input  wire                              m_awready,
    output wire [CLIENT_WIDTH+TAG_WIDTH-1:0] m_awid,
    output wire [            ADDR_WIDTH-1:0] m_awaddr,
    output wire [             LEN_WIDTH-1:0] m_awlen,
    output wire [                       2:0] m_awsize,
    output wire [                       1:0] m_awburst,
    // Master write data
    output wire                              m_wvalid,
    input  wire                              m_wready,
    output wire [            DATA_WIDTH-1:0] m_wdata,
    output wire [          DATA_WIDTH/8-1:0] m_wstrb,
    output wire                              m_wlast,
    // Master write response
    input  wire                              m_bvalid,
    output wire                              m_bready,
    input  wire [CLIENT_WIDTH+TAG_WIDTH-1:0] m_bid,
    input  wire [                       1:0] m_bresp,
    // Master read address
    output wire                              m_arvalid,
    input  wire                              m_arready,
    output wire [CLIENT_WIDTH+TAG_WIDTH-1:0] m_arid,
    output wire [            ADDR_WIDTH-1:0] m_araddr,
    output wire [             LEN_WIDTH-1:0] m_arlen,
    output wire [                       2:0] m_arsize,
    output wire [                       1:0] m_arburst,
    // Master read data
    input  wire                              m_rvalid,
    output wire                              m_rready,
    input  wire [CLIENT_WIDTH+TAG_WIDTH-1:0] m_rid,
    input  wire [            DATA_WIDTH-1:0] m_rdata,
    input  wire [                       1:0] m_rresp,
    input  wire                              m_rlast
);

  // ==========================================================================
  // Sizes and constants
  // ==========================================================================
  localparam integer ID_WIDTH = CLIENT_WIDTH + TAG_WIDTH;
  localparam integer ADDRESS_WIDTH = ID_WIDTH + ADDR_WIDTH + LEN_WIDTH;
  localparam integer STRB_WIDTH = DATA_WIDTH / 8;
  localparam integer WRITE_WIDTH = DATA_WIDTH + STRB_WIDTH + 1;
  localparam integer RESPONSE_WIDTH = ID_WIDTH + 2;
  localparam integer READ_WIDTH = ID_WIDTH + DATA_WIDTH + 2 + 1;
  localparam integer ORDER_COUNT_WIDTH = $clog2(ORDER_DEPTH + 1);

  // Occupancy, unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(EL_AXI_SLICE_DEPTH+1)-1:0] axi_aw_slice_count;
  wire [$clog2(ORDER_DEPTH+1)-1:0] axi_order_count;
  wire [$clog2(EL_AXI_SLICE_DEPTH+1)-1:0] axi_w_slice_count;
  wire [$clog2(EL_AXI_SLICE_DEPTH+1)-1:0] axi_ar_slice_count;
  wire [$clog2(EL_AXI_SLICE_DEPTH+1)-1:0] axi_b_slice_count;
  wire [$clog2(EL_AXI_SLICE_DEPTH+1)-1:0] axi_r_slice_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Write address arbitration
  // ==========================================================================
  wire [CLIENTS-1:0] axi_aw_grant;
  wire axi_aw_slice_ready;
  wire axi_order_ready;
  wire axi_aw_open = axi_aw_slice_ready && axi_order_ready;
  wire axi_aw_take = (|(axi_aw_grant & c_awvalid)) && axi_aw_open;
  reg [CLIENT_WIDTH-1:0] axi_aw_client;
  reg [ADDRESS_WIDTH-1:0] axi_aw_payload;

  el_rr_arb #(
      .N(CLIENTS)
  ) u_aw_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (c_awvalid),
      .grant (axi_aw_grant),
      .accept(axi_aw_take)
  );

  integer aw_index;
  always @(*) begin
    axi_aw_client  = {CLIENT_WIDTH{1'b0}};
    axi_aw_payload = {ADDRESS_WIDTH{1'b0}};
    for (aw_index = 0; aw_index < CLIENTS; aw_index = aw_index + 1) begin
      if (axi_aw_grant[aw_index]) begin
        axi_aw_client = aw_index[CLIENT_WIDTH-1:0];
        axi_aw_payload = {
          aw_index[CLIENT_WIDTH-1:0],
          c_awtag[aw_index*TAG_WIDTH+:TAG_WIDTH],
          c_awaddr[aw_index*ADDR_WIDTH+:ADDR_WIDTH],
          c_awlen[aw_index*LEN_WIDTH+:LEN_WIDTH]
        };
      end
    end
  end

  assign c_awready = axi_aw_grant & {CLIENTS{axi_aw_open}};

  // Write address slice
  wire                     axi_aw_out_valid;
  wire [ADDRESS_WIDTH-1:0] axi_aw_out_payload;
  wire                     axi_aw_issue = axi_aw_out_valid && m_awready;

  el_fifo #(
      .WIDTH(ADDRESS_WIDTH),
      .DEPTH(EL_AXI_SLICE_DEPTH)
  ) u_aw_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (axi_aw_take),
      .in_ready (axi_aw_slice_ready),
      .in_data  (axi_aw_payload),
      .out_valid(axi_aw_out_valid),
      .out_ready(m_awready),
      .out_data (axi_aw_out_payload),
      .count    (axi_aw_slice_count)
  );

  assign m_awvalid = axi_aw_out_valid;
  assign {m_awid, m_awaddr, m_awlen} = axi_aw_out_payload;
  assign m_awsize = EL_AXI_SIZE_32B;
  assign m_awburst = EL_AXI_BURST_INCR;

  // ==========================================================================
  // Write data order
  // ==========================================================================
  wire                    axi_order_valid;
  wire [CLIENT_WIDTH-1:0] axi_order_client;
  wire                    axi_w_slice_ready;
  wire [     CLIENTS-1:0] axi_w_select;
  wire                    axi_w_take;
  wire                    axi_w_take_last;
  reg  [ WRITE_WIDTH-1:0] axi_w_payload;

  el_fifo #(
      .WIDTH(CLIENT_WIDTH),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (axi_aw_take),
      .in_ready (axi_order_ready),
      .in_data  (axi_aw_client),
      .out_valid(axi_order_valid),
      .out_ready(axi_w_take_last),
      .out_data (axi_order_client),
      .count    (axi_order_count)
  );

  genvar client_index;
  generate
    for (
        client_index = 0; client_index < CLIENTS; client_index = client_index + 1
    ) begin : g_w_select
      assign axi_w_select[client_index] = axi_order_valid && (axi_order_client == client_index);
    end
  endgenerate

  assign c_wready = axi_w_select & {CLIENTS{axi_w_slice_ready}};
  assign axi_w_take = |(c_wvalid & c_wready);
  assign axi_w_take_last = |(c_wvalid & c_wready & c_wlast);

  integer w_index;
  always @(*) begin
    axi_w_payload = {WRITE_WIDTH{1'b0}};
    for (w_index = 0; w_index < CLIENTS; w_index = w_index + 1) begin
      if (axi_w_select[w_index]) begin
        axi_w_payload = {
          c_wdata[w_index*DATA_WIDTH+:DATA_WIDTH],
          c_wstrb[w_index*STRB_WIDTH+:STRB_WIDTH],
          c_wlast[w_index]
        };
      end
    end
  end

  // Write data slice
  wire                   axi_w_out_valid;
  wire [WRITE_WIDTH-1:0] axi_w_out_payload;
  wire                   axi_w_out_last = axi_w_out_payload[0];
  wire                   axi_w_release;

  el_fifo #(
      .WIDTH(WRITE_WIDTH),
      .DEPTH(EL_AXI_SLICE_DEPTH)
  ) u_w_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (axi_w_take),
      .in_ready (axi_w_slice_ready),
      .in_data  (axi_w_payload),
      .out_valid(axi_w_out_valid),
      .out_ready(m_wready && axi_w_release),
      .out_data (axi_w_out_payload),
      .count    (axi_w_slice_count)
  );

  // Bursts whose address has left ahead of their data
  reg  [ORDER_COUNT_WIDTH-1:0] axi_aw_ahead;
  wire                         axi_w_issue_last = m_wvalid && m_wready && axi_w_out_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_aw_ahead <= {ORDER_COUNT_WIDTH{1'b0}};
    end else if (axi_aw_issue && !axi_w_issue_last) begin
      axi_aw_ahead <= axi_aw_ahead + 1'b1;
    end else if (!axi_aw_issue && axi_w_issue_last) begin
      axi_aw_ahead <= axi_aw_ahead - 1'b1;
    end
  end

  assign axi_w_release = (axi_aw_ahead != {ORDER_COUNT_WIDTH{1'b0}});
  assign m_wvalid = axi_w_out_valid && axi_w_release;
  assign {m_wdata, m_wstrb, m_wlast} = axi_w_out_payload;

  // ==========================================================================
  // Read address arbitration
  // ==========================================================================
  wire [      CLIENTS-1:0] axi_ar_grant;
  wire                     axi_ar_slice_ready;
  wire                     axi_ar_take = (|(axi_ar_grant & c_arvalid)) && axi_ar_slice_ready;
  reg  [ADDRESS_WIDTH-1:0] axi_ar_payload;

  el_rr_arb #(
      .N(CLIENTS)
  ) u_ar_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (c_arvalid),
      .grant (axi_ar_grant),
      .accept(axi_ar_take)
  );

  integer ar_index;
  always @(*) begin
    axi_ar_payload = {ADDRESS_WIDTH{1'b0}};
    for (ar_index = 0; ar_index < CLIENTS; ar_index = ar_index + 1) begin
      if (axi_ar_grant[ar_index]) begin
        axi_ar_payload = {
          ar_index[CLIENT_WIDTH-1:0],
          c_artag[ar_index*TAG_WIDTH+:TAG_WIDTH],
          c_araddr[ar_index*ADDR_WIDTH+:ADDR_WIDTH],
          c_arlen[ar_index*LEN_WIDTH+:LEN_WIDTH]
        };
      end
    end
  end

  assign c_arready = axi_ar_grant & {CLIENTS{axi_ar_slice_ready}};

  // Read address slice
  wire                     axi_ar_out_valid;
  wire [ADDRESS_WIDTH-1:0] axi_ar_out_payload;

  el_fifo #(
      .WIDTH(ADDRESS_WIDTH),
      .DEPTH(EL_AXI_SLICE_DEPTH)
  ) u_ar_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (axi_ar_take),
      .in_ready (axi_ar_slice_ready),
      .in_data  (axi_ar_payload),
      .out_valid(axi_ar_out_valid),
      .out_ready(m_arready),
      .out_data (axi_ar_out_payload),
      .count    (axi_ar_slice_count)
  );

  assign m_arvalid = axi_ar_out_valid;
  assign {m_arid, m_araddr, m_arlen} = axi_ar_out_payload;
  assign m_arsize = EL_AXI_SIZE_32B;
  assign m_arburst = EL_AXI_BURST_INCR;

  // ==========================================================================
  // Write response routing
  // ==========================================================================
  wire                      axi_b_out_valid;
  wire [RESPONSE_WIDTH-1:0] axi_b_out_payload;
  wire [      ID_WIDTH-1:0] axi_b_out_id = axi_b_out_payload[RESPONSE_WIDTH-1:2];
  wire [  CLIENT_WIDTH-1:0] axi_b_out_client = axi_b_out_id[ID_WIDTH-1:TAG_WIDTH];
  wire [       CLIENTS-1:0] axi_b_select;

  el_fifo #(
      .WIDTH(RESPONSE_WIDTH),
      .DEPTH(EL_AXI_SLICE_DEPTH)
  ) u_b_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m_bvalid),
      .in_ready (m_bready),
      .in_data  ({m_bid, m_bresp}),
      .out_valid(axi_b_out_valid),
      .out_ready(|(axi_b_select & c_bready)),
      .out_data (axi_b_out_payload),
      .count    (axi_b_slice_count)
  );

  generate
    for (
        client_index = 0; client_index < CLIENTS; client_index = client_index + 1
    ) begin : g_b_route
      assign axi_b_select[client_index] = axi_b_out_valid && (axi_b_out_client == client_index);
      assign c_btag[client_index*TAG_WIDTH+:TAG_WIDTH] = axi_b_out_id[TAG_WIDTH-1:0];
      assign c_bresp[client_index*2+:2] = axi_b_out_payload[1:0];
    end
  endgenerate

  assign c_bvalid = axi_b_select;

  // ==========================================================================
  // Read data routing
  // ==========================================================================
  wire                    axi_r_out_valid;
  wire [  READ_WIDTH-1:0] axi_r_out_payload;
  wire [    ID_WIDTH-1:0] axi_r_out_id = axi_r_out_payload[READ_WIDTH-1:DATA_WIDTH+3];
  wire [CLIENT_WIDTH-1:0] axi_r_out_client = axi_r_out_id[ID_WIDTH-1:TAG_WIDTH];
  wire [     CLIENTS-1:0] axi_r_select;

  el_fifo #(
      .WIDTH(READ_WIDTH),
      .DEPTH(EL_AXI_SLICE_DEPTH)
  ) u_r_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m_rvalid),
      .in_ready (m_rready),
      .in_data  ({m_rid, m_rdata, m_rresp, m_rlast}),
      .out_valid(axi_r_out_valid),
      .out_ready(|(axi_r_select & c_rready)),
      .out_data (axi_r_out_payload),
      .count    (axi_r_slice_count)
  );

  generate
    for (
        client_index = 0; client_index < CLIENTS; client_index = client_index + 1
    ) begin : g_r_route
      assign axi_r_select[client_index] = axi_r_out_valid && (axi_r_out_client == client_index);
      assign c_rtag[client_index*TAG_WIDTH+:TAG_WIDTH] = axi_r_out_id[TAG_WIDTH-1:0];
      assign c_rdata[client_index*DATA_WIDTH+:DATA_WIDTH] = axi_r_out_payload[DATA_WIDTH+2:3];
      assign c_rresp[client_index*2+:2] = axi_r_out_payload[2:1];
      assign c_rlast[client_index] = axi_r_out_payload[0];
    end
  endgenerate

  assign c_rvalid = axi_r_select;

  // ==========================================================================
  // Error report
  // ==========================================================================
  // A write error and a read error in the same cycle report the write only.
  wire                    axi_b_error = m_bvalid && m_bready && m_bresp[1];
  wire                    axi_r_error = m_rvalid && m_rready && m_rresp[1];
  reg                     axi_err_valid;
  reg  [CLIENT_WIDTH-1:0] axi_err_client;
  reg                     axi_err_write;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_err_valid  <= 1'b0;
      axi_err_client <= {CLIENT_WIDTH{1'b0}};
      axi_err_write  <= 1'b0;
    end else begin
      axi_err_valid <= axi_b_error || axi_r_error;
      if (axi_b_error) begin
        axi_err_client <= m_bid[ID_WIDTH-1:TAG_WIDTH];
        axi_err_write  <= 1'b1;
      end else if (axi_r_error) begin
        axi_err_client <= m_rid[ID_WIDTH-1:TAG_WIDTH];
        axi_err_write  <= 1'b0;
      end
    end
  end

  assign err_valid  = axi_err_valid;
  assign err_client = axi_err_client;
  assign err_write  = axi_err_write;

endmodule
