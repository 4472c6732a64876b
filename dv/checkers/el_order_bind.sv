// ============================================================================
// el_order_bind.sv : order checker binds for the shared blocks
// ============================================================================

bind el_fifo el_fifo_order_chk #(
    .WIDTH      (WIDTH),
    .DEPTH      (DEPTH),
    .COUNT_WIDTH($clog2(DEPTH + 1)),
    .EAGER_HEAD (1'b1)
) u_el_fifo_order_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);

bind el_fifo_sram el_fifo_order_chk #(
    .WIDTH      (WIDTH),
    .DEPTH      (DEPTH),
    .COUNT_WIDTH($clog2(DEPTH + 1)),
    .EAGER_HEAD (1'b0),
    .HEAD_BOUND (3)
) u_el_fifo_sram_order_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);

bind el_rr_arb el_rr_arb_chk #(
    .N(N)
) u_el_rr_arb_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .req   (req),
    .grant (grant),
    .accept(accept)
);

bind el_axi_arb el_axi_order_chk #(
    .CLIENTS     (CLIENTS),
    .ADDR_WIDTH  (ADDR_WIDTH),
    .DATA_WIDTH  (DATA_WIDTH),
    .TAG_WIDTH   (TAG_WIDTH),
    .CLIENT_WIDTH(CLIENT_WIDTH),
    .LEN_WIDTH   (LEN_WIDTH),
    .ORDER_DEPTH (ORDER_DEPTH)
) u_el_axi_order_chk (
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
